module fw_qrarr
  import fw_pkg::*;
  import fw_reg_pkg::*;
#(
    parameter int VARIANT = VARIANT_CLINICAL,
    parameter int CORDIC_ITERATIONS = CORDIC_ITER,
    localparam int ZONES = zones_of(VARIANT)
) (
    input logic i_clk,
    input logic i_rst_n,

    // zone samples from conditioning
    input  logic         i_zone_valid,
    input  zone_sample_t i_zone,
    output logic         o_zone_ready,

    // host sample port and external input
    input  logic                       i_host_push_valid,
    input  logic        [   CTX_W-1:0] i_host_push_ctx,
    input  logic signed [SAMPLE_W-1:0] i_host_y,
    input  logic signed [SAMPLE_W-1:0] i_host_u,
    output logic                       o_host_taken,

    // model group and scan state
    input  model_cfg_t           i_model_cfg,
    input  logic                 i_model_pending,
    output logic                 o_model_taken,
    input  logic                 i_scanning,
    input  logic [FRAME_W-1:0]   i_open_frame,
    input  logic [MAX_ZONES-1:0] i_zone_enable,
    /* verilator lint_off UNUSEDSIGNAL */  // clinical reads its 4 zone bits only
    input  logic [MAX_ZONES-1:0] i_frame_enable,
    /* verilator lint_on UNUSEDSIGNAL */

    // solve pairs and theta
    output logic        o_pair_valid,
    output solve_pair_t o_pair,
    input  logic        i_pair_ready,
    input  logic        i_theta_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // kept or replaced, the reset takes theta
    input  theta_ret_t  i_theta,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        o_theta_ready,
    output logic        o_theta_load_valid,
    output theta_ret_t  o_theta_load,

    // prediction operands and frame completion
    output logic          [PRED_LANES-1:0] o_operand_valid,
    output pred_operand_t [PRED_LANES-1:0] o_operand,
    output logic                           o_mframe_valid,
    output model_frame_t                   o_mframe,
    input  logic                           i_mframe_ready,
    input  logic          [           1:0] i_pred_half_busy,

    // model window read
    input  logic                    i_model_rd_valid,
    input  logic [MODEL_ADDR_W-1:0] i_model_rd_addr,
    output logic                    o_model_rd_valid,
    output logic [            31:0] o_model_rd_data
);

  localparam int CTX_IDX_W = (ZONES > 1) ? $clog2(ZONES) : 1;
  localparam int PAIR_SLOTS = 4;
  localparam int PIPE_LATENCY = CORDIC_ITERATIONS + 8;
  localparam int RET_LATENCY = PIPE_LATENCY;

  typedef enum logic [1:0] {
    FD_IDLE,
    FD_WAIT,
    FD_DRAIN,
    FD_FRAME
  } feed_e;

  // configuration, the shadow for contexts that took the pending group
  model_cfg_t                                   active_r;
  model_cfg_t                                   pend_r;
  logic        [ZONES-1:0]                      took_r;
  logic        [FRAME_W-1:0]                    stamp_r;
  logic        [ZONES-1:0]                      after_r;
  logic        [ZONES-1:0]                      idle_take_r;
  logic        [ZONES-1:0]                      host_before_r;
  logic                                         snap_r;
  logic                                         snap_scanning_r;
  logic                                         reached_r;
  logic                                         reached;
  logic                                         end_seen_r;
  logic                                         between_r;
  logic                                         epoch_r;
  logic        [ZONES-1:0]                      item_enable_r;
  logic        [ZONES-1:0]                      item_enable;
  logic                                         owe_off;
  logic                                         pending_seen_r;
  logic                                         cfg_known_r;
  logic                                         live_r;
  logic                                         model_live;
  logic                                         all_took;
  logic        [ZONES-1:0][QR_LEVEL_W-1:0]      ctx_order;
  logic        [ZONES-1:0][BLOCK_CNT_W-1:0]     ctx_block_len;
  logic        [ZONES-1:0]                      ctx_host;
  logic        [ZONES-1:0]                      ctx_ext;
  logic        [ZONES-1:0]                      ctx_changed;

  // scheduler
  logic        [ZONES-1:0]                      wait_theta;
  logic        [ZONES-1:0]                      busy;
  logic        [ZONES-1:0]                      solving;
  logic        [ZONES-1:0]                      engaged;
  logic        [ZONES-1:0][BLOCK_CNT_W-1:0]     count;
  logic                                         sched_start;
  logic        [CTX_IDX_W-1:0]                  sched_start_ctx;
  logic                                         sched_start_reset;
  logic                                         theta_take;
  logic                                         reset_issued;
  logic        [CTX_IDX_W-1:0]                  reset_ctx;
  logic                                         quiet;
  logic                                         hold_issue;
  qr_op_t                                       vec_op;
  qr_op_t                                       rot_a_op;
  qr_op_t                                       rot_b_op;
  logic                                         ret_valid;
  logic        [CTX_IDX_W-1:0]                  ret_ctx;

  // feeder
  feed_e                                        feed_r;
  logic        [ZONES-1:0]                      init_r;
  logic        [ZONES-1:0]                      sampled_r;
  logic        [ZONES-1:0]                      full_r;
  logic        [CTX_IDX_W-1:0]                  wait_ctx_r;
  logic signed [SAMPLE_W-1:0]                   wait_y_r;
  logic signed [SAMPLE_W-1:0]                   wait_u_r;
  logic        [FRAME_W-1:0]                    frame_r;
  logic                                         abort_r;
  logic        [ZONES-1:0]                      idle_ctx;
  logic        [ZONES-1:0]                      init_ready;
  logic        [ZONES-1:0]                      take_ready;
  logic                                         init_found;
  logic        [CTX_IDX_W-1:0]                  init_ctx;
  logic                                         take_found;
  logic        [CTX_IDX_W-1:0]                  take_ctx;
  logic        [CTX_IDX_W-1:0]                  zone_ctx;
  logic                                         zone_known;
  logic        [CTX_IDX_W-1:0]                  host_ctx;
  logic                                         host_known;
  logic                                         full_start;
  logic        [CTX_IDX_W-1:0]                  full_ctx;
  logic                                         full_take;
  logic                                         tap_start;
  logic        [CTX_IDX_W-1:0]                  tap_ctx;
  logic signed [SAMPLE_W-1:0]                   tap_y;
  logic signed [SAMPLE_W-1:0]                   tap_u;
  logic                                         tap_after;
  logic                                         taps_idle;
  logic                                         taps_quiet;
  logic        [ZONES-1:0]                      fetching;
  logic        [CTX_IDX_W-1:0]                  fetch_ctx;
  logic                                         zone_take;
  logic                                         zone_skip;
  logic                                         host_take;
  logic                                         mframe_valid_r;
  logic                                         mframe_last_r;
  logic                                         fill_half_r;
  logic                                         fill_busy;

  // taps
  logic                                         row_valid;
  logic        [CTX_IDX_W-1:0]                  row_ctx;
  logic        [QR_LEVEL_W-1:0]                 row_index;
  logic signed [ARRAY_W-1:0]                    row_value;
  logic                                         row_done;

  // theta hold of the one block reset in flight
  logic                                         hold_busy_r;
  logic        [MAX_ORDER-1:0][THETA_W-1:0]     hold_theta_r;
  logic        [3:0]                            hold_release_r;
  logic        [CTX_IDX_W-1:0]                  theta_ctx;
  logic                                         theta_full;
  logic                                         load_valid_r;
  theta_ret_t                                   load_r;

  // pairs
  logic                                         pair_push;
  solve_pair_t                                  pair_in;
  logic                                         pair_push_ready;
  logic        [$clog2(PAIR_SLOTS+1)-1:0]       pair_count;
  logic                                         pair_pop;

  // model window
  logic                                         rd_pending_r;
  logic [MODEL_ADDR_W-1:0]                      rd_addr_r;
  logic                                         rd_go_r;
  logic                                         rd_data_r;
  logic                                         rd_ram;
  logic [1:0]                                   rd_pipe;
  logic [4:0]                                   rd_elem_addr;
  logic                                         rd_hi;
  logic                                         rd_theta;
  logic                                         rd_valid_r;
  logic [31:0]                                  rd_word_r;
  logic [1:0]                                   rd_pipe_r;
  logic                                         rd_hi_r;
  logic [CTX_IDX_W-1:0]                         rd_ctx;
  logic [2:0][ARRAY_W-1:0]                      rd_bank_data;

  function automatic model_cfg_t cfg_of(input logic took);
    return took ? pend_r : active_r;
  endfunction

  // a frame that closed before the commit took effect, so its block end keeps the old group
  function automatic logic frame_before(input logic [FRAME_W-1:0] frame);
    logic [FRAME_W-1:0] distance;
    distance = frame - stamp_r;
    return distance[FRAME_W-1];
  endfunction

  function automatic logic [QR_LEVEL_W-1:0] clamp_order(input logic [3:0] order);
    if (order == '0) begin
      return QR_LEVEL_W'(1);
    end else if (order > 4'(MAX_ORDER)) begin
      return QR_LEVEL_W'(MAX_ORDER);
    end
    return QR_LEVEL_W'(order);
  endfunction

  // model group take, the committed group is held here until every context has it
  assign model_live = live_r;
  assign all_took = &took_r;

  always_comb begin
    for (int c = 0; c < ZONES; c++) begin
      ctx_order[c] = clamp_order(cfg_of(took_r[c]).order);
      ctx_block_len[c] = cfg_of(took_r[c]).block_len;
      ctx_host[c] = cfg_of(took_r[c]).host_sample[c];
      // the clinical u is always HOST_U, though an EXT_SOURCE change still resets the context
      ctx_ext[c] = (VARIANT == VARIANT_TOTAL_BODY) && cfg_of(took_r[c]).ext_source[c];
      ctx_changed[c] = (pend_r.order != active_r.order) || (pend_r.taps != active_r.taps)
          || (pend_r.host_sample[c] != active_r.host_sample[c])
          || (pend_r.ext_source[c] != active_r.ext_source[c]);
      idle_ctx[c] = ctx_host[c] ? (count[c] == '0)
          : (!i_zone_enable[c] || !i_scanning);
      init_ready[c] = init_r[c] && !engaged[c] && cfg_known_r;
      take_ready[c] = model_live && !took_r[c] && !engaged[c]
          && (ctx_host[c] ? (count[c] == '0) : (idle_take_r[c] && reached));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_known_r <= 1'b0;
      stamp_r <= '0;
      took_r <= '0;
      pending_seen_r <= 1'b0;
      live_r <= 1'b0;
      o_model_taken <= 1'b0;
    end else if (!cfg_known_r) begin
      // the group is copied one cycle after reset, because fw_csr leaves reset on the same edge
      active_r <= i_model_cfg;
      pend_r <= i_model_cfg;
      cfg_known_r <= 1'b1;
    end else begin
      o_model_taken <= 1'b0;
      pending_seen_r <= i_model_pending;
      if (i_model_pending && !pending_seen_r && !live_r) begin
        pend_r <= i_model_cfg;
        stamp_r <= i_open_frame;
        live_r <= 1'b1;
      end else if (live_r && all_took) begin
        active_r <= pend_r;
        took_r <= '0;
        live_r <= 1'b0;
        o_model_taken <= 1'b1;
      end else begin
        if (full_start && full_take) begin
          took_r[full_ctx] <= 1'b1;
        end
        if (theta_take && model_live && !took_r[theta_ctx] && after_r[theta_ctx]) begin
          took_r[theta_ctx] <= 1'b1;
        end
      end
    end
  end

  // Idle frame-path contexts take the group only after the frames closed before the commit,
  // which can still be on their way. The zone enables follow the open frame number a cycle
  // late, so they are sampled one cycle after the commit. The last frame number starts at -1,
  // so a commit before the first frame finds the feeder caught up.
  assign reached = reached_r || (i_zone_valid && !frame_before(i_zone.hdr.frame))
      || (!i_scanning && end_seen_r && (frame_r == stamp_r))
      || ((feed_r == FD_IDLE) && between_r && !end_seen_r && !frame_before(frame_r + 1'b1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_take_r <= '0;
      host_before_r <= '0;
      snap_r <= 1'b0;
      snap_scanning_r <= 1'b0;
      reached_r <= 1'b0;
      end_seen_r <= 1'b0;
      between_r <= 1'b1;
    end else begin
      snap_r <= 1'b0;
      if (i_model_pending && !pending_seen_r && !live_r) begin
        idle_take_r <= '0;
        host_before_r <= active_r.host_sample[ZONES-1:0];
        snap_r <= 1'b1;
        snap_scanning_r <= i_scanning;
        reached_r <= 1'b0;
      end else begin
        reached_r <= reached;
        if (reached) begin
          host_before_r <= '0;
        end
        if (snap_r) begin
          idle_take_r <= ~i_zone_enable[ZONES-1:0] | {ZONES{!snap_scanning_r}};
        end
        if (zone_take && i_zone.hdr.abort && !frame_before(i_zone.hdr.frame)) begin
          idle_take_r <= '1;
        end
      end
      if (zone_take) begin
        end_seen_r <= i_zone.hdr.abort;
        between_r <= i_zone.hdr.last || i_zone.hdr.abort;
      end
    end
  end

  // A running context that owes the group takes it at the first frame that disables its zone.
  // The frame group is stable while its commit is pending, and that commit cannot complete
  // before the first item of the stamped frame has passed here.
  assign item_enable = (i_zone.hdr.epoch != epoch_r) ? i_frame_enable[ZONES-1:0]
      : item_enable_r;
  assign owe_off = model_live && !took_r[zone_ctx] && !item_enable[zone_ctx]
      && !frame_before(i_zone.hdr.frame);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r <= 1'b0;
      item_enable_r <= '1;
    end else if (zone_take) begin
      epoch_r <= i_zone.hdr.epoch;
      item_enable_r <= item_enable;
    end
  end

  // first waiting context in index order
  always_comb begin
    init_found = 1'b0;
    init_ctx = '0;
    take_found = 1'b0;
    take_ctx = '0;
    for (int c = ZONES - 1; c >= 0; c--) begin
      if (init_ready[c]) begin
        init_found = 1'b1;
        init_ctx = CTX_IDX_W'(c);
      end
      if (take_ready[c]) begin
        take_found = 1'b1;
        take_ctx = CTX_IDX_W'(c);
      end
    end
  end

  // a context whose row has just been written is busy from the next cycle
  always_comb begin
    engaged = busy | fetching;
    if (row_done) begin
      engaged[row_ctx] = 1'b1;
    end
  end

  // feeder: full resets, host samples and zone samples, one at a time through the taps
  assign zone_ctx = CTX_IDX_W'(i_zone.hdr.zone);
  assign zone_known = (32'(i_zone.hdr.zone) < ZONES);
  assign host_ctx = CTX_IDX_W'(i_host_push_ctx);
  assign host_known = (32'(i_host_push_ctx) < ZONES) && ctx_host[host_ctx];

  always_comb begin
    full_start = 1'b0;
    full_ctx = '0;
    full_take = 1'b0;
    tap_start = 1'b0;
    tap_ctx = '0;
    tap_y = '0;
    tap_u = '0;
    tap_after = 1'b0;
    zone_take = 1'b0;
    host_take = 1'b0;
    // a full reset shares the scheduler start port with the row that has just been written
    if (feed_r == FD_IDLE && taps_idle) begin
      if (init_found) begin
        full_start = !row_done;
        full_ctx = init_ctx;
      end else if (take_found) begin
        full_start = !row_done;
        full_ctx = take_ctx;
        full_take = 1'b1;
      end else if (i_host_push_valid && !host_known) begin
        host_take = 1'b1;
      end else if (i_host_push_valid && !engaged[host_ctx]) begin
        host_take = 1'b1;
        tap_start = 1'b1;
        tap_ctx = host_ctx;
        tap_y = i_host_y;
        tap_u = i_host_u;
        tap_after = 1'b1;
      end else if (i_zone_valid) begin
        if (zone_skip) begin
          zone_take = 1'b1;
        end else if (!engaged[zone_ctx] && !((i_zone.restart || owe_off) && row_done)) begin
          zone_take = 1'b1;
          if (i_zone.restart || owe_off) begin
            full_start = 1'b1;
            full_ctx = zone_ctx;
            full_take = owe_off;
          end else if (i_zone.valid_sample) begin
            tap_start = 1'b1;
            tap_ctx = zone_ctx;
            tap_y = i_zone.y;
            tap_u = ctx_ext[zone_ctx] ? i_zone.u : i_host_u;
            tap_after = !frame_before(i_zone.hdr.frame);
          end
        end
      end
    end else if (feed_r == FD_WAIT && taps_idle && !engaged[wait_ctx_r]) begin
      tap_start = 1'b1;
      tap_ctx = wait_ctx_r;
      tap_y = wait_y_r;
      tap_u = wait_u_r;
      tap_after = !frame_before(frame_r);
    end
  end

  // frames closed before the commit keep the old host-sample mode
  assign zone_skip = i_zone.hdr.abort || !zone_known || ctx_host[zone_ctx]
      || (host_before_r[zone_ctx] && frame_before(i_zone.hdr.frame));

  assign o_zone_ready = zone_take;
  assign o_host_taken = host_take;
  assign sched_start = row_done || full_start;
  assign sched_start_ctx = row_done ? row_ctx : full_ctx;
  assign sched_start_reset = !row_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      feed_r <= FD_IDLE;
      init_r <= '1;
      sampled_r <= '0;
      after_r <= '0;
      full_r <= '0;
      mframe_valid_r <= 1'b0;
      frame_r <= '1;
      abort_r <= 1'b0;
      wait_ctx_r <= '0;
    end else begin
      case (feed_r)
        FD_IDLE: begin
          if (zone_take) begin
            // a skipped restart leaves its sample behind as well
            if (i_zone.restart && i_zone.valid_sample && !zone_skip) begin
              feed_r <= FD_WAIT;
              wait_ctx_r <= zone_ctx;
            end else if (i_zone.hdr.last || i_zone.hdr.abort) begin
              feed_r <= FD_DRAIN;
            end
            frame_r <= i_zone.hdr.frame;
            abort_r <= i_zone.hdr.abort;
          end
        end
        FD_WAIT: begin
          if (tap_start) begin
            feed_r <= mframe_last_r ? FD_DRAIN : FD_IDLE;
          end
        end
        FD_DRAIN: begin
          if (taps_quiet && !row_done && (solving == '0) && !sched_start && !fill_busy) begin
            feed_r <= FD_FRAME;
            mframe_valid_r <= 1'b1;
          end
        end
        default: begin
          if (i_mframe_ready) begin
            feed_r <= FD_IDLE;
            mframe_valid_r <= 1'b0;
          end
        end
      endcase
      if (full_start) begin
        init_r[full_ctx] <= 1'b0;
        sampled_r[full_ctx] <= 1'b0;
        full_r[full_ctx] <= 1'b1;
      end
      if (theta_take) begin
        full_r[theta_ctx] <= theta_full;
        if (theta_full) begin
          sampled_r[theta_ctx] <= 1'b0;
        end
      end
      if (tap_start) begin
        sampled_r[tap_ctx] <= 1'b1;
      end
      if (i_model_pending && !pending_seen_r && !live_r) begin
        after_r <= '0;
      end else if (tap_start && live_r) begin
        after_r[tap_ctx] <= tap_after;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (feed_r == FD_IDLE && zone_take) begin
      wait_y_r <= i_zone.y;
      wait_u_r <= ctx_ext[zone_ctx] ? i_zone.u : i_host_u;
      mframe_last_r <= i_zone.hdr.last;
    end
  end

  // The operands of a frame go to the bank half that the prediction is not reading. The array
  // waits for that half only when both halves hold frames not yet predicted. An abort keeps the
  // half, so the host samples of an abandoned frame count for the next frame.
  assign fill_busy = i_pred_half_busy[fill_half_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_half_r <= 1'b0;
    end else if (mframe_valid_r && i_mframe_ready && !abort_r) begin
      fill_half_r <= !fill_half_r;
    end
  end

  assign o_mframe_valid = mframe_valid_r;
  always_comb begin
    o_mframe = '0;
    o_mframe.frame = frame_r;
    o_mframe.abort = abort_r;
    o_mframe.fresh = MAX_ZONES'(sampled_r);
    o_mframe.half = fill_half_r;
  end

  // regressor history and taps
  fw_qr_taps #(
      .CONTEXTS(ZONES)
  ) u_taps (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (tap_start),
      .i_ctx          (tap_ctx),
      .i_y            (tap_y),
      .i_u            (tap_u),
      .i_order        (ctx_order[tap_ctx]),
      .i_taps         (cfg_of(took_r[tap_ctx]).taps),
      .o_idle         (taps_idle),
      .o_quiet        (taps_quiet),
      .o_fetching     (fetching),
      .o_fetch_ctx    (fetch_ctx),
      .i_fetch_order  (ctx_order[fetch_ctx]),
      .i_fetch_taps   (cfg_of(took_r[fetch_ctx]).taps),
      .i_fetch_hold   (fill_busy),
      .i_clear        (full_start || (theta_take && theta_full)),
      .i_clear_ctx    (full_start ? full_ctx : theta_ctx),
      .o_row_valid    (row_valid),
      .o_row_ctx      (row_ctx),
      .o_row_index    (row_index),
      .o_row_value    (row_value),
      .o_row_done     (row_done),
      .o_operand_valid(o_operand_valid),
      .o_operand      (o_operand)
  );

  // theta back from the solve, and THETA0 out at every full reset
  assign theta_ctx = CTX_IDX_W'(i_theta.ctx);
  assign theta_full = model_live && !took_r[theta_ctx] && after_r[theta_ctx]
      && ctx_changed[theta_ctx];
  assign o_theta_ready = !hold_busy_r && !full_start && wait_theta[theta_ctx];
  assign theta_take = i_theta_valid && o_theta_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_busy_r <= 1'b0;
      hold_release_r <= '0;
      load_valid_r <= 1'b0;
    end else begin
      hold_release_r <= {hold_release_r[2:0], reset_issued && !full_r[reset_ctx]};
      if (theta_take && !theta_full) begin
        hold_busy_r <= 1'b1;
      end else if (hold_release_r[3]) begin
        hold_busy_r <= 1'b0;
      end
      load_valid_r <= full_start || (theta_take && theta_full);
    end
  end

  always_ff @(posedge i_clk) begin
    if (theta_take) begin
      hold_theta_r <= i_theta.theta;
    end
    load_r.kept <= 1'b0;
    if (full_start) begin
      load_r.ctx <= CTX_W'(full_ctx);
      load_r.theta <= cfg_of(took_r[full_ctx] || full_take).theta0;
    end else begin
      load_r.ctx <= CTX_W'(theta_ctx);
      load_r.theta <= pend_r.theta0;
    end
  end

  assign o_theta_load_valid = load_valid_r;
  assign o_theta_load = load_r;

  // scheduler
  fw_qr_sched #(
      .CONTEXTS   (ZONES),
      .PAIR_SLOTS (PAIR_SLOTS),
      .ORDER_MAX  (MAX_ORDER),
      .RET_LATENCY(RET_LATENCY)
  ) u_sched (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_order       (ctx_order),
      .i_block_len   (ctx_block_len),
      .i_start_valid (sched_start),
      .i_start_ctx   (sched_start_ctx),
      .i_start_reset (sched_start_reset),
      .o_wait_theta  (wait_theta),
      .i_theta_take  (theta_take),
      .i_theta_ctx   (theta_ctx),
      .o_reset_issued(reset_issued),
      .o_reset_ctx   (reset_ctx),
      .o_busy        (busy),
      .o_solving     (solving),
      .o_count       (count),
      .i_hold        (hold_issue),
      .i_pair_pop    (pair_pop),
      .o_quiet       (quiet),
      .o_vec_op      (vec_op),
      .o_rot_a_op    (rot_a_op),
      .o_rot_b_op    (rot_b_op),
      .i_ret_valid   (ret_valid),
      .i_ret_ctx     (ret_ctx)
  );

  // context banks, row buffer and pipelines
  fw_qr_ctx #(
      .VARIANT          (VARIANT),
      .CORDIC_ITERATIONS(CORDIC_ITERATIONS)
  ) u_ctx (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_vec_op     (vec_op),
      .i_rot_a_op   (rot_a_op),
      .i_rot_b_op   (rot_b_op),
      .i_active_cfg (active_r),
      .i_pend_cfg   (pend_r),
      .i_took       (took_r),
      .i_full       (full_r),
      .i_hold_theta (hold_theta_r),
      .i_ctx_order  (ctx_order),
      .i_row_valid  (row_valid),
      .i_row_ctx    (row_ctx),
      .i_row_index  (row_index),
      .i_row_value  (row_value),
      .i_rd_go      (rd_go_r && rd_ram),
      .i_rd_ctx     (rd_ctx),
      .i_rd_pipe    (rd_pipe),
      .i_rd_addr    (rd_elem_addr),
      .o_rd_data    (rd_bank_data),
      .o_ret_valid  (ret_valid),
      .o_ret_ctx    (ret_ctx),
      .o_pair_push  (pair_push),
      .o_pair       (pair_in)
  );

  fw_fifo #(
      .WIDTH($bits(solve_pair_t)),
      .DEPTH(PAIR_SLOTS)
  ) u_pairs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pair_push),
      .i_data (pair_in),
      .o_ready(pair_push_ready),
      .o_valid(o_pair_valid),
      .o_data (o_pair),
      .i_ready(i_pair_ready),
      .o_count(pair_count)
  );

  assign pair_pop = o_pair_valid && i_pair_ready;

  // model window: elements of [R | b], the block count and the idle flag
  always_comb begin
    logic [MODEL_OFFSET_W-1:0] offset;
    logic [5:0] element;
    logic [3:0] row;
    logic [5:0] start;
    logic [3:0] column;
    offset = rd_addr_r[MODEL_OFFSET_W-1:0];
    element = offset[8:3];
    rd_hi = offset[2];
    row = '0;
    start = '0;
    for (int i = 1; i < MAX_ORDER; i++) begin
      if (element >= 6'(9 * i - i * (i - 1) / 2)) begin
        row = 4'(i);
        start = 6'(9 * i - i * (i - 1) / 2);
      end
    end
    column = 4'(element - start);
    rd_ram = (offset < MODEL_OFFSET_W'('h160));
    if (column == 4'(MAX_ORDER) - row) begin
      rd_pipe = 2'd1;
      rd_elem_addr = {3'(row), 2'd0};
    end else if (column == '0) begin
      rd_pipe = 2'd0;
      rd_elem_addr = {3'(row), 2'd0};
    end else begin
      rd_pipe = column[0] ? 2'd2 : 2'd1;
      rd_elem_addr = {3'(row), column[2:1]};
    end
  end

  assign rd_theta = (rd_addr_r[MODEL_OFFSET_W-1:5] == 4'hC);
  assign rd_ctx = CTX_IDX_W'(rd_addr_r[MODEL_ADDR_W-1:MODEL_OFFSET_W]);
  assign hold_issue = rd_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pending_r <= 1'b0;
      rd_go_r <= 1'b0;
      rd_data_r <= 1'b0;
      rd_valid_r <= 1'b0;
    end else begin
      rd_go_r <= 1'b0;
      if (i_model_rd_valid) begin
        rd_pending_r <= 1'b1;
      end else if (rd_pending_r && quiet) begin
        rd_go_r <= 1'b1;
        rd_pending_r <= 1'b0;
      end
      rd_data_r <= rd_go_r && rd_ram;
      rd_valid_r <= (rd_go_r && !rd_ram && !rd_theta) || rd_data_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_model_rd_valid) begin
      rd_addr_r <= i_model_rd_addr;
    end
    if (rd_go_r) begin
      rd_pipe_r <= rd_pipe;
      rd_hi_r <= rd_hi;
      rd_word_r <= '0;
      if (rd_addr_r[MODEL_OFFSET_W-1:0] == MODEL_OFFSET_W'('h1A0)) begin
        rd_word_r <= {15'd0, idle_ctx[rd_ctx], 5'd0, count[rd_ctx]};
      end
    end else if (rd_data_r) begin
      if (rd_hi_r) begin
        rd_word_r <= 32'(signed'(rd_bank_data[rd_pipe_r][ARRAY_W-1:32]));
      end else begin
        rd_word_r <= rd_bank_data[rd_pipe_r][31:0];
      end
    end
  end

  assign o_model_rd_valid = rd_valid_r;
  assign o_model_rd_data = rd_word_r;

`ifndef SYNTHESIS
  pair_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_push |-> pair_push_ready);

  pair_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(pair_count) <= PAIR_SLOTS);

  one_theta_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(full_start && theta_take && theta_full));

  pair_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pair_valid && !i_pair_ready |=> o_pair_valid && $stable(o_pair));

  // the scheduling bound assumes the head pair is taken within QR_PAIR_TAKE cycles
  logic [$clog2(QR_PAIR_TAKE + 1)-1:0] pair_head_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !o_pair_valid || i_pair_ready) begin
      pair_head_cycles_r <= '0;
    end else if (32'(pair_head_cycles_r) < QR_PAIR_TAKE) begin
      pair_head_cycles_r <= pair_head_cycles_r + 1'b1;
    end
  end

  pair_head_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(pair_head_cycles_r) < QR_PAIR_TAKE);

  mframe_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mframe_valid && !i_mframe_ready |=> o_mframe_valid && $stable(o_mframe));

  read_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_pending_r |-> !i_model_rd_valid);

  group_taken_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    full_start && full_take |-> model_live && !took_r[full_ctx]);
`endif

endmodule

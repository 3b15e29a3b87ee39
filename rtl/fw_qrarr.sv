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
    output logic [QR_SLOTS-1:0][ZONES-1:0] o_record,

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
  localparam int PARK_DEPTH = 2;

  // a zone item waiting for its context
  typedef struct packed {
    logic [QR_SLOT_W-1:0]       slot;
    logic                       sample;
    logic                       restart;
    logic                       off;
    logic                       old_host;
    logic signed [SAMPLE_W-1:0] y;
    logic signed [SAMPLE_W-1:0] u;
  } park_t;

  // configuration, the shadow for contexts that took the pending group
  model_cfg_t                                   active_r;
  model_cfg_t                                   pend_r;
  logic        [ZONES-1:0]                      took_r;
  logic        [FRAME_W-1:0]                    stamp_r;
  logic        [ZONES-1:0]                      after_r;
  logic        [ZONES-1:0]                      idle_take_r;
  logic        [ZONES-1:0]                      host_before_r;
  logic                                         commit_start;
  logic        [ZONES-1:0]                      active_host;
  logic                                         snap_r;
  logic                                         snap_scanning_r;
  logic                                         reached_r;
  logic                                         reached;
  logic                                         end_seen_r;
  logic                                         between_r;
  logic                                         epoch_r;
  logic        [ZONES-1:0]                      item_enable_r;
  logic        [ZONES-1:0]                      item_enable;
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
  logic        [ZONES-1:0]                      ctx_full_take;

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
  logic        [ZONES-1:0]                      init_r;
  logic        [ZONES-1:0]                      sampled_r;
  logic        [ZONES-1:0]                      full_r;
  logic        [FRAME_W-1:0]                    frame_r;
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
  logic        [QR_SLOT_W-1:0]                  tap_slot;
  logic                                         taps_idle;
  logic        [CTX_IDX_W-1:0]                  taps_ctx;
  logic        [QR_SLOT_W-1:0]                  taps_slot;
  logic        [ZONES-1:0]                      fetching;
  logic        [CTX_IDX_W-1:0]                  fetch_ctx;
  logic                                         fetch_hold;
  logic        [ZONES-1:0]                      marked;
  logic        [ZONES-1:0][QR_SLOT_W-1:0]       mark_slot;
  logic                                         fetch_busy;
  logic        [QR_SLOT_W-1:0]                  fetch_slot;
  logic                                         zone_take;
  logic                                         zone_skip;
  logic                                         host_take;
  logic                                         mframe_valid_r;
  model_frame_t                                 mframe_r;

  // frame slots, oldest at the head, each from its first zone item to its mframe
  logic        [QR_SLOT_W-1:0]                  head_slot_r;
  logic        [QR_SLOT_W-1:0]                  tail_slot_r;
  logic        [QR_SLOT_W:0]                    slot_count_r;
  logic        [QR_SLOTS-1:0]                   slot_live;
  logic        [QR_SLOTS-1:0][FRAME_W-1:0]      slot_frame_r;
  logic        [QR_SLOTS-1:0]                   slot_abort_r;
  logic        [QR_SLOTS-1:0]                   slot_closed_r;
  logic        [QR_SLOTS-1:0]                   slot_half_r;
  logic        [QR_SLOTS-1:0][ZONES-1:0]        slot_rec_r;
  logic        [QR_SLOTS-1:0][ZONES-1:0]        slot_fresh_r;
  logic                                         next_half_r;
  logic        [QR_SLOT_W-1:0]                  newest_slot;
  logic                                         open_found;
  logic        [QR_SLOT_W-1:0]                  item_slot;
  logic                                         item_slot_ok;
  logic        [QR_SLOTS-1:0]                   slot_half;
  logic        [QR_SLOTS-1:0]                   fetch_free;
  logic        [QR_SLOTS-1:0]                   fetch_open;
  logic                                         head_done;
  logic                                         host_quiet;
  logic        [ZONES-1:0][QR_SLOT_W-1:0]       host_slot_r;
  logic        [QR_SLOTS-1:0][ZONES-1:0]        host_tagged_r;
  logic        [QR_SLOTS-1:0][ZONES-1:0]        host_stale_r;
  logic                                         offer;
  logic        [ZONES-1:0]                      head_fresh;
  logic        [ZONES-1:0]                      reset_now;
  logic                                         mframe_take;

  // parked zone items and theta records
  park_t       [ZONES-1:0][PARK_DEPTH-1:0]      park_r;
  logic        [ZONES-1:0][1:0]                 park_count_r;
  logic        [ZONES-1:0]                      parked;
  logic        [ZONES-1:0]                      park_ready;
  logic                                         park_found;
  logic        [CTX_IDX_W-1:0]                  park_ctx;
  park_t                                        park_head;
  logic                                         park_owe;
  logic        [ZONES-1:0]                      park_after;
  logic        [ZONES-1:0]                      park_due;
  logic                                         park_skip;
  logic        [ZONES-1:0][PARK_DEPTH-1:0]      park_mark;
  logic        [ZONES-1:0]                      pinned;
  logic        [ZONES-1:0]                      skip_ready;
  logic        [ZONES-1:0]                      host_leaving;
  logic        [ZONES-1:0]                      leave_start;
  logic        [ZONES-1:0][1:0]                 fence_r;
  logic                                         park_pop;
  logic                                         park_strip;
  logic                                         park_push;
  park_t                                        park_in;
  logic        [ZONES-1:0]                      row_held;
  logic        [ZONES-1:0]                      owed_r;
  logic        [ZONES-1:0][QR_SLOT_W-1:0]       owed_slot_r;
  logic        [ZONES-1:0]                      resolve;
  logic        [QR_SLOTS-1:0][ZONES-1:0]        record;
  logic        [QR_SLOTS-1:0][ZONES-1:0]        record_r;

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
  function automatic logic closed_before(input logic [FRAME_W-1:0] frame,
                                         input logic [FRAME_W-1:0] stamp);
    logic [FRAME_W-1:0] distance;
    distance = frame - stamp;
    return distance[FRAME_W-1];
  endfunction

  function automatic logic frame_before(input logic [FRAME_W-1:0] frame);
    return closed_before(frame, stamp_r);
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
  assign commit_start = cfg_known_r && i_model_pending && !pending_seen_r && !live_r;
  assign active_host = active_r.host_sample[ZONES-1:0];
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
      ctx_full_take[c] = model_live && !took_r[c] && after_r[c] && ctx_changed[c];
      idle_ctx[c] = ctx_host[c] ? (count[c] == '0)
          : (!i_zone_enable[c] || !i_scanning);
      init_ready[c] = init_r[c] && !engaged[c] && cfg_known_r;
      take_ready[c] = model_live && !took_r[c] && !engaged[c] && !owed_r[c]
          && (ctx_host[c] ? (count[c] == '0) : (idle_take_r[c] && reached))
          && (!parked[c] || park_after[c])
          && (fence_r[c] == '0) && !pinned[c];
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
      || (between_r && !end_seen_r && !frame_before(frame_r + 1'b1));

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

  // A context whose row has just been written is busy from the next cycle. A context marked
  // for a fetch takes no row, so its history never moves under the fetch.
  always_comb begin
    engaged = busy | fetching | marked;
    if (row_done) begin
      engaged[row_ctx] = 1'b1;
    end
  end

  // feeder: full resets, host samples and zone samples, one at a time through the taps
  assign zone_ctx = CTX_IDX_W'(i_zone.hdr.zone);
  assign zone_known = (32'(i_zone.hdr.zone) < ZONES);
  assign host_ctx = CTX_IDX_W'(i_host_push_ctx);
  assign host_known = (32'(i_host_push_ctx) < ZONES) && ctx_host[host_ctx];

  // newest slot still taking items, or a new one at the tail
  assign newest_slot = tail_slot_r - 1'b1;
  assign open_found = (slot_count_r != '0) && !slot_closed_r[newest_slot];
  assign item_slot = open_found ? newest_slot : tail_slot_r;
  assign item_slot_ok = open_found || (32'(slot_count_r) < QR_SLOTS);

  // a context whose row is in the taps or has just been written
  always_comb begin
    row_held = '0;
    if (!taps_idle) begin
      row_held[taps_ctx] = 1'b1;
    end
    if (row_done) begin
      row_held[row_ctx] = 1'b1;
    end
  end

  // A context that leaves host-sample mode at the update in flight takes the group at its theta
  // take, so its items parked after that update started wait there for the frame path.
  always_comb begin
    for (int c = 0; c < ZONES; c++) begin
      leave_start[c] = host_take && tap_start && (host_ctx == CTX_IDX_W'(c)) && model_live
          && !took_r[c] && !pend_r.host_sample[c];
      host_leaving[c] = (busy[c] || (row_done && (row_ctx == CTX_IDX_W'(c)))) && model_live
          && !took_r[c] && after_r[c] && !pend_r.host_sample[c];
      skip_ready[c] = (ctx_host[c] && !host_leaving[c]) || park_r[c][0].old_host;
    end
  end

  // parked items, lowest ready context first
  always_comb begin
    park_found = 1'b0;
    park_ctx = '0;
    for (int c = ZONES - 1; c >= 0; c--) begin
      parked[c] = (park_count_r[c] != '0);
      // A host-sample context drops its items at once, because its fetch can wait for a
      // younger frame than theirs.
      park_ready[c] = parked[c] && !owed_r[c] && !init_r[c] && (!engaged[c] || skip_ready[c])
          && !(pinned[c] && !skip_ready[c] && (park_r[c][0].restart || park_r[c][0].off));
      if (park_ready[c]) begin
        park_found = 1'b1;
        park_ctx = CTX_IDX_W'(c);
      end
    end
  end

  // Each context compares the frame of its park head ahead of the pick, which then only selects
  // the result, so the frame compare stays off the path from the busy flags to the start.
  always_comb begin
    for (int c = 0; c < ZONES; c++) begin
      park_after[c] = !frame_before(slot_frame_r[park_r[c][0].slot]);
      park_due[c] = model_live && !took_r[c] && park_after[c];
    end
  end

  assign park_head = park_r[park_ctx][0];
  assign park_owe = park_head.off && park_due[park_ctx];

  always_comb begin
    full_start = 1'b0;
    full_ctx = '0;
    full_take = 1'b0;
    tap_start = 1'b0;
    tap_ctx = '0;
    tap_slot = '0;
    tap_y = '0;
    tap_u = '0;
    tap_after = 1'b0;
    host_take = 1'b0;
    park_pop = 1'b0;
    park_strip = 1'b0;
    // a full reset shares the scheduler start port with the row that has just been written
    if (taps_idle) begin
      if (init_found) begin
        full_start = !row_done;
        full_ctx = init_ctx;
      end else if (take_found) begin
        full_start = !row_done;
        full_ctx = take_ctx;
        full_take = 1'b1;
      end else if (i_host_push_valid && !host_known) begin
        host_take = 1'b1;
      end else if (i_host_push_valid && !engaged[host_ctx] && item_slot_ok) begin
        host_take = 1'b1;
        tap_start = 1'b1;
        tap_ctx = host_ctx;
        tap_slot = item_slot;
        tap_y = i_host_y;
        tap_u = i_host_u;
        tap_after = 1'b1;
      end else if (park_found) begin
        if (park_skip) begin
          park_pop = 1'b1;
        end else if (park_head.restart || park_owe) begin
          if (!row_done) begin
            full_start = 1'b1;
            full_ctx = park_ctx;
            full_take = park_owe;
            park_pop = !park_head.sample;
            park_strip = park_head.sample;
          end
        end else begin
          park_pop = 1'b1;
          if (park_head.sample) begin
            tap_start = 1'b1;
            tap_ctx = park_ctx;
            tap_slot = park_head.slot;
            tap_y = park_head.y;
            tap_u = ctx_ext[park_ctx] ? park_head.u : i_host_u;
            tap_after = park_after[park_ctx];
          end
        end
      end
    end
  end

  // Every zone item of a known zone is parked, so a context still busy with an earlier frame
  // holds up only its own items. Whether the context takes it from the frame path is decided
  // when it starts, because a model commit taken at the block end ahead of it can change that.
  // An item of a frame closed before the stamp keeps the old HOST_SAMPLE bit in old_host.
  assign zone_skip = i_zone.hdr.abort || !zone_known;
  assign park_skip = ctx_host[park_ctx] || park_head.old_host;
  assign park_push = zone_take && !zone_skip;
  assign zone_take = i_zone_valid && item_slot_ok
      && (zone_skip || (park_count_r[zone_ctx] != 2'(PARK_DEPTH)));

  always_comb begin
    park_in = '0;
    park_in.slot = item_slot;
    park_in.sample = i_zone.valid_sample;
    park_in.restart = i_zone.restart;
    park_in.off = !item_enable[zone_ctx];
    park_in.old_host = commit_start
        ? (active_host[zone_ctx] && closed_before(i_zone.hdr.frame, i_open_frame))
        : ((host_before_r[zone_ctx] && frame_before(i_zone.hdr.frame)) || leave_start[zone_ctx]);
    park_in.y = i_zone.y;
    park_in.u = i_zone.u;
  end

  assign o_zone_ready = zone_take;
  assign o_host_taken = host_take;
  assign sched_start = row_done || full_start;
  assign sched_start_ctx = row_done ? row_ctx : full_ctx;
  assign sched_start_reset = !row_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_count_r <= '0;
    end else begin
      for (int c = 0; c < ZONES; c++) begin
        if (park_pop && (park_ctx == CTX_IDX_W'(c))) begin
          if (!(park_push && (zone_ctx == CTX_IDX_W'(c)))) begin
            park_count_r[c] <= park_count_r[c] - 1'b1;
          end
        end else if (park_push && (zone_ctx == CTX_IDX_W'(c))) begin
          park_count_r[c] <= park_count_r[c] + 1'b1;
        end
      end
    end
  end

  // A context that turns idle at the end of a scan takes a model commit after the items it
  // has parked by then.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_r <= '0;
    end else begin
      for (int c = 0; c < ZONES; c++) begin
        if (zone_take && i_zone.hdr.abort) begin
          fence_r[c] <= park_count_r[c] - 2'(park_pop && (park_ctx == CTX_IDX_W'(c)));
        end else if (park_pop && (park_ctx == CTX_IDX_W'(c)) && (fence_r[c] != '0)) begin
          fence_r[c] <= fence_r[c] - 1'b1;
        end
      end
    end
  end

  // At a commit every parked item of a host-sample context that belongs to a frame closed before
  // the stamp is marked, because it keeps the old HOST_SAMPLE bit however late it starts. So is
  // every item parked ahead of a host sample that may end the block and take the new group.
  always_comb begin
    for (int c = 0; c < ZONES; c++) begin
      for (int i = 0; i < PARK_DEPTH; i++) begin
        park_mark[c][i] = (commit_start && active_host[c]
            && closed_before(slot_frame_r[park_r[c][i].slot], i_open_frame)) || leave_start[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < ZONES; c++) begin
      for (int i = 0; i < PARK_DEPTH; i++) begin
        park_r[c][i].old_host <= park_r[c][i].old_host || park_mark[c][i];
      end
      if (park_pop && (park_ctx == CTX_IDX_W'(c))) begin
        park_r[c][0] <= park_r[c][1];
        park_r[c][0].old_host <= park_r[c][1].old_host || park_mark[c][1];
        if (park_push && (zone_ctx == CTX_IDX_W'(c))) begin
          park_r[c][park_count_r[c]-1'b1] <= park_in;
        end
      end else if (park_push && (zone_ctx == CTX_IDX_W'(c))) begin
        park_r[c][park_count_r[c]] <= park_in;
      end
      if (park_strip && (park_ctx == CTX_IDX_W'(c))) begin
        park_r[c][0].restart <= 1'b0;
        park_r[c][0].off <= 1'b0;
      end
    end
  end

  // The theta and fresh flag of a frame are recorded once the context has finished with the
  // item, after its own block end and theta take if the item ended a block. The record goes to
  // fw_pred_solve a cycle later, when the THETA0 of a full reset has become current there.
  always_comb begin
    record = '0;
    for (int c = 0; c < ZONES; c++) begin
      resolve[c] = owed_r[c] && !solving[c] && !row_held[c];
      if (resolve[c]) begin
        record[owed_slot_r[c]][c] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
      owed_slot_r <= '0;
      record_r <= '0;
    end else begin
      record_r <= record;
      owed_r <= owed_r & ~resolve;
      if (park_pop && !park_skip) begin
        owed_r[park_ctx] <= 1'b1;
        owed_slot_r[park_ctx] <= park_head.slot;
      end
    end
  end

  assign o_record = record_r;

  // slot of the latest host sample of each context, the frame it counts for
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_slot_r <= '0;
    end else if (host_take && tap_start) begin
      host_slot_r[tap_ctx] <= tap_slot;
    end
  end

  // slot of every fetch, and whether its bank half may be filled
  always_comb begin
    logic [QR_SLOT_W-1:0] age;
    logic [QR_SLOT_W-1:0] other_age;
    for (int s = 0; s < QR_SLOTS; s++) begin
      age = QR_SLOT_W'(s) - head_slot_r;
      slot_live[s] = (32'(age) < 32'(slot_count_r));
      slot_half[s] = slot_live[s] ? slot_half_r[s] : next_half_r;
    end
    for (int s = 0; s < QR_SLOTS; s++) begin
      age = QR_SLOT_W'(s) - head_slot_r;
      fetch_free[s] = slot_live[s] || (QR_SLOT_W'(s) == tail_slot_r);
      for (int t = 0; t < QR_SLOTS; t++) begin
        other_age = QR_SLOT_W'(t) - head_slot_r;
        if (slot_live[t] && (other_age < age) && (slot_half[t] == slot_half[s])) begin
          fetch_free[s] = 1'b0;
        end
      end
    end
  end

  // busy halves last, the rest is from flops
  always_comb begin
    for (int s = 0; s < QR_SLOTS; s++) begin
      fetch_open[s] = fetch_free[s] && !i_pred_half_busy[slot_half[s]];
    end
  end

  // the head slot is done once nothing of it is parked, in the taps, fetched or recorded
  always_comb begin
    head_done = (slot_count_r != '0) && slot_closed_r[head_slot_r];
    for (int c = 0; c < ZONES; c++) begin
      for (int i = 0; i < PARK_DEPTH; i++) begin
        if ((32'(i) < 32'(park_count_r[c])) && (park_r[c][i].slot == head_slot_r)) begin
          head_done = 1'b0;
        end
      end
      if ((owed_r[c] && (owed_slot_r[c] == head_slot_r))
          || (marked[c] && (mark_slot[c] == head_slot_r))
          || record_r[head_slot_r][c]) begin
        head_done = 1'b0;
      end
    end
    if ((!taps_idle && (taps_slot == head_slot_r)) || (tap_start && (tap_slot == head_slot_r))
        || (fetch_busy && (fetch_slot == head_slot_r))) begin
      head_done = 1'b0;
    end
  end

  // Host-sample contexts make no records, so the hand-over waits for the host-sample rows and
  // solves in flight that count for the head slot and takes their current theta. A host sample
  // counts for the slot it was tagged with, which is never the head slot once that slot has
  // closed, so the hand-over waits at most for one block end of each host-sample context, begun
  // before the last item of the head frame was taken. Its rows in the tap unit, marks and
  // fetches are in head_done with their slots.
  always_comb begin
    host_quiet = 1'b1;
    for (int c = 0; c < ZONES; c++) begin
      if (ctx_host[c] && (host_slot_r[c] == head_slot_r)
          && (solving[c] || (row_done && (row_ctx == CTX_IDX_W'(c))))) begin
        host_quiet = 1'b0;
      end
    end
  end

  assign offer = !mframe_valid_r && head_done && host_quiet;

  // While a frame is offered, contexts that give their fresh flag from sampled_r hold back
  // every full reset and full theta take. Otherwise fw_pred_solve would snapshot THETA0 at the
  // take against a fresh flag that still claims a sample.
  always_comb begin
    for (int c = 0; c < ZONES; c++) begin
      pinned[c] = mframe_valid_r && mframe_r.fresh[c] && !slot_rec_r[head_slot_r][c];
    end
  end

  assign mframe_take = mframe_valid_r && i_mframe_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r <= '1;
      sampled_r <= '0;
      after_r <= '0;
      full_r <= '0;
      mframe_valid_r <= 1'b0;
      frame_r <= '1;
      head_slot_r <= '0;
      tail_slot_r <= '0;
      slot_count_r <= '0;
      slot_closed_r <= '0;
      slot_abort_r <= '0;
      slot_half_r <= '0;
      slot_rec_r <= '0;
      slot_frame_r <= '0;
      slot_fresh_r <= '0;
      next_half_r <= 1'b0;
    end else begin
      if (zone_take) begin
        frame_r <= i_zone.hdr.frame;
        if (!open_found) begin
          slot_frame_r[tail_slot_r] <= i_zone.hdr.frame;
          slot_abort_r[tail_slot_r] <= i_zone.hdr.abort;
          slot_half_r[tail_slot_r] <= next_half_r;
          // an abort predicts nothing, its flags are those of the moment it arrives
          slot_rec_r[tail_slot_r] <= {ZONES{i_zone.hdr.abort}};
          slot_fresh_r[tail_slot_r] <= sampled_r;
          tail_slot_r <= tail_slot_r + 1'b1;
          if (!i_zone.hdr.abort) begin
            next_half_r <= !next_half_r;
          end
        end
        slot_closed_r[item_slot] <= i_zone.hdr.last || i_zone.hdr.abort;
      end
      for (int c = 0; c < ZONES; c++) begin
        if (resolve[c]) begin
          slot_rec_r[owed_slot_r[c]][c] <= 1'b1;
          slot_fresh_r[owed_slot_r[c]][c] <= sampled_r[c];
        end
      end
      slot_count_r <= slot_count_r + (zone_take && !open_found) - mframe_take;
      if (offer) begin
        mframe_valid_r <= 1'b1;
      end else if (mframe_take) begin
        mframe_valid_r <= 1'b0;
        head_slot_r <= head_slot_r + 1'b1;
      end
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

  // Contexts without a record in the slot (host-sample contexts) give their flag at the
  // hand-over, as their samples can count for either frame. A context that has left host-sample
  // mode since has had a full reset, and its samples from then on belong to later frames.
  // A full reset or full theta take in the offer cycle clears the flag before pinned holds it.
  always_comb begin
    reset_now = '0;
    if (full_start) begin
      reset_now[full_ctx] = 1'b1;
    end
    if (theta_take && theta_full) begin
      reset_now[theta_ctx] = 1'b1;
    end
  end

  // A full reset after the latest host sample of a slot leaves the operands of that frame from
  // before the reset, so the context gives no fresh flag for it, whatever it has sampled since.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_tagged_r <= '0;
      host_stale_r <= '0;
    end else begin
      for (int c = 0; c < ZONES; c++) begin
        if (reset_now[c]) begin
          for (int s = 0; s < QR_SLOTS; s++) begin
            host_stale_r[s][c] <= host_tagged_r[s][c];
          end
        end
      end
      if (host_take && tap_start) begin
        host_tagged_r[tap_slot][tap_ctx] <= 1'b1;
        host_stale_r[tap_slot][tap_ctx] <= 1'b0;
      end
      if (mframe_take) begin
        host_tagged_r[head_slot_r] <= '0;
        host_stale_r[head_slot_r] <= '0;
      end
    end
  end

  assign head_fresh = (slot_rec_r[head_slot_r] & slot_fresh_r[head_slot_r])
      | (~slot_rec_r[head_slot_r] & sampled_r & ctx_host & ~reset_now
         & ~host_stale_r[head_slot_r]);

  always_ff @(posedge i_clk) begin
    if (offer) begin
      mframe_r <= '0;
      mframe_r.frame <= slot_frame_r[head_slot_r];
      mframe_r.abort <= slot_abort_r[head_slot_r];
      mframe_r.half <= slot_half_r[head_slot_r];
      mframe_r.slot <= head_slot_r;
      mframe_r.fresh <= MAX_ZONES'(head_fresh);
    end
  end

  assign o_mframe_valid = mframe_valid_r;
  assign o_mframe = mframe_r;

  // regressor history and taps
  fw_qr_taps #(
      .CONTEXTS(ZONES)
  ) u_taps (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (tap_start),
      .i_ctx          (tap_ctx),
      .i_slot         (tap_slot),
      .i_y            (tap_y),
      .i_u            (tap_u),
      .i_order        (ctx_order[tap_ctx]),
      .i_taps         (cfg_of(took_r[tap_ctx]).taps),
      .o_idle         (taps_idle),
      .o_busy_ctx     (taps_ctx),
      .o_busy_slot    (taps_slot),
      .o_fetching     (fetching),
      .o_fetch_ctx    (fetch_ctx),
      .i_fetch_hold   (fetch_hold),
      .i_fetch_order  (ctx_order[fetch_ctx]),
      .i_fetch_taps   (cfg_of(took_r[fetch_ctx]).taps),
      .i_fetch_open   (fetch_open),
      .i_slot_half    (slot_half),
      .i_head_slot    (head_slot_r),
      .o_marked       (marked),
      .o_mark_slot    (mark_slot),
      .o_fetch_busy   (fetch_busy),
      .o_fetch_slot   (fetch_slot),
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
  assign theta_full = ctx_full_take[theta_ctx];
  assign o_theta_ready = !hold_busy_r && !full_start && wait_theta[theta_ctx]
      && !(theta_full && pinned[theta_ctx]);
  assign theta_take = i_theta_valid && o_theta_ready;

  // A full theta take clears the history and the mark of its context. The fetch pick waits in
  // every cycle in which one might be taken for it, which leaves the feeder out of this check.
  assign fetch_hold = i_theta_valid && !hold_busy_r && (theta_ctx == fetch_ctx)
      && wait_theta[fetch_ctx] && ctx_full_take[fetch_ctx];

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

  full_start_not_fetched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    full_start |-> !marked[full_ctx] && !fetching[full_ctx]);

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

  slot_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(slot_count_r) <= QR_SLOTS);

  item_in_open_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    zone_take && open_found |-> !i_zone.hdr.abort
        && (i_zone.hdr.frame == slot_frame_r[newest_slot]));

  // a parked item starts once, and only after the record of the item before it
  park_started_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    park_pop || park_strip |-> parked[park_ctx] && !owed_r[park_ctx]);

  // items parked ahead of a host sample that may take the new group are dropped
  park_leave_marked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    leave_start[host_ctx] && parked[host_ctx] |=> park_r[$past(host_ctx)][0].old_host);

  park_depth_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    park_push |-> (park_count_r[zone_ctx] != 2'(PARK_DEPTH))
        || (park_pop && (park_ctx == zone_ctx)));

  logic record_twice;

  always_comb begin
    record_twice = 1'b0;
    for (int c = 0; c < ZONES; c++) begin
      if (resolve[c] && (slot_rec_r[owed_slot_r[c]][c] || !slot_live[owed_slot_r[c]])) begin
        record_twice = 1'b1;
      end
    end
  end

  recorded_once_in_live_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !record_twice);

  // the slot handed over stays complete until it is taken
  mframe_slot_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mframe_valid_r |-> head_done);

  // A slot that may be filled and holds a marked context stays so, with its half, while the
  // context is marked. The pick register of fw_qr_taps relies on it.
  logic [QR_SLOTS-1:0] slot_marked;
  logic [QR_SLOTS-1:0] free_marked_r;
  logic [QR_SLOTS-1:0] free_half_r;
  logic                free_lost;

  always_comb begin
    slot_marked = '0;
    for (int c = 0; c < ZONES; c++) begin
      if (marked[c]) begin
        slot_marked[mark_slot[c]] = 1'b1;
      end
    end
    free_lost = 1'b0;
    for (int s = 0; s < QR_SLOTS; s++) begin
      if (free_marked_r[s] && slot_marked[s]
          && (!fetch_free[s] || (slot_half[s] != free_half_r[s]))) begin
        free_lost = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    free_marked_r <= fetch_free & slot_marked;
    free_half_r <= slot_half;
  end

  fetch_free_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !free_lost);

  mframe_half_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_operand_valid[0] |-> !i_pred_half_busy[o_operand[0].half]);

  group_taken_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    full_start && full_take |-> model_live && !took_r[full_ctx]);

  offer_fresh_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(full_start && pinned[full_ctx]) && !(theta_take && theta_full && pinned[theta_ctx]));

  // a fresh flag given at the hand-over stays backed by the sampled flag while offered
  logic fresh_lost;

  always_comb begin
    fresh_lost = 1'b0;
    for (int c = 0; c < ZONES; c++) begin
      if (mframe_valid_r && mframe_r.fresh[c] && !slot_rec_r[head_slot_r][c]
          && !sampled_r[c]) begin
        fresh_lost = 1'b1;
      end
    end
  end

  offer_fresh_backed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !fresh_lost);

  // a host sample goes to the slot still taking items or to the tail slot
  host_tag_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    host_take && tap_start |-> (tap_slot == tail_slot_r)
        || (slot_live[tap_slot] && !slot_closed_r[tap_slot]));

  // Slots are also counted from reset here, so the checks below do not rest on the 2-bit slot
  // numbers that host_quiet compares.
  logic [7:0]            slots_opened_r;
  logic [7:0]            slots_freed_r;
  logic [ZONES-1:0][7:0] host_seq_r;
  logic                  host_slot_lost;
  logic                  head_host_solving;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slots_opened_r <= '0;
      slots_freed_r <= '0;
      host_seq_r <= '0;
    end else begin
      slots_opened_r <= slots_opened_r + 8'(zone_take && !open_found);
      slots_freed_r <= slots_freed_r + 8'(mframe_take);
      if (host_take && tap_start) begin
        host_seq_r[tap_ctx] <= open_found ? slots_opened_r - 1'b1 : slots_opened_r;
      end
    end
  end

  always_comb begin
    logic [7:0] distance;
    host_slot_lost = 1'b0;
    head_host_solving = 1'b0;
    for (int c = 0; c < ZONES; c++) begin
      distance = host_seq_r[c] - slots_freed_r;
      if (ctx_host[c] && solving[c]) begin
        if ((32'(distance) > 32'(slot_count_r))
            || (host_slot_r[c] != head_slot_r + QR_SLOT_W'(distance))) begin
          host_slot_lost = 1'b1;
        end
        if (distance == '0) begin
          head_host_solving = 1'b1;
        end
      end
    end
  end

  // a solving host-sample context keeps the slot of its sample, live or the tail, never freed
  host_slot_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !host_slot_lost);

  // no host block end of the head slot is in flight from its offer to its take
  handover_after_head_host_solves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    offer || mframe_valid_r |-> !head_host_solving);
`endif

endmodule

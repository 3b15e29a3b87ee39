module fw_cond
  import fw_pkg::*;
  import fw_reg_pkg::*;
#(
    parameter int VARIANT = VARIANT_CLINICAL,
    parameter int RES_SLOTS = 8,
    parameter int ZONES = zones_of(VARIANT)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_res_valid,
    input  cod_res_t                        i_res,
    // only the transaxial y center is read here, the sums go to the trace writer
    /* verilator lint_off UNUSEDSIGNAL */
    input  cod_side_t                       i_side,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            o_res_credit,
    output logic                            o_frame_valid,
    output frame_sample_t                   o_frame,
    input  logic                            i_frame_ready,
    output logic                            o_zone_valid,
    output zone_sample_t                    o_zone,
    input  logic                            i_zone_ready,
    input  logic                            i_rate_valid,
    input  logic          [ RATE_BIN_W-1:0] i_rate_bin,
    // only the zone, weight and coefficient fields of the frame group are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_cfg_t                      i_frame_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            o_frame_taken,
    input  logic                            i_coef_wr_valid,
    input  logic          [COEF_ADDR_W-1:0] i_coef_wr_addr,
    input  logic          [     COEF_W-1:0] i_coef_wr_data,
    output logic          [  MAX_ZONES-1:0] o_pol_effective,
    output logic                            o_pol_event_valid,
    output logic          [     ZONE_W-1:0] o_pol_event_zone,
    output logic                            o_pol_event_flip
);

  // parameter bounds
  if (ZONES < 2 || ZONES > zones_of(VARIANT)) begin : g_zones_check
    $error("fw_cond: ZONES must be 2 to %0d, not %0d", zones_of(VARIANT), ZONES);
  end

  localparam int ZONE_IDX_W = $clog2(ZONES);
  localparam int ZONE_SLOTS = 8;
  localparam int CREDIT_W = $clog2(ZONE_SLOTS + 1);
  localparam int FLIGHT_W = $clog2(ZONES + 1);
  localparam int SUM_W = COMBINE_SUM_W;
  localparam int SCALED_W = COMBINE_SCALED_W;
  localparam int PAD_W = 3;
  localparam int NET_SUM_W = ACC_W + 5;
  localparam logic [ACC_W-1:0] WEIGHT_LIMIT = '1;

  typedef logic [MAX_SECTIONS-1:0][COEF_PER_SECTION-1:0][COEF_W-1:0] coef_set_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_ABORT,
    ST_FETCH,
    ST_RUN,
    ST_DRAIN,
    ST_FINISH
  } state_e;

  typedef struct packed {
    item_hdr_t               hdr;
    logic                    below;
    logic signed [ACC_W-1:0] net;
    logic signed [COD_W-1:0] cod;
    logic signed [COD_W-1:0] cod_y;
  } res_item_t;


  // frame control
  state_e                                                state_r;
  logic          [            FRAME_W-1:0]               frame_num_r;
  logic                                                  frame_epoch_r;
  logic                                                  epoch_r;
  logic                                                  take;
  logic                                                  taken_r;
  logic                                                  swap;
  logic          [         RATE_BIN_W-1:0]               bin_r;
  logic                                                  bin_wait_r;
  logic                                                  start;
  logic                                                  low_count_r;
  logic                                                  frame_done;
  logic                                                  abort_load;
  logic                                                  finish_load;
  logic                                                  frame_free;

  // active frame group
  logic          [              ZONES-1:0]               zone_enable_r;
  logic          [                    3:0]               shift_r;
  logic          [                    2:0]               sections_r;
  logic          [              ZONES-1:0]               polarity_r;
  logic          [              ZONES-1:0][WEIGHT_W-1:0] weight_r;
  logic          [              ZONES-1:0][   POS_W-1:0] zone_lo_r;
  logic          [              ZONES-1:0][   POS_W-1:0] zone_hi_r;

  // learned state changes and frame weight
  logic          [              ZONES-1:0]               changed;
  logic          [              ZONES-1:0]               auto_changed;
  logic          [              ZONES-1:0]               restart_r;
  logic signed   [          NET_SUM_W-1:0]               net_sum_r;
  logic          [              ACC_W-1:0]               net_clamped;

  // result buffer
  logic                                                  res_ready;
  logic                                                  head_valid;
  res_item_t                                             res_in;
  res_item_t                                             head;
  logic                                                  pop;
  logic                                                  pop_zone;
  logic          [$clog2(RES_SLOTS+1)-1:0]               res_count;
  logic          [         ZONE_IDX_W-1:0]               head_zone;
  logic                                                  head_enabled;
  logic                                                  credit_r;

  // zone credits and zones in flight
  logic          [           CREDIT_W-1:0]               zone_credit_r;
  logic                                                  credit_take;
  logic                                                  credit_give;
  logic          [           FLIGHT_W-1:0]               in_flight_r;
  logic                                                  flight_done;

  // zone front end
  logic                                                  zone_busy;
  logic                                                  filter_busy;
  logic          [           CREDIT_W-1:0]               entry_count;

  // filter
  logic                                                  cache_ready;
  coef_set_t                                             coef;
  logic                                                  copy_busy;
  logic                                                  copy_done;
  logic                                                  clear_all;
  logic                                                  filter_valid;
  logic          [         ZONE_IDX_W-1:0]               filter_zone;
  logic                                                  filter_seen;
  logic signed   [           SAMPLE_W-1:0]               filter_y;
  logic signed   [           SAMPLE_W-1:0]               filter_u;
  logic          [              PAD_W-1:0]               pad;

  // output, polarity and weight
  logic signed   [           SAMPLE_W-1:0]               sign_y_r;
  logic signed   [           SAMPLE_W-1:0]               sign_u_r;
  logic                                                  sign_valid_r;
  logic          [         ZONE_IDX_W-1:0]               sign_zone_r;
  logic          [             ZONE_W-1:0]               sign_zone_full;
  logic                                                  sign_seen_r;
  logic signed   [           SAMPLE_W-1:0]               sign_s_r;
  logic signed   [           WEIGHT_W-1:0]               sign_weight_r;
  logic signed   [           SAMPLE_W-1:0]               s_value;
  logic                                                  product_valid_r;
  logic signed   [              SUM_W-1:0]               weighted_sum;
  logic signed   [           SAMPLE_W-1:0]               combined;
  logic signed   [              AMP_W-1:0]               amplitude;

  // polarity vector of the frame
  logic          [              ZONES-1:0]               vector;
  logic                                                  lock;
  logic          [              ZONES-1:0]               disagree;
  logic                                                  rearm;
  logic                                                  polarity_busy;

  // step stage of the zone pipeline, read by automatic polarity only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                  step_valid;
  logic          [         ZONE_IDX_W-1:0]               step_zone;
  logic                                                  step_enabled;
  logic                                                  step_below;
  logic                                                  step_first;
  logic signed   [           SAMPLE_W-1:0]               step_a;
  logic signed   [           SAMPLE_W-1:0]               step_v;
  /* verilator lint_on UNUSEDSIGNAL */

  zone_sample_t                                          zone_in;
  logic                                                  zone_push;
  logic                                                  zone_fifo_ready;
  logic          [           CREDIT_W-1:0]               zone_count;

  frame_sample_t                                         frame_r;
  logic                                                  frame_valid_r;

  // result buffer, one credit back per item taken
  assign res_in = '{
          hdr: i_res.hdr,
          below: i_res.below,
          net: i_res.net,
          cod: i_res.cod,
          cod_y: i_side.cod_y
      };

  fw_fifo #(
      .WIDTH($bits(res_item_t)),
      .DEPTH(RES_SLOTS)
  ) u_res_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_res_valid),
      .i_data (res_in),
      .o_ready(res_ready),
      .o_valid(head_valid),
      .o_data (head),
      .i_ready(pop),
      .o_count(res_count)
  );

  assign head_zone = head.hdr.zone[ZONE_IDX_W-1:0];
  assign head_enabled = zone_enable_r[head_zone];
  assign pop_zone = (state_r == ST_RUN) && head_valid && (zone_credit_r != '0);
  assign pop = pop_zone || abort_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= 1'b0;
    end else begin
      credit_r <= pop;
    end
  end

  assign o_res_credit = credit_r;

  // zones whose meaning changes with the group being taken
  always_comb begin
    for (int z = 0; z < ZONES; z++) begin
      changed[z] = (i_frame_cfg.zone_enable[z] != zone_enable_r[z])
          || (i_frame_cfg.polarity[z] != polarity_r[z])
          || (i_frame_cfg.weight[z] != weight_r[z])
          || (i_frame_cfg.zone_lo[z] != zone_lo_r[z])
          || (i_frame_cfg.zone_hi[z] != zone_hi_r[z])
          || auto_changed[z];
    end
  end

  // frame sequence
  // A frame starts only after the previous one has left the filter and the weight stages. The
  // zone state reads of a frame therefore never overtake a write back of the frame before. It
  // also waits for the rate bin of the frame before, which selects its coefficient set.
  assign start = (state_r == ST_IDLE) && head_valid && !bin_wait_r;
  assign take = start && (head.hdr.epoch != epoch_r);
  assign swap = take && i_frame_cfg.coef_swap;
  assign frame_free = !frame_valid_r || i_frame_ready;
  assign abort_load = (state_r == ST_ABORT) && frame_free && (zone_credit_r != '0);
  assign finish_load = (state_r == ST_FINISH) && frame_free;
  assign frame_done = !zone_busy && (in_flight_r == '0) && !polarity_busy;
  assign clear_all = abort_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= ST_IDLE;
      epoch_r       <= 1'b0;
      taken_r       <= 1'b0;
      zone_enable_r <= '0;
      shift_r       <= '0;
      sections_r    <= '0;
      polarity_r    <= '0;
      weight_r      <= '0;
      zone_lo_r     <= '0;
      zone_hi_r     <= '0;
      restart_r     <= '0;
    end else begin
      taken_r <= take && !i_frame_cfg.coef_swap;

      if (take) begin
        epoch_r       <= head.hdr.epoch;
        zone_enable_r <= i_frame_cfg.zone_enable[ZONES-1:0];
        shift_r       <= i_frame_cfg.baseline_shift;
        sections_r    <= i_frame_cfg.sections;
        polarity_r    <= i_frame_cfg.polarity[ZONES-1:0];
        weight_r      <= i_frame_cfg.weight[ZONES-1:0];
        zone_lo_r     <= i_frame_cfg.zone_lo[ZONES-1:0];
        zone_hi_r     <= i_frame_cfg.zone_hi[ZONES-1:0];
      end

      // a change taken with an abort restarts the zones at the next frame
      if (take) begin
        restart_r <= restart_r | changed;
      end else if (finish_load) begin
        restart_r <= '0;
      end

      case (state_r)
        ST_IDLE: begin
          if (start) begin
            state_r <= head.hdr.abort ? ST_ABORT : ST_FETCH;
          end
        end
        ST_ABORT: begin
          if (abort_load) begin
            state_r <= ST_IDLE;
          end
        end
        ST_FETCH: begin
          if (cache_ready) begin
            state_r <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (pop_zone && head.hdr.last) begin
            state_r <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (frame_done) begin
            state_r <= ST_FINISH;
          end
        end
        ST_FINISH: begin
          if (finish_load) begin
            state_r <= ST_IDLE;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      frame_num_r   <= head.hdr.frame;
      frame_epoch_r <= head.hdr.epoch;
    end
  end

  // rate bin, one answer per frame sent, back to bin 0 at a scan end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bin_r      <= '0;
      bin_wait_r <= 1'b0;
    end else begin
      if (finish_load) begin
        bin_wait_r <= 1'b1;
      end else if (i_rate_valid) begin
        bin_wait_r <= 1'b0;
      end

      if (abort_load) begin
        bin_r <= '0;
      end else if (i_rate_valid) begin
        bin_r <= i_rate_bin;
      end
    end
  end

  assign o_frame_taken = taken_r || copy_done;

  // low count and net count over the enabled zones
  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE) begin
      low_count_r <= 1'b1;
      net_sum_r   <= '0;
    end else if (pop_zone && head_enabled) begin
      if (!head.below) begin
        low_count_r <= 1'b0;
      end
      net_sum_r <= net_sum_r + NET_SUM_W'(head.net);
    end
  end

  always_comb begin
    if (net_sum_r < 0) begin
      net_clamped = '0;
    end else if (net_sum_r > NET_SUM_W'(WEIGHT_LIMIT)) begin
      net_clamped = WEIGHT_LIMIT;
    end else begin
      net_clamped = ACC_W'(net_sum_r);
    end
  end

  // zone credits cover the entry queue and the zone output queue, every zone and abort takes one
  assign credit_take = pop_zone || abort_load;
  assign credit_give = o_zone_valid && i_zone_ready;
  assign flight_done = product_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zone_credit_r <= CREDIT_W'(ZONE_SLOTS);
      in_flight_r   <= '0;
    end else begin
      zone_credit_r <= zone_credit_r - CREDIT_W'(credit_take) + CREDIT_W'(credit_give);
      in_flight_r   <= in_flight_r + FLIGHT_W'(pop_zone) - FLIGHT_W'(flight_done);
    end
  end

  // hold, baseline and filter per zone
  fw_cond_zone #(
      .ZONES     (ZONES),
      .ZONE_SLOTS(ZONE_SLOTS)
  ) u_zone (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (pop_zone),
      .i_zone        (head_zone),
      .i_enabled     (head_enabled),
      .i_below       (head.below),
      .i_cod         (head.cod),
      .i_cod_y       (head.cod_y),
      .i_shift       (shift_r),
      .i_sections    (sections_r),
      .i_coef        (coef),
      .i_pad         (pad),
      .i_clear       (clear_all),
      .o_busy        (zone_busy),
      .o_valid       (filter_valid),
      .o_zone        (filter_zone),
      .o_seen        (filter_seen),
      .o_y           (filter_y),
      .o_u           (filter_u),
      .o_filter_busy (filter_busy),
      .o_entry_count (entry_count),
      .o_step_valid  (step_valid),
      .o_step_zone   (step_zone),
      .o_step_enabled(step_enabled),
      .o_step_below  (step_below),
      .o_step_first  (step_first),
      .o_step_a      (step_a),
      .o_step_v      (step_v)
  );

  // automatic polarity, total-body only
  if (VARIANT == VARIANT_TOTAL_BODY) begin : g_auto
    logic [ZONES-1:0] effective;

    fw_cond_polarity #(
        .ZONES(ZONES)
    ) u_polarity (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_take            (take),
        .i_cfg_auto        (i_frame_cfg.pol_auto[ZONES-1:0]),
        .i_cfg_rearm       (i_frame_cfg.pol_rearm),
        .i_cfg_ref_sign    (i_frame_cfg.pol_ref_sign),
        .i_cfg_k           (i_frame_cfg.pol_k),
        .i_cfg_lock_len    (i_frame_cfg.pol_lock_len),
        .i_cfg_hold        (i_frame_cfg.pol_hold),
        .i_cfg_rho2        (i_frame_cfg.pol_rho2),
        .i_cfg_floor       (i_frame_cfg.pol_floor),
        .i_frame_start     (start && !head.hdr.abort),
        .i_polarity        (take ? i_frame_cfg.polarity[ZONES-1:0] : polarity_r),
        .i_polarity_changed(take ? (i_frame_cfg.polarity[ZONES-1:0] ^ polarity_r) : '0),
        .i_frame_end       (finish_load),
        .i_scan_end        (abort_load),
        .o_auto_changed    (auto_changed),
        .o_vector          (vector),
        .o_lock            (lock),
        .o_disagree        (disagree),
        .o_rearm           (rearm),
        .o_effective       (effective),
        .i_step_valid      (step_valid),
        .i_step_zone       (step_zone),
        .i_step_enabled    (step_enabled),
        .i_step_below      (step_below),
        .i_step_first      (step_first),
        .i_step_a          (step_a),
        .i_step_v          (step_v),
        .o_busy            (polarity_busy),
        .o_event_valid     (o_pol_event_valid),
        .o_event_zone      (o_pol_event_zone),
        .o_event_flip      (o_pol_event_flip)
    );

    assign o_pol_effective = MAX_ZONES'(effective);
  end else begin : g_fixed
    assign auto_changed = '0;
    assign vector = polarity_r;
    assign lock = 1'b0;
    assign disagree = '0;
    assign rearm = 1'b0;
    assign polarity_busy = 1'b0;
    assign o_pol_effective = MAX_ZONES'(polarity_r);
    assign o_pol_event_valid = 1'b0;
    assign o_pol_event_zone = '0;
    assign o_pol_event_flip = 1'b0;
  end

  // coefficient banks and cache
  fw_cond_coef u_coef (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr_valid   (i_coef_wr_valid),
      .i_wr_addr    (i_coef_wr_addr),
      .i_wr_data    (i_coef_wr_data),
      .i_swap       (swap),
      .o_copy_busy  (copy_busy),
      .o_copy_done  (copy_done),
      .i_bin        (bin_r),
      .o_cache_ready(cache_ready),
      .o_coef       (coef),
      .o_pad        (pad)
  );

  // combination stage valids
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sign_valid_r <= 1'b0;
      product_valid_r <= 1'b0;
    end else begin
      sign_valid_r <= filter_valid;
      product_valid_r <= sign_valid_r;
    end
  end

  // polarity of the frame's vector, the negation saturates
  assign s_value = polarize(filter_y, vector[filter_zone]);

  // disabled zones add nothing to the sum
  always_ff @(posedge i_clk) begin
    sign_zone_r   <= filter_zone;
    sign_seen_r   <= filter_seen;
    sign_y_r      <= filter_y;
    sign_u_r      <= filter_u;
    sign_s_r      <= s_value;
    sign_weight_r <= zone_enable_r[filter_zone] ? $signed(weight_r[filter_zone]) : '0;
  end

  // weight and zone sum
  fw_cond_weight u_weight (
      .i_clk   (i_clk),
      .i_clear (state_r == ST_IDLE),
      .i_sample(sign_s_r),
      .i_weight(sign_weight_r),
      .i_add   (product_valid_r),
      .o_sum   (weighted_sum)
  );

  assign combined  = sat_combined(SCALED_W'(weighted_sum >>> WEIGHT_FRAC));
  assign amplitude = sat_amplitude((SAMPLE_W - AMP_SHIFT)'(combined >>> AMP_SHIFT));

  // zone samples
  always_comb begin
    sign_zone_full = '0;
    sign_zone_full[ZONE_IDX_W-1:0] = sign_zone_r;
  end

  assign zone_push = sign_valid_r || abort_load;
  always_comb begin
    if (abort_load) begin
      zone_in = '{
          hdr: '{frame: frame_num_r, zone: '0, last: 1'b1, epoch: frame_epoch_r, abort: 1'b1},
          valid_sample: 1'b0,
          restart: 1'b0,
          y: '0,
          u: '0
      };
    end else begin
      zone_in = '{
          hdr: '{
              frame: frame_num_r,
              zone: sign_zone_full,
              last: (int'(sign_zone_r) == ZONES - 1),
              epoch: frame_epoch_r,
              abort: 1'b0
          },
          valid_sample: sign_seen_r,
          restart: restart_r[sign_zone_r],
          y: sign_y_r,
          u: sign_u_r
      };
    end
  end

  fw_fifo #(
      .WIDTH($bits(zone_sample_t)),
      .DEPTH(ZONE_SLOTS)
  ) u_zone_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(zone_push),
      .i_data (zone_in),
      .o_ready(zone_fifo_ready),
      .o_valid(o_zone_valid),
      .o_data (o_zone),
      .i_ready(i_zone_ready),
      .o_count(zone_count)
  );

  // frame sample
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_valid_r <= 1'b0;
    end else if (abort_load || finish_load) begin
      frame_valid_r <= 1'b1;
    end else if (i_frame_ready) begin
      frame_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (abort_load) begin
      frame_r <= '{
          frame: frame_num_r,
          epoch: frame_epoch_r,
          abort: 1'b1,
          low_count: 1'b0,
          clear_window: 1'b0,
          polarity: MAX_ZONES'(vector),
          lock: 1'b0,
          disagree: '0,
          weight: '0,
          combined: '0,
          amplitude: '0
      };
    end else if (finish_load) begin
      frame_r <= '{
          frame: frame_num_r,
          epoch: frame_epoch_r,
          abort: 1'b0,
          low_count: low_count_r,
          clear_window: (restart_r != '0) || rearm,
          polarity: MAX_ZONES'(vector),
          lock: lock,
          disagree: MAX_ZONES'(disagree),
          weight: net_clamped,
          combined: combined,
          amplitude: amplitude
      };
    end
  end

  assign o_frame_valid = frame_valid_r;
  assign o_frame = frame_r;

`ifndef SYNTHESIS
  logic [$clog2(RES_SLOTS+1)-1:0] credits_out_r;

  // credits held by the divider plus items here and credits on their way back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credits_out_r <= '0;
    end else begin
      credits_out_r <= credits_out_r + $bits(credits_out_r)'(i_res_valid) -
          $bits(credits_out_r)'(o_res_credit);
    end
  end

  result_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_valid |-> res_ready);

  credits_balance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credits_out_r == res_count + $bits(
      res_count
  )'(o_res_credit));

  pop_only_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> head_valid);

  zone_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid |-> (int'(head.hdr.zone) < ZONES));

  abort_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid && head.hdr.abort |-> head.hdr.last && !pop_zone);

  epoch_steady_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pop_zone |-> (head.hdr.epoch == epoch_r) && (head.hdr.frame == frame_num_r));

  zones_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pop_zone |-> (head.hdr.last == (int'(head.hdr.zone) == ZONES - 1)));

  zone_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) zone_push |-> zone_fifo_ready);

  credits_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(zone_credit_r) + int'(zone_count) <= ZONE_SLOTS);

  entry_within_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(entry_count) + int'(zone_count) + int'(zone_credit_r) <= ZONE_SLOTS);

  sections_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> (int'(i_frame_cfg.sections) <= MAX_SECTIONS));

  no_take_while_copying :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !copy_busy);

  filter_idle_between_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r inside {ST_IDLE, ST_ABORT, ST_FETCH}) |-> !filter_busy);

  frame_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_frame_valid && !i_frame_ready |=> o_frame_valid && $stable(
      o_frame
  ));

  zone_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_zone_valid && !i_zone_ready |=> o_zone_valid && $stable(
      o_zone
  ));

  rate_only_when_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rate_valid |-> bin_wait_r);

  abort_item_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_load |-> !sign_valid_r);

  bin_steady_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r inside {ST_FETCH, ST_RUN, ST_DRAIN}) |-> $stable(
      bin_r
  ));

  taken_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(taken_r && copy_done));

  // a frame sample carries the polarity vector its zones were combined with
  vector_in_band :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    finish_load |=> (o_frame.polarity == MAX_ZONES'($past(
      vector
  ))));

  vector_steady_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r inside {ST_FETCH, ST_RUN, ST_DRAIN, ST_FINISH}) |=> $stable(
      vector
  ));

  lock_only_with_auto :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    finish_load && (VARIANT != VARIANT_TOTAL_BODY) |=> !o_frame.lock && (o_frame.disagree == '0));
`endif

endmodule

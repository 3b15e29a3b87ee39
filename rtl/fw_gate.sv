module fw_gate
  import fw_pkg::*;
  import fw_reg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // frame sample with its prediction
    input  logic          i_frame_valid,
    input  frame_sample_t i_frame,
    `pragma diagnostic push
    `pragma diagnostic ignore="-Wunused-port"
    /* verilator lint_off UNUSEDSIGNAL */
    input  pred_fields_t  i_pred,
    /* verilator lint_on UNUSEDSIGNAL */
    `pragma diagnostic pop
    output logic          o_frame_ready,

    // marker request to the tagger
    output logic        o_marker_valid,
    output marker_req_t o_marker,
    input  logic        i_marker_ready,

    // frame result to the trace writer, always accepted
    output logic          o_result_valid,
    output frame_result_t o_result,

    // configuration and counters
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_cfg_t i_frame_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       o_frame_taken,
    output logic       o_reject
);

  localparam int THRESHOLDS = MAX_GATES - 1;
  localparam int EXT_W = AMP_W + 2;
  localparam int COUNT_W = GATE_CTRL_COUNT_W;
  localparam logic [COUNT_W-1:0] COUNT_RESET = COUNT_W'(2);
  localparam logic [AMP_W-1:0] AMP_MIN_RESET = {1'b1, {(AMP_W - 1) {1'b0}}};
  localparam logic [AMP_W-1:0] AMP_MAX_RESET = {1'b0, {(AMP_W - 1) {1'b1}}};

  function automatic logic [GATE_W-1:0] count_ones(logic [THRESHOLDS-1:0] bits);
    logic [GATE_W-1:0] total;
    total = '0;
    for (int i = 0; i < THRESHOLDS; i++) begin
      total = total + GATE_W'(bits[i]);
    end
    return total;
  endfunction

  // active configuration
  logic                                           run_r;
  logic                                           active_epoch_r;
  logic        [          COUNT_W-1:0]            active_count_r;
  logic                                           active_reject_en_r;
  logic        [GATE_CTRL_DELAY_W-1:0]            active_delay_r;
  logic        [            AMP_W-1:0]            active_hysteresis_r;
  logic signed [            AMP_W-1:0]            active_amp_min_r;
  logic signed [            AMP_W-1:0]            active_amp_max_r;
  logic        [       THRESHOLDS-1:0][AMP_W-1:0] active_threshold_r;
  logic                                           frame_taken_r;
  logic                                           cfg_swap;
  logic                                           pipe_empty;
  logic                                           frame_take;

  // input stage
  logic                                           in_valid_r;
  logic                                           in_abort_r;
  logic                                           in_low_count_r;
  logic        [          FRAME_W-1:0]            in_frame_r;
  logic signed [            AMP_W-1:0]            in_amp_r;
  logic                                           in_go;
  logic                                           in_free;

  // amplitude bounds and hysteresis offsets
  logic                                           prep_valid_r;
  logic                                           prep_abort_r;
  logic        [         REJECT_W-1:0]            prep_flags_r;
  logic        [          FRAME_W-1:0]            prep_frame_r;
  logic signed [            AMP_W-1:0]            prep_amp_r;
  logic signed [            EXT_W-1:0]            prep_amp_low_r;
  logic signed [            EXT_W-1:0]            prep_amp_high_r;
  logic        [         REJECT_W-1:0]            prep_flags_nxt;
  logic                                           prep_go;
  logic                                           prep_free;

  // threshold compares
  logic                                           cmp_valid_r;
  logic                                           cmp_abort_r;
  logic        [         REJECT_W-1:0]            cmp_flags_r;
  logic        [          FRAME_W-1:0]            cmp_frame_r;
  logic signed [            AMP_W-1:0]            cmp_amp_r;
  logic        [       THRESHOLDS-1:0]            cmp_mid_r;
  logic        [       THRESHOLDS-1:0]            cmp_low_r;
  logic        [       THRESHOLDS-1:0]            cmp_high_r;
  logic        [       THRESHOLDS-1:0]            cmp_mid_nxt;
  logic        [       THRESHOLDS-1:0]            cmp_low_nxt;
  logic        [       THRESHOLDS-1:0]            cmp_high_nxt;
  logic        [       THRESHOLDS-1:0]            threshold_on;
  logic                                           cmp_go;
  logic                                           cmp_free;

  // gate counts
  logic                                           cnt_valid_r;
  logic                                           cnt_abort_r;
  logic        [         REJECT_W-1:0]            cnt_flags_r;
  logic        [          FRAME_W-1:0]            cnt_frame_r;
  logic signed [            AMP_W-1:0]            cnt_amp_r;
  logic        [           GATE_W-1:0]            cnt_gate_r;
  logic        [           GATE_W-1:0]            cnt_gate_low_r;
  logic        [           GATE_W-1:0]            cnt_gate_high_r;
  logic                                           cnt_go;
  logic                                           cnt_free;

  // decision and scan state
  logic        [           GATE_W-1:0]            inline_r;
  logic                                           direct_r;
  logic                                           rejected;
  logic        [           GATE_W-1:0]            inline_nxt;
  logic        [           GATE_W-1:0]            retro_nxt;
  logic                                           out_valid_r;
  marker_req_t                                    out_marker_r;
  logic                                           out_free;
  logic                                           reject_r;

  // handshake chain, an abort item needs no output slot
  assign out_free = !out_valid_r || i_marker_ready;
  assign cnt_go = cnt_valid_r && (cnt_abort_r || out_free);
  assign cnt_free = !cnt_valid_r || cnt_go;
  assign cmp_go = cmp_valid_r && cnt_free;
  assign cmp_free = !cmp_valid_r || cmp_go;
  assign prep_go = prep_valid_r && cmp_free;
  assign prep_free = !prep_valid_r || prep_go;
  assign in_go = in_valid_r && prep_free;
  assign in_free = !in_valid_r || in_go;

  // A frame of a new epoch waits until the older frames have left the compare
  // stages, so every stage can read the active copy instead of carrying it.
  assign pipe_empty = !(in_valid_r || prep_valid_r || cmp_valid_r || cnt_valid_r);
  assign o_frame_ready = run_r && in_free && ((i_frame.epoch == active_epoch_r) || pipe_empty);
  assign frame_take = i_frame_valid && o_frame_ready;
  assign cfg_swap = frame_take && (i_frame.epoch != active_epoch_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      active_epoch_r <= 1'b0;
      active_count_r <= COUNT_RESET;
      active_reject_en_r <= 1'b0;
      active_delay_r <= '0;
      active_hysteresis_r <= '0;
      active_amp_min_r <= AMP_MIN_RESET;
      active_amp_max_r <= AMP_MAX_RESET;
      active_threshold_r <= '0;
      frame_taken_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
      frame_taken_r <= cfg_swap;
      if (cfg_swap) begin
        active_epoch_r <= i_frame.epoch;
        active_count_r <= i_frame_cfg.gate_count;
        active_reject_en_r <= i_frame_cfg.reject_en;
        active_delay_r <= i_frame_cfg.delay_comp;
        active_hysteresis_r <= i_frame_cfg.hysteresis;
        active_amp_min_r <= i_frame_cfg.amp_min;
        active_amp_max_r <= i_frame_cfg.amp_max;
        active_threshold_r <= i_frame_cfg.threshold;
      end
    end
  end

  assign o_frame_taken = frame_taken_r;

  // input stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else if (in_free) begin
      in_valid_r <= frame_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (frame_take) begin
      in_abort_r <= i_frame.abort;
      in_low_count_r <= i_frame.low_count;
      in_frame_r <= i_frame.frame;
      in_amp_r <= i_frame.amplitude;
    end
  end

  // reject flags, hysteresis offsets and marker frame number
  always_comb begin
    prep_flags_nxt = '0;
    prep_flags_nxt[REJECT_LOW_COUNT] = in_low_count_r;
    prep_flags_nxt[REJECT_RANGE] = (in_amp_r < active_amp_min_r) || (in_amp_r > active_amp_max_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prep_valid_r <= 1'b0;
    end else if (prep_free) begin
      prep_valid_r <= in_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_go) begin
      prep_abort_r <= in_abort_r;
      prep_flags_r <= prep_flags_nxt;
      prep_frame_r <= in_frame_r - FRAME_W'(active_delay_r);
      prep_amp_r <= in_amp_r;
      prep_amp_low_r <= EXT_W'(in_amp_r) - $signed({2'b00, active_hysteresis_r});
      prep_amp_high_r <= EXT_W'(in_amp_r) + $signed({2'b00, active_hysteresis_r});
    end
  end

  // fifteen compares per amplitude, thresholds beyond G-1 masked
  always_comb begin
    for (int i = 0; i < THRESHOLDS; i++) begin
      threshold_on[i] = (COUNT_W'(i + 1) < active_count_r);
      cmp_mid_nxt[i] = threshold_on[i] && ($signed(active_threshold_r[i]) <= prep_amp_r);
      cmp_low_nxt[i] = threshold_on[i] &&
          ($signed(EXT_W'($signed(active_threshold_r[i]))) <= prep_amp_low_r);
      cmp_high_nxt[i] = threshold_on[i] &&
          ($signed(EXT_W'($signed(active_threshold_r[i]))) <= prep_amp_high_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_valid_r <= 1'b0;
    end else if (cmp_free) begin
      cmp_valid_r <= prep_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (prep_go) begin
      cmp_abort_r <= prep_abort_r;
      cmp_flags_r <= prep_flags_r;
      cmp_frame_r <= prep_frame_r;
      cmp_amp_r   <= prep_amp_r;
      cmp_mid_r   <= cmp_mid_nxt;
      cmp_low_r   <= cmp_low_nxt;
      cmp_high_r  <= cmp_high_nxt;
    end
  end

  // population counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_valid_r <= 1'b0;
    end else if (cnt_free) begin
      cnt_valid_r <= cmp_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmp_go) begin
      cnt_abort_r <= cmp_abort_r;
      cnt_flags_r <= cmp_flags_r;
      cnt_frame_r <= cmp_frame_r;
      cnt_amp_r <= cmp_amp_r;
      cnt_gate_r <= count_ones(cmp_mid_r);
      cnt_gate_low_r <= count_ones(cmp_low_r);
      cnt_gate_high_r <= count_ones(cmp_high_r);
    end
  end

  // The inline gate rises only if the amplitude lowered by the hysteresis still
  // reaches the higher gate, and falls only if the raised amplitude does not.
  assign rejected  = active_reject_en_r && (cnt_flags_r != '0);
  assign retro_nxt = rejected ? GATE_REJECT : cnt_gate_r;

  always_comb begin
    if (rejected) begin
      inline_nxt = GATE_REJECT;
    end else if (direct_r) begin
      inline_nxt = cnt_gate_r;
    end else if (cnt_gate_low_r > inline_r) begin
      inline_nxt = cnt_gate_low_r;
    end else if (cnt_gate_high_r < inline_r) begin
      inline_nxt = cnt_gate_high_r;
    end else begin
      inline_nxt = inline_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inline_r <= '0;
      direct_r <= 1'b1;
      reject_r <= 1'b0;
    end else begin
      reject_r <= cnt_go && !cnt_abort_r && (cnt_flags_r != '0);
      if (cnt_go) begin
        if (cnt_abort_r) begin
          inline_r <= '0;
          direct_r <= 1'b1;
        end else begin
          inline_r <= inline_nxt;
          direct_r <= rejected;
        end
      end
    end
  end

  assign o_reject = reject_r;

  // marker request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (out_free) begin
      out_valid_r <= cnt_go && !cnt_abort_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cnt_go && !cnt_abort_r) begin
      out_marker_r.frame <= cnt_frame_r;
      out_marker_r.retro_gate <= retro_nxt;
      out_marker_r.inline_gate <= inline_nxt;
      out_marker_r.reject <= cnt_flags_r;
      out_marker_r.amplitude <= cnt_amp_r;
    end
  end

  assign o_marker_valid = out_valid_r;
  assign o_marker = out_marker_r;

  // frame result beside the marker
  always_comb begin
    o_result = '0;
    o_result.frame = out_marker_r.frame + FRAME_W'(active_delay_r);
    o_result.stamp = out_marker_r.frame;
    o_result.retro_gate = out_marker_r.retro_gate;
    o_result.inline_gate = out_marker_r.inline_gate;
    o_result.reject = out_marker_r.reject;
    o_result.amplitude = out_marker_r.amplitude;
    o_result.zone_enable = i_frame_cfg.zone_enable;
  end

  assign o_result_valid = out_valid_r && i_marker_ready;

`ifndef SYNTHESIS
  // handshakes hold until taken
  a_frame_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_frame_valid && !o_frame_ready |=> i_frame_valid && $stable(
      i_frame
  ));
  a_marker_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_marker_valid && !i_marker_ready |=> o_marker_valid && $stable(
      o_marker
  ));

  // the active copy never changes under a frame in flight
  a_swap_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cfg_swap |-> pipe_empty);

  // gates stay below the gate count or are the reject gate
  a_inline_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cnt_go && !cnt_abort_r |->
      (inline_nxt == GATE_REJECT) || (COUNT_W'(inline_nxt) < active_count_r));
  a_retro_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cnt_go && !cnt_abort_r |->
      (retro_nxt == GATE_REJECT) || (COUNT_W'(retro_nxt) < active_count_r));

`endif

endmodule

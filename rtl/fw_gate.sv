module fw_gate
  import fw_pkg::*;
  import fw_reg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // frame sample with its prediction
    input  logic          i_frame_valid,
    input  frame_sample_t i_frame,
    input  pred_fields_t  i_pred,
    output logic          o_frame_ready,

    // marker request to the tagger
    output logic        o_marker_valid,
    output marker_req_t o_marker,
    input  logic        i_marker_ready,

    // frame result to the trace writer, always accepted
    output logic          o_result_valid,
    output frame_result_t o_result,

    // configuration and counters, only the gate fields of the frame group are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_cfg_t i_frame_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       o_frame_taken,
    output logic       o_reject
);

  localparam int THRESHOLDS = MAX_GATES - 1;
  localparam int SLOT_W = $clog2(MAX_GATES);
  localparam int WINDOW_W = $clog2(WINDOW_MAX);
  localparam int SHIFT_W = 4;
  localparam int DIFF_W = AMP_W + 2;
  localparam int THR_W = AMP_W + HIST_BIN_W;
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
  logic                                           active_pred_en_r;
  gate_mode_e                                     active_mode_r;
  logic        [GATE_CTRL_DELAY_W-1:0]            active_delay_r;
  logic        [            AMP_W-1:0]            active_hysteresis_r;
  logic signed [            AMP_W-1:0]            active_amp_min_r;
  logic signed [            AMP_W-1:0]            active_amp_max_r;
  logic        [       THRESHOLDS-1:0][AMP_W-1:0] active_threshold_r;
  logic        [           WINDOW_W:0]            active_window_len_r;
  logic        [                 15:0]            active_quiescent_r;
  logic        [          SHIFT_W-1:0]            active_shift_r;
  logic        [        MAX_ZONES-1:0]            active_zone_enable_r;
  logic                                           frame_taken_r;
  logic                                           cfg_swap;
  logic                                           window_cfg_changed;
  logic                                           pipe_empty;
  logic                                           frame_take;
  logic                                           histogram;
  logic        [          COUNT_W-1:0]            gate_count;
  logic        [           WINDOW_W:0]            window_frames;

  // input stage, waits for the histogram
  logic                                           in_valid_r;
  logic                                           in_sent_r;
  logic                                           in_done_r;
  logic                                           in_abort_r;
  logic                                           in_low_count_r;
  logic                                           in_lock_r;
  logic                                           in_clear_r;
  logic        [            ACC_W-1:0]            in_weight_r;
  frame_result_t                                  in_result_r;
  logic signed [           DIFF_W-1:0]            in_offset;
  logic        [           DIFF_W-1:0]            in_bin_wide;
  logic                                           in_below;
  logic                                           in_above;
  logic                                           in_bin_over;
  logic                                           in_irregular;
  logic                                           in_admit;
  logic                                           in_go;
  logic                                           in_free;

  // histogram engine
  logic                                           hist_req_valid;
  logic                                           hist_req_ready;
  logic                                           hist_done;
  logic                                           hist_learning;
  logic        [       THRESHOLDS-1:0][HIST_BIN_W-1:0] hist_cut;
  logic        [       THRESHOLDS-1:0][THR_W-1:0] threshold;

  // flags, thresholds and hysteresis offsets
  logic                                           prep_valid_r;
  logic                                           prep_abort_r;
  frame_result_t                                  prep_result_r;
  logic        [       THRESHOLDS-1:0][THR_W-1:0] prep_threshold_r;
  logic signed [            THR_W-1:0]            prep_amp_r;
  logic signed [            THR_W-1:0]            prep_inline_r;
  logic signed [            THR_W-1:0]            prep_inline_low_r;
  logic signed [            THR_W-1:0]            prep_inline_high_r;
  logic        [         REJECT_W-1:0]            prep_flags_nxt;
  logic signed [            AMP_W-1:0]            inline_amp;
  logic                                           prep_go;
  logic                                           prep_free;

  // threshold compares
  logic                                           cmp_valid_r;
  logic                                           cmp_abort_r;
  frame_result_t                                  cmp_result_r;
  logic        [       THRESHOLDS-1:0]            cmp_mid_r;
  logic        [       THRESHOLDS-1:0]            cmp_inline_r;
  logic        [       THRESHOLDS-1:0]            cmp_low_r;
  logic        [       THRESHOLDS-1:0]            cmp_high_r;
  logic        [       THRESHOLDS-1:0]            cmp_mid_nxt;
  logic        [       THRESHOLDS-1:0]            cmp_inline_nxt;
  logic        [       THRESHOLDS-1:0]            cmp_low_nxt;
  logic        [       THRESHOLDS-1:0]            cmp_high_nxt;
  logic        [       THRESHOLDS-1:0]            threshold_on;
  logic                                           cmp_go;
  logic                                           cmp_free;

  // gate counts
  logic                                           cnt_valid_r;
  logic                                           cnt_abort_r;
  frame_result_t                                  cnt_result_r;
  logic        [           GATE_W-1:0]            cnt_gate_r;
  logic        [           GATE_W-1:0]            cnt_gate_inline_r;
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
  frame_result_t                                  out_result_r;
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
  assign in_go = in_valid_r && in_done_r && prep_free;
  assign in_free = !in_valid_r || in_go;

  // A frame of a new epoch waits until the older frames have left the compare
  // stages, so every stage can read the active copy instead of carrying it.
  assign pipe_empty = !(in_valid_r || prep_valid_r || cmp_valid_r || cnt_valid_r);
  assign o_frame_ready = run_r && in_free && ((i_frame.epoch == active_epoch_r) || pipe_empty);
  assign frame_take = i_frame_valid && o_frame_ready;
  assign cfg_swap = frame_take && (i_frame.epoch != active_epoch_r);

  // a new bin mapping or window length empties the window
  assign window_cfg_changed = (i_frame_cfg.window_len != active_window_len_r) ||
      (i_frame_cfg.amp_min != active_amp_min_r) || (i_frame_cfg.hist_shift != active_shift_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      active_epoch_r <= 1'b0;
      active_count_r <= COUNT_RESET;
      active_reject_en_r <= 1'b0;
      active_pred_en_r <= 1'b0;
      active_mode_r <= GATE_MODE_FIXED;
      active_delay_r <= '0;
      active_hysteresis_r <= '0;
      active_amp_min_r <= AMP_MIN_RESET;
      active_amp_max_r <= AMP_MAX_RESET;
      active_threshold_r <= '0;
      active_window_len_r <= '0;
      active_quiescent_r <= '0;
      active_shift_r <= '0;
      active_zone_enable_r <= '0;
      frame_taken_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
      frame_taken_r <= cfg_swap;
      if (cfg_swap) begin
        active_epoch_r <= i_frame.epoch;
        active_count_r <= i_frame_cfg.gate_count;
        active_reject_en_r <= i_frame_cfg.reject_en;
        active_pred_en_r <= i_frame_cfg.pred_en;
        active_mode_r <= i_frame_cfg.gate_mode;
        active_delay_r <= i_frame_cfg.delay_comp;
        active_hysteresis_r <= i_frame_cfg.hysteresis;
        active_amp_min_r <= i_frame_cfg.amp_min;
        active_amp_max_r <= i_frame_cfg.amp_max;
        active_threshold_r <= i_frame_cfg.threshold;
        active_window_len_r <= i_frame_cfg.window_len;
        active_quiescent_r <= i_frame_cfg.quiescent;
        active_shift_r <= i_frame_cfg.hist_shift;
        active_zone_enable_r <= i_frame_cfg.zone_enable;
      end
    end
  end

  assign o_frame_taken = frame_taken_r;

  // mode 2 has a single threshold and two gates
  assign histogram = (active_mode_r == GATE_MODE_EQUAL) || (active_mode_r == GATE_MODE_QUIESCENT);
  assign gate_count = (active_mode_r == GATE_MODE_QUIESCENT) ? COUNT_W'(2) : active_count_r;

  always_comb begin
    if (active_window_len_r == '0) begin
      window_frames = (WINDOW_W + 1)'(1);
    end else if (active_window_len_r > (WINDOW_W + 1)'(WINDOW_MAX)) begin
      window_frames = (WINDOW_W + 1)'(WINDOW_MAX);
    end else begin
      window_frames = active_window_len_r[WINDOW_W:0];
    end
  end

  // input stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      in_sent_r  <= 1'b0;
      in_done_r  <= 1'b0;
    end else begin
      if (in_free) begin
        in_valid_r <= frame_take;
        in_sent_r  <= 1'b0;
        in_done_r  <= 1'b0;
      end else begin
        if (hist_req_valid && hist_req_ready) begin
          in_sent_r <= 1'b1;
        end
        if (hist_done) begin
          in_done_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (frame_take) begin
      in_abort_r <= i_frame.abort;
      in_low_count_r <= i_frame.low_count;
      in_lock_r <= i_frame.lock;
      in_clear_r <= i_frame.abort || i_frame.clear_window || (cfg_swap && window_cfg_changed);
      in_weight_r <= i_frame.weight;
      in_result_r <= '{
          frame: i_frame.frame,
          stamp: '0,
          retro_gate: '0,
          inline_gate: '0,
          reject: '0,
          combined: i_frame.combined,
          amplitude: i_frame.amplitude,
          pred: i_pred,
          zone_enable: '0,
          polarity: i_frame.polarity,
          disagree: i_frame.disagree
      };
    end
  end

  // amplitude bin and range
  assign in_offset = DIFF_W'(in_result_r.amplitude) - DIFF_W'(active_amp_min_r);
  assign in_bin_wide = DIFF_W'($unsigned(in_offset) >> active_shift_r);
  assign in_below = in_offset[DIFF_W-1];
  assign in_above = in_result_r.amplitude > active_amp_max_r;
  assign in_bin_over = in_bin_wide[DIFF_W-1:HIST_BIN_W] != '0;
  assign in_irregular = active_pred_en_r && in_result_r.pred.irregular;
  // a frame in a polarity lock phase is kept out of the window
  assign in_admit = histogram && !in_abort_r && !in_low_count_r && !in_lock_r && !in_irregular &&
      !in_below && !in_above && !in_bin_over;

  assign hist_req_valid = in_valid_r && !in_sent_r;

  fw_gate_hist u_hist (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req_valid   (hist_req_valid),
      .o_req_ready   (hist_req_ready),
      .i_req_clear   (in_clear_r),
      .i_req_admit   (in_admit),
      .i_req_bin     (in_bin_wide[HIST_BIN_W-1:0]),
      .i_req_weight  (in_weight_r),
      .i_req_descend (histogram && !in_abort_r),
      .i_req_cuts    (SLOT_W'(gate_count - 1'b1)),
      .i_req_single  (active_mode_r == GATE_MODE_QUIESCENT),
      .i_req_gates   (active_count_r),
      .i_req_fraction(active_quiescent_r),
      .i_req_window  (window_frames),
      .o_done        (hist_done),
      .o_learning    (hist_learning),
      .o_cut         (hist_cut)
  );

  // thresholds of the frame, sign-extended fixed ones or cuts placed on the amplitude axis
  always_comb begin
    for (int i = 0; i < THRESHOLDS; i++) begin
      if (histogram) begin
        threshold[i] = THR_W'(active_amp_min_r) + (THR_W'(hist_cut[i]) << active_shift_r);
      end else begin
        threshold[i] = THR_W'($signed(active_threshold_r[i]));
      end
    end
  end

  // reject flags, hysteresis offsets and marker fields
  assign inline_amp = active_pred_en_r ? in_result_r.pred.pred_amplitude : in_result_r.amplitude;

  always_comb begin
    prep_flags_nxt = '0;
    prep_flags_nxt[REJECT_LOW_COUNT] = in_low_count_r;
    prep_flags_nxt[REJECT_IRREGULAR] = in_irregular;
    prep_flags_nxt[REJECT_RANGE] = in_below || in_above || (histogram && in_bin_over);
    prep_flags_nxt[REJECT_LEARNING] = histogram && hist_learning;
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
      prep_result_r <= in_result_r;
      prep_result_r.stamp <= in_result_r.frame - FRAME_W'(active_delay_r);
      prep_result_r.reject <= prep_flags_nxt;
      prep_result_r.zone_enable <= active_zone_enable_r;
      prep_threshold_r <= threshold;
      prep_amp_r <= THR_W'(in_result_r.amplitude);
      prep_inline_r <= THR_W'(inline_amp);
      prep_inline_low_r <= THR_W'(inline_amp) - THR_W'({1'b0, active_hysteresis_r});
      prep_inline_high_r <= THR_W'(inline_amp) + THR_W'({1'b0, active_hysteresis_r});
    end
  end

  // fifteen compares per amplitude, thresholds beyond G-1 masked
  always_comb begin
    for (int i = 0; i < THRESHOLDS; i++) begin
      threshold_on[i] = (COUNT_W'(i + 1) < gate_count);
      cmp_mid_nxt[i] = threshold_on[i] && ($signed(prep_threshold_r[i]) <= prep_amp_r);
      cmp_inline_nxt[i] = threshold_on[i] && ($signed(prep_threshold_r[i]) <= prep_inline_r);
      cmp_low_nxt[i] = threshold_on[i] && ($signed(prep_threshold_r[i]) <= prep_inline_low_r);
      cmp_high_nxt[i] = threshold_on[i] && ($signed(prep_threshold_r[i]) <= prep_inline_high_r);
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
      cmp_result_r <= prep_result_r;
      cmp_mid_r <= cmp_mid_nxt;
      cmp_inline_r <= cmp_inline_nxt;
      cmp_low_r <= cmp_low_nxt;
      cmp_high_r <= cmp_high_nxt;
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
      cnt_result_r <= cmp_result_r;
      cnt_gate_r <= count_ones(cmp_mid_r);
      cnt_gate_inline_r <= count_ones(cmp_inline_r);
      cnt_gate_low_r <= count_ones(cmp_low_r);
      cnt_gate_high_r <= count_ones(cmp_high_r);
    end
  end

  // The inline gate rises only if the amplitude lowered by the hysteresis still
  // reaches the higher gate, and falls only if the raised amplitude does not.
  assign rejected  = active_reject_en_r && (cnt_result_r.reject != '0);
  assign retro_nxt = rejected ? GATE_REJECT : cnt_gate_r;

  always_comb begin
    if (rejected) begin
      inline_nxt = GATE_REJECT;
    end else if (direct_r) begin
      inline_nxt = cnt_gate_inline_r;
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
      reject_r <= cnt_go && !cnt_abort_r && (cnt_result_r.reject != '0);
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

  // marker request and frame result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (out_free) begin
      out_valid_r <= cnt_go && !cnt_abort_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cnt_go && !cnt_abort_r) begin
      out_result_r <= cnt_result_r;
      out_result_r.retro_gate <= retro_nxt;
      out_result_r.inline_gate <= inline_nxt;
    end
  end

  assign o_marker_valid = out_valid_r;
  assign o_marker = '{
          frame: out_result_r.stamp,
          retro_gate: out_result_r.retro_gate,
          inline_gate: out_result_r.inline_gate,
          reject: out_result_r.reject,
          amplitude: out_result_r.amplitude
      };

  assign o_result_valid = out_valid_r && i_marker_ready;
  assign o_result = out_result_r;

`ifndef SYNTHESIS
  // handshakes hold until taken
  a_frame_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_frame_valid && !o_frame_ready |=> i_frame_valid && $stable(
      i_frame
  ) && $stable(
      i_pred
  ));
  a_marker_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_marker_valid && !i_marker_ready |=> o_marker_valid && $stable(
      o_marker
  ));

  // the active copy never changes under a frame in flight
  a_swap_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cfg_swap |-> pipe_empty);

  // one histogram request per frame, finished before the frame moves on
  a_hist_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hist_done |-> in_valid_r && in_sent_r && !in_done_r);

  // a frame of a polarity lock phase is never admitted
  a_lock_not_admitted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hist_req_valid && in_lock_r |-> !in_admit);

  // one result per marker request taken
  a_result_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_result_valid |-> o_marker_valid && (o_marker.frame == o_result.stamp));

  // gates stay below the gate count or are the reject gate
  a_inline_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cnt_go && !cnt_abort_r |->
      (inline_nxt == GATE_REJECT) || (COUNT_W'(inline_nxt) < gate_count));
  a_retro_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cnt_go && !cnt_abort_r |->
      (retro_nxt == GATE_REJECT) || (COUNT_W'(retro_nxt) < gate_count));

`endif

endmodule

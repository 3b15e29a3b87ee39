module fw_cond_polarity
  import fw_pkg::*;
  import fw_reg_pkg::*;
#(
    parameter int ZONES = 16,
    localparam int ZONE_IDX_W = $clog2(ZONES)
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_take,
    input  logic        [          ZONES-1:0] i_cfg_auto,
    input  logic                              i_cfg_rearm,
    input  logic                              i_cfg_ref_sign,
    input  logic        [   POL_CTRL_K_W-1:0] i_cfg_k,
    input  logic        [ POL_LOCK_LEN_W-1:0] i_cfg_lock_len,
    input  logic        [POL_LOCK_HOLD_W-1:0] i_cfg_hold,
    input  logic        [POL_LOCK_RHO2_W-1:0] i_cfg_rho2,
    input  logic        [               31:0] i_cfg_floor,
    input  logic                              i_frame_start,
    input  logic        [          ZONES-1:0] i_polarity,
    input  logic        [          ZONES-1:0] i_polarity_changed,
    input  logic                              i_frame_end,
    input  logic                              i_scan_end,
    output logic        [          ZONES-1:0] o_auto_changed,
    output logic        [          ZONES-1:0] o_vector,
    output logic                              o_lock,
    output logic        [          ZONES-1:0] o_disagree,
    output logic                              o_rearm,
    output logic        [          ZONES-1:0] o_effective,
    input  logic                              i_step_valid,
    input  logic        [     ZONE_IDX_W-1:0] i_step_zone,
    input  logic                              i_step_enabled,
    input  logic                              i_step_below,
    input  logic                              i_step_first,
    input  logic signed [       SAMPLE_W-1:0] i_step_a,
    input  logic signed [       SAMPLE_W-1:0] i_step_v,
    output logic                              o_busy,
    output logic                              o_event_valid,
    output logic        [         ZONE_W-1:0] o_event_zone,
    output logic                              o_event_flip
);

  localparam int MEAN_W = POL_MEAN_W;
  localparam int MEAN_STEP_W = MEAN_W + 1;
  localparam int MOMENT_W = POL_MOMENT_W;
  localparam int WARM_W = POL_WARM_W;
  localparam int TERM_W = POL_TERM_W;
  localparam int WRONG_W = POL_LOCK_HOLD_W;
  localparam int ROW_W = 2 * MEAN_W;
  localparam int INPUT_W = 2 * SAMPLE_W;
  localparam int DEV_W = SAMPLE_W + 1;
  localparam int DIFF_W = MOMENT_W + 2;
  localparam int MAG_W = MOMENT_W - 1;
  localparam int SHIFT_W = $clog2(MOMENT_W - TERM_W + 1);
  localparam int EDGE_W = 2 * TERM_W + POL_LOCK_RHO2_W;
  localparam int DIGITS = POL_LOCK_RHO2_W / 2;
  localparam int FLOOR_CMP_W = MOMENT_W + 1;

  // a shifted variance keeps at least this many significant bits, or the zone makes no test
  localparam int VAR_BITS = 12;
  localparam logic signed [TERM_W-1:0] VAR_MIN = TERM_W'(1) << VAR_BITS;

  // The five products of a zone share one multiplier, and the state rows give one read and one
  // write a cycle, so a zone is issued every five cycles and each use of a shared unit sits at
  // its own offset from the issue, modulo 5. Issues keep to that grid while a zone is in flight.
  localparam int CADENCE = 5;
  localparam int GAP_W = $clog2(CADENCE);
  localparam int T_DEV_A = 1;
  localparam int T_DEV_V = 2;
  localparam int T_MUL_AA = 2;
  localparam int T_MUL_AV = 3;
  localparam int T_MUL_VV = 4;
  localparam int T_TERM_AA = 5;
  localparam int T_TERM_AV = 6;
  localparam int T_TERM_VV = 7;
  localparam int T_SHIFT_AV = 8;
  localparam int T_SHIFT_VV = 9;
  localparam int T_MUL_PP = 10;
  localparam int T_MUL_CC = 11;
  localparam int T_SUM_CC = 12;
  localparam int T_EDGE = 13;
  localparam int T_WRONG_RD = 16;
  localparam int T_DECIDE = 17;
  localparam int STAGES = T_DECIDE + 1;

  // state rows of a zone; the warm-up count sits in the spare bits of the Saa row
  localparam int ROWS = 5;
  localparam int ROW_IDX_W = $clog2(ROWS);
  localparam logic [ROW_IDX_W-1:0] ROW_MEAN = 0;
  localparam logic [ROW_IDX_W-1:0] ROW_AA = 1;
  localparam logic [ROW_IDX_W-1:0] ROW_AV = 2;
  localparam logic [ROW_IDX_W-1:0] ROW_VV = 3;
  localparam logic [ROW_IDX_W-1:0] ROW_WRONG = 4;
  localparam int STATE_AW = ROW_IDX_W + ZONE_IDX_W;

  // The inputs wait in a register file macro padded to its 128 rows. At 16 rows of 48 bits the
  // RAM wrapper would build flops, with an enable and a read mux on every bit.
  localparam int INPUT_DEPTH = 128;
  localparam int INPUT_AW = $clog2(INPUT_DEPTH);

  localparam logic signed [DEV_W-1:0] DEV_MAX = DEV_W'(SAMPLE_MAX);
  localparam logic signed [DEV_W-1:0] DEV_MIN = DEV_W'(SAMPLE_MIN);

  function automatic logic signed [SAMPLE_W-1:0] sat_dev(input logic signed [DEV_W-1:0] value);
    if (value > DEV_MAX) begin
      return SAMPLE_MAX;
    end else if (value < DEV_MIN) begin
      return SAMPLE_MIN;
    end
    return SAMPLE_W'(value);
  endfunction

  // active settings
  logic        [           ZONES-1:0] auto_r;
  logic                               ref_sign_r;
  logic        [    POL_CTRL_K_W-1:0] shift_k_r;
  logic        [  POL_LOCK_LEN_W-1:0] lock_len_r;
  logic        [ POL_LOCK_HOLD_W-1:0] hold_r;
  logic        [ POL_LOCK_RHO2_W-1:0] rho2_r;
  logic        [                31:0] floor_r;

  // frame vector, lock phase and clears
  logic        [           ZONES-1:0] auto_next;
  logic        [           ZONES-1:0] commit_changed;
  logic                               rearm;
  logic        [  POL_LOCK_LEN_W-1:0] lock_count_next;
  logic        [  POL_LOCK_LEN_W-1:0] lock_len_next;
  logic                               lock_done_next;
  logic        [           ZONES-1:0] vector_next;
  logic        [           ZONES-1:0] frame_clear;
  logic                               scan_start_r;
  logic        [           ZONES-1:0] vector_r;
  logic        [           ZONES-1:0] effective_r;
  logic        [  POL_LOCK_LEN_W-1:0] lock_count_r;
  logic                               lock_r;
  logic                               lock_done_r;
  logic                               rearm_r;
  logic        [           ZONES-1:0] flips_r;
  logic        [           ZONES-1:0] disagree_r;

  // issue
  logic        [           ZONES-1:0] pending_r;
  logic        [           ZONES-1:0] valid_r;
  logic        [           GAP_W-1:0] gap_r;
  logic                               candidate;
  logic                               take_input;
  logic                               first_clear;
  logic                               issue;
  logic        [      ZONE_IDX_W-1:0] issue_zone;

  // zone tokens, live[t] for the zone at offset t from its issue
  logic        [          STAGES-1:0] live;
  logic        [          STAGES-1:1] live_r;
  logic        [      ZONE_IDX_W-1:0] zone_r          [1:STAGES-1];
  logic        [          STAGES-1:1] fresh_r;

  // state and input rows
  logic                               state_rd_en;
  logic        [        STATE_AW-1:0] state_rd_addr;
  logic        [           ROW_W-1:0] state_rd_data;
  logic        [           ROW_W-1:0] state_row;
  logic                               state_wr_en;
  logic        [        STATE_AW-1:0] state_wr_addr;
  logic        [           ROW_W-1:0] state_wr_data;
  logic        [         INPUT_W-1:0] input_rd_data;

  // deviations from the means
  logic signed [        SAMPLE_W-1:0] dev_in;
  logic signed [          MEAN_W-1:0] dev_mean;
  logic signed [           DEV_W-1:0] dev_raw;
  logic signed [     MEAN_STEP_W-1:0] mean_diff;
  logic signed [        SAMPLE_W-1:0] dev_a_r;
  logic signed [        SAMPLE_W-1:0] dev_v_r;
  logic signed [     MEAN_STEP_W-1:0] mean_diff_r;
  logic signed [          MEAN_W-1:0] mean_v_r;
  logic signed [          MEAN_W-1:0] mean_a_next_r;

  // shared multiplier, difference and leaky step
  logic        [          TERM_W-1:0] mul_a;
  logic        [          TERM_W-1:0] mul_b;
  logic        [          DIFF_W-1:0] mul_sum;
  logic        [          DIFF_W-1:0] mul_carry;
  logic        [          DIFF_W-1:0] mul_sum_r;
  logic        [          DIFF_W-1:0] mul_carry_r;
  logic signed [        MOMENT_W-1:0] moment_old;
  logic        [          DIFF_W-1:0] old_inverted;
  logic        [          DIFF_W-1:0] diff_sum;
  logic        [          DIFF_W-1:0] diff_carry;
  logic signed [          DIFF_W-1:0] diff_r;
  logic signed [        MOMENT_W-1:0] moment_old_r;
  logic                               leak_mean;
  logic signed [          DIFF_W-1:0] leak_diff;
  logic signed [        MOMENT_W-1:0] leak;
  logic        [          WARM_W-1:0] warm_old;
  logic        [          WARM_W-1:0] warm_limit;
  logic        [          WARM_W-1:0] warm_next_r;
  logic                               warm_full_r;

  // test terms, in the order Saa, Sav, Svv
  logic signed [        MOMENT_W-1:0] term_r;
  logic signed [        MOMENT_W-1:0] term_delay_r    [         2];
  logic        [           MAG_W-1:0] magnitude;
  logic        [           MAG_W-1:0] magnitude_r;
  logic        [           MAG_W-1:0] magnitude_all;
  logic        [         SHIFT_W-1:0] shift;
  logic        [         SHIFT_W-1:0] shift_r;
  logic signed [          TERM_W-1:0] shifted;
  logic                               term_floor_ok;
  logic                               floor_aa_r;
  logic                               var_a_kept;
  logic                               var_v_kept;
  logic                               cov_nonzero_r;
  logic                               cov_negative_r;
  logic signed [          TERM_W-1:0] var_a_r;

  // edge of the rho^2 test, one Booth digit of RHO2 a cycle
  logic        [          DIGITS-1:0] edge_step;
  logic        [                 2:0] digit_bits;
  logic                               digit_once;
  logic                               digit_twice;
  logic                               digit_negative;
  logic signed [        MOMENT_W-1:0] var_product_r;
  logic        [          EDGE_W-1:0] edge_row;
  logic        [          EDGE_W-1:0] edge_acc;
  logic signed [          EDGE_W-1:0] edge_r;

  // flags carried to the decision
  logic        [T_DECIDE:T_TERM_VV+1] ready_r;
  logic        [T_DECIDE:T_TERM_VV+1] negative_r;

  // decision
  logic        [         WRONG_W-1:0] wrong_old;
  logic        [           WRONG_W:0] wrong_count;
  logic        [         WRONG_W-1:0] hold;
  logic                               test;
  logic                               wrong;
  logic                               fire;
  logic        [         WRONG_W-1:0] wrong_next;
  logic                               event_valid_r;
  logic        [      ZONE_IDX_W-1:0] event_zone_r;
  logic                               event_flip_r;

  // active settings, taken with the frame group
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      auto_r     <= '0;
      ref_sign_r <= 1'b0;
      shift_k_r  <= '0;
      lock_len_r <= '0;
      hold_r     <= '0;
      rho2_r     <= '0;
      floor_r    <= '0;
    end else if (i_take) begin
      auto_r     <= i_cfg_auto;
      ref_sign_r <= i_cfg_ref_sign;
      shift_k_r  <= i_cfg_k;
      lock_len_r <= i_cfg_lock_len;
      hold_r     <= i_cfg_hold;
      rho2_r     <= i_cfg_rho2;
      floor_r    <= i_cfg_floor;
    end
  end

  assign o_auto_changed = i_cfg_auto ^ auto_r;

  // frame start: the vector of the frame, its lock phase and the zones to clear
  // A commit that changes POLARITY[z] or AUTO[z] sets the bit of z, so it wins over a flip that
  // the frame before decided.
  assign auto_next = i_take ? i_cfg_auto : auto_r;
  assign commit_changed = i_take ? (o_auto_changed | i_polarity_changed) : '0;
  assign rearm = i_take && i_cfg_rearm;
  assign lock_count_next = (scan_start_r || rearm) ? '0 : lock_count_r;
  assign lock_len_next = i_take ? i_cfg_lock_len : lock_len_r;
  assign lock_done_next = (scan_start_r || rearm) ? 1'b0 : lock_done_r;
  assign vector_next = scan_start_r ? i_polarity
      : ((effective_r & ~commit_changed) | (i_polarity & commit_changed));
  assign frame_clear = scan_start_r ? '1 : (commit_changed | (rearm ? auto_next : '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_start_r <= 1'b1;
      vector_r     <= '0;
      effective_r  <= '0;
      lock_count_r <= '0;
      lock_r       <= 1'b0;
      lock_done_r  <= 1'b0;
      rearm_r      <= 1'b0;
      flips_r      <= '0;
      disagree_r   <= '0;
    end else begin
      if (i_frame_start) begin
        scan_start_r <= 1'b0;
        vector_r <= vector_next;
        lock_count_r <= lock_count_next;
        lock_r <= (auto_next != '0) && !lock_done_next && (lock_count_next < lock_len_next);
        // the flag stands for the end of this frame, and only the next frame start reads it
        lock_done_r <= lock_done_next || ((auto_next != '0) && (lock_count_next >= lock_len_next));
        rearm_r <= rearm;
      end else if (i_scan_end) begin
        scan_start_r <= 1'b1;
      end

      // flips apply from the next frame
      if (i_frame_end) begin
        effective_r  <= vector_r ^ flips_r;
        lock_count_r <= (lock_count_r == '1) ? lock_count_r : lock_count_r + 1'b1;
        flips_r      <= '0;
        disagree_r   <= '0;
      end else if (event_valid_r) begin
        flips_r[event_zone_r]    <= flips_r[event_zone_r] || event_flip_r;
        disagree_r[event_zone_r] <= disagree_r[event_zone_r] || !event_flip_r;
      end
    end
  end

  assign o_vector    = vector_r;
  assign o_lock      = lock_r;
  assign o_disagree  = disagree_r;
  assign o_rearm     = rearm_r;
  assign o_effective = effective_r;

  // entry from the zone step stage
  assign candidate   = i_step_valid && i_step_enabled && !i_step_below && auto_r[i_step_zone];
  assign take_input  = candidate && !i_step_first;
  assign first_clear = candidate && i_step_first;

  fw_ram_1r1w #(
      .WIDTH(INPUT_W),
      .DEPTH(INPUT_DEPTH),
      .HOLD (1'b0)
  ) u_input (
      .i_clk    (i_clk),
      .i_wr_en  (take_input),
      .i_wr_addr(INPUT_AW'(i_step_zone)),
      .i_wr_data({i_step_a, i_step_v}),
      .i_rd_en  (issue || live[T_DEV_A]),
      .i_rd_addr(INPUT_AW'(issue ? issue_zone : zone_r[T_DEV_A])),
      .o_rd_data(input_rd_data)
  );

  // issue, lowest pending zone first, which is zone order
  always_comb begin
    issue_zone = '0;
    for (int z = ZONES - 1; z >= 0; z--) begin
      if (pending_r[z]) begin
        issue_zone = ZONE_IDX_W'(z);
      end
    end
  end

  assign issue = (pending_r != '0) && (gap_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      valid_r   <= '0;
      gap_r     <= '0;
    end else begin
      for (int z = 0; z < ZONES; z++) begin
        if (take_input && (i_step_zone == ZONE_IDX_W'(z))) begin
          pending_r[z] <= 1'b1;
        end else if (issue && (issue_zone == ZONE_IDX_W'(z))) begin
          pending_r[z] <= 1'b0;
        end

        if ((i_frame_start && frame_clear[z])
            || (first_clear && (i_step_zone == ZONE_IDX_W'(z)))) begin
          valid_r[z] <= 1'b0;
        end else if (issue && (issue_zone == ZONE_IDX_W'(z))) begin
          valid_r[z] <= 1'b1;
        end
      end

      // an open slot stays open only while no zone is in flight
      if (gap_r != '0) begin
        gap_r <= gap_r - 1'b1;
      end else if (issue || (live_r != '0)) begin
        gap_r <= GAP_W'(CADENCE - 1);
      end
    end
  end

  // zone tokens
  assign live = {live_r, issue};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      live_r <= live[STAGES-2:0];
    end
  end

  always_ff @(posedge i_clk) begin
    zone_r[1]  <= issue_zone;
    fresh_r[1] <= !valid_r[issue_zone];
    for (int t = 2; t < STAGES; t++) begin
      zone_r[t]  <= zone_r[t-1];
      fresh_r[t] <= fresh_r[t-1];
    end
  end

  // state rows, every read and write at its own offset
  always_comb begin
    state_rd_en   = 1'b1;
    state_rd_addr = {ROW_MEAN, issue_zone};
    if (live[T_MUL_AA]) begin
      state_rd_addr = {ROW_AA, zone_r[T_MUL_AA]};
    end else if (live[T_MUL_AV]) begin
      state_rd_addr = {ROW_AV, zone_r[T_MUL_AV]};
    end else if (live[T_MUL_VV]) begin
      state_rd_addr = {ROW_VV, zone_r[T_MUL_VV]};
    end else if (live[T_WRONG_RD]) begin
      state_rd_addr = {ROW_WRONG, zone_r[T_WRONG_RD]};
    end else if (!issue) begin
      state_rd_en = 1'b0;
    end
  end

  // The low bits of every row but the mean row come from the leaky step, and the rows leave
  // unused bits as written, so the data needs a select only in its top half.
  always_comb begin
    state_wr_en   = 1'b1;
    state_wr_addr = {ROW_MEAN, zone_r[T_MUL_AV]};
    if (live[T_MUL_VV]) begin
      state_wr_addr = {ROW_AA, zone_r[T_MUL_VV]};
    end else if (live[T_TERM_AA]) begin
      state_wr_addr = {ROW_AV, zone_r[T_TERM_AA]};
    end else if (live[T_TERM_AV]) begin
      state_wr_addr = {ROW_VV, zone_r[T_TERM_AV]};
    end else if (live[T_DECIDE]) begin
      state_wr_addr = {ROW_WRONG, zone_r[T_DECIDE]};
    end else if (!live[T_MUL_AV]) begin
      state_wr_en = 1'b0;
    end

    state_wr_data = {warm_next_r, leak};
    if (live[T_MUL_AV]) begin
      state_wr_data[ROW_W-1:MEAN_W] = mean_a_next_r;
    end else if (live[T_DECIDE]) begin
      state_wr_data[ROW_W-1-:WRONG_W] = wrong_next;
    end
  end

  fw_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(ROWS << ZONE_IDX_W),
      .HOLD (1'b0)
  ) u_state (
      .i_clk    (i_clk),
      .i_wr_en  (state_wr_en),
      .i_wr_addr(state_wr_addr),
      .i_wr_data(state_wr_data),
      .i_rd_en  (state_rd_en),
      .i_rd_addr(state_rd_addr),
      .o_rd_data(state_rd_data)
  );

  // a cleared zone reads 0 in every row until its pass has written them all
  assign state_row = ((live[T_DEV_A] && fresh_r[T_DEV_A]) || (live[T_MUL_AV] && fresh_r[T_MUL_AV])
      || (live[T_MUL_VV] && fresh_r[T_MUL_VV]) || (live[T_TERM_AA] && fresh_r[T_TERM_AA])
      || (live[T_DECIDE] && fresh_r[T_DECIDE])) ? '0 : state_rd_data;

  // deviation of a, then of v, from the mean before this frame
  // (x << 8) - M equals ((x - (M >>> 8)) << 8) - (M mod 256), so the step of the mean takes the
  // unsaturated deviation with a borrow instead of a second subtraction.
  assign dev_in = live[T_DEV_A] ? input_rd_data[INPUT_W-1-:SAMPLE_W] : input_rd_data[SAMPLE_W-1:0];
  assign dev_mean = live[T_DEV_A] ? state_row[ROW_W-1-:MEAN_W] : mean_v_r;
  assign dev_raw = DEV_W'(dev_in) - DEV_W'(dev_mean >>> POL_MEAN_FRAC);
  assign mean_diff = {
    DEV_W'(dev_raw - DEV_W'(dev_mean[POL_MEAN_FRAC-1:0] != '0)),
    POL_MEAN_FRAC'(-dev_mean[POL_MEAN_FRAC-1:0])
  };

  always_ff @(posedge i_clk) begin
    if (live[T_DEV_A]) begin
      dev_a_r <= sat_dev(dev_raw);
    end else if (live[T_SHIFT_AV]) begin
      dev_a_r <= shifted;
    end
    if (live[T_DEV_V]) begin
      dev_v_r <= sat_dev(dev_raw);
    end else if (live[T_SHIFT_VV]) begin
      dev_v_r <= shifted;
    end
  end

  always_ff @(posedge i_clk) begin
    mean_diff_r   <= mean_diff;
    mean_v_r      <= state_row[MEAN_W-1:0];
    mean_a_next_r <= leak[MEAN_W-1:0];
  end

  // multiplier operands: the three deviation products, then the product of the variances and
  // the squared covariance, whose terms take the deviation registers once the zone after has
  // read them
  assign mul_a = live[T_MUL_VV] ? dev_v_r : (live[T_MUL_PP] ? var_a_r : dev_a_r);
  assign mul_b = (live[T_MUL_AV] || live[T_MUL_VV] || live[T_MUL_PP]) ? dev_v_r : dev_a_r;

  fw_booth_csa #(
      .TERMS(1),
      .A_W  (TERM_W),
      .B_W  (TERM_W),
      .OUT_W(DIFF_W)
  ) u_mul (
      .i_a    (mul_a),
      .i_b    (mul_b),
      .o_sum  (mul_sum),
      .o_carry(mul_carry)
  );

  always_ff @(posedge i_clk) begin
    mul_sum_r   <= mul_sum;
    mul_carry_r <= mul_carry;
  end

  // product minus the old average, the product of the variances alone, then the squared
  // covariance minus the top digit of RHO2 times that product
  always_comb begin
    moment_old = '0;
    if (live[T_MUL_AV] || live[T_MUL_VV] || live[T_TERM_AA]) begin
      moment_old = state_row[MOMENT_W-1:0];
    end else if (live[T_SUM_CC] && rho2_r[POL_LOCK_RHO2_W-1]) begin
      moment_old = diff_r[MOMENT_W-1:0];
    end
  end
  assign old_inverted = ~DIFF_W'(moment_old);
  assign diff_sum = mul_sum_r ^ mul_carry_r ^ old_inverted;
  assign diff_carry = (((mul_sum_r & mul_carry_r) | (mul_sum_r & old_inverted)
      | (mul_carry_r & old_inverted)) << 1) | DIFF_W'(1);

  always_ff @(posedge i_clk) begin
    diff_r <= signed'(diff_sum) + signed'(diff_carry);
    if (live[T_DEV_A]) begin
      moment_old_r <= MOMENT_W'(state_row[ROW_W-1-:MEAN_W]);
    end else if (live[T_DEV_V]) begin
      moment_old_r <= MOMENT_W'(mean_v_r);
    end else begin
      moment_old_r <= moment_old;
    end
  end

  // leaky step of the two means, then of the three moments
  // A step stays between the old average and its target, so the result fits the average.
  assign leak_mean = live[T_MUL_AA] || live[T_MUL_AV];
  assign leak_diff = leak_mean ? DIFF_W'(mean_diff_r) : diff_r;
  assign leak = MOMENT_W'(DIFF_W'(moment_old_r) + (leak_diff >>> shift_k_r));

  // warm-up count
  assign warm_old = state_row[ROW_W-1-:WARM_W];
  assign warm_limit = WARM_W'(1) << shift_k_r;

  always_ff @(posedge i_clk) begin
    if (live[T_MUL_AV]) begin
      warm_next_r <= (warm_old >= warm_limit) ? warm_limit : warm_old + 1'b1;
      warm_full_r <= (warm_old + 1'b1 >= warm_limit);
    end
  end

  // common shift from all three terms, then each term shifted in turn
  always_ff @(posedge i_clk) begin
    term_r          <= leak;
    term_delay_r[0] <= term_r;
    term_delay_r[1] <= term_delay_r[0];
  end

  assign magnitude = MAG_W'(term_r ^ {MOMENT_W{term_r[MOMENT_W-1]}});
  assign magnitude_all = magnitude_r | magnitude;

  always_comb begin
    shift = '0;
    for (int bit_index = TERM_W - 1; bit_index < MAG_W; bit_index++) begin
      if (magnitude_all[bit_index]) begin
        shift = SHIFT_W'(bit_index - TERM_W + 2);
      end
    end
  end

  // the shift leaves every term within TERM_W bits signed, so the top bits are sign copies
  assign shifted = TERM_W'(term_delay_r[1] >>> (live[T_TERM_VV] ? shift : shift_r));
  assign term_floor_ok = FLOOR_CMP_W'(term_r) >= signed'(FLOOR_CMP_W'(floor_r));

  always_ff @(posedge i_clk) begin
    if (live[T_TERM_AA]) begin
      magnitude_r <= magnitude;
      floor_aa_r  <= term_floor_ok;
    end else if (live[T_TERM_AV]) begin
      magnitude_r    <= magnitude_all;
      cov_nonzero_r  <= (term_r != '0);
      cov_negative_r <= term_r[MOMENT_W-1];
    end
    if (live[T_TERM_VV]) begin
      shift_r <= shift;
      var_a_r <= shifted;
    end
  end

  // pa is checked from its register at T_SHIFT_AV and pv at T_MUL_PP, off the shifter path
  assign var_a_kept = (shift_r == '0) || (var_a_r >= VAR_MIN);
  assign var_v_kept = (shift_r == '0) || (dev_v_r >= VAR_MIN);

  // test flags travel with the zone to the decision
  always_ff @(posedge i_clk) begin
    ready_r[T_TERM_VV+1]    <= warm_full_r && floor_aa_r && term_floor_ok && cov_nonzero_r;
    negative_r[T_TERM_VV+1] <= cov_negative_r;
    for (int t = T_TERM_VV + 2; t <= T_DECIDE; t++) begin
      ready_r[t] <= ready_r[t-1] && ((t != T_SHIFT_AV + 1) || var_a_kept)
          && ((t != T_MUL_PP + 1) || var_v_kept);
      negative_r[t] <= negative_r[t-1];
    end
  end

  // The edge c^2 * 256 - RHO2 * pa * pv is formed from the top Booth digit of RHO2 down, by
  // Horner's rule: the difference stage gives c^2 - b7 * pa * pv, and each step multiplies by 4
  // and subtracts the next digit times pa * pv.
  always_comb begin
    edge_step = '0;
    for (int d = 0; d < DIGITS; d++) begin
      edge_step[d] = live[T_EDGE+d];
    end
    digit_bits = '0;
    for (int d = 0; d < DIGITS; d++) begin
      if (edge_step[d]) begin
        digit_bits = (d == DIGITS - 1) ? {rho2_r[1:0], 1'b0} : rho2_r[2*(DIGITS-1-d)+1-:3];
      end
    end
  end

  assign digit_once = digit_bits[1] ^ digit_bits[0];
  assign digit_twice = (digit_bits[2] && !digit_bits[1] && !digit_bits[0])
      || (!digit_bits[2] && digit_bits[1] && digit_bits[0]);
  assign digit_negative = digit_bits[2] && !(digit_bits[1] && digit_bits[0]);

  always_comb begin
    edge_row = '0;
    if (digit_once) begin
      edge_row = EDGE_W'(var_product_r);
    end else if (digit_twice) begin
      edge_row = EDGE_W'(var_product_r) << 1;
    end
    if (!digit_negative) begin
      edge_row = ~edge_row;
    end
  end

  assign edge_acc = (edge_step[0] ? EDGE_W'(diff_r) : edge_r) << 2;

  always_ff @(posedge i_clk) begin
    if (live[T_SUM_CC]) begin
      var_product_r <= diff_r[MOMENT_W-1:0];
    end
    edge_r <= signed'(edge_acc) + signed'(edge_row) + EDGE_W'(!digit_negative);
  end

  // decision
  assign wrong_old = state_row[ROW_W-1-:WRONG_W];
  assign wrong_count = WRONG_W'(wrong_old) + 1'b1;
  assign hold = (hold_r == '0) ? WRONG_W'(1) : hold_r;
  assign test = ready_r[T_DECIDE] && !edge_r[EDGE_W-1];
  assign wrong = test && (negative_r[T_DECIDE] ^ vector_r[zone_r[T_DECIDE]] ^ ref_sign_r);
  assign fire = wrong && (wrong_count >= (WRONG_W + 1)'(hold));

  always_comb begin
    wrong_next = wrong_old;
    if (fire) begin
      wrong_next = '0;
    end else if (wrong) begin
      wrong_next = WRONG_W'(wrong_count);
    end else if (test) begin
      wrong_next = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    event_zone_r <= zone_r[T_DECIDE];
    event_flip_r <= lock_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_valid_r <= 1'b0;
    end else begin
      event_valid_r <= live[T_DECIDE] && fire;
    end
  end

  assign o_event_valid = event_valid_r;
  assign o_event_zone = ZONE_W'(event_zone_r);
  assign o_event_flip = event_flip_r;
  assign o_busy = (pending_r != '0) || (live_r != '0) || event_valid_r;

`ifndef SYNTHESIS
  logic signed [EDGE_W-1:0] edge_relaxed;

  // the margin that RHO2 - 1 would leave
  assign edge_relaxed = edge_r + EDGE_W'(var_product_r);

  // every shared unit serves one zone at a time
  one_multiply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {live[T_MUL_AA], live[T_MUL_AV], live[T_MUL_VV], live[T_MUL_PP], live[T_MUL_CC]}
  ));

  one_state_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {live[0], live[T_MUL_AA], live[T_MUL_AV], live[T_MUL_VV], live[T_WRONG_RD]}
  ));

  one_state_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {live[T_MUL_AV], live[T_MUL_VV], live[T_TERM_AA], live[T_TERM_AV], live[T_DECIDE]}
  ));

  one_difference :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {live[T_MUL_AV], live[T_MUL_VV], live[T_TERM_AA], live[T_MUL_CC], live[T_SUM_CC]}
  ));

  one_leaky_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {live[T_MUL_AA], live[T_MUL_AV], live[T_MUL_VV], live[T_TERM_AA], live[T_TERM_AV]}
  ));

  one_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {live[T_TERM_VV], live[T_SHIFT_AV], live[T_SHIFT_VV]}
  ));

  one_edge_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(edge_step));

  // issues stay on the five-cycle grid
  issue_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> (live_r[CADENCE-1:1] == '0));

  // the frame starts, takes its settings and ends with no zone in flight
  frame_edges_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_frame_start || i_take || i_frame_end || i_scan_end) |-> !o_busy);

  // state changes only for zones that take part
  state_only_auto :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_wr_en |-> auto_r[state_wr_addr[ZONE_IDX_W-1:0]]);

  // a zone is issued once a frame
  no_second_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_input |-> !pending_r[i_step_zone]);

  // A test leaves the wrong count below HOLD. Only a frame with no test keeps a count that a
  // commit has put at or above a lower HOLD.
  wrong_below_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    live[T_DECIDE] && test |-> (wrong_next < hold));

  wrong_kept_without_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    live[T_DECIDE] && !test |-> (wrong_next == wrong_old));

  // no flip outside a lock phase, and flips only in zones that take part
  flip_in_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_event_valid && o_event_flip |-> lock_r && auto_r[event_zone_r]);

  // the effective vector changes only by the flips of the frame
  effective_by_flips :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_end |=> (effective_r == ($past(
      vector_r
  ) ^ $past(
      flips_r
  ))));

  // once the lock phase has ended, only a scan start or a re-arm opens another
  no_lock_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_frame_start && lock_done_r && !scan_start_r && !rearm |=> !lock_r);

  lock_done_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_frame_start && lock_done_r && !scan_start_r && !rearm |=> lock_done_r);

  lock_excludes_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_r |-> !lock_done_r);

  flips_only_in_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !lock_r |-> (flips_r == '0));

  // the vector of a frame holds from its start to its end
  vector_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_frame_start |=> $stable(
      vector_r
  ) && $stable(
      lock_r
  ));

  // a commit of POLARITY or AUTO sets the zone's bit of the frame, and other zones keep theirs
  vector_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_frame_start && !scan_start_r |=> (vector_r == (($past(
      effective_r
  ) & ~$past(
      commit_changed
  )) | ($past(
      i_polarity
  ) & $past(
      commit_changed
  )))));

  // the common shift brings every term within the signed operand width
  shift_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    live[T_TERM_VV] |-> (shift <= SHIFT_W'(MOMENT_W - TERM_W)));

  event_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_event_valid |-> (int'(o_event_zone) < ZONES));

  no_event_at_frame_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_end |-> !event_valid_r);

  // decisions and their edges
  flip_seen :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_event_valid && o_event_flip);

  disagreement_seen :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_event_valid && !o_event_flip);

  rho2_tie_passes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    live[T_DECIDE] && ready_r[T_DECIDE] && (edge_r == '0));

  rho2_edge_rejects :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    live[T_DECIDE] && ready_r[T_DECIDE] && edge_r[EDGE_W-1] && !edge_relaxed[EDGE_W-1]);

  floor_edge_rejects_saa :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    live[T_TERM_AA] && warm_full_r && (FLOOR_CMP_W'(term_r) == FLOOR_CMP_W'(floor_r) - 1'b1));

  floor_edge_rejects_svv :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    live[T_TERM_VV] && warm_full_r && floor_aa_r && cov_nonzero_r
      && (FLOOR_CMP_W'(term_r) == FLOOR_CMP_W'(floor_r) - 1'b1));

  broken_run :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    live[T_DECIDE] && test && !wrong && (wrong_old != '0));

  commit_meets_flip :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_frame_start && !scan_start_r && (((effective_r ^ vector_r) & commit_changed) != '0));

  variance_guard_rejects :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (live[T_SHIFT_AV] && !var_a_kept) || (live[T_MUL_PP] && !var_v_kept));

  lock_len_raised_after_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_frame_start && lock_done_r && !scan_start_r && !rearm && (lock_count_r < lock_len_next)
      && (auto_next != '0));

  rearm_seen :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_start && rearm);
`endif

endmodule

module fw_pred_step
  import fw_pkg::*;
#(
    parameter int ZONES = 4,
    localparam int CTX_IDX_W = (ZONES > 1) ? $clog2(ZONES) : 1,
    localparam int MULTS = 4,
    localparam int SKEW = 14,
    localparam int SPAN = ZONES * MAX_ORDER,
    localparam int GROUP_GAP = (SPAN > (MULTS - 1) * SKEW + SKEW)
        ? SPAN : (MULTS - 1) * SKEW + SKEW,
    localparam int RUN_CYCLES = (MULTS - 1) * SKEW + GROUP_GAP + SPAN,
    localparam int DONE_TICK = RUN_CYCLES + 7
) (
    input logic i_clk,
    input logic i_rst_n,

    // operand bank writes, always accepted, lane l with the steps whose lowest bit is l, into the
    // half of the frame being filled
    input logic          [PRED_LANES-1:0] i_operand_valid,
    input pred_operand_t [PRED_LANES-1:0] i_operand,
    input logic                           i_operand_half,

    // theta of the frame in prediction, data one cycle after the read
    output logic                              o_theta_rd_en,
    output logic                              o_theta_rd_half,
    output logic [             CTX_IDX_W-1:0] o_theta_rd_ctx,
    input  logic [MAX_ORDER-1:0][THETA_W-1:0] i_theta_rd_data,

    // a half is emptied once its prediction has read it
    input logic i_release,
    input logic i_release_half,

    // every step of every context from one half
    input  logic i_start,
    input  logic i_half,
    output logic o_busy,
    output logic o_done,

    output logic                       o_result_valid,
    output logic [      CTX_IDX_W-1:0] o_result_ctx,
    output logic [    PRED_STEP_W-1:0] o_result_step,
    output logic signed [SAMPLE_W-1:0] o_result
);

  localparam int PHI_W = SAMPLE_W + 1;
  localparam int ENTRY_W = PHI_W + 1;
  localparam int PAIR_W = 2 * ENTRY_W;
  localparam int STEP_HI_W = PRED_STEP_W - 2;
  // a bank fills at least one register-file macro, so small variants do not fall back to flops
  localparam int BANK_CTX = (ZONES < 8) ? 8 : ZONES;
  localparam int BANK_CTX_W = $clog2(BANK_CTX);
  localparam int BANK_DEPTH = 2 * BANK_CTX * (MAX_ORDER / 2) * (MAX_HORIZON / MULTS);
  localparam int BANK_AW = $clog2(BANK_DEPTH);
  localparam int TICK_W = $clog2(DONE_TICK + 1);
  localparam int YHAT_BANKS = (ZONES > 8) ? 8 : ZONES;
  localparam int YHAT_BANK_W = (YHAT_BANKS > 1) ? $clog2(YHAT_BANKS) : 1;
  localparam int YHAT_STEPS = MAX_HORIZON - 1;

  // per half and context, the taps and steps written since the half was last emptied
  typedef struct packed {
    logic                   written;
    logic [TAP_IDX_W-1:0]   top_tap;
    logic [PRED_STEP_W-1:0] top_step;
  } extent_t;

  // run control
  logic                                   running_r;
  logic        [          TICK_W-1:0]     tick_r;
  logic                                   half_r;

  // operand writes, two taps to a word
  logic        [         ENTRY_W-1:0]     wr_entry       [PRED_LANES];
  logic        [         ENTRY_W-1:0]     even_r         [PRED_LANES];
  logic        [           MULTS-1:0]     bank_wr_en;
  logic        [         BANK_AW-1:0]     bank_wr_addr   [MULTS];
  logic        [          PAIR_W-1:0]     bank_wr_data   [MULTS];
  extent_t     [           ZONES-1:0]     extent_r       [2];
  logic                                   wr_half;
  logic        [       CTX_IDX_W-1:0]     wr_ctx;
  logic        [     PRED_STEP_W-1:0]     wr_step;
  extent_t                                extent_nxt;

  // issue, one tap per multiplier and cycle
  logic        [           MULTS-1:0]     iss_valid;
  logic        [       CTX_IDX_W-1:0]     iss_ctx        [MULTS];
  logic        [       TAP_IDX_W-1:0]     iss_tap        [MULTS];
  logic        [     PRED_STEP_W-1:0]     iss_step       [MULTS];
  logic        [           MULTS-1:0]     iss_live;
  logic        [           MULTS-1:0]     bank_rd_en;
  logic        [         BANK_AW-1:0]     bank_rd_addr   [MULTS];
  logic        [          PAIR_W-1:0]     bank_rd_data   [MULTS];
  logic                                   theta_rd_en;
  logic        [       CTX_IDX_W-1:0]     theta_rd_ctx;

  // read stage
  logic        [           MULTS-1:0]     rd_valid_r;
  logic        [       CTX_IDX_W-1:0]     rd_ctx_r       [MULTS];
  logic        [       TAP_IDX_W-1:0]     rd_tap_r       [MULTS];
  logic        [     PRED_STEP_W-1:0]     rd_step_r      [MULTS];
  logic        [           MULTS-1:0]     rd_live_r;

  // entry stage, with the earlier prediction it may point at
  logic        [           MULTS-1:0]     en_valid_r;
  logic        [       CTX_IDX_W-1:0]     en_ctx_r       [MULTS];
  logic        [       TAP_IDX_W-1:0]     en_tap_r       [MULTS];
  logic        [     PRED_STEP_W-1:0]     en_step_r      [MULTS];
  logic        [           MULTS-1:0]     en_live_r;
  logic        [         ENTRY_W-1:0]     en_entry_r     [MULTS];
  logic        [     YHAT_BANK_W-1:0]     en_bank        [MULTS];
  logic        [     PRED_STEP_W-1:0]     en_src         [MULTS];
  logic signed [        SAMPLE_W-1:0]     en_yhat        [MULTS];

  // predictions of the current frame, banked by context so that the multipliers, which are
  // always on different banks, each read one
  logic        [        SAMPLE_W-1:0]     yhat_r         [ZONES][YHAT_STEPS];
  logic        [       CTX_IDX_W-1:0]     yhat_bank_row  [YHAT_BANKS];
  logic        [     PRED_STEP_W-1:0]     yhat_bank_src  [YHAT_BANKS];
  logic        [        SAMPLE_W-1:0]     yhat_bank_data [YHAT_BANKS];

  // results
  logic        [           MULTS-1:0]     mac_valid;
  logic        [       CTX_IDX_W-1:0]     mac_ctx        [MULTS];
  logic        [     PRED_STEP_W-1:0]     mac_step       [MULTS];
  logic signed [        SAMPLE_W-1:0]     mac_result     [MULTS];
  logic                                   done_valid;
  logic        [       CTX_IDX_W-1:0]     done_ctx;
  logic        [     PRED_STEP_W-1:0]     done_step;
  logic signed [        SAMPLE_W-1:0]     done_result;
  logic                                   result_valid_r;
  logic        [       CTX_IDX_W-1:0]     result_ctx_r;
  logic        [     PRED_STEP_W-1:0]     result_step_r;
  logic signed [        SAMPLE_W-1:0]     result_r;

  // run counter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      tick_r <= '0;
    end else if (i_start) begin
      running_r <= 1'b1;
      tick_r <= '0;
    end else if (running_r) begin
      if (tick_r == TICK_W'(DONE_TICK)) begin
        running_r <= 1'b0;
      end
      tick_r <= tick_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      half_r <= i_half;
    end
  end

  assign o_busy = running_r;
  assign o_done = running_r && (tick_r == TICK_W'(DONE_TICK));

  // operand entries, a reference keeps its negate bit and source step in the value bits
  always_comb begin
    for (int l = 0; l < PRED_LANES; l++) begin
      wr_entry[l] = {1'b0, i_operand[l].value};
      if (i_operand[l].use_pred) begin
        wr_entry[l] = '0;
        wr_entry[l][ENTRY_W-1] = 1'b1;
        wr_entry[l][PRED_STEP_W:0] = {i_operand[l].negate, i_operand[l].src_step};
      end
    end
  end

  // An even tap is written with a zero partner and rewritten with the odd tap of the next cycle,
  // so the last tap of an odd order leaves its partner zero.
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < PRED_LANES; l++) begin
      if (i_operand_valid[l] && !i_operand[l].tap[0]) begin
        even_r[l] <= wr_entry[l];
      end
    end
  end

  // bank b holds the steps of b modulo 4, so its one writer is lane b modulo 2
  always_comb begin
    for (int b = 0; b < MULTS; b++) begin
      int lane;
      lane = b % PRED_LANES;
      bank_wr_en[b] = i_operand_valid[lane]
          && (i_operand[lane].step[PRED_STEP_W-2] == 1'(b / PRED_LANES));
      bank_wr_addr[b] = {
        i_operand_half,
        BANK_CTX_W'(i_operand[lane].ctx[CTX_IDX_W-1:0]),
        i_operand[lane].tap[TAP_IDX_W-1:1],
        i_operand[lane].step[PRED_STEP_W-1:PRED_STEP_W-STEP_HI_W]
      };
      bank_wr_data[b] = i_operand[lane].tap[0] ? {wr_entry[lane], even_r[lane]}
          : {{ENTRY_W{1'b0}}, wr_entry[lane]};
    end
  end

  for (genvar b = 0; b < MULTS; b++) begin : g_bank
    fw_ram_1r1w #(
        .WIDTH(PAIR_W),
        .DEPTH(BANK_DEPTH)
    ) u_operands (
        .i_clk    (i_clk),
        .i_wr_en  (bank_wr_en[b]),
        .i_wr_addr(bank_wr_addr[b]),
        .i_wr_data(bank_wr_data[b]),
        .i_rd_en  (bank_rd_en[b]),
        .i_rd_addr(bank_rd_addr[b]),
        .o_rd_data(bank_rd_data[b])
    );
  end

  always_comb begin
    extent_t extent;
    wr_half = i_operand_half;
    wr_ctx = i_operand[0].ctx[CTX_IDX_W-1:0];
    wr_step = i_operand_valid[1] ? i_operand[1].step : i_operand[0].step;
    extent = extent_r[wr_half][wr_ctx];
    extent_nxt = extent;
    if (!extent.written || (i_operand[0].tap > extent.top_tap)) begin
      extent_nxt.top_tap = i_operand[0].tap;
    end
    if (!extent.written || (wr_step > extent.top_step)) begin
      extent_nxt.top_step = wr_step;
    end
    extent_nxt.written = 1'b1;

    // Every fetch starts at tap 0 of step 0. A second fetch of a context into the same half
    // starts a new extent, so taps above a lowered order read as zero again.
    if ((i_operand[0].tap == '0) && (i_operand[0].step == '0)) begin
      extent_nxt.top_tap  = '0;
      extent_nxt.top_step = wr_step;
    end
  end

  // Written extent of each half. The lanes of one cycle carry one tap of one context, and lane 1
  // the higher step.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int h = 0; h < 2; h++) begin
        extent_r[h] <= '0;
      end
    end else begin
      if (i_release) begin
        extent_r[i_release_half] <= '0;
      end
      if (i_operand_valid[0]) begin
        extent_r[wr_half][wr_ctx] <= extent_nxt;
      end
    end
  end

  // Fixed schedule. Multiplier m takes steps m and m + 4 of every context in turn, one tap per
  // cycle, SKEW cycles behind multiplier m - 1, so a step reads the step before it in time.
  always_comb begin
    for (int m = 0; m < MULTS; m++) begin
      logic [TICK_W-1:0] local_tick;
      logic [TICK_W-1:0] position;
      local_tick = tick_r - TICK_W'(m * SKEW);
      iss_valid[m] = 1'b0;
      iss_step[m] = PRED_STEP_W'(m);
      position = local_tick;
      if (running_r && (tick_r >= TICK_W'(m * SKEW))) begin
        if (local_tick < TICK_W'(SPAN)) begin
          iss_valid[m] = 1'b1;
        end else if ((local_tick >= TICK_W'(GROUP_GAP))
            && (local_tick < TICK_W'(GROUP_GAP + SPAN))) begin
          iss_valid[m] = 1'b1;
          iss_step[m] = PRED_STEP_W'(m + MULTS);
          position = local_tick - TICK_W'(GROUP_GAP);
        end
      end
      iss_ctx[m] = CTX_IDX_W'(position >> TAP_IDX_W);
      iss_tap[m] = position[TAP_IDX_W-1:0];
    end
  end

  // unwritten operands read as zero
  always_comb begin
    for (int m = 0; m < MULTS; m++) begin
      extent_t extent;
      extent = extent_r[half_r][iss_ctx[m]];
      iss_live[m] = extent.written && (iss_tap[m] <= extent.top_tap)
          && (iss_step[m] <= extent.top_step);
      bank_rd_en[m] = iss_valid[m] && !iss_tap[m][0];
      bank_rd_addr[m] = {
        half_r,
        BANK_CTX_W'(iss_ctx[m]),
        iss_tap[m][TAP_IDX_W-1:1],
        iss_step[m][PRED_STEP_W-1:PRED_STEP_W-STEP_HI_W]
      };
    end
  end

  // theta of a context, one read per step start, and the four multipliers start their steps on
  // different cycles
  always_comb begin
    theta_rd_en = 1'b0;
    theta_rd_ctx = '0;
    for (int m = 0; m < MULTS; m++) begin
      if (iss_valid[m] && (iss_tap[m] == TAP_IDX_W'(1))) begin
        theta_rd_en = 1'b1;
        theta_rd_ctx = iss_ctx[m];
      end
    end
  end

  assign o_theta_rd_en = theta_rd_en;
  assign o_theta_rd_half = half_r;
  assign o_theta_rd_ctx = theta_rd_ctx;

  // read stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= '0;
      en_valid_r <= '0;
    end else begin
      rd_valid_r <= iss_valid;
      en_valid_r <= rd_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < MULTS; m++) begin
      rd_ctx_r[m] <= iss_ctx[m];
      rd_tap_r[m] <= iss_tap[m];
      rd_step_r[m] <= iss_step[m];
      rd_live_r[m] <= iss_live[m];
    end
  end

  // entry stage
  always_ff @(posedge i_clk) begin
    for (int m = 0; m < MULTS; m++) begin
      en_ctx_r[m] <= rd_ctx_r[m];
      en_tap_r[m] <= rd_tap_r[m];
      en_step_r[m] <= rd_step_r[m];
      en_live_r[m] <= rd_live_r[m];
      en_entry_r[m] <= rd_tap_r[m][0] ? bank_rd_data[m][PAIR_W-1:ENTRY_W]
          : bank_rd_data[m][ENTRY_W-1:0];
    end
  end

  // earlier predictions, each bank addressed by the one multiplier on it
  always_comb begin
    for (int m = 0; m < MULTS; m++) begin
      en_bank[m] = en_ctx_r[m][YHAT_BANK_W-1:0];
      en_src[m] = en_entry_r[m][PRED_STEP_W-1:0];
    end
    for (int b = 0; b < YHAT_BANKS; b++) begin
      yhat_bank_row[b] = '0;
      yhat_bank_src[b] = '0;
      for (int m = 0; m < MULTS; m++) begin
        if (en_valid_r[m] && (en_bank[m] == YHAT_BANK_W'(b))) begin
          yhat_bank_row[b] = CTX_IDX_W'(32'(en_ctx_r[m]) >> YHAT_BANK_W);
          yhat_bank_src[b] = en_src[m];
        end
      end
      yhat_bank_data[b] = '0;
      if (int'(yhat_bank_src[b]) < YHAT_STEPS) begin
        yhat_bank_data[b] = yhat_r[CTX_IDX_W'(int'(yhat_bank_row[b]) * YHAT_BANKS + b)][
            yhat_bank_src[b]];
      end
    end
    for (int m = 0; m < MULTS; m++) begin
      en_yhat[m] = signed'(yhat_bank_data[en_bank[m]]);
    end
  end

  for (genvar m = 0; m < MULTS; m++) begin : g_mac
    fw_pred_mac #(
        .ZONES(ZONES)
    ) u_mac (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_theta_load(rd_valid_r[m] && (rd_tap_r[m] == TAP_IDX_W'(1))),
        .i_theta     (i_theta_rd_data),
        .i_valid     (en_valid_r[m]),
        .i_ctx       (en_ctx_r[m]),
        .i_step      (en_step_r[m]),
        .i_tap       (en_tap_r[m]),
        .i_live      (en_live_r[m]),
        .i_entry     (en_entry_r[m]),
        .i_yhat      (en_yhat[m]),
        .o_valid     (mac_valid[m]),
        .o_ctx       (mac_ctx[m]),
        .o_step      (mac_step[m]),
        .o_result    (mac_result[m])
    );
  end

  // the multipliers finish their steps on different cycles
  always_comb begin
    done_valid = 1'b0;
    done_ctx = '0;
    done_step = '0;
    done_result = '0;
    for (int m = 0; m < MULTS; m++) begin
      if (mac_valid[m]) begin
        done_valid = 1'b1;
        done_ctx = mac_ctx[m];
        done_step = mac_step[m];
        done_result = mac_result[m];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_valid && (int'(done_step) < YHAT_STEPS)) begin
      yhat_r[done_ctx][done_step] <= done_result;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
    end else begin
      result_valid_r <= done_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    result_ctx_r  <= done_ctx;
    result_step_r <= done_step;
    result_r      <= done_result;
  end

  assign o_result_valid = result_valid_r;
  assign o_result_ctx = result_ctx_r;
  assign o_result_step = result_step_r;
  assign o_result = result_r;

`ifndef SYNTHESIS
  // prediction of each step of the run, to check that a step finds the steps it reads
  logic [ZONES-1:0][YHAT_STEPS-1:0] yhat_fresh_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      yhat_fresh_r <= '0;
    end else if (done_valid && (int'(done_step) < YHAT_STEPS)) begin
      yhat_fresh_r[done_ctx][done_step] <= 1'b1;
    end
  end

  for (genvar l = 0; l < PRED_LANES; l++) begin : g_lane_check
    operand_ctx_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_operand_valid[l] |-> (int'(i_operand[l].ctx) < ZONES));

    operand_on_step_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_operand_valid[l] |-> (i_operand[l].step[0] == 1'(l)));

    odd_tap_follows_even :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_operand_valid[l] && i_operand[l].tap[0] |-> $past(i_operand_valid[l])
          && ($past(i_operand[l].tap) == i_operand[l].tap - 1'b1)
          && ($past(i_operand[l].step) == i_operand[l].step)
          && ($past(i_operand[l].ctx) == i_operand[l].ctx) && $stable(i_operand_half));
  end

  lanes_share_tap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_operand_valid[1] |-> i_operand_valid[0] && (i_operand[1].ctx == i_operand[0].ctx)
        && (i_operand[1].tap == i_operand[0].tap));

  no_write_to_predicted_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    running_r && (i_operand_valid != '0) |-> (i_operand_half != half_r));

  no_release_while_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release && (i_operand_valid != '0) |-> (i_operand_half != i_release_half));

  one_theta_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $countones(iss_valid & {iss_tap[3] == 3'd1, iss_tap[2] == 3'd1, iss_tap[1] == 3'd1,
        iss_tap[0] == 3'd1}) <= 1);

  one_result_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(mac_valid) <= 1);

  for (genvar m = 0; m < MULTS; m++) begin : g_mult_check
    for (genvar n = m + 1; n < MULTS; n++) begin : g_other
      multipliers_on_different_banks :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        en_valid_r[m] && en_valid_r[n] |-> (en_bank[m] != en_bank[n]));
    end

    earlier_step_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      en_valid_r[m] && en_entry_r[m][ENTRY_W-1] && (en_src[m] < en_step_r[m])
          |-> yhat_fresh_r[en_ctx_r[m]][en_src[m]]);
  end

  start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !running_r);
`endif

endmodule

module fw_pred_step
  import fw_pkg::*;
#(
    parameter int ZONES = 4,
    localparam int CTX_IDX_W = (ZONES > 1) ? $clog2(ZONES) : 1,
    localparam int MULTS = 4,
    localparam int PHASES = MAX_ORDER / MULTS,
    localparam int GROUP = (ZONES < 4) ? ZONES : 4,
    localparam int GROUPS = ZONES / GROUP,
    // the read stage of a step sees the prediction of a step issued 5 or more cycles before it
    localparam int MIN_ROUND = 5,
    localparam int ROUND = (PHASES * GROUP < MIN_ROUND) ? MIN_ROUND : PHASES * GROUP,
    localparam int LAST_ISSUE = GROUPS * MAX_HORIZON * ROUND - ROUND + PHASES * GROUP - 1,
    localparam int DONE_TICK = LAST_ISSUE + 5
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
    output logic [CTX_IDX_W-1:0]              o_theta_rd_ctx,
    input  logic [MAX_ORDER-1:0][THETA_W-1:0] i_theta_rd_data,

    // a half is emptied once its prediction has read it
    input logic i_release,
    input logic i_release_half,

    // every step of every context from one half
    input  logic i_start,
    input  logic i_half,
    output logic o_busy,
    output logic o_done,

    output logic                          o_result_valid,
    output logic        [  CTX_IDX_W-1:0] o_result_ctx,
    output logic        [PRED_STEP_W-1:0] o_result_step,
    output logic signed [   SAMPLE_W-1:0] o_result
);

  localparam int PHI_W = SAMPLE_W + 1;
  localparam int ENTRY_W = PHI_W + 1;
  localparam int QUAD_W = MULTS * ENTRY_W;
  localparam int MULT_IDX_W = $clog2(MULTS);
  // rows for 8 contexts at least, so a piece of 2 zones or fewer still maps to a macro
  localparam int BANK_CTX = (ZONES < 8) ? 8 : ZONES;
  localparam int BANK_CTX_W = $clog2(BANK_CTX);
  localparam int BANK_DEPTH = 2 * BANK_CTX * (MAX_HORIZON / PRED_LANES) * PHASES;
  localparam int BANK_AW = $clog2(BANK_DEPTH);
  localparam int TICK_W = $clog2(DONE_TICK + 1);
  localparam int ROUND_W = $clog2(ROUND);
  localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int SLOT_W = (GROUP > 1) ? $clog2(GROUP) : 1;
  localparam int YHAT_STEPS = MAX_HORIZON - 1;
  localparam int PROD_W = THETA_W + PHI_W;
  localparam int SUM_W = PROD_W + $clog2(MAX_ORDER);
  localparam int SHIFTED_W = SUM_W - THETA_FRAC;
  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1) <<< (THETA_FRAC - 1);

  // per half and context, the taps and steps written since the half was last emptied
  typedef struct packed {
    logic                   written;
    logic [TAP_IDX_W-1:0]   top_tap;
    logic [PRED_STEP_W-1:0] top_step;
  } extent_t;

  typedef logic [MULTS-1:0][ENTRY_W-1:0] quad_t;

  typedef struct packed {
    logic                   phase;
    logic [CTX_IDX_W-1:0]   ctx;
    logic [PRED_STEP_W-1:0] step;
  } tag_t;

  function automatic logic signed [SAMPLE_W-1:0] sat_sample(
      input logic signed [SHIFTED_W-1:0] value);
    if (value > SHIFTED_W'(SAMPLE_MAX)) begin
      return SAMPLE_MAX;
    end else if (value < SHIFTED_W'(SAMPLE_MIN)) begin
      return SAMPLE_MIN;
    end
    return SAMPLE_W'(value);
  endfunction

  // context slot of the group in flight, which keeps its earlier predictions
  function automatic logic [SLOT_W-1:0] slot_of(input logic [CTX_IDX_W-1:0] ctx);
    return SLOT_W'(32'(ctx) % GROUP);
  endfunction

  // run control
  logic                                        running_r;
  logic        [     TICK_W-1:0]               tick_r;
  logic                                        half_r;
  logic                                        issuing_r;
  logic        [    ROUND_W-1:0]               round_pos_r;
  logic        [PRED_STEP_W-1:0]               issue_step_r;
  logic        [    GROUP_W-1:0]               group_r;

  // operand writes, four taps to a word
  logic        [    ENTRY_W-1:0]               wr_entry       [PRED_LANES];
  logic        [      MULTS-2:0][ ENTRY_W-1:0] quad_r         [PRED_LANES];
  logic        [ PRED_LANES-1:0]               bank_wr_en;
  logic        [    BANK_AW-1:0]               bank_wr_addr   [PRED_LANES];
  logic        [     QUAD_W-1:0]               bank_wr_data   [PRED_LANES];
  extent_t     [      ZONES-1:0]               extent_r       [         2];
  logic                                        wr_half;
  logic        [  CTX_IDX_W-1:0]               wr_ctx;
  logic        [PRED_STEP_W-1:0]               wr_step;
  extent_t                                     extent_nxt;

  // issue, four taps of one step per cycle
  logic                                        iss_valid;
  tag_t                                        iss_tag;
  logic        [      MULTS-1:0]               iss_live;
  logic        [ PRED_LANES-1:0]               bank_rd_en;
  logic        [    BANK_AW-1:0]               bank_rd_addr;
  logic        [     QUAD_W-1:0]               bank_rd_data   [PRED_LANES];

  // read stage
  logic                                        rd_valid_r;
  tag_t                                        rd_tag_r;
  logic        [      MULTS-1:0]               rd_live_r;

  // operands of the read stage, with the earlier predictions they may point at
  quad_t                                       rd_quad;
  logic        [ YHAT_STEPS-1:0][SAMPLE_W-1:0] rd_row;
  logic signed [      PHI_W-1:0]               rd_phi         [     MULTS];
  logic        [      MULTS-1:0][ THETA_W-1:0] theta_hi_r;

  // predictions of the group of contexts in flight
  logic        [ YHAT_STEPS-1:0][SAMPLE_W-1:0] yhat_r         [     GROUP];

  // product stage
  logic                                        b_valid_r;
  tag_t                                        b_tag_r;
  logic        [      MULTS-1:0][   PHI_W-1:0] b_phi_r;
  logic        [      MULTS-1:0][ THETA_W-1:0] b_theta;
  logic        [      SUM_W-1:0]               b_sum;
  logic        [      SUM_W-1:0]               b_carry;

  // accumulate stage
  logic                                        c_valid_r;
  tag_t                                        c_tag_r;
  logic        [      SUM_W-1:0]               c_sum_r;
  logic        [      SUM_W-1:0]               c_carry_r;
  logic signed [      SUM_W-1:0]               acc_r;
  logic                                        done_valid_r;
  logic        [  CTX_IDX_W-1:0]               done_ctx_r;
  logic        [PRED_STEP_W-1:0]               done_step_r;
  logic signed [   SAMPLE_W-1:0]               done_result;

  // results
  logic                                        result_valid_r;
  logic        [  CTX_IDX_W-1:0]               result_ctx_r;
  logic        [PRED_STEP_W-1:0]               result_step_r;
  logic signed [   SAMPLE_W-1:0]               result_r;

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

  // The taps of a step arrive in order, so the word of a tap is rewritten with each later tap of
  // its four, and the taps above the order stay zero.
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < PRED_LANES; l++) begin
      if (i_operand_valid[l] && (i_operand[l].tap[MULT_IDX_W-1:0] != '1)) begin
        quad_r[l][i_operand[l].tap[MULT_IDX_W-1:0]] <= wr_entry[l];
      end
    end
  end

  // bank l holds the steps whose lowest bit is l, so its one writer is lane l
  always_comb begin
    for (int l = 0; l < PRED_LANES; l++) begin
      logic [MULT_IDX_W-1:0] position;
      position = i_operand[l].tap[MULT_IDX_W-1:0];
      bank_wr_en[l] = i_operand_valid[l];
      bank_wr_addr[l] = {
        i_operand_half,
        BANK_CTX_W'(i_operand[l].ctx[CTX_IDX_W-1:0]),
        i_operand[l].step[PRED_STEP_W-1:1],
        i_operand[l].tap[TAP_IDX_W-1:MULT_IDX_W]
      };
      bank_wr_data[l] = '0;
      for (int m = 0; m < MULTS; m++) begin
        if (MULT_IDX_W'(m) < position) begin
          bank_wr_data[l][m*ENTRY_W+:ENTRY_W] = quad_r[l][m];
        end else if (MULT_IDX_W'(m) == position) begin
          bank_wr_data[l][m*ENTRY_W+:ENTRY_W] = wr_entry[l];
        end
      end
    end
  end

  for (genvar l = 0; l < PRED_LANES; l++) begin : g_bank
    fw_ram_1r1w #(
        .WIDTH(QUAD_W),
        .DEPTH(BANK_DEPTH),
        .HOLD (1'b0)
    ) u_operands (
        .i_clk    (i_clk),
        .i_wr_en  (bank_wr_en[l]),
        .i_wr_addr(bank_wr_addr[l]),
        .i_wr_data(bank_wr_data[l]),
        .i_rd_en  (bank_rd_en[l]),
        .i_rd_addr(bank_rd_addr),
        .o_rd_data(bank_rd_data[l])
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

  // Fixed schedule. The contexts go in groups of four, and a group takes step 0 of each of its
  // contexts, then step 1 of each, and so on, two cycles a step, so a step comes ROUND cycles
  // after the step before it of its context and finds that prediction written.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issuing_r <= 1'b0;
    end else if (i_start) begin
      issuing_r <= 1'b1;
    end else if (issuing_r && (round_pos_r == ROUND_W'(ROUND - 1))
        && (issue_step_r == PRED_STEP_W'(MAX_HORIZON - 1))
        && (group_r == GROUP_W'(GROUPS - 1))) begin
      issuing_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      round_pos_r <= '0;
      issue_step_r <= '0;
      group_r <= '0;
    end else if (issuing_r) begin
      round_pos_r <= round_pos_r + 1'b1;
      if (round_pos_r == ROUND_W'(ROUND - 1)) begin
        round_pos_r  <= '0;
        issue_step_r <= issue_step_r + 1'b1;
        if (issue_step_r == PRED_STEP_W'(MAX_HORIZON - 1)) begin
          group_r <= group_r + 1'b1;
        end
      end
    end
  end

  // unwritten operands read as zero
  always_comb begin
    extent_t extent;
    iss_valid = issuing_r && (32'(round_pos_r) < PHASES * GROUP);
    iss_tag.phase = round_pos_r[0];
    iss_tag.ctx = CTX_IDX_W'(32'(group_r) * GROUP + 32'(round_pos_r >> 1));
    iss_tag.step = issue_step_r;
    extent = extent_r[half_r][iss_tag.ctx];
    for (int m = 0; m < MULTS; m++) begin
      iss_live[m] = extent.written && ({iss_tag.phase, MULT_IDX_W'(m)} <= extent.top_tap)
          && (iss_tag.step <= extent.top_step);
    end
    for (int l = 0; l < PRED_LANES; l++) begin
      bank_rd_en[l] = iss_valid && (iss_tag.step[0] == 1'(l));
    end
    bank_rd_addr = {half_r, BANK_CTX_W'(iss_tag.ctx), iss_tag.step[PRED_STEP_W-1:1], iss_tag.phase};
  end

  // stage valids
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      b_valid_r  <= 1'b0;
      c_valid_r  <= 1'b0;
    end else begin
      rd_valid_r <= iss_valid;
      b_valid_r  <= rd_valid_r;
      c_valid_r  <= b_valid_r;
    end
  end

  // read stage
  always_ff @(posedge i_clk) begin
    rd_tag_r  <= iss_tag;
    rd_live_r <= iss_live;
  end

  // theta of the step, read in the read stage of its first half so the data meets the products
  assign o_theta_rd_en = rd_valid_r && !rd_tag_r.phase;
  assign o_theta_rd_half = half_r;
  assign o_theta_rd_ctx = rd_tag_r.ctx;

  // A reference entry holds the negate bit and source step in its low bits. A tap of lag 0
  // points at its own step and reads as zero.
  assign rd_quad = quad_t'(bank_rd_data[rd_tag_r.step[0]]);
  assign rd_row = yhat_r[slot_of(rd_tag_r.ctx)];

  always_comb begin
    for (int m = 0; m < MULTS; m++) begin
      logic                   use_pred;
      logic                   negate;
      logic [PRED_STEP_W-1:0] src_step;
      logic [   SAMPLE_W-1:0] yhat;
      use_pred = rd_quad[m][ENTRY_W-1];
      negate = rd_quad[m][PRED_STEP_W];
      src_step = rd_quad[m][PRED_STEP_W-1:0];
      yhat = (int'(src_step) < YHAT_STEPS) ? rd_row[src_step] : '0;
      if (!rd_live_r[m] || (use_pred && (src_step >= rd_tag_r.step))) begin
        rd_phi[m] = '0;
      end else if (use_pred) begin
        rd_phi[m] = negate ? -PHI_W'(signed'(yhat)) : PHI_W'(signed'(yhat));
      end else begin
        rd_phi[m] = signed'(rd_quad[m][PHI_W-1:0]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    b_tag_r <= rd_tag_r;
    for (int m = 0; m < MULTS; m++) begin
      b_phi_r[m] <= rd_phi[m];
    end
  end

  // The theta words go to the products straight from the store, and the upper four are held for
  // the second half.
  always_comb begin
    for (int m = 0; m < MULTS; m++) begin
      b_theta[m] = b_tag_r.phase ? theta_hi_r[m] : i_theta_rd_data[m];
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r && !b_tag_r.phase) begin
      for (int m = 0; m < MULTS; m++) begin
        theta_hi_r[m] <= i_theta_rd_data[MULTS+m];
      end
    end
  end

  // four products as Booth rows, reduced to a sum and a carry row
  fw_booth_csa #(
      .TERMS(MULTS),
      .A_W  (THETA_W),
      .B_W  (PHI_W),
      .OUT_W(SUM_W)
  ) u_products (
      .i_a    (b_theta),
      .i_b    (b_phi_r),
      .o_sum  (b_sum),
      .o_carry(b_carry)
  );

  always_ff @(posedge i_clk) begin
    c_tag_r   <= b_tag_r;
    c_sum_r   <= b_sum;
    c_carry_r <= b_carry;
  end

  // The first half starts the sum from the rounding half, so the result needs only the shift and
  // saturation.
  always_ff @(posedge i_clk) begin
    if (c_valid_r) begin
      acc_r <= (c_tag_r.phase ? acc_r : ROUND_HALF) + signed'(c_sum_r) + signed'(c_carry_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
    end else begin
      done_valid_r <= c_valid_r && c_tag_r.phase;
    end
  end

  always_ff @(posedge i_clk) begin
    done_ctx_r  <= c_tag_r.ctx;
    done_step_r <= c_tag_r.step;
  end

  assign done_result = sat_sample(SHIFTED_W'(acc_r >>> THETA_FRAC));

  always_ff @(posedge i_clk) begin
    if (done_valid_r && (int'(done_step_r) < YHAT_STEPS)) begin
      yhat_r[slot_of(done_ctx_r)][done_step_r] <= done_result;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
    end else begin
      result_valid_r <= done_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    result_ctx_r  <= done_ctx_r;
    result_step_r <= done_step_r;
    result_r      <= done_result;
  end

  assign o_result_valid = result_valid_r;
  assign o_result_ctx = result_ctx_r;
  assign o_result_step = result_step_r;
  assign o_result = result_r;

  // the schedule has no partial group
  if ((ZONES % GROUP) != 0) begin : g_zones_check
    $error("fw_pred_step needs a whole number of context groups");
  end

`ifndef SYNTHESIS
  // prediction of each step of the run, to check that a step finds the steps it reads
  logic [ZONES-1:0][YHAT_STEPS-1:0] yhat_fresh_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      yhat_fresh_r <= '0;
    end else if (done_valid_r && (int'(done_step_r) < YHAT_STEPS)) begin
      yhat_fresh_r[done_ctx_r][done_step_r] <= 1'b1;
    end
  end

  // a fetch starts at tap 0 of step 0, which opens the context's extent in its half
  fetch_starts_at_first_tap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_operand_valid[0] && !((i_operand[0].tap == '0) && (i_operand[0].step == '0))
        |-> extent_r[wr_half][wr_ctx].written);

  for (genvar l = 0; l < PRED_LANES; l++) begin : g_lane_check
    operand_ctx_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_operand_valid[l] |-> (int'(i_operand[l].ctx) < ZONES));

    operand_on_step_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_operand_valid[l] |-> (i_operand[l].step[0] == 1'(l)));

    later_tap_follows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_operand_valid[l] && (i_operand[l].tap[MULT_IDX_W-1:0] != '0) |-> $past(
        i_operand_valid[l]
    ) && ($past(
        i_operand[l].tap
    ) == i_operand[l].tap - 1'b1) && ($past(
        i_operand[l].step
    ) == i_operand[l].step) && ($past(
        i_operand[l].ctx
    ) == i_operand[l].ctx) && $stable(
        i_operand_half
    ));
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

  // the second half of a step follows the first, so the held theta words are its own
  halves_in_pairs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_valid_r && b_tag_r.phase |-> $past(
      b_valid_r
  ) && !$past(
      b_tag_r.phase
  ) && ($past(
      b_tag_r.ctx
  ) == b_tag_r.ctx) && ($past(
      b_tag_r.step
  ) == b_tag_r.step));

  sum_starts_at_first_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_valid_r && c_tag_r.phase |-> $past(
      c_valid_r
  ) && !$past(
      c_tag_r.phase
  ));

  // A step reads the row of its group slot, which must hold every earlier step of its own
  // context and no step of the context that had the slot before it.
  logic [CTX_IDX_W-1:0] yhat_owner_r[GROUP][YHAT_STEPS];

  always_ff @(posedge i_clk) begin
    if (done_valid_r && (int'(done_step_r) < YHAT_STEPS)) begin
      yhat_owner_r[slot_of(done_ctx_r)][done_step_r] <= done_ctx_r;
    end
  end

  for (genvar m = 0; m < MULTS; m++) begin : g_mult_check
    earlier_step_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_valid_r && rd_live_r[m] && rd_quad[m][ENTRY_W-1]
          && (rd_quad[m][PRED_STEP_W-1:0] < rd_tag_r.step)
          |-> yhat_fresh_r[rd_tag_r.ctx][rd_quad[m][PRED_STEP_W-1:0]]
          && (yhat_owner_r[slot_of(
        rd_tag_r.ctx
    )][rd_quad[m][PRED_STEP_W-1:0]] == rd_tag_r.ctx));
  end

  start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !running_r);

  issue_ends_before_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !issuing_r && !rd_valid_r
      && !b_valid_r && !c_valid_r);
`endif

endmodule

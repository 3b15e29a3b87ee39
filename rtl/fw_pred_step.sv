module fw_pred_step
  import fw_pkg::*;
#(
    parameter int ZONES = 4,
    localparam int CTX_IDX_W = (ZONES > 1) ? $clog2(ZONES) : 1,
    localparam int LATENCY = 9
) (
    input logic i_clk,
    input logic i_rst_n,

    // operand bank writes, always accepted, lane l with the steps whose lowest bit is l
    input logic          [PRED_LANES-1:0] i_operand_valid,
    input pred_operand_t [PRED_LANES-1:0] i_operand,
    input logic                           i_clear,

    // one step of one context per cycle
    input logic                   i_issue_valid,
    input logic [  CTX_IDX_W-1:0] i_issue_ctx,
    input logic [PRED_STEP_W-1:0] i_issue_step,

    // theta of the issued context, one cycle after the issue
    input logic [MAX_ORDER-1:0][THETA_W-1:0] i_theta,

    output logic                       o_result_valid,
    output logic [      CTX_IDX_W-1:0] o_result_ctx,
    output logic [    PRED_STEP_W-1:0] o_result_step,
    output logic signed [SAMPLE_W-1:0] o_result
);

  localparam int PHI_W = SAMPLE_W + 1;
  localparam int THETA_HALF_W = THETA_W / 2;
  localparam int PHI_LO_W = 12;
  localparam int PHI_HI_W = PHI_W - PHI_LO_W;
  localparam int HH_W = THETA_HALF_W + PHI_HI_W;
  localparam int HL_W = THETA_HALF_W + PHI_LO_W + 1;
  localparam int LH_W = THETA_HALF_W + 1 + PHI_HI_W;
  localparam int LL_W = THETA_HALF_W + PHI_LO_W;
  localparam int PROD_W = THETA_W + PHI_W;
  localparam int CROSS_W = LH_W + PHI_LO_W + 2;
  localparam int SUM_W = PROD_W + $clog2(MAX_ORDER);
  localparam int SHIFTED_W = SUM_W - THETA_FRAC;
  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1) <<< (THETA_FRAC - 1);

  typedef struct packed {
    logic                     use_pred;
    logic [PRED_STEP_W-1:0]   src_step;
    logic                     negate;
    logic signed [PHI_W-1:0]  value;
  } entry_t;

  function automatic logic signed [SAMPLE_W-1:0] sat_sample(
      input logic signed [SHIFTED_W-1:0] value);
    if (value > SHIFTED_W'(SAMPLE_MAX)) begin
      return SAMPLE_MAX;
    end else if (value < SHIFTED_W'(SAMPLE_MIN)) begin
      return SAMPLE_MIN;
    end
    return SAMPLE_W'(value);
  endfunction

  // Operand banks, one per tap. They are packed so that synthesis keeps them in flops rather than
  // inferring a memory, which the flow refuses past 4,096 bits.
  entry_t      [ZONES-1:0][MAX_ORDER-1:0][MAX_HORIZON-1:0] bank_r;
  logic        [ZONES-1:0][MAX_ORDER-1:0][MAX_HORIZON-1:0] written_r;
  logic        [  CTX_IDX_W-1:0]                wr_ctx    [PRED_LANES];
  logic        [PRED_STEP_W-1:0]                wr_step   [PRED_LANES];

  // stage valid and tags
  logic        [    LATENCY-1:0]                valid_r;
  logic        [  CTX_IDX_W-1:0]                ctx_r     [LATENCY];
  logic        [PRED_STEP_W-1:0]                step_r    [LATENCY];

  // operands, products and sums
  entry_t                               a_op_r      [MAX_ORDER];
  logic signed [        PHI_W-1:0]      b_phi_r     [MAX_ORDER];
  logic signed [      THETA_W-1:0]      b_theta_r   [MAX_ORDER];
  logic signed [         HH_W-1:0]      c_hh_r      [MAX_ORDER];
  logic signed [         HL_W-1:0]      c_hl_r      [MAX_ORDER];
  logic signed [         LH_W-1:0]      c_lh_r      [MAX_ORDER];
  logic        [         LL_W-1:0]      c_ll_r      [MAX_ORDER];
  logic signed [       PROD_W-1:0]      d_whole_r   [MAX_ORDER];
  logic signed [      CROSS_W-1:0]      d_cross_r   [MAX_ORDER];
  logic signed [       PROD_W-1:0]      e_prod_r    [MAX_ORDER];
  logic signed [        SUM_W-1:0]      f_sum_r     [4];
  logic signed [        SUM_W-1:0]      g_sum_r     [2];
  logic signed [        SUM_W-1:0]      h_sum_r;
  logic signed [    SHIFTED_W-1:0]      shifted;
  logic signed [     SAMPLE_W-1:0]      yhat_sel    [MAX_ORDER];

  // predictions of the current frame, read by later steps
  logic        [MAX_HORIZON-1:0][SAMPLE_W-1:0]  yhat_r    [ZONES];
  logic signed [   SAMPLE_W-1:0]                result_r;

  // Each lane writes only the entries of its step parity, so no bank entry has two sources.
  always_comb begin
    for (int l = 0; l < PRED_LANES; l++) begin
      wr_ctx[l]  = i_operand[l].ctx[CTX_IDX_W-1:0];
      wr_step[l] = {i_operand[l].step[PRED_STEP_W-1:1], 1'(l)};
    end
  end

  // bank write, a clear empties every bank for the next frame
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < ZONES; c++) begin
        written_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < ZONES; c++) begin
        if (i_clear) begin
          written_r[c] <= '0;
        end
      end
      for (int l = 0; l < PRED_LANES; l++) begin
        if (i_operand_valid[l]) begin
          written_r[wr_ctx[l]][i_operand[l].tap][wr_step[l]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < PRED_LANES; l++) begin
      if (i_operand_valid[l]) begin
        bank_r[wr_ctx[l]][i_operand[l].tap][wr_step[l]] <= '{
            use_pred: i_operand[l].use_pred,
            src_step: i_operand[l].src_step,
            negate: i_operand[l].negate,
            value: i_operand[l].value
        };
      end
    end
  end

  // stage tags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_issue_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    ctx_r[0]  <= i_issue_ctx;
    step_r[0] <= i_issue_step;
    for (int s = 1; s < LATENCY; s++) begin
      ctx_r[s]  <= ctx_r[s-1];
      step_r[s] <= step_r[s-1];
    end
  end

  // stage a: every tap of the step in one read, unwritten operands are zero
  always_ff @(posedge i_clk) begin
    for (int t = 0; t < MAX_ORDER; t++) begin
      a_op_r[t] <= written_r[i_issue_ctx][t][i_issue_step]
          ? bank_r[i_issue_ctx][t][i_issue_step] : '0;
    end
  end

  // stage b: operands that take an earlier step's prediction
  always_comb begin
    for (int t = 0; t < MAX_ORDER; t++) begin
      yhat_sel[t] = $signed(yhat_r[ctx_r[0]][a_op_r[t].src_step]);
    end
  end

  // a tap of lag 0 points at its own step and reads as zero
  always_ff @(posedge i_clk) begin
    for (int t = 0; t < MAX_ORDER; t++) begin
      if (a_op_r[t].use_pred && (a_op_r[t].src_step >= step_r[0])) begin
        b_phi_r[t] <= '0;
      end else if (a_op_r[t].use_pred) begin
        b_phi_r[t] <= a_op_r[t].negate ? -PHI_W'(yhat_sel[t]) : PHI_W'(yhat_sel[t]);
      end else begin
        b_phi_r[t] <= a_op_r[t].value;
      end
      b_theta_r[t] <= $signed(i_theta[t]);
    end
  end

  // stage c: four partial products of each 32 x 25 product
  always_ff @(posedge i_clk) begin
    for (int t = 0; t < MAX_ORDER; t++) begin
      c_hh_r[t] <= HH_W'($signed(b_theta_r[t][THETA_W-1:THETA_HALF_W]))
          * HH_W'($signed(b_phi_r[t][PHI_W-1:PHI_LO_W]));
      c_hl_r[t] <= HL_W'($signed(b_theta_r[t][THETA_W-1:THETA_HALF_W]))
          * HL_W'($signed({1'b0, b_phi_r[t][PHI_LO_W-1:0]}));
      c_lh_r[t] <= LH_W'($signed({1'b0, b_theta_r[t][THETA_HALF_W-1:0]}))
          * LH_W'($signed(b_phi_r[t][PHI_W-1:PHI_LO_W]));
      c_ll_r[t] <= LL_W'(b_theta_r[t][THETA_HALF_W-1:0]) * LL_W'(b_phi_r[t][PHI_LO_W-1:0]);
    end
  end

  // stage d: the outer products do not overlap, so they join without an add
  always_ff @(posedge i_clk) begin
    for (int t = 0; t < MAX_ORDER; t++) begin
      d_whole_r[t] <= {c_hh_r[t], c_ll_r[t]};
      d_cross_r[t] <= (CROSS_W'(c_hl_r[t]) <<< (THETA_HALF_W - PHI_LO_W)) + CROSS_W'(c_lh_r[t]);
    end
  end

  // stage e: whole product
  always_ff @(posedge i_clk) begin
    for (int t = 0; t < MAX_ORDER; t++) begin
      e_prod_r[t] <= d_whole_r[t] + (PROD_W'(d_cross_r[t]) <<< PHI_LO_W);
    end
  end

  // stages f to h: adder tree
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 4; i++) begin
      f_sum_r[i] <= SUM_W'(e_prod_r[2*i]) + SUM_W'(e_prod_r[2*i+1]);
    end
    for (int i = 0; i < 2; i++) begin
      g_sum_r[i] <= f_sum_r[2*i] + f_sum_r[2*i+1];
    end
    h_sum_r <= g_sum_r[0] + g_sum_r[1];
  end

  // stage i: round, scale and saturate
  assign shifted = SHIFTED_W'((h_sum_r + ROUND_HALF) >>> THETA_FRAC);

  always_ff @(posedge i_clk) begin
    result_r <= sat_sample(shifted);
    if (valid_r[LATENCY-2]) begin
      yhat_r[ctx_r[LATENCY-2]][step_r[LATENCY-2]] <= sat_sample(shifted);
    end
  end

  assign o_result_valid = valid_r[LATENCY-1];
  assign o_result_ctx = ctx_r[LATENCY-1];
  assign o_result_step = step_r[LATENCY-1];
  assign o_result = result_r;

`ifndef SYNTHESIS
  for (genvar l = 0; l < PRED_LANES; l++) begin : g_lane_check
    operand_ctx_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_operand_valid[l] |-> (int'(i_operand[l].ctx) < ZONES));

    operand_on_step_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_operand_valid[l] |-> (i_operand[l].step[0] == 1'(l)));
  end

  no_write_while_predicting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_operand_valid != '0) |-> !i_issue_valid);
`endif

endmodule

module fw_pred_mac
  import fw_pkg::*;
#(
    parameter int ZONES = 4,
    localparam int CTX_IDX_W = (ZONES > 1) ? $clog2(ZONES) : 1,
    localparam int PHI_W = SAMPLE_W + 1,
    localparam int ENTRY_W = PHI_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // theta of the next step, taken once per step
    input logic                              i_theta_load,
    input logic [MAX_ORDER-1:0][THETA_W-1:0] i_theta,

    // one tap per cycle, the operand entry with the earlier prediction it may point at
    input logic                       i_valid,
    input logic [      CTX_IDX_W-1:0] i_ctx,
    input logic [    PRED_STEP_W-1:0] i_step,
    input logic [      TAP_IDX_W-1:0] i_tap,
    input logic                       i_live,
    input logic [        ENTRY_W-1:0] i_entry,
    input logic signed [SAMPLE_W-1:0] i_yhat,

    // prediction of the step, in the cycle after its last product was added
    output logic                       o_valid,
    output logic [      CTX_IDX_W-1:0] o_ctx,
    output logic [    PRED_STEP_W-1:0] o_step,
    output logic signed [SAMPLE_W-1:0] o_result
);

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
  localparam int STAGES = 4;
  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1) <<< (THETA_FRAC - 1);

  typedef struct packed {
    logic                   first;
    logic                   last;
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

  // theta of the step in flight
  logic        [MAX_ORDER-1:0][THETA_W-1:0] theta_r;

  // operand stage
  logic                                     op_valid_r;
  tag_t                                     op_tag_r;
  logic        [  TAP_IDX_W-1:0]            op_tap_r;
  logic                                     op_live_r;
  logic        [    ENTRY_W-1:0]            op_entry_r;
  logic signed [   SAMPLE_W-1:0]            op_yhat_r;
  logic                                     use_pred;
  logic                                     negate;
  logic        [PRED_STEP_W-1:0]            src_step;
  logic signed [      PHI_W-1:0]            phi;

  // multiply and accumulate stages
  logic        [     STAGES-1:0]            valid_r;
  tag_t                                     tag_r         [STAGES];
  logic signed [      PHI_W-1:0]            b_phi_r;
  logic signed [    THETA_W-1:0]            b_theta_r;
  logic signed [       HH_W-1:0]            c_hh_r;
  logic signed [       HL_W-1:0]            c_hl_r;
  logic signed [       LH_W-1:0]            c_lh_r;
  logic        [       LL_W-1:0]            c_ll_r;
  logic signed [     PROD_W-1:0]            d_whole_r;
  logic signed [    CROSS_W-1:0]            d_cross_r;
  logic signed [      SUM_W-1:0]            acc_r;

  always_ff @(posedge i_clk) begin
    if (i_theta_load) begin
      theta_r <= i_theta;
    end
  end

  // operand register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
    end else begin
      op_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    op_tag_r <= '{
        first: i_tap == '0,
        last: i_tap == TAP_IDX_W'(MAX_ORDER - 1),
        ctx: i_ctx,
        step: i_step
    };
    op_tap_r <= i_tap;
    op_live_r <= i_live;
    op_entry_r <= i_entry;
    op_yhat_r <= i_yhat;
  end

  // A reference entry holds the negate bit and source step in its low bits. A tap of lag 0
  // points at its own step and reads as zero.
  assign use_pred = op_entry_r[ENTRY_W-1];
  assign negate = op_entry_r[PRED_STEP_W];
  assign src_step = op_entry_r[PRED_STEP_W-1:0];

  always_comb begin
    if (!op_live_r || (use_pred && (src_step >= op_tag_r.step))) begin
      phi = '0;
    end else if (use_pred) begin
      phi = negate ? -PHI_W'(op_yhat_r) : PHI_W'(op_yhat_r);
    end else begin
      phi = signed'(op_entry_r[PHI_W-1:0]);
    end
  end

  // stage tags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], op_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[0] <= op_tag_r;
    for (int s = 1; s < STAGES; s++) begin
      tag_r[s] <= tag_r[s-1];
    end
  end

  // operand pair
  always_ff @(posedge i_clk) begin
    b_phi_r   <= phi;
    b_theta_r <= $signed(theta_r[op_tap_r]);
  end

  // four partial products of each 32 x 25 product
  always_ff @(posedge i_clk) begin
    c_hh_r <= HH_W'($signed(b_theta_r[THETA_W-1:THETA_HALF_W]))
        * HH_W'($signed(b_phi_r[PHI_W-1:PHI_LO_W]));
    c_hl_r <= HL_W'($signed(b_theta_r[THETA_W-1:THETA_HALF_W]))
        * HL_W'($signed({1'b0, b_phi_r[PHI_LO_W-1:0]}));
    c_lh_r <= LH_W'($signed({1'b0, b_theta_r[THETA_HALF_W-1:0]}))
        * LH_W'($signed(b_phi_r[PHI_W-1:PHI_LO_W]));
    c_ll_r <= LL_W'(b_theta_r[THETA_HALF_W-1:0]) * LL_W'(b_phi_r[PHI_LO_W-1:0]);
  end

  // the outer products do not overlap, so they join without an add
  always_ff @(posedge i_clk) begin
    d_whole_r <= {c_hh_r, c_ll_r};
    d_cross_r <= (CROSS_W'(c_hl_r) <<< (THETA_HALF_W - PHI_LO_W)) + CROSS_W'(c_lh_r);
  end

  // The product joins the sum in carry-save form. The sum starts from the rounding half, so the
  // result needs only the shift and saturation.
  always_ff @(posedge i_clk) begin
    if (valid_r[STAGES-2]) begin
      acc_r <= (tag_r[STAGES-2].first ? ROUND_HALF : acc_r) + SUM_W'(d_whole_r)
          + (SUM_W'(d_cross_r) <<< PHI_LO_W);
    end
  end

  assign o_valid = valid_r[STAGES-1] && tag_r[STAGES-1].last;
  assign o_ctx = tag_r[STAGES-1].ctx;
  assign o_step = tag_r[STAGES-1].step;
  assign o_result = sat_sample(SHIFTED_W'(acc_r >>> THETA_FRAC));

`ifndef SYNTHESIS
  step_starts_at_first_tap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[STAGES-2] && !tag_r[STAGES-2].first |-> valid_r[STAGES-1]
        && (tag_r[STAGES-1].ctx == tag_r[STAGES-2].ctx)
        && (tag_r[STAGES-1].step == tag_r[STAGES-2].step));
`endif

endmodule

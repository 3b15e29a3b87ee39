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

  localparam int PROD_W = THETA_W + PHI_W;
  localparam int SUM_W = PROD_W + $clog2(MAX_ORDER);
  localparam int SHIFTED_W = SUM_W - THETA_FRAC;
  localparam int STAGES = 3;
  localparam int ROWS = (PHI_W + 1) / 2;
  localparam int ROW_W = THETA_W + 1;
  localparam int ADDENDS = ROWS + 2;
  localparam int LEVELS = reduce_levels(ADDENDS);
  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1) <<< (THETA_FRAC - 1);
  localparam logic [SUM_W-1:0] ROW_BIAS = row_bias();

  typedef struct packed {
    logic                   first;
    logic                   last;
    logic [CTX_IDX_W-1:0]   ctx;
    logic [PRED_STEP_W-1:0] step;
  } tag_t;

  // rows left after the given number of carry-save levels
  function automatic int rows_after(int levels);
    int rows;
    rows = ADDENDS;
    for (int level = 0; level < levels; level++) begin
      rows = 2 * (rows / 3) + rows % 3;
    end
    return rows;
  endfunction

  function automatic int reduce_levels(int addends);
    int rows;
    int levels;
    rows = addends;
    levels = 0;
    while (rows > 2) begin
      rows = 2 * (rows / 3) + rows % 3;
      levels++;
    end
    return levels;
  endfunction

  // Each Booth row has its sign bit inverted, which adds 2^32 to the row, so the sum of those
  // offsets is taken off once.
  function automatic logic [SUM_W-1:0] row_bias();
    logic [SUM_W-1:0] bias;
    bias = '0;
    for (int i = 0; i < ROWS; i++) begin
      bias = bias - (SUM_W'(1) << (ROW_W - 1 + 2 * i));
    end
    return bias;
  endfunction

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
  logic        [      SUM_W-1:0]            tree          [LEVELS+1][ADDENDS];
  logic        [      SUM_W-1:0]            c_sum_r;
  logic        [      SUM_W-1:0]            c_carry_r;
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

  // Radix-4 Booth rows of theta times phi, reduced to a sum and a carry row
  always_comb begin
    logic [PHI_W+1:0] bits;
    logic [ROW_W-1:0] theta_once;
    logic [ROW_W-1:0] theta_twice;
    logic [SUM_W-1:0] negates;
    bits = {b_phi_r[PHI_W-1], b_phi_r, 1'b0};
    theta_once = {b_theta_r[THETA_W-1], b_theta_r};
    theta_twice = {b_theta_r, 1'b0};
    negates = '0;
    for (int level = 0; level <= LEVELS; level++) begin
      for (int k = 0; k < ADDENDS; k++) begin
        tree[level][k] = '0;
      end
    end
    for (int i = 0; i < ROWS; i++) begin
      logic             once;
      logic             twice;
      logic             negate_row;
      logic [ROW_W-1:0] row;
      once = bits[2*i+1] ^ bits[2*i];
      twice = (bits[2*i+2] && !bits[2*i+1] && !bits[2*i])
          || (!bits[2*i+2] && bits[2*i+1] && bits[2*i]);
      negate_row = bits[2*i+2] && !(bits[2*i+1] && bits[2*i]);
      row = once ? theta_once : (twice ? theta_twice : '0);
      row = row ^ {ROW_W{negate_row}};
      tree[0][i] = SUM_W'({!row[ROW_W-1], row[ROW_W-2:0]}) << (2 * i);
      negates[2*i] = negate_row;
    end
    tree[0][ROWS] = negates;
    tree[0][ROWS+1] = ROW_BIAS;
    for (int level = 0; level < LEVELS; level++) begin
      for (int g = 0; g < rows_after(level) / 3; g++) begin
        tree[level+1][2*g] = tree[level][3*g] ^ tree[level][3*g+1] ^ tree[level][3*g+2];
        tree[level+1][2*g+1] = ((tree[level][3*g] & tree[level][3*g+1])
            | (tree[level][3*g] & tree[level][3*g+2])
            | (tree[level][3*g+1] & tree[level][3*g+2])) << 1;
      end
      for (int k = 3 * (rows_after(level) / 3); k < rows_after(level); k++) begin
        tree[level+1][k-rows_after(level)/3] = tree[level][k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    c_sum_r   <= tree[LEVELS][0];
    c_carry_r <= tree[LEVELS][1];
  end

  // The product joins the sum in carry-save form. The sum starts from the rounding half, so the
  // result needs only the shift and saturation.
  always_ff @(posedge i_clk) begin
    if (valid_r[STAGES-2]) begin
      acc_r <= (tag_r[STAGES-2].first ? ROUND_HALF : acc_r) + signed'(c_sum_r)
          + signed'(c_carry_r);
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

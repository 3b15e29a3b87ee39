module fw_cond_weight
  import fw_pkg::*;
#(
    localparam int SUM_W = COMBINE_SUM_W
) (
    input  logic                       i_clk,
    input  logic                       i_clear,
    input  logic signed [SAMPLE_W-1:0] i_sample,
    input  logic signed [WEIGHT_W-1:0] i_weight,
    input  logic                       i_add,
    output logic signed [   SUM_W-1:0] o_sum
);

  localparam int BOOTH_ROWS = WEIGHT_W / 2;
  localparam int ROW_W = SAMPLE_W + 1;
  localparam int ADDENDS = BOOTH_ROWS + 2;
  localparam int LEVELS = reduce_levels(ADDENDS);
  localparam logic [SUM_W-1:0] ROW_BIAS = row_bias();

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

  // Every Booth row has its sign bit inverted, which adds 2^24 at the row's weight, so the sum
  // of those offsets is taken off once.
  function automatic logic [SUM_W-1:0] row_bias();
    logic [SUM_W-1:0] bias;
    bias = '0;
    for (int i = 0; i < BOOTH_ROWS; i++) begin
      bias = bias - (SUM_W'(1) << (ROW_W - 1 + 2 * i));
    end
    return bias;
  endfunction

  logic        [SUM_W-1:0] tree           [LEVELS+1][ADDENDS];
  logic        [SUM_W-1:0] product_sum_r;
  logic        [SUM_W-1:0] product_carry_r;
  logic        [SUM_W-1:0] merge_sum;
  logic        [SUM_W-1:0] merge_carry;
  logic signed [SUM_W-1:0] sum_r;

  // Booth rows reduced to a sum and a carry row
  always_comb begin
    logic [WEIGHT_W:0] bits;
    logic [ ROW_W-1:0] once_row;
    logic [ ROW_W-1:0] twice_row;
    logic [ SUM_W-1:0] negates;
    bits = {i_weight, 1'b0};
    once_row = {i_sample[SAMPLE_W-1], i_sample};
    twice_row = {i_sample, 1'b0};
    negates = '0;
    for (int level = 0; level <= LEVELS; level++) begin
      for (int k = 0; k < ADDENDS; k++) begin
        tree[level][k] = '0;
      end
    end
    for (int i = 0; i < BOOTH_ROWS; i++) begin
      logic             once;
      logic             twice;
      logic             negate_row;
      logic [ROW_W-1:0] row;
      once = bits[2*i+1] ^ bits[2*i];
      twice = (bits[2*i+2] && !bits[2*i+1] && !bits[2*i])
          || (!bits[2*i+2] && bits[2*i+1] && bits[2*i]);
      negate_row = bits[2*i+2] && !(bits[2*i+1] && bits[2*i]);
      row = once ? once_row : (twice ? twice_row : '0);
      row = row ^ {ROW_W{negate_row}};
      tree[0][i] = SUM_W'({!row[ROW_W-1], row[ROW_W-2:0]}) << (2 * i);
      negates[2*i] = negate_row;
    end
    tree[0][BOOTH_ROWS] = negates;
    tree[0][BOOTH_ROWS+1] = ROW_BIAS;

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
    product_sum_r   <= tree[LEVELS][0];
    product_carry_r <= tree[LEVELS][1];
  end

  // zone sum, the product merged in carry-save form ahead of the one add
  assign merge_sum = sum_r ^ product_sum_r ^ product_carry_r;
  assign merge_carry = ((sum_r & product_sum_r) | (sum_r & product_carry_r)
      | (product_sum_r & product_carry_r)) << 1;

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      sum_r <= '0;
    end else if (i_add) begin
      sum_r <= signed'(merge_sum) + signed'(merge_carry);
    end
  end

  assign o_sum = sum_r;

endmodule

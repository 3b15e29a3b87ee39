module fw_booth_csa #(
    parameter int TERMS = 1,
    parameter int A_W = 16,
    parameter int B_W = 16,
    parameter int OUT_W = 40,
    parameter logic [TERMS-1:0] SUBTRACT = '0,
    parameter logic [OUT_W-1:0] OFFSET = '0
) (
    input  logic [TERMS-1:0][A_W-1:0] i_a,
    input  logic [TERMS-1:0][B_W-1:0] i_b,
    output logic [OUT_W-1:0]          o_sum,
    output logic [OUT_W-1:0]          o_carry
);

  localparam int ROWS = (B_W + 1) / 2;
  localparam int ROW_W = A_W + 1;
  localparam int ADDENDS = TERMS * ROWS + TERMS + 1;
  localparam int LEVELS = reduce_levels(ADDENDS);
  localparam logic [OUT_W-1:0] ROW_BIAS = row_bias();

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
    rows   = addends;
    levels = 0;
    while (rows > 2) begin
      rows = 2 * (rows / 3) + rows % 3;
      levels++;
    end
    return levels;
  endfunction

  // every row goes in with its sign bit inverted, which adds 2^(A_W) at the row's weight, so the
  // sum of those offsets is taken off once, together with the constant offset.
  function automatic logic [OUT_W-1:0] row_bias();
    logic [OUT_W-1:0] bias;
    bias = OFFSET;
    for (int t = 0; t < TERMS; t++) begin
      for (int i = 0; i < ROWS; i++) begin
        bias = bias - (OUT_W'(1) << (ROW_W - 1 + 2 * i));
      end
    end
    return bias;
  endfunction

  logic [OUT_W-1:0] tree[LEVELS+1][ADDENDS];

  always_comb begin
    for (int level = 0; level <= LEVELS; level++) begin
      for (int k = 0; k < ADDENDS; k++) begin
        tree[level][k] = '0;
      end
    end

    // radix-4 Booth rows of each product
    for (int t = 0; t < TERMS; t++) begin
      logic [ 2*ROWS:0] bits;
      logic [ROW_W-1:0] once_row;
      logic [ROW_W-1:0] twice_row;
      logic [OUT_W-1:0] negates;
      bits = {(2 * ROWS)'(signed'(i_b[t])), 1'b0};
      once_row = {i_a[t][A_W-1], i_a[t]};
      twice_row = {i_a[t], 1'b0};
      negates = '0;
      for (int i = 0; i < ROWS; i++) begin
        logic             once;
        logic             twice;
        logic             negate_row;
        logic [ROW_W-1:0] row;
        once = bits[2*i+1] ^ bits[2*i];
        twice = (bits[2*i+2] && !bits[2*i+1] && !bits[2*i])
            || (!bits[2*i+2] && bits[2*i+1] && bits[2*i]);
        negate_row = (bits[2*i+2] && !(bits[2*i+1] && bits[2*i])) ^ SUBTRACT[t];
        row = once ? once_row : (twice ? twice_row : '0);
        row = row ^ {ROW_W{negate_row}};
        tree[0][t*ROWS+i] = OUT_W'({!row[ROW_W-1], row[ROW_W-2:0]}) << (2 * i);
        negates[2*i] = negate_row;
      end
      tree[0][TERMS*ROWS+t] = negates;
    end
    tree[0][ADDENDS-1] = ROW_BIAS;

    // carry-save reduction to two rows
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

  assign o_sum   = tree[LEVELS][0];
  assign o_carry = tree[LEVELS][1];

endmodule

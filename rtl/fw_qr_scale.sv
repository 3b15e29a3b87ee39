module fw_qr_scale
  import fw_pkg::*;
(
    input logic i_clk,

    input  logic signed [ ARRAY_W-1:0] i_value,
    input  logic        [SIGMA0_W-1:0] i_factor,
    input  logic                       i_enable,
    input  logic                       i_wide,
    output logic signed [ ARRAY_W-1:0] o_value
);

  localparam int PART_W = 10;
  localparam int PARTS = ARRAY_W / PART_W;
  localparam int PROD_W = PART_W + SIGMA0_W + 1;
  localparam int PAIR_W = PROD_W + PART_W + 1;
  localparam int FULL_W = ARRAY_W + SIGMA0_W + 1;
  localparam int NARROW_SHIFT = FORGET_FRAC;
  localparam int WIDE_SHIFT = THETA_FRAC;

  // partial products of four 10-bit digits, the top digit signed
  logic signed [ PROD_W-1:0] part_r     [PARTS];
  logic signed [ ARRAY_W-1:0] bypass_r;
  logic                       enable_r;
  logic                       wide_r;

  logic signed [ PAIR_W-1:0] pair_lo_r;
  logic signed [ PAIR_W-1:0] pair_hi_r;
  logic signed [ARRAY_W-1:0] bypass_2r;
  logic                      enable_2r;
  logic                      wide_2r;

  logic signed [ FULL_W-1:0] full;
  logic signed [ FULL_W-1:0] rounded;
  logic signed [ARRAY_W-1:0] value_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < PARTS; i++) begin
      if (i == PARTS - 1) begin
        part_r[i] <= PROD_W'($signed(i_value[i*PART_W+:PART_W]) * $signed({1'b0, i_factor}));
      end else begin
        part_r[i] <= PROD_W'($signed({1'b0, i_value[i*PART_W+:PART_W]}) * $signed({1'b0, i_factor}));
      end
    end
    bypass_r <= i_value;
    enable_r <= i_enable;
    wide_r   <= i_wide;
  end

  // pair sums
  always_ff @(posedge i_clk) begin
    pair_lo_r <= PAIR_W'(part_r[0]) + (PAIR_W'(part_r[1]) <<< PART_W);
    pair_hi_r <= PAIR_W'(part_r[2]) + (PAIR_W'(part_r[3]) <<< PART_W);
    bypass_2r <= bypass_r;
    enable_2r <= enable_r;
    wide_2r   <= wide_r;
  end

  // rounding shift by 16 (forgetting) or 24 (reset of b)
  assign full = FULL_W'(pair_lo_r) + (FULL_W'(pair_hi_r) <<< (2 * PART_W));
  assign rounded = full + (wide_2r ? FULL_W'(1) <<< (WIDE_SHIFT - 1) : FULL_W'(1) <<< (NARROW_SHIFT - 1));

  always_ff @(posedge i_clk) begin
    if (!enable_2r) begin
      value_r <= bypass_2r;
    end else if (wide_2r) begin
      value_r <= ARRAY_W'(rounded >>> WIDE_SHIFT);
    end else begin
      value_r <= ARRAY_W'(rounded >>> NARROW_SHIFT);
    end
  end

  assign o_value = value_r;

endmodule

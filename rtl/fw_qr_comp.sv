module fw_qr_comp
  import fw_pkg::*;
#(
    parameter logic [CORDIC_KINV_W-1:0] KINV = CORDIC_KINV
) (
    input logic i_clk,

    input  logic signed [CORDIC_W-1:0] i_value,
    input  logic                       i_pass,
    output logic signed [ ARRAY_W-1:0] o_value
);

  localparam int PART_W = 12;
  localparam int PARTS = CORDIC_W / PART_W;
  localparam int PROD_W = PART_W + CORDIC_KINV_W + 1;
  localparam int PAIR_W = PROD_W + PART_W + 1;
  localparam int FULL_W = CORDIC_W + CORDIC_KINV_W + 1;
  localparam int OUT_W = FULL_W - CORDIC_COMP_SHIFT;
  localparam logic signed [FULL_W-1:0] HALF = FULL_W'(1) <<< (CORDIC_COMP_SHIFT - 1);
  localparam logic signed [OUT_W-1:0] OUT_MAX = OUT_W'({1'b0, {(ARRAY_W - 1) {1'b1}}});
  localparam logic signed [OUT_W-1:0] OUT_MIN = -OUT_MAX - OUT_W'(1);

  logic signed [  PROD_W-1:0] part_r     [PARTS];
  logic signed [  PAIR_W-1:0] pair_lo_r;
  logic signed [  PAIR_W-1:0] pair_hi_r;
  logic signed [   OUT_W-1:0] scaled_r;
  logic signed [  FULL_W-1:0] full;
  logic signed [ ARRAY_W-1:0] value_r;
  logic signed [ ARRAY_W-1:0] pass_value_r [3];
  logic                       pass_r       [3];

  // partial products of four 12-bit digits with the gain constant
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < PARTS; i++) begin
      if (i == PARTS - 1) begin
        part_r[i] <= PROD_W'($signed(i_value[i*PART_W+:PART_W]) * $signed({1'b0, KINV}));
      end else begin
        part_r[i] <= PROD_W'($signed({1'b0, i_value[i*PART_W+:PART_W]}) * $signed({1'b0, KINV}));
      end
    end
    pass_r[0] <= i_pass;
    pass_value_r[0] <= ARRAY_W'(i_value >>> CORDIC_GUARD);
  end

  always_ff @(posedge i_clk) begin
    pair_lo_r <= PAIR_W'(part_r[0]) + (PAIR_W'(part_r[1]) <<< PART_W);
    pair_hi_r <= PAIR_W'(part_r[2]) + (PAIR_W'(part_r[3]) <<< PART_W);
    pass_r[1] <= pass_r[0];
    pass_value_r[1] <= pass_value_r[0];
  end

  // round and drop the constant fraction and the guard bits
  assign full = FULL_W'(pair_lo_r) + (FULL_W'(pair_hi_r) <<< (2 * PART_W)) + HALF;

  always_ff @(posedge i_clk) begin
    scaled_r <= OUT_W'(full >>> CORDIC_COMP_SHIFT);
    pass_r[2] <= pass_r[1];
    pass_value_r[2] <= pass_value_r[1];
  end

  // saturate to the element width
  always_ff @(posedge i_clk) begin
    if (pass_r[2]) begin
      value_r <= pass_value_r[2];
    end else if (scaled_r > OUT_MAX) begin
      value_r <= ARRAY_W'(OUT_MAX);
    end else if (scaled_r < OUT_MIN) begin
      value_r <= ARRAY_W'(OUT_MIN);
    end else begin
      value_r <= ARRAY_W'(scaled_r);
    end
  end

  assign o_value = value_r;

endmodule

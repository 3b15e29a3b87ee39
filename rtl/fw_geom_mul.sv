module fw_geom_mul #(
    parameter  int A_W     = 16,
    parameter  int B_W     = 16,
    parameter  bit SIGNED  = 1'b0,
    localparam int P_W     = A_W + B_W,
    localparam int B_LO_W  = B_W / 2,
    localparam int B_HI_W  = B_W - B_LO_W
) (
    input  logic           i_clk,
    input  logic [A_W-1:0] i_a,
    input  logic [B_W-1:0] i_b,
    output logic [P_W-1:0] o_product
);

  // Two stages: partial products against each half of b, then their sum. Only b's upper half
  // carries the sign, so the lower partial product is always unsigned in b.
  logic signed [    A_W:0] a_ext;
  logic signed [ B_LO_W:0] b_lo;
  logic signed [   B_HI_W:0] b_hi;
  logic signed [P_W+1:0]   part_lo_r;
  logic signed [P_W+1:0]   part_hi_r;
  logic        [P_W-1:0]   sum;
  logic        [P_W-1:0]   product_r;

  assign a_ext = {SIGNED ? i_a[A_W-1] : 1'b0, i_a};
  assign b_lo  = {1'b0, i_b[B_LO_W-1:0]};
  assign b_hi  = {SIGNED ? i_b[B_W-1] : 1'b0, i_b[B_W-1:B_LO_W]};

  always_ff @(posedge i_clk) begin
    part_lo_r <= (P_W + 2)'(a_ext * b_lo);
    part_hi_r <= (P_W + 2)'(a_ext * b_hi);
  end

  assign sum = P_W'(part_lo_r + (part_hi_r <<< B_LO_W));

  always_ff @(posedge i_clk) begin
    product_r <= sum[P_W-1:0];
  end

  assign o_product = product_r;

endmodule

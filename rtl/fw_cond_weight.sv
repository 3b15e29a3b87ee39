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

  logic        [SUM_W-1:0] product_sum;
  logic        [SUM_W-1:0] product_carry;
  logic        [SUM_W-1:0] product_sum_r;
  logic        [SUM_W-1:0] product_carry_r;
  logic        [SUM_W-1:0] merge_sum;
  logic        [SUM_W-1:0] merge_carry;
  logic signed [SUM_W-1:0] sum_r;

  fw_booth_csa #(
      .TERMS(1),
      .A_W  (SAMPLE_W),
      .B_W  (WEIGHT_W),
      .OUT_W(SUM_W)
  ) u_product (
      .i_a    (i_sample),
      .i_b    (i_weight),
      .o_sum  (product_sum),
      .o_carry(product_carry)
  );

  always_ff @(posedge i_clk) begin
    product_sum_r   <= product_sum;
    product_carry_r <= product_carry;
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

`ifndef SYNTHESIS
  // a clear wins over an add, so a product may never arrive in a clear cycle
  no_add_while_clear :
  assert property (@(posedge i_clk) i_add |-> !i_clear);
`endif

endmodule

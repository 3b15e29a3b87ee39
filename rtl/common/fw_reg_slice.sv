module fw_reg_slice #(
    parameter int WIDTH = 32
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_ready,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data,
    input  logic             i_ready
);

  logic             ready_r;
  logic             valid_r;
  logic [WIDTH-1:0] data_r;
  logic             skid_valid_r;
  logic [WIDTH-1:0] skid_data_r;
  logic             take;
  logic             give;

  // A full slice still takes a word in a cycle in which it gives one, so the ready seen
  // upstream follows i_ready without a cycle of delay once downstream frees a place.
  assign take = i_valid && o_ready;
  assign give = valid_r && i_ready;

  // ready is a flop reset low, so nothing is taken in reset or in the first cycle after it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r      <= 1'b0;
      valid_r      <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (skid_valid_r) begin
        if (give && !take) begin
          skid_valid_r <= 1'b0;
        end
      end else if (take && valid_r && !give) begin
        skid_valid_r <= 1'b1;
      end

      if (skid_valid_r) begin
        valid_r <= 1'b1;
      end else if (take) begin
        valid_r <= 1'b1;
      end else if (give) begin
        valid_r <= 1'b0;
      end

      ready_r <= skid_valid_r ? (give && !take) : !(take && valid_r && !give);
    end
  end

  // data path
  always_ff @(posedge i_clk) begin
    if (skid_valid_r) begin
      if (give) begin
        data_r <= skid_data_r;
      end
    end else if (take && (!valid_r || give)) begin
      data_r <= i_data;
    end

    if (take && valid_r && (skid_valid_r ? give : !give)) begin
      skid_data_r <= i_data;
    end
  end

  assign o_ready = ready_r || (skid_valid_r && i_ready);
  assign o_valid = valid_r;
  assign o_data  = data_r;

`ifndef SYNTHESIS
  ready_tracks_skid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> (ready_r == !skid_valid_r));

  skid_implies_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> valid_r);

  output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));

  idle_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid && !o_ready);
`endif

endmodule

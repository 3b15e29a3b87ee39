module fw_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    localparam int AW = (DEPTH > 2) ? $clog2(DEPTH) : 1,
    localparam int CW = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_ready,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data,
    input  logic             i_ready,
    output logic [   CW-1:0] o_count
);

  localparam logic [AW-1:0] LAST_SLOT = AW'(DEPTH - 1);
  localparam logic [CW-1:0] FULL_COUNT = CW'(DEPTH);

  logic [WIDTH-1:0] slots_r  [DEPTH];
  logic [   AW-1:0] wr_ptr_r;
  logic [   AW-1:0] rd_ptr_r;
  logic [   CW-1:0] count_r;
  logic             push;
  logic             pop;

  assign o_ready = (count_r != FULL_COUNT);
  assign o_valid = (count_r != '0);
  assign o_data  = slots_r[rd_ptr_r];
  assign o_count = count_r;

  assign push    = i_valid && o_ready;
  assign pop     = o_valid && i_ready;

  // storage
  always_ff @(posedge i_clk) begin
    if (push) begin
      slots_r[wr_ptr_r] <= i_data;
    end
  end

  // pointers and occupancy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= (wr_ptr_r == LAST_SLOT) ? '0 : wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= (rd_ptr_r == LAST_SLOT) ? '0 : rd_ptr_r + 1'b1;
      end
      if (push && !pop) begin
        count_r <= count_r + 1'b1;
      end else if (pop && !push) begin
        count_r <= count_r - 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL_COUNT);

  no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (count_r == FULL_COUNT) |-> !push);

  no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (count_r == '0) |-> !pop);

  output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
`endif

endmodule

module fw_ram_1rw #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 16,
    localparam int AW = (DEPTH > 2) ? $clog2(DEPTH) : 1
) (
    input  logic             i_clk,
    input  logic             i_en,
    input  logic             i_wr,
    input  logic [   AW-1:0] i_addr,
    input  logic [WIDTH-1:0] i_wr_data,
    output logic [WIDTH-1:0] o_rd_data
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rd_data_r;

  // read data holds its last value across writes and idle cycles
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_wr) begin
        mem[i_addr] <= i_wr_data;
      end else begin
        rd_data_r <= mem[i_addr];
      end
    end
  end

  assign o_rd_data = rd_data_r;

endmodule

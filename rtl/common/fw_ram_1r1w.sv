module fw_ram_1r1w #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 16,
    // Without HOLD the read data is defined only in the cycle after the read, which saves the
    // hold register of a macro.
    parameter bit HOLD = 1'b1,
    localparam int AW = (DEPTH > 2) ? $clog2(DEPTH) : 1
) (
    input  logic             i_clk,
    input  logic             i_wr_en,
    input  logic [   AW-1:0] i_wr_addr,
    input  logic [WIDTH-1:0] i_wr_data,
    input  logic             i_rd_en,
    input  logic [   AW-1:0] i_rd_addr,
    output logic [WIDTH-1:0] o_rd_data
);

  // arrays past 4,096 bits are refused by the ASAP7 flow as flops, so synthesis there maps them to
  // register file macros
`ifdef FW_ASAP7_MACROS
  localparam bit MACRO = WIDTH * DEPTH > 4096;
`else
  localparam bit MACRO = 1'b0;
`endif

  if (MACRO) begin : g_macro
`ifdef FW_ASAP7_MACROS
    fw_ram_1r1w_macro #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH),
        .HOLD (HOLD)
    ) u_macro (
        .i_clk    (i_clk),
        .i_wr_en  (i_wr_en),
        .i_wr_addr(i_wr_addr),
        .i_wr_data(i_wr_data),
        .i_rd_en  (i_rd_en),
        .i_rd_addr(i_rd_addr),
        .o_rd_data(o_rd_data)
    );
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    // write and read in one block so a read of the written address returns the old word
    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem[i_wr_addr] <= i_wr_data;
      end
      if (i_rd_en) begin
        rd_data_r <= mem[i_rd_addr];
      end
    end

`ifndef SYNTHESIS
    // a read of the data after its cycle sees X, as it would on the macro
    logic rd_fresh_r;

    always_ff @(posedge i_clk) begin
      rd_fresh_r <= i_rd_en;
    end

    assign o_rd_data = (HOLD || rd_fresh_r) ? rd_data_r : 'x;
`else
    assign o_rd_data = rd_data_r;
`endif
  end

endmodule

module fw_ram_1r1w_macro #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 16,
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

  localparam int MACRO_DEPTH = 128;
  localparam int MACRO_WIDTH = 64;
  localparam int MACRO_AW = 7;
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int PADDED_W = COLUMNS * MACRO_WIDTH;
  localparam int ROW_W = (AW > MACRO_AW) ? AW - MACRO_AW : 1;

  logic [MACRO_AW-1:0] wr_word;
  logic [MACRO_AW-1:0] rd_word;
  logic [   ROW_W-1:0] wr_row;
  logic [   ROW_W-1:0] rd_row;
  logic [    ROWS-1:0] wr_row_en;
  logic [    ROWS-1:0] rd_row_en;
  logic [PADDED_W-1:0] wr_data_padded;
  logic [PADDED_W-1:0] wr_mask;
  logic [PADDED_W-1:0] rd_data_row      [ROWS];
  logic [   WIDTH-1:0] rd_data_selected;
  logic [   ROW_W-1:0] rd_row_r;

  // address split into macro row and word
  if (AW > MACRO_AW) begin : g_rows
    assign wr_word = i_wr_addr[MACRO_AW-1:0];
    assign rd_word = i_rd_addr[MACRO_AW-1:0];
    assign wr_row  = i_wr_addr[AW-1:MACRO_AW];
    assign rd_row  = i_rd_addr[AW-1:MACRO_AW];
  end else begin : g_one_row
    always_comb begin
      wr_word = '0;
      rd_word = '0;
      wr_word[AW-1:0] = i_wr_addr;
      rd_word[AW-1:0] = i_rd_addr;
    end

    assign wr_row = '0;
    assign rd_row = '0;
  end

  // full-word writes
  always_comb begin
    wr_data_padded = '0;
    wr_mask = '0;
    wr_data_padded[WIDTH-1:0] = i_wr_data;
    wr_mask[WIDTH-1:0] = '1;
  end

  // macro tiles
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    localparam logic [ROW_W-1:0] ROW_INDEX = ROW_W'(row);

    assign wr_row_en[row] = i_wr_en && (wr_row == ROW_INDEX);
    assign rd_row_en[row] = i_rd_en && (rd_row == ROW_INDEX);

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      fakeregfile_128x64 u_macro (
          .rclk     (i_clk),
          .ren_in   (rd_row_en[row]),
          .raddr_in (rd_word),
          .rdata_out(rd_data_row[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
          .wclk     (i_clk),
          .wen_in   (wr_row_en[row]),
          .waddr_in (wr_word),
          .wdata_in (wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in (wr_mask[column*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  // registered bank select
  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      rd_row_r <= rd_row;
    end
  end

  assign rd_data_selected = rd_data_row[rd_row_r][WIDTH-1:0];

  // the liberty view leaves the macro output undefined after a cycle without ren_in, so the last
  // word read is held here unless the user reads only in the cycle after each read
  if (HOLD) begin : g_hold
    logic             rd_fresh_r;
    logic [WIDTH-1:0] rd_hold_r;

    always_ff @(posedge i_clk) begin
      rd_fresh_r <= i_rd_en;
      if (rd_fresh_r) begin
        rd_hold_r <= rd_data_selected;
      end
    end

    assign o_rd_data = rd_fresh_r ? rd_data_selected : rd_hold_r;
  end else begin : g_no_hold
    assign o_rd_data = rd_data_selected;
  end

endmodule

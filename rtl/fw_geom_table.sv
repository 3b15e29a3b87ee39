module fw_geom_table #(
    parameter  int ENTRY_W = 16,
    parameter  int ENTRIES = 1024,
    parameter  int READS   = 2,
    localparam int ADDR_W  = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // host writes, one entry at a time
    input logic               i_wr_valid,
    input logic [ ADDR_W-1:0] i_wr_addr,
    input logic [ENTRY_W-1:0] i_wr_data,

    // one read port per copy, data in the next cycle
    input  logic [READS-1:0]              i_rd_en,
    input  logic [READS-1:0][ ADDR_W-1:0] i_rd_addr,
    output logic [READS-1:0][ENTRY_W-1:0] o_rd_data
);

  // Entries are packed into 64-bit words so that each copy fills the width of the register-file
  // macro. A write is a read-modify-write through the read port of copy 0.
  localparam int WORD_W = 64;
  localparam int PACK = WORD_W / ENTRY_W;
  localparam int SLOT_W = $clog2(PACK);
  localparam int WORDS = ENTRIES / PACK;
  localparam int WORD_ADDR_W = ADDR_W - SLOT_W;

  // write pipeline
  logic                               merge_valid_r;
  logic [WORD_ADDR_W-1:0]             merge_word_r;
  logic [     SLOT_W-1:0]             merge_slot_r;
  logic [    ENTRY_W-1:0]             merge_data_r;
  logic [     WORD_W-1:0]             merge_base;
  logic [     WORD_W-1:0]             merged;
  logic                               last_valid_r;
  logic [WORD_ADDR_W-1:0]             last_word_r;
  logic [     WORD_W-1:0]             last_data_r;

  // reads
  logic [      READS-1:0]             ram_rd_en;
  logic [      READS-1:0][WORD_ADDR_W-1:0] ram_rd_addr;
  logic [     WORD_W-1:0]             ram_rd_data[READS];
  logic [      READS-1:0][SLOT_W-1:0] rd_slot_r;

  // A write reads its word through copy 0 in the cycle it arrives. Table writes are accepted only
  // while the block is disabled, when no event reads the table.
  always_comb begin
    for (int r = 0; r < READS; r++) begin
      ram_rd_en[r]   = i_rd_en[r];
      ram_rd_addr[r] = i_rd_addr[r][ADDR_W-1:SLOT_W];
    end
    if (i_wr_valid) begin
      ram_rd_en[0]   = 1'b1;
      ram_rd_addr[0] = i_wr_addr[ADDR_W-1:SLOT_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merge_valid_r <= 1'b0;
      last_valid_r  <= 1'b0;
    end else begin
      merge_valid_r <= i_wr_valid;
      last_valid_r  <= merge_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    merge_word_r <= i_wr_addr[ADDR_W-1:SLOT_W];
    merge_slot_r <= i_wr_addr[SLOT_W-1:0];
    merge_data_r <= i_wr_data;
    last_word_r  <= merge_word_r;
    last_data_r  <= merged;
  end

  // the word written in the previous cycle is not yet visible to the read, so it is forwarded
  assign merge_base = (last_valid_r && (last_word_r == merge_word_r)) ? last_data_r :
      ram_rd_data[0];

  always_comb begin
    merged = merge_base;
    merged[merge_slot_r*ENTRY_W+:ENTRY_W] = merge_data_r;
  end

  // copies
  for (genvar r = 0; r < READS; r++) begin : g_copy
    fw_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(WORDS)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (merge_valid_r),
        .i_wr_addr(merge_word_r),
        .i_wr_data(merged),
        .i_rd_en  (ram_rd_en[r]),
        .i_rd_addr(ram_rd_addr[r]),
        .o_rd_data(ram_rd_data[r])
    );

    always_ff @(posedge i_clk) begin
      if (i_rd_en[r]) begin
        rd_slot_r[r] <= i_rd_addr[r][SLOT_W-1:0];
      end
    end

    assign o_rd_data[r] = ram_rd_data[r][rd_slot_r[r]*ENTRY_W+:ENTRY_W];
  end

`ifndef SYNTHESIS
  // writes come only while disabled, so they never meet an event read on copy 0
  write_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> !i_rd_en[0]);

  // whole words of entries
  if (PACK * ENTRY_W != WORD_W || WORDS * PACK != ENTRIES) begin : g_bad_shape
    $error("fw_geom_table: entries must pack whole 64-bit words");
  end
`endif

endmodule

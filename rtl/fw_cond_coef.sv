module fw_cond_coef
  import fw_pkg::*;
  import fw_reg_pkg::*;
#(
    localparam int BIN_W = $clog2(RATE_BINS),
    localparam int PAD_W = 3
) (
    input  logic                                                      i_clk,
    input  logic                                                      i_rst_n,
    input  logic                                                      i_wr_valid,
    input  logic [ COEF_ADDR_W-1:0]                                   i_wr_addr,
    input  logic [      COEF_W-1:0]                                   i_wr_data,
    input  logic                                                      i_swap,
    output logic                                                      o_copy_busy,
    output logic                                                      o_copy_done,
    input  logic [       BIN_W-1:0]                                   i_bin,
    output logic                                                      o_cache_ready,
    output logic [MAX_SECTIONS-1:0][COEF_PER_SECTION-1:0][COEF_W-1:0] o_coef,
    output logic [       PAD_W-1:0]                                   o_pad
);

  localparam int BANKS = 2;
  localparam int BIN_WORDS = COEF_PAD_WORD + 1;
  localparam int DEPTH = RATE_BINS * BIN_WORDS;
  localparam int AW = $clog2(DEPTH);
  localparam int WORD_SEL_W = $clog2(COEF_WORDS_PER_BIN);
  localparam int SECTION_W = $clog2(MAX_SECTIONS);
  localparam int INDEX_W = $clog2(COEF_PER_SECTION);
  localparam logic [AW-1:0] LAST_ADDR = AW'(DEPTH - 1);
  localparam logic [SECTION_W-1:0] LAST_SECTION = SECTION_W'(MAX_SECTIONS - 1);
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(COEF_PER_SECTION - 1);

  typedef logic [MAX_SECTIONS-1:0][COEF_PER_SECTION-1:0][COEF_W-1:0] coef_set_t;

  logic                                   active_r;

  logic      [     BIN_W-1:0]             host_bin;
  logic      [WORD_SEL_W-1:0]             host_word;
  logic                                   host_wr;
  logic      [        AW-1:0]             host_addr;

  logic                                   cache_valid_r;
  logic                                   cache_bank_r;
  logic      [     BIN_W-1:0]             cache_bin_r;
  coef_set_t                              cache_r;
  logic                                   need_fetch;
  logic                                   fetch_start;
  logic                                   fetching_r;
  logic      [        AW-1:0]             fetch_addr_r;
  logic      [ SECTION_W-1:0]             fetch_section_r;
  logic      [   INDEX_W-1:0]             fetch_index_r;
  logic                                   fetch_last;
  logic                                   fetch_pad_r;
  logic                                   fetch_ret_pad_r;
  logic      [     PAD_W-1:0]             pad_r;
  logic                                   fetch_rd;
  logic                                   fetch_ret_r;
  logic      [ SECTION_W-1:0]             fetch_ret_section_r;
  logic      [   INDEX_W-1:0]             fetch_ret_index_r;

  logic                                   copying_r;
  logic      [        AW-1:0]             copy_addr_r;
  logic                                   copy_rd;
  logic                                   copy_ret_r;
  logic      [        AW-1:0]             copy_ret_addr_r;
  logic                                   copy_done_r;

  logic      [     BANKS-1:0]             bank_rd_en;
  logic      [        AW-1:0]             rd_addr;
  logic      [     BANKS-1:0]             bank_wr_en;
  logic      [        AW-1:0]             wr_addr;
  logic      [    COEF_W-1:0]             wr_data;
  logic      [     BANKS-1:0][COEF_W-1:0] bank_rd_data;
  logic      [    COEF_W-1:0]             rd_data;

  // bin row base, bin times 21 without a multiplier
  function automatic logic [AW-1:0] bin_base(input logic [BIN_W-1:0] bin);
    return (AW'(bin) << 4) + (AW'(bin) << 2) + AW'(bin);
  endfunction

  // host writes
  assign host_bin  = i_wr_addr[COEF_ADDR_W-1-:BIN_W];
  assign host_word = i_wr_addr[WORD_SEL_W-1:0];
  assign host_wr   = i_wr_valid && (int'(host_word) <= COEF_PAD_WORD);
  assign host_addr = bin_base(host_bin) + AW'(host_word);

  // bank select and copy engine
  assign copy_rd   = copying_r && !fetch_rd;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r    <= 1'b0;
      copying_r   <= 1'b0;
      copy_addr_r <= '0;
      copy_ret_r  <= 1'b0;
      copy_done_r <= 1'b0;
    end else begin
      copy_ret_r  <= copy_rd;
      copy_done_r <= copy_ret_r && (copy_ret_addr_r == LAST_ADDR);

      if (i_swap) begin
        active_r    <= !active_r;
        copying_r   <= 1'b1;
        copy_addr_r <= '0;
      end else if (copy_rd) begin
        copy_addr_r <= copy_addr_r + 1'b1;
        if (copy_addr_r == LAST_ADDR) begin
          copying_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (copy_rd) begin
      copy_ret_addr_r <= copy_addr_r;
    end
  end

  assign o_copy_busy = copying_r || copy_ret_r;
  assign o_copy_done = copy_done_r;

  // cache fetch of the selected bin
  assign need_fetch = !cache_valid_r || (cache_bank_r != active_r) || (cache_bin_r != i_bin);
  assign fetch_start = !fetching_r && !fetch_ret_r && need_fetch && !i_swap;
  assign fetch_rd = fetching_r;
  assign fetch_last = (fetch_section_r == LAST_SECTION) && (fetch_index_r == LAST_INDEX);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cache_valid_r    <= 1'b0;
      fetching_r       <= 1'b0;
      fetch_ret_r      <= 1'b0;
      fetch_ret_pad_r  <= 1'b0;
      fetch_pad_r      <= 1'b0;
    end else if (i_swap) begin
      cache_valid_r   <= 1'b0;
      fetching_r      <= 1'b0;
      fetch_ret_r     <= 1'b0;
      fetch_ret_pad_r <= 1'b0;
      fetch_pad_r     <= 1'b0;
    end else begin
      fetch_ret_r     <= fetch_rd;
      fetch_ret_pad_r <= fetch_rd && fetch_pad_r;

      // the padding word follows the last coefficient of the bin
      if (fetch_start) begin
        cache_valid_r <= 1'b0;
        fetching_r    <= 1'b1;
      end else if (fetching_r && fetch_pad_r) begin
        fetching_r  <= 1'b0;
        fetch_pad_r <= 1'b0;
      end else if (fetching_r && fetch_last) begin
        fetch_pad_r <= 1'b1;
      end

      if (fetch_ret_pad_r) begin
        cache_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_start) begin
      cache_bank_r    <= active_r;
      cache_bin_r     <= i_bin;
      fetch_addr_r    <= bin_base(i_bin);
      fetch_section_r <= '0;
      fetch_index_r   <= '0;
    end else if (fetching_r) begin
      fetch_addr_r <= fetch_addr_r + 1'b1;
      if (fetch_index_r == LAST_INDEX) begin
        fetch_index_r   <= '0;
        fetch_section_r <= fetch_section_r + 1'b1;
      end else begin
        fetch_index_r <= fetch_index_r + 1'b1;
      end
    end

    fetch_ret_section_r <= fetch_section_r;
    fetch_ret_index_r   <= fetch_index_r;

    if (fetch_ret_r && !fetch_ret_pad_r) begin
      cache_r[fetch_ret_section_r][fetch_ret_index_r] <= rd_data;
    end

    if (fetch_ret_pad_r) begin
      pad_r <= rd_data[PAD_W-1:0];
    end
  end

  assign o_cache_ready = cache_valid_r && !need_fetch && !fetching_r;
  assign o_coef = cache_r;
  assign o_pad = pad_r;

  // banks, reads from the active one and writes to the shadow one
  assign rd_addr = fetch_rd ? fetch_addr_r : copy_addr_r;
  assign wr_addr = copy_ret_r ? copy_ret_addr_r : host_addr;
  assign wr_data = copy_ret_r ? rd_data : i_wr_data;
  assign rd_data = bank_rd_data[active_r];

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign bank_rd_en[b] = (active_r == b[0]) && (fetch_rd || copy_rd);
    assign bank_wr_en[b] = (active_r != b[0]) && (copy_ret_r || host_wr);

    fw_ram_1r1w #(
        .WIDTH(COEF_W),
        .DEPTH(DEPTH)
    ) u_bank (
        .i_clk    (i_clk),
        .i_wr_en  (bank_wr_en[b]),
        .i_wr_addr(wr_addr),
        .i_wr_data(wr_data),
        .i_rd_en  (bank_rd_en[b]),
        .i_rd_addr(rd_addr),
        .o_rd_data(bank_rd_data[b])
    );
  end

`ifndef SYNTHESIS
  fetch_and_copy_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fetch_rd && copy_rd));

  no_host_write_while_copying :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> !o_copy_busy);

  no_swap_while_copying :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap |-> !o_copy_busy);

  shadow_written_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(copy_ret_r && host_wr));

  active_bank_read_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bank_rd_en & bank_wr_en) == '0);

  copy_finishes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      copying_r
  ) |-> ##[DEPTH:4*DEPTH] !copying_r);
`endif

endmodule

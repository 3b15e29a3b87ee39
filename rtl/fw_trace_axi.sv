module fw_trace_axi
  import fw_pkg::*;
  import fw_trace_pkg::*;
#(
    parameter  int VARIANT = VARIANT_CLINICAL,
    localparam int ZONES   = zones_of(VARIANT)
) (
    input logic i_clk,
    input logic i_rst_n,

    // ring registers
    input logic                    i_trace_enable,
    // slots start on a 4 KB boundary, so base bits [11:0] are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [TRACE_ADDR_W-1:0] i_trace_base,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [  RING_PTR_W-1:0] i_trace_slots,
    input logic [  RING_PTR_W-1:0] i_trace_tail,
    input logic                    i_trace_restart,

    // records waiting to be issued
    input  logic                  i_rec_valid,
    input  logic [BUF_SLOT_W-1:0] i_rec_slot,
    output logic                  o_rec_pop,
    input  logic                  i_rec_busy,

    // slots handed back to the record buffer
    output logic                  o_release_head_valid,
    output logic [BUF_SLOT_W-1:0] o_release_head_slot,
    output logic                  o_release_sent_valid,
    output logic [BUF_SLOT_W-1:0] o_release_sent_slot,

    // record beats
    output logic                         o_rd_valid,
    output rec_read_t                    o_rd,
    input  logic      [TRACE_DATA_W-1:0] i_rd_data,

    // ring state and events
    output logic [RING_PTR_W-1:0] o_head,
    output logic                  o_overflow,
    output logic                  o_drop,
    output logic                  o_error,

    // write master
    output logic [  TRACE_ADDR_W-1:0] o_awaddr,
    output logic [               7:0] o_awlen,
    output logic [               2:0] o_awsize,
    output logic [               1:0] o_awburst,
    output logic [               3:0] o_awcache,
    output logic [               2:0] o_awprot,
    output logic                      o_awvalid,
    input  logic                      i_awready,
    output logic [  TRACE_DATA_W-1:0] o_wdata,
    output logic [TRACE_DATA_W/8-1:0] o_wstrb,
    output logic                      o_wlast,
    output logic                      o_wvalid,
    input  logic                      i_wready,
    input  logic [               1:0] i_bresp,
    input  logic                      i_bvalid,
    output logic                      o_bready
);

  localparam int RECORD_WORDS = record_words_of(VARIANT);
  localparam int ZONE_WORDS = zone_words_of(VARIANT);
  localparam int SLOT_SHIFT = slot_shift_of(VARIANT);
  localparam int PAGE = 12;
  localparam int OFFSET_W = RING_PTR_W + SLOT_SHIFT;
  localparam logic [ZONE_W-1:0] LAST_ZONE = ZONE_W'(ZONES - 1);
  localparam logic [2:0] LAST_ZONE_WORD = 3'(ZONE_WORDS - 1);
  localparam logic [2:0] LAST_HDR_WORD = 3'(HDR_WORDS - 1);
  localparam int WFIFO_CNT_W = $clog2(WFIFO_DEPTH + 1);

  typedef struct packed {
    logic [TRACE_DATA_W-1:0] data;
    logic                    last;
  } wbeat_t;

  localparam int WBEAT_W = $bits(wbeat_t);

  // ring pointers and response accounting
  logic   [   RING_PTR_W-1:0] issue_r;
  logic   [   RING_PTR_W-1:0] issue_next;
  logic   [   RING_PTR_W-1:0] head_r;
  logic   [   RING_PTR_W-1:0] head_next;
  logic                       ring_full;
  logic   [OUTSTANDING_W-1:0] outstanding_r;
  logic   [OUTSTANDING_W-1:0] outstanding_nxt;
  logic   [OUTSTANDING_W-1:0] stale_r;
  logic                       error_mode_r;
  logic                       response;
  logic                       response_counted;
  logic                       response_ok;
  logic                       response_bad;
  logic                       drain_done;
  logic                       draining;

  // issue
  logic                       aw_free;
  logic                       can_issue;
  logic                       issue;
  logic                       discard;
  logic                       ring_drop;
  logic   [     OFFSET_W-1:0] slot_offset;
  logic   [ TRACE_ADDR_W-1:0] issue_addr;
  logic                       awvalid_r;
  logic   [ TRACE_ADDR_W-1:0] awaddr_r;
  logic                       bready_r;

  // records whose beats are still to be read
  logic                       wq_ready;
  logic                       wq_valid;
  logic   [   BUF_SLOT_W-1:0] wq_slot;
  logic                       wq_pop;
  logic   [OUTSTANDING_W-1:0] wq_count;

  // beat reader
  logic                       reader_active_r;
  logic   [   BUF_SLOT_W-1:0] reader_slot_r;
  logic                       reader_header_r;
  logic   [       ZONE_W-1:0] reader_zone_r;
  logic   [              2:0] reader_word_r;
  logic                       reader_last;
  logic                       reader_step;
  logic                       read_pending_r;
  logic                       read_last_r;
  logic   [  WFIFO_CNT_W-1:0] wfifo_count;
  logic                       wfifo_room;
  wbeat_t                     wbeat_in;
  wbeat_t                     wbeat_out;
  logic                       wfifo_valid;
  logic                       wfifo_ready;

  // slot arithmetic
  function automatic logic [RING_PTR_W-1:0] ring_next(logic [RING_PTR_W-1:0] ptr,
                                                      logic [RING_PTR_W-1:0] slots);
    return (ptr + 1'b1 == slots) ? '0 : ptr + 1'b1;
  endfunction

  assign issue_next = ring_next(issue_r, i_trace_slots);
  assign head_next = ring_next(head_r, i_trace_slots);
  assign ring_full = (i_trace_slots < RING_PTR_W'(2)) || (issue_next == i_trace_tail);

  // slot address, base bits below 4 KB ignored
  assign slot_offset = OFFSET_W'(issue_r) << SLOT_SHIFT;
  assign issue_addr = {
    i_trace_base[TRACE_ADDR_W-1:PAGE] + (TRACE_ADDR_W - PAGE)'(slot_offset[OFFSET_W-1:PAGE]),
    slot_offset[PAGE-1:0]
  };

  // head of the record queue: leave out, drop whole, or issue
  // the drain starts in the cycle the error response is taken, so issue and full-ring drops
  // hold off in that cycle too and no address rises after the error
  assign draining = error_mode_r || response_bad;
  assign aw_free = !awvalid_r || i_awready;
  assign can_issue = !draining && !i_trace_restart && outstanding_r != OUTSTANDING_W'(OUTSTANDING_MAX) &&
      aw_free && wq_ready;
  assign discard = i_rec_valid && !i_trace_enable;
  assign ring_drop = i_rec_valid && i_trace_enable && !draining && ring_full && !i_rec_busy;
  assign issue = i_rec_valid && i_trace_enable && !ring_full && can_issue;
  assign o_rec_pop = discard || ring_drop || issue;

  assign o_release_head_valid = discard || ring_drop;
  assign o_release_head_slot = i_rec_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r <= 1'b0;
    end else if (issue) begin
      awvalid_r <= 1'b1;
    end else if (i_awready) begin
      awvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      awaddr_r <= issue_addr;
    end
  end

  // responses, in issue order
  assign response = i_bvalid && o_bready;
  assign response_counted = response && outstanding_r != '0 && stale_r == '0;
  assign response_ok = response_counted && !error_mode_r && i_bresp == RESP_OKAY;
  assign response_bad = response_counted && i_bresp != RESP_OKAY;

  always_comb begin
    outstanding_nxt = outstanding_r;
    if (issue) begin
      outstanding_nxt = outstanding_nxt + 1'b1;
    end
    if (response && outstanding_r != '0) begin
      outstanding_nxt = outstanding_nxt - 1'b1;
    end
  end

  assign drain_done = error_mode_r && outstanding_nxt == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r       <= '0;
      head_r        <= '0;
      outstanding_r <= '0;
      stale_r       <= '0;
      error_mode_r  <= 1'b0;
      bready_r      <= 1'b0;
    end else begin
      bready_r      <= 1'b1;
      outstanding_r <= outstanding_nxt;
      if (i_trace_restart) begin
        issue_r      <= '0;
        head_r       <= '0;
        error_mode_r <= 1'b0;
        stale_r      <= outstanding_nxt;
      end else begin
        if (response && outstanding_r != '0 && stale_r != '0) begin
          stale_r <= stale_r - 1'b1;
        end
        if (response_ok) begin
          head_r <= head_next;
        end
        if (drain_done) begin
          error_mode_r <= 1'b0;
          issue_r      <= head_r;
        end else if (response_bad) begin
          error_mode_r <= 1'b1;
        end
        if (issue) begin
          issue_r <= issue_next;
        end
      end
    end
  end

  // records wait here from their address until their last beat is read
  fw_fifo #(
      .WIDTH(BUF_SLOT_W),
      .DEPTH(OUTSTANDING_MAX)
  ) u_write_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue),
      .i_data (i_rec_slot),
      .o_ready(wq_ready),
      .o_valid(wq_valid),
      .o_data (wq_slot),
      .i_ready(wq_pop),
      .o_count(wq_count)
  );

  // beat reader, one read per cycle while the beat FIFO has room
  assign wfifo_room = (WFIFO_CNT_W'(read_pending_r) + wfifo_count) < WFIFO_CNT_W'(WFIFO_DEPTH);
  assign reader_step = reader_active_r && wfifo_room;
  assign reader_last = !reader_header_r && reader_zone_r == LAST_ZONE && reader_word_r == LAST_ZONE_WORD;
  assign wq_pop = wq_valid && (!reader_active_r || (reader_step && reader_last));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reader_active_r <= 1'b0;
    end else if (wq_pop) begin
      reader_active_r <= 1'b1;
    end else if (reader_step && reader_last) begin
      reader_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wq_pop) begin
      reader_slot_r   <= wq_slot;
      reader_header_r <= 1'b1;
      reader_zone_r   <= '0;
      reader_word_r   <= '0;
    end else if (reader_step) begin
      if (reader_header_r) begin
        reader_header_r <= reader_word_r != LAST_HDR_WORD;
        reader_word_r   <= (reader_word_r == LAST_HDR_WORD) ? '0 : reader_word_r + 1'b1;
      end else if (reader_word_r == LAST_ZONE_WORD) begin
        reader_word_r <= '0;
        reader_zone_r <= reader_zone_r + 1'b1;
      end else begin
        reader_word_r <= reader_word_r + 1'b1;
      end
    end
  end

  assign o_rd_valid = reader_step;
  assign o_rd.slot = reader_slot_r;
  assign o_rd.header = reader_header_r;
  assign o_rd.zone = reader_zone_r;
  assign o_rd.word = reader_word_r;

  // the slot is free once its last beat has been read
  assign o_release_sent_valid = reader_step && reader_last;
  assign o_release_sent_slot = reader_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pending_r <= 1'b0;
    end else begin
      read_pending_r <= reader_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (reader_step) begin
      read_last_r <= reader_last;
    end
  end

  assign wbeat_in.data = i_rd_data;
  assign wbeat_in.last = read_last_r;

  fw_fifo #(
      .WIDTH(WBEAT_W),
      .DEPTH(WFIFO_DEPTH)
  ) u_beats (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(read_pending_r),
      .i_data (wbeat_in),
      .o_ready(wfifo_ready),
      .o_valid(wfifo_valid),
      .o_data (wbeat_out),
      .i_ready(i_wready),
      .o_count(wfifo_count)
  );

  // write master outputs, quiet while reset is asserted, before any edge has sampled it
  assign o_awaddr = awaddr_r;
  assign o_awlen = 8'(RECORD_WORDS - 1);
  assign o_awsize = 3'd3;
  assign o_awburst = 2'b01;
  assign o_awcache = '0;
  assign o_awprot = '0;
  assign o_awvalid = i_rst_n && awvalid_r;
  assign o_wdata = wbeat_out.data;
  assign o_wstrb = '1;
  assign o_wlast = wbeat_out.last;
  assign o_wvalid = i_rst_n && wfifo_valid;
  assign o_bready = i_rst_n && bready_r;

  assign o_head = head_r;
  assign o_overflow = ring_drop;
  assign o_drop = response_counted && (error_mode_r || response_bad);
  assign o_error = response_bad;

`ifndef SYNTHESIS
  // address and data hold until taken
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_awvalid && !i_awready |=> o_awvalid && $stable(
      o_awaddr
  ));
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wvalid && !i_wready |=> o_wvalid && $stable(
      o_wdata
  ) && $stable(
      o_wlast
  ));

  // no burst crosses a 4 KB page
  a_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_awvalid |-> (TRACE_ADDR_W - PAGE)'((o_awaddr + TRACE_ADDR_W'(RECORD_WORDS * 8 - 1)) >> PAGE) ==
        (TRACE_ADDR_W - PAGE)'(o_awaddr >> PAGE));

  // outstanding bursts bounded, stale responses among them
  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    outstanding_r <= OUTSTANDING_W'(OUTSTANDING_MAX));
  a_stale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stale_r <= outstanding_r);

  // issue stops while responses drain after an error
  a_no_issue_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) error_mode_r |-> !issue);
  a_no_issue_on_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) response_bad |-> !issue && !ring_drop);

  // the reader never runs past the beat FIFO
  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_pending_r |-> wfifo_ready);

  // records being written never outnumber outstanding bursts
  a_write_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_count <= outstanding_r);

  // a record is dropped or issued, never both
  a_one_fate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({discard, ring_drop, issue}));
`endif

endmodule

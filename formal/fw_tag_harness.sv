module fw_tag_harness
  import fw_pkg::*;
#(
    parameter  int VARIANT       = VARIANT_CLINICAL,
    localparam int LANES         = lanes_of(VARIANT),
    localparam int STREAM_W      = WORD_W * LANES,
    localparam int STREAM_KEEP_W = KEEP_W * LANES
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_beat_valid,
    input stream_lane_t [LANES-1:0] i_beat_lanes,
    input logic                     i_beat_last,
    input logic                     i_beat_restart,
    input logic                     i_marker_valid,
    input marker_req_t              i_marker,
    input logic                     i_m_tready,
    input logic                     i_pick
);

  localparam int GATE_LSB = 9;
  localparam int OWED_MAX = FRAME_LIMIT + LANES;

  // one item of the output stream as the ports show it
  typedef struct packed {
    logic [STREAM_W-1:0]      data;
    logic [STREAM_KEEP_W-1:0] keep;
    logic                     last;
  } item_t;

  logic                            beat_ready;
  logic                            marker_ready;
  logic        [     STREAM_W-1:0] m_tdata;
  logic        [STREAM_KEEP_W-1:0] m_tkeep;
  logic                            m_tlast;
  logic                            m_tvalid;
  gate_stats_t                     gate_stats;
  logic                            marker_sent;
  logic        [       GATE_W-1:0] inline_gate;

  fw_tag #(
      .VARIANT(VARIANT)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_beat_valid  (i_beat_valid),
      .i_beat_lanes  (i_beat_lanes),
      .i_beat_last   (i_beat_last),
      .i_beat_restart(i_beat_restart),
      .o_beat_ready  (beat_ready),
      .i_marker_valid(i_marker_valid),
      .i_marker      (i_marker),
      .o_marker_ready(marker_ready),
      .o_m_tdata     (m_tdata),
      .o_m_tkeep     (m_tkeep),
      .o_m_tlast     (m_tlast),
      .o_m_tvalid    (m_tvalid),
      .i_m_tready    (i_m_tready),
      .o_gate_stats  (gate_stats),
      .o_marker_sent (marker_sent),
      .o_inline_gate (inline_gate)
  );

  // port events
  logic beat_in;
  logic marker_in;
  logic item_in;
  logic item_out;

  assign beat_in   = i_beat_valid && beat_ready;
  assign marker_in = i_marker_valid && marker_ready;
  assign item_in   = beat_in || marker_in;
  assign item_out  = m_tvalid && i_m_tready;

  // reset in the first cycle, then at will
  logic started = 1'b0;

  always_ff @(posedge i_clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!i_rst_n);
  end

  // sources hold an offered item until it is taken
  logic                     live_r;
  logic                     beat_wait_r;
  stream_lane_t [LANES-1:0] beat_lanes_r;
  logic                     beat_last_r;
  logic                     beat_restart_r;
  logic                     marker_wait_r;
  marker_req_t              marker_r;

  always_ff @(posedge i_clk) begin
    live_r         <= i_rst_n;
    beat_wait_r    <= i_rst_n && i_beat_valid && !beat_ready;
    beat_lanes_r   <= i_beat_lanes;
    beat_last_r    <= i_beat_last;
    beat_restart_r <= i_beat_restart;
    marker_wait_r  <= i_rst_n && i_marker_valid && !marker_ready;
    marker_r       <= i_marker;
  end

  // closes passed at the input and at the output without their marker
  localparam int OWED_W = 3;

  logic [OWED_W-1:0] beat_closes;
  logic [OWED_W-1:0] owed_in_r;
  logic [OWED_W-1:0] owed_out_r;

  always_comb begin
    beat_closes = '0;
    for (int i = 0; i < LANES; i++) begin
      beat_closes = beat_closes + OWED_W'(i_beat_lanes[i].close);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_in_r <= '0;
    end else if (marker_in) begin
      owed_in_r <= owed_in_r - 1'b1;
    end else if (beat_in) begin
      owed_in_r <= owed_in_r + beat_closes;
    end
  end

  // The frame limit upstream keeps at most 1 + LANES frames between the acceptance of their
  // closing beat and their marker, so no more closes are offered than that.
  always_comb begin
    if (i_rst_n && i_beat_valid) begin
      assume (owed_in_r + beat_closes <= OWED_W'(OWED_MAX));
    end
  end

  always_comb begin
    if (i_rst_n && beat_wait_r) begin
      assume (i_beat_valid && i_beat_lanes == beat_lanes_r && i_beat_last == beat_last_r &&
              i_beat_restart == beat_restart_r);
    end
    if (i_rst_n && marker_wait_r) begin
      assume (i_marker_valid && i_marker == marker_r);
    end
  end

  // reference inline gate, from the input ports alone
  logic [GATE_W-1:0] gate_model_r;
  logic [GATE_W-1:0] beat_gate_model;

  assign beat_gate_model = i_beat_restart ? '0 : gate_model_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_model_r <= '0;
    end else if (marker_in) begin
      gate_model_r <= i_marker.inline_gate;
    end else if (beat_in) begin
      gate_model_r <= beat_gate_model;
    end
  end

  // expected output of the item taken this cycle
  item_t beat_item;
  item_t marker_item;
  item_t in_item;

  always_comb begin
    beat_item      = '0;
    beat_item.last = i_beat_last;
    for (int i = 0; i < LANES; i++) begin
      if (i_beat_lanes[i].valid) begin
        beat_item.data[WORD_W*i+:WORD_W] = i_beat_lanes[i].word;
        if (i_beat_lanes[i].retag) begin
          beat_item.data[WORD_W*i+GATE_LSB+:GATE_W] = beat_gate_model;
        end
        beat_item.keep[KEEP_W*i+:KEEP_W] = '1;
      end
    end

    // gate marker word, bit positions of the word format
    marker_item                  = '0;
    marker_item.data[63:62]      = 2'b10;
    marker_item.data[61:58]      = 4'd0;
    marker_item.data[57:42]      = i_marker.frame;
    marker_item.data[41:38]      = i_marker.retro_gate;
    marker_item.data[37:34]      = i_marker.inline_gate;
    marker_item.data[33:30]      = i_marker.reject;
    marker_item.data[29:14]      = i_marker.amplitude;
    marker_item.keep[KEEP_W-1:0] = '1;

    in_item                      = marker_in ? marker_item : beat_item;
  end

  // items in flight, and one tracked item picked at will
  localparam int COUNT_W = 3;

  logic  [COUNT_W-1:0] inflight_r;
  logic                tracking_r;
  logic                picked_r;
  logic  [COUNT_W-1:0] ahead_r;
  item_t               expect_r;
  logic                pick;
  logic                tracked_out;

  assign pick        = i_pick && item_in && !picked_r;
  assign tracked_out = tracking_r && item_out && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
      tracking_r <= 1'b0;
      picked_r   <= 1'b0;
      ahead_r    <= '0;
    end else begin
      inflight_r <= inflight_r + COUNT_W'(item_in) - COUNT_W'(item_out);
      if (pick) begin
        picked_r   <= 1'b1;
        tracking_r <= 1'b1;
        ahead_r    <= inflight_r - COUNT_W'(item_out);
        expect_r   <= in_item;
      end else if (tracking_r && item_out) begin
        if (ahead_r == '0) begin
          tracking_r <= 1'b0;
        end else begin
          ahead_r <= ahead_r - 1'b1;
        end
      end
    end
  end

  // held output
  logic                     out_wait_r;
  logic [     STREAM_W-1:0] out_data_r;
  logic [STREAM_KEEP_W-1:0] out_keep_r;
  logic                     out_last_r;

  always_ff @(posedge i_clk) begin
    out_wait_r <= i_rst_n && m_tvalid && !i_m_tready;
    out_data_r <= m_tdata;
    out_keep_r <= m_tkeep;
    out_last_r <= m_tlast;
  end

  // flags of the items in flight, in order, for the gate check at the output
  typedef struct packed {
    logic              marker;
    logic              restart;
    logic [LANES-1:0]  retag;
    logic [OWED_W-1:0] closes;
  } flags_t;

  localparam int FLAG_SLOTS = 4;

  flags_t              flags_r    [FLAG_SLOTS];
  flags_t              flags_in;
  logic   [       1:0] flags_wr_r;
  logic   [       1:0] flags_rd_r;
  logic   [GATE_W-1:0] out_gate_r;
  logic   [GATE_W-1:0] out_gate;
  flags_t              flags_out;

  always_comb begin
    flags_in.marker  = marker_in;
    flags_in.restart = !marker_in && i_beat_restart;
    flags_in.closes  = marker_in ? '0 : beat_closes;
    for (int i = 0; i < LANES; i++) begin
      flags_in.retag[i] = !marker_in && i_beat_lanes[i].valid && i_beat_lanes[i].retag;
    end
  end

  assign flags_out = flags_r[flags_rd_r];
  assign out_gate  = flags_out.restart ? '0 : out_gate_r;

  always_ff @(posedge i_clk) begin
    if (item_in) begin
      flags_r[flags_wr_r] <= flags_in;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flags_wr_r <= '0;
      flags_rd_r <= '0;
      out_gate_r <= '0;
      owed_out_r <= '0;
    end else begin
      if (item_in) begin
        flags_wr_r <= flags_wr_r + 1'b1;
      end
      if (item_out) begin
        flags_rd_r <= flags_rd_r + 1'b1;
        // the inline gate a marker announces is read from the marker word that left
        out_gate_r <= flags_out.marker ? m_tdata[37:34] : out_gate;
        owed_out_r <= flags_out.marker ? owed_out_r - 1'b1 : owed_out_r + flags_out.closes;
      end
    end
  end

  // every retagged event leaves with the inline gate of the last marker before it, counting
  // only markers that left after the last restart beat, and 0 without one
  for (genvar i = 0; i < LANES; i++) begin : g_lane_gate
    event_gate_at_output :
    assert property (@(posedge i_clk) !(i_rst_n && item_out && flags_out.retag[i] &&
        m_tdata[WORD_W*i+GATE_LSB+:GATE_W] != out_gate));
  end

  // the tracked item leaves once, after every earlier item, unchanged but for the gate field
  tracked_data :
  assert property (@(posedge i_clk) !(i_rst_n && tracked_out && m_tdata != expect_r.data));

  tracked_keep :
  assert property (@(posedge i_clk) !(i_rst_n && tracked_out && m_tkeep != expect_r.keep));

  tracked_last :
  assert property (@(posedge i_clk) !(i_rst_n && tracked_out && m_tlast != expect_r.last));

  // nothing leaves that did not enter
  no_invented_item :
  assert property (@(posedge i_clk) !(i_rst_n && item_out && inflight_r == '0));

  // nothing held is kept back from a ready output
  held_item_offered :
  assert property (@(posedge i_clk) !(i_rst_n && inflight_r != '0 && !m_tvalid));

  // at most two items in flight
  inflight_bounded :
  assert property (@(posedge i_clk) !(i_rst_n && inflight_r > COUNT_W'(2)));

  // the tracked item is among those in flight
  tracked_in_flight :
  assert property (@(posedge i_clk) !(i_rst_n && tracking_r && ahead_r >= inflight_r));

  // a marker is taken, and leaves, only behind the beat that closes its frame
  marker_after_close_in :
  assert property (@(posedge i_clk) !(i_rst_n && marker_in && owed_in_r == '0));

  marker_after_close_out :
  assert property (@(posedge i_clk) !(i_rst_n && item_out && flags_out.marker && owed_out_r == '0));

  // the output slice takes an item when it holds fewer than two or one leaves
  logic out_free;

  assign out_free = live_r && (inflight_r < COUNT_W'(2) || i_m_tready);

  // a marker whose closing beat has passed goes ahead of the input beat
  marker_first :
  assert property (@(posedge i_clk) !(i_rst_n && i_marker_valid && owed_in_r != '0 &&
      (beat_ready || marker_ready != out_free)));

  // a marker that waits for its closing beat is not taken and holds back no beat
  marker_waits_for_close :
  assert property (@(posedge i_clk) !(i_rst_n && owed_in_r == '0 && marker_ready));

  beat_free_of_waiting_marker :
  assert property (@(posedge i_clk) !(i_rst_n && !(i_marker_valid && owed_in_r != '0) &&
      beat_ready != out_free));

  // the inline gate is the last marker's, or 0 after a restart beat
  inline_gate_model :
  assert property (@(posedge i_clk) !(i_rst_n && inline_gate != gate_model_r));

  // output held until taken
  output_held :
  assert property (@(posedge i_clk) !(i_rst_n && out_wait_r &&
      !(m_tvalid && m_tdata == out_data_r && m_tkeep == out_keep_r && m_tlast == out_last_r)));

  // nothing offered in reset or in the cycle after
  quiet_after_reset :
  assert property (@(posedge i_clk) !((!i_rst_n || !live_r) && m_tvalid));

  // reachability of the cases above
  cover_marker_gate_on_event :
  cover property (@(posedge i_clk) i_rst_n && item_out && flags_out.retag[LANES-1] &&
      out_gate != '0);

  cover_restart_clears_gate :
  cover property (@(posedge i_clk) i_rst_n && item_out && flags_out.restart &&
      flags_out.retag[LANES-1] && out_gate_r != '0);

  logic restart_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_out_r <= 1'b0;
    end else if (item_out && flags_out.restart) begin
      restart_out_r <= 1'b1;
    end
  end

  cover_marker_gate_after_restart :
  cover property (@(posedge i_clk) i_rst_n && item_out && restart_out_r && !flags_out.restart &&
      flags_out.retag[LANES-1] && out_gate != '0);

  cover_tracked_beat :
  cover property (@(posedge i_clk) i_rst_n && tracked_out && !flags_out.marker &&
      flags_out.retag[LANES-1]);

  cover_tracked_marker :
  cover property (@(posedge i_clk) i_rst_n && tracked_out && flags_out.marker && m_tdata[37:34] != '0);

  cover_close_passes_waiting_marker :
  cover property (@(posedge i_clk) i_rst_n && i_marker_valid && !marker_ready && beat_in &&
      i_beat_lanes[0].close);

  cover_marker_behind_close_at_output :
  cover property (@(posedge i_clk) i_rst_n && item_out && flags_out.marker && owed_out_r ==
      OWED_W'(LANES));

  cover_two_in_flight :
  cover property (@(posedge i_clk) i_rst_n && inflight_r == COUNT_W'(2) && tracking_r &&
      ahead_r == COUNT_W'(1));

endmodule

module fw_tag
  import fw_pkg::*;
#(
    parameter int VARIANT = VARIANT_CLINICAL,
    localparam int LANES = lanes_of(VARIANT),
    localparam int STREAM_W = WORD_W * LANES,
    localparam int STREAM_KEEP_W = KEEP_W * LANES
) (
    input logic i_clk,
    input logic i_rst_n,

    // beats from ingress
    input  logic                     i_beat_valid,
    input  stream_lane_t [LANES-1:0] i_beat_lanes,
    input  logic                     i_beat_last,
    input  logic                     i_beat_restart,
    output logic                     o_beat_ready,

    // marker requests from the gate unit
    input  logic        i_marker_valid,
    input  marker_req_t i_marker,
    output logic        o_marker_ready,

    // list-mode output
    output logic [     STREAM_W-1:0] o_m_tdata,
    output logic [STREAM_KEEP_W-1:0] o_m_tkeep,
    output logic                     o_m_tlast,
    output logic                     o_m_tvalid,
    input  logic                     i_m_tready,

    // status
    output gate_stats_t              o_gate_stats,
    output logic                     o_marker_sent,
    output logic        [GATE_W-1:0] o_inline_gate
);

  typedef struct packed {
    logic [STREAM_W-1:0]      data;
    logic [STREAM_KEEP_W-1:0] keep;
    logic                     last;
    logic                     marker;
    logic [GATE_W-1:0]        gate;
    logic [1:0]               events;
    logic [1:0]               tags;
  } out_beat_t;

  localparam int OUT_W = $bits(out_beat_t);
  localparam int GATE_LSB = 9;
  localparam int OWED_MAX = FRAME_LIMIT + LANES;
  localparam int OWED_W = $clog2(OWED_MAX + 1);

  logic                      out_ready;
  logic                      send_marker;
  logic                      send_beat;
  logic                      push;
  out_beat_t                 beat_out;
  out_beat_t                 marker_out;
  out_beat_t                 push_data;
  out_beat_t                 slice_data;
  logic         [ OUT_W-1:0] slice_out;
  logic                      slice_valid;
  gate_marker_t              marker_word;

  logic         [GATE_W-1:0] inline_r;
  logic         [GATE_W-1:0] beat_gate;
  gate_stats_t               gate_stats_r;
  logic                      marker_sent_r;
  logic         [OWED_W-1:0] beat_closes;
  logic         [OWED_W-1:0] closes_owed_r;
  logic                      marker_due;

  // closes passed without their marker
  always_comb begin
    beat_closes = '0;
    for (int i = 0; i < LANES; i++) begin
      beat_closes = beat_closes + OWED_W'(i_beat_lanes[i].close);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closes_owed_r <= '0;
    end else begin
      closes_owed_r <= closes_owed_r + (send_beat ? beat_closes : '0) - OWED_W'(send_marker);
    end
  end

  // A marker goes ahead of the input beat only once its closing beat has passed. With m_axis
  // stalled the marker can arrive while that beat still waits in the ingress slice.
  assign marker_due     = (closes_owed_r != '0);
  assign send_marker    = i_marker_valid && marker_due && out_ready;
  assign o_marker_ready = out_ready && marker_due;
  assign o_beat_ready   = out_ready && !(i_marker_valid && marker_due);
  assign send_beat      = i_beat_valid && o_beat_ready;
  assign push           = send_marker || send_beat;

  // the first beat of a scan is tagged from a cleared inline gate
  assign beat_gate      = i_beat_restart ? '0 : inline_r;

  // input beat with the gate field written
  always_comb begin
    beat_out        = '0;
    beat_out.last   = i_beat_last;
    beat_out.marker = 1'b0;
    beat_out.gate   = beat_gate;
    for (int i = 0; i < LANES; i++) begin
      if (i_beat_lanes[i].valid) begin
        beat_out.data[WORD_W*i+:WORD_W] = i_beat_lanes[i].word;
        if (i_beat_lanes[i].retag) begin
          beat_out.data[WORD_W*i+GATE_LSB+:GATE_W] = beat_gate;
          beat_out.events = beat_out.events + 1'b1;
        end
        if (i_beat_lanes[i].dwell) begin
          beat_out.tags = beat_out.tags + 1'b1;
        end
        beat_out.keep[KEEP_W*i+:KEEP_W] = '1;
      end
    end
  end

  // marker beat, lane 0 only
  always_comb begin
    marker_word                 = '0;
    marker_word.kind            = WORD_MARKER;
    marker_word.subtype         = SUBTYPE_GATE;
    marker_word.frame           = i_marker.frame;
    marker_word.retro_gate      = i_marker.retro_gate;
    marker_word.inline_gate     = i_marker.inline_gate;
    marker_word.reject          = i_marker.reject;
    marker_word.amplitude       = i_marker.amplitude;

    marker_out                  = '0;
    marker_out.data[WORD_W-1:0] = marker_word;
    marker_out.keep[KEEP_W-1:0] = '1;
    marker_out.marker           = 1'b1;
    marker_out.gate             = i_marker.inline_gate;
  end

  assign push_data = send_marker ? marker_out : beat_out;

  fw_reg_slice #(
      .WIDTH(OUT_W)
  ) u_out_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push),
      .i_data (push_data),
      .o_ready(out_ready),
      .o_valid(slice_valid),
      .o_data (slice_out),
      .i_ready(i_m_tready)
  );

  assign slice_data = out_beat_t'(slice_out);
  assign o_m_tdata  = slice_data.data;
  assign o_m_tkeep  = slice_data.keep;
  assign o_m_tlast  = slice_data.last;
  // valid is held low through the first cycle of a reset, before the slice flops are cleared
  assign o_m_tvalid = i_rst_n && slice_valid;

  // inline gate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inline_r <= '0;
    end else if (send_marker) begin
      inline_r <= i_marker.inline_gate;
    end else if (send_beat) begin
      inline_r <= beat_gate;
    end
  end

  // gate statistics for the beats that leave
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_stats_r  <= '0;
      marker_sent_r <= 1'b0;
    end else begin
      gate_stats_r.valid  <= slice_valid && i_m_tready && !slice_data.marker;
      gate_stats_r.gate   <= slice_data.gate;
      gate_stats_r.events <= slice_data.events;
      gate_stats_r.tags   <= slice_data.tags;
      marker_sent_r       <= slice_valid && i_m_tready && slice_data.marker;
    end
  end

  assign o_gate_stats  = gate_stats_r;
  assign o_marker_sent = marker_sent_r;
  assign o_inline_gate = inline_r;

`ifndef SYNTHESIS
  output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_tvalid && !i_m_tready |=> o_m_tvalid && $stable(
      o_m_tdata
  ) && $stable(
      o_m_tkeep
  ) && $stable(
      o_m_tlast
  ));

  no_output_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_m_tvalid);

  no_output_after_reset :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> !o_m_tvalid);

  one_source_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(send_marker && send_beat));

  beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_beat_valid && !o_beat_ready |=> i_beat_valid && $stable(
      i_beat_lanes
  ) && $stable(
      i_beat_last
  ) && $stable(
      i_beat_restart
  ));

  marker_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_marker_valid && !o_marker_ready |=> i_marker_valid && $stable(
      i_marker
  ));

  gate_changes_at_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !send_marker && !(send_beat && i_beat_restart) |=> $stable(
      inline_r
  ));

  // order: a reference copy of every item taken, built from the input ports and the word
  // format, must leave in the same order and unchanged but for the gate field
  typedef struct packed {
    logic [STREAM_W-1:0]      data;
    logic [STREAM_KEEP_W-1:0] keep;
    logic                     last;
    logic                     marker;
    logic [1:0]               closes;
  } ref_item_t;

  localparam int REF_DEPTH = 4;
  localparam int REF_PTR_W = $clog2(REF_DEPTH);

  logic                      ref_beat_in;
  logic                      ref_marker_in;
  logic                      ref_out;
  logic      [   GATE_W-1:0] ref_gate_r;
  logic      [   GATE_W-1:0] ref_beat_gate;
  ref_item_t                 ref_in;
  ref_item_t                 ref_items_r    [REF_DEPTH];
  ref_item_t                 ref_head;
  logic      [REF_PTR_W-1:0] ref_wr_r;
  logic      [REF_PTR_W-1:0] ref_rd_r;
  logic      [  REF_PTR_W:0] ref_count_r;
  logic      [          2:0] ref_owed_in_r;
  logic      [          2:0] ref_owed_out_r;

  assign ref_beat_in   = i_beat_valid && o_beat_ready;
  assign ref_marker_in = i_marker_valid && o_marker_ready;
  assign ref_out       = o_m_tvalid && i_m_tready;
  assign ref_beat_gate = i_beat_restart ? '0 : ref_gate_r;

  always_comb begin
    ref_in = '0;
    if (ref_marker_in) begin
      ref_in.data[63:62]      = 2'b10;
      ref_in.data[57:42]      = i_marker.frame;
      ref_in.data[41:38]      = i_marker.retro_gate;
      ref_in.data[37:34]      = i_marker.inline_gate;
      ref_in.data[33:30]      = i_marker.reject;
      ref_in.data[29:14]      = i_marker.amplitude;
      ref_in.keep[KEEP_W-1:0] = '1;
      ref_in.marker           = 1'b1;
    end else begin
      ref_in.last = i_beat_last;
      for (int i = 0; i < LANES; i++) begin
        ref_in.closes = ref_in.closes + 2'(i_beat_lanes[i].close);
        if (i_beat_lanes[i].valid) begin
          ref_in.data[WORD_W*i+:WORD_W] = i_beat_lanes[i].word;
          if (i_beat_lanes[i].retag) begin
            ref_in.data[WORD_W*i+GATE_LSB+:GATE_W] = ref_beat_gate;
          end
          ref_in.keep[KEEP_W*i+:KEEP_W] = '1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_gate_r     <= '0;
      ref_wr_r       <= '0;
      ref_rd_r       <= '0;
      ref_count_r    <= '0;
      ref_owed_in_r  <= '0;
      ref_owed_out_r <= '0;
    end else begin
      if (ref_marker_in) begin
        ref_gate_r <= i_marker.inline_gate;
      end else if (ref_beat_in) begin
        ref_gate_r <= ref_beat_gate;
      end
      if (ref_marker_in || ref_beat_in) begin
        ref_wr_r <= ref_wr_r + 1'b1;
      end
      if (ref_out) begin
        ref_rd_r <= ref_rd_r + 1'b1;
      end
      ref_count_r <= ref_count_r + (REF_PTR_W + 1)'(ref_marker_in || ref_beat_in) -
          (REF_PTR_W + 1)'(ref_out);
      if (ref_marker_in || ref_beat_in) begin
        ref_owed_in_r <= ref_owed_in_r + 3'(ref_in.closes) - 3'(ref_in.marker);
      end
      if (ref_out) begin
        ref_owed_out_r <= ref_owed_out_r + 3'(ref_head.closes) - 3'(ref_head.marker);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ref_marker_in || ref_beat_in) begin
      ref_items_r[ref_wr_r] <= ref_in;
    end
  end

  assign ref_head = ref_items_r[ref_rd_r];

  order_no_invented_item :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ref_out |-> ref_count_r != '0);

  order_item_unchanged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ref_out |-> o_m_tdata == ref_head.data && o_m_tkeep == ref_head.keep &&
      o_m_tlast == ref_head.last);

  order_held_item_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ref_count_r != '0 |-> o_m_tvalid);

  order_two_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ref_count_r <= 2);

  order_inline_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_inline_gate == ref_gate_r);

  // a marker is taken and leaves only behind the beat that closes its frame
  marker_after_close_in :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ref_marker_in |-> ref_owed_in_r != '0);

  marker_after_close_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ref_out && ref_head.marker |-> ref_owed_out_r != '0);

  owed_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ref_owed_in_r <= 3'(OWED_MAX));

  // a marker whose closing beat has passed goes ahead of the input beat, and one that waits for
  // its closing beat holds back no beat
  marker_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_marker_valid && (ref_owed_in_r != '0) |-> !o_beat_ready && (o_marker_ready == out_ready));

  marker_waits_for_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ref_owed_in_r == '0 |-> !o_marker_ready);

  beat_free_of_waiting_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_marker_valid && (ref_owed_in_r != '0)) |-> o_beat_ready == out_ready);

  for (genvar i = 0; i < LANES; i++) begin : g_lane_checks
    lane_keep_whole :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_tvalid |-> (o_m_tkeep[KEEP_W*i+:KEEP_W] == '0)
        || (o_m_tkeep[KEEP_W*i+:KEEP_W] == '1));

    empty_lane_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_tvalid && (o_m_tkeep[KEEP_W*i+:KEEP_W] == '0) |-> (o_m_tdata[WORD_W*i+:WORD_W] == '0));
  end
`endif

endmodule

module fw_ingress
  import fw_pkg::*;
  import fw_reg_pkg::*;
#(
    parameter int VARIANT = VARIANT_CLINICAL,
    localparam int LANES = lanes_of(VARIANT),
    localparam int STREAM_W = WORD_W * LANES,
    localparam int STREAM_KEEP_W = KEEP_W * LANES
) (
    input logic i_clk,
    input logic i_rst_n,

    // list-mode input
    input  logic [     STREAM_W-1:0] i_s_tdata,
    input  logic [STREAM_KEEP_W-1:0] i_s_tkeep,
    input  logic                     i_s_tlast,
    input  logic                     i_s_tvalid,
    output logic                     o_s_tready,

    // beats towards the tagger
    output logic                     o_beat_valid,
    output stream_lane_t [LANES-1:0] o_beat_lanes,
    output logic                     o_beat_last,
    output logic                     o_beat_restart,
    input  logic                     i_beat_ready,

    // events and frame control towards geometry
    output logic                      o_geom_valid,
    output ingress_lane_t [LANES-1:0] o_geom_lanes,
    input  logic                      i_bank_credit,

    // gate markers accepted on the output, one cycle late
    input logic i_marker_sent,

    // configuration
    input  logic                  i_enable,
    // only the frame length of the frame group is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_cfg_t            i_frame_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  i_frame_pending,
    output logic                  o_frame_taken,
    input  logic       [RING_W:0] i_ring_count,
    input  logic       [XTAL_W:0] i_xtal_count,

    // status
    output ingress_stats_t               o_stats,
    output logic           [ TIME_W-1:0] o_last_time,
    output logic           [FRAME_W-1:0] o_open_frame,
    output logic                         o_scanning,

    // closed frames towards the trace writer
    output logic         [LANES-1:0] o_close_valid,
    output frame_close_t [LANES-1:0] o_close
);

  typedef stream_lane_t [LANES-1:0] beat_lanes_t;

  localparam int LANE_W = $bits(stream_lane_t);
  localparam int BEAT_W = LANE_W * LANES + 2;
  localparam int CREDIT_W = 2;
  localparam logic [CREDIT_W-1:0] CREDIT_MAX = 1;
  localparam logic [FRAME_W-1:0] LEN_ONE = 1;
  localparam logic [FRAME_W-1:0] LEN_TWO = 2;
  localparam int FRAMES_MAX = FRAME_LIMIT + LANES;
  localparam int FRAMES_W = $clog2(FRAMES_MAX + 1);
  localparam logic [FRAMES_W-1:0] FRAMES_LIMIT = FRAMES_W'(FRAME_LIMIT);

  function automatic logic [1:0] count_lanes(logic [LANES-1:0] bits);
    logic [1:0] total;
    total = '0;
    for (int i = 0; i < LANES; i++) begin
      total = total + 2'(bits[i]);
    end
    return total;
  endfunction

  // frame state
  logic                              scanning_r;
  logic           [     FRAME_W-1:0] frame_r;
  logic                              epoch_r;
  logic           [     FRAME_W-1:0] remain_r;
  logic           [     FRAME_W-1:0] frame_len_r;
  logic                              captured_r;
  logic           [    CREDIT_W-1:0] credit_r;
  logic                              taken_r;

  // lane decode
  logic           [      WORD_W-1:0] lane_word       [LANES];
  event_word_t                       lane_event      [LANES];
  logic           [       LANES-1:0] lane_present;
  logic           [       LANES-1:0] lane_partial;
  logic           [       LANES-1:0] lane_tag;
  logic           [       LANES-1:0] lane_reserved;
  logic           [       LANES-1:0] lane_good;
  logic           [       LANES-1:0] lane_bad_range;

  // frame walk over the lanes of the waiting beat
  logic           [       LANES-1:0] lane_in_scan;
  logic           [       LANES-1:0] lane_close;
  logic           [       LANES-1:0] lane_start;
  logic           [       LANES-1:0] lane_capture;
  logic           [     FRAME_W-1:0] lane_frame      [LANES];
  logic           [       LANES-1:0] lane_epoch;
  logic                              walk_scan;
  logic           [     FRAME_W-1:0] walk_frame;
  logic                              walk_epoch;
  logic                              walk_fresh;
  logic           [             1:0] walk_count;
  logic           [     FRAME_W-1:0] walk_len;

  logic                              rem_one;
  logic                              rem_two;
  logic                              len_one;
  logic                              shadow_one;
  logic                              close_any;
  logic                              start_any;
  logic                              capture_any;
  logic                              close_wait;
  logic                              geom_close_r;
  logic                              close_release;
  logic                              abort_held_r;
  logic           [     FRAME_W-1:0] abort_frame_r;
  logic                              abort_epoch_r;
  logic                              accept;
  logic                              abort_now;
  logic                              flush_now;
  logic                              close_taken;

  // frames in process
  logic           [    FRAMES_W-1:0] frames_r;
  logic           [    FRAMES_W-1:0] frames_nxt;
  logic           [             1:0] accept_closes;
  logic                              frames_full_r;
  logic                              drain_r;

  // beat towards the tagger
  stream_lane_t   [       LANES-1:0] beat_lanes;
  logic                              beat_push;
  logic                              slice_ready;
  logic                              enable_r;
  logic                              restart_r;
  logic                              restart_now;
  logic           [      BEAT_W-1:0] slice_out;

  // geometry output
  logic                              geom_valid_nxt;
  ingress_lane_t  [       LANES-1:0] geom_lanes_nxt;
  logic                              geom_valid_r;
  ingress_lane_t  [       LANES-1:0] geom_lanes_r;

  // counters
  ingress_stats_t                    stats_nxt;
  ingress_stats_t                    stats_r;

  // time tracking
  logic           [       LANES-1:0] tag_valid_t1_r;
  logic           [       TAG_W-1:0] tag_t1_r        [LANES];
  logic           [       TAG_W-1:0] tag_next_t1_r   [LANES];
  logic           [       TAG_W-1:0] prev_tag_r;
  logic           [       TAG_W-1:0] prev_next_r;
  logic                              have_prev_r;
  logic           [             1:0] gap_t2_r;
  logic           [             1:0] wrap_t2_r;
  logic                              last_valid_t2_r;
  logic           [       TAG_W-1:0] last_tag_t2_r;
  logic           [TIME_W-TAG_W-1:0] time_hi_r;
  logic           [       TAG_W-1:0] time_lo_r;
  logic           [             1:0] gap_nxt;
  logic           [             1:0] wrap_nxt;
  logic                              walk_have;
  logic           [       TAG_W-1:0] walk_prev;
  logic           [       TAG_W-1:0] walk_prev_next;

  // closing tags along the time pipeline
  localparam int HI_W = TIME_W - TAG_W;
  logic         [  LANES-1:0] close_t1_r;
  logic         [FRAME_W-1:0] close_frame_t1_r[LANES];
  logic         [  LANES-1:0] close_t2_r;
  logic         [FRAME_W-1:0] close_frame_t2_r[LANES];
  logic         [  TAG_W-1:0] close_tag_t2_r  [LANES];
  logic         [        1:0] close_wrap_t2_r [LANES];
  logic         [        1:0] lane_wrap_nxt   [LANES];
  logic         [  LANES-1:0] close_valid_r;
  frame_close_t [  LANES-1:0] close_r;

  // lane decode
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      lane_word[i] = i_s_tdata[WORD_W*i+:WORD_W];
      lane_event[i] = event_word_t'(lane_word[i]);
      lane_present[i] = &i_s_tkeep[KEEP_W*i+:KEEP_W];
      lane_partial[i] = |i_s_tkeep[KEEP_W*i+:KEEP_W] && !lane_present[i];
      lane_tag[i] = lane_present[i] && (lane_event[i].kind == WORD_TIME);
      lane_reserved[i] = lane_present[i] && (lane_event[i].kind == WORD_RESERVED);
      lane_good[i] = lane_present[i] && (lane_event[i].kind == WORD_EVENT)
          && ({1'b0, lane_event[i].ring_a} < i_ring_count)
          && ({1'b0, lane_event[i].ring_b} < i_ring_count)
          && ({1'b0, lane_event[i].xtal_a} < i_xtal_count)
          && ({1'b0, lane_event[i].xtal_b} < i_xtal_count);
      lane_bad_range[i] = lane_present[i] && (lane_event[i].kind == WORD_EVENT) && !lane_good[i];
    end
  end

  // frame walk
  // Only equality compares against small constants sit between the lane decode and the
  // frame state, so tready and the next state stay a few gates deep.
  assign rem_one    = (remain_r == LEN_ONE);
  assign rem_two    = (remain_r == LEN_TWO);
  assign len_one    = (frame_len_r == LEN_ONE);
  assign shadow_one = (i_frame_cfg.frame_len == LEN_ONE);

  always_comb begin
    logic closes;
    logic can_capture;
    logic walk_len_one;

    closes       = 1'b0;

    walk_scan    = scanning_r && i_enable;
    walk_frame   = frame_r;
    walk_epoch   = epoch_r;
    walk_fresh   = 1'b0;
    walk_count   = '0;
    walk_len     = frame_len_r;
    walk_len_one = len_one;
    can_capture  = i_frame_pending && !captured_r;

    for (int i = 0; i < LANES; i++) begin
      lane_in_scan[i] = walk_scan;
      lane_frame[i]   = walk_frame;
      lane_epoch[i]   = walk_epoch;
      lane_close[i]   = 1'b0;
      lane_start[i]   = 1'b0;
      lane_capture[i] = 1'b0;

      if (i_enable && lane_tag[i]) begin
        if (!walk_scan) begin
          lane_start[i] = 1'b1;
          walk_scan     = 1'b1;
          walk_frame    = '0;
          walk_fresh    = 1'b1;
          walk_count    = '0;
        end else begin
          if (walk_fresh) begin
            closes = walk_len_one;
          end else if (walk_count == 2'd0) begin
            closes = rem_one;
          end else begin
            closes = rem_two;
          end
          if (closes) begin
            lane_close[i] = 1'b1;
            walk_frame    = walk_frame + 1'b1;
            walk_fresh    = 1'b1;
            walk_count    = '0;
          end else begin
            walk_count = walk_count + 1'b1;
          end
        end

        // commit capture at a frame start
        if ((lane_start[i] || lane_close[i]) && can_capture) begin
          lane_capture[i] = 1'b1;
          can_capture     = 1'b0;
          walk_epoch      = !walk_epoch;
          walk_len        = i_frame_cfg.frame_len;
          walk_len_one    = shadow_one;
        end
      end
    end
  end

  assign close_any = |lane_close;
  assign start_any = |lane_start;
  assign capture_any = |lane_capture;

  // handshake
  // A closing beat is accepted whether or not a bank is free, and its geometry item is held in
  // the output register until a credit arrives. tready then depends on flops only, and on
  // m_axis.tready through the register slices. Reset is ANDed in because the flops behind
  // tready still hold their old state in the first cycle of a reset.
  assign close_wait = geom_valid_r && geom_close_r && (credit_r == '0);
  assign o_s_tready = i_rst_n && slice_ready && !close_wait && !frames_full_r && !drain_r &&
      !abort_held_r;
  assign accept = i_s_tvalid && o_s_tready;
  assign close_taken = accept && close_any;

  // disable and flush
  // A disable during a close wait ends the scan at once, and its abort item is kept until the
  // waiting close has left. A flush waits for both.
  assign abort_now = scanning_r && !i_enable;
  assign flush_now   = i_frame_pending && !captured_r && !scanning_r && !(accept && start_any) &&
      !close_wait && !abort_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_held_r <= 1'b0;
    end else if (abort_now && close_wait) begin
      abort_held_r <= 1'b1;
    end else if (!close_wait) begin
      abort_held_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (abort_now && close_wait) begin
      abort_frame_r <= frame_r;
      abort_epoch_r <= epoch_r;
    end
  end

  // frame state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scanning_r  <= 1'b0;
      frame_r     <= '0;
      epoch_r     <= 1'b0;
      remain_r    <= LEN_ONE;
      frame_len_r <= LEN_ONE;
      captured_r  <= 1'b0;
      credit_r    <= CREDIT_MAX;
      taken_r     <= 1'b0;
    end else begin
      taken_r <= (accept && capture_any) || flush_now;

      if (accept) begin
        scanning_r <= walk_scan;
        frame_r    <= walk_frame;
        epoch_r    <= walk_epoch;
        if (walk_fresh) begin
          remain_r <= walk_len - FRAME_W'(walk_count);
        end else begin
          remain_r <= remain_r - FRAME_W'(walk_count);
        end
        if (capture_any) begin
          frame_len_r <= i_frame_cfg.frame_len;
        end
      end else if (abort_now) begin
        scanning_r <= 1'b0;
      end

      if (flush_now) begin
        epoch_r     <= !epoch_r;
        frame_len_r <= i_frame_cfg.frame_len;
      end

      if (!i_frame_pending) begin
        captured_r <= 1'b0;
      end else if ((accept && capture_any) || flush_now) begin
        captured_r <= 1'b1;
      end

      credit_r <= credit_r + CREDIT_W'(i_bank_credit) - CREDIT_W'(close_release);
    end
  end

  // beat towards the tagger
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      beat_lanes[i].valid = lane_present[i];
      beat_lanes[i].word  = lane_word[i];
      beat_lanes[i].retag = i_enable && lane_good[i];
      beat_lanes[i].dwell = i_enable && lane_tag[i];
      beat_lanes[i].close = lane_close[i];
    end
  end

  assign beat_push   = accept && (|lane_present || i_s_tlast);

  // The first beat accepted after an enable takes effect clears the inline gate at the tagger,
  // so the reset sits at a known place in the stream rather than at the edge itself.
  assign restart_now = restart_r || (i_enable && !enable_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r  <= 1'b0;
      restart_r <= 1'b0;
    end else begin
      enable_r  <= i_enable;
      restart_r <= restart_now && !beat_push;
    end
  end

  fw_reg_slice #(
      .WIDTH(BEAT_W)
  ) u_beat_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(beat_push),
      .i_data ({beat_lanes, restart_now, i_s_tlast}),
      .o_ready(slice_ready),
      .o_valid(o_beat_valid),
      .o_data (slice_out),
      .i_ready(i_beat_ready)
  );

  assign o_beat_lanes   = beat_lanes_t'(slice_out[BEAT_W-1:2]);
  assign o_beat_restart = slice_out[1];
  assign o_beat_last    = slice_out[0];

  // events and frame control towards geometry
  always_comb begin
    geom_lanes_nxt = '0;
    for (int i = 0; i < LANES; i++) begin
      geom_lanes_nxt[i].kind  = LANE_NONE;
      geom_lanes_nxt[i].epoch = lane_epoch[i];
      geom_lanes_nxt[i].frame = lane_frame[i];
      if (accept && lane_close[i]) begin
        geom_lanes_nxt[i].kind = LANE_CLOSE;
      end else if (accept && lane_in_scan[i] && lane_good[i]) begin
        geom_lanes_nxt[i].kind    = LANE_EVENT;
        geom_lanes_nxt[i].ring_a  = lane_event[i].ring_a;
        geom_lanes_nxt[i].xtal_a  = lane_event[i].xtal_a;
        geom_lanes_nxt[i].ring_b  = lane_event[i].ring_b;
        geom_lanes_nxt[i].xtal_b  = lane_event[i].xtal_b;
        geom_lanes_nxt[i].tof     = lane_event[i].tof;
        geom_lanes_nxt[i].delayed = lane_event[i].delayed;
      end
    end

    // abort and flush carry the epoch that the next frame will use
    if (abort_now || flush_now) begin
      geom_lanes_nxt[0].kind  = LANE_ABORT;
      geom_lanes_nxt[0].frame = frame_r;
      geom_lanes_nxt[0].epoch = flush_now ? !epoch_r : epoch_r;
    end else if (abort_held_r) begin
      geom_lanes_nxt[0].kind  = LANE_ABORT;
      geom_lanes_nxt[0].frame = abort_frame_r;
      geom_lanes_nxt[0].epoch = abort_epoch_r;
    end

    geom_valid_nxt = 1'b0;
    for (int i = 0; i < LANES; i++) begin
      if (geom_lanes_nxt[i].kind != LANE_NONE) begin
        geom_valid_nxt = 1'b1;
      end
    end
  end

  // a closing item spends its credit when it leaves
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      geom_valid_r <= 1'b0;
      geom_close_r <= 1'b0;
    end else if (!close_wait) begin
      geom_valid_r <= geom_valid_nxt;
      geom_close_r <= close_taken;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!close_wait) begin
      geom_lanes_r <= geom_lanes_nxt;
    end
  end

  assign close_release = geom_valid_r && geom_close_r && !close_wait;
  assign o_geom_valid  = geom_valid_r && !close_wait;
  assign o_geom_lanes  = geom_lanes_r;

  // frames in process
  // A frame counts from the acceptance of its closing beat until the cycle after its marker has
  // left on m_axis, which comes after its frame result has popped the trace queues. Only the
  // beats behind wait for the count, never the close item itself, because a held item would sit
  // out the whole latency of the frame ahead before its own processing starts.
  assign accept_closes = count_lanes(lane_close & {LANES{accept}});
  assign frames_nxt    = frames_r + FRAMES_W'(accept_closes) - FRAMES_W'(i_marker_sent);

  // The input is held after a beat that closes two frames until no frame is in process, so the
  // frame ahead of a marker is never the second frame of such a beat. Such a beat leaves at least
  // one frame in process, so the set never meets the clear.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frames_r      <= '0;
      frames_full_r <= 1'b0;
      drain_r       <= 1'b0;
    end else begin
      frames_r      <= frames_nxt;
      frames_full_r <= frames_nxt > FRAMES_LIMIT;
      drain_r       <= (drain_r || (accept_closes == 2'd2)) && (frames_nxt != '0);
    end
  end

  // counter increments
  always_comb begin
    stats_nxt           = '0;
    stats_nxt.keep_drop = count_lanes(lane_partial & {LANES{accept}});
    stats_nxt.bad_type  = count_lanes(lane_reserved & {LANES{accept}});
    stats_nxt.bad_range = count_lanes(lane_bad_range & {LANES{accept}});
    stats_nxt.stall     = (close_wait || frames_full_r || drain_r || abort_held_r) && i_s_tvalid;
    stats_nxt.frames    = accept_closes;
    stats_nxt.abort     = abort_now;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stats_r <= '0;
    end else begin
      stats_r <= stats_nxt;
    end
  end

  // time tags, first stage: capture the tags and their successors
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_t1_r <= '0;
      close_t1_r     <= '0;
    end else begin
      tag_valid_t1_r <= lane_tag & {LANES{accept}};
      close_t1_r     <= lane_close & {LANES{accept}};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LANES; i++) begin
      tag_t1_r[i]         <= lane_word[i][TAG_W-1:0];
      tag_next_t1_r[i]    <= lane_word[i][TAG_W-1:0] + 1'b1;
      close_frame_t1_r[i] <= lane_frame[i];
    end
  end

  // time tags, second stage: continuity and wrap against the previous tag
  always_comb begin
    walk_have      = have_prev_r;
    walk_prev      = prev_tag_r;
    walk_prev_next = prev_next_r;
    gap_nxt        = '0;
    wrap_nxt       = '0;
    for (int i = 0; i < LANES; i++) begin
      lane_wrap_nxt[i] = '0;
      if (tag_valid_t1_r[i]) begin
        if (walk_have && (tag_t1_r[i] != walk_prev_next)) begin
          gap_nxt = gap_nxt + 1'b1;
        end
        if (walk_have && (tag_t1_r[i] < walk_prev)) begin
          wrap_nxt = wrap_nxt + 1'b1;
        end
        lane_wrap_nxt[i] = wrap_nxt;
        walk_have        = 1'b1;
        walk_prev        = tag_t1_r[i];
        walk_prev_next   = tag_next_t1_r[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      have_prev_r     <= 1'b0;
      gap_t2_r        <= '0;
      wrap_t2_r       <= '0;
      last_valid_t2_r <= 1'b0;
      close_t2_r      <= '0;
    end else begin
      have_prev_r     <= walk_have;
      gap_t2_r        <= gap_nxt;
      wrap_t2_r       <= wrap_nxt;
      last_valid_t2_r <= |tag_valid_t1_r;
      close_t2_r      <= close_t1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    prev_tag_r    <= walk_prev;
    prev_next_r   <= walk_prev_next;
    last_tag_t2_r <= walk_prev;
    for (int i = 0; i < LANES; i++) begin
      close_frame_t2_r[i] <= close_frame_t1_r[i];
      close_tag_t2_r[i]   <= tag_t1_r[i];
      close_wrap_t2_r[i]  <= lane_wrap_nxt[i];
    end
  end

  // time tags, third stage: extended time
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_hi_r <= '0;
      time_lo_r <= '0;
    end else if (last_valid_t2_r) begin
      time_hi_r <= time_hi_r + (TIME_W - TAG_W)'(wrap_t2_r);
      time_lo_r <= last_tag_t2_r;
    end
  end

  // closed frames, extended time of the closing tag
  // time_hi_r holds the wraps of every earlier beat here, so each lane adds its own count.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_valid_r <= '0;
    end else begin
      close_valid_r <= close_t2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LANES; i++) begin
      close_r[i].frame    <= close_frame_t2_r[i];
      close_r[i].time_ext <= {time_hi_r + HI_W'(close_wrap_t2_r[i]), close_tag_t2_r[i]};
    end
  end

  assign o_close_valid = close_valid_r;
  assign o_close       = close_r;

  // status
  always_comb begin
    o_stats         = stats_r;
    o_stats.tag_gap = gap_t2_r;
  end

  assign o_last_time   = {time_hi_r, time_lo_r};
  assign o_open_frame  = frame_r;
  assign o_scanning    = scanning_r;
  assign o_frame_taken = taken_r;

`ifndef SYNTHESIS
  initial begin
    assert (LANES <= MAX_LANES && MAX_LANES == 2)
    else $fatal(1, "frame walk handles at most two lanes");
  end

  no_accept_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_s_tready);

  no_accept_after_reset :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> !o_s_tready);

  input_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s_tvalid && !o_s_tready |=> i_s_tvalid && $stable(
      i_s_tdata
  ) && $stable(
      i_s_tkeep
  ) && $stable(
      i_s_tlast
  ));

  credit_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_MAX);

  close_needs_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close_release |-> (credit_r != '0));

  credit_return_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bank_credit |-> (credit_r < CREDIT_MAX) || close_release);

  ready_unless_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slice_ready && !close_wait && !frames_full_r && !drain_r && !abort_held_r |-> o_s_tready);

  // a waiting close holds its item and takes no beat
  close_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    close_wait |=> geom_valid_r && geom_close_r && $stable(
      geom_lanes_r
  ));

  no_accept_while_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close_wait |-> !accept);

  ready_needs_slice :
  assert property (@(posedge i_clk) o_s_tready |-> slice_ready);

  control_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    abort_now || flush_now |-> !(accept && (close_any || (|(lane_in_scan & lane_good)))));

  abort_lane_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_geom_valid |-> (LANES == 1) || (o_geom_lanes[LANES-1].kind != LANE_ABORT));

  geom_valid_has_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_geom_valid |-> (o_geom_lanes[0].kind != LANE_NONE)
      || (o_geom_lanes[LANES-1].kind != LANE_NONE));

  scanning_needs_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |=> !scanning_r);

  abort_held_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    abort_held_r |-> !accept && !abort_now && !flush_now);

  one_capture_per_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (accept && capture_any) || flush_now |-> !captured_r);

  close_is_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (close_t1_r & ~tag_valid_t1_r) == '0);

  // a close in the last lane carries the time that TIME_LO and TIME_HI show for its beat
  close_time_is_last_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_close_valid[LANES-1] |-> o_close[LANES-1].time_ext == o_last_time);

  // closed frames count up from 0 at each scan start, in lane order
  logic [FRAME_W-1:0] close_expect [LANES+1];
  logic [FRAME_W-1:0] close_next_r;

  always_comb begin
    close_expect[0] = close_next_r;
    for (int i = 0; i < LANES; i++) begin
      close_expect[i+1] = o_close_valid[i] ? o_close[i].frame + 1'b1 : close_expect[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_next_r <= '0;
    end else begin
      close_next_r <= close_expect[LANES];
    end
  end

  for (genvar i = 0; i < LANES; i++) begin : g_close_order
    close_frame_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_close_valid[i] |-> o_close[i].frame == close_expect[i] || o_close[i].frame == '0);
  end

  remain_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scanning_r |-> (remain_r != '0));

  // frames in process stay within the limit and every marker has its frame
  frames_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(frames_r) + int'(accept_closes) <= FRAMES_MAX + int'(i_marker_sent));

  frames_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_marker_sent |-> (frames_r != '0));

  frames_full_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    frames_full_r == (frames_r > FRAMES_LIMIT));

  accept_within_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> frames_r <= FRAMES_LIMIT);

  logic [LANES-1:0] item_close_lanes;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      item_close_lanes[i] = (geom_lanes_r[i].kind == LANE_CLOSE);
    end
  end

  item_closes_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    geom_valid_r |-> geom_close_r == (item_close_lanes != '0));

  // drain after a beat that closes two frames
  logic two_closes;
  logic last_two_r;

  assign two_closes = accept && ($countones(lane_close) == 2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_two_r <= 1'b0;
    end else if (accept && close_any) begin
      last_two_r <= two_closes;
    end
  end

  no_accept_while_draining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_r |-> !accept);

  drain_after_two_closes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) two_closes |=> drain_r);

  drain_only_after_two_closes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !drain_r && !two_closes |=> !drain_r);

  drain_holds_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_r |-> frames_r != '0);

  drain_ends_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drain_r && (frames_nxt == '0) |=> !drain_r);

  accept_after_two_closes_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept && last_two_r |-> frames_r == '0);

  frame_limit_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frames_full_r && !close_wait && slice_ready && i_s_tvalid);

  drain_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    drain_r && !frames_full_r && !close_wait && slice_ready && i_s_tvalid);

  close_bank_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) close_wait && i_s_tvalid);
`endif

endmodule

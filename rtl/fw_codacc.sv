module fw_codacc
  import fw_pkg::*;
#(
    parameter  int VARIANT = VARIANT_CLINICAL,
    parameter  int ZONES   = zones_of(VARIANT),
    localparam int LANES   = lanes_of(VARIANT)
) (
    input logic i_clk,
    input logic i_rst_n,

    // lanes from geom, no back-pressure
    input logic                   i_valid,
    input geom_lane_t [LANES-1:0] i_lanes,

    // bank returned to ingress
    output logic o_bank_credit,

    // per-zone sums towards the divider
    output logic     o_req_valid,
    output cod_req_t o_req,
    input  logic     i_req_ready
);

  // parameter bounds
  if (ZONES < 1 || ZONES > zones_of(VARIANT)) begin : g_zones_check
    $error("fw_codacc: ZONES must be 1 to %0d, not %0d", zones_of(VARIANT), ZONES);
  end

  localparam int BANKS = 2;
  localparam int COUNT_SUM_W = $clog2(LANES + 1) + 1;
  localparam int POS_SUM_W = POS_W + $clog2(LANES) + 1;
  localparam int XY_SUM_W = XY_POS_W + $clog2(LANES) + 1;
  localparam bit TRANSAXIAL = (VARIANT == VARIANT_TOTAL_BODY);
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam logic [ZONE_W-1:0] LAST_ZONE = ZONE_W'(ZONES - 1);
  localparam logic [QUEUE_COUNT_W-1:0] ONE_ENTRY = QUEUE_COUNT_W'(1);
  localparam logic [QUEUE_COUNT_W-1:0] FULL_QUEUE = QUEUE_COUNT_W'(QUEUE_DEPTH);

  // one carry-split 48-bit sum
  typedef struct packed {
    logic [ACC_HALF_W-1:0] hi;
    logic [ACC_HALF_W-1:0] lo;
    logic                  carry;
  } split_sum_t;

  // contribution of one beat to one zone
  typedef struct packed {
    logic [COUNT_SUM_W-1:0] count;
    logic [POS_SUM_W-1:0]   pos;
    logic [XY_SUM_W-1:0]    pos_x;
    logic [XY_SUM_W-1:0]    pos_y;
  } zone_add_t;

  // frame header of a closing or aborting lane
  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    logic               epoch;
  } frame_tag_t;

  // drain request, a bank drain optionally followed by a zero frame, or an abort
  typedef struct packed {
    logic       abandon;
    logic       bank;
    frame_tag_t tag;
    logic       zero_after;
    frame_tag_t zero_tag;
  } drain_req_t;

  // lane decode
  logic                                          closed_before;
  logic       [        LANES-1:0]                lane_event;
  logic       [        LANES-1:0]                lane_next;
  logic                                          beat_close;
  logic                                          beat_zero;
  logic                                          beat_abort;
  frame_tag_t                                    close_tag;
  frame_tag_t                                    zero_tag;
  frame_tag_t                                    abort_tag;
  logic       [        LANES-1:0]                dec_event_r;
  logic       [        LANES-1:0]                dec_next_r;
  logic       [        LANES-1:0][   ZONE_W-1:0] dec_zone_r;
  logic       [        LANES-1:0][POS_SUM_W-1:0] dec_pos_r;
  logic       [        LANES-1:0][ XY_SUM_W-1:0] dec_pos_x_r;
  logic       [        LANES-1:0][ XY_SUM_W-1:0] dec_pos_y_r;
  logic       [        LANES-1:0]                dec_delayed_r;
  logic                                          dec_close_r;
  logic                                          dec_zero_r;
  logic                                          dec_abort_r;
  frame_tag_t                                    dec_close_tag_r;
  frame_tag_t                                    dec_zero_tag_r;
  frame_tag_t                                    dec_abort_tag_r;

  // lane merge
  zone_add_t  [        ZONES-1:0]                open_add;
  zone_add_t  [        ZONES-1:0]                next_add;
  logic                                          open_hit;
  logic                                          next_hit;
  zone_add_t  [        ZONES-1:0]                mrg_open_add_r;
  zone_add_t  [        ZONES-1:0]                mrg_next_add_r;
  logic                                          mrg_open_hit_r;
  logic                                          mrg_next_hit_r;
  logic                                          mrg_close_r;
  logic                                          mrg_zero_r;
  logic                                          mrg_abort_r;
  frame_tag_t                                    mrg_close_tag_r;
  frame_tag_t                                    mrg_zero_tag_r;
  frame_tag_t                                    mrg_abort_tag_r;

  // accumulator banks
  logic                                          open_r;
  logic                                          draining_r;
  logic       [        BANKS-1:0]                bank_add;
  logic       [        BANKS-1:0]                bank_restart;
  logic       [        BANKS-1:0]                bank_clear;
  logic       [        ZONES-1:0][    ACC_W-1:0] open_count;
  logic       [        ZONES-1:0][    ACC_W-1:0] open_pos;
  logic       [        ZONES-1:0][    ACC_W-1:0] next_count;
  logic       [        ZONES-1:0][    ACC_W-1:0] next_pos;
  logic       [        ZONES-1:0][    ACC_W-1:0] open_pos_x;
  logic       [        ZONES-1:0][    ACC_W-1:0] open_pos_y;
  logic       [        ZONES-1:0][    ACC_W-1:0] next_pos_x;
  logic       [        ZONES-1:0][    ACC_W-1:0] next_pos_y;
  split_sum_t [        ZONES-1:0]                count_sum;
  split_sum_t [        ZONES-1:0]                pos_sum;
  split_sum_t [        ZONES-1:0]                pos_x_sum;
  split_sum_t [        ZONES-1:0]                pos_y_sum;
  split_sum_t [        BANKS-1:0][    ZONES-1:0] count_r;
  split_sum_t [        BANKS-1:0][    ZONES-1:0] pos_r;
  split_sum_t [        BANKS-1:0][    ZONES-1:0] pos_x_r;
  split_sum_t [        BANKS-1:0][    ZONES-1:0] pos_y_r;

  // drain queue
  logic                                          stage_valid_r;
  drain_req_t                                    stage_req_r;
  drain_req_t                                    queue_r         [QUEUE_DEPTH];
  logic       [  QUEUE_PTR_W-1:0]                wr_ptr_r;
  logic       [  QUEUE_PTR_W-1:0]                rd_ptr_r;
  logic       [  QUEUE_PTR_W-1:0]                tail_ptr;
  logic       [QUEUE_COUNT_W-1:0]                queue_count_r;
  logic                                          queue_merge;
  logic                                          queue_push;
  logic                                          queue_pop;
  drain_req_t                                    head;

  // drain
  logic       [       ZONE_W-1:0]                zone_r;
  logic                                          zero_phase_r;
  logic                                          out_load;
  logic                                          issue;
  logic                                          zone_last;
  logic                                          entry_done;
  logic                                          read_bank;
  cod_req_t                                      item;
  logic                                          out_valid_r;
  cod_req_t                                      out_req_r;
  logic                                          out_credit_r;
  logic                                          credit_r;

  function automatic logic [COUNT_SUM_W-1:0] lane_weight(logic delayed);
    return delayed ? '1 : COUNT_SUM_W'(1);
  endfunction

  function automatic logic [ACC_W-1:0] widen_count(logic [COUNT_SUM_W-1:0] value);
    return {{(ACC_W - COUNT_SUM_W) {value[COUNT_SUM_W-1]}}, value};
  endfunction

  function automatic logic [ACC_W-1:0] widen_pos(logic [POS_SUM_W-1:0] value);
    return {{(ACC_W - POS_SUM_W) {value[POS_SUM_W-1]}}, value};
  endfunction

  function automatic logic [ACC_W-1:0] widen_xy(logic [XY_SUM_W-1:0] value);
    return {{(ACC_W - XY_SUM_W) {value[XY_SUM_W-1]}}, value};
  endfunction

  // transaxial positions are weighted like pos_z and are zero in the clinical build
  function automatic logic [XY_SUM_W-1:0] weigh_xy(logic [XY_POS_W-1:0] pos, logic delayed);
    logic [XY_SUM_W-1:0] wide;
    wide = {{(XY_SUM_W - XY_POS_W) {pos[XY_POS_W-1]}}, pos};
    if (!TRANSAXIAL) begin
      return '0;
    end
    return delayed ? XY_SUM_W'(0) - wide : wide;
  endfunction

  function automatic split_sum_t split_load(logic [ACC_W-1:0] value);
    split_sum_t result;
    result.hi    = value[ACC_W-1:ACC_HALF_W];
    result.lo    = value[ACC_HALF_W-1:0];
    result.carry = 1'b0;
    return result;
  endfunction

  // The upper half takes the carry of the previous cycle, so a sum is exact one cycle after its
  // last add. A restart drops the pending carry together with the old value.
  function automatic split_sum_t split_add(split_sum_t sum, logic [ACC_W-1:0] addend,
                                           logic restart);
    split_sum_t                result;
    logic       [ACC_HALF_W:0] low;
    if (restart) begin
      result = split_load(addend);
    end else begin
      low          = {1'b0, sum.lo} + {1'b0, addend[ACC_HALF_W-1:0]};
      result.lo    = low[ACC_HALF_W-1:0];
      result.carry = low[ACC_HALF_W];
      result.hi    = sum.hi + addend[ACC_W-1:ACC_HALF_W] + ACC_HALF_W'(sum.carry);
    end
    return result;
  endfunction

  function automatic logic signed [ACC_W-1:0] settle(split_sum_t sum);
    return signed'({sum.hi + ACC_HALF_W'(sum.carry), sum.lo});
  endfunction

  // decode, lanes in stream order
  always_comb begin
    closed_before = 1'b0;
    beat_close    = 1'b0;
    beat_zero     = 1'b0;
    close_tag     = '0;
    zero_tag      = '0;
    for (int l = 0; l < LANES; l++) begin
      lane_event[l] = i_valid && (i_lanes[l].kind == LANE_EVENT);
      lane_next[l]  = closed_before;
      if (i_valid && (i_lanes[l].kind == LANE_CLOSE)) begin
        if (closed_before) begin
          beat_zero = 1'b1;
          zero_tag  = '{frame: i_lanes[l].frame, epoch: i_lanes[l].epoch};
        end else begin
          beat_close = 1'b1;
          close_tag  = '{frame: i_lanes[l].frame, epoch: i_lanes[l].epoch};
        end
        closed_before = 1'b1;
      end
    end
    beat_abort = i_valid && (i_lanes[0].kind == LANE_ABORT);
    abort_tag  = '{frame: i_lanes[0].frame, epoch: i_lanes[0].epoch};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_event_r <= '0;
      dec_close_r <= 1'b0;
      dec_zero_r  <= 1'b0;
      dec_abort_r <= 1'b0;
    end else begin
      dec_event_r <= lane_event;
      dec_close_r <= beat_close;
      dec_zero_r  <= beat_zero;
      dec_abort_r <= beat_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      dec_next_r[l] <= lane_next[l];
      dec_zone_r[l] <= i_lanes[l].zone;
      dec_delayed_r[l] <= i_lanes[l].delayed;
      dec_pos_r[l]     <= i_lanes[l].delayed ? -POS_SUM_W'(i_lanes[l].pos_z) :
          POS_SUM_W'(i_lanes[l].pos_z);
      dec_pos_x_r[l] <= weigh_xy(i_lanes[l].pos_x, i_lanes[l].delayed);
      dec_pos_y_r[l] <= weigh_xy(i_lanes[l].pos_y, i_lanes[l].delayed);
    end
    dec_close_tag_r <= close_tag;
    dec_zero_tag_r  <= zero_tag;
    dec_abort_tag_r <= abort_tag;
  end

  // merge lanes that hit one zone, split by bank
  always_comb begin
    open_add = '0;
    next_add = '0;
    open_hit = 1'b0;
    next_hit = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      if (dec_event_r[l]) begin
        if (dec_next_r[l]) begin
          next_hit = 1'b1;
        end else begin
          open_hit = 1'b1;
        end
      end
      for (int z = 0; z < ZONES; z++) begin
        if (dec_event_r[l] && (dec_zone_r[l] == ZONE_W'(unsigned'(z)))) begin
          if (dec_next_r[l]) begin
            next_add[z].count = next_add[z].count + lane_weight(dec_delayed_r[l]);
            next_add[z].pos   = next_add[z].pos + dec_pos_r[l];
            next_add[z].pos_x = next_add[z].pos_x + dec_pos_x_r[l];
            next_add[z].pos_y = next_add[z].pos_y + dec_pos_y_r[l];
          end else begin
            open_add[z].count = open_add[z].count + lane_weight(dec_delayed_r[l]);
            open_add[z].pos   = open_add[z].pos + dec_pos_r[l];
            open_add[z].pos_x = open_add[z].pos_x + dec_pos_x_r[l];
            open_add[z].pos_y = open_add[z].pos_y + dec_pos_y_r[l];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mrg_open_hit_r <= 1'b0;
      mrg_next_hit_r <= 1'b0;
      mrg_close_r    <= 1'b0;
      mrg_zero_r     <= 1'b0;
      mrg_abort_r    <= 1'b0;
    end else begin
      mrg_open_hit_r <= open_hit;
      mrg_next_hit_r <= next_hit;
      mrg_close_r    <= dec_close_r;
      mrg_zero_r     <= dec_zero_r;
      mrg_abort_r    <= dec_abort_r;
    end
  end

  always_ff @(posedge i_clk) begin
    mrg_open_add_r  <= open_add;
    mrg_next_add_r  <= next_add;
    mrg_close_tag_r <= dec_close_tag_r;
    mrg_zero_tag_r  <= dec_zero_tag_r;
    mrg_abort_tag_r <= dec_abort_tag_r;
  end

  // bank roles, the open bank takes lanes before a close and the other bank those after it
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      if (open_r == (b != 0)) begin
        bank_add[b]     = mrg_open_hit_r;
        bank_restart[b] = mrg_abort_r;
      end else begin
        bank_add[b]     = mrg_close_r && mrg_next_hit_r;
        bank_restart[b] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r     <= 1'b0;
      draining_r <= 1'b0;
    end else begin
      if (mrg_close_r) begin
        open_r <= !open_r;
      end
      draining_r <= mrg_close_r || (draining_r && !(|bank_clear));
    end
  end

  // accumulate
  always_comb begin
    for (int z = 0; z < ZONES; z++) begin
      open_count[z] = mrg_open_hit_r ? widen_count(mrg_open_add_r[z].count) : '0;
      open_pos[z]   = mrg_open_hit_r ? widen_pos(mrg_open_add_r[z].pos) : '0;
      next_count[z] = bank_add[!open_r] ? widen_count(mrg_next_add_r[z].count) : '0;
      next_pos[z]   = bank_add[!open_r] ? widen_pos(mrg_next_add_r[z].pos) : '0;
      open_pos_x[z] = mrg_open_hit_r ? widen_xy(mrg_open_add_r[z].pos_x) : '0;
      open_pos_y[z] = mrg_open_hit_r ? widen_xy(mrg_open_add_r[z].pos_y) : '0;
      next_pos_x[z] = bank_add[!open_r] ? widen_xy(mrg_next_add_r[z].pos_x) : '0;
      next_pos_y[z] = bank_add[!open_r] ? widen_xy(mrg_next_add_r[z].pos_y) : '0;
    end
  end

  // one adder per zone sum, on the open bank
  always_comb begin
    for (int z = 0; z < ZONES; z++) begin
      count_sum[z] = split_add(count_r[open_r][z], open_count[z], mrg_abort_r);
      pos_sum[z]   = split_add(pos_r[open_r][z], open_pos[z], mrg_abort_r);
      pos_x_sum[z] = split_add(pos_x_r[open_r][z], open_pos_x[z], mrg_abort_r);
      pos_y_sum[z] = split_add(pos_y_r[open_r][z], open_pos_y[z], mrg_abort_r);
    end
  end

  // The other bank is empty at a close, so the lanes behind the close load it. After the close
  // the drained bank is never written again, and the carry of its last add stays pending until
  // the drain reads it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      pos_r   <= '0;
      pos_x_r <= '0;
      pos_y_r <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        for (int z = 0; z < ZONES; z++) begin
          if (bank_clear[b]) begin
            count_r[b][z] <= '0;
            pos_r[b][z]   <= '0;
            pos_x_r[b][z] <= '0;
            pos_y_r[b][z] <= '0;
          end else if (open_r == (b != 0)) begin
            count_r[b][z] <= count_sum[z];
            pos_r[b][z]   <= pos_sum[z];
            pos_x_r[b][z] <= pos_x_sum[z];
            pos_y_r[b][z] <= pos_y_sum[z];
          end else if (mrg_close_r) begin
            count_r[b][z] <= split_load(next_count[z]);
            pos_r[b][z]   <= split_load(next_pos[z]);
            pos_x_r[b][z] <= split_load(next_pos_x[z]);
            pos_y_r[b][z] <= split_load(next_pos_y[z]);
          end
        end
      end
    end
  end

  // drain request stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
    end else begin
      stage_valid_r <= mrg_close_r || mrg_abort_r;
    end
  end

  always_ff @(posedge i_clk) begin
    stage_req_r.abandon    <= mrg_abort_r;
    stage_req_r.bank       <= open_r;
    stage_req_r.tag        <= mrg_abort_r ? mrg_abort_tag_r : mrg_close_tag_r;
    stage_req_r.zero_after <= mrg_zero_r;
    stage_req_r.zero_tag   <= mrg_zero_tag_r;
  end

  // drain queue
  // Back-to-back aborts fold into the newest one at the tail, which leaves the same state
  // downstream and bounds the queue while the divider is held up.
  assign tail_ptr = wr_ptr_r - 1'b1;
  assign head = queue_r[rd_ptr_r];
  assign queue_merge = stage_valid_r && stage_req_r.abandon && (queue_count_r != '0) &&
      queue_r[tail_ptr].abandon && !(queue_pop && (queue_count_r == ONE_ENTRY));
  assign queue_push = stage_valid_r && !queue_merge;

  always_ff @(posedge i_clk) begin
    if (queue_push) begin
      queue_r[wr_ptr_r] <= stage_req_r;
    end else if (queue_merge) begin
      queue_r[tail_ptr].tag <= stage_req_r.tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r      <= '0;
      rd_ptr_r      <= '0;
      queue_count_r <= '0;
    end else begin
      if (queue_push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (queue_pop) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      queue_count_r <= queue_count_r + QUEUE_COUNT_W'(queue_push) - QUEUE_COUNT_W'(queue_pop);
    end
  end

  // drain, one item per cycle
  assign out_load   = !out_valid_r || i_req_ready;
  assign issue      = out_load && (queue_count_r != '0);
  assign zone_last  = (zone_r == LAST_ZONE);
  assign read_bank  = !head.abandon && !zero_phase_r;
  assign entry_done = head.abandon || (zone_last && (zero_phase_r || !head.zero_after));
  assign queue_pop  = issue && entry_done;

  always_comb begin
    item           = '0;
    item.hdr.zone  = zone_r;
    item.hdr.last  = zone_last;
    item.hdr.frame = head.tag.frame;
    item.hdr.epoch = head.tag.epoch;
    if (head.abandon) begin
      item.hdr.zone  = '0;
      item.hdr.last  = 1'b1;
      item.hdr.abort = 1'b1;
    end else if (zero_phase_r) begin
      item.hdr.frame = head.zero_tag.frame;
      item.hdr.epoch = head.zero_tag.epoch;
    end else begin
      item.sum_w = settle(count_r[head.bank][zone_r]);
      item.sum_z = settle(pos_r[head.bank][zone_r]);
      item.sum_x = settle(pos_x_r[head.bank][zone_r]);
      item.sum_y = settle(pos_y_r[head.bank][zone_r]);
    end
  end

  // The drained bank is cleared in the cycle after its last zone is loaded, which keeps the
  // ready input off the clear enables of the whole bank.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_clear <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        bank_clear[b] <= issue && read_bank && zone_last && (head.bank == (b != 0));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zone_r       <= '0;
      zero_phase_r <= 1'b0;
    end else if (issue && !head.abandon) begin
      zone_r <= zone_last ? '0 : zone_r + 1'b1;
      if (zone_last) begin
        zero_phase_r <= !zero_phase_r && head.zero_after;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      out_credit_r <= 1'b0;
      credit_r     <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_r  <= issue;
        out_credit_r <= issue && !head.abandon && entry_done;
      end
      credit_r <= out_valid_r && i_req_ready && out_credit_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      out_req_r <= item;
    end
  end

  assign o_req_valid   = out_valid_r;
  assign o_req         = out_req_r;
  assign o_bank_credit = credit_r;

`ifndef SYNTHESIS
  logic credit_held_r;
  logic drain_owns_open;

  // ingress holds one credit after reset, spends it on a closing beat and gets it back here
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_held_r <= 1'b1;
    end else if (mrg_close_r) begin
      credit_held_r <= 1'b0;
    end else if (credit_r) begin
      credit_held_r <= 1'b1;
    end
  end

  assign drain_owns_open = draining_r && (head.bank == open_r) && (queue_count_r != '0) &&
      !head.abandon;

  // input protocol
  for (genvar l = 1; l < LANES; l++) begin : g_abort_lane
    abort_lane_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (i_lanes[l].kind != LANE_ABORT));
  end

  abort_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_abort |-> !beat_close);

  // drain handshake
  req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ));

  // credit accounting
  close_with_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mrg_close_r |-> credit_held_r && !credit_r);

  credit_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    credit_r |-> !credit_held_r && !draining_r);

  // bank ownership, at most one bank on the drain side and never written by both sides
  one_bank_draining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mrg_close_r |-> !draining_r);

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_checks
    no_add_to_drain :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bank_add[b] |-> !(draining_r && (open_r != (b != 0))));

    clear_only_drain :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bank_clear[b] |-> draining_r && (open_r != (b != 0)) && !bank_add[b] && !bank_restart[b]);

    read_drained :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && read_bank && (head.bank == (b != 0)) |-> (open_r != (b != 0)) && draining_r);

    load_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mrg_close_r && (open_r != (b != 0)) |-> (count_r[b] == '0) && (pos_r[b] == '0) &&
          (pos_x_r[b] == '0) && (pos_y_r[b] == '0));
  end

  drain_side_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !drain_owns_open);

  // queue bounds
  queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    queue_push |-> (queue_count_r != FULL_QUEUE) || queue_pop);

  queue_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_count_r <= FULL_QUEUE);
`endif

endmodule

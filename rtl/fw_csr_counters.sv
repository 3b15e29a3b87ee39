module fw_csr_counters
  import fw_pkg::*;
  import fw_reg_pkg::*;
#(
    parameter  bit POLARITY = 1'b0,
    localparam int SLOTS    = (int'(REG_FRAME_LEN) - int'(REG_CNT_KEEP)) >> 2,
    localparam int SLOT_W   = $clog2(SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // increments
    input ingress_stats_t i_ingress_stats,
    input logic           i_low_zone,
    input logic           i_frame_reject,
    input logic           i_marker_sent,
    input gate_stats_t    i_gate_stats,
    input logic           i_pivot,
    input logic           i_trace_ovf,
    input logic [2:0]     i_trace_drop,
    input logic           i_pol_flip,
    input logic           i_pol_disagree,

    // register access
    input  logic              i_clear_valid,
    input  logic [SLOT_W-1:0] i_clear_slot,
    input  logic [SLOT_W-1:0] i_read_slot,
    output logic [DATA_W-1:0] o_read_data
);

  localparam int STEP_W = 3;

  function automatic int slot_of(logic [ADDR_W-1:0] addr);
    return (int'(addr) - int'(REG_CNT_KEEP)) >>> 2;
  endfunction

  localparam int SLOT_KEEP = slot_of(REG_CNT_KEEP);
  localparam int SLOT_TYPE = slot_of(REG_CNT_TYPE);
  localparam int SLOT_RANGE = slot_of(REG_CNT_RANGE);
  localparam int SLOT_GAP = slot_of(REG_CNT_GAP);
  localparam int SLOT_STALL = slot_of(REG_CNT_STALL);
  localparam int SLOT_FRAMES = slot_of(REG_CNT_FRAMES);
  localparam int SLOT_MARKERS = slot_of(REG_CNT_MARKERS);
  localparam int SLOT_LOW_ZONE = slot_of(REG_CNT_LOW_ZONE);
  localparam int SLOT_REJECT = slot_of(REG_CNT_REJECT);
  localparam int SLOT_PIVOT = slot_of(REG_CNT_PIVOT);
  localparam int SLOT_TRACE_OVF = slot_of(REG_CNT_TRACE_OVF);
  localparam int SLOT_TRACE_DROP = slot_of(REG_CNT_TRACE_DROP);
  localparam int SLOT_ABORT = slot_of(REG_CNT_ABORT);
  localparam int SLOT_POL_FLIP = slot_of(REG_CNT_POL_FLIP);
  localparam int SLOT_POL_DISAGREE = slot_of(REG_CNT_POL_DISAGREE);
  localparam int SLOT_GATE_EVENTS = slot_of(REG_GATE_EVENTS);
  localparam int SLOT_GATE_DWELL = slot_of(REG_GATE_DWELL);

  function automatic logic polarity_slot(int slot);
    return slot == SLOT_POL_FLIP || slot == SLOT_POL_DISAGREE;
  endfunction

  // the polarity counters read 0 where polarity is not built
  function automatic logic counted(int slot);
    return (POLARITY && polarity_slot(slot)) || slot == SLOT_KEEP || slot == SLOT_TYPE || slot == SLOT_RANGE || slot == SLOT_GAP ||
        slot == SLOT_STALL || slot == SLOT_FRAMES || slot == SLOT_MARKERS ||
        slot == SLOT_LOW_ZONE || slot == SLOT_REJECT || slot == SLOT_ABORT ||
        slot == SLOT_PIVOT || slot == SLOT_TRACE_OVF || slot == SLOT_TRACE_DROP ||
        (slot >= SLOT_GATE_EVENTS && slot < SLOT_GATE_EVENTS + MAX_GATES) ||
        (slot >= SLOT_GATE_DWELL && slot < SLOT_GATE_DWELL + MAX_GATES);
  endfunction

  logic [SLOTS-1:0][STEP_W-1:0] step;
  logic [SLOTS-1:0][DATA_W-1:0] count_r;
  logic [SLOTS-1:0][DATA_W-1:0] count_nxt;

  // increments per cycle
  always_comb begin
    step = '0;
    step[SLOT_KEEP] = STEP_W'(i_ingress_stats.keep_drop);
    step[SLOT_TYPE] = STEP_W'(i_ingress_stats.bad_type);
    step[SLOT_RANGE] = STEP_W'(i_ingress_stats.bad_range);
    step[SLOT_GAP] = STEP_W'(i_ingress_stats.tag_gap);
    step[SLOT_STALL] = STEP_W'(i_ingress_stats.stall);
    step[SLOT_FRAMES] = STEP_W'(i_ingress_stats.frames);
    step[SLOT_MARKERS] = STEP_W'(i_marker_sent);
    step[SLOT_LOW_ZONE] = STEP_W'(i_low_zone);
    step[SLOT_REJECT] = STEP_W'(i_frame_reject);
    step[SLOT_ABORT] = STEP_W'(i_ingress_stats.abort);
    step[SLOT_PIVOT] = STEP_W'(i_pivot);
    step[SLOT_TRACE_OVF] = STEP_W'(i_trace_ovf);
    step[SLOT_TRACE_DROP] = i_trace_drop;
    step[SLOT_POL_FLIP] = STEP_W'(i_pol_flip);
    step[SLOT_POL_DISAGREE] = STEP_W'(i_pol_disagree);
    for (int g = 0; g < MAX_GATES; g++) begin
      if (i_gate_stats.valid && int'(i_gate_stats.gate) == g) begin
        step[SLOT_GATE_EVENTS+g] = STEP_W'(i_gate_stats.events);
        step[SLOT_GATE_DWELL+g]  = STEP_W'(i_gate_stats.tags);
      end
    end
  end

  // a clear keeps the increment of its own cycle
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      if (!counted(i)) begin
        count_nxt[i] = '0;
      end else if (i_clear_valid && int'(i_clear_slot) == i) begin
        count_nxt[i] = DATA_W'(step[i]);
      end else begin
        count_nxt[i] = count_r[i] + DATA_W'(step[i]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  always_comb begin
    o_read_data = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (int'(i_read_slot) == i) begin
        o_read_data = count_r[i];
      end
    end
  end

`ifndef SYNTHESIS
  // clears come only from mapped counter addresses
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear_valid |-> counted(
      int'(i_clear_slot)
  ) || polarity_slot(
      int'(i_clear_slot)
  ));

  // no polarity event where polarity is not built
  if (!POLARITY) begin : g_no_polarity_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_pol_flip && !i_pol_disagree);
  end
`endif

endmodule

module fw_csr
  import fw_pkg::*;
  import fw_reg_pkg::*;
  import fw_csr_pkg::*;
#(
    parameter int VARIANT = VARIANT_CLINICAL
) (
    input logic i_clk,
    input logic i_rst_n,

    // axi4-lite slave
    input  logic [  ADDR_W-1:0] i_awaddr,
    input  logic [         2:0] i_awprot,
    input  logic                i_awvalid,
    output logic                o_awready,
    input  logic [  DATA_W-1:0] i_wdata,
    input  logic [DATA_W/8-1:0] i_wstrb,
    input  logic                i_wvalid,
    output logic                o_wready,
    output logic [         1:0] o_bresp,
    output logic                o_bvalid,
    input  logic                i_bready,
    input  logic [  ADDR_W-1:0] i_araddr,
    input  logic [         2:0] i_arprot,
    input  logic                i_arvalid,
    output logic                o_arready,
    output logic [  DATA_W-1:0] o_rdata,
    output logic [         1:0] o_rresp,
    output logic                o_rvalid,
    input  logic                i_rready,

    // configuration
    output logic                          o_enable,
    output frame_cfg_t                    o_frame_cfg,
    output logic                          o_frame_pending,
    input  logic       [FRAME_OWNERS-1:0] i_frame_taken,
    output model_cfg_t                    o_model_cfg,
    output logic                          o_model_pending,
    output logic       [        RING_W:0] o_ring_count,
    output logic       [        XTAL_W:0] o_xtal_count,
    input  logic                          i_model_taken,

    // host sample port
    output logic                      o_host_push_valid,
    output logic [         CTX_W-1:0] o_host_push_ctx,
    output logic [      SAMPLE_W-1:0] o_host_y,
    output logic [      SAMPLE_W-1:0] o_host_u,
    input  logic                      i_host_push_taken,

    // model window read
    output logic                      o_model_rd_valid,
    output logic [MODEL_WINDOW_W-1:0] o_model_rd_addr,
    input  logic                      i_model_rd_done,
    input  logic [        DATA_W-1:0] i_model_rd_data,

    // solve pivots below the floor
    input logic             i_pivot_valid,
    input logic [CTX_W-1:0] i_pivot_ctx,

    // trace writer
    output logic                    o_trace_enable,
    output logic [TRACE_ADDR_W-1:0] o_trace_base,
    output logic [   POINTER_W-1:0] o_trace_slots,
    output logic [   POINTER_W-1:0] o_trace_tail,
    output logic                    o_trace_restart,
    input  logic [   POINTER_W-1:0] i_trace_head,
    input  logic                    i_trace_ovf,
    input  logic [             2:0] i_trace_drop,
    input  logic                    i_trace_error,

    // table writes
    output logic                   o_ring_wr_valid,
    output logic [     RING_W-1:0] o_ring_wr_addr,
    output logic [    COORD_W-1:0] o_ring_wr_data,
    output logic                   o_coef_wr_valid,
    output logic [COEF_ADDR_W-1:0] o_coef_wr_addr,
    output logic [     COEF_W-1:0] o_coef_wr_data,
    output logic                   o_xtal_wr_valid,
    output logic [     XTAL_W-1:0] o_xtal_wr_addr,
    output logic [     DATA_W-1:0] o_xtal_wr_data,

    // status and counter increments
    input ingress_stats_t               i_ingress_stats,
    input logic           [ TIME_W-1:0] i_last_time,
    input logic           [FRAME_W-1:0] i_open_frame,
    input logic                         i_scanning,
    input logic                         i_low_zone,
    input logic                         i_frame_reject,
    input logic                         i_marker_sent,
    input gate_stats_t                  i_gate_stats,
    input logic           [ GATE_W-1:0] i_inline_gate,

    // automatic polarity, effective vector and one event per flip or disagreement
    input logic [MAX_ZONES-1:0] i_pol_effective,
    input logic                 i_pol_event_valid,
    input logic [   ZONE_W-1:0] i_pol_event_zone,
    input logic                 i_pol_event_flip,

    output logic o_irq
);

  localparam int LANES = lanes_of(VARIANT);
  localparam int ZONES = zones_of(VARIANT);
  localparam int RINGS = rings_of(VARIANT);
  localparam bit POLARITY = polarity_of(VARIANT);
  localparam logic [IRQ_W-1:0] IRQ_BUILT = POLARITY ? '1 : ~(IRQ_W'(1) << IRQ_POLARITY);

  typedef struct packed {
    logic [CONFIG_REC_VERSION_W-1:0] rec_version;
    logic [CONFIG_RINGS_W-1:0]       rings;
    logic [7:0]                      zones;
    logic [3:0]                      lanes;
    logic [3:0]                      variant;
  } config_word_t;

  // front end
  logic                                   wr_start;
  logic    [      ADDR_W-1:0]             wr_addr;
  logic    [      DATA_W-1:0]             wr_data;
  logic    [      STRB_W-1:0]             wr_strb;
  logic                                   wr_done;
  logic                                   wr_error;
  logic                                   rd_start;
  logic    [      ADDR_W-1:0]             rd_addr;
  logic                                   rd_done;
  logic                                   rd_error;
  logic    [      DATA_W-1:0]             rd_data;

  // decode stage
  logic                                   wr_exec;
  target_t                                wr_decoded;
  logic                                   wr_refused;
  logic                                   wr_frame_group;
  logic                                   wr_model_group;
  logic                                   wr_needs_idle;
  logic                                   wr_is_commit;
  logic                                   wr_is_push;
  logic                                   wr_trace_locked;
  logic                                   rd_exec;
  target_t                                rd_decoded;
  logic                                   rd_refused;

  // execute stage
  logic                                   wr_commit;
  logic                                   control_write;
  logic                                   frame_write;
  logic                                   model_write;
  logic                                   host_write;
  logic                                   trace_write;
  logic                                   counter_clear;
  logic                                   frame_commit;
  logic                                   model_commit;
  logic    [      DATA_W-1:0]             read_value;
  logic    [      DATA_W-1:0]             control_value;
  logic    [      DATA_W-1:0]             counter_value;

  // registers
  logic    [             1:0]             ctrl_r;
  logic    [       IRQ_W-1:0]             irq_status_r;
  logic    [       IRQ_W-1:0]             irq_status_nxt;
  logic    [       IRQ_W-1:0]             irq_enable_r;
  logic    [       IRQ_W-1:0]             irq_set;
  logic    [       IRQ_W-1:0]             irq_clear;
  logic                                   irq_r;
  logic    [       ZONES-1:0]             disagree_r;
  logic                                   pol_flip;
  logic                                   pol_disagree;
  logic    [        RING_W:0]             ring_count_r;
  logic    [        XTAL_W:0]             xtal_count_r;
  logic    [ FRAME_SLOTS-1:0][DATA_W-1:0] frame_reg_r;
  logic    [ FRAME_SLOTS-1:0][DATA_W-1:0] frame_reg_nxt;
  logic    [ MODEL_SLOTS-1:0][DATA_W-1:0] model_reg_r;
  logic    [ MODEL_SLOTS-1:0][DATA_W-1:0] model_reg_nxt;
  logic    [ TRACE_SLOTS-1:0][DATA_W-1:0] trace_reg_r;
  logic    [ TRACE_SLOTS-1:0][DATA_W-1:0] trace_reg_nxt;
  logic                                   trace_restart_r;

  // host sample port and model window
  logic                                   push_pending;
  logic    [      DATA_W-1:0]             host_value;
  logic                                   window_start;
  logic                                   window_done;

  // commit control
  logic                                   frame_pending_r;
  logic                                   frame_pending_nxt;
  logic    [FRAME_OWNERS-1:0]             taken_seen_r;
  logic    [FRAME_OWNERS-1:0]             taken_seen_nxt;
  logic                                   frame_done;
  logic                                   model_pending_r;
  logic                                   model_done;
  logic                                   coef_dirty_r;
  logic                                   coef_swap_r;

  // table write ports
  logic                                   ring_wr_valid_r;
  logic    [      RING_W-1:0]             ring_wr_addr_r;
  logic    [     COORD_W-1:0]             ring_wr_data_r;
  logic                                   coef_wr_valid_r;
  logic    [ COEF_ADDR_W-1:0]             coef_wr_addr_r;
  logic    [      COEF_W-1:0]             coef_wr_data_r;
  logic                                   xtal_wr_valid_r;
  logic    [      XTAL_W-1:0]             xtal_wr_addr_r;
  logic    [      DATA_W-1:0]             xtal_wr_data_r;

  // protection attributes are ignored
  `pragma diagnostic push
  `pragma diagnostic ignore="-Wunused-but-set-variable"
  logic                                   unused_prot;
  `pragma diagnostic pop

  assign unused_prot = ^{i_awprot, i_arprot};

  fw_csr_axil u_axil (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_awaddr  (i_awaddr),
      .i_awvalid (i_awvalid),
      .o_awready (o_awready),
      .i_wdata   (i_wdata),
      .i_wstrb   (i_wstrb),
      .i_wvalid  (i_wvalid),
      .o_wready  (o_wready),
      .o_bresp   (o_bresp),
      .o_bvalid  (o_bvalid),
      .i_bready  (i_bready),
      .i_araddr  (i_araddr),
      .i_arvalid (i_arvalid),
      .o_arready (o_arready),
      .o_rdata   (o_rdata),
      .o_rresp   (o_rresp),
      .o_rvalid  (o_rvalid),
      .i_rready  (i_rready),
      .o_wr_start(wr_start),
      .o_wr_addr (wr_addr),
      .o_wr_data (wr_data),
      .o_wr_strb (wr_strb),
      .i_wr_done (wr_done),
      .i_wr_error(wr_error),
      .o_rd_start(rd_start),
      .o_rd_addr (rd_addr),
      .i_rd_done (rd_done),
      .i_rd_error(rd_error),
      .i_rd_data (rd_data)
  );

  fw_csr_decode #(
      .VARIANT(VARIANT)
  ) u_decode (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_wr_start      (wr_start),
      .i_wr_addr       (wr_addr),
      .i_wr_data       (wr_data),
      .i_wr_strb       (wr_strb),
      .i_rd_start      (rd_start),
      .i_rd_addr       (rd_addr),
      .o_wr_exec       (wr_exec),
      .o_wr_target     (wr_decoded),
      .o_wr_refused    (wr_refused),
      .o_wr_frame_group(wr_frame_group),
      .o_wr_model_group(wr_model_group),
      .o_wr_needs_idle (wr_needs_idle),
      .o_wr_is_commit  (wr_is_commit),
      .o_wr_is_push    (wr_is_push),
      .o_wr_trace_locked(wr_trace_locked),
      .o_rd_exec       (rd_exec),
      .o_rd_target     (rd_decoded),
      .o_rd_refused    (rd_refused)
  );

  // execute stage: decode and field checks arrive registered, so only the pending and enable
  // state is combined here
  assign wr_error = wr_refused || (wr_frame_group && frame_pending_r) ||
      (wr_model_group && model_pending_r) || (wr_needs_idle && ctrl_r[CTRL_ENABLE]) ||
      (wr_is_commit && ((wr_data[COMMIT_FRAME] && frame_pending_r) ||
                          (wr_data[COMMIT_MODEL] && model_pending_r))) ||
      (wr_is_push && push_pending) || (wr_trace_locked && ctrl_r[CTRL_TRACE_ENABLE]);
  assign wr_done = wr_exec;
  assign wr_commit = wr_exec && !wr_error;

  assign control_write = wr_commit && wr_decoded.space == SPACE_CONTROL;
  assign frame_write = wr_commit && wr_decoded.space == SPACE_FRAME;
  assign model_write = wr_commit && wr_decoded.space == SPACE_MODEL;
  assign host_write = wr_commit && wr_decoded.space == SPACE_HOST;
  assign trace_write = wr_commit && wr_decoded.space == SPACE_TRACE;
  assign counter_clear = wr_commit && wr_decoded.space == SPACE_COUNTER;
  assign frame_commit = control_write && int'(wr_decoded.index) == SLOT_COMMIT &&
      wr_data[COMMIT_FRAME];
  assign model_commit = control_write && int'(wr_decoded.index) == SLOT_COMMIT &&
      wr_data[COMMIT_MODEL];

  // control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r <= '0;
      irq_enable_r <= '0;
      ring_count_r <= (RING_W + 1)'(RINGS);
      xtal_count_r <= (XTAL_W + 1)'(MAX_CRYSTALS);
    end else if (control_write) begin
      if (int'(wr_decoded.index) == SLOT_CTRL) begin
        ctrl_r <= wr_data[1:0];
      end
      if (int'(wr_decoded.index) == SLOT_IRQ_ENABLE) begin
        irq_enable_r <= wr_data[IRQ_W-1:0] & IRQ_BUILT;
      end
      if (int'(wr_decoded.index) == SLOT_RING_COUNT) begin
        ring_count_r <= wr_data[RING_W:0];
      end
      if (int'(wr_decoded.index) == SLOT_XTAL_COUNT) begin
        xtal_count_r <= wr_data[XTAL_W:0];
      end
    end
  end

  // shadow banks
  always_comb begin
    frame_reg_nxt = frame_reg_r;
    for (int i = 0; i < FRAME_SLOTS; i++) begin
      if (frame_write && int'(wr_decoded.index) == i) begin
        frame_reg_nxt[i] = wr_data & frame_mask(i, ZONES, POLARITY);
      end
    end
  end

  always_comb begin
    model_reg_nxt = model_reg_r;
    for (int i = 0; i < MODEL_SLOTS; i++) begin
      if (model_write && int'(wr_decoded.index) == i) begin
        model_reg_nxt[i] = wr_data & model_mask(i);
      end
    end
  end

  always_comb begin
    trace_reg_nxt = trace_reg_r;
    for (int i = 0; i < TRACE_SLOTS; i++) begin
      if (trace_write && int'(wr_decoded.index) == i) begin
        trace_reg_nxt[i] = wr_data & trace_mask(i);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < FRAME_SLOTS; i++) begin
        frame_reg_r[i] <= frame_reset(i);
      end
      for (int i = 0; i < MODEL_SLOTS; i++) begin
        model_reg_r[i] <= model_reset(i);
      end
      trace_reg_r <= '0;
    end else begin
      frame_reg_r <= frame_reg_nxt;
      model_reg_r <= model_reg_nxt;
      trace_reg_r <= trace_reg_nxt;
    end
  end

  // trace ring restart
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trace_restart_r <= 1'b0;
    end else begin
      trace_restart_r <= trace_write && int'(wr_decoded.index) == SLOT_TRACE_SLOTS;
    end
  end

  // host sample port, pivot flags and model window
  assign window_start = rd_exec && rd_decoded.space == SPACE_WINDOW;

  fw_csr_host #(
      .VARIANT(VARIANT)
  ) u_host (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_write          (host_write),
      .i_write_slot     (wr_decoded.index[HOST_SLOT_W-1:0]),
      .i_write_data     (wr_data),
      .i_read_slot      (rd_decoded.index[HOST_SLOT_W-1:0]),
      .o_read_data      (host_value),
      .o_push_pending   (push_pending),
      .i_window_start   (window_start),
      .i_window_index   (rd_decoded.index),
      .o_window_done    (window_done),
      .o_host_push_valid(o_host_push_valid),
      .o_host_push_ctx  (o_host_push_ctx),
      .o_host_y         (o_host_y),
      .o_host_u         (o_host_u),
      .i_host_push_taken(i_host_push_taken),
      .o_model_rd_valid (o_model_rd_valid),
      .o_model_rd_addr  (o_model_rd_addr),
      .i_model_rd_done  (i_model_rd_done),
      .i_pivot_valid    (i_pivot_valid),
      .i_pivot_ctx      (i_pivot_ctx)
  );

  // commit control
  assign frame_done = frame_pending_r && &(taken_seen_r | i_frame_taken);
  assign model_done = model_pending_r && i_model_taken;

  always_comb begin
    frame_pending_nxt = frame_pending_r;
    taken_seen_nxt = taken_seen_r;
    if (frame_commit) begin
      frame_pending_nxt = 1'b1;
      taken_seen_nxt = '0;
    end else if (frame_done) begin
      frame_pending_nxt = 1'b0;
      taken_seen_nxt = '0;
    end else if (frame_pending_r) begin
      taken_seen_nxt = taken_seen_r | i_frame_taken;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_pending_r <= 1'b0;
      taken_seen_r <= '0;
      model_pending_r <= 1'b0;
      coef_dirty_r <= 1'b0;
      coef_swap_r <= 1'b0;
    end else begin
      frame_pending_r <= frame_pending_nxt;
      taken_seen_r <= taken_seen_nxt;
      model_pending_r <= model_commit || (model_pending_r && !i_model_taken);
      if (frame_commit) begin
        coef_swap_r  <= coef_dirty_r;
        coef_dirty_r <= 1'b0;
      end else if (wr_commit && wr_decoded.space == SPACE_COEF) begin
        coef_dirty_r <= 1'b1;
      end
    end
  end

  // table write ports
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_wr_valid_r <= 1'b0;
      ring_wr_addr_r  <= '0;
      ring_wr_data_r  <= '0;
      coef_wr_valid_r <= 1'b0;
      coef_wr_addr_r  <= '0;
      coef_wr_data_r  <= '0;
      xtal_wr_valid_r <= 1'b0;
      xtal_wr_addr_r  <= '0;
      xtal_wr_data_r  <= '0;
    end else begin
      ring_wr_valid_r <= wr_commit && wr_decoded.space == SPACE_RING;
      coef_wr_valid_r <= wr_commit && wr_decoded.space == SPACE_COEF;
      xtal_wr_valid_r <= wr_commit && wr_decoded.space == SPACE_XTAL;
      if (wr_commit) begin
        ring_wr_addr_r <= wr_decoded.index[RING_W-1:0];
        ring_wr_data_r <= wr_data[COORD_W-1:0];
        coef_wr_addr_r <= wr_decoded.index[COEF_ADDR_W-1:0];
        coef_wr_data_r <= wr_data[COEF_W-1:0];
        xtal_wr_addr_r <= wr_decoded.index[XTAL_W-1:0];
        xtal_wr_data_r <= wr_data;
      end
    end
  end

  // automatic polarity events, none where polarity is not built
  if (POLARITY) begin : g_polarity
    logic [ZONES-1:0] disagree_set;

    always_comb begin
      disagree_set = '0;
      disagree_set[i_pol_event_zone[$clog2(ZONES)-1:0]] = pol_disagree;
    end

    // a set wins over a clear in the same cycle
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        disagree_r <= '0;
      end else if (control_write && int'(wr_decoded.index) == SLOT_POL_DISAGREE) begin
        disagree_r <= (disagree_r & ~wr_data[ZONES-1:0]) | disagree_set;
      end else begin
        disagree_r <= disagree_r | disagree_set;
      end
    end

    assign pol_flip = i_pol_event_valid && i_pol_event_flip;
    assign pol_disagree = i_pol_event_valid && !i_pol_event_flip;
  end else begin : g_no_polarity
    // the ports are left unread
    `pragma diagnostic push
    `pragma diagnostic ignore="-Wunused-but-set-variable"
    logic unused_pol;
    `pragma diagnostic pop

    assign unused_pol = ^{i_pol_effective, i_pol_event_valid, i_pol_event_zone, i_pol_event_flip};
    assign disagree_r = '0;
    assign pol_flip = 1'b0;
    assign pol_disagree = 1'b0;
  end

  // counters
  fw_csr_counters #(
      .POLARITY(POLARITY)
  ) u_counters (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ingress_stats(i_ingress_stats),
      .i_low_zone     (i_low_zone),
      .i_frame_reject (i_frame_reject),
      .i_marker_sent  (i_marker_sent),
      .i_gate_stats   (i_gate_stats),
      .i_pivot        (i_pivot_valid),
      .i_trace_ovf    (i_trace_ovf),
      .i_trace_drop   (i_trace_drop),
      .i_pol_flip     (pol_flip),
      .i_pol_disagree (pol_disagree),
      .i_clear_valid  (counter_clear),
      .i_clear_slot   (wr_decoded.index[COUNTER_SLOT_W-1:0]),
      .i_read_slot    (rd_decoded.index[COUNTER_SLOT_W-1:0]),
      .o_read_data    (counter_value)
  );

  // interrupts
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_FRAME_DONE] = i_marker_sent;
    irq_set[IRQ_MALFORMED] = |{i_ingress_stats.keep_drop, i_ingress_stats.bad_type,
                               i_ingress_stats.bad_range};
    irq_set[IRQ_TAG_GAP] = |i_ingress_stats.tag_gap;
    irq_set[IRQ_STALL] = i_ingress_stats.stall;
    irq_set[IRQ_COMMIT_DONE] = frame_done || model_done;
    irq_set[IRQ_PIVOT] = i_pivot_valid;
    irq_set[IRQ_TRACE_ERROR] = i_trace_error;
    irq_set[IRQ_TRACE_OVERFLOW] = i_trace_ovf;
    irq_set[IRQ_POLARITY] = pol_disagree;
  end

  assign irq_clear = (control_write && int'(wr_decoded.index) == SLOT_IRQ_STATUS) ?
      wr_data[IRQ_W-1:0] : '0;
  assign irq_status_nxt = ((irq_status_r & ~irq_clear) | irq_set) & IRQ_BUILT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_r <= |(irq_status_r & irq_enable_r);
    end
  end

  // read mux
  always_comb begin
    control_value = '0;
    case (int'(rd_decoded.index))
      SLOT_ID: control_value = ID_VALUE;
      SLOT_CONFIG:
      control_value = config_word_t'{
          rec_version: CONFIG_REC_VERSION_W'(fw_trace_pkg::record_version_of(VARIANT)),
          rings: CONFIG_RINGS_W'(RINGS),
          zones: 8'(ZONES),
          lanes: 4'(LANES),
          variant: 4'(VARIANT)
      };
      SLOT_CTRL: control_value = DATA_W'(ctrl_r);
      SLOT_COMMIT: begin
        control_value[COMMIT_FRAME] = frame_pending_r;
        control_value[COMMIT_MODEL] = model_pending_r;
      end
      SLOT_STATUS: begin
        control_value[STATUS_ENABLED] = ctrl_r[CTRL_ENABLE];
        control_value[STATUS_SCANNING] = i_scanning;
        control_value[STATUS_FRAME_PENDING] = frame_pending_r;
        control_value[STATUS_MODEL_PENDING] = model_pending_r;
      end
      SLOT_IRQ_STATUS: control_value = DATA_W'(irq_status_r);
      SLOT_IRQ_ENABLE: control_value = DATA_W'(irq_enable_r);
      SLOT_TIME_LO: control_value = i_last_time[DATA_W-1:0];
      SLOT_TIME_HI: control_value = DATA_W'(i_last_time[TIME_W-1:DATA_W]);
      SLOT_FRAME: control_value = DATA_W'(i_open_frame);
      SLOT_RING_COUNT: control_value = DATA_W'(ring_count_r);
      SLOT_XTAL_COUNT: control_value = DATA_W'(xtal_count_r);
      SLOT_INLINE_GATE: control_value = DATA_W'(i_inline_gate);
      SLOT_POL_EFFECTIVE: control_value = POLARITY ? DATA_W'(i_pol_effective[ZONES-1:0]) : '0;
      SLOT_POL_DISAGREE: control_value = DATA_W'(disagree_r);
      default: control_value = '0;
    endcase
  end

  always_comb begin
    case (rd_decoded.space)
      SPACE_CONTROL: read_value = control_value;
      SPACE_COUNTER: read_value = counter_value;
      SPACE_FRAME: read_value = frame_reg_r[rd_decoded.index[FRAME_SLOT_W-1:0]];
      SPACE_MODEL: read_value = model_reg_r[rd_decoded.index[MODEL_SLOT_W-1:0]];
      SPACE_HOST: read_value = host_value;
      SPACE_TRACE: begin
        if (int'(rd_decoded.index[TRACE_SLOT_W-1:0]) == SLOT_TRACE_HEAD) begin
          read_value = DATA_W'(i_trace_head);
        end else begin
          read_value = trace_reg_r[rd_decoded.index[TRACE_SLOT_W-1:0]];
        end
      end
      default: read_value = '0;
    endcase
  end

  // a window read answers when the model does, every other read in the decode cycle
  assign rd_done  = (rd_exec && !window_start) || window_done;
  assign rd_error = rd_exec && rd_refused;
  assign rd_data  = window_done ? i_model_rd_data : rd_refused ? '0 : read_value;

  // frame group fields
  always_comb begin
    o_frame_cfg = '0;
    o_frame_cfg.frame_len = frame_reg_r[SLOT_FRAME_LEN][FRAME_W-1:0];
    o_frame_cfg.axial_lo = frame_reg_r[SLOT_AXIAL_LO][POS_W-1:0];
    o_frame_cfg.axial_hi = frame_reg_r[SLOT_AXIAL_HI][POS_W-1:0];
    o_frame_cfg.zone_enable = frame_reg_r[SLOT_ZONE_ENABLE][MAX_ZONES-1:0];
    o_frame_cfg.min_count = frame_reg_r[SLOT_MIN_COUNT];
    o_frame_cfg.baseline_shift = frame_reg_r[SLOT_BASELINE][BASELINE_W-1:0];
    o_frame_cfg.sections = frame_reg_r[SLOT_SECTIONS][SECTIONS_W-1:0];
    o_frame_cfg.coef_swap = coef_swap_r;
    o_frame_cfg.polarity = frame_reg_r[SLOT_POLARITY][MAX_ZONES-1:0];
    o_frame_cfg.gate_count = frame_reg_r[SLOT_GATE_CTRL][GATE_CTRL_COUNT_LSB+:GATE_CTRL_COUNT_W];
    o_frame_cfg.reject_en = frame_reg_r[SLOT_GATE_CTRL][GATE_CTRL_REJECT_EN];
    o_frame_cfg.pred_en = frame_reg_r[SLOT_GATE_CTRL][GATE_CTRL_PRED_EN];
    o_frame_cfg.gate_mode =
        gate_mode_e'(frame_reg_r[SLOT_GATE_CTRL][GATE_CTRL_MODE_LSB+:GATE_CTRL_MODE_W]);
    o_frame_cfg.delay_comp = frame_reg_r[SLOT_GATE_CTRL][GATE_CTRL_DELAY_LSB+:GATE_CTRL_DELAY_W];
    o_frame_cfg.hysteresis = frame_reg_r[SLOT_HYSTERESIS][AMP_W-1:0];
    o_frame_cfg.amp_min = frame_reg_r[SLOT_AMP_MIN][AMP_W-1:0];
    o_frame_cfg.amp_max = frame_reg_r[SLOT_AMP_MAX][AMP_W-1:0];
    o_frame_cfg.window_len = frame_reg_r[SLOT_WINDOW_LEN][WINDOW_LEN_W-1:0];
    o_frame_cfg.quiescent = frame_reg_r[SLOT_QUIESCENT][15:0];
    o_frame_cfg.resid_limit = frame_reg_r[SLOT_RESID_LIMIT];
    for (int i = 0; i < MAX_GATES - 1; i++) begin
      o_frame_cfg.threshold[i] = frame_reg_r[SLOT_THRESHOLD+i][AMP_W-1:0];
    end
    for (int z = 0; z < MAX_ZONES; z++) begin
      o_frame_cfg.weight[z]  = frame_reg_r[SLOT_WEIGHT+z][WEIGHT_W-1:0];
      o_frame_cfg.zone_lo[z] = frame_reg_r[SLOT_ZONE_LO+ZONE_STRIDE*z][POS_W-1:0];
      o_frame_cfg.zone_hi[z] = frame_reg_r[SLOT_ZONE_HI+ZONE_STRIDE*z][POS_W-1:0];
    end
    for (int i = 0; i < RATE_BINS - 1; i++) begin
      o_frame_cfg.rate_edge[i] = frame_reg_r[SLOT_RATE_EDGE+i][15:0];
    end
    o_frame_cfg.rate_hyst =
        frame_reg_r[SLOT_RATE_CTRL][RATE_CTRL_HYST_LSB+:RATE_CTRL_HYST_W];
    o_frame_cfg.rate_smooth =
        frame_reg_r[SLOT_RATE_CTRL][RATE_CTRL_SMOOTH_LSB+:RATE_CTRL_SMOOTH_W];
    o_frame_cfg.hist_shift = frame_reg_r[SLOT_HIST_SHIFT][HIST_SHIFT_W-1:0];
    o_frame_cfg.tof_ctrl = frame_reg_r[SLOT_TOF_CTRL];
    o_frame_cfg.pol_auto = frame_reg_r[SLOT_POL_CTRL][POL_CTRL_AUTO_LSB+:POL_CTRL_AUTO_W];
    o_frame_cfg.pol_rearm = frame_reg_r[SLOT_POL_CTRL][POL_CTRL_REARM];
    o_frame_cfg.pol_ref_sign = frame_reg_r[SLOT_POL_CTRL][POL_CTRL_REF_SIGN];
    o_frame_cfg.pol_k = frame_reg_r[SLOT_POL_CTRL][POL_CTRL_K_LSB+:POL_CTRL_K_W];
    o_frame_cfg.pol_lock_len = frame_reg_r[SLOT_POL_LOCK][POL_LOCK_LEN_LSB+:POL_LOCK_LEN_W];
    o_frame_cfg.pol_hold = frame_reg_r[SLOT_POL_LOCK][POL_LOCK_HOLD_LSB+:POL_LOCK_HOLD_W];
    o_frame_cfg.pol_rho2 = frame_reg_r[SLOT_POL_LOCK][POL_LOCK_RHO2_LSB+:POL_LOCK_RHO2_W];
    o_frame_cfg.pol_floor = frame_reg_r[SLOT_POL_FLOOR][POL_FLOOR_W-1:0];
  end

  // model group fields
  always_comb begin
    o_model_cfg = '0;
    o_model_cfg.order = model_reg_r[SLOT_ORDER][ORDER_W-1:0];
    o_model_cfg.block_len = model_reg_r[SLOT_BLOCK_LEN][BLOCK_LEN_W-1:0];
    o_model_cfg.forget_en = model_reg_r[SLOT_FORGET][FORGET_ENABLE];
    o_model_cfg.forget = model_reg_r[SLOT_FORGET][FORGET_VALUE_LSB+:16];
    o_model_cfg.sigma0 = model_reg_r[SLOT_SIGMA0][SIGMA0_W-1:0];
    o_model_cfg.pivot_floor = model_reg_r[SLOT_PIVOT_FLOOR];
    o_model_cfg.host_sample = model_reg_r[SLOT_HOST_SAMPLE][MAX_ZONES-1:0];
    o_model_cfg.ext_source = model_reg_r[SLOT_EXT_SOURCE][MAX_ZONES-1:0];
    for (int i = 0; i < MAX_ORDER; i++) begin
      o_model_cfg.taps[i].lag = model_reg_r[SLOT_TAP+i][TAP_LAG_LSB+:TAP_LAG_W];
      o_model_cfg.taps[i].src_u = model_reg_r[SLOT_TAP+i][TAP_SRC_U];
      o_model_cfg.taps[i].negate = model_reg_r[SLOT_TAP+i][TAP_NEGATE];
      o_model_cfg.theta0[i] = model_reg_r[SLOT_THETA0+i];
    end
  end

  assign o_enable = ctrl_r[CTRL_ENABLE];
  assign o_frame_pending = frame_pending_r;
  assign o_model_pending = model_pending_r;
  assign o_ring_count = ring_count_r;
  assign o_xtal_count = xtal_count_r;
  assign o_ring_wr_valid = ring_wr_valid_r;
  assign o_ring_wr_addr = ring_wr_addr_r;
  assign o_ring_wr_data = ring_wr_data_r;
  assign o_coef_wr_valid = coef_wr_valid_r;
  assign o_coef_wr_addr = coef_wr_addr_r;
  assign o_coef_wr_data = coef_wr_data_r;
  assign o_xtal_wr_valid = xtal_wr_valid_r;
  assign o_xtal_wr_addr = xtal_wr_addr_r;
  assign o_xtal_wr_data = xtal_wr_data_r;

  assign o_trace_enable = ctrl_r[CTRL_TRACE_ENABLE];
  assign o_trace_base = {trace_reg_r[SLOT_TRACE_BASE_HI],
                         trace_reg_r[SLOT_TRACE_BASE_LO][DATA_W-1:TRACE_BASE_ALIGN],
                         TRACE_BASE_ALIGN'(0)};
  assign o_trace_slots = trace_reg_r[SLOT_TRACE_SLOTS][POINTER_W-1:0];
  assign o_trace_tail = trace_reg_r[SLOT_TRACE_TAIL][POINTER_W-1:0];
  assign o_trace_restart = trace_restart_r;
  assign o_irq = i_rst_n & irq_r;

`ifndef SYNTHESIS
  // owners report a commit once, and only while it is pending
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !frame_pending_r |-> i_frame_taken == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_frame_taken & taken_seen_r) == '0);

  // shadows and the swap flag hold while their group is pending
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_pending_r |=> !frame_pending_r || $stable(
      o_frame_cfg
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    model_pending_r |=> !model_pending_r || $stable(
      o_model_cfg
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_coef_wr_valid |-> !frame_pending_r);

  // a pending group is committed again only after it cleared
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_commit |-> !frame_pending_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) model_commit |-> !model_pending_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_done |=> !frame_pending_r && irq_status_r[IRQ_COMMIT_DONE]);

  // tables change only while disabled
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ring_wr_valid |-> !$past(
      ctrl_r[CTRL_ENABLE]
  ));

  // interrupt low in reset and in the cycle after
  assert property (@(posedge i_clk) !i_rst_n |=> !o_irq);

  // shadow atomicity: owners seen since the commit, from the ports
  logic [FRAME_OWNERS-1:0] owners_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owners_seen_r <= '0;
    end else begin
      owners_seen_r <= o_frame_pending ? owners_seen_r | i_frame_taken : '0;
    end
  end

  frame_pending_until_all_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_frame_pending && !(&(owners_seen_r | i_frame_taken)) |=> o_frame_pending);

  frame_pending_clears_when_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_frame_pending && &(owners_seen_r | i_frame_taken) |=> !o_frame_pending);

  model_pending_until_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_model_pending && !i_model_taken |=> o_model_pending);

  model_pending_clears_when_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_model_pending && i_model_taken |=> !o_model_pending);

  frame_write_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_exec && wr_frame_group && frame_pending_r |-> wr_error);

  model_write_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_exec && wr_model_group && model_pending_r |-> wr_error);

  refused_commit_no_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_exec && wr_is_commit && wr_error |=> !$rose(
      frame_pending_r
  ) && !$rose(
      model_pending_r
  ));

  // the model takes only a pending group
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_model_taken |-> model_pending_r);

  // a second push while one is pending is refused
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_exec && wr_is_push && push_pending |-> wr_error);

  // a disagreement sets its sticky bit and the interrupt cause, and nothing of automatic
  // polarity is built without it
  if (POLARITY) begin : g_polarity_check
    pol_disagree_sticky :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pol_disagree |=> disagree_r[$past(
        i_pol_event_zone[$clog2(ZONES)-1:0]
    )] && irq_status_r[IRQ_POLARITY]);
  end else begin : g_no_polarity_check
    pol_fields_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !irq_status_r[IRQ_POLARITY] && !irq_enable_r[IRQ_POLARITY] && o_frame_cfg.pol_auto == '0 &&
        !o_frame_cfg.pol_rearm && !o_frame_cfg.pol_ref_sign && o_frame_cfg.pol_k == '0 &&
        o_frame_cfg.pol_lock_len == '0 && o_frame_cfg.pol_hold == '0 &&
        o_frame_cfg.pol_rho2 == '0 && o_frame_cfg.pol_floor == '0);
  end

  // trace base and size hold while the writer is enabled
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_trace_enable && $past(
      o_trace_enable
  ) |-> $stable(
      o_trace_base
  ) && $stable(
      o_trace_slots
  ));
`endif

endmodule

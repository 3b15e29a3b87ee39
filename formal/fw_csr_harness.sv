module fw_csr_harness
  import fw_pkg::*;
  import fw_reg_pkg::*;
#(
    parameter  int VARIANT = VARIANT_CLINICAL,
    localparam int STRB_W  = DATA_W / 8
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic [      ADDR_W-1:0] i_awaddr,
    input logic [             2:0] i_awprot,
    input logic                    i_awvalid,
    input logic [      DATA_W-1:0] i_wdata,
    input logic [      STRB_W-1:0] i_wstrb,
    input logic                    i_wvalid,
    input logic                    i_bready,
    input logic [      ADDR_W-1:0] i_araddr,
    input logic [             2:0] i_arprot,
    input logic                    i_arvalid,
    input logic                    i_rready,
    input logic [FRAME_OWNERS-1:0] i_frame_taken,
    input logic                    i_model_taken,
    input logic                    i_host_push_taken,
    input logic                    i_model_rd_done,
    input logic [      DATA_W-1:0] i_model_rd_data,
    input logic                    i_pivot_valid,
    input logic [       CTX_W-1:0] i_pivot_ctx,
    input logic [            15:0] i_trace_head,
    input logic                    i_trace_ovf,
    input logic [             2:0] i_trace_drop,
    input logic                    i_trace_error,
    input logic [   MAX_ZONES-1:0] i_pol_effective,
    input logic                    i_pol_event_valid,
    input logic [      ZONE_W-1:0] i_pol_event_zone,
    input logic                    i_pol_event_flip
);

  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic                         awready;
  logic                         wready;
  logic       [            1:0] bresp;
  logic                         bvalid;
  logic                         arready;
  logic       [     DATA_W-1:0] rdata;
  logic       [            1:0] rresp;
  logic                         rvalid;
  logic                         enable;
  frame_cfg_t                   frame_cfg;
  logic                         frame_pending;
  model_cfg_t                   model_cfg;
  logic                         model_pending;
  logic       [       RING_W:0] ring_count;
  logic       [       XTAL_W:0] xtal_count;
  logic                         ring_wr_valid;
  logic       [     RING_W-1:0] ring_wr_addr;
  logic       [    COORD_W-1:0] ring_wr_data;
  logic                         coef_wr_valid;
  logic       [COEF_ADDR_W-1:0] coef_wr_addr;
  logic       [     COEF_W-1:0] coef_wr_data;
  logic                         irq;
  logic                         host_push_valid;
  logic                         model_rd_valid;

  // outputs of the ports that play no part in the commit logic
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [      CTX_W-1:0] host_push_ctx;
  logic       [   SAMPLE_W-1:0] host_y;
  logic       [   SAMPLE_W-1:0] host_u;
  logic       [           12:0] model_rd_addr;
  logic                         xtal_wr_valid;
  logic       [     XTAL_W-1:0] xtal_wr_addr;
  logic       [     DATA_W-1:0] xtal_wr_data;
  logic                         trace_enable;
  logic       [           63:0] trace_base;
  logic       [           15:0] trace_slots;
  logic       [           15:0] trace_tail;
  logic                         trace_restart;
  /* verilator lint_on UNUSEDSIGNAL */

  // status inputs play no part in the commit logic
  fw_csr #(
      .VARIANT(VARIANT)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_awaddr       (i_awaddr),
      .i_awprot       (i_awprot),
      .i_awvalid      (i_awvalid),
      .o_awready      (awready),
      .i_wdata        (i_wdata),
      .i_wstrb        (i_wstrb),
      .i_wvalid       (i_wvalid),
      .o_wready       (wready),
      .o_bresp        (bresp),
      .o_bvalid       (bvalid),
      .i_bready       (i_bready),
      .i_araddr       (i_araddr),
      .i_arprot       (i_arprot),
      .i_arvalid      (i_arvalid),
      .o_arready      (arready),
      .o_rdata        (rdata),
      .o_rresp        (rresp),
      .o_rvalid       (rvalid),
      .i_rready       (i_rready),
      .o_enable       (enable),
      .o_frame_cfg    (frame_cfg),
      .o_frame_pending(frame_pending),
      .i_frame_taken  (i_frame_taken),
      .o_model_cfg    (model_cfg),
      .o_model_pending(model_pending),
      .o_ring_count   (ring_count),
      .o_xtal_count   (xtal_count),
      .i_model_taken  (i_model_taken),
      .o_host_push_valid(host_push_valid),
      .o_host_push_ctx(host_push_ctx),
      .o_host_y       (host_y),
      .o_host_u       (host_u),
      .i_host_push_taken(i_host_push_taken),
      .o_model_rd_valid(model_rd_valid),
      .o_model_rd_addr(model_rd_addr),
      .i_model_rd_done(i_model_rd_done),
      .i_model_rd_data(i_model_rd_data),
      .i_pivot_valid  (i_pivot_valid),
      .i_pivot_ctx    (i_pivot_ctx),
      .o_trace_enable (trace_enable),
      .o_trace_base   (trace_base),
      .o_trace_slots  (trace_slots),
      .o_trace_tail   (trace_tail),
      .o_trace_restart(trace_restart),
      .i_trace_head   (i_trace_head),
      .i_trace_ovf    (i_trace_ovf),
      .i_trace_drop   (i_trace_drop),
      .i_trace_error  (i_trace_error),
      .o_ring_wr_valid(ring_wr_valid),
      .o_ring_wr_addr (ring_wr_addr),
      .o_ring_wr_data (ring_wr_data),
      .o_coef_wr_valid(coef_wr_valid),
      .o_coef_wr_addr (coef_wr_addr),
      .o_coef_wr_data (coef_wr_data),
      .o_xtal_wr_valid(xtal_wr_valid),
      .o_xtal_wr_addr (xtal_wr_addr),
      .o_xtal_wr_data (xtal_wr_data),
      .i_ingress_stats('0),
      .i_last_time    ('0),
      .i_open_frame   ('0),
      .i_scanning     (1'b0),
      .i_low_zone     (1'b0),
      .i_frame_reject (1'b0),
      .i_marker_sent  (1'b0),
      .i_gate_stats   ('0),
      .i_inline_gate  ('0),
      .i_pol_effective(i_pol_effective),
      .i_pol_event_valid(i_pol_event_valid),
      .i_pol_event_zone(i_pol_event_zone),
      .i_pol_event_flip(i_pol_event_flip),
      .o_irq          (irq)
  );

  // reset in the first cycle, then at will
  logic started = 1'b0;

  always_ff @(posedge i_clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!i_rst_n);
  end

  // the model and the trace writer answer only what was asked of them
  always_comb begin
    if (i_rst_n) begin
      assume (!i_model_taken || model_pending);
      assume (!i_host_push_taken || host_push_valid);
      assume (!i_model_rd_done || model_rd_valid || u_dut.u_host.window_wait_r);
    end
  end

  // master holds each request until it is taken
  logic              aw_wait_r;
  logic [ADDR_W-1:0] awaddr_r;
  logic              w_wait_r;
  logic [DATA_W-1:0] wdata_r;
  logic [STRB_W-1:0] wstrb_r;
  logic              ar_wait_r;
  logic [ADDR_W-1:0] araddr_r;

  always_ff @(posedge i_clk) begin
    aw_wait_r <= i_rst_n && i_awvalid && !awready;
    awaddr_r  <= i_awaddr;
    w_wait_r  <= i_rst_n && i_wvalid && !wready;
    wdata_r   <= i_wdata;
    wstrb_r   <= i_wstrb;
    ar_wait_r <= i_rst_n && i_arvalid && !arready;
    araddr_r  <= i_araddr;
  end

  always_comb begin
    if (i_rst_n && aw_wait_r) assume (i_awvalid && i_awaddr == awaddr_r);
    if (i_rst_n && w_wait_r) assume (i_wvalid && i_wdata == wdata_r && i_wstrb == wstrb_r);
    if (i_rst_n && ar_wait_r) assume (i_arvalid && i_araddr == araddr_r);
  end

  // write in progress, as the ports show it
  logic              aw_fire;
  logic              w_fire;
  logic              b_fire;
  logic              wr_open_r;
  logic [ADDR_W-1:0] wr_addr_r;
  logic [DATA_W-1:0] wr_data_r;
  logic              bvalid_r;

  assign aw_fire = i_awvalid && awready;
  assign w_fire  = i_wvalid && wready;
  assign b_fire  = bvalid && i_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_open_r <= 1'b0;
      bvalid_r  <= 1'b0;
    end else begin
      bvalid_r <= bvalid;
      if (aw_fire) begin
        wr_open_r <= 1'b1;
        wr_addr_r <= i_awaddr;
      end else if (b_fire) begin
        wr_open_r <= 1'b0;
      end
      if (w_fire) begin
        wr_data_r <= i_wdata;
      end
    end
  end

  // write targets
  logic response;
  logic frame_target;
  logic model_target;
  logic frame_commit_write;
  logic model_commit_write;

  assign response = bvalid && !bvalid_r;
  assign frame_target = (wr_addr_r >= REG_FRAME_LEN && wr_addr_r < REG_ORDER) ||
      (wr_addr_r >= WIN_COEF && wr_addr_r <= WIN_COEF_END);
  assign model_target = wr_addr_r >= REG_ORDER && wr_addr_r < REG_ORDER + ADDR_W'(16'h80);
  assign frame_commit_write = wr_addr_r == REG_COMMIT && wr_data_r[COMMIT_FRAME];
  assign model_commit_write = wr_addr_r == REG_COMMIT && wr_data_r[COMMIT_MODEL];

  // owners seen since the commit
  logic       [FRAME_OWNERS-1:0] seen_r;
  logic                          pending_r;
  logic                          all_taken_r;
  frame_cfg_t                    frame_cfg_r;
  model_cfg_t                    model_cfg_r;
  logic                          model_pending_r;
  logic                          model_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r          <= '0;
      pending_r       <= 1'b0;
      all_taken_r     <= 1'b0;
      model_pending_r <= 1'b0;
      model_taken_r   <= 1'b0;
    end else begin
      seen_r          <= frame_pending ? seen_r | i_frame_taken : '0;
      pending_r       <= frame_pending;
      all_taken_r     <= frame_pending && &(seen_r | i_frame_taken);
      model_pending_r <= model_pending;
      model_taken_r   <= i_model_taken;
    end
    frame_cfg_r <= frame_cfg;
    model_cfg_r <= model_cfg;
  end

  // the frame group shadow holds while its commit is pending
  frame_cfg_held :
  assert property (@(posedge i_clk) !(i_rst_n && pending_r && frame_pending &&
      frame_cfg != frame_cfg_r));

  model_cfg_held :
  assert property (@(posedge i_clk) !(i_rst_n && model_pending_r && model_pending &&
      model_cfg != model_cfg_r));

  // no coefficient write reaches the shadow bank while pending
  coef_held :
  assert property (@(posedge i_clk) !(i_rst_n && coef_wr_valid && frame_pending));

  // pending clears only after every owner has taken the group, and then at once
  pending_until_all_taken :
  assert property (@(posedge i_clk) !(i_rst_n && pending_r && !frame_pending && !all_taken_r));

  pending_clears_when_taken :
  assert property (@(posedge i_clk) !(i_rst_n && all_taken_r && frame_pending));

  // the model group stays pending until the model has taken it, and then clears
  model_pending_until_taken :
  assert property (@(posedge i_clk) !(i_rst_n && model_pending_r && !model_pending &&
      !model_taken_r));

  model_pending_clears_when_taken :
  assert property (@(posedge i_clk) !(i_rst_n && model_pending_r && model_taken_r &&
      model_pending));

  // a shadow or coefficient write while pending is refused
  frame_write_refused :
  assert property (@(posedge i_clk) !(i_rst_n && response && frame_target &&
      (pending_r || frame_pending) && bresp != RESP_SLVERR));

  model_write_refused :
  assert property (@(posedge i_clk) !(i_rst_n && response && model_target &&
      (model_pending_r || model_pending) && bresp != RESP_SLVERR));

  // a commit of a pending group is refused, an accepted commit reads pending in its response
  frame_commit_refused :
  assert property (@(posedge i_clk) !(i_rst_n && response && frame_commit_write && pending_r &&
      bresp != RESP_SLVERR));

  model_commit_refused :
  assert property (@(posedge i_clk) !(i_rst_n && response && model_commit_write && model_pending_r &&
      bresp != RESP_SLVERR));

  // a refused commit changes neither pending bit
  refused_commit_no_change :
  assert property (@(posedge i_clk) !(i_rst_n && response && wr_addr_r == REG_COMMIT &&
      bresp == RESP_SLVERR && ((frame_pending && !pending_r) || (model_pending && !model_pending_r))));

  frame_commit_pending :
  assert property (@(posedge i_clk) !(i_rst_n && response && frame_commit_write &&
      bresp != RESP_SLVERR && !frame_pending));

  // one write at a time, so a response belongs to the last write address
  one_write :
  assert property (@(posedge i_clk) !(i_rst_n && aw_fire && wr_open_r));

  response_has_address :
  assert property (@(posedge i_clk) !(i_rst_n && bvalid && !wr_open_r));

  // internal state that the port view rests on
  seen_matches_state :
  assert property (@(posedge i_clk) !(i_rst_n && frame_pending && seen_r != u_dut.taken_seen_r));

  open_matches_state :
  assert property (@(posedge i_clk) !(i_rst_n && (wr_open_r != u_dut.u_axil.aw_full_r ||
      (wr_open_r && wr_addr_r != u_dut.u_axil.aw_addr_r))));

  logic [1:0] write_stages;

  assign write_stages = 2'(u_dut.u_axil.wr_start_r) + 2'(u_dut.u_decode.o_wr_exec) + 2'(bvalid);

  write_stage_one :
  assert property (@(posedge i_clk) !(i_rst_n && write_stages != 2'(u_dut.u_axil.wr_busy_r)));

  write_busy_full :
  assert property (@(posedge i_clk) !(i_rst_n && u_dut.u_axil.wr_busy_r &&
      !(u_dut.u_axil.aw_full_r && u_dut.u_axil.w_full_r)));

  data_matches_state :
  assert property (@(posedge i_clk) !(i_rst_n && u_dut.u_axil.w_full_r &&
      wr_data_r != u_dut.u_axil.w_data_r));

  // reachability of the cases above
  cover_frame_write_refused :
  cover property (@(posedge i_clk) i_rst_n && response && frame_target && pending_r &&
      bresp == RESP_SLVERR);

  cover_commit_done :
  cover property (@(posedge i_clk) i_rst_n && pending_r && !frame_pending);

  cover_model_commit_done :
  cover property (@(posedge i_clk) i_rst_n && model_pending_r && !model_pending);

  cover_model_write_refused :
  cover property (@(posedge i_clk) i_rst_n && response && model_target && model_pending_r &&
      bresp == RESP_SLVERR);

  cover_shadow_changed :
  cover property (@(posedge i_clk) i_rst_n && response && frame_target && frame_cfg != frame_cfg_r);

endmodule

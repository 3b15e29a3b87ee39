module fw_ddg
  import fw_pkg::*;
  import fw_reg_pkg::*;
#(
  parameter int VARIANT = VARIANT_CLINICAL,
  localparam int LANES = lanes_of(VARIANT),
  localparam int STREAM_W = WORD_W * LANES,
  localparam int STREAM_KEEP_W = KEEP_W * LANES
) (
  input  logic                     i_clk,
  input  logic                     i_rst_n,

  // list-mode input
  input  logic [STREAM_W-1:0]      i_s_axis_tdata,
  input  logic [STREAM_KEEP_W-1:0] i_s_axis_tkeep,
  input  logic                     i_s_axis_tlast,
  input  logic                     i_s_axis_tvalid,
  output logic                     o_s_axis_tready,

  // list-mode output
  output logic [STREAM_W-1:0]      o_m_axis_tdata,
  output logic [STREAM_KEEP_W-1:0] o_m_axis_tkeep,
  output logic                     o_m_axis_tlast,
  output logic                     o_m_axis_tvalid,
  input  logic                     i_m_axis_tready,

  // registers
  input  logic [ADDR_W-1:0]        i_s_axil_awaddr,
  input  logic [2:0]               i_s_axil_awprot,
  input  logic                     i_s_axil_awvalid,
  output logic                     o_s_axil_awready,
  input  logic [DATA_W-1:0]        i_s_axil_wdata,
  input  logic [DATA_W/8-1:0]      i_s_axil_wstrb,
  input  logic                     i_s_axil_wvalid,
  output logic                     o_s_axil_wready,
  output logic [1:0]               o_s_axil_bresp,
  output logic                     o_s_axil_bvalid,
  input  logic                     i_s_axil_bready,
  input  logic [ADDR_W-1:0]        i_s_axil_araddr,
  input  logic [2:0]               i_s_axil_arprot,
  input  logic                     i_s_axil_arvalid,
  output logic                     o_s_axil_arready,
  output logic [DATA_W-1:0]        o_s_axil_rdata,
  output logic [1:0]               o_s_axil_rresp,
  output logic                     o_s_axil_rvalid,
  input  logic                     i_s_axil_rready,

  // motion trace write master
  output logic [63:0]              o_m_axi_awaddr,
  output logic [7:0]               o_m_axi_awlen,
  output logic [2:0]               o_m_axi_awsize,
  output logic [1:0]               o_m_axi_awburst,
  output logic [3:0]               o_m_axi_awcache,
  output logic [2:0]               o_m_axi_awprot,
  output logic                     o_m_axi_awvalid,
  input  logic                     i_m_axi_awready,
  output logic [63:0]              o_m_axi_wdata,
  output logic [7:0]               o_m_axi_wstrb,
  output logic                     o_m_axi_wlast,
  output logic                     o_m_axi_wvalid,
  input  logic                     i_m_axi_wready,
  input  logic [1:0]               i_m_axi_bresp,
  input  logic                     i_m_axi_bvalid,
  output logic                     o_m_axi_bready,

  output logic                     o_irq
);

  localparam int COD_RES_SLOTS = 8;
  localparam int SOLVE_RES_SLOTS = 4;

  // register block outputs
  logic                          enable;
  frame_cfg_t                    frame_cfg;
  logic                          frame_pending;
  logic [FRAME_OWNERS-1:0]       frame_taken;
  logic                          model_taken;
  logic [RING_W:0]               ring_count;
  logic [XTAL_W:0]               xtal_count;

  model_cfg_t                    model_cfg;
  logic                          model_pending;
  logic                          ring_wr_valid;
  logic [RING_W-1:0]             ring_wr_addr;
  logic [COORD_W-1:0]            ring_wr_data;
  logic                          coef_wr_valid;
  logic [COEF_ADDR_W-1:0]        coef_wr_addr;
  logic [COEF_W-1:0]             coef_wr_data;

  logic                          xtal_wr_valid;
  logic [XTAL_W-1:0]             xtal_wr_addr;
  logic [DATA_W-1:0]             xtal_wr_data;
  logic                          host_push_valid;
  logic                          host_push_taken;
  logic [CTX_W-1:0]              host_push_ctx;
  logic [SAMPLE_W-1:0]           host_y;
  logic [SAMPLE_W-1:0]           host_u;
  logic                          model_rd_valid;
  logic [fw_csr_pkg::MODEL_WINDOW_W-1:0] model_rd_addr;
  logic                          model_rd_done;
  logic [31:0]                   model_rd_data;

  // pass-through path
  logic                          beat_valid;
  stream_lane_t [LANES-1:0]      beat_lanes;
  logic                          beat_last;
  logic                          beat_restart;
  logic                          beat_ready;

  // frame path
  logic                          ingress_valid;
  ingress_lane_t [LANES-1:0]     ingress_lanes;
  logic                          geom_valid;
  geom_lane_t [LANES-1:0]        geom_lanes;
  logic                          bank_credit;
  logic                          cod_req_valid;
  cod_req_t                      cod_req;
  logic                          cod_req_ready;
  logic                          cod_res_valid;
  cod_res_t                      cod_res;
  cod_side_t                     cod_side;
  logic                          cod_res_credit;
  logic                          frame_sample_valid;
  frame_sample_t                 frame_sample;
  logic                          frame_sample_ready;
  logic                          pred_frame_valid;
  frame_sample_t                 pred_frame;
  logic                          pred_frame_ready;
  pred_fields_t                  frame_pred;

  logic                          frame_result_valid;
  frame_result_t                 frame_result;
  logic                          zone_sample_valid;
  zone_sample_t                  zone_sample;
  logic                          zone_slice_valid;
  zone_sample_t                  zone_slice;
  logic                          zone_slice_ready;
  logic                          marker_valid;
  marker_req_t                   marker;
  logic                          marker_ready;

  // solve ratios and rate bin
  logic                          solve_valid;
  div_req_t                      solve_req;
  logic                          solve_ready;
  logic                          solve_res_valid;
  div_res_t                      solve_res;
  logic                          solve_res_credit;
  logic                          rate_valid;
  logic [RATE_BIN_W-1:0]         rate_bin;

  // model array to prediction
  logic                          mframe_valid;
  model_frame_t                  mframe;
  logic                          mframe_ready;
  logic          [           1:0] pred_half_busy;
  logic [QR_SLOTS-1:0][zones_of(VARIANT)-1:0] theta_record;
  logic          [PRED_LANES-1:0] operand_valid;
  pred_operand_t [PRED_LANES-1:0] operand;
  logic                          pair_valid;
  solve_pair_t                   pair;
  logic                          theta_load_valid;
  theta_ret_t                    theta_load;
  logic                          pair_ready;
  logic                          theta_valid;
  theta_ret_t                    theta;
  logic                          theta_ready;
  logic                          pivot_valid;
  logic [CTX_W-1:0]              pivot_ctx;
  logic                          array_rd_valid;
  logic [31:0]                   array_rd_data;
  logic                          theta_rd_valid;
  logic [31:0]                   theta_rd_data;
  logic                          zone_sample_ready;

  // status and counter increments
  ingress_stats_t                ingress_stats;
  logic [TIME_W-1:0]             last_time;
  logic [FRAME_W-1:0]            open_frame;
  logic [MAX_ZONES-1:0]          open_enable_r;
  logic                          scanning;

  // closed frames for the trace writer
  logic         [LANES-1:0]      close_valid;
  frame_close_t [LANES-1:0]      close;

  // trace writer registers
  logic                          trace_enable;
  logic [TRACE_ADDR_W-1:0]       trace_base;
  logic [fw_csr_pkg::POINTER_W-1:0] trace_slots;
  logic [fw_csr_pkg::POINTER_W-1:0] trace_tail;
  logic                          trace_restart;
  logic [fw_csr_pkg::POINTER_W-1:0] trace_head;
  logic                          trace_overflow;
  logic                          trace_drop;
  logic                          trace_error;
  logic                          low_zone;
  logic                          frame_reject;
  logic                          marker_sent;
  gate_stats_t                   gate_stats;
  logic [GATE_W-1:0]             inline_gate;

  // automatic polarity status from conditioning
  logic [MAX_ZONES-1:0]          pol_effective;
  logic                          pol_event_valid;
  logic [ZONE_W-1:0]             pol_event_zone;
  logic                          pol_event_flip;

  fw_csr #(
    .VARIANT(VARIANT)
  ) u_csr (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_awaddr         (i_s_axil_awaddr),
    .i_awprot         (i_s_axil_awprot),
    .i_awvalid        (i_s_axil_awvalid),
    .o_awready        (o_s_axil_awready),
    .i_wdata          (i_s_axil_wdata),
    .i_wstrb          (i_s_axil_wstrb),
    .i_wvalid         (i_s_axil_wvalid),
    .o_wready         (o_s_axil_wready),
    .o_bresp          (o_s_axil_bresp),
    .o_bvalid         (o_s_axil_bvalid),
    .i_bready         (i_s_axil_bready),
    .i_araddr         (i_s_axil_araddr),
    .i_arprot         (i_s_axil_arprot),
    .i_arvalid        (i_s_axil_arvalid),
    .o_arready        (o_s_axil_arready),
    .o_rdata          (o_s_axil_rdata),
    .o_rresp          (o_s_axil_rresp),
    .o_rvalid         (o_s_axil_rvalid),
    .i_rready         (i_s_axil_rready),
    .o_enable         (enable),
    .o_frame_cfg      (frame_cfg),
    .o_frame_pending  (frame_pending),
    .i_frame_taken    (frame_taken),
    .o_model_cfg      (model_cfg),
    .o_model_pending  (model_pending),
    .o_ring_count     (ring_count),
    .o_xtal_count     (xtal_count),
    .i_model_taken    (model_taken),
    .o_host_push_valid(host_push_valid),
    .o_host_push_ctx  (host_push_ctx),
    .o_host_y         (host_y),
    .o_host_u         (host_u),
    .i_host_push_taken(host_push_taken),
    .o_model_rd_valid (model_rd_valid),
    .o_model_rd_addr  (model_rd_addr),
    .i_model_rd_done  (model_rd_done),
    .i_model_rd_data  (model_rd_data),
    .i_pivot_valid    (pivot_valid),
    .i_pivot_ctx      (pivot_ctx),
    .o_trace_enable   (trace_enable),
    .o_trace_base     (trace_base),
    .o_trace_slots    (trace_slots),
    .o_trace_tail     (trace_tail),
    .o_trace_restart  (trace_restart),
    .i_trace_head     (trace_head),
    .i_trace_ovf      (trace_overflow),
    .i_trace_drop     (3'(trace_drop)),
    .i_trace_error    (trace_error),
    .o_ring_wr_valid  (ring_wr_valid),
    .o_ring_wr_addr   (ring_wr_addr),
    .o_ring_wr_data   (ring_wr_data),
    .o_coef_wr_valid  (coef_wr_valid),
    .o_coef_wr_addr   (coef_wr_addr),
    .o_coef_wr_data   (coef_wr_data),
    .o_xtal_wr_valid  (xtal_wr_valid),
    .o_xtal_wr_addr   (xtal_wr_addr),
    .o_xtal_wr_data   (xtal_wr_data),
    .i_ingress_stats  (ingress_stats),
    .i_last_time      (last_time),
    .i_open_frame     (open_frame),
    .i_scanning       (scanning),
    .i_low_zone       (low_zone),
    .i_frame_reject   (frame_reject),
    .i_marker_sent    (marker_sent),
    .i_gate_stats     (gate_stats),
    .i_inline_gate    (inline_gate),
    .i_pol_effective  (pol_effective),
    .i_pol_event_valid(pol_event_valid),
    .i_pol_event_zone (pol_event_zone),
    .i_pol_event_flip (pol_event_flip),
    .o_irq            (o_irq)
  );

  fw_ingress #(
    .VARIANT(VARIANT)
  ) u_ingress (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_s_tdata        (i_s_axis_tdata),
    .i_s_tkeep        (i_s_axis_tkeep),
    .i_s_tlast        (i_s_axis_tlast),
    .i_s_tvalid       (i_s_axis_tvalid),
    .o_s_tready       (o_s_axis_tready),
    .o_beat_valid     (beat_valid),
    .o_beat_lanes     (beat_lanes),
    .o_beat_last      (beat_last),
    .o_beat_restart   (beat_restart),
    .i_beat_ready     (beat_ready),
    .o_geom_valid     (ingress_valid),
    .o_geom_lanes     (ingress_lanes),
    .i_bank_credit    (bank_credit),
    .i_marker_sent    (marker_sent),
    .i_enable         (enable),
    .i_frame_cfg      (frame_cfg),
    .i_frame_pending  (frame_pending),
    .o_frame_taken    (frame_taken[OWNER_INGRESS]),
    .i_ring_count     (ring_count),
    .i_xtal_count     (xtal_count),
    .o_stats          (ingress_stats),
    .o_last_time      (last_time),
    .o_open_frame     (open_frame),
    .o_scanning       (scanning),
    .o_close_valid    (close_valid),
    .o_close          (close)
  );

  fw_geom #(
    .VARIANT(VARIANT)
  ) u_geom (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_valid          (ingress_valid),
    .i_lanes          (ingress_lanes),
    .o_valid          (geom_valid),
    .o_lanes          (geom_lanes),
    .i_frame_cfg      (frame_cfg),
    .o_frame_taken    (frame_taken[OWNER_GEOM]),
    .i_ring_wr_valid  (ring_wr_valid),
    .i_ring_wr_addr   (ring_wr_addr),
    .i_ring_wr_data   (ring_wr_data),
    .i_xtal_wr_valid  (xtal_wr_valid),
    .i_xtal_wr_addr   (xtal_wr_addr),
    .i_xtal_wr_data   (xtal_wr_data)
  );

  fw_codacc #(
    .VARIANT(VARIANT)
  ) u_codacc (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_valid          (geom_valid),
    .i_lanes          (geom_lanes),
    .o_bank_credit    (bank_credit),
    .o_req_valid      (cod_req_valid),
    .o_req            (cod_req),
    .i_req_ready      (cod_req_ready)
  );

  fw_div #(
    .VARIANT          (VARIANT),
    .COD_RES_SLOTS    (COD_RES_SLOTS),
    .SOLVE_RES_SLOTS  (SOLVE_RES_SLOTS)
  ) u_div (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_cod_valid        (cod_req_valid),
    .i_cod              (cod_req),
    .o_cod_ready        (cod_req_ready),
    .o_cod_res_valid    (cod_res_valid),
    .o_cod_res          (cod_res),
    .o_cod_side         (cod_side),
    .i_cod_res_credit   (cod_res_credit),
    .i_solve_valid      (solve_valid),
    .i_solve            (solve_req),
    .o_solve_ready      (solve_ready),
    .o_solve_res_valid  (solve_res_valid),
    .o_solve_res        (solve_res),
    .i_solve_res_credit (solve_res_credit),
    .i_frame_cfg        (frame_cfg),
    .o_frame_taken      (frame_taken[OWNER_DIV]),
    .o_low_zone         (low_zone)
  );

  fw_cond #(
    .VARIANT(VARIANT),
    .RES_SLOTS(COD_RES_SLOTS)
  ) u_cond (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_res_valid      (cod_res_valid),
    .i_res            (cod_res),
    .i_side           (cod_side),
    .o_res_credit     (cod_res_credit),
    .o_frame_valid    (frame_sample_valid),
    .o_frame          (frame_sample),
    .i_frame_ready    (frame_sample_ready),
    .o_zone_valid     (zone_sample_valid),
    .o_zone           (zone_sample),
    .i_zone_ready     (zone_sample_ready),
    .i_rate_valid     (rate_valid),
    .i_rate_bin       (rate_bin),
    .i_frame_cfg      (frame_cfg),
    .o_frame_taken    (frame_taken[OWNER_COND]),
    .i_coef_wr_valid  (coef_wr_valid),
    .i_coef_wr_addr   (coef_wr_addr),
    .i_coef_wr_data   (coef_wr_data),
    .o_pol_effective  (pol_effective),
    .o_pol_event_valid(pol_event_valid),
    .o_pol_event_zone (pol_event_zone),
    .o_pol_event_flip (pol_event_flip)
  );

  // The zone samples reach the array through a register slice. The conditioning FIFO head and
  // the array's feeder and tap fetch behind it do not fit in one period together.
  fw_reg_slice #(
    .WIDTH($bits(zone_sample_t))
  ) u_zone_slice (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(zone_sample_valid),
    .i_data (zone_sample),
    .o_ready(zone_sample_ready),
    .o_valid(zone_slice_valid),
    .o_data (zone_slice),
    .i_ready(zone_slice_ready)
  );

  fw_pred #(
    .VARIANT(VARIANT)
  ) u_pred (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_frame_valid      (frame_sample_valid),
    .i_frame            (frame_sample),
    .o_frame_ready      (frame_sample_ready),
    .o_rate_valid       (rate_valid),
    .o_rate_bin         (rate_bin),
    .o_frame_valid      (pred_frame_valid),
    .o_frame            (pred_frame),
    .o_pred             (frame_pred),
    .i_frame_ready      (pred_frame_ready),
    .i_mframe_valid     (mframe_valid),
    .i_mframe           (mframe),
    .o_mframe_ready     (mframe_ready),
    .o_half_busy        (pred_half_busy),
    .i_record           (theta_record),
    .i_operand_valid    (operand_valid),
    .i_operand          (operand),
    .i_pair_valid       (pair_valid),
    .i_pair             (pair),
    .o_pair_ready       (pair_ready),
    .o_theta_valid      (theta_valid),
    .o_theta            (theta),
    .i_theta_ready      (theta_ready),
    .i_theta_load_valid (theta_load_valid),
    .i_theta_load       (theta_load),
    .o_div_valid        (solve_valid),
    .o_div              (solve_req),
    .i_div_ready        (solve_ready),
    .i_div_res_valid    (solve_res_valid),
    .i_div_res          (solve_res),
    .o_div_res_credit   (solve_res_credit),
    .i_frame_cfg        (frame_cfg),
    .o_frame_taken      (frame_taken[OWNER_PRED]),
    .o_pivot_valid      (pivot_valid),
    .o_pivot_ctx        (pivot_ctx),
    .i_host_rd_valid    (model_rd_valid),
    .i_host_rd_addr     (MODEL_ADDR_W'(model_rd_addr)),
    .o_host_rd_valid    (theta_rd_valid),
    .o_host_rd_data     (theta_rd_data)
  );

  fw_gate u_gate (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_frame_valid    (pred_frame_valid),
    .i_frame          (pred_frame),
    .i_pred           (frame_pred),
    .o_frame_ready    (pred_frame_ready),
    .o_marker_valid   (marker_valid),
    .o_marker         (marker),
    .i_marker_ready   (marker_ready),
    .o_result_valid   (frame_result_valid),
    .o_result         (frame_result),
    .i_frame_cfg      (frame_cfg),
    .o_frame_taken    (frame_taken[OWNER_GATE]),
    .o_reject         (frame_reject)
  );

  fw_tag #(
    .VARIANT(VARIANT)
  ) u_tag (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_beat_valid     (beat_valid),
    .i_beat_lanes     (beat_lanes),
    .i_beat_last      (beat_last),
    .i_beat_restart   (beat_restart),
    .o_beat_ready     (beat_ready),
    .i_marker_valid   (marker_valid),
    .i_marker         (marker),
    .o_marker_ready   (marker_ready),
    .o_m_tdata        (o_m_axis_tdata),
    .o_m_tkeep        (o_m_axis_tkeep),
    .o_m_tlast        (o_m_axis_tlast),
    .o_m_tvalid       (o_m_axis_tvalid),
    .i_m_tready       (i_m_axis_tready),
    .o_gate_stats     (gate_stats),
    .o_marker_sent    (marker_sent),
    .o_inline_gate    (inline_gate)
  );

  // zone enables of the open frame, because the frame group outputs follow the shadow writes
  // before the commit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_enable_r <= '0;
    end else if (frame_taken[OWNER_INGRESS]) begin
      open_enable_r <= frame_cfg.zone_enable;
    end
  end

  fw_qrarr #(
    .VARIANT(VARIANT)
  ) u_qrarr (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_zone_valid       (zone_slice_valid),
    .i_zone             (zone_slice),
    .o_zone_ready       (zone_slice_ready),
    .i_host_push_valid  (host_push_valid),
    .i_host_push_ctx    (host_push_ctx),
    .i_host_y           (host_y),
    .i_host_u           (host_u),
    .o_host_taken       (host_push_taken),
    .i_model_cfg        (model_cfg),
    .i_model_pending    (model_pending),
    .o_model_taken      (model_taken),
    .i_scanning         (scanning),
    .i_open_frame       (open_frame),
    .i_zone_enable      (open_enable_r),
    .i_frame_enable     (frame_cfg.zone_enable),
    .o_pair_valid       (pair_valid),
    .o_pair             (pair),
    .i_pair_ready       (pair_ready),
    .i_theta_valid      (theta_valid),
    .i_theta            (theta),
    .o_theta_ready      (theta_ready),
    .o_theta_load_valid (theta_load_valid),
    .o_theta_load       (theta_load),
    .o_operand_valid    (operand_valid),
    .o_operand          (operand),
    .o_mframe_valid     (mframe_valid),
    .o_mframe           (mframe),
    .i_mframe_ready     (mframe_ready),
    .i_pred_half_busy   (pred_half_busy),
    .o_record           (theta_record),
    .i_model_rd_valid   (model_rd_valid),
    .i_model_rd_addr    (MODEL_ADDR_W'(model_rd_addr)),
    .o_model_rd_valid   (array_rd_valid),
    .o_model_rd_data    (array_rd_data)
  );

  // model window reads, theta offsets answered by the prediction unit
  assign model_rd_done = array_rd_valid || theta_rd_valid;
  assign model_rd_data = theta_rd_valid ? theta_rd_data : array_rd_data;

  fw_trace #(
    .VARIANT(VARIANT)
  ) u_trace (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_close_valid    (close_valid),
    .i_close          (close),
    .i_cod_valid      (cod_res_valid),
    .i_cod_res        (cod_res),
    .i_cod_side       (cod_side),
    .i_result_valid   (frame_result_valid),
    .i_result         (frame_result),
    .i_trace_enable   (trace_enable),
    .i_trace_base     (trace_base),
    .i_trace_slots    (trace_slots),
    .i_trace_tail     (trace_tail),
    .i_trace_restart  (trace_restart),
    .o_trace_head     (trace_head),
    .o_trace_overflow (trace_overflow),
    .o_trace_drop     (trace_drop),
    .o_trace_error    (trace_error),
    .o_awaddr         (o_m_axi_awaddr),
    .o_awlen          (o_m_axi_awlen),
    .o_awsize         (o_m_axi_awsize),
    .o_awburst        (o_m_axi_awburst),
    .o_awcache        (o_m_axi_awcache),
    .o_awprot         (o_m_axi_awprot),
    .o_awvalid        (o_m_axi_awvalid),
    .i_awready        (i_m_axi_awready),
    .o_wdata          (o_m_axi_wdata),
    .o_wstrb          (o_m_axi_wstrb),
    .o_wlast          (o_m_axi_wlast),
    .o_wvalid         (o_m_axi_wvalid),
    .i_wready         (i_m_axi_wready),
    .i_bresp          (i_m_axi_bresp),
    .i_bvalid         (i_m_axi_bvalid),
    .o_bready         (o_m_axi_bready)
  );

endmodule

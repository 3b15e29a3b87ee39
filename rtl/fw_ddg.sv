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
  // write master responses have no consumer until the trace writer is built
  `pragma diagnostic push
  `pragma diagnostic ignore="-Wunused-port"
  input  logic                     i_m_axi_awready,
  output logic [63:0]              o_m_axi_wdata,
  output logic [7:0]               o_m_axi_wstrb,
  output logic                     o_m_axi_wlast,
  output logic                     o_m_axi_wvalid,
  input  logic                     i_m_axi_wready,
  input  logic [1:0]               i_m_axi_bresp,
  input  logic                     i_m_axi_bvalid,
  `pragma diagnostic pop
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
  logic                          cod_res_credit;
  logic                          frame_sample_valid;
  frame_sample_t                 frame_sample;
  logic                          frame_sample_ready;
  logic                          zone_sample_valid;
  zone_sample_t                  zone_sample;
  logic                          zone_sample_ready;
  logic                          marker_valid;
  marker_req_t                   marker;
  logic                          marker_ready;

  // breathing model
  logic                          solve_valid;
  div_req_t                      solve_req;
  logic                          solve_ready;
  logic                          solve_res_valid;
  div_res_t                      solve_res;
  logic                          solve_res_credit;
  logic                          pair_valid;
  solve_pair_t                   pair;
  logic                          pair_ready;
  logic                          theta_valid;
  theta_ret_t                    theta;
  logic                          theta_ready;
  logic                          theta_load_valid;
  theta_ret_t                    theta_load;
  // prediction operands, model frames, pivot events and the theta read port have no
  // consumer until the prediction unit is built
  `pragma diagnostic push
  `pragma diagnostic ignore="-Wunused-but-set-variable"
  logic                          operand_valid;
  pred_operand_t                 operand;
  logic                          mframe_valid;
  model_frame_t                  mframe;
  logic                          model_taken;
  logic                          host_taken;
  logic                          pivot_valid;
  logic [CTX_W-1:0]              pivot_ctx;
  logic [MAX_ORDER-1:0][THETA_W-1:0] theta_rd;
  logic                          model_rd_valid;
  logic [31:0]                   model_rd_data;
  logic                          theta_rd_valid;
  logic [31:0]                   theta_rd_data;
  `pragma diagnostic pop
  logic [3:0]                    rate_bin;

  // status and counter increments
  ingress_stats_t                ingress_stats;
  logic [TIME_W-1:0]             last_time;
  logic [FRAME_W-1:0]            open_frame;
  logic                          scanning;
  logic                          low_zone;
  logic                          frame_reject;
  logic                          marker_sent;
  gate_stats_t                   gate_stats;
  logic [GATE_W-1:0]             inline_gate;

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
    .o_ring_wr_valid  (ring_wr_valid),
    .o_ring_wr_addr   (ring_wr_addr),
    .o_ring_wr_data   (ring_wr_data),
    .o_coef_wr_valid  (coef_wr_valid),
    .o_coef_wr_addr   (coef_wr_addr),
    .o_coef_wr_data   (coef_wr_data),
    .i_ingress_stats  (ingress_stats),
    .i_last_time      (last_time),
    .i_open_frame     (open_frame),
    .i_scanning       (scanning),
    .i_low_zone       (low_zone),
    .i_frame_reject   (frame_reject),
    .i_marker_sent    (marker_sent),
    .i_gate_stats     (gate_stats),
    .i_inline_gate    (inline_gate),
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
    .i_enable         (enable),
    .i_frame_cfg      (frame_cfg),
    .i_frame_pending  (frame_pending),
    .o_frame_taken    (frame_taken[OWNER_INGRESS]),
    .i_ring_count     (ring_count),
    .i_xtal_count     (xtal_count),
    .o_stats          (ingress_stats),
    .o_last_time      (last_time),
    .o_open_frame     (open_frame),
    .o_scanning       (scanning)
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
    .i_ring_wr_data   (ring_wr_data)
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
    .o_res_credit     (cod_res_credit),
    .o_frame_valid    (frame_sample_valid),
    .o_frame          (frame_sample),
    .i_frame_ready    (frame_sample_ready),
    .o_zone_valid     (zone_sample_valid),
    .o_zone           (zone_sample),
    .i_zone_ready     (zone_sample_ready),
    .i_rate_bin       (rate_bin),
    .i_frame_cfg      (frame_cfg),
    .o_frame_taken    (frame_taken[OWNER_COND]),
    .i_coef_wr_valid  (coef_wr_valid),
    .i_coef_wr_addr   (coef_wr_addr),
    .i_coef_wr_data   (coef_wr_data)
  );

  fw_qrarr #(
    .VARIANT(VARIANT)
  ) u_qrarr (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_zone_valid       (zone_sample_valid),
    .i_zone             (zone_sample),
    .o_zone_ready       (zone_sample_ready),
    .i_host_push_valid  (1'b0),
    .i_host_push_ctx    ('0),
    .i_host_y           ('0),
    .i_host_u           ('0),
    .o_host_taken       (host_taken),
    .i_model_cfg        (model_cfg),
    .i_model_pending    (model_pending),
    .o_model_taken      (model_taken),
    .i_scanning         (scanning),
    .i_zone_enable      (frame_cfg.zone_enable),
    .i_fetch_skip       (frame_pending ? '0 : PRED_STEP_W'(MAX_HORIZON - 1) - frame_cfg.delay_comp),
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
    .i_mframe_ready     (1'b1),
    .i_model_rd_valid   (1'b0),
    .i_model_rd_addr    ('0),
    .o_model_rd_valid   (model_rd_valid),
    .o_model_rd_data    (model_rd_data)
  );

  // theta store and solve ratios, until the prediction unit takes them over
  fw_pred_solve #(
    .VARIANT(VARIANT)
  ) u_pred_solve (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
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
    .o_pivot_valid      (pivot_valid),
    .o_pivot_ctx        (pivot_ctx),
    .i_theta_rd_ctx     ('0),
    .o_theta_rd         (theta_rd),
    .i_host_rd_valid    (1'b0),
    .i_host_rd_addr     ('0),
    .o_host_rd_valid    (theta_rd_valid),
    .o_host_rd_data     (theta_rd_data)
  );

  fw_gate u_gate (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_frame_valid    (frame_sample_valid),
    .i_frame          (frame_sample),
    .o_frame_ready    (frame_sample_ready),
    .o_marker_valid   (marker_valid),
    .o_marker         (marker),
    .i_marker_ready   (marker_ready),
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

  // no rate estimate in this build
  assign rate_bin = '0;

  // trace write master held idle until the trace writer is built
  assign o_m_axi_awaddr = '0;
  assign o_m_axi_awlen = '0;
  assign o_m_axi_awsize = 3'd3;
  assign o_m_axi_awburst = 2'b01;
  assign o_m_axi_awcache = '0;
  assign o_m_axi_awprot = '0;
  assign o_m_axi_awvalid = 1'b0;
  assign o_m_axi_wdata = '0;
  assign o_m_axi_wstrb = '0;
  assign o_m_axi_wlast = 1'b0;
  assign o_m_axi_wvalid = 1'b0;
  assign o_m_axi_bready = 1'b0;

endmodule

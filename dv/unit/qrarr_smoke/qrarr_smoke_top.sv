module qrarr_smoke_top
  import fw_pkg::*;
  import fw_reg_pkg::*;
#(
    parameter int VARIANT = VARIANT_CLINICAL
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_zone_valid,
    input  zone_sample_t               i_zone,
    output logic                       o_zone_ready,
    input  logic                       i_host_push_valid,
    input  logic        [   CTX_W-1:0] i_host_push_ctx,
    input  logic signed [SAMPLE_W-1:0] i_host_y,
    input  logic signed [SAMPLE_W-1:0] i_host_u,
    output logic                       o_host_taken,
    input  model_cfg_t                 i_model_cfg,
    input  logic                       i_model_pending,
    output logic                       o_model_taken,
    input  logic                       i_scanning,
    input  logic [MAX_ZONES-1:0]       i_zone_enable,
    output logic [PRED_LANES-1:0]      o_operand_valid,
    output pred_operand_t [PRED_LANES-1:0] o_operand,
    output logic                       o_mframe_valid,
    output model_frame_t               o_mframe,
    input  logic                       i_mframe_ready,
    input  logic                       i_model_rd_valid,
    input  logic [MODEL_ADDR_W-1:0]    i_model_rd_addr,
    output logic                       o_model_rd_valid,
    output logic [31:0]                o_model_rd_data,
    input  logic [CTX_W-1:0]           i_theta_rd_ctx,
    output logic [MAX_ORDER*THETA_W-1:0] o_theta_rd,
    output logic                       o_pivot_valid,
    output logic [CTX_W-1:0]           o_pivot_ctx,
    output logic                       o_pair_valid,
    output logic                       o_theta_valid
);

  localparam int CTX_IDX_W = $clog2(zones_of(VARIANT));

  solve_pair_t pair;
  logic        pair_ready;
  theta_ret_t  theta;
  logic        theta_ready;
  logic        load_valid;
  theta_ret_t  load;
  logic        div_valid;
  div_req_t    div_req;
  logic        div_ready;
  logic        div_res_valid;
  div_res_t    div_res;
  logic        div_credit;
  logic        qr_rd_valid;
  logic [31:0] qr_rd_data;
  logic        th_rd_valid;
  logic [31:0] th_rd_data;
  frame_cfg_t  frame_cfg;
  logic [MAX_ORDER*THETA_W-1:0] theta_now[zones_of(VARIANT)];

  fw_qrarr #(
      .VARIANT(VARIANT)
  ) u_qrarr (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_zone_valid      (i_zone_valid),
      .i_zone            (i_zone),
      .o_zone_ready      (o_zone_ready),
      .i_host_push_valid (i_host_push_valid),
      .i_host_push_ctx   (i_host_push_ctx),
      .i_host_y          (i_host_y),
      .i_host_u          (i_host_u),
      .o_host_taken      (o_host_taken),
      .i_model_cfg       (i_model_cfg),
      .i_model_pending   (i_model_pending),
      .o_model_taken     (o_model_taken),
      .i_scanning        (i_scanning),
      .i_open_frame      ('0),
      .i_zone_enable     (i_zone_enable),
      .i_frame_enable    (i_zone_enable),
      .o_pair_valid      (o_pair_valid),
      .o_pair            (pair),
      .i_pair_ready      (pair_ready),
      .i_theta_valid     (o_theta_valid),
      .i_theta           (theta),
      .o_theta_ready     (theta_ready),
      .o_theta_load_valid(load_valid),
      .o_theta_load      (load),
      .o_operand_valid   (o_operand_valid),
      .o_operand         (o_operand),
      .o_mframe_valid    (o_mframe_valid),
      .o_mframe          (o_mframe),
      .i_mframe_ready    (i_mframe_ready),
      .i_pred_half_busy  (2'b00),
      .o_record          (),
      .i_model_rd_valid  (i_model_rd_valid),
      .i_model_rd_addr   (i_model_rd_addr),
      .o_model_rd_valid  (qr_rd_valid),
      .o_model_rd_data   (qr_rd_data)
  );

  fw_pred_solve #(
      .VARIANT(VARIANT)
  ) u_solve (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_pair_valid      (o_pair_valid),
      .i_pair            (pair),
      .o_pair_ready      (pair_ready),
      .o_theta_valid     (o_theta_valid),
      .o_theta           (theta),
      .i_theta_ready     (theta_ready),
      .i_theta_load_valid(load_valid),
      .i_theta_load      (load),
      .o_div_valid       (div_valid),
      .o_div             (div_req),
      .i_div_ready       (div_ready),
      .i_div_res_valid   (div_res_valid),
      .i_div_res         (div_res),
      .o_div_res_credit  (div_credit),
      .o_pivot_valid     (o_pivot_valid),
      .o_pivot_ctx       (o_pivot_ctx),
      .i_record          ('0),
      .i_snap            (1'b0),
      .i_snap_half       (1'b0),
      .i_snap_slot       ('0),
      .i_release         (1'b0),
      .i_release_half    (1'b0),
      .i_pred_rd_en      (1'b0),
      .i_pred_rd_half    (1'b0),
      .i_pred_rd_ctx     ('0),
      .o_pred_rd_data    (),
      .i_host_rd_valid   (i_model_rd_valid),
      .i_host_rd_addr    (i_model_rd_addr),
      .o_host_rd_valid   (th_rd_valid),
      .o_host_rd_data    (th_rd_data)
  );

  assign frame_cfg = '0;

  // current theta of every context, as loaded at a full reset and returned at a block end
  always_ff @(posedge i_clk) begin
    if (load_valid) begin
      theta_now[CTX_IDX_W'(load.ctx)] <= load.theta;
    end
    if (o_theta_valid && theta_ready) begin
      theta_now[CTX_IDX_W'(theta.ctx)] <= theta.theta;
    end
    o_theta_rd <= theta_now[i_theta_rd_ctx[CTX_IDX_W-1:0]];
  end

  fw_div u_div (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cod_valid       (1'b0),
      .i_cod             ('0),
      .o_cod_ready       (),
      .o_cod_res_valid   (),
      .o_cod_res         (),
      .i_cod_res_credit  (1'b0),
      .i_solve_valid     (div_valid),
      .i_solve           (div_req),
      .o_solve_ready     (div_ready),
      .o_solve_res_valid (div_res_valid),
      .o_solve_res       (div_res),
      .i_solve_res_credit(div_credit),
      .i_frame_cfg       (frame_cfg),
      .o_frame_taken     (),
      .o_low_zone        ()
  );

  assign o_model_rd_valid = qr_rd_valid || th_rd_valid;
  assign o_model_rd_data = qr_rd_valid ? qr_rd_data : th_rd_data;

endmodule

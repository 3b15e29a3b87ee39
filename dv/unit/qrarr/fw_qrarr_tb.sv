// flat ports around fw_qrarr, so the testbench never packs structs itself
module fw_qrarr_tb
  import fw_pkg::*;
  import fw_reg_pkg::*;
#(
    parameter int VARIANT = VARIANT_CLINICAL,
    parameter int PRED_HOLD = 320
) (
    input logic clk,
    input logic rst_n,

    input  logic                    zone_valid,
    input  logic [     FRAME_W-1:0] zone_frame,
    input  logic [      ZONE_W-1:0] zone_zone,
    input  logic                    zone_last,
    input  logic                    zone_epoch,
    input  logic                    zone_abort,
    input  logic                    zone_valid_sample,
    input  logic                    zone_restart,
    input  logic [    SAMPLE_W-1:0] zone_y,
    input  logic [    SAMPLE_W-1:0] zone_u,
    output logic                    zone_ready,

    input  logic                    host_push_valid,
    input  logic [       CTX_W-1:0] host_push_ctx,
    input  logic [    SAMPLE_W-1:0] host_y,
    input  logic [    SAMPLE_W-1:0] host_u,
    output logic                    host_taken,

    input  logic [             3:0] cfg_order,
    input  logic [            10:0] cfg_block_len,
    input  logic                    cfg_forget_en,
    input  logic [            15:0] cfg_forget,
    input  logic [            23:0] cfg_sigma0,
    input  logic [            31:0] cfg_pivot_floor,
    input  logic [   MAX_ZONES-1:0] cfg_host_sample,
    input  logic [   MAX_ZONES-1:0] cfg_ext_source,
    input  logic [ 8*MAX_ORDER-1:0] cfg_tap_lag,
    input  logic [   MAX_ORDER-1:0] cfg_tap_src_u,
    input  logic [   MAX_ORDER-1:0] cfg_tap_negate,
    input  logic [32*MAX_ORDER-1:0] cfg_theta0,
    input  logic                    model_pending,
    output logic                    model_taken,
    input  logic                    scanning,
    input  logic [   MAX_ZONES-1:0] zone_enable,

    output logic                    pair_valid,
    output logic [       CTX_W-1:0] pair_ctx,
    output logic [   TAP_IDX_W-1:0] pair_index,
    output logic                    pair_last,
    output logic [     ARRAY_W-1:0] pair_rhs,
    output logic [     ARRAY_W-1:0] pair_pivot,
    output logic [            31:0] pair_floor,
    input  logic                    pair_ready,

    input  logic                    theta_valid,
    input  logic [       CTX_W-1:0] theta_ctx,
    input  logic                    theta_kept,
    input  logic [32*MAX_ORDER-1:0] theta_values,
    output logic                    theta_ready,

    output logic                    theta_load_valid,
    output logic [       CTX_W-1:0] theta_load_ctx,
    output logic [32*MAX_ORDER-1:0] theta_load_values,

    // one field per operand lane, lane 0 in the low bits
    output logic [  PRED_LANES-1:0]                  operand_valid,
    output logic [  PRED_LANES-1:0][      CTX_W-1:0] operand_ctx,
    output logic [  PRED_LANES-1:0][  TAP_IDX_W-1:0] operand_tap,
    output logic [  PRED_LANES-1:0][PRED_STEP_W-1:0] operand_step,
    output logic [  PRED_LANES-1:0]                  operand_use_pred,
    output logic [  PRED_LANES-1:0][PRED_STEP_W-1:0] operand_src_step,
    output logic [  PRED_LANES-1:0]                  operand_negate,
    output logic [  PRED_LANES-1:0][     SAMPLE_W:0] operand_value,

    output logic                    mframe_valid,
    output logic                    mframe_half,
    output logic [     FRAME_W-1:0] mframe_frame,
    output logic                    mframe_abort,
    output logic [   MAX_ZONES-1:0] mframe_fresh,
    input  logic                    mframe_ready,

    input  logic                    rd_valid,
    input  logic [MODEL_ADDR_W-1:0] rd_addr,
    output logic                    rd_data_valid,
    output logic [            31:0] rd_data,

    // wait queue of the scheduler, observed only to confirm deep waits were reached
    output logic [             4:0] sched_wait_count,
    output logic                    sched_head_wrap,
    output logic                    sched_grant_push,
    output logic                    last_started
);

  zone_sample_t  zone;
  model_cfg_t    model_cfg;
  solve_pair_t   pair;
  theta_ret_t    theta;
  theta_ret_t    theta_load;
  pred_operand_t [PRED_LANES-1:0] operand;
  model_frame_t  mframe;
  logic [1:0]    half_busy;
  int            half_count[2];

  // zone item
  always_comb begin
    zone              = '0;
    zone.hdr.frame    = zone_frame;
    zone.hdr.zone     = zone_zone;
    zone.hdr.last     = zone_last;
    zone.hdr.epoch    = zone_epoch;
    zone.hdr.abort    = zone_abort;
    zone.valid_sample = zone_valid_sample;
    zone.restart      = zone_restart;
    zone.y            = zone_y;
    zone.u            = zone_u;
  end

  // model group
  always_comb begin
    model_cfg             = '0;
    model_cfg.order       = cfg_order;
    model_cfg.block_len   = cfg_block_len;
    model_cfg.forget_en   = cfg_forget_en;
    model_cfg.forget      = cfg_forget;
    model_cfg.sigma0      = cfg_sigma0;
    model_cfg.pivot_floor = cfg_pivot_floor;
    model_cfg.host_sample = cfg_host_sample;
    model_cfg.ext_source  = cfg_ext_source;
    for (int i = 0; i < MAX_ORDER; i++) begin
      model_cfg.taps[i].lag    = TAP_LAG_W'(cfg_tap_lag[8*i+:8]);
      model_cfg.taps[i].src_u  = cfg_tap_src_u[i];
      model_cfg.taps[i].negate = cfg_tap_negate[i];
      model_cfg.theta0[i]      = cfg_theta0[32*i+:32];
    end
  end

  // theta channel
  always_comb begin
    theta      = '0;
    theta.ctx  = theta_ctx;
    theta.kept = theta_kept;
    for (int i = 0; i < MAX_ORDER; i++) begin
      theta.theta[i] = theta_values[32*i+:32];
    end
  end

  fw_qrarr #(
      .VARIANT(VARIANT)
  ) dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_zone_valid      (zone_valid),
      .i_zone            (zone),
      .o_zone_ready      (zone_ready),
      .i_host_push_valid (host_push_valid),
      .i_host_push_ctx   (host_push_ctx),
      .i_host_y          (host_y),
      .i_host_u          (host_u),
      .o_host_taken      (host_taken),
      .i_model_cfg       (model_cfg),
      .i_model_pending   (model_pending),
      .o_model_taken     (model_taken),
      .i_scanning        (scanning),
      .i_open_frame      ('0),
      .i_zone_enable     (zone_enable),
      .i_frame_enable    (zone_enable),
      .o_pair_valid      (pair_valid),
      .o_pair            (pair),
      .i_pair_ready      (pair_ready),
      .i_theta_valid     (theta_valid),
      .i_theta           (theta),
      .o_theta_ready     (theta_ready),
      .o_theta_load_valid(theta_load_valid),
      .o_theta_load      (theta_load),
      .o_operand_valid   (operand_valid),
      .o_operand         (operand),
      .o_mframe_valid    (mframe_valid),
      .o_mframe          (mframe),
      .i_mframe_ready    (mframe_ready),
      .i_pred_half_busy  (half_busy),
      .o_record          (),
      .i_model_rd_valid  (rd_valid),
      .i_model_rd_addr   (rd_addr),
      .o_model_rd_valid  (rd_data_valid),
      .o_model_rd_data   (rd_data)
  );

  // the prediction holds the operand half of each frame it takes for PRED_HOLD cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_busy <= '0;
      half_count[0] <= 0;
      half_count[1] <= 0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (mframe_valid && mframe_ready && (mframe.half == 1'(h))) begin
          half_busy[h] <= 1'b1;
          half_count[h] <= PRED_HOLD;
        end else if (half_count[h] > 1) begin
          half_count[h] <= half_count[h] - 1;
        end else begin
          half_busy[h] <= 1'b0;
          half_count[h] <= 0;
        end
      end
    end
  end

  // outputs
  assign pair_ctx         = pair.ctx;
  assign pair_index       = pair.index;
  assign pair_last        = pair.last;
  assign pair_rhs         = pair.rhs;
  assign pair_pivot       = pair.pivot;
  assign pair_floor       = pair.floor;
  assign theta_load_ctx   = theta_load.ctx;
  assign mframe_half      = mframe.half;
  assign mframe_frame     = mframe.frame;
  assign mframe_abort     = mframe.abort;
  assign mframe_fresh     = mframe.fresh;

  assign sched_wait_count = 5'(dut.u_sched.wait_count_r);
  assign sched_head_wrap = dut.u_sched.grant_head
      && 32'(dut.u_sched.wait_head_r) == zones_of(VARIANT) - 1;
  assign sched_grant_push = dut.u_sched.grant_head && dut.u_sched.wait_push;

  // the item of the last zone leaves its park, the frame's last row starts
  assign last_started = dut.park_pop && (32'(dut.park_ctx) == zones_of(VARIANT) - 1);

  always_comb begin
    for (int i = 0; i < MAX_ORDER; i++) begin
      theta_load_values[32*i+:32] = theta_load.theta[i];
    end
  end

  always_comb begin
    for (int l = 0; l < PRED_LANES; l++) begin
      operand_ctx[l]      = operand[l].ctx;
      operand_tap[l]      = operand[l].tap;
      operand_step[l]     = operand[l].step;
      operand_use_pred[l] = operand[l].use_pred;
      operand_src_step[l] = operand[l].src_step;
      operand_negate[l]   = operand[l].negate;
      operand_value[l]    = operand[l].value;
    end
  end

endmodule

module fw_qrarr
  import fw_pkg::*;
  import fw_reg_pkg::*;
#(
    parameter int VARIANT = VARIANT_CLINICAL,
    localparam int ZONES = zones_of(VARIANT)
) (
    input logic i_clk,
    input logic i_rst_n,

    // zone samples from conditioning
    input  logic         i_zone_valid,
    input  zone_sample_t i_zone,
    output logic         o_zone_ready,

    // host sample port and external input
    input  logic                       i_host_push_valid,
    input  logic        [   CTX_W-1:0] i_host_push_ctx,
    input  logic signed [SAMPLE_W-1:0] i_host_y,
    input  logic signed [SAMPLE_W-1:0] i_host_u,
    output logic                       o_host_taken,

    // model group and scan state
    input  model_cfg_t           i_model_cfg,
    input  logic                 i_model_pending,
    output logic                 o_model_taken,
    input  logic                 i_scanning,
    input  logic [MAX_ZONES-1:0] i_zone_enable,

    // solve pairs and theta
    output logic        o_pair_valid,
    output solve_pair_t o_pair,
    input  logic        i_pair_ready,
    input  logic        i_theta_valid,
    input  theta_ret_t  i_theta,
    output logic        o_theta_ready,
    output logic        o_theta_load_valid,
    output theta_ret_t  o_theta_load,

    // prediction operands and frame completion
    output logic          o_operand_valid,
    output pred_operand_t o_operand,
    output logic          o_mframe_valid,
    output model_frame_t  o_mframe,
    input  logic          i_mframe_ready,

    // model window read
    input  logic                    i_model_rd_valid,
    input  logic [MODEL_ADDR_W-1:0] i_model_rd_addr,
    output logic                    o_model_rd_valid,
    output logic [            31:0] o_model_rd_data
);

endmodule

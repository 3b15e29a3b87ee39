module fw_trace
  import fw_pkg::*;
  import fw_trace_pkg::*;
#(
    parameter  int VARIANT = VARIANT_CLINICAL,
    localparam int LANES   = lanes_of(VARIANT)
) (
    input logic i_clk,
    input logic i_rst_n,

    // frame path
    input logic          [LANES-1:0] i_close_valid,
    input frame_close_t  [LANES-1:0] i_close,
    input logic                      i_cod_valid,
    input cod_res_t                  i_cod_res,
    input cod_side_t                 i_cod_side,
    input logic                      i_result_valid,
    input frame_result_t             i_result,

    // registers
    input  logic                    i_trace_enable,
    input  logic [TRACE_ADDR_W-1:0] i_trace_base,
    input  logic [  RING_PTR_W-1:0] i_trace_slots,
    input  logic [  RING_PTR_W-1:0] i_trace_tail,
    input  logic                    i_trace_restart,
    output logic [  RING_PTR_W-1:0] o_trace_head,
    output logic                    o_trace_overflow,
    output logic                    o_trace_drop,
    output logic                    o_trace_error,

    // write master
    output logic [  TRACE_ADDR_W-1:0] o_awaddr,
    output logic [               7:0] o_awlen,
    output logic [               2:0] o_awsize,
    output logic [               1:0] o_awburst,
    output logic [               3:0] o_awcache,
    output logic [               2:0] o_awprot,
    output logic                      o_awvalid,
    input  logic                      i_awready,
    output logic [  TRACE_DATA_W-1:0] o_wdata,
    output logic [TRACE_DATA_W/8-1:0] o_wstrb,
    output logic                      o_wlast,
    output logic                      o_wvalid,
    input  logic                      i_wready,
    input  logic [               1:0] i_bresp,
    input  logic                      i_bvalid,
    output logic                      o_bready
);

  logic                         rec_valid;
  logic      [  BUF_SLOT_W-1:0] rec_slot;
  logic                         rec_pop;
  logic                         rec_busy;
  logic                         release_head_valid;
  logic      [  BUF_SLOT_W-1:0] release_head_slot;
  logic                         release_sent_valid;
  logic      [  BUF_SLOT_W-1:0] release_sent_slot;
  logic                         rd_valid;
  rec_read_t                    rd;
  logic      [TRACE_DATA_W-1:0] rd_data;
  logic                         rec_overflow;
  logic                         ring_overflow;
  logic                         drop;
  logic                         error;
  logic                         overflow_r;
  logic                         drop_r;
  logic                         error_r;

  fw_trace_rec #(
      .VARIANT(VARIANT)
  ) u_rec (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_close_valid       (i_close_valid),
      .i_close             (i_close),
      .i_cod_valid         (i_cod_valid),
      .i_cod_res           (i_cod_res),
      .i_cod_side          (i_cod_side),
      .i_result_valid      (i_result_valid),
      .i_result            (i_result),
      .i_trace_enable      (i_trace_enable),
      .o_rec_valid         (rec_valid),
      .o_rec_slot          (rec_slot),
      .i_rec_pop           (rec_pop),
      .i_release_head_valid(release_head_valid),
      .i_release_head_slot (release_head_slot),
      .i_release_sent_valid(release_sent_valid),
      .i_release_sent_slot (release_sent_slot),
      .i_rd_valid          (rd_valid),
      .i_rd                (rd),
      .o_rd_data           (rd_data),
      .o_overflow          (rec_overflow),
      .o_busy              (rec_busy)
  );

  fw_trace_axi #(
      .VARIANT(VARIANT)
  ) u_axi (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_trace_enable      (i_trace_enable),
      .i_trace_base        (i_trace_base),
      .i_trace_slots       (i_trace_slots),
      .i_trace_tail        (i_trace_tail),
      .i_trace_restart     (i_trace_restart),
      .i_rec_valid         (rec_valid),
      .i_rec_slot          (rec_slot),
      .o_rec_pop           (rec_pop),
      .i_rec_busy          (rec_busy),
      .o_release_head_valid(release_head_valid),
      .o_release_head_slot (release_head_slot),
      .o_release_sent_valid(release_sent_valid),
      .o_release_sent_slot (release_sent_slot),
      .o_rd_valid          (rd_valid),
      .o_rd                (rd),
      .i_rd_data           (rd_data),
      .o_head              (o_trace_head),
      .o_overflow          (ring_overflow),
      .o_drop              (drop),
      .o_error             (error),
      .o_awaddr            (o_awaddr),
      .o_awlen             (o_awlen),
      .o_awsize            (o_awsize),
      .o_awburst           (o_awburst),
      .o_awcache           (o_awcache),
      .o_awprot            (o_awprot),
      .o_awvalid           (o_awvalid),
      .i_awready           (i_awready),
      .o_wdata             (o_wdata),
      .o_wstrb             (o_wstrb),
      .o_wlast             (o_wlast),
      .o_wvalid            (o_wvalid),
      .i_wready            (i_wready),
      .i_bresp             (i_bresp),
      .i_bvalid            (i_bvalid),
      .o_bready            (o_bready)
  );

  // event pulses to the registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overflow_r <= 1'b0;
      drop_r     <= 1'b0;
      error_r    <= 1'b0;
    end else begin
      overflow_r <= rec_overflow || ring_overflow;
      drop_r     <= drop;
      error_r    <= error;
    end
  end

  assign o_trace_overflow = overflow_r;
  assign o_trace_drop = drop_r;
  assign o_trace_error = error_r;

`ifndef SYNTHESIS
  // one overflow per cycle
  a_one_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rec_overflow && ring_overflow));

  // write master quiet in reset and in the first cycle after it
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_awvalid && !o_wvalid && !o_bready);
  a_reset_release_quiet :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> !o_awvalid && !o_wvalid && !o_bready);
`endif

endmodule

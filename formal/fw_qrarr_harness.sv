module fw_qrarr_harness
  import fw_pkg::*;
#(
    parameter  int CONTEXTS  = 2,
    parameter  int ORDER_MAX = 2,
    parameter  int LATENCY   = 2,
    localparam int CTX_IDX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1
) (
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input logic [CONTEXTS-1:0][QR_LEVEL_W-1:0]   i_order,
    input logic [CONTEXTS-1:0][BLOCK_CNT_W-1:0]  i_block_len,
    input logic                                  i_start_valid,
    input logic [CTX_IDX_W-1:0]                  i_start_ctx,
    input logic                                  i_start_reset,
    input logic                                  i_theta_go,
    input logic [CTX_IDX_W-1:0]                  i_theta_ctx
);

  localparam int SEQ_W = 12;

  logic [CONTEXTS-1:0][QR_LEVEL_W-1:0]  order_r;
  logic [CONTEXTS-1:0][BLOCK_CNT_W-1:0] block_len_r;
  logic [CONTEXTS-1:0]                  wait_theta;
  logic [CONTEXTS-1:0]                  busy;
  logic [CONTEXTS-1:0][BLOCK_CNT_W-1:0] count;
  logic                                 reset_issued;
  logic [CTX_IDX_W-1:0]                 reset_ctx;
  logic                                 quiet;
  qr_op_t                               vec_op;
  qr_op_t                               rot_a_op;
  qr_op_t                               rot_b_op;
  logic                                 start_valid;
  logic                                 theta_take;

  // pipelines and the pair consumer as fixed delays
  logic [LATENCY-1:0]                   ret_valid_r;
  logic [LATENCY-1:0][CTX_IDX_W-1:0]    ret_ctx_r;
  logic [1:0]                           pop_r;
  logic [CONTEXTS-1:0][SEQ_W-1:0]       job_cycles_r;
  logic [CONTEXTS-1:0]                  job_end;

  // reset in the first cycle, model sizes fixed from then on
  logic started = 1'b0;

  always_ff @(posedge i_clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!i_rst_n);
  end

  always_ff @(posedge i_clk) begin
    if (!started) begin
      order_r <= i_order;
      block_len_r <= i_block_len;
    end
  end

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      assume (i_order[c] >= QR_LEVEL_W'(1) && i_order[c] <= QR_LEVEL_W'(ORDER_MAX));
      assume (i_block_len[c] >= BLOCK_CNT_W'(1) && i_block_len[c] <= BLOCK_CNT_W'(4));
    end
  end

  // samples and full resets only reach an idle context, theta only a waiting one
  assign start_valid = i_start_valid && !busy[i_start_ctx];
  assign theta_take = i_theta_go && wait_theta[i_theta_ctx];

  fw_qr_sched #(
      .CONTEXTS   (CONTEXTS),
      .PAIR_SLOTS (2),
      .ORDER_MAX  (ORDER_MAX),
      .RET_LATENCY(LATENCY)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_order       (order_r),
      .i_block_len   (block_len_r),
      .i_start_valid (start_valid),
      .i_start_ctx   (i_start_ctx),
      .i_start_reset (i_start_reset),
      .o_wait_theta  (wait_theta),
      .i_theta_take  (theta_take),
      .i_theta_ctx   (i_theta_ctx),
      .o_reset_issued(reset_issued),
      .o_reset_ctx   (reset_ctx),
      .o_busy        (busy),
      .o_count       (count),
      .i_hold        (1'b0),
      .i_pair_pop    (pop_r[1]),
      .o_quiet       (quiet),
      .o_vec_op      (vec_op),
      .o_rot_a_op    (rot_a_op),
      .o_rot_b_op    (rot_b_op),
      .i_ret_valid   (ret_valid_r[LATENCY-1]),
      .i_ret_ctx     (ret_ctx_r[LATENCY-1])
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= '0;
      pop_r <= '0;
    end else begin
      ret_valid_r <= {ret_valid_r[LATENCY-2:0],
                      (rot_a_op.valid && rot_a_op.last) || (rot_b_op.valid && rot_b_op.last)};
      pop_r <= {pop_r[0], rot_a_op.valid && (rot_a_op.kind == QR_PLACE)};
    end
    ret_ctx_r <= {ret_ctx_r[LATENCY-2:0],
                  CTX_IDX_W'((rot_b_op.valid && rot_b_op.last) ? rot_b_op.ctx : rot_a_op.ctx)};
  end

  // cycles of each job from the moment it may issue until it has left the pipelines
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      job_end[c] = (start_valid && i_start_ctx == CTX_IDX_W'(c))
          || (theta_take && i_theta_ctx == CTX_IDX_W'(c))
          || (ret_valid_r[LATENCY-1] && ret_ctx_r[LATENCY-1] == CTX_IDX_W'(c))
          || (vec_op.valid && (vec_op.kind inside {QR_RESET, QR_PLACE})
              && vec_op.level < vec_op.order && CTX_IDX_W'(vec_op.ctx) == CTX_IDX_W'(c));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_cycles_r <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (job_end[c] || !busy[c] || wait_theta[c]) begin
          job_cycles_r[c] <= '0;
        end else if (job_cycles_r[c] != '1) begin
          job_cycles_r[c] <= job_cycles_r[c] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (i_rst_n && started) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        assert (32'(job_cycles_r[c]) <= qr_job_bound(CONTEXTS, ORDER_MAX, LATENCY));
      end
    end
  end

  // a block end reaches its theta return
  always_comb begin
    if (i_rst_n && started) begin
      cover (theta_take);
    end
  end

endmodule

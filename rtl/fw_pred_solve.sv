module fw_pred_solve
  import fw_pkg::*;
#(
    parameter int VARIANT = VARIANT_CLINICAL,
    localparam int ZONES = zones_of(VARIANT),
    localparam int CTX_IDX_W = (ZONES > 1) ? $clog2(ZONES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // solve pairs from the array
    input  logic        i_pair_valid,
    input  solve_pair_t i_pair,
    output logic        o_pair_ready,

    // theta for the block reset
    output logic       o_theta_valid,
    output theta_ret_t o_theta,
    input  logic       i_theta_ready,

    // theta of a full reset
    input logic       i_theta_load_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // kept is always clear on a load
    input theta_ret_t i_theta_load,
    /* verilator lint_on UNUSEDSIGNAL */

    // divider solve port
    output logic     o_div_valid,
    output div_req_t o_div,
    input  logic     i_div_ready,
    input  logic     i_div_res_valid,
    input  div_res_t i_div_res,
    output logic     o_div_res_credit,

    // pivot below the floor
    output logic             o_pivot_valid,
    output logic [CTX_W-1:0] o_pivot_ctx,

    // prediction datapath read, data one cycle after the context
    input  logic [  CTX_IDX_W-1:0]              i_theta_rd_ctx,
    output logic [  MAX_ORDER-1:0][THETA_W-1:0] o_theta_rd,

    // model window read, theta offsets only
    input  logic                    i_host_rd_valid,
    input  logic [MODEL_ADDR_W-1:0] i_host_rd_addr,
    output logic                    o_host_rd_valid,
    output logic [            31:0] o_host_rd_data
);

  localparam int RET_W = CTX_W + 1;
  localparam logic [MODEL_OFFSET_W-1:0] THETA_OFFSET = MODEL_OFFSET_W'('h180);
  localparam logic signed [DIV_NUM_W-1:0] NUM_ZERO = '0;
  localparam logic signed [DIV_DEN_W-1:0] DEN_ZERO = '0;

  typedef struct packed {
    logic [CTX_W-1:0]     ctx;
    logic [TAP_IDX_W-1:0] index;
    logic                 last;
  } solve_tag_t;

  typedef logic [MAX_ORDER-1:0][THETA_W-1:0] theta_vec_t;

  // theta store and staging of the running solve of each context
  theta_vec_t                           store_r      [ZONES];
  theta_vec_t                           staged_r     [ZONES];
  logic       [      MAX_ORDER-1:0]     fresh_r      [ZONES];
  logic       [          ZONES-1:0]     below_r;

  // divider request register
  logic                                 req_valid_r;
  div_req_t                             req_r;
  div_req_t                             req_nxt;
  solve_tag_t                           req_tag;
  logic signed [       DIV_NUM_W-1:0]   pair_num;
  logic signed [       DIV_DEN_W-1:0]   pair_den;
  logic        [                31:0]   pair_floor;

  // result side
  solve_tag_t                           res_tag;
  logic        [       CTX_IDX_W-1:0]   res_ctx;
  logic                                 res_done;
  logic                                 res_below;
  theta_vec_t                           res_theta;
  logic                                 credit_r;
  logic                                 pivot_valid_r;
  logic        [           CTX_W-1:0]   pivot_ctx_r;

  // theta return queue, the data is read from the store at the head
  logic                                 ret_push;
  logic        [           RET_W-1:0]   ret_in;
  logic                                 ret_push_ready;
  logic        [$clog2(ZONES + 1)-1:0]  ret_count;
  logic                                 ret_valid;
  logic        [           RET_W-1:0]   ret_head;
  logic        [           CTX_W-1:0]   ret_ctx;
  logic                                 load_write;
  logic        [       CTX_IDX_W-1:0]   load_ctx;

  // read ports
  theta_vec_t                           rd_theta_r;
  logic                                 host_valid_r;
  logic        [                31:0]   host_data_r;
  /* verilator lint_off UNUSEDSIGNAL */  // byte bits below the 32-bit word
  logic        [  MODEL_OFFSET_W-1:0]   host_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [       CTX_IDX_W-1:0]   host_ctx;

  // ratio request, the denominator made non-negative first
  assign pair_num = DIV_NUM_W'(i_pair.rhs) <<< THETA_FRAC;
  assign pair_den = DIV_DEN_W'(i_pair.pivot);
  assign pair_floor = (i_pair.floor == '0) ? 32'd1 : i_pair.floor;

  always_comb begin
    req_tag = '{ctx: i_pair.ctx, index: i_pair.index, last: i_pair.last};
    req_nxt = '0;
    req_nxt.tag = DIV_TAG_W'(req_tag);
    req_nxt.num = pair_den[DIV_DEN_W-1] ? NUM_ZERO - pair_num : pair_num;
    req_nxt.den = pair_den[DIV_DEN_W-1] ? DEN_ZERO - pair_den : pair_den;
    req_nxt.floor = DIV_DEN_W'(pair_floor);
  end

  assign o_pair_ready = !req_valid_r || i_div_ready;
  assign o_div_valid = req_valid_r;
  assign o_div = req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else if (o_pair_ready) begin
      req_valid_r <= i_pair_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_pair_ready && i_pair_valid) begin
      req_r <= req_nxt;
    end
  end

  // results are always taken, so the credit goes back the next cycle
  assign res_tag = solve_tag_t'(i_div_res.tag[$bits(solve_tag_t)-1:0]);
  assign res_ctx = CTX_IDX_W'(res_tag.ctx);
  assign res_done = i_div_res_valid && res_tag.last;
  assign res_below = below_r[res_ctx] || i_div_res.below;

  always_comb begin
    res_theta = store_r[res_ctx];
    for (int i = 0; i < MAX_ORDER; i++) begin
      if (fresh_r[res_ctx][i]) begin
        res_theta[i] = staged_r[res_ctx][i];
      end
    end
    res_theta[res_tag.index] = i_div_res.quot;
  end

  always_ff @(posedge i_clk) begin
    if (i_div_res_valid) begin
      staged_r[res_ctx][res_tag.index] <= i_div_res.quot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      below_r <= '0;
      for (int c = 0; c < ZONES; c++) begin
        fresh_r[c] <= '0;
      end
      credit_r <= 1'b0;
      pivot_valid_r <= 1'b0;
      pivot_ctx_r <= '0;
    end else begin
      credit_r <= i_div_res_valid;
      pivot_valid_r <= res_done && res_below;
      if (res_done) begin
        pivot_ctx_r <= res_tag.ctx;
      end
      if (i_div_res_valid) begin
        if (res_tag.last) begin
          below_r[res_ctx] <= 1'b0;
          fresh_r[res_ctx] <= '0;
        end else begin
          below_r[res_ctx] <= res_below;
          fresh_r[res_ctx][res_tag.index] <= 1'b1;
        end
      end
    end
  end

  assign o_div_res_credit = credit_r;
  assign o_pivot_valid = pivot_valid_r;
  assign o_pivot_ctx = pivot_ctx_r;

  // store writes, a full reset never meets a solve of the same context
  assign load_write = i_theta_load_valid;
  assign load_ctx = CTX_IDX_W'(i_theta_load.ctx);

  always_ff @(posedge i_clk) begin
    if (res_done && !res_below) begin
      store_r[res_ctx] <= res_theta;
    end
    if (load_write) begin
      store_r[load_ctx] <= i_theta_load.theta;
    end
  end

  // theta return
  assign ret_push = res_done;
  assign ret_in = {res_tag.ctx, res_below};

  fw_fifo #(
      .WIDTH(RET_W),
      .DEPTH(ZONES)
  ) u_ret_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ret_push),
      .i_data (ret_in),
      .o_ready(ret_push_ready),
      .o_valid(ret_valid),
      .o_data (ret_head),
      .i_ready(i_theta_ready),
      .o_count(ret_count)
  );

  assign ret_ctx = ret_head[RET_W-1:1];
  assign o_theta_valid = ret_valid;
  always_comb begin
    o_theta = '0;
    o_theta.ctx = ret_ctx;
    o_theta.kept = ret_head[0];
    o_theta.theta = store_r[CTX_IDX_W'(ret_ctx)];
  end

  // read ports
  assign host_offset = i_host_rd_addr[MODEL_OFFSET_W-1:0];
  assign host_ctx = CTX_IDX_W'(i_host_rd_addr[MODEL_ADDR_W-1:MODEL_OFFSET_W]);

  always_ff @(posedge i_clk) begin
    rd_theta_r  <= store_r[i_theta_rd_ctx];
    host_data_r <= store_r[host_ctx][host_offset[4:2]];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_valid_r <= 1'b0;
    end else begin
      host_valid_r <= i_host_rd_valid
          && (host_offset[MODEL_OFFSET_W-1:5] == THETA_OFFSET[MODEL_OFFSET_W-1:5]);
    end
  end

  assign o_theta_rd = rd_theta_r;
  assign o_host_rd_valid = host_valid_r;
  assign o_host_rd_data = host_data_r;

`ifndef SYNTHESIS
  // a context has at most one solve outstanding, so the return queue never fills
  ret_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ret_push |-> ret_push_ready);

  ret_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ret_count <= ($clog2(ZONES + 1))'(ZONES));

  div_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_div_valid && !i_div_ready |=> o_div_valid && $stable(o_div));

  theta_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_theta_valid && !i_theta_ready |=> o_theta_valid && $stable(o_theta.ctx));

  denominator_non_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_div_valid |-> !o_div.den[DIV_DEN_W-1]);
`endif

endmodule

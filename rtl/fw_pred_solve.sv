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

    // theta of each context for a frame, recorded by the array when the context is done with
    // the frame, and for the contexts it did not record the one current at the hand-over, kept
    // until the half is released
    input logic [QR_SLOTS-1:0][ZONES-1:0] i_record,
    input logic                           i_snap,
    input logic                           i_snap_half,
    input logic [       QR_SLOT_W-1:0]    i_snap_slot,
    input logic i_release,
    input logic i_release_half,

    // prediction read, which has the read port whenever it asks, data one cycle later
    input  logic                                i_pred_rd_en,
    input  logic                                i_pred_rd_half,
    input  logic [  CTX_IDX_W-1:0]              i_pred_rd_ctx,
    output logic [  MAX_ORDER-1:0][THETA_W-1:0] o_pred_rd_data,

    // model window read, theta offsets only
    input  logic                    i_host_rd_valid,
    input  logic [MODEL_ADDR_W-1:0] i_host_rd_addr,
    output logic                    o_host_rd_valid,
    output logic [            31:0] o_host_rd_data
);

  localparam int RET_W = CTX_W + 1;
  localparam int RES_SLOTS = 4;
  localparam int VERSIONS = 4;
  localparam int VERSION_W = 2;
  // the store fills its macros in small variants too, rather than falling back to flops
  localparam int STORE_CTX = (ZONES < 8) ? 8 : ZONES;
  localparam int STORE_CTX_W = $clog2(STORE_CTX);
  localparam int THETA_VEC_W = MAX_ORDER * THETA_W;
  localparam logic [MODEL_OFFSET_W-1:0] THETA_OFFSET = MODEL_OFFSET_W'('h180);
  localparam logic signed [DIV_NUM_W-1:0] NUM_ZERO = '0;
  localparam logic signed [DIV_DEN_W-1:0] DEN_ZERO = '0;

  typedef struct packed {
    logic [CTX_W-1:0]     ctx;
    logic [TAP_IDX_W-1:0] index;
    logic                 last;
  } solve_tag_t;

  typedef logic [MAX_ORDER-1:0][THETA_W-1:0] theta_vec_t;
  typedef logic [VERSION_W-1:0] version_t;

  typedef enum logic [2:0] {
    RD_NONE,
    RD_PRED,
    RD_RESULT,
    RD_RETURN,
    RD_HOST
  } reader_e;

  // Each context keeps up to four versions of theta: the current one, the one of each predicted
  // frame and the one a solve is building. A write never goes to a version in use.
  version_t                             current_r    [ZONES];
  version_t                             snap_r       [2][ZONES];
  logic       [                  1:0]   snap_live_r;
  version_t                             rec_r        [QR_SLOTS][ZONES];
  logic       [QR_SLOTS-1:0][ZONES-1:0] rec_live_r;
  version_t                             stage_r      [ZONES];
  logic       [            ZONES-1:0]   staging_r;
  logic       [            ZONES-1:0]   below_r;

  // divider request register
  logic                                 req_valid_r;
  div_req_t                             req_r;
  div_req_t                             req_nxt;
  solve_tag_t                           req_tag;
  logic signed [       DIV_NUM_W-1:0]   pair_num;
  logic signed [       DIV_DEN_W-1:0]   pair_den;
  logic        [                31:0]   pair_floor;

  // results, one at a time through a read-modify-write of the version being built
  logic                                 res_push_ready;
  logic        [$clog2(RES_SLOTS + 1)-1:0] res_count;
  logic                                 res_valid;
  div_res_t                             res_head;
  logic                                 res_pop;
  solve_tag_t                           res_tag;
  logic        [       CTX_IDX_W-1:0]   res_ctx;
  version_t                             res_free;
  logic                                 rmw_r;
  solve_tag_t                           rmw_tag_r;
  logic signed [         THETA_W-1:0]   rmw_quot_r;
  logic                                 rmw_below_r;
  logic                                 write_r;
  logic        [           CTX_W-1:0]   write_tag_ctx_r;
  logic                                 write_last_r;
  logic                                 write_below_r;
  theta_vec_t                           write_theta_r;
  theta_vec_t                           merged;
  logic                                 write_go;
  logic        [       CTX_IDX_W-1:0]   write_ctx;
  logic                                 commit;
  logic                                 pivot_valid_r;
  logic        [           CTX_W-1:0]   pivot_ctx_r;

  // full reset
  logic                                 load_write;
  logic        [       CTX_IDX_W-1:0]   load_ctx;
  version_t                             load_free;

  // theta return queue, the head is read into the output register
  logic                                 ret_push;
  logic        [           RET_W-1:0]   ret_in;
  logic                                 ret_push_ready;
  logic        [$clog2(ZONES + 1)-1:0]  ret_count;
  logic                                 ret_valid;
  logic        [           RET_W-1:0]   ret_head;
  logic        [       CTX_IDX_W-1:0]   ret_ctx;
  logic                                 ret_loaded_r;
  logic                                 ret_pop;
  theta_vec_t                           ret_theta_r;

  // host and current theta reads
  logic                                 host_pending_r;
  logic        [       CTX_IDX_W-1:0]   host_ctx_r;
  logic        [       TAP_IDX_W-1:0]   host_word_r;
  logic                                 host_valid_r;
  logic        [                31:0]   host_data_r;
  /* verilator lint_off UNUSEDSIGNAL */  // byte bits below the 32-bit word
  logic        [  MODEL_OFFSET_W-1:0]   host_offset;
  /* verilator lint_on UNUSEDSIGNAL */

  // store
  reader_e                              reader;
  reader_e                              reader_r;
  logic        [       CTX_IDX_W-1:0]   rd_ctx;
  version_t                             rd_version;
  logic        [     THETA_VEC_W-1:0]   rd_word;
  theta_vec_t                           rd_theta;
  logic                                 wr_en;
  version_t                             wr_version;
  logic        [       CTX_IDX_W-1:0]   wr_ctx;
  theta_vec_t                           wr_theta;

  // a version of the context that no reader or solve holds
  function automatic version_t free_version(input logic [CTX_IDX_W-1:0] ctx,
                                            input logic skip_stage);
    version_t free;
    logic taken;
    free = '0;
    for (int v = VERSIONS - 1; v >= 0; v--) begin
      if ((version_t'(v) != current_r[ctx])
          && !(snap_live_r[0] && (version_t'(v) == snap_r[0][ctx]))
          && !(snap_live_r[1] && (version_t'(v) == snap_r[1][ctx]))
          && !(skip_stage && (version_t'(v) == stage_r[ctx]))) begin
        taken = 1'b0;
        for (int s = 0; s < QR_SLOTS; s++) begin
          if (rec_live_r[s][ctx] && (version_t'(v) == rec_r[s][ctx])) begin
            taken = 1'b1;
          end
        end
        if (!taken) begin
          free = version_t'(v);
        end
      end
    end
    return free;
  endfunction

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

  // Results wait in the slots the divider reserved for them, and each slot goes back as a credit
  // when its result has been taken.
  fw_fifo #(
      .WIDTH($bits(div_res_t)),
      .DEPTH(RES_SLOTS)
  ) u_res_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_div_res_valid),
      .i_data (i_div_res),
      .o_ready(res_push_ready),
      .o_valid(res_valid),
      .o_data (res_head),
      .i_ready(res_pop),
      .o_count(res_count)
  );

  assign res_tag = solve_tag_t'(res_head.tag[$bits(solve_tag_t)-1:0]);
  assign res_ctx = CTX_IDX_W'(res_tag.ctx);
  assign res_free = free_version(res_ctx, 1'b0);
  assign o_div_res_credit = res_pop;

  // store read port, the prediction first, then results, the theta return and host reads
  always_comb begin
    reader = RD_NONE;
    rd_ctx = '0;
    rd_version = '0;
    res_pop = 1'b0;
    if (i_pred_rd_en) begin
      reader = RD_PRED;
      rd_ctx = i_pred_rd_ctx;
      rd_version = snap_r[i_pred_rd_half][i_pred_rd_ctx];
    end else if (res_valid && !rmw_r && !write_r) begin
      reader = RD_RESULT;
      rd_ctx = res_ctx;
      rd_version = staging_r[res_ctx] ? stage_r[res_ctx] : current_r[res_ctx];
      res_pop = 1'b1;
    end else if (ret_valid && !ret_loaded_r && (reader_r != RD_RETURN)) begin
      reader = RD_RETURN;
      rd_ctx = ret_ctx;
      rd_version = current_r[ret_ctx];
    end else if (host_pending_r) begin
      reader = RD_HOST;
      rd_ctx = host_ctx_r;
      rd_version = current_r[host_ctx_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reader_r <= RD_NONE;
    end else begin
      reader_r <= reader;
    end
  end

  fw_ram_1r1w #(
      .WIDTH(THETA_VEC_W),
      .DEPTH(VERSIONS * STORE_CTX)
  ) u_store (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr({wr_version, STORE_CTX_W'(wr_ctx)}),
      .i_wr_data(THETA_VEC_W'(wr_theta)),
      .i_rd_en  (reader != RD_NONE),
      .i_rd_addr({rd_version, STORE_CTX_W'(rd_ctx)}),
      .o_rd_data(rd_word)
  );

  assign rd_theta = theta_vec_t'(rd_word);
  assign o_pred_rd_data = rd_theta;

  // the quotient replaces its word of the version being built
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rmw_r <= 1'b0;
      write_r <= 1'b0;
    end else begin
      rmw_r <= res_pop;
      if (rmw_r) begin
        write_r <= 1'b1;
      end else if (write_go) begin
        write_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (res_pop) begin
      rmw_tag_r <= res_tag;
      rmw_quot_r <= THETA_W'(res_head.quot);
      rmw_below_r <= below_r[res_ctx] || res_head.below;
    end
  end

  always_comb begin
    merged = rd_theta;
    merged[rmw_tag_r.index] = rmw_quot_r;
  end

  always_ff @(posedge i_clk) begin
    if (rmw_r) begin
      write_tag_ctx_r <= rmw_tag_r.ctx;
      write_last_r <= rmw_tag_r.last;
      write_below_r <= rmw_below_r;
      write_theta_r <= merged;
    end
  end

  // A full reset takes the write port in its cycle, and a quotient waits for the next.
  assign load_write = i_theta_load_valid;
  assign load_ctx = CTX_IDX_W'(i_theta_load.ctx);
  // A stage left behind by a kept theta is free again, so a load may reuse it. Counting it as
  // taken can leave no free version and overwrite a snapshot.
  assign load_free = free_version(load_ctx, staging_r[load_ctx]);
  assign write_go = write_r && !load_write;
  assign write_ctx = CTX_IDX_W'(write_tag_ctx_r);
  assign commit = write_go && write_last_r;

  always_comb begin
    wr_en = load_write || write_go;
    wr_ctx = load_write ? load_ctx : write_ctx;
    wr_version = load_write ? load_free : stage_r[write_ctx];
    wr_theta = load_write ? i_theta_load.theta : write_theta_r;
  end

  // versions
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < ZONES; c++) begin
        current_r[c] <= '0;
        stage_r[c] <= '0;
      end
      staging_r <= '0;
      below_r <= '0;
      snap_live_r <= '0;
      rec_live_r <= '0;
      pivot_valid_r <= 1'b0;
      pivot_ctx_r <= '0;
    end else begin
      pivot_valid_r <= commit && write_below_r;
      if (commit) begin
        pivot_ctx_r <= write_tag_ctx_r;
      end
      if (res_pop && !staging_r[res_ctx]) begin
        staging_r[res_ctx] <= 1'b1;
        stage_r[res_ctx] <= res_free;
      end
      if (res_pop) begin
        below_r[res_ctx] <= below_r[res_ctx] || res_head.below;
      end
      if (commit) begin
        staging_r[write_ctx] <= 1'b0;
        below_r[write_ctx] <= 1'b0;
        if (!write_below_r) begin
          current_r[write_ctx] <= stage_r[write_ctx];
        end
      end
      if (load_write) begin
        current_r[load_ctx] <= load_free;
      end
      if (i_release) begin
        snap_live_r[i_release_half] <= 1'b0;
      end
      rec_live_r <= rec_live_r | i_record;
      if (i_snap) begin
        snap_live_r[i_snap_half] <= 1'b1;
        rec_live_r[i_snap_slot] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < QR_SLOTS; s++) begin
      for (int c = 0; c < ZONES; c++) begin
        if (i_record[s][c]) begin
          rec_r[s][c] <= current_r[c];
        end
      end
    end
    if (i_snap) begin
      for (int c = 0; c < ZONES; c++) begin
        snap_r[i_snap_half][c] <= rec_live_r[i_snap_slot][c] ? rec_r[i_snap_slot][c]
            : current_r[c];
      end
    end
  end

  assign o_pivot_valid = pivot_valid_r;
  assign o_pivot_ctx = pivot_ctx_r;

  // theta return
  assign ret_push = commit;
  assign ret_in = {write_tag_ctx_r, write_below_r};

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
      .i_ready(ret_pop),
      .o_count(ret_count)
  );

  assign ret_ctx = CTX_IDX_W'(ret_head[RET_W-1:1]);
  assign ret_pop = ret_loaded_r && i_theta_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_loaded_r <= 1'b0;
    end else if (reader_r == RD_RETURN) begin
      ret_loaded_r <= 1'b1;
    end else if (ret_pop) begin
      ret_loaded_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (reader_r == RD_RETURN) begin
      ret_theta_r <= rd_theta;
    end
  end

  assign o_theta_valid = ret_loaded_r;
  always_comb begin
    o_theta = '0;
    o_theta.ctx = ret_head[RET_W-1:1];
    o_theta.kept = ret_head[0];
    o_theta.theta = ret_theta_r;
  end

  // host reads
  assign host_offset = i_host_rd_addr[MODEL_OFFSET_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_pending_r <= 1'b0;
      host_valid_r <= 1'b0;
    end else begin
      host_valid_r <= (reader_r == RD_HOST);
      if (i_host_rd_valid
          && (host_offset[MODEL_OFFSET_W-1:5] == THETA_OFFSET[MODEL_OFFSET_W-1:5])) begin
        host_pending_r <= 1'b1;
      end else if (reader == RD_HOST) begin
        host_pending_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_host_rd_valid) begin
      host_ctx_r <= CTX_IDX_W'(i_host_rd_addr[MODEL_ADDR_W-1:MODEL_OFFSET_W]);
      host_word_r <= host_offset[4:2];
    end
    if (reader_r == RD_HOST) begin
      host_data_r <= rd_theta[host_word_r];
    end
  end

  assign o_host_rd_valid = host_valid_r;
  assign o_host_rd_data = host_data_r;

`ifndef SYNTHESIS
  // a context has at most one solve outstanding, so the return queue never fills
  result_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_div_res_valid |-> res_push_ready);

  result_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(res_count) <= RES_SLOTS);

  ret_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ret_push |-> ret_push_ready);

  ret_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ret_count <= ($clog2(ZONES + 1))'(ZONES));

  div_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_div_valid && !i_div_ready |=> o_div_valid && $stable(o_div));

  theta_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_theta_valid && !i_theta_ready |=> o_theta_valid && $stable(o_theta));

  denominator_non_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_div_valid |-> !o_div.den[DIV_DEN_W-1]);

  // the array hands a frame over only after every record of it has been stored
  snapshot_after_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snap |-> (i_record[i_snap_slot] == '0));

  // a record is made once per frame, and its version is never written until the half is released
  for (genvar s = 0; s < QR_SLOTS; s++) begin : g_record_check
    recorded_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_record[s] & rec_live_r[s]) == '0);

    record_not_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_en && rec_live_r[s][wr_ctx] |-> (wr_version != rec_r[s][wr_ctx]));
  end

  // a full reset never meets a solve of the same context
  load_not_while_staging :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_write |-> !staging_r[load_ctx]);

  // nor the first result of one, which would take the same free version
  load_not_with_first_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_write && res_pop |-> (load_ctx != res_ctx));

  // the snapshot of a frame in prediction is never overwritten
  for (genvar h = 0; h < 2; h++) begin : g_snap_check
    snapshot_not_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_en && snap_live_r[h] |-> (wr_version != snap_r[h][wr_ctx]));
  end

  current_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_en |-> (wr_version != current_r[wr_ctx]));

  snapshot_released_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> snap_live_r[i_release_half]);

  snapshot_half_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_snap |-> !snap_live_r[i_snap_half] || (i_release && (i_release_half == i_snap_half)));

  prediction_reads_snapshot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pred_rd_en |-> snap_live_r[i_pred_rd_half]);
`endif

endmodule

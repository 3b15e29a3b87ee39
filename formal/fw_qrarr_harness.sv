module fw_qrarr_harness
  import fw_pkg::*;
#(
    parameter  int CONTEXTS     = 2,
    parameter  int ORDER_MAX    = 2,
    parameter  int LATENCY      = 2,
    parameter  int PAIR_SLOTS   = 4,
    parameter  int BLOCK_MAX    = 4,
    parameter  int THETA_RETURN = 200,
    parameter  int PAIR_TAKE    = 40,
    parameter  bit COVER_WAIT   = 1'b0,
    localparam int CTX_IDX_W    = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic [CONTEXTS-1:0][QR_LEVEL_W-1:0]  i_order,
    input logic [CONTEXTS-1:0][BLOCK_CNT_W-1:0] i_block_len,
    input logic                                 i_start_valid,
    input logic [CTX_IDX_W-1:0]                 i_start_ctx,
    input logic                                 i_start_reset,
    input logic                                 i_theta_go,
    input logic [CTX_IDX_W-1:0]                 i_theta_ctx,
    input logic                                 i_read,
    input logic                                 i_pair_take
);

  localparam int JOB_BOUND = qr_job_bound(CONTEXTS, ORDER_MAX, LATENCY);
  localparam int RESET_HOLD = ORDER_MAX * (CONTEXTS + 2) * ((ORDER_MAX + 1) / 2 + 2) + 5;
  localparam int THETA_WAIT = THETA_RETURN + (CONTEXTS - 1) * RESET_HOLD;
  localparam int PAIR_WAIT = qr_pair_wait(CONTEXTS, ORDER_MAX, LATENCY, PAIR_TAKE);
  localparam int SEQ_MAX = qr_bound(ORDER_MAX, CONTEXTS, ORDER_MAX, LATENCY)
      + ORDER_MAX * PAIR_WAIT + THETA_WAIT;
  localparam int SEQ_W = $clog2(SEQ_MAX + 2);
  localparam int JOBS_W = 6;
  localparam int SUM_W = SEQ_W + JOBS_W;
  localparam int PAIR_CREDIT_W = $clog2(PAIR_SLOTS + 1);
  localparam int SLOT = (ORDER_MAX + 1) / 2 + 2;
  localparam int GAP = JOB_BOUND + PAIR_TAKE;

  localparam logic [1:0] ST_IDLE = 2'd0;
  localparam logic [1:0] ST_READY = 2'd1;
  localparam logic [1:0] ST_ISSUED = 2'd2;
  localparam logic [1:0] ST_THETA = 2'd3;

  logic [CONTEXTS-1:0][QR_LEVEL_W-1:0]  order_r;
  logic [CONTEXTS-1:0][BLOCK_CNT_W-1:0] block_len_r;
  logic [CONTEXTS-1:0]                  wait_theta;
  logic [CONTEXTS-1:0]                  busy;
  logic [CONTEXTS-1:0]                  solving;
  logic [CONTEXTS-1:0][BLOCK_CNT_W-1:0] count;
  logic                                 reset_issued;
  logic [CTX_IDX_W-1:0]                 reset_ctx;
  logic                                 quiet;
  qr_op_t                               vec_op;
  qr_op_t                               rot_a_op;
  qr_op_t                               rot_b_op;
  logic                                 start_valid;
  logic                                 theta_take;
  logic                                 read_pending_r;

  // pipelines as a fixed delay, the pair FIFO and its consumer
  logic [LATENCY-1:0]                   ret_valid_r;
  logic [LATENCY-1:0][CTX_IDX_W-1:0]    ret_ctx_r;
  logic [1:0]                           push_r;
  logic [1:0][CTX_IDX_W-1:0]            push_ctx_r;
  logic [PAIR_CREDIT_W-1:0]             fifo_count_r;
  logic [SEQ_W-1:0]                     head_age_r;
  logic                                 pair_pop;

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge i_clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!i_rst_n);
  end

  // a model commit changes the order and block length of a context only where it takes a full
  // reset from idle or theta at its block end
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (!started || (start_valid && i_start_reset && i_start_ctx == CTX_IDX_W'(c))
          || (theta_take && i_theta_ctx == CTX_IDX_W'(c))) begin
        order_r[c] <= i_order[c];
        block_len_r[c] <= i_block_len[c];
      end
    end
  end

  // model window reads as in fw_qrarr, one at a time, each holding the issue until no job
  // runs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pending_r <= 1'b0;
    end else if (i_read && !read_pending_r) begin
      read_pending_r <= 1'b1;
    end else if (read_pending_r && quiet) begin
      read_pending_r <= 1'b0;
    end
  end

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      assume (i_order[c] >= QR_LEVEL_W'(1) && i_order[c] <= QR_LEVEL_W'(ORDER_MAX));
      assume (i_block_len[c] >= BLOCK_CNT_W'(1) && i_block_len[c] <= BLOCK_CNT_W'(BLOCK_MAX));
    end
    assume (32'(i_start_ctx) < CONTEXTS && 32'(i_theta_ctx) < CONTEXTS);
  end

  // samples and full resets only reach an idle context, theta only a waiting one
  assign start_valid = i_start_valid && !busy[i_start_ctx];
  assign theta_take = i_theta_go && wait_theta[i_theta_ctx];

  fw_qr_sched #(
      .CONTEXTS   (CONTEXTS),
      .PAIR_SLOTS (PAIR_SLOTS),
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
      .o_solving     (solving),
      .o_count       (count),
      .i_hold        (read_pending_r),
      .i_pair_pop    (pair_pop),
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
      push_r <= '0;
    end else begin
      ret_valid_r <= {ret_valid_r[LATENCY-2:0],
                      (rot_a_op.valid && rot_a_op.last) || (rot_b_op.valid && rot_b_op.last)};
      push_r <= {push_r[0], rot_a_op.valid && (rot_a_op.kind == QR_PLACE)};
    end
    push_ctx_r <= {push_ctx_r[0], CTX_IDX_W'(rot_a_op.ctx)};
    ret_ctx_r <= {ret_ctx_r[LATENCY-2:0],
                  CTX_IDX_W'((rot_b_op.valid && rot_b_op.last) ? rot_b_op.ctx : rot_a_op.ctx)};
  end

  // the pair is pushed two cycles after its place op, as in fw_qr_ctx, and the consumer takes
  // the head at any cycle, at the latest in cycle PAIR_TAKE of its wait at the head
  assign pair_pop = i_pair_take && (fifo_count_r != '0);

  always_comb begin
    if (started && fifo_count_r != '0 && head_age_r >= SEQ_W'(PAIR_TAKE - 1)) begin
      assume (i_pair_take);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_count_r <= '0;
      head_age_r <= '0;
    end else begin
      fifo_count_r <= fifo_count_r + PAIR_CREDIT_W'(push_r[1]) - PAIR_CREDIT_W'(pair_pop);
      if (pair_pop || fifo_count_r == '0) begin
        head_age_r <= '0;
      end else begin
        head_age_r <= head_age_r + 1'b1;
      end
    end
  end

  function automatic logic [JOBS_W-1:0] triangle(logic [QR_LEVEL_W-1:0] row);
    triangle = '0;
    for (int m = 1; m <= ORDER_MAX; m++) begin
      if (row == QR_LEVEL_W'(m)) begin
        triangle = JOBS_W'(m * (m + 1) / 2);
      end
    end
  endfunction

  // jobs of a sequence ahead of the given one; a reset row other than the last, and a place
  // other than the last, end at their issue, because the job after them becomes ready then
  function automatic logic [JOBS_W-1:0] job_index(logic [2:0] kind, logic [QR_LEVEL_W-1:0] level,
                                                  logic [QR_LEVEL_W-1:0] span,
                                                  logic [QR_LEVEL_W-1:0] order, logic full);
    logic [QR_LEVEL_W-1:0] row;
    logic [JOBS_W-1:0] rows_before;
    row = (kind == QR_LOAD) ? order - level + 1'b1 : span;
    rows_before = JOBS_W'(order) + triangle(row) - 1'b1;
    case (kind)
      QR_UPDATE: return JOBS_W'(level) - 1'b1;
      QR_LOAD: return rows_before;
      QR_SOLVE: return rows_before + JOBS_W'(level);
      QR_PLACE: return rows_before + JOBS_W'(row);
      default: begin
        if (full) begin
          return JOBS_W'(level) - 1'b1;
        end
        return JOBS_W'(order) + JOBS_W'(order) + triangle(order) + JOBS_W'(level) - 1'b1;
      end
    endcase
  endfunction

  function automatic logic chained(logic [2:0] kind, logic [QR_LEVEL_W-1:0] level,
                                   logic [QR_LEVEL_W-1:0] order);
    return (kind == QR_RESET || kind == QR_PLACE) && level < order;
  endfunction

  // places of a sequence done before the given job
  function automatic logic [JOBS_W-1:0] places_done(logic [2:0] kind, logic [QR_LEVEL_W-1:0] level,
                                                    logic [QR_LEVEL_W-1:0] span,
                                                    logic [QR_LEVEL_W-1:0] order, logic full,
                                                    logic theta);
    logic [QR_LEVEL_W-1:0] row;
    row = (kind == QR_LOAD) ? order - level + 1'b1 : span;
    case (kind)
      QR_UPDATE: return '0;
      QR_LOAD, QR_SOLVE, QR_PLACE: return JOBS_W'(row) - 1'b1 + JOBS_W'(theta);
      default: return full ? '0 : JOBS_W'(order);
    endcase
  endfunction

  function automatic logic [SUM_W-1:0] sequence_bound(logic [QR_LEVEL_W-1:0] order);
    sequence_bound = '0;
    for (int n = 1; n <= ORDER_MAX; n++) begin
      if (order == QR_LEVEL_W'(n)) begin
        sequence_bound = SUM_W'(qr_bound(n, CONTEXTS, ORDER_MAX, LATENCY) + n * PAIR_WAIT);
      end
    end
  endfunction

  // cycle counts of the running sequence, with the theta wait counted apart; the sequence
  // keeps the order it started with, because its reset may take a new one
  logic [CONTEXTS-1:0]                  job_end;
  logic [CONTEXTS-1:0]                  full_r;
  logic [CONTEXTS-1:0][QR_LEVEL_W-1:0]  seq_order_r;
  logic [CONTEXTS-1:0][QR_LEVEL_W-1:0]  bound_order;
  logic [CONTEXTS-1:0][SEQ_W-1:0]       job_cycles_r;
  logic [CONTEXTS-1:0][SEQ_W-1:0]       seq_cycles_r;
  logic [CONTEXTS-1:0][SEQ_W-1:0]       total_cycles_r;
  logic [CONTEXTS-1:0][SEQ_W-1:0]       theta_cycles_r;
  logic [CONTEXTS-1:0][JOBS_W-1:0]      jobs_done_r;
  logic [CONTEXTS-1:0]                  waiting;
  logic [CONTEXTS-1:0][SEQ_W-1:0]       job_wait_r;
  logic [CONTEXTS-1:0][SEQ_W-1:0]       waited_r;
  logic [CONTEXTS-1:0][SEQ_W-1:0]       slot_cycles_r;
  logic [CONTEXTS-1:0][SEQ_W-1:0]       eff_cycles;
  logic [CONTEXTS-1:0][2:0]             kind;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      job_end[c] = (ret_valid_r[LATENCY-1] && ret_ctx_r[LATENCY-1] == CTX_IDX_W'(c))
          || (vec_op.valid && chained(vec_op.kind, vec_op.level, vec_op.order)
              && CTX_IDX_W'(vec_op.ctx) == CTX_IDX_W'(c));
      waiting[c] = u_dut.ready[c] && u_dut.kind_r[c] == QR_PLACE && !u_dut.granted_r[c];
      eff_cycles[c] = job_cycles_r[c] - job_wait_r[c];
      kind[c] = u_dut.kind_r[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= '0;
      seq_order_r <= order_r;
      job_cycles_r <= '0;
      seq_cycles_r <= '0;
      total_cycles_r <= '0;
      theta_cycles_r <= '0;
      jobs_done_r <= '0;
      job_wait_r <= '0;
      waited_r <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (start_valid && i_start_ctx == CTX_IDX_W'(c)) begin
          full_r[c] <= i_start_reset;
          seq_order_r[c] <= i_start_reset ? i_order[c] : order_r[c];
          job_cycles_r[c] <= '0;
          seq_cycles_r[c] <= '0;
          total_cycles_r[c] <= '0;
          theta_cycles_r[c] <= '0;
          jobs_done_r[c] <= '0;
          job_wait_r[c] <= '0;
          waited_r[c] <= '0;
        end else if (busy[c]) begin
          total_cycles_r[c] <= total_cycles_r[c] + 1'b1;
          if (wait_theta[c]) begin
            theta_cycles_r[c] <= theta_cycles_r[c] + 1'b1;
          end else begin
            seq_cycles_r[c] <= seq_cycles_r[c] + 1'b1;
          end
          if (job_end[c] || wait_theta[c]) begin
            job_cycles_r[c] <= '0;
            job_wait_r[c] <= '0;
          end else begin
            job_cycles_r[c] <= job_cycles_r[c] + 1'b1;
            if (waiting[c]) begin
              job_wait_r[c] <= job_wait_r[c] + 1'b1;
            end
          end
          if (waiting[c]) begin
            waited_r[c] <= waited_r[c] + 1'b1;
          end
          if (job_end[c]) begin
            jobs_done_r[c] <= jobs_done_r[c] + 1'b1;
          end
        end
      end
    end
  end

  // cycles a ready place has waited for its pair slot, counted as in the unit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_cycles_r <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (!u_dut.ready[c] || u_dut.kind_r[c] != QR_PLACE || u_dut.granted_r[c]) begin
          slot_cycles_r[c] <= '0;
        end else if (slot_cycles_r[c] != '1) begin
          slot_cycles_r[c] <= slot_cycles_r[c] + 1'b1;
        end
      end
    end
  end

  // round-robin progress for the induction; each pick of another context moves the pointer
  // closer to a waiting job, and the picks follow each other within SLOT cycles
  logic [SEQ_W-1:0]                     since_pick_r;
  logic [CONTEXTS-1:0][JOBS_W-1:0]      passed_r;
  logic [CONTEXTS-1:0][CTX_IDX_W:0]     distance;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_pick_r <= '0;
      passed_r <= '0;
    end else begin
      if (u_dut.pick_load) begin
        since_pick_r <= '0;
      end else if (since_pick_r != '1) begin
        since_pick_r <= since_pick_r + 1'b1;
      end
      for (int c = 0; c < CONTEXTS; c++) begin
        if ((start_valid && i_start_ctx == CTX_IDX_W'(c)) || !busy[c] || job_end[c]
            || wait_theta[c] || waiting[c]) begin
          passed_r[c] <= '0;
        end else if (u_dut.pick_load && u_dut.pick_ctx != CTX_IDX_W'(c)
            && passed_r[c] != '1) begin
          passed_r[c] <= passed_r[c] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      distance[c] = (CTX_IDX_W + 1)'(c) + ((CTX_IDX_W'(c) >= u_dut.rr_r) ? '0
          : (CTX_IDX_W + 1)'(CONTEXTS)) - (CTX_IDX_W + 1)'(u_dut.rr_r);
    end
  end

  // theta offered by the last cycle of THETA_WAIT cycles of waiting, at any cycle before
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (started && wait_theta[c] && theta_cycles_r[c] >= SEQ_W'(THETA_WAIT - 1)) begin
        assume (i_theta_go && i_theta_ctx == CTX_IDX_W'(c));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      bound_order[c] = (order_r[c] > seq_order_r[c]) ? order_r[c] : seq_order_r[c];
    end
  end

  // bounds
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_bound
    slot_within_bound :
    assert property (@(posedge i_clk) !started || 32'(slot_cycles_r[c]) <= PAIR_WAIT);

    job_within_bound :
    assert property (@(posedge i_clk) !started
        || 32'(job_cycles_r[c]) <= JOB_BOUND + ((kind[c] == QR_PLACE) ? PAIR_WAIT : 0));

    sequence_within_bound :
    assert property (@(posedge i_clk) !(started
        && SUM_W'(seq_cycles_r[c]) > sequence_bound(bound_order[c])));

    theta_within_bound :
    assert property (@(posedge i_clk) !(started && theta_cycles_r[c] > SEQ_W'(THETA_WAIT)));

    block_end_within_bound :
    assert property (@(posedge i_clk) !(started
        && SUM_W'(total_cycles_r[c]) > sequence_bound(bound_order[c]) + SUM_W'(THETA_WAIT)));
  end

  // induction invariants, which tie each context's record to the single token of its job in
  // the pick register, the issuer or the return delay, and its counts to the jobs done
  logic [CONTEXTS-1:0]                  in_pick;
  logic [CONTEXTS-1:0]                  in_cur;
  logic [CONTEXTS-1:0]                  cur_more;
  logic [CONTEXTS-1:0][1:0]             tokens;
  logic [CONTEXTS-1:0][1:0]             place_tokens;
  logic [CONTEXTS-1:0]                  record_ok;
  logic [CONTEXTS-1:0]                  counters_ok;
  logic [PAIR_CREDIT_W+2:0]             pair_tokens;
  logic                                 pick_place;
  logic                                 cur_place;

  function automatic logic job_ok(logic [2:0] kind, logic [QR_LEVEL_W-1:0] level,
                                  logic [QR_LEVEL_W-1:0] span, logic [QR_LEVEL_W-1:0] order);
    case (kind)
      QR_UPDATE, QR_LOAD, QR_RESET: return level >= 1 && level <= order;
      QR_SOLVE: return level >= 1 && level < span && span <= order;
      QR_PLACE: return level >= 1 && level == span && span <= order;
      default: return 1'b0;
    endcase
  endfunction

  assign pick_place = u_dut.pick_valid_r && u_dut.pick_r.kind == QR_PLACE;
  assign cur_place = u_dut.cur_valid_r && u_dut.cur_r.kind == QR_PLACE;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      in_pick[c] = u_dut.pick_valid_r && u_dut.pick_r.ctx == CTX_W'(c);
      in_cur[c] = u_dut.cur_valid_r && u_dut.cur_r.ctx == CTX_W'(c);
      cur_more[c] = in_cur[c] && chained(u_dut.cur_r.kind, u_dut.cur_r.level, u_dut.cur_r.order);
      tokens[c] = 2'(in_pick[c]) + 2'(in_cur[c] && !cur_more[c]);
      place_tokens[c] = 2'(in_pick[c] && u_dut.pick_r.kind == QR_PLACE)
          + 2'(in_cur[c] && u_dut.cur_r.kind == QR_PLACE)
          + 2'(push_r[0] && push_ctx_r[0] == CTX_IDX_W'(c))
          + 2'(push_r[1] && push_ctx_r[1] == CTX_IDX_W'(c));
      for (int i = 0; i < LATENCY; i++) begin
        tokens[c] = tokens[c] + 2'(ret_valid_r[i] && ret_ctx_r[i] == CTX_IDX_W'(c));
      end

      case (u_dut.state_r[c])
        ST_IDLE: record_ok[c] = 32'(u_dut.count_r[c]) < 32'(block_len_r[c]) && !cur_more[c];
        ST_THETA: record_ok[c] = u_dut.kind_r[c] == QR_PLACE && u_dut.level_r[c] == order_r[c]
            && u_dut.span_r[c] == order_r[c] && !full_r[c] && !cur_more[c]
            && u_dut.count_r[c] == block_len_r[c];
        default: begin
          record_ok[c] = job_ok(u_dut.kind_r[c], u_dut.level_r[c], u_dut.span_r[c], order_r[c])
              && (!full_r[c] || u_dut.kind_r[c] == QR_RESET)
              && (!cur_more[c] || (u_dut.cur_r.kind == QR_RESET && u_dut.kind_r[c] == QR_RESET
                  && u_dut.level_r[c] == u_dut.cur_r.level + 1'b1)
                  || (u_dut.cur_r.kind == QR_PLACE && u_dut.kind_r[c] == QR_LOAD
                  && u_dut.level_r[c] == u_dut.cur_r.order - u_dut.cur_r.level))
              && (!in_pick[c] || (u_dut.pick_r.kind == u_dut.kind_r[c]
                  && u_dut.pick_r.level == u_dut.level_r[c] && u_dut.pick_r.span == u_dut.span_r[c]
                  && u_dut.pick_r.order == order_r[c]))
              && (!in_cur[c] || cur_more[c] || (u_dut.cur_r.kind == u_dut.kind_r[c]
                  && u_dut.cur_r.level == u_dut.level_r[c] && u_dut.cur_r.span == u_dut.span_r[c]
                  && u_dut.cur_r.order == order_r[c]));
          case (u_dut.kind_r[c])
            QR_UPDATE: record_ok[c] &= 32'(u_dut.count_r[c]) < 32'(block_len_r[c]);
            QR_RESET: record_ok[c] &= u_dut.count_r[c] == '0;
            default: record_ok[c] &= u_dut.count_r[c] == block_len_r[c];
          endcase
        end
      endcase

      counters_ok[c] = (u_dut.state_r[c] == ST_IDLE)
          || (total_cycles_r[c] == seq_cycles_r[c] + theta_cycles_r[c]
              && waited_r[c] >= job_wait_r[c]
              && job_cycles_r[c] >= job_wait_r[c]
              && SUM_W'(seq_cycles_r[c])
                  <= SUM_W'(jobs_done_r[c]) * SUM_W'(JOB_BOUND + 1) + SUM_W'(job_cycles_r[c])
                      + SUM_W'(waited_r[c] - job_wait_r[c])
              && SUM_W'(waited_r[c] - job_wait_r[c])
                  <= SUM_W'(places_done(u_dut.kind_r[c], u_dut.level_r[c], u_dut.span_r[c],
                      seq_order_r[c], full_r[c], u_dut.state_r[c] == ST_THETA)) * SUM_W'(PAIR_WAIT)
              && (job_wait_r[c] == '0
                  || (u_dut.kind_r[c] == QR_PLACE && u_dut.state_r[c] != ST_THETA))
              && 32'(job_wait_r[c]) <= PAIR_WAIT
              && 32'(eff_cycles[c]) <= JOB_BOUND
              && theta_cycles_r[c] <= SEQ_W'(THETA_WAIT)
              && jobs_done_r[c] == job_index(u_dut.kind_r[c], u_dut.level_r[c], u_dut.span_r[c],
                  seq_order_r[c], full_r[c]) + JOBS_W'(u_dut.state_r[c] == ST_THETA)
              && (seq_order_r[c] == order_r[c]
                  || (u_dut.kind_r[c] == QR_RESET && !full_r[c] && u_dut.state_r[c] != ST_THETA))
              && seq_order_r[c] >= QR_LEVEL_W'(1) && seq_order_r[c] <= QR_LEVEL_W'(ORDER_MAX)
              && (u_dut.state_r[c] != ST_THETA || job_cycles_r[c] == '0)
              && (theta_cycles_r[c] == '0 || u_dut.state_r[c] == ST_THETA
                  || u_dut.kind_r[c] == QR_RESET));
    end

    pair_tokens = (PAIR_CREDIT_W + 3)'(u_dut.pair_credit_r)
        + (PAIR_CREDIT_W + 3)'(pick_place) + (PAIR_CREDIT_W + 3)'(cur_place)
        + (PAIR_CREDIT_W + 3)'(push_r[0]) + (PAIR_CREDIT_W + 3)'(push_r[1])
        + (PAIR_CREDIT_W + 3)'(fifo_count_r);
    for (int c = 0; c < CONTEXTS; c++) begin
      pair_tokens = pair_tokens + (PAIR_CREDIT_W + 3)'(u_dut.granted_r[c]);
    end
  end

  // the context of a pair on its way to the FIFO is still in the job after its place
  function automatic logic push_fresh(logic [CTX_IDX_W-1:0] ctx, int age);
    logic [2:0] kind;
    kind = u_dut.kind_r[ctx];
    return (kind == QR_PLACE && u_dut.state_r[ctx] == ST_ISSUED && ret_valid_r[age]
            && ret_ctx_r[age] == ctx)
        || (kind == QR_LOAD && u_dut.state_r[ctx] != ST_IDLE && u_dut.state_r[ctx] != ST_THETA
            && 32'(job_cycles_r[ctx]) <= age + 1);
  endfunction

  // The places waiting for a slot are queued in the unit, and each grant serves the head. While
  // a place waits no slot is free, and a held slot frees within GAP cycles. A granted place
  // issues within its job bound, its pair reaches the FIFO two cycles later, and the head of the
  // FIFO is taken within PAIR_TAKE cycles.
  logic [SEQ_W-1:0]                     gap_r;
  logic [SEQ_W-1:0]                     starve_r;
  logic [SEQ_W-1:0]                     cur_age_r;
  logic [1:0][SEQ_W-1:0]                push_age_r;
  logic [CONTEXTS-1:0]                  in_queue;
  logic [CONTEXTS-1:0][CTX_IDX_W:0]     queue_pos;
  logic [CONTEXTS-1:0][CTX_IDX_W-1:0]   queue_ctx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= '0;
      starve_r <= '0;
    end else begin
      if (u_dut.grant_head || u_dut.wait_count_r == '0) begin
        gap_r <= '0;
      end else if (gap_r != '1) begin
        gap_r <= gap_r + 1'b1;
      end
      if (u_dut.pair_credit_r != '0) begin
        starve_r <= '0;
      end else if (starve_r != '1) begin
        starve_r <= starve_r + 1'b1;
      end
    end
    cur_age_r <= eff_cycles[CTX_IDX_W'(u_dut.pick_r.ctx)] + 1'b1;
    push_age_r <= {push_age_r[0] + 1'b1, cur_age_r + 1'b1};
  end

  always_comb begin
    for (int i = 0; i < CONTEXTS; i++) begin
      queue_ctx[i] = u_dut.wait_ctx_r[(32'(u_dut.wait_head_r) + i) % CONTEXTS];
    end
    for (int c = 0; c < CONTEXTS; c++) begin
      in_queue[c] = 1'b0;
      queue_pos[c] = '0;
      for (int i = CONTEXTS - 1; i >= 0; i--) begin
        if (32'(u_dut.wait_count_r) > i && queue_ctx[i] == CTX_IDX_W'(c)) begin
          in_queue[c] = 1'b1;
          queue_pos[c] = (CTX_IDX_W + 1)'(i);
        end
      end
    end
  end

  always_comb begin
    if (started) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        assert (tokens[c] == 2'(u_dut.state_r[c] == ST_ISSUED));
        assert (record_ok[c]);
        assert (counters_ok[c]);
        assert (order_r[c] >= QR_LEVEL_W'(1) && order_r[c] <= QR_LEVEL_W'(ORDER_MAX));
        assert (block_len_r[c] >= BLOCK_CNT_W'(1) && block_len_r[c] <= BLOCK_CNT_W'(BLOCK_MAX));
      end
      for (int i = 0; i < LATENCY; i++) begin
        assert (!ret_valid_r[i] || 32'(ret_ctx_r[i]) < CONTEXTS);
      end
      for (int i = 0; i < 2; i++) begin
        assert (!push_r[i] || (32'(push_ctx_r[i]) < CONTEXTS && push_fresh(push_ctx_r[i], i)));
      end
      assert (32'(u_dut.rr_r) < CONTEXTS);
      for (int c = 0; c < CONTEXTS; c++) begin
        assert (place_tokens[c] <= 2'd1);
        assert (!(u_dut.ready[c] && u_dut.kind_r[c] == QR_PLACE) || place_tokens[c] == '0);
        assert (u_dut.pick_valid_r || !u_dut.eligible[c] || eff_cycles[c] == '0);
        if (u_dut.eligible[c]) begin
          assert (32'(passed_r[c]) + 32'(distance[c]) <= CONTEXTS - 1);
          assert (32'(eff_cycles[c]) <= 32'(passed_r[c]) * SLOT + 32'(since_pick_r));
        end
        if (in_pick[c]) begin
          assert (32'(passed_r[c]) <= CONTEXTS - 1);
          assert (32'(eff_cycles[c]) <= (32'(passed_r[c]) + 1) * SLOT + 32'(since_pick_r));
        end
        if (waiting[c]) begin
          assert (eff_cycles[c] == '0 && passed_r[c] == '0);
        end
        assert (slot_cycles_r[c] == job_wait_r[c] || (!waiting[c] && slot_cycles_r[c] == '0));
      end
      assert (!u_dut.pick_valid_r || !u_dut.cur_valid_r
          || 32'(since_pick_r) <= 32'(u_dut.cur_pair_r));
      assert (!u_dut.pick_valid_r || u_dut.cur_valid_r || 32'(since_pick_r) <= SLOT - 1);
      assert (!u_dut.pick_valid_r || 32'(u_dut.pick_r.ctx) < CONTEXTS);
      assert (!u_dut.cur_valid_r || 32'(u_dut.cur_r.ctx) < CONTEXTS);
      assert (!u_dut.cur_valid_r || (u_dut.cur_r.order == order_r[u_dut.cur_r.ctx[CTX_IDX_W-1:0]]
          && job_ok(u_dut.cur_r.kind, u_dut.cur_r.level, u_dut.cur_r.span, u_dut.cur_r.order)));
      assert (!u_dut.cur_valid_r || u_dut.cur_pair_r + u_dut.cur_pair_r < u_dut.cur_count);

      // slot accounting and the wait queue
      assert (32'(pair_tokens) == PAIR_SLOTS);
      assert (32'(u_dut.wait_count_r) <= CONTEXTS);
      assert (32'(u_dut.wait_head_r) < CONTEXTS && 32'(u_dut.wait_tail_r) < CONTEXTS);
      assert (32'(u_dut.wait_tail_r)
          == (32'(u_dut.wait_head_r) + 32'(u_dut.wait_count_r)) % CONTEXTS);
      for (int i = 0; i < CONTEXTS; i++) begin
        if (32'(u_dut.wait_count_r) > i) begin
          assert (32'(queue_ctx[i]) < CONTEXTS && waiting[queue_ctx[i]]);
          for (int j = i + 1; j < CONTEXTS; j++) begin
            assert (32'(u_dut.wait_count_r) <= j || queue_ctx[i] != queue_ctx[j]);
          end
        end
      end
      for (int c = 0; c < CONTEXTS; c++) begin
        assert (!waiting[c] || in_queue[c]);
        assert (!u_dut.granted_r[c] || (u_dut.ready[c] && u_dut.kind_r[c] == QR_PLACE));
      end

      // slot wait progress
      assert (u_dut.wait_count_r == '0 || gap_r <= starve_r);
      assert (32'(starve_r) <= GAP - 1);
      assert (fifo_count_r == '0 || 32'(head_age_r) <= PAIR_TAKE - 1);
      assert (u_dut.pair_credit_r != '0 || fifo_count_r == '0
          || 32'(starve_r) <= JOB_BOUND - 1 + 32'(head_age_r));
      if (u_dut.pair_credit_r == '0) begin
        for (int c = 0; c < CONTEXTS; c++) begin
          assert (!u_dut.granted_r[c] || starve_r <= eff_cycles[c]);
        end
        assert (!pick_place || starve_r <= eff_cycles[CTX_IDX_W'(u_dut.pick_r.ctx)]);
        assert (!cur_place || starve_r <= cur_age_r);
        assert (!push_r[0] || starve_r <= push_age_r[0]);
        assert (!push_r[1] || starve_r <= push_age_r[1]);
      end
      assert (!cur_place || 32'(cur_age_r) <= JOB_BOUND - 4);
      assert (!push_r[0] || 32'(push_age_r[0]) <= JOB_BOUND - 3);
      assert (!push_r[1] || 32'(push_age_r[1]) <= JOB_BOUND - 2);
      for (int c = 0; c < CONTEXTS; c++) begin
        if (waiting[c]) begin
          assert (32'(job_wait_r[c]) + 32'(queue_pos[c]) * GAP
              <= (CONTEXTS - 1) * GAP + 32'(gap_r));
        end
      end
    end
  end

  // a late theta return, a job held behind the other context, a complete block end, a load
  // made ready by the issue of its place, a picked job held by a window read, and a block end
  // that takes a new order
  always_comb begin
    if (i_rst_n && started) begin
      cover (theta_take && theta_cycles_r[0] >= SEQ_W'(3));
      cover (32'(job_cycles_r[0]) >= 5);
      cover (job_end[0] && !full_r[0] && u_dut.kind_r[0] == QR_RESET);
      cover (vec_op.valid && vec_op.kind == QR_PLACE && vec_op.level < vec_op.order);
      cover (read_pending_r && u_dut.pick_valid_r && !u_dut.cur_valid_r);
      cover (theta_take && i_theta_ctx == '0 && i_order[0] != order_r[0]);
    end
  end

  // a waiting place granted a freed slot, run with one slot to keep the cover short
  always_comb begin
    if (i_rst_n && started && COVER_WAIT) begin
      cover (u_dut.grant_head);
    end
  end

endmodule

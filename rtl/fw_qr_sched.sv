module fw_qr_sched
  import fw_pkg::*;
#(
    parameter int CONTEXTS = 4,
    parameter int PAIR_SLOTS = 4,
    parameter int ORDER_MAX = MAX_ORDER,
    parameter int RET_LATENCY = 40,
    localparam int CTX_IDX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // per-context model size
    input logic [CONTEXTS-1:0][QR_LEVEL_W-1:0]  i_order,
    input logic [CONTEXTS-1:0][BLOCK_CNT_W-1:0] i_block_len,

    // sequence starts, an update or a full reset
    input logic                 i_start_valid,
    input logic [CTX_IDX_W-1:0] i_start_ctx,
    input logic                 i_start_reset,

    // block end
    output logic [CONTEXTS-1:0] o_wait_theta,
    input  logic                i_theta_take,
    input  logic [CTX_IDX_W-1:0] i_theta_ctx,
    output logic                o_reset_issued,
    output logic [CTX_IDX_W-1:0] o_reset_ctx,

    // context state
    output logic [CONTEXTS-1:0]                  o_busy,
    output logic [CONTEXTS-1:0]                  o_solving,
    output logic [CONTEXTS-1:0][BLOCK_CNT_W-1:0] o_count,

    // issue
    input  logic   i_hold,
    input  logic   i_pair_pop,
    output logic   o_quiet,
    output qr_op_t o_vec_op,
    output qr_op_t o_rot_a_op,
    output qr_op_t o_rot_b_op,

    // last operation of a job leaves the pipelines
    input logic                 i_ret_valid,
    input logic [CTX_IDX_W-1:0] i_ret_ctx
);

  localparam int PAIR_CREDIT_W = $clog2(PAIR_SLOTS + 1);
  localparam int WAIT_CNT_W = $clog2(CONTEXTS + 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_READY,
    ST_ISSUED,
    ST_THETA
  } ctx_state_e;

  typedef struct packed {
    logic [CTX_W-1:0]      ctx;
    qr_job_e               kind;
    logic [QR_LEVEL_W-1:0] level;
    logic [QR_LEVEL_W-1:0] span;
    logic [QR_LEVEL_W-1:0] order;
  } job_t;

  // per-context job
  ctx_state_e                        state_r [CONTEXTS];
  qr_job_e                           kind_r  [CONTEXTS];
  logic       [    QR_LEVEL_W-1:0]   level_r [CONTEXTS];
  logic       [    QR_LEVEL_W-1:0]   span_r  [CONTEXTS];
  logic       [   BLOCK_CNT_W-1:0]   count_r [CONTEXTS];

  // round-robin pick
  logic       [      CONTEXTS-1:0]   ready;
  logic       [      CONTEXTS-1:0]   eligible;
  logic       [     CTX_IDX_W-1:0]   rr_r;
  logic                              pick_found;
  logic       [     CTX_IDX_W-1:0]   pick_ctx;
  logic                              pick_valid_r;
  job_t                              pick_r;
  logic                              pick_load;

  // pair slots, granted to places in the order they become ready
  logic       [ PAIR_CREDIT_W-1:0]   pair_credit_r;
  logic       [      CONTEXTS-1:0]   granted_r;
  logic       [     CTX_IDX_W-1:0]   wait_ctx_r [CONTEXTS];
  logic       [     CTX_IDX_W-1:0]   wait_head_r;
  logic       [     CTX_IDX_W-1:0]   wait_tail_r;
  logic       [    WAIT_CNT_W-1:0]   wait_count_r;
  logic                              place_ready;
  logic                              grant_head;
  logic                              grant_new;
  logic                              wait_push;

  // issuer
  logic                              start_job;
  logic                              cur_valid_r;
  job_t                              cur_r;
  logic                              cur_slot_r;
  logic       [    QR_LEVEL_W-1:0]   cur_pair_r;
  logic       [    QR_LEVEL_W-1:0]   cur_count;
  logic                              cur_last_pair;
  logic       [    QR_LEVEL_W-1:0]   q_a;
  logic       [    QR_LEVEL_W-1:0]   q_b;
  logic                              chain_next;

  // successor of a retired job
  logic       [     CTX_IDX_W-1:0]   ret_ctx;
  qr_job_e                           ret_kind;
  logic       [    QR_LEVEL_W-1:0]   ret_level;
  logic       [    QR_LEVEL_W-1:0]   ret_span;
  logic       [    QR_LEVEL_W-1:0]   ret_order;
  logic       [   BLOCK_CNT_W-1:0]   ret_count_up;
  ctx_state_e                        next_state;
  qr_job_e                           next_kind;
  logic       [    QR_LEVEL_W-1:0]   next_level;
  logic       [    QR_LEVEL_W-1:0]   next_span;
  logic                              next_count_up;

  // The next reset row, and the load after a place, become ready when the job before them
  // issues. Neither reads what that job writes.
  function automatic logic chained(input qr_job_e kind, input logic [QR_LEVEL_W-1:0] level,
                                   input logic [QR_LEVEL_W-1:0] order);
    return (kind inside {QR_RESET, QR_PLACE}) && (level < order);
  endfunction

  function automatic logic [QR_LEVEL_W-1:0] rotations(
      input qr_job_e kind, input logic [QR_LEVEL_W-1:0] level, input logic [QR_LEVEL_W-1:0] span,
      input logic [QR_LEVEL_W-1:0] order);
    case (kind)
      QR_UPDATE, QR_LOAD: return order - level + QR_LEVEL_W'(1);
      QR_SOLVE: return span - level + QR_LEVEL_W'(1);
      default: return QR_LEVEL_W'(1);
    endcase
  endfunction

  // contexts with a job to issue
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ready
    assign ready[c] = (state_r[c] == ST_READY);
    assign eligible[c] = ready[c] && ((kind_r[c] != QR_PLACE) || granted_r[c]);
  end

  // first eligible context at or after the round-robin pointer
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    logic [2*CONTEXTS-1:0] doubled;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [CONTEXTS-1:0] rotated;
    logic [CTX_IDX_W:0] offset;
    logic [CTX_IDX_W+1:0] wrapped;
    doubled = {eligible, eligible} >> rr_r;
    rotated = doubled[CONTEXTS-1:0];
    pick_found = (rotated != '0);
    offset = '0;
    for (int i = CONTEXTS - 1; i >= 0; i--) begin
      if (rotated[i]) begin
        offset = (CTX_IDX_W + 1)'(i);
      end
    end
    wrapped = (CTX_IDX_W + 2)'(rr_r) + (CTX_IDX_W + 2)'(offset);
    if (wrapped >= (CTX_IDX_W + 2)'(CONTEXTS)) begin
      wrapped = wrapped - (CTX_IDX_W + 2)'(CONTEXTS);
    end
    pick_ctx = CTX_IDX_W'(wrapped);
  end

  assign pick_load = pick_found && (!pick_valid_r || start_job);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
      rr_r <= '0;
    end else begin
      if (pick_load) begin
        pick_valid_r <= 1'b1;
        rr_r <= (pick_ctx == CTX_IDX_W'(CONTEXTS - 1)) ? '0 : pick_ctx + 1'b1;
      end else if (start_job) begin
        pick_valid_r <= 1'b0;
      end
    end
  end

  // A place takes its pair slot when it becomes ready, or joins the wait queue when no slot is
  // free. A freed slot goes to the head of the queue, so the round-robin pick never lets a later
  // place take the slot of one that waits.
  assign place_ready = i_ret_valid && (next_state == ST_READY) && (next_kind == QR_PLACE);
  assign grant_head = (wait_count_r != '0) && (pair_credit_r != '0);
  assign grant_new = place_ready && (wait_count_r == '0) && (pair_credit_r != '0);
  assign wait_push = place_ready && !grant_new;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_credit_r <= PAIR_CREDIT_W'(PAIR_SLOTS);
      granted_r <= '0;
      wait_head_r <= '0;
      wait_tail_r <= '0;
      wait_count_r <= '0;
    end else begin
      if ((grant_head || grant_new) && !i_pair_pop) begin
        pair_credit_r <= pair_credit_r - 1'b1;
      end else if (!(grant_head || grant_new) && i_pair_pop) begin
        pair_credit_r <= pair_credit_r + 1'b1;
      end

      if (pick_load) begin
        granted_r[pick_ctx] <= 1'b0;
      end
      if (grant_new) begin
        granted_r[ret_ctx] <= 1'b1;
      end
      if (grant_head) begin
        granted_r[wait_ctx_r[wait_head_r]] <= 1'b1;
        wait_head_r <= (wait_head_r == CTX_IDX_W'(CONTEXTS - 1)) ? '0 : wait_head_r + 1'b1;
      end

      if (wait_push) begin
        wait_tail_r <= (wait_tail_r == CTX_IDX_W'(CONTEXTS - 1)) ? '0 : wait_tail_r + 1'b1;
      end
      if (wait_push && !grant_head) begin
        wait_count_r <= wait_count_r + 1'b1;
      end else if (!wait_push && grant_head) begin
        wait_count_r <= wait_count_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wait_push) begin
      wait_ctx_r[wait_tail_r] <= ret_ctx;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_load) begin
      pick_r.ctx <= CTX_W'(pick_ctx);
      pick_r.kind <= kind_r[pick_ctx];
      pick_r.level <= level_r[pick_ctx];
      pick_r.span <= span_r[pick_ctx];
      pick_r.order <= i_order[pick_ctx];
    end
  end

  // one job at a time, its vectoring overlapping the last rotation pair of the one before
  assign cur_count = rotations(cur_r.kind, cur_r.level, cur_r.span, cur_r.order);
  assign cur_last_pair = (cur_pair_r + cur_pair_r + QR_LEVEL_W'(2)) >= cur_count;
  assign start_job = pick_valid_r && !i_hold && (!cur_valid_r || cur_last_pair);
  assign chain_next = chained(pick_r.kind, pick_r.level, pick_r.order);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
      cur_slot_r <= 1'b0;
      cur_pair_r <= '0;
    end else begin
      if (start_job) begin
        cur_valid_r <= 1'b1;
        cur_slot_r <= !cur_slot_r;
        cur_pair_r <= '0;
      end else if (cur_valid_r) begin
        if (cur_last_pair) begin
          cur_valid_r <= 1'b0;
        end else begin
          cur_pair_r <= cur_pair_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_job) begin
      cur_r <= pick_r;
    end
  end

  // operations of this cycle
  assign q_a = cur_pair_r + cur_pair_r;
  assign q_b = q_a + QR_LEVEL_W'(1);

  always_comb begin
    o_vec_op = '0;
    o_vec_op.valid = start_job;
    o_vec_op.ctx = pick_r.ctx;
    o_vec_op.kind = pick_r.kind;
    o_vec_op.level = pick_r.level;
    o_vec_op.span = pick_r.span;
    o_vec_op.order = pick_r.order;
    o_vec_op.slot = !cur_slot_r;

    o_rot_a_op = '0;
    o_rot_a_op.valid = cur_valid_r;
    o_rot_a_op.ctx = cur_r.ctx;
    o_rot_a_op.kind = cur_r.kind;
    o_rot_a_op.level = cur_r.level;
    o_rot_a_op.span = cur_r.span;
    o_rot_a_op.order = cur_r.order;
    o_rot_a_op.q = QR_Q_W'(q_a);
    o_rot_a_op.slot = cur_slot_r;
    o_rot_a_op.last = cur_valid_r && (q_b >= cur_count)
        && !chained(cur_r.kind, cur_r.level, cur_r.order);

    o_rot_b_op = o_rot_a_op;
    o_rot_b_op.valid = cur_valid_r && (q_b < cur_count);
    o_rot_b_op.q = QR_Q_W'(q_b);
    o_rot_b_op.last = o_rot_b_op.valid && (q_b + QR_LEVEL_W'(1) >= cur_count)
        && !chained(cur_r.kind, cur_r.level, cur_r.order);
  end

  assign o_quiet = !start_job && !cur_valid_r;
  assign o_reset_issued = start_job && (pick_r.kind == QR_RESET) && !chain_next;
  assign o_reset_ctx = CTX_IDX_W'(pick_r.ctx);

  // successor of the job whose last operation retired
  assign ret_ctx = i_ret_ctx;
  assign ret_kind = kind_r[ret_ctx];
  assign ret_level = level_r[ret_ctx];
  assign ret_span = span_r[ret_ctx];
  assign ret_order = i_order[ret_ctx];
  assign ret_count_up = count_r[ret_ctx] + 1'b1;

  always_comb begin
    next_state = ST_READY;
    next_kind = ret_kind;
    next_level = ret_level;
    next_span = ret_span;
    next_count_up = 1'b0;
    case (ret_kind)
      QR_UPDATE: begin
        if (ret_level < ret_order) begin
          next_level = ret_level + 1'b1;
        end else begin
          next_count_up = 1'b1;
          if (ret_count_up >= i_block_len[ret_ctx]) begin
            next_kind = QR_LOAD;
            next_level = ret_order;
          end else begin
            next_state = ST_IDLE;
          end
        end
      end
      QR_LOAD: begin
        next_span = ret_order - ret_level + 1'b1;
        if (ret_level == ret_order) begin
          next_kind = QR_PLACE;
          next_level = QR_LEVEL_W'(1);
        end else begin
          next_kind = QR_SOLVE;
          next_level = QR_LEVEL_W'(1);
        end
      end
      QR_SOLVE: begin
        if (ret_level + QR_LEVEL_W'(1) < ret_span) begin
          next_level = ret_level + 1'b1;
        end else begin
          next_kind = QR_PLACE;
          next_level = ret_span;
        end
      end
      QR_PLACE: begin
        next_state = ST_THETA;
      end
      default: begin
        next_state = ST_IDLE;
      end
    endcase
  end

  // context state, the three writers never meet on one context
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        state_r[c] <= ST_IDLE;
        kind_r[c]  <= QR_RESET;
        level_r[c] <= QR_LEVEL_W'(1);
        span_r[c]  <= '0;
        count_r[c] <= '0;
      end
    end else begin
      if (pick_load) begin
        state_r[pick_ctx] <= ST_ISSUED;
      end
      if (start_job && chain_next) begin
        state_r[CTX_IDX_W'(pick_r.ctx)] <= ST_READY;
        if (pick_r.kind == QR_PLACE) begin
          kind_r[CTX_IDX_W'(pick_r.ctx)]  <= QR_LOAD;
          level_r[CTX_IDX_W'(pick_r.ctx)] <= pick_r.order - pick_r.level;
        end else begin
          level_r[CTX_IDX_W'(pick_r.ctx)] <= pick_r.level + 1'b1;
        end
      end
      if (i_ret_valid) begin
        state_r[ret_ctx] <= next_state;
        kind_r[ret_ctx]  <= next_kind;
        level_r[ret_ctx] <= next_level;
        span_r[ret_ctx]  <= next_span;
        if (next_count_up) begin
          count_r[ret_ctx] <= ret_count_up;
        end
      end
      if (i_start_valid) begin
        state_r[i_start_ctx] <= ST_READY;
        kind_r[i_start_ctx]  <= i_start_reset ? QR_RESET : QR_UPDATE;
        level_r[i_start_ctx] <= QR_LEVEL_W'(1);
        if (i_start_reset) begin
          count_r[i_start_ctx] <= '0;
        end
      end
      if (i_theta_take) begin
        state_r[i_theta_ctx] <= ST_READY;
        kind_r[i_theta_ctx]  <= QR_RESET;
        level_r[i_theta_ctx] <= QR_LEVEL_W'(1);
        count_r[i_theta_ctx] <= '0;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      o_wait_theta[c] = (state_r[c] == ST_THETA);
      o_busy[c] = (state_r[c] != ST_IDLE);
      o_solving[c] = (state_r[c] == ST_THETA)
          || ((state_r[c] != ST_IDLE) && (kind_r[c] inside {QR_LOAD, QR_SOLVE, QR_PLACE}))
          || ((state_r[c] != ST_IDLE) && (kind_r[c] == QR_UPDATE)
              && (count_r[c] + 1'b1 >= i_block_len[c]));
      o_count[c] = count_r[c];
    end
  end

`ifndef SYNTHESIS
  // theta returns within THETA_RETURN cycles of the last place, but its take also waits for
  // the block reset of every context ahead of it in the theta queue, because fw_qrarr holds
  // one reset's theta until its last row has issued, and each row issues within a round of the
  // other contexts
  localparam int THETA_RETURN = 200;
  localparam int RESET_HOLD = ORDER_MAX * (CONTEXTS + 2) * ((ORDER_MAX + 1) / 2 + 2) + 5;
  localparam int THETA_WAIT = THETA_RETURN + (CONTEXTS - 1) * RESET_HOLD;
  localparam int JOB_BOUND = qr_job_bound(CONTEXTS, ORDER_MAX, RET_LATENCY);
  localparam int SEQ_W = 20;

  localparam int PAIR_WAIT = qr_pair_wait(CONTEXTS, ORDER_MAX, RET_LATENCY, QR_PAIR_TAKE);

  // cycles of the running sequence; the order of the sequence is the larger of the one it
  // started with and the current one, because a model commit taken at the block end changes
  // the order of the reset
  logic [SEQ_W-1:0] seq_cycles_r[CONTEXTS];
  logic [SEQ_W-1:0] theta_cycles_r[CONTEXTS];
  logic [SEQ_W-1:0] total_cycles_r[CONTEXTS];
  logic [QR_LEVEL_W-1:0] seq_order_r[CONTEXTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        seq_cycles_r[c] <= '0;
        theta_cycles_r[c] <= '0;
        total_cycles_r[c] <= '0;
        seq_order_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (state_r[c] == ST_IDLE) begin
          seq_cycles_r[c] <= '0;
          theta_cycles_r[c] <= '0;
          total_cycles_r[c] <= '0;
          seq_order_r[c] <= i_order[c];
        end else begin
          if (i_order[c] > seq_order_r[c]) begin
            seq_order_r[c] <= i_order[c];
          end
          if (state_r[c] == ST_THETA) begin
            if (theta_cycles_r[c] != '1) begin
              theta_cycles_r[c] <= theta_cycles_r[c] + 1'b1;
            end
          end else if (seq_cycles_r[c] != '1) begin
            seq_cycles_r[c] <= seq_cycles_r[c] + 1'b1;
          end
          if (total_cycles_r[c] != '1) begin
            total_cycles_r[c] <= total_cycles_r[c] + 1'b1;
          end
        end
      end
    end
  end

  // cycles of the current job since it may issue
  logic [SEQ_W-1:0] job_cycles_r[CONTEXTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        job_cycles_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if ((i_start_valid && i_start_ctx == CTX_IDX_W'(c))
            || (i_theta_take && i_theta_ctx == CTX_IDX_W'(c))
            || (i_ret_valid && i_ret_ctx == CTX_IDX_W'(c))
            || (start_job && chain_next && CTX_IDX_W'(pick_r.ctx) == CTX_IDX_W'(c))
            || state_r[c] == ST_IDLE || state_r[c] == ST_THETA) begin
          job_cycles_r[c] <= '0;
        end else if (job_cycles_r[c] != '1) begin
          job_cycles_r[c] <= job_cycles_r[c] + 1'b1;
        end
      end
    end
  end

  // cycles a ready place has waited for its pair slot
  logic [SEQ_W-1:0] slot_cycles_r[CONTEXTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        slot_cycles_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (!ready[c] || kind_r[c] != QR_PLACE || granted_r[c]) begin
          slot_cycles_r[c] <= '0;
        end else if (slot_cycles_r[c] != '1) begin
          slot_cycles_r[c] <= slot_cycles_r[c] + 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_bound
    logic [QR_LEVEL_W-1:0] seq_order;
    int sequence_bound;

    assign seq_order = (i_order[c] > seq_order_r[c]) ? i_order[c] : seq_order_r[c];
    assign sequence_bound = qr_bound(int'(seq_order), CONTEXTS, ORDER_MAX, RET_LATENCY)
        + int'(seq_order) * PAIR_WAIT;

    slot_within_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(slot_cycles_r[c]) <= PAIR_WAIT);

    job_within_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(job_cycles_r[c]) <= JOB_BOUND + ((kind_r[c] == QR_PLACE) ? PAIR_WAIT : 0));

    sequence_within_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(seq_cycles_r[c]) <= sequence_bound);

    theta_within_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(theta_cycles_r[c]) <= THETA_WAIT);

    block_end_within_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(total_cycles_r[c]) <= sequence_bound + THETA_WAIT);
  end

  start_only_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start_valid |-> state_r[i_start_ctx] == ST_IDLE);

  theta_only_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_theta_take |-> state_r[i_theta_ctx] == ST_THETA);

  retire_only_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ret_valid |-> state_r[i_ret_ctx] == ST_ISSUED);

  pair_credit_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pair_credit_r <= PAIR_CREDIT_W'(PAIR_SLOTS));

  wait_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(wait_count_r) <= CONTEXTS);

  // slot grants in queue order
  grant_new_only_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant_new |-> wait_count_r == '0);

  wait_push_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wait_push |-> 32'(wait_count_r) < CONTEXTS);

  wait_head_is_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wait_count_r != '0 |-> ready[wait_ctx_r[wait_head_r]]
        && kind_r[wait_ctx_r[wait_head_r]] == QR_PLACE && !granted_r[wait_ctx_r[wait_head_r]]);

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_grant
    granted_only_ready_place :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      granted_r[c] |-> ready[c] && kind_r[c] == QR_PLACE);

    wait_head_oldest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ready[c] && kind_r[c] == QR_PLACE && !granted_r[c]
          |-> wait_count_r != '0 && slot_cycles_r[wait_ctx_r[wait_head_r]] >= slot_cycles_r[c]);
  end

`endif

  // The formal cover task reads these with FORMAL defined, because its front end also defines
  // SYNTHESIS and cannot read the implications above.
`ifdef SYNTHESIS
`ifdef FORMAL
`define FW_QR_SCHED_COVERS
`endif
`else
`define FW_QR_SCHED_COVERS
`endif

`ifdef FW_QR_SCHED_COVERS
  // deep waits
  wait_two_deep :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wait_count_r) >= 2);

  wait_head_wraps :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    grant_head && wait_head_r == CTX_IDX_W'(CONTEXTS - 1));

  grant_head_with_push :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) grant_head && wait_push);
`undef FW_QR_SCHED_COVERS
`endif

endmodule

module fw_gate_hist
  import fw_pkg::*;
#(
    localparam int CUTS     = MAX_GATES - 1,
    localparam int SLOT_W   = $clog2(MAX_GATES),
    localparam int WINDOW_W = $clog2(WINDOW_MAX)
) (
    input logic i_clk,
    input logic i_rst_n,

    // one request per frame or abort
    input  logic                  i_req_valid,
    output logic                  o_req_ready,
    input  logic                  i_req_clear,
    input  logic                  i_req_admit,
    input  logic [HIST_BIN_W-1:0] i_req_bin,
    input  logic [     ACC_W-1:0] i_req_weight,
    input  logic                  i_req_descend,
    input  logic [    SLOT_W-1:0] i_req_cuts,
    input  logic                  i_req_single,
    input  logic [    SLOT_W:0]   i_req_gates,
    input  logic [          15:0] i_req_fraction,
    input  logic [    WINDOW_W:0] i_req_window,

    // result, held until the next request
    output logic                                 o_done,
    output logic                                 o_learning,
    output logic [CUTS-1:0][HIST_BIN_W-1:0]      o_cut
);

  localparam int NODE_IDX_W = HIST_BIN_W + 1;
  localparam int ENTRY_W = HIST_BIN_W + ACC_W;
  localparam int TOTAL_LO_W = HIST_NODE_W / 2;
  localparam int TOTAL_HI_W = HIST_NODE_W - TOTAL_LO_W;
  localparam int WALK_STEPS = HIST_BIN_W;
  localparam int STEP_W = $clog2(WALK_STEPS);
  localparam int LEVEL_W = $clog2(HIST_BIN_W);
  localparam int FRACTION_W = 16;
  localparam int PART_W = 16;
  localparam int PARTS = 4;
  localparam int PRODUCT_W = 2 * PART_W;
  localparam int HALF_SUM_W = PRODUCT_W + PART_W + 1;
  localparam int MUL_DEPTH = 4;

  // Q[G][i] = floor(i * 2^16 / G) is stepped from i to i + 1 by adding floor(2^16 / G) with
  // the remainder 2^16 mod G carried, so only a per-G constant table is needed and no wide ROM
  // is inferred.
  function automatic logic [MAX_GATES:0][FRACTION_W-1:0] build_step_quotient();
    logic [MAX_GATES:0][FRACTION_W-1:0] table_q;
    table_q = '0;
    for (int g = 2; g <= MAX_GATES; g++) begin
      table_q[g] = FRACTION_W'((1 << FRACTION_W) / g);
    end
    return table_q;
  endfunction

  function automatic logic [MAX_GATES:0][SLOT_W:0] build_step_remainder();
    logic [MAX_GATES:0][SLOT_W:0] table_r;
    table_r = '0;
    for (int g = 2; g <= MAX_GATES; g++) begin
      table_r[g] = (SLOT_W + 1)'((1 << FRACTION_W) % g);
    end
    return table_r;
  endfunction

  localparam logic [MAX_GATES:0][FRACTION_W-1:0] STEP_QUOTIENT = build_step_quotient();
  localparam logic [MAX_GATES:0][SLOT_W:0] STEP_REMAINDER = build_step_remainder();

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_OLD,
    ST_REMOVE,
    ST_REMOVE_DRAIN,
    ST_ADD,
    ST_ADD_DRAIN,
    ST_TARGET,
    ST_DESCEND,
    ST_FINISH
  } state_e;

  state_e                                    state_r;
  logic                                      take;

  // request copy
  logic                                      admit_r;
  logic                                      remove_r;
  logic                                      descend_r;
  logic        [          HIST_BIN_W-1:0]    bin_r;
  logic        [               ACC_W-1:0]    weight_r;
  logic        [              SLOT_W-1:0]    cuts_r;
  logic                                      single_r;
  logic        [                SLOT_W:0]    gates_r;
  logic        [          FRACTION_W-1:0]    fraction_r;
  logic        [            WINDOW_W:0]      window_r;

  // learning window
  logic        [            WINDOW_W:0]      count_r;
  logic        [          WINDOW_W-1:0]      write_ptr_r;
  logic        [         HIST_NODE_W-1:0]    total_r;
  logic        [          TOTAL_LO_W-1:0]    total_lo_r;
  logic        [          TOTAL_HI_W-1:0]    total_hi_r;
  logic        [          TOTAL_HI_W-1:0]    total_hi_add_r;
  logic                                      total_carry_r;
  logic                                      total_hi_due_r;
  logic                                      total_sub;
  logic                                      total_step;
  logic        [         HIST_NODE_W-1:0]    total_operand;
  logic        [            TOTAL_LO_W:0]    total_lo_sum;
  logic                                      window_rd_en;
  logic        [          WINDOW_W-1:0]      window_rd_addr;
  logic        [             ENTRY_W-1:0]    window_rd_data;
  logic                                      window_wr_en;
  logic        [             ENTRY_W-1:0]    window_wr_data;
  logic                                      full;

  // tree nodes 1 to 255, node 256 is the total
  logic        [           HIST_BINS-1:0]    node_known_r;
  logic                                      node_rd_en;
  logic        [          HIST_BIN_W-1:0]    node_rd_addr;
  logic        [         HIST_NODE_W-1:0]    node_rd_data;
  logic        [         HIST_NODE_W-1:0]    node_value;

  // walks
  logic        [          NODE_IDX_W-1:0]    walk_node_r;
  logic        [         HIST_NODE_W-1:0]    walk_delta_r;
  logic        [              STEP_W-1:0]    walk_step_r;
  logic                                      walk_issue;
  logic                                      rmw_read_r;
  logic        [          HIST_BIN_W-1:0]    rmw_read_node_r;
  logic                                      rmw_read_known_r;
  logic                                      rmw_write_r;
  logic        [          HIST_BIN_W-1:0]    rmw_write_node_r;
  logic        [         HIST_NODE_W-1:0]    rmw_write_value_r;
  logic        [                     1:0]    drain_r;

  // targets
  logic        [                SLOT_W:0]    slot_r;
  logic        [              SLOT_W-1:0]    slot;
  logic        [          FRACTION_W-1:0]    fraction;
  logic        [          FRACTION_W-1:0]    equal_quotient_r;
  logic        [                SLOT_W:0]    equal_remainder_r;
  logic        [              SLOT_W+1:0]    remainder_sum;
  logic        [          FRACTION_W-1:0]    mul_fraction_r;
  logic        [           MUL_DEPTH-1:0]    mul_valid_r;
  logic        [MUL_DEPTH-1:0][SLOT_W-1:0]   mul_slot_r;
  logic        [PARTS-1:0][PRODUCT_W-1:0]    mul_part_r;
  logic        [          HALF_SUM_W-1:0]    mul_low_r;
  logic        [          HALF_SUM_W-1:0]    mul_high_r;
  logic        [         HIST_NODE_W-1:0]    mul_target_r;
  logic        [   PARTS*PART_W-1:0]         total_wide;

  // descents
  logic        [             LEVEL_W-1:0]    level_r;
  logic        [          HIST_BIN_W-1:0]    step;
  logic        [                SLOT_W:0]    slot_last;
  logic        [CUTS-1:0][HIST_BIN_W-1:0]    pos_r;
  logic        [CUTS-1:0][HIST_NODE_W-1:0]   rem_r;
  logic                                      probe_issue;
  logic                                      probe_r;
  logic        [              SLOT_W-1:0]    probe_slot_r;
  logic        [          HIST_BIN_W-1:0]    probe_node_r;
  logic        [         HIST_NODE_W-1:0]    probe_rem_r;
  logic                                      probe_known_r;
  logic        [           HIST_NODE_W:0]    probe_diff;
  logic                                      done_r;
  logic                                      learning_r;

  assign o_req_ready = (state_r == ST_IDLE);
  assign take = i_req_valid && o_req_ready;
  assign full = (count_r == i_req_window);
  assign slot = slot_r[SLOT_W-1:0];

  // sequencer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      walk_step_r <= '0;
      drain_r <= '0;
      slot_r <= '0;
      level_r <= '0;
    end else begin
      case (state_r)
        ST_IDLE: begin
          if (take) begin
            state_r <= ST_OLD;
          end
        end
        ST_OLD: begin
          walk_step_r <= '0;
          if (remove_r) begin
            state_r <= ST_REMOVE;
          end else if (admit_r) begin
            state_r <= ST_ADD;
          end else if (descend_r) begin
            state_r <= ST_TARGET;
            slot_r  <= '0;
          end else begin
            state_r <= ST_FINISH;
          end
        end
        ST_REMOVE: begin
          walk_step_r <= walk_step_r + 1'b1;
          if (walk_step_r == STEP_W'(WALK_STEPS - 1)) begin
            state_r <= ST_REMOVE_DRAIN;
            drain_r <= '0;
          end
        end
        ST_REMOVE_DRAIN: begin
          drain_r <= drain_r + 1'b1;
          walk_step_r <= '0;
          if (drain_r == 2'd1) begin
            state_r <= ST_ADD;
          end
        end
        ST_ADD: begin
          walk_step_r <= walk_step_r + 1'b1;
          if (walk_step_r == STEP_W'(WALK_STEPS - 1)) begin
            state_r <= ST_ADD_DRAIN;
            drain_r <= '0;
          end
        end
        ST_ADD_DRAIN: begin
          drain_r <= drain_r + 1'b1;
          if (drain_r == 2'd1) begin
            state_r <= descend_r ? ST_TARGET : ST_FINISH;
            slot_r  <= '0;
          end
        end
        ST_TARGET: begin
          // the last target leaves the multiplier MUL_DEPTH cycles after its issue
          slot_r <= slot_r + 1'b1;
          if (slot_r == {1'b0, cuts_r} + (SLOT_W + 1)'(MUL_DEPTH - 1)) begin
            state_r <= ST_DESCEND;
            slot_r  <= '0;
            level_r <= '0;
          end
        end
        ST_DESCEND: begin
          if (slot_r == slot_last) begin
            slot_r <= '0;
            level_r <= level_r + 1'b1;
            if (level_r == LEVEL_W'(HIST_BIN_W - 1)) begin
              state_r <= ST_FINISH;
            end
          end else begin
            slot_r <= slot_r + 1'b1;
          end
        end
        ST_FINISH: begin
          state_r <= ST_IDLE;
        end
        default: begin
          state_r <= ST_IDLE;
        end
      endcase
    end
  end

  // request copy
  always_ff @(posedge i_clk) begin
    if (take) begin
      admit_r <= i_req_admit;
      remove_r <= i_req_admit && !i_req_clear && full;
      descend_r <= i_req_descend;
      bin_r <= i_req_bin;
      weight_r <= i_req_weight;
      cuts_r <= i_req_cuts;
      single_r <= i_req_single;
      gates_r <= i_req_gates;
      fraction_r <= i_req_fraction;
    end
  end

  // The 58-bit total is kept in two halves and the upper half takes its carry one cycle later, so
  // no add spans the whole width in one cycle. The total is read only at the targets, many cycles
  // after the last update.
  assign total_sub = (state_r == ST_OLD) && remove_r;
  assign total_step = total_sub || window_wr_en;
  assign total_operand = total_sub ? ~HIST_NODE_W'(window_rd_data[ACC_W-1:0]) :
      HIST_NODE_W'(weight_r);
  assign total_lo_sum = {1'b0, total_lo_r} + {1'b0, total_operand[TOTAL_LO_W-1:0]} +
      (TOTAL_LO_W + 1)'(total_sub);
  assign total_r = {total_hi_r, total_lo_r};

  // window length, count, pointer and total
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r <= (WINDOW_W + 1)'(1);
      count_r <= '0;
      write_ptr_r <= '0;
      total_lo_r <= '0;
      total_hi_r <= '0;
      total_hi_due_r <= 1'b0;
      node_known_r <= '0;
    end else begin
      if (take) begin
        window_r <= i_req_window;
      end
      total_hi_due_r <= 1'b0;
      if (total_hi_due_r) begin
        total_hi_r <= total_hi_r + total_hi_add_r + TOTAL_HI_W'(total_carry_r);
      end
      if (take && i_req_clear) begin
        count_r <= '0;
        total_lo_r <= '0;
        total_hi_r <= '0;
        node_known_r <= '0;
      end else if (total_step) begin
        total_lo_r <= total_lo_sum[TOTAL_LO_W-1:0];
        total_hi_due_r <= 1'b1;
        if (window_wr_en) begin
          write_ptr_r <= write_ptr_r + 1'b1;
          if (!remove_r) begin
            count_r <= count_r + 1'b1;
          end
        end
      end
      if (rmw_write_r) begin
        node_known_r[rmw_write_node_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    total_hi_add_r <= total_operand[HIST_NODE_W-1:TOTAL_LO_W];
    total_carry_r  <= total_lo_sum[TOTAL_LO_W];
  end

  // the oldest entry is read at the request and used in ST_OLD
  assign window_rd_en = take;
  assign window_rd_addr = write_ptr_r - count_r[WINDOW_W-1:0];
  assign window_wr_en = (state_r == ST_ADD) && (walk_step_r == '0);
  assign window_wr_data = {bin_r, weight_r};

  fw_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(WINDOW_MAX)
  ) u_window (
      .i_clk    (i_clk),
      .i_wr_en  (window_wr_en),
      .i_wr_addr(write_ptr_r),
      .i_wr_data(window_wr_data),
      .i_rd_en  (window_rd_en),
      .i_rd_addr(window_rd_addr),
      .o_rd_data(window_rd_data)
  );

  // walk start, node = bin + 1, delta negative for a removal
  always_ff @(posedge i_clk) begin
    if (state_r == ST_OLD) begin
      if (remove_r) begin
        walk_node_r  <= NODE_IDX_W'(window_rd_data[ENTRY_W-1:ACC_W]) + 1'b1;
        walk_delta_r <= -HIST_NODE_W'(window_rd_data[ACC_W-1:0]);
      end else begin
        walk_node_r  <= NODE_IDX_W'(bin_r) + 1'b1;
        walk_delta_r <= HIST_NODE_W'(weight_r);
      end
    end else if (state_r == ST_REMOVE_DRAIN) begin
      walk_node_r  <= NODE_IDX_W'(bin_r) + 1'b1;
      walk_delta_r <= HIST_NODE_W'(weight_r);
    end else if (walk_issue) begin
      walk_node_r <= walk_node_r + (walk_node_r & (~walk_node_r + 1'b1));
    end
  end

  // nodes past 255 belong to the total only, so those steps write nothing
  assign walk_issue = (state_r == ST_REMOVE || state_r == ST_ADD) && !walk_node_r[HIST_BIN_W];

  // read, add, write back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rmw_read_r  <= 1'b0;
      rmw_write_r <= 1'b0;
    end else begin
      rmw_read_r  <= walk_issue;
      rmw_write_r <= rmw_read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_issue) begin
      rmw_read_node_r  <= walk_node_r[HIST_BIN_W-1:0];
      rmw_read_known_r <= node_known_r[walk_node_r[HIST_BIN_W-1:0]];
    end
    if (rmw_read_r) begin
      rmw_write_node_r  <= rmw_read_node_r;
      rmw_write_value_r <= (rmw_read_known_r ? node_rd_data : '0) + walk_delta_r;
    end
  end

  assign node_rd_en = walk_issue || probe_issue;
  assign node_rd_addr = probe_issue ? (pos_r[slot] | step) : walk_node_r[HIST_BIN_W-1:0];

  fw_ram_1r1w #(
      .WIDTH(HIST_NODE_W),
      .DEPTH(HIST_BINS)
  ) u_nodes (
      .i_clk    (i_clk),
      .i_wr_en  (rmw_write_r),
      .i_wr_addr(rmw_write_node_r),
      .i_wr_data(rmw_write_value_r),
      .i_rd_en  (node_rd_en),
      .i_rd_addr(node_rd_addr),
      .o_rd_data(node_rd_data)
  );

  // equal-count fractions Q[G][1], Q[G][2] and on, one per target issued
  assign remainder_sum = {1'b0, equal_remainder_r} + {1'b0, STEP_REMAINDER[gates_r]};

  always_ff @(posedge i_clk) begin
    if (state_r != ST_TARGET) begin
      equal_quotient_r  <= STEP_QUOTIENT[gates_r];
      equal_remainder_r <= STEP_REMAINDER[gates_r];
    end else if (remainder_sum >= {1'b0, gates_r}) begin
      equal_quotient_r  <= equal_quotient_r + STEP_QUOTIENT[gates_r] + 1'b1;
      equal_remainder_r <= (SLOT_W + 1)'(remainder_sum - {1'b0, gates_r});
    end else begin
      equal_quotient_r  <= equal_quotient_r + STEP_QUOTIENT[gates_r];
      equal_remainder_r <= (SLOT_W + 1)'(remainder_sum);
    end
  end

  // targets (T * Q) >> 16, fraction register then three stages with T split into 16-bit parts
  assign fraction = single_r ? fraction_r : equal_quotient_r;
  assign total_wide = (PARTS * PART_W)'(total_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_valid_r <= '0;
    end else begin
      mul_valid_r <= {mul_valid_r[MUL_DEPTH-2:0], (state_r == ST_TARGET) && (slot_r < {1'b0, cuts_r})};
    end
  end

  always_ff @(posedge i_clk) begin
    mul_fraction_r <= fraction;
    mul_slot_r[0] <= slot;
    for (int k = 1; k < MUL_DEPTH; k++) begin
      mul_slot_r[k] <= mul_slot_r[k-1];
    end
    for (int k = 0; k < PARTS; k++) begin
      mul_part_r[k] <= total_wide[k*PART_W+:PART_W] * mul_fraction_r;
    end
    mul_low_r <= HALF_SUM_W'(mul_part_r[0]) + HALF_SUM_W'({mul_part_r[1], {PART_W{1'b0}}});
    mul_high_r <= HALF_SUM_W'(mul_part_r[2]) + HALF_SUM_W'({mul_part_r[3], {PART_W{1'b0}}});
    mul_target_r <= HIST_NODE_W'(mul_low_r >> PART_W) + HIST_NODE_W'({mul_high_r, {PART_W{1'b0}}});
  end

  // Descents are interleaved one slot per cycle. A single cut still takes two
  // slots, so its next probe always sees the result of the previous one.
  assign step = {1'b1, {(HIST_BIN_W - 1) {1'b0}}} >> level_r;
  assign slot_last = (cuts_r > SLOT_W'(1)) ? {1'b0, cuts_r - 1'b1} : (SLOT_W + 1)'(1);
  assign probe_issue = (state_r == ST_DESCEND) && (slot_r < {1'b0, cuts_r});
  assign node_value = probe_known_r ? node_rd_data : '0;
  assign probe_diff = {1'b0, probe_rem_r} - {1'b0, node_value};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_r <= 1'b0;
    end else begin
      probe_r <= probe_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (probe_issue) begin
      probe_slot_r  <= slot;
      probe_node_r  <= pos_r[slot] | step;
      probe_rem_r   <= rem_r[slot];
      probe_known_r <= node_known_r[pos_r[slot]|step];
    end
  end

  always_ff @(posedge i_clk) begin
    if (mul_valid_r[MUL_DEPTH-1]) begin
      pos_r[mul_slot_r[MUL_DEPTH-1]] <= '0;
      rem_r[mul_slot_r[MUL_DEPTH-1]] <= mul_target_r;
    end else if (probe_r && !probe_diff[HIST_NODE_W]) begin
      pos_r[probe_slot_r] <= probe_node_r;
      rem_r[probe_slot_r] <= probe_diff[HIST_NODE_W-1:0];
    end
  end

  // result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
      learning_r <= 1'b0;
    end else begin
      done_r <= (state_r == ST_FINISH);
      if (state_r == ST_FINISH) begin
        learning_r <= (count_r < window_r);
      end
    end
  end

  assign o_done = done_r;
  assign o_learning = learning_r;
  assign o_cut = pos_r;

`ifndef SYNTHESIS
  // the upper half of the total has settled whenever the targets read it
  a_total_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_TARGET) |-> !total_hi_due_r);

  // two total updates are never in consecutive cycles
  a_total_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) total_hi_due_r |-> !total_step);

  // the window never holds more than its length
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= window_r);

  // window length stays within 1 to 1,024
  a_window_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> (i_req_window != '0) && (i_req_window <= (WINDOW_W + 1)'(WINDOW_MAX)));

  // no tree read overlaps a pending write of the same node
  a_rmw_hazard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    node_rd_en && rmw_write_r |-> node_rd_addr != rmw_write_node_r);
  a_rmw_hazard_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    node_rd_en && rmw_read_r |-> node_rd_addr != rmw_read_node_r);

  // at least one cut per descent request
  a_cuts_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && i_req_descend |-> i_req_cuts != '0);

  // descents see every target and every node settled
  a_descend_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    probe_issue |-> !rmw_read_r && !rmw_write_r && (mul_valid_r == '0));
`endif

endmodule

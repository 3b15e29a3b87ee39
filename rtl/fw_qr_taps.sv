module fw_qr_taps
  import fw_pkg::*;
  import fw_reg_pkg::*;
#(
    parameter int CONTEXTS = 4,
    localparam int CTX_IDX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // one sample of one context
    input  logic                                i_start,
    input  logic        [       CTX_IDX_W-1:0]  i_ctx,
    input  logic signed [        SAMPLE_W-1:0]  i_y,
    input  logic signed [        SAMPLE_W-1:0]  i_u,
    input  logic        [      QR_LEVEL_W-1:0]  i_order,
    input  tap_t        [       MAX_ORDER-1:0]  i_taps,
    input  logic        [       QR_SLOT_W-1:0]  i_slot,
    output logic                                o_idle,
    output logic        [       CTX_IDX_W-1:0]  o_busy_ctx,
    output logic        [       QR_SLOT_W-1:0]  o_busy_slot,
    output logic        [        CONTEXTS-1:0]  o_fetching,

    // deferred operand fetch, configuration of the context it is about to serve, and the frame
    // slots whose bank half may be filled
    output logic        [       CTX_IDX_W-1:0]  o_fetch_ctx,
    input  logic                                i_fetch_hold,
    input  logic        [      QR_LEVEL_W-1:0]  i_fetch_order,
    input  tap_t        [       MAX_ORDER-1:0]  i_fetch_taps,
    input  logic        [        QR_SLOTS-1:0]  i_fetch_open,
    input  logic        [        QR_SLOTS-1:0]  i_slot_half,
    input  logic        [       QR_SLOT_W-1:0]  i_head_slot,
    output logic        [        CONTEXTS-1:0]  o_marked,
    output logic        [CONTEXTS-1:0][QR_SLOT_W-1:0] o_mark_slot,
    output logic                                o_fetch_busy,
    output logic        [       QR_SLOT_W-1:0]  o_fetch_slot,

    // history clear of a full reset
    input logic                 i_clear,
    input logic [CTX_IDX_W-1:0] i_clear_ctx,

    // update row into the row buffer, index MAX_ORDER is the b column
    output logic                        o_row_valid,
    output logic        [CTX_IDX_W-1:0] o_row_ctx,
    output logic        [ QR_LEVEL_W-1:0] o_row_index,
    output logic signed [  ARRAY_W-1:0] o_row_value,
    output logic                        o_row_done,

    // prediction operands, two steps of one tap per cycle
    output logic          [PRED_LANES-1:0] o_operand_valid,
    output pred_operand_t [PRED_LANES-1:0] o_operand
);

  localparam int HIST_DEPTH = 32;
  localparam int SLOT_W = $clog2(HIST_DEPTH);
  localparam int BANKS = 2;
  localparam int BANK_DEPTH = HIST_DEPTH / BANKS;
  localparam int BANK_SLOT_W = SLOT_W - 1;
  localparam int HIST_W = 2 * SAMPLE_W;
  localparam int FILL_W = SLOT_W + 1;
  localparam int PHI_W = SAMPLE_W + 1;
  localparam int PAIR_W = PRED_STEP_W - 1;

  typedef enum logic [1:0] {
    RW_IDLE,
    RW_ROW,
    RW_INSERT
  } row_phase_e;

  // per-context ring of the last 32 samples
  logic        [   SLOT_W-1:0]               head_r          [CONTEXTS];
  logic        [   FILL_W-1:0]               fill_r          [CONTEXTS];

  // sample in progress
  row_phase_e                                row_phase_r;
  logic        [CTX_IDX_W-1:0]               row_ctx_r;
  logic        [QR_SLOT_W-1:0]               row_slot_r;
  logic signed [ SAMPLE_W-1:0]               y_r;
  logic signed [ SAMPLE_W-1:0]               u_r;
  logic        [QR_LEVEL_W-1:0]              row_order_r;
  tap_t        [MAX_ORDER-1:0]               row_taps_r;
  logic        [TAP_IDX_W-1:0]               row_tap_r;
  logic        [   SLOT_W-1:0]               row_head;
  logic        [   FILL_W-1:0]               row_fill;
  tap_t                                      row_tap;
  logic                                      row_last_tap;

  // operand fetch in progress
  logic                                      fetch_active_r;
  logic        [CTX_IDX_W-1:0]               fetch_ctx_r;
  logic        [QR_LEVEL_W-1:0]              fetch_order_r;
  tap_t        [MAX_ORDER-1:0]               fetch_taps_r;
  logic        [TAP_IDX_W-1:0]               fetch_tap_r;
  logic        [   PAIR_W-1:0]               pair_r;
  logic                                      last_pair;
  logic        [   SLOT_W-1:0]               fetch_head;
  logic        [   FILL_W-1:0]               fetch_fill;
  tap_t                                      fetch_tap;
  logic                                      fetch_last_tap;
  logic        [ CONTEXTS-1:0]               fetch_r;
  logic        [QR_SLOT_W-1:0]               mark_slot_r   [CONTEXTS];
  logic        [QR_SLOT_W-1:0]               fetch_slot_r;
  logic                                      fetch_half_r;
  logic                                      fetch_go;

  // pick of the next fetch
  logic        [ QR_SLOTS-1:0][CONTEXTS-1:0] slot_marks;
  logic        [ QR_SLOTS-1:0][CTX_IDX_W-1:0] slot_first;
  logic        [ QR_SLOTS-1:0]               slot_ready;
  logic                                      pick_any;
  logic        [QR_SLOT_W-1:0]               pick_slot;
  logic                                      pick_valid_r;
  logic        [CTX_IDX_W-1:0]               pick_ctx_r;
  logic        [QR_SLOT_W-1:0]               pick_slot_r;
  logic                                      pick_half_r;

  // history reads
  logic        [   SLOT_W-1:0]               row_rd_slot;
  logic                                      row_lag_ok;
  logic        [PRED_STEP_W-1:0]             step          [PRED_LANES];
  logic        [   SLOT_W-1:0]               rd_slot       [PRED_LANES];
  logic        [TAP_LAG_W-1:0]               pred_back     [PRED_LANES];
  logic        [PRED_LANES-1:0]              lag_ok;
  logic        [PRED_LANES-1:0]              use_pred;
  logic        [    BANKS-1:0]               bank_rd_en;
  logic        [BANK_SLOT_W-1:0]             bank_rd_slot  [BANKS];
  logic        [   HIST_W-1:0]               bank_rd_data  [BANKS];
  logic        [   HIST_W-1:0]               row_rd_data;
  logic                                      wr_en;
  logic        [   HIST_W-1:0]               wr_data;
  logic        [   SLOT_W-1:0]               wr_slot;

  // row read result stage
  logic                                      back_row_r;
  logic                                      back_row_ok_r;
  logic                                      back_row_src_u_r;
  logic                                      back_row_negate_r;
  logic        [TAP_IDX_W-1:0]               back_row_index_r;
  logic                                      back_row_last_r;
  logic signed [ SAMPLE_W-1:0]               back_row_value;
  logic signed [    PHI_W-1:0]               back_row_phi;

  // fetch read result stage
  logic                                      back_pred_r;
  logic        [PRED_LANES-1:0]              back_ok_r;
  logic        [PRED_LANES-1:0]              back_use_pred_r;
  logic        [PRED_LANES-1:0]              back_bank_r;
  logic                                      back_half_r;
  logic                                      back_src_u_r;
  logic                                      back_negate_r;
  logic        [TAP_IDX_W-1:0]               back_index_r;
  logic        [   PAIR_W-1:0]               back_pair_r;
  logic        [PRED_STEP_W-1:0]             back_src_step_r [PRED_LANES];
  logic        [   HIST_W-1:0]               back_data     [PRED_LANES];
  logic signed [ SAMPLE_W-1:0]               back_value    [PRED_LANES];
  logic signed [    PHI_W-1:0]               back_phi      [PRED_LANES];

  assign row_head = head_r[row_ctx_r];
  assign row_fill = fill_r[row_ctx_r];
  assign row_tap = row_taps_r[row_tap_r];
  assign row_last_tap = (QR_LEVEL_W'(row_tap_r) + QR_LEVEL_W'(1)) >= row_order_r;
  assign fetch_head = head_r[fetch_ctx_r];
  assign fetch_fill = fill_r[fetch_ctx_r];
  assign fetch_tap = fetch_taps_r[fetch_tap_r];
  assign fetch_last_tap = (QR_LEVEL_W'(fetch_tap_r) + QR_LEVEL_W'(1)) >= fetch_order_r;
  assign last_pair = (pair_r == PAIR_W'(MAX_HORIZON / PRED_LANES - 1));
  assign o_idle = (row_phase_r == RW_IDLE) && !back_row_r;
  assign o_busy_ctx = row_ctx_r;
  assign o_busy_slot = row_slot_r;
  assign o_marked = fetch_r;
  assign o_fetch_busy = fetch_active_r || back_pred_r || (o_operand_valid != '0);
  assign o_fetch_slot = fetch_slot_r;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      o_mark_slot[c] = mark_slot_r[c];
    end
  end

  // The row and the fetch run side by side on their own history copies. A context's history
  // must not move under its fetch, so the feeder holds a context while it is fetched, and a
  // fetch waits for a row of its own context to be inserted.
  always_comb begin
    o_fetching = '0;
    if (fetch_active_r) begin
      o_fetching[fetch_ctx_r] = 1'b1;
    end
  end

  // marked contexts of each slot, lowest first
  always_comb begin
    for (int s = 0; s < QR_SLOTS; s++) begin
      slot_first[s] = '0;
      for (int c = CONTEXTS - 1; c >= 0; c--) begin
        slot_marks[s][c] = fetch_r[c] && (mark_slot_r[c] == QR_SLOT_W'(s));
        if (slot_marks[s][c]) begin
          slot_first[s] = CTX_IDX_W'(c);
        end
      end
      slot_ready[s] = i_fetch_open[s] && (slot_marks[s] != '0);
    end
  end

  // oldest frame slot first, among the slots whose half may be filled
  always_comb begin
    logic [QR_SLOT_W-1:0] slot;
    pick_any  = 1'b0;
    pick_slot = '0;
    for (int k = QR_SLOTS - 1; k >= 0; k--) begin
      slot = i_head_slot + QR_SLOT_W'(k);
      if (slot_ready[slot]) begin
        pick_any  = 1'b1;
        pick_slot = slot;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
    end else begin
      pick_valid_r <= pick_any;
    end
  end

  always_ff @(posedge i_clk) begin
    pick_ctx_r  <= slot_first[pick_slot];
    pick_slot_r <= pick_slot;
    pick_half_r <= i_slot_half[pick_slot];
  end

  // The pick is a cycle old when the fetch starts, so the start checks it again. A context keeps
  // its slot while it is marked, and a slot that was open stays open until its half turns busy,
  // because slots leave the ring only at the head once nothing of them is marked and new slots
  // join it behind every other. The mark and the open flag of that slot are therefore enough.
  // Rows and full resets never start for a marked context, so of the clears only a theta take
  // can meet the pick, and i_fetch_hold flags every cycle in which it might.
  assign o_fetch_ctx = pick_ctx_r;
  assign fetch_go = !fetch_active_r && pick_valid_r && fetch_r[pick_ctx_r]
      && i_fetch_open[pick_slot_r] && !i_fetch_hold
      && !((row_phase_r != RW_IDLE) && (row_ctx_r == pick_ctx_r));

  // Row taps are read before the insert, so lag 32 still finds its sample
  always_comb begin
    row_rd_slot = row_head - SLOT_W'(row_tap.lag - 1'b1);
    row_lag_ok = (FILL_W'(row_tap.lag) <= row_fill) && (row_tap.lag != '0);
  end

  // A fetch reads one tap at steps 2p and 2p + 1, whose slots are neighbours or the same slot,
  // so the two lanes never need different words of one bank.
  always_comb begin
    for (int l = 0; l < PRED_LANES; l++) begin
      step[l] = {pair_r, 1'(l)};
      pred_back[l] = '0;
      use_pred[l] = 1'b0;
      rd_slot[l] = fetch_head;
      lag_ok[l] = 1'b0;
      if (fetch_tap.lag > TAP_LAG_W'(step[l])) begin
        pred_back[l] = fetch_tap.lag - TAP_LAG_W'(step[l]) - 1'b1;
        rd_slot[l] = fetch_head - SLOT_W'(pred_back[l]);
        lag_ok[l] = FILL_W'(pred_back[l]) < fetch_fill;
      end else begin
        use_pred[l] = !fetch_tap.src_u;
        lag_ok[l] = 1'b1;
      end
    end
  end

  // fetch history banks by slot parity
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_rd_en[b] = 1'b0;
      bank_rd_slot[b] = rd_slot[0][SLOT_W-1:1];
      for (int l = PRED_LANES - 1; l >= 0; l--) begin
        if (fetch_active_r && (rd_slot[l][0] == 1'(b))) begin
          bank_rd_en[b] = 1'b1;
          bank_rd_slot[b] = rd_slot[l][SLOT_W-1:1];
        end
      end
    end
  end

  // row sequencing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_phase_r <= RW_IDLE;
      row_tap_r <= '0;
      for (int c = 0; c < CONTEXTS; c++) begin
        head_r[c] <= '0;
        fill_r[c] <= '0;
      end
    end else begin
      case (row_phase_r)
        RW_IDLE: begin
          row_tap_r <= '0;
          if (i_start) begin
            row_phase_r <= RW_ROW;
          end
        end
        RW_ROW: begin
          if (row_last_tap) begin
            row_phase_r <= RW_INSERT;
            row_tap_r <= '0;
          end else begin
            row_tap_r <= row_tap_r + 1'b1;
          end
        end
        default: begin
          row_phase_r <= RW_IDLE;
          head_r[row_ctx_r] <= row_head + 1'b1;
          if (row_fill != FILL_W'(HIST_DEPTH)) begin
            fill_r[row_ctx_r] <= row_fill + 1'b1;
          end
        end
      endcase
      if (i_clear) begin
        fill_r[i_clear_ctx] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_phase_r == RW_IDLE && i_start) begin
      row_ctx_r <= i_ctx;
      row_slot_r <= i_slot;
      y_r <= i_y;
      u_r <= i_u;
      row_order_r <= i_order;
      row_taps_r <= i_taps;
    end
  end

  // fetch sequencing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_active_r <= 1'b0;
      fetch_tap_r <= '0;
      pair_r <= '0;
      fetch_r <= '0;
      for (int c = 0; c < CONTEXTS; c++) begin
        mark_slot_r[c] <= '0;
      end
    end else begin
      if (!fetch_active_r) begin
        fetch_tap_r <= '0;
        pair_r <= '0;
      end else if (fetch_last_tap) begin
        fetch_tap_r <= '0;
        if (last_pair) begin
          fetch_active_r <= 1'b0;
        end else begin
          pair_r <= pair_r + 1'b1;
        end
      end else begin
        fetch_tap_r <= fetch_tap_r + 1'b1;
      end
      if (fetch_go) begin
        fetch_active_r <= 1'b1;
        fetch_r[pick_ctx_r] <= 1'b0;
      end
      if (row_phase_r == RW_INSERT) begin
        fetch_r[row_ctx_r] <= 1'b1;
        mark_slot_r[row_ctx_r] <= row_slot_r;
      end
      if (i_clear) begin
        fetch_r[i_clear_ctx] <= 1'b0;
      end
    end
  end

  // The configuration of the pick is loaded in every cycle without a fetch, so the start only
  // sets the slot. In back-to-back fetches the slot moves on while the last operands of the
  // fetch before are still on the lanes, and their model frame is offered a cycle later.
  always_ff @(posedge i_clk) begin
    if (!fetch_active_r) begin
      fetch_ctx_r <= pick_ctx_r;
      fetch_half_r <= pick_half_r;
      fetch_order_r <= i_fetch_order;
      fetch_taps_r <= i_fetch_taps;
    end
    if (fetch_go) begin
      fetch_slot_r <= pick_slot_r;
    end
  end

  // history RAMs, y in the upper half, one copy for rows and one for fetches
  assign wr_en = (row_phase_r == RW_INSERT);
  assign wr_data = {y_r, u_r};
  assign wr_slot = row_head + 1'b1;

  fw_ram_1r1w #(
      .WIDTH(HIST_W),
      .DEPTH(CONTEXTS * HIST_DEPTH)
  ) u_row_history (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr({row_ctx_r, wr_slot}),
      .i_wr_data(wr_data),
      .i_rd_en  (row_phase_r == RW_ROW),
      .i_rd_addr({row_ctx_r, row_rd_slot}),
      .o_rd_data(row_rd_data)
  );

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    fw_ram_1r1w #(
        .WIDTH(HIST_W),
        .DEPTH(CONTEXTS * BANK_DEPTH)
    ) u_history (
        .i_clk    (i_clk),
        .i_wr_en  (wr_en && (wr_slot[0] == 1'(b))),
        .i_wr_addr({row_ctx_r, wr_slot[SLOT_W-1:1]}),
        .i_wr_data(wr_data),
        .i_rd_en  (bank_rd_en[b]),
        .i_rd_addr({fetch_ctx_r, bank_rd_slot[b]}),
        .o_rd_data(bank_rd_data[b])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      back_row_r  <= 1'b0;
      back_pred_r <= 1'b0;
    end else begin
      back_row_r  <= (row_phase_r == RW_ROW);
      back_pred_r <= fetch_active_r;
    end
  end

  always_ff @(posedge i_clk) begin
    back_row_ok_r <= row_lag_ok;
    back_row_src_u_r <= row_tap.src_u;
    back_row_negate_r <= row_tap.negate;
    back_row_index_r <= row_tap_r;
    back_row_last_r <= row_last_tap;
  end

  always_ff @(posedge i_clk) begin
    back_ok_r <= lag_ok;
    back_use_pred_r <= use_pred;
    back_src_u_r <= fetch_tap.src_u;
    back_negate_r <= fetch_tap.negate;
    back_index_r <= fetch_tap_r;
    back_pair_r <= pair_r;
    back_half_r <= fetch_half_r;
    for (int l = 0; l < PRED_LANES; l++) begin
      back_bank_r[l] <= rd_slot[l][0];
      back_src_step_r[l] <= PRED_STEP_W'(TAP_LAG_W'(step[l]) - fetch_tap.lag);
    end
  end

  // signed tap values
  always_comb begin
    back_row_value = !back_row_ok_r ? '0
        : back_row_src_u_r ? signed'(row_rd_data[SAMPLE_W-1:0])
        : signed'(row_rd_data[HIST_W-1:SAMPLE_W]);
    back_row_phi = back_row_negate_r ? -PHI_W'(back_row_value) : PHI_W'(back_row_value);
  end

  always_comb begin
    for (int l = 0; l < PRED_LANES; l++) begin
      back_data[l] = bank_rd_data[back_bank_r[l]];
      back_value[l] = !back_ok_r[l] ? '0
          : back_src_u_r ? signed'(back_data[l][SAMPLE_W-1:0])
          : signed'(back_data[l][HIST_W-1:SAMPLE_W]);
      back_phi[l] = back_negate_r ? -PHI_W'(back_value[l]) : PHI_W'(back_value[l]);
    end
  end

  // row out, the b column goes first at the start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_row_valid <= 1'b0;
      o_row_done <= 1'b0;
      o_operand_valid <= '0;
    end else begin
      o_row_valid <= (row_phase_r == RW_IDLE && i_start) || back_row_r;
      o_row_done <= back_row_r && back_row_last_r;
      o_operand_valid <= {PRED_LANES{back_pred_r}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_phase_r == RW_IDLE && i_start) begin
      o_row_ctx <= i_ctx;
      o_row_index <= QR_LEVEL_W'(MAX_ORDER);
      o_row_value <= ARRAY_W'(i_y) <<< ARRAY_FRAC;
    end else begin
      o_row_ctx <= row_ctx_r;
      o_row_index <= QR_LEVEL_W'(back_row_index_r);
      o_row_value <= ARRAY_W'(back_row_phi) <<< ARRAY_FRAC;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < PRED_LANES; l++) begin
      o_operand[l].half <= back_half_r;
      o_operand[l].ctx <= CTX_W'(fetch_ctx_r);
      o_operand[l].tap <= back_index_r;
      o_operand[l].step <= {back_pair_r, 1'(l)};
      o_operand[l].use_pred <= back_use_pred_r[l];
      o_operand[l].src_step <= back_src_step_r[l];
      o_operand[l].negate <= back_negate_r;
      o_operand[l].value <= back_use_pred_r[l] ? '0 : back_phi[l];
    end
  end

`ifndef SYNTHESIS
  start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_idle);

  start_not_marked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !fetch_r[i_ctx]);

  start_not_fetched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> !(fetch_active_r && (i_ctx == fetch_ctx_r)));

  fetch_not_under_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fetch_active_r |-> (row_phase_r == RW_IDLE) || (row_ctx_r != fetch_ctx_r));

  clear_not_in_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear |-> (row_phase_r == RW_IDLE) || (i_clear_ctx != row_ctx_r));

  order_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_phase_r != RW_IDLE |-> row_order_r >= QR_LEVEL_W'(1)
        && row_order_r <= QR_LEVEL_W'(MAX_ORDER));

  fetch_order_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fetch_active_r |-> fetch_order_r >= QR_LEVEL_W'(1) && fetch_order_r <= QR_LEVEL_W'(MAX_ORDER));

  fetch_lanes_share_no_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fetch_active_r |-> (rd_slot[0][0] != rd_slot[1][0]) || (rd_slot[0] == rd_slot[1]));

  fetch_half_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fetch_active_r |-> i_fetch_open[fetch_slot_r] && (i_slot_half[fetch_slot_r] == fetch_half_r));

  // a context is marked once, because its next row waits for the fetch
  mark_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_phase_r == RW_INSERT |-> !fetch_r[row_ctx_r]);

  // the picked context keeps its slot and half until it starts or is cleared
  pick_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pick_valid_r && fetch_r[pick_ctx_r] |-> (mark_slot_r[pick_ctx_r] == pick_slot_r)
        && (i_slot_half[pick_slot_r] == pick_half_r));

  logic [CONTEXTS-1:0] marked_before_r;
  logic [QR_SLOTS-1:0] open_before_r;

  always_ff @(posedge i_clk) begin
    marked_before_r <= fetch_r;
    open_before_r <= i_fetch_open;
  end

  pick_was_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pick_valid_r |-> marked_before_r[pick_ctx_r] && open_before_r[pick_slot_r]);

  fetch_go_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fetch_go |-> fetch_r[pick_ctx_r] && i_fetch_open[mark_slot_r[pick_ctx_r]]
        && !(i_clear && (i_clear_ctx == pick_ctx_r)));

  operand_lanes_paired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_operand_valid[1] |-> o_operand_valid[0] && (o_operand[1].ctx == o_operand[0].ctx)
        && (o_operand[1].tap == o_operand[0].tap)
        && (o_operand[1].step == o_operand[0].step + 1'b1));
`endif

endmodule

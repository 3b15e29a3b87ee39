module fw_codacc_harness
  import fw_pkg::*;
#(
    parameter  int VARIANT = VARIANT_CLINICAL,
    localparam int LANES   = lanes_of(VARIANT),
    localparam int ZONES   = zones_of(VARIANT)
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_valid,
    input geom_lane_t [ LANES-1:0] i_lanes,
    input logic                    i_req_ready,
    input logic                    i_watch_bank,
    input logic       [ZONE_W-1:0] i_watch_zone
);

  localparam int BANKS = 2;
  localparam int SPLIT_W = 2 * ACC_HALF_W + 1;
  localparam int CREDIT_W = 2;
  // Ready cycles from a closing beat to its credit: decode, merge, stage and queue, one drain
  // item per zone and lane (a second close in a beat adds a zero frame), then the request and
  // credit registers.
  localparam int CREDIT_BOUND = ZONES * LANES + 5;
  localparam int WAIT_W = $clog2(CREDIT_BOUND + 2);

  logic     bank_credit;
  logic     req_valid;
  cod_req_t req;

  fw_codacc #(
      .VARIANT(VARIANT)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_valid),
      .i_lanes      (i_lanes),
      .o_bank_credit(bank_credit),
      .o_req_valid  (req_valid),
      .o_req        (req),
      .i_req_ready  (i_req_ready)
  );

  // reset in the first cycle, then at will
  logic started = 1'b0;

  always_ff @(posedge i_clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!i_rst_n);
  end

  // watched accumulator, any bank and zone
  logic watch_bank_r;
  logic [ZONE_W-1:0] watch_zone_r;

  always_ff @(posedge i_clk) begin
    watch_bank_r <= i_watch_bank;
    watch_zone_r <= i_watch_zone;
  end

  always_comb begin
    assume (int'(i_watch_zone) < ZONES);
    if (started) assume (i_watch_bank == watch_bank_r && i_watch_zone == watch_zone_r);
  end

  // ingress credit protocol: one credit after reset, a closing beat spends it and the
  // credit pulse returns it one cycle later
  logic                close_in;
  logic [CREDIT_W-1:0] credit_r;

  always_comb begin
    close_in = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      if (i_valid && i_lanes[l].kind == LANE_CLOSE) begin
        close_in = 1'b1;
      end
    end
    for (int l = 1; l < LANES; l++) begin
      assume (!(i_valid && i_lanes[l].kind == LANE_ABORT));
      assume (!(i_valid && i_lanes[0].kind == LANE_ABORT && i_lanes[l].kind != LANE_NONE));
    end
    assume (!(i_rst_n && close_in && credit_r == '0));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= CREDIT_W'(1);
    end else begin
      credit_r <= credit_r + CREDIT_W'(bank_credit) - CREDIT_W'(close_in);
    end
  end

  // bank ownership as seen by the harness: a bank passes to the drain side when the close
  // reaches the banks, and comes back when the drain clears it
  logic [BANKS-1:0] drain_owned_r;
  logic             open_bank;
  logic             handover;

  assign open_bank = u_dut.open_r;
  assign handover  = u_dut.mrg_close_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_owned_r <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (handover && open_bank == (b != 0)) begin
          drain_owned_r[b] <= 1'b1;
        end else if (u_dut.bank_clear[b]) begin
          drain_owned_r[b] <= 1'b0;
        end
      end
    end
  end

  // exact value of one carry-split sum
  function automatic logic [ACC_W-1:0] settled(logic [SPLIT_W-1:0] sum);
    return {sum[SPLIT_W-1-:ACC_HALF_W], sum[ACC_HALF_W:1]} + (ACC_W'(sum[0]) << ACC_HALF_W);
  endfunction

  logic [ACC_W-1:0] watch_count;
  logic [ACC_W-1:0] watch_pos;
  logic [ACC_W-1:0] watch_count_r;
  logic [ACC_W-1:0] watch_pos_r;
  logic             watch_owned_r;
  logic [ACC_W-1:0] free_count;
  logic [ACC_W-1:0] free_pos;
  logic [ACC_W-1:0] watch_pos_x;
  logic [ACC_W-1:0] watch_pos_x_r;
  logic [ACC_W-1:0] free_pos_x;
  logic [ACC_W-1:0] free_pos_y;
  logic             free_zero;

  assign watch_count = settled(u_dut.count_r[watch_bank_r][watch_zone_r]);
  assign watch_pos = settled(u_dut.pos_r[watch_bank_r][watch_zone_r]);
  assign free_count = settled(u_dut.count_r[!open_bank][watch_zone_r]);
  assign free_pos = settled(u_dut.pos_r[!open_bank][watch_zone_r]);
  assign watch_pos_x = settled(u_dut.pos_x_r[watch_bank_r][watch_zone_r]);
  assign free_pos_x = settled(u_dut.pos_x_r[!open_bank][watch_zone_r]);
  assign free_pos_y = settled(u_dut.pos_y_r[!open_bank][watch_zone_r]);
  assign free_zero   = (free_count == '0) && (free_pos == '0) && (free_pos_x == '0) &&
      (free_pos_y == '0);

  always_ff @(posedge i_clk) begin
    watch_count_r <= watch_count;
    watch_pos_r   <= watch_pos;
    watch_pos_x_r <= watch_pos_x;
    watch_owned_r <= i_rst_n && drain_owned_r[watch_bank_r] && !u_dut.bank_clear[watch_bank_r];
  end

  // ready cycles while a credit is out
  logic [WAIT_W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || credit_r != '0) begin
      wait_r <= '0;
    end else if (i_req_ready && wait_r != '1) begin
      wait_r <= wait_r + 1'b1;
    end
  end

  // at most one bank on the drain side
  one_bank_drained :
  assert property (@(posedge i_clk) !(i_rst_n && drain_owned_r == '1));

  // the accumulate side never holds a bank owned by the drain side
  open_bank_free :
  assert property (@(posedge i_clk) !(i_rst_n && drain_owned_r[open_bank]));

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    // no add or restart from the accumulate side into a bank owned by the drain side
    no_add_to_drained :
    assert property (@(posedge i_clk) !(i_rst_n && drain_owned_r[b] && u_dut.bank_add[b]));

    no_restart_of_drained :
    assert property (@(posedge i_clk) !(i_rst_n && drain_owned_r[b] && u_dut.bank_restart[b]));

    // the drain side clears only its own bank
    clear_only_drained :
    assert property (@(posedge i_clk) !(i_rst_n && u_dut.bank_clear[b] && !drain_owned_r[b]));
  end

  // the drain side reads only its own bank
  read_only_drained :
  assert property (@(posedge i_clk) !(i_rst_n && u_dut.issue && u_dut.read_bank &&
      !drain_owned_r[u_dut.head.bank]));

  // sums of a drained bank hold until it is cleared
  drained_count_held :
  assert property (@(posedge i_clk) !(i_rst_n && watch_owned_r && watch_count != watch_count_r));

  drained_pos_held :
  assert property (@(posedge i_clk) !(i_rst_n && watch_owned_r && watch_pos != watch_pos_r));

  drained_pos_x_held :
  assert property (@(posedge i_clk) !(i_rst_n && watch_owned_r && watch_pos_x != watch_pos_x_r));

  // credits: never more than one out, returned only once its bank is cleared and free
  credit_bounded :
  assert property (@(posedge i_clk) !(i_rst_n && credit_r > CREDIT_W'(1)));

  credit_after_clear :
  assert property (@(posedge i_clk) !(i_rst_n && bank_credit && drain_owned_r != '0));

  credit_bank_cleared :
  assert property (@(posedge i_clk) !(i_rst_n && bank_credit && !free_zero));

  // the bank off both sides is clear, so the accumulate side always takes a cleared bank
  free_bank_clear :
  assert property (@(posedge i_clk) !(i_rst_n && !drain_owned_r[!open_bank] && !free_zero));

  // internal state that the harness view rests on
  // a drain holds the credit from the close until its zero frame, if any, has been issued
  logic       drain_busy;
  logic [2:0] credit_tokens;

  assign drain_busy = (u_dut.draining_r && u_dut.bank_clear == '0) || u_dut.zero_phase_r;
  assign credit_tokens = 3'(credit_r) + 3'(u_dut.dec_close_r) + 3'(u_dut.mrg_close_r) +
      3'(drain_busy) + 3'(u_dut.out_valid_r && u_dut.out_credit_r) + 3'(bank_credit);

  owned_matches_state :
  assert property (@(posedge i_clk) !(i_rst_n && (drain_owned_r[0] != (u_dut.draining_r &&
      open_bank) || drain_owned_r[1] != (u_dut.draining_r && !open_bank))));

  localparam int QUEUE_DEPTH = 4;

  logic [2:0] bank_entries;
  logic       entry_misplaced;
  logic [1:0] slot_offset;
  logic       aborts_adjacent;

  // back-to-back aborts fold into one queue entry
  always_comb begin
    aborts_adjacent = 1'b0;
    for (int i = 0; i < QUEUE_DEPTH - 1; i++) begin
      if (3'(i + 1) < u_dut.queue_count_r && u_dut.queue_r[u_dut.rd_ptr_r+2'(i)].abandon &&
          u_dut.queue_r[u_dut.rd_ptr_r+2'(i+1)].abandon) begin
        aborts_adjacent = 1'b1;
      end
    end
  end

  always_comb begin
    bank_entries = 3'(u_dut.stage_valid_r && !u_dut.stage_req_r.abandon);
    entry_misplaced = u_dut.stage_valid_r && !u_dut.stage_req_r.abandon &&
        u_dut.stage_req_r.bank == open_bank;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      slot_offset = 2'(i) - u_dut.rd_ptr_r;
      if (3'(slot_offset) < u_dut.queue_count_r && !u_dut.queue_r[i].abandon) begin
        bank_entries = bank_entries + 3'd1;
        if (u_dut.queue_r[i].bank == open_bank && !(i == int'(u_dut.rd_ptr_r) &&
                                                    u_dut.zero_phase_r)) begin
          entry_misplaced = 1'b1;
        end
      end
    end
  end

  one_drain_entry :
  assert property (@(posedge i_clk) !(i_rst_n && bank_entries != 3'(drain_busy)));

  drain_entry_placed :
  assert property (@(posedge i_clk) !(i_rst_n && entry_misplaced));

  queue_pointers :
  assert property (@(posedge i_clk) !(i_rst_n && (u_dut.queue_count_r > 3'(QUEUE_DEPTH - 1) ||
      u_dut.wr_ptr_r != u_dut.rd_ptr_r + 2'(u_dut.queue_count_r))));

  aborts_folded :
  assert property (@(posedge i_clk) !(i_rst_n && aborts_adjacent));

  drain_position :
  assert property (@(posedge i_clk) !(i_rst_n && ((u_dut.zone_r != '0 || u_dut.zero_phase_r) &&
      (u_dut.queue_count_r == '0 || u_dut.head.abandon ||
       (u_dut.zero_phase_r && !u_dut.head.zero_after)) || int'(u_dut.zone_r) >= ZONES ||
      (u_dut.zero_phase_r && u_dut.draining_r && u_dut.bank_clear == '0))));

  one_credit_token :
  assert property (@(posedge i_clk) !(i_rst_n && credit_tokens != 3'd1));

  // a credit comes back within a bounded number of ready cycles
  credit_returns :
  assert property (@(posedge i_clk) !(i_rst_n && wait_r > WAIT_W'(CREDIT_BOUND)));

  // reachability of the cases above
  logic [1:0] handovers_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      handovers_r <= '0;
    end else if (handover && handovers_r != '1) begin
      handovers_r <= handovers_r + 1'b1;
    end
  end

  cover_second_handover :
  cover property (@(posedge i_clk) i_rst_n && handover && handovers_r == 2'd1);

  cover_drain_beside_adds :
  cover property (@(posedge i_clk) i_rst_n && u_dut.issue && u_dut.read_bank &&
      u_dut.mrg_open_hit_r && watch_owned_r && watch_count != '0);

  cover_abort_while_draining :
  cover property (@(posedge i_clk) i_rst_n && u_dut.mrg_abort_r && drain_owned_r != '0);

  if (LANES > 1) begin : g_zero_frame
    cover_zero_frame :
    cover property (@(posedge i_clk) i_rst_n && u_dut.issue && u_dut.zero_phase_r);
  end

endmodule

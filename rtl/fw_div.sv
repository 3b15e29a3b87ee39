module fw_div
  import fw_pkg::*;
  import fw_reg_pkg::*;
#(
    parameter int VARIANT         = VARIANT_CLINICAL,
    parameter int COD_RES_SLOTS   = 8,
    parameter int SOLVE_RES_SLOTS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // center of distribution
    input  logic     i_cod_valid,
    input  cod_req_t i_cod,
    output logic     o_cod_ready,
    output logic     o_cod_res_valid,
    output cod_res_t  o_cod_res,
    output cod_side_t o_cod_side,
    input  logic      i_cod_res_credit,

    // model solve
    input  logic     i_solve_valid,
    input  div_req_t i_solve,
    output logic     o_solve_ready,
    output logic     o_solve_res_valid,
    output div_res_t o_solve_res,
    input  logic     i_solve_res_credit,

    // configuration and counters, only the threshold and zone fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_cfg_t i_frame_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       o_frame_taken,
    output logic       o_low_zone
);

  localparam int HDR_W = $bits(item_hdr_t);
  localparam int META_W = (HDR_W > DIV_TAG_W) ? HDR_W : DIV_TAG_W;
  localparam int NUM_W = DIV_NUM_W;
  localparam int HALF_W = NUM_W / 2;
  localparam int DEN_W = DIV_DEN_W;
  localparam int QUO_W = DIV_QUO_W;
  localparam int STEPS = QUO_W;
  localparam int COD_CREDIT_W = $clog2(COD_RES_SLOTS + 1);
  localparam int SOLVE_CREDIT_W = $clog2(SOLVE_RES_SLOTS + 1);

  localparam bit TRANSAXIAL = (VARIANT == VARIANT_TOTAL_BODY);

  localparam logic [QUO_W-1:0] QUO_MAX = {1'b0, {(QUO_W - 1) {1'b1}}};
  localparam logic [QUO_W-1:0] QUO_MIN = {1'b1, {(QUO_W - 1) {1'b0}}};

  // a total-body request takes three divider slots, x and y ahead of z
  typedef enum logic [1:0] {
    PART_X = 2'd0,
    PART_Y = 2'd1,
    PART_Z = 2'd2
  } part_e;

  // item state that rides along the pipeline
  typedef struct packed {
    logic              solve_class;
    part_e             part;
    logic [META_W-1:0] meta;
    logic              zone_on;
    logic              below;
    logic              num_neg;
    logic              den_neg;
    logic              saturate;
  } div_ctl_t;

  // arbitration and credits
  logic                           cod_credit_ok;
  logic                           cod_slot_ok;
  logic                           cod_slot;
  logic                           cod_first;
  part_e                          part_r;
  logic                           solve_credit_ok;
  logic                           cod_want;
  logic                           solve_want;
  logic                           cod_take;
  logic                           solve_take;
  logic                           prefer_solve_r;
  logic                           run_r;
  logic      [  COD_CREDIT_W-1:0] cod_credit_r;
  logic      [  COD_CREDIT_W-1:0] cod_credit_nxt;
  logic      [SOLVE_CREDIT_W-1:0] solve_credit_r;
  logic      [SOLVE_CREDIT_W-1:0] solve_credit_nxt;

  // active configuration
  logic                           active_epoch_r;
  logic      [              31:0] active_min_count_r;
  logic      [     MAX_ZONES-1:0] active_zone_enable_r;
  logic                           cfg_swap;
  logic      [              31:0] use_min_count;
  logic      [     MAX_ZONES-1:0] use_zone_enable;
  logic                           frame_taken_r;

  // accept stage
  logic                           accept_valid_r;
  div_ctl_t                       accept_ctl_r;
  logic      [         ACC_W-1:0] cod_sum;
  logic      [         NUM_W-1:0] accept_num_r;
  logic      [         DEN_W-1:0] accept_den_r;
  logic      [         DEN_W-1:0] accept_limit_r;
  div_ctl_t                       accept_ctl_nxt;
  logic      [         NUM_W-1:0] accept_num_nxt;
  logic      [         DEN_W-1:0] accept_den_nxt;
  logic      [         DEN_W-1:0] accept_limit_nxt;

  // sign stage, low half of the numerator magnitude
  logic                           sign_valid_r;
  div_ctl_t                       sign_ctl_r;
  logic      [        HALF_W-1:0] sign_num_hi_r;
  logic      [        HALF_W-1:0] sign_num_lo_r;
  logic                           sign_carry_r;
  logic      [         DEN_W-1:0] sign_den_r;
  logic      [          HALF_W:0] num_lo_sum;

  // high half of the numerator magnitude
  logic                           mag_valid_r;
  div_ctl_t                       mag_ctl_r;
  logic      [        HALF_W-1:0] mag_num_hi_r;
  logic      [        HALF_W-1:0] mag_num_lo_r;
  logic      [         DEN_W-1:0] mag_den_r;

  // divide steps, index 0 holds the overflow check result
  logic      [           STEPS:0] step_valid_r;
  div_ctl_t                       step_ctl_r           [STEPS+1];
  logic      [         DEN_W-1:0] step_rem_r           [STEPS+1];
  logic      [         QUO_W-1:0] step_quo_r           [STEPS+1];
  logic      [         DEN_W-1:0] step_den_r           [STEPS+1];

  // result stage
  logic                           res_valid_r;
  // the sign and saturation flags are spent in the stage before
  /* verilator lint_off UNUSEDSIGNAL */
  div_ctl_t                       res_ctl_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [         QUO_W-1:0] res_quo_r;
  logic      [         DEN_W-1:0] res_net_r;
  logic      [         QUO_W-1:0] res_quo_nxt;
  logic      [         DEN_W-1:0] res_net_nxt;
  div_ctl_t                       last_ctl;
  logic      [         QUO_W-1:0] last_quo;
  logic      [         DEN_W-1:0] last_den;
  item_hdr_t                      res_hdr;
  logic                           res_cod;
  logic      [         QUO_W-1:0] res_x_r;
  logic      [         QUO_W-1:0] res_y_r;

  // sums that bypass the divide stages
  typedef struct packed {
    logic signed [ACC_W-1:0] sum_z;
    logic signed [ACC_W-1:0] sum_x;
    logic signed [ACC_W-1:0] sum_y;
  } side_sums_t;

  side_sums_t                     side_in;
  side_sums_t                     side_out;
  logic                           side_ready;
  logic                           side_valid;
  logic      [  COD_CREDIT_W-1:0] side_count;

  // round robin between the ports, a port without credit steps aside
  // The credit is spent on the first slot of a request and the request is taken on its last.
  assign cod_first = (part_r == (TRANSAXIAL ? PART_X : PART_Z));
  assign cod_credit_ok = run_r && (cod_credit_r != '0);
  assign cod_slot_ok = cod_first ? cod_credit_ok : run_r;
  assign solve_credit_ok = run_r && (solve_credit_r != '0);
  assign cod_want = i_cod_valid && cod_slot_ok;
  assign solve_want = i_solve_valid && solve_credit_ok;
  assign cod_slot = cod_want && !(solve_want && prefer_solve_r);
  assign o_cod_ready = cod_slot_ok && !(solve_want && prefer_solve_r) && (part_r == PART_Z);
  assign o_solve_ready = solve_credit_ok && !(cod_want && !prefer_solve_r);
  assign cod_take = i_cod_valid && o_cod_ready;
  assign solve_take = i_solve_valid && o_solve_ready;

  always_comb begin
    cod_credit_nxt = cod_credit_r;
    if (cod_slot && cod_first && !i_cod_res_credit) begin
      cod_credit_nxt = cod_credit_r - COD_CREDIT_W'(1);
    end else if (!(cod_slot && cod_first) && i_cod_res_credit) begin
      cod_credit_nxt = cod_credit_r + COD_CREDIT_W'(1);
    end

    solve_credit_nxt = solve_credit_r;
    if (solve_take && !i_solve_res_credit) begin
      solve_credit_nxt = solve_credit_r - SOLVE_CREDIT_W'(1);
    end else if (!solve_take && i_solve_res_credit) begin
      solve_credit_nxt = solve_credit_r + SOLVE_CREDIT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      prefer_solve_r <= 1'b0;
      part_r <= TRANSAXIAL ? PART_X : PART_Z;
      cod_credit_r <= COD_CREDIT_W'(COD_RES_SLOTS);
      solve_credit_r <= SOLVE_CREDIT_W'(SOLVE_RES_SLOTS);
    end else begin
      run_r <= 1'b1;
      if (cod_slot && TRANSAXIAL) begin
        part_r <= (part_r == PART_Z) ? PART_X : part_e'(part_r + 2'd1);
      end
      if (cod_slot) begin
        prefer_solve_r <= 1'b1;
      end else if (solve_take) begin
        prefer_solve_r <= 1'b0;
      end
      cod_credit_r   <= cod_credit_nxt;
      solve_credit_r <= solve_credit_nxt;
    end
  end

  // epoch swap on the first item of a committed frame
  assign cfg_swap = cod_take && (i_cod.hdr.epoch != active_epoch_r);
  assign use_min_count = cfg_swap ? i_frame_cfg.min_count : active_min_count_r;
  assign use_zone_enable = cfg_swap ? i_frame_cfg.zone_enable : active_zone_enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_epoch_r <= 1'b0;
      active_min_count_r <= '0;
      active_zone_enable_r <= '0;
      frame_taken_r <= 1'b0;
    end else begin
      frame_taken_r <= cfg_swap;
      if (cfg_swap) begin
        active_epoch_r <= i_cod.hdr.epoch;
        active_min_count_r <= i_frame_cfg.min_count;
        active_zone_enable_r <= i_frame_cfg.zone_enable;
      end
    end
  end

  assign o_frame_taken = i_rst_n && frame_taken_r;

  // operands of the granted request
  always_comb begin
    case (part_r)
      PART_X:  cod_sum = i_cod.sum_x;
      PART_Y:  cod_sum = i_cod.sum_y;
      default: cod_sum = i_cod.sum_z;
    endcase
  end

  always_comb begin
    accept_ctl_nxt = '0;
    if (solve_take) begin
      accept_ctl_nxt.solve_class = 1'b1;
      accept_ctl_nxt.meta = META_W'(i_solve.tag);
      accept_num_nxt = i_solve.num;
      accept_den_nxt = i_solve.den;
      accept_limit_nxt = i_solve.floor;
    end else begin
      accept_ctl_nxt.part = part_r;
      accept_ctl_nxt.meta = META_W'(i_cod.hdr);
      accept_ctl_nxt.zone_on = use_zone_enable[i_cod.hdr.zone] && !i_cod.hdr.abort;
      accept_num_nxt = {
        {(NUM_W - ACC_W - COD_FRAC) {cod_sum[ACC_W-1]}}, cod_sum, COD_FRAC'(0)
      };
      accept_den_nxt = i_cod.sum_w;
      accept_limit_nxt = (use_min_count == '0) ? DEN_W'(1) : DEN_W'(use_min_count);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_valid_r <= 1'b0;
    end else begin
      accept_valid_r <= cod_slot || solve_take;
    end
  end

  always_ff @(posedge i_clk) begin
    accept_ctl_r   <= accept_ctl_nxt;
    accept_num_r   <= accept_num_nxt;
    accept_den_r   <= accept_den_nxt;
    accept_limit_r <= accept_limit_nxt;
  end

  // threshold compare, signs, low half of the numerator magnitude
  assign num_lo_sum = accept_num_r[NUM_W-1] ? {1'b0, ~accept_num_r[HALF_W-1:0]} + (HALF_W + 1)'(1)
                                            : {1'b0, accept_num_r[HALF_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sign_valid_r <= 1'b0;
    end else begin
      sign_valid_r <= accept_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sign_ctl_r <= accept_ctl_r;
    sign_ctl_r.below <= $signed(accept_den_r) < $signed(accept_limit_r);
    sign_ctl_r.num_neg <= accept_num_r[NUM_W-1];
    sign_ctl_r.den_neg <= accept_den_r[DEN_W-1];
    sign_num_hi_r <= accept_num_r[NUM_W-1:HALF_W];
    sign_num_lo_r <= num_lo_sum[HALF_W-1:0];
    sign_carry_r <= num_lo_sum[HALF_W];
    sign_den_r <= accept_den_r[DEN_W-1] ? DEN_W'(0) - accept_den_r : accept_den_r;
  end

  // high half of the numerator magnitude, carry from the low half
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mag_valid_r <= 1'b0;
    end else begin
      mag_valid_r <= sign_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    mag_ctl_r <= sign_ctl_r;
    mag_num_hi_r <= sign_ctl_r.num_neg ? ~sign_num_hi_r + HALF_W'(sign_carry_r) : sign_num_hi_r;
    mag_num_lo_r <= sign_num_lo_r;
    mag_den_r <= sign_den_r;
  end

  // overflow check, the quotient needs more than 32 bits when hi >= den
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_valid_r[0] <= 1'b0;
    end else begin
      step_valid_r[0] <= mag_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    step_ctl_r[0] <= mag_ctl_r;
    step_ctl_r[0].saturate <= DEN_W'(mag_num_hi_r) >= mag_den_r;
    step_rem_r[0] <= DEN_W'(mag_num_hi_r);
    step_quo_r[0] <= mag_num_lo_r;
    step_den_r[0] <= mag_den_r;
  end

  // restoring divide, one quotient bit per stage
  for (genvar k = 0; k < STEPS; k++) begin : g_step
    logic [DEN_W:0] shifted;
    logic [DEN_W:0] trial;
    logic           fits;

    // The dividend bits enter at the bottom of the remainder while the quotient
    // bits fill the word they vacate, so one register holds both.
    assign shifted = {step_rem_r[k], step_quo_r[k][QUO_W-1]};
    assign trial = shifted - {1'b0, step_den_r[k]};
    assign fits = !trial[DEN_W];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        step_valid_r[k+1] <= 1'b0;
      end else begin
        step_valid_r[k+1] <= step_valid_r[k];
      end
    end

    always_ff @(posedge i_clk) begin
      step_ctl_r[k+1] <= step_ctl_r[k];
      step_rem_r[k+1] <= fits ? trial[DEN_W-1:0] : shifted[DEN_W-1:0];
      step_quo_r[k+1] <= {step_quo_r[k][QUO_W-2:0], fits};
      step_den_r[k+1] <= step_den_r[k];
    end
  end

  // sign, saturation and net count
  assign last_ctl = step_ctl_r[STEPS];
  assign last_quo = step_quo_r[STEPS];
  assign last_den = step_den_r[STEPS];

  always_comb begin
    if (last_ctl.num_neg ^ last_ctl.den_neg) begin
      if (last_ctl.saturate || (last_quo > QUO_MIN)) begin
        res_quo_nxt = QUO_MIN;
      end else begin
        res_quo_nxt = QUO_W'(0) - last_quo;
      end
    end else begin
      if (last_ctl.saturate || last_quo[QUO_W-1]) begin
        res_quo_nxt = QUO_MAX;
      end else begin
        res_quo_nxt = last_quo;
      end
    end
    res_net_nxt = last_ctl.den_neg ? DEN_W'(0) - last_den : last_den;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= 1'b0;
    end else begin
      res_valid_r <= step_valid_r[STEPS];
    end
  end

  always_ff @(posedge i_clk) begin
    res_ctl_r <= last_ctl;
    res_quo_r <= res_quo_nxt;
    res_net_r <= res_net_nxt;
  end

  // results, an abort item carries only its header
  assign res_hdr = item_hdr_t'(res_ctl_r.meta[HDR_W-1:0]);
  // results still in the last stage are dropped in the first cycle of a reset
  assign res_cod = res_valid_r && !res_ctl_r.solve_class;
  assign o_cod_res_valid = i_rst_n && res_cod && (res_ctl_r.part == PART_Z);
  assign o_solve_res_valid = i_rst_n && res_valid_r && res_ctl_r.solve_class;

  always_comb begin
    o_cod_res = '0;
    o_cod_res.hdr = res_hdr;
    if (!res_hdr.abort) begin
      o_cod_res.below = res_ctl_r.below;
      o_cod_res.net   = res_net_r;
      o_cod_res.cod   = res_ctl_r.below ? '0 : res_quo_r;
    end

    o_solve_res.tag   = res_ctl_r.meta[DIV_TAG_W-1:0];
    o_solve_res.below = res_ctl_r.below;
    o_solve_res.quot  = res_quo_r;
  end

  // side FIFO, in request order, never deeper than the result credits
  always_comb begin
    side_in = '0;
    if (!i_cod.hdr.abort) begin
      side_in.sum_z = i_cod.sum_z;
      side_in.sum_x = i_cod.sum_x;
      side_in.sum_y = i_cod.sum_y;
    end
  end

  fw_fifo #(
      .WIDTH($bits(side_sums_t)),
      .DEPTH(COD_RES_SLOTS)
  ) u_side (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cod_take),
      .i_data (side_in),
      .o_ready(side_ready),
      .o_valid(side_valid),
      .o_data (side_out),
      .i_ready(o_cod_res_valid),
      .o_count(side_count)
  );

  // transaxial quotients wait here for the z quotient of their request
  always_ff @(posedge i_clk) begin
    if (res_cod && (res_ctl_r.part == PART_X)) begin
      res_x_r <= res_quo_r;
    end
    if (res_cod && (res_ctl_r.part == PART_Y)) begin
      res_y_r <= res_quo_r;
    end
  end

  always_comb begin
    o_cod_side = '0;
    o_cod_side.sum_z = side_out.sum_z;
    o_cod_side.sum_x = side_out.sum_x;
    o_cod_side.sum_y = side_out.sum_y;
    if (TRANSAXIAL && !res_hdr.abort && !res_ctl_r.below) begin
      o_cod_side.cod_x = res_x_r;
      o_cod_side.cod_y = res_y_r;
    end
  end

  assign o_low_zone = o_cod_res_valid && res_ctl_r.zone_on && res_ctl_r.below;

`ifndef SYNTHESIS
  // side FIFO follows the results
  a_side_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cod_take |-> side_ready);
  a_side_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(side_count) + 32'(cod_credit_r) <= COD_RES_SLOTS);
  a_side_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cod_res_valid |-> side_valid);

  // credits within range
  a_cod_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cod_credit_r <= COD_CREDIT_W'(COD_RES_SLOTS));
  a_solve_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    solve_credit_r <= SOLVE_CREDIT_W'(SOLVE_RES_SLOTS));
  a_cod_credit_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cod_res_credit && !(cod_slot && cod_first) |-> cod_credit_r != COD_CREDIT_W'(COD_RES_SLOTS));
  a_solve_credit_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_solve_res_credit && !solve_take |-> solve_credit_r != SOLVE_CREDIT_W'(SOLVE_RES_SLOTS));

  // one grant per cycle, never without credit
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(cod_slot && solve_take));
  a_cod_grant_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cod_slot && cod_first |-> cod_credit_ok);

  // a request keeps its slots in a row of its own port
  a_part_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cod_first |-> i_cod_valid);
  a_part_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) part_r inside {PART_X, PART_Y, PART_Z});
  a_solve_grant_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_solve_ready |-> solve_credit_ok);

  // requests hold until taken
  a_cod_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cod_valid && !o_cod_ready |=> i_cod_valid && $stable(
      i_cod
  ));
  a_solve_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_solve_valid && !o_solve_ready |=> i_solve_valid && $stable(
      i_solve
  ));

  // a port that lost the round robin wins the next cycle
  a_cod_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cod_valid && cod_slot_ok && !cod_slot |=> cod_slot);
  a_solve_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_solve_valid && solve_credit_ok && !o_solve_ready |=> o_solve_ready);

  // results leave in request order on each port
  logic [META_W-1:0] cod_order_q  [$];
  logic [META_W-1:0] solve_order_q[$];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      cod_order_q.delete();
      solve_order_q.delete();
    end else begin
      if (o_cod_res_valid) begin
        a_cod_order : assert (cod_order_q.size() != 0 && cod_order_q[0] == res_ctl_r.meta);
        if (cod_order_q.size() != 0) begin
          void'(cod_order_q.pop_front());
        end
      end
      if (o_solve_res_valid) begin
        a_solve_order : assert (solve_order_q.size() != 0 && solve_order_q[0] == res_ctl_r.meta);
        if (solve_order_q.size() != 0) begin
          void'(solve_order_q.pop_front());
        end
      end
      if (cod_take) begin
        cod_order_q.push_back(META_W'(i_cod.hdr));
      end
      if (solve_take) begin
        solve_order_q.push_back(META_W'(i_solve.tag));
      end
    end
  end
`endif

endmodule

module fw_pred
  import fw_pkg::*;
  import fw_reg_pkg::*;
#(
    parameter int VARIANT = VARIANT_CLINICAL,
    localparam int ZONES = zones_of(VARIANT)
) (
    input logic i_clk,
    input logic i_rst_n,

    // frame samples from conditioning
    input  logic          i_frame_valid,
    input  frame_sample_t i_frame,
    output logic          o_frame_ready,

    // rate bin for the next frame, always accepted
    output logic                  o_rate_valid,
    output logic [RATE_BIN_W-1:0] o_rate_bin,

    // frame sample with its prediction to gating
    output logic          o_frame_valid,
    output frame_sample_t o_frame,
    output pred_fields_t  o_pred,
    input  logic          i_frame_ready,

    // model array
    input  logic                           i_mframe_valid,
    input  model_frame_t                   i_mframe,
    output logic                           o_mframe_ready,
    input  logic          [PRED_LANES-1:0] i_operand_valid,
    input  pred_operand_t [PRED_LANES-1:0] i_operand,
    input  logic                           i_pair_valid,
    input  solve_pair_t                    i_pair,
    output logic                           o_pair_ready,
    output logic                           o_theta_valid,
    output theta_ret_t                     o_theta,
    input  logic                           i_theta_ready,
    input  logic                           i_theta_load_valid,
    input  theta_ret_t                     i_theta_load,

    // divider solve port
    output logic     o_div_valid,
    output div_req_t o_div,
    input  logic     i_div_ready,
    input  logic     i_div_res_valid,
    input  div_res_t i_div_res,
    output logic     o_div_res_credit,

    // registers
    /* verilator lint_off UNUSEDSIGNAL */  // shared frame group, some fields read
    input  frame_cfg_t                    i_frame_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          o_frame_taken,
    output logic                          o_pivot_valid,
    output logic       [       CTX_W-1:0] o_pivot_ctx,
    input  logic                          i_host_rd_valid,
    input  logic       [MODEL_ADDR_W-1:0] i_host_rd_addr,
    output logic                          o_host_rd_valid,
    output logic       [            31:0] o_host_rd_data
);

  localparam int CTX_IDX_W = (ZONES > 1) ? $clog2(ZONES) : 1;
  localparam int STEP_LATENCY = 9;
  localparam int ROUND_LEN = (ZONES > STEP_LATENCY - 1) ? ZONES : STEP_LATENCY - 1;
  localparam int SLOT_W = $clog2(ROUND_LEN);
  localparam int OUTSTANDING_W = $clog2(ZONES * MAX_HORIZON + 1);
  localparam int COMBINE_LEN = ZONES + 3;
  localparam int COMBINE_W = $clog2(COMBINE_LEN + 1);
  localparam int SPLIT_W = SAMPLE_W / 2;
  localparam int PART_HI_W = SPLIT_W + WEIGHT_W;
  localparam int PART_LO_W = SPLIT_W + 1 + WEIGHT_W;
  localparam int SUM_W = COMBINE_SUM_W;
  localparam int SCALED_W = COMBINE_SCALED_W;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_MODEL,
    ST_ISSUE,
    ST_DRAIN,
    ST_COMBINE,
    ST_RESULT,
    ST_FLAG,
    ST_OUT
  } state_e;


  // frame control
  state_e                                               state_r;
  frame_sample_t                                        frame_r;
  logic                                                 accept;
  logic                                                 take;
  logic                                                 taken_r;
  logic                                                 epoch_r;
  logic                                                 rate_go_r;

  // active frame group
  logic          [         ZONES-1:0]                   zone_enable_r;
  logic          [         ZONES-1:0]                   polarity_r;
  logic          [         ZONES-1:0][WEIGHT_W-1:0]     weight_r;
  logic          [ PRED_STEP_W-1:0]                     last_step_r;
  logic                                                 pred_en_r;
  logic          [              31:0]                   resid_limit_r;
  logic          [              15:0]                   rate_hyst_r;
  logic          [               3:0]                   rate_smooth_r;
  logic          [     RATE_BINS-2:0][            15:0] rate_edge_r;

  // rate
  logic                                                 rate_valid;
  logic          [      PERIOD_W-1:0]                   period;
  logic          [    RATE_BIN_W-1:0]                   rate_bin;
  logic          [      PERIOD_W-1:0]                   period_r;
  logic          [    RATE_BIN_W-1:0]                   bin_r;

  // step issue
  logic          [         ZONES-1:0]                   predict_r;
  logic          [ PRED_STEP_W-1:0]                     round_r;
  logic          [        SLOT_W-1:0]                   slot_r;
  logic                                                 issue_valid;
  logic          [     CTX_IDX_W-1:0]                   issue_ctx;
  logic                                                 issue_done;
  logic                                                 mframe_take;
  logic          [ OUTSTANDING_W-1:0]                   outstanding_r;
  logic          [     MAX_ORDER-1:0][     THETA_W-1:0] theta_rd;
  logic                                                 result_valid;
  logic          [     CTX_IDX_W-1:0]                   result_ctx;
  logic          [   PRED_STEP_W-1:0]                   result_step;
  logic signed   [      SAMPLE_W-1:0]                   result;
  logic          [         ZONES-1:0][    SAMPLE_W-1:0] first_r;
  logic          [         ZONES-1:0][    SAMPLE_W-1:0] last_r;

  // combination of the zone predictions
  logic          [     COMBINE_W-1:0]                   combine_r;
  logic          [     CTX_IDX_W-1:0]                   combine_zone;
  logic                                                 combine_valid;
  logic                                                 sel_valid_r;
  logic signed   [      SAMPLE_W-1:0]                   sel_last_r;
  logic signed   [      SAMPLE_W-1:0]                   sel_first_r;
  logic signed   [      WEIGHT_W-1:0]                   sel_weight_r;
  logic                                                 prod_valid_r;
  logic signed   [     PART_HI_W-1:0]                   prod_last_hi_r;
  logic signed   [     PART_LO_W-1:0]                   prod_last_lo_r;
  logic signed   [     PART_HI_W-1:0]                   prod_first_hi_r;
  logic signed   [     PART_LO_W-1:0]                   prod_first_lo_r;
  logic signed   [         SUM_W-1:0]                   sum_last_r;
  logic signed   [         SUM_W-1:0]                   sum_first_r;
  logic signed   [      SAMPLE_W-1:0]                   chat;
  logic signed   [      SAMPLE_W-1:0]                   chat1;

  // residual and result
  logic                                                 chat1_valid_r;
  logic signed   [      SAMPLE_W-1:0]                   chat1_prev_r;
  logic signed   [       RESID_W-1:0]                   resid_r;
  logic          [       RESID_W-1:0]                   resid_abs;
  logic signed   [      SAMPLE_W-1:0]                   chat_r;
  logic signed   [         AMP_W-1:0]                   ahat_r;
  logic                                                 irregular_r;

  // frame sequence, one frame at a time
  assign accept = (state_r == ST_IDLE) && i_frame_valid;
  assign take = accept && (i_frame.epoch != epoch_r);
  assign o_frame_ready = (state_r == ST_IDLE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      case (state_r)
        ST_IDLE: begin
          if (accept) begin
            state_r <= ST_MODEL;
          end
        end
        ST_MODEL: begin
          if (i_mframe_valid) begin
            state_r <= frame_r.abort ? ST_OUT : ST_ISSUE;
          end
        end
        ST_ISSUE: begin
          if (issue_done) begin
            state_r <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (outstanding_r == '0) begin
            state_r <= ST_COMBINE;
          end
        end
        ST_COMBINE: begin
          if (int'(combine_r) == COMBINE_LEN - 1) begin
            state_r <= ST_RESULT;
          end
        end
        ST_RESULT: state_r <= ST_FLAG;
        ST_FLAG: state_r <= ST_OUT;
        ST_OUT: begin
          if (i_frame_ready) begin
            state_r <= ST_IDLE;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      frame_r <= i_frame;
    end
  end

  // frame group, taken with the first frame that carries the new epoch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r       <= 1'b0;
      taken_r       <= 1'b0;
      zone_enable_r <= '0;
      polarity_r    <= '0;
      weight_r      <= '0;
      last_step_r   <= '0;
      pred_en_r     <= 1'b0;
      resid_limit_r <= '0;
      rate_hyst_r   <= '0;
      rate_smooth_r <= '0;
      rate_edge_r   <= '0;
    end else begin
      taken_r <= take;
      if (take) begin
        epoch_r       <= i_frame.epoch;
        zone_enable_r <= i_frame_cfg.zone_enable[ZONES-1:0];
        polarity_r    <= i_frame_cfg.polarity[ZONES-1:0];
        weight_r      <= i_frame_cfg.weight[ZONES-1:0];
        last_step_r   <= i_frame_cfg.delay_comp;
        pred_en_r     <= i_frame_cfg.pred_en;
        resid_limit_r <= i_frame_cfg.resid_limit;
        rate_hyst_r   <= i_frame_cfg.rate_hyst;
        rate_smooth_r <= i_frame_cfg.rate_smooth;
        rate_edge_r   <= i_frame_cfg.rate_edge;
      end
    end
  end

  assign o_frame_taken = taken_r;

  // rate, from the frame sample alone so conditioning can go on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rate_go_r <= 1'b0;
    end else begin
      rate_go_r <= accept;
    end
  end

  fw_pred_rate u_rate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (rate_go_r),
      .i_abort    (frame_r.abort),
      .i_low_count(frame_r.low_count),
      .i_combined (frame_r.combined),
      .i_hyst     (rate_hyst_r),
      .i_smooth   (rate_smooth_r),
      .i_edge     (rate_edge_r),
      .o_valid    (rate_valid),
      .o_period   (period),
      .o_bin      (rate_bin)
  );

  always_ff @(posedge i_clk) begin
    if (rate_valid) begin
      period_r <= period;
      bin_r    <= rate_bin;
    end
  end

  assign o_rate_valid = rate_valid;
  assign o_rate_bin = rate_bin;

  // step issue, round by round so a step sees the step before written back
  assign issue_ctx = slot_r[CTX_IDX_W-1:0];
  assign issue_valid = (state_r == ST_ISSUE) && (int'(slot_r) < ZONES) && predict_r[issue_ctx];
  assign issue_done = (state_r == ST_ISSUE) && (int'(slot_r) == ROUND_LEN - 1)
      && (round_r == last_step_r);
  assign mframe_take = ((state_r == ST_MODEL) && i_mframe_valid && frame_r.abort) || issue_done;
  assign o_mframe_ready = mframe_take;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_MODEL) begin
      predict_r <= zone_enable_r & i_mframe.fresh[ZONES-1:0];
      round_r   <= '0;
      slot_r    <= '0;
    end else if (state_r == ST_ISSUE) begin
      if (int'(slot_r) == ROUND_LEN - 1) begin
        slot_r  <= '0;
        round_r <= round_r + 1'b1;
      end else begin
        slot_r <= slot_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + OUTSTANDING_W'(issue_valid) - OUTSTANDING_W'(result_valid);
    end
  end

  fw_pred_step #(
      .ZONES(ZONES)
  ) u_step (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_operand_valid(i_operand_valid),
      .i_operand      (i_operand),
      .i_clear        (mframe_take),
      .i_issue_valid  (issue_valid),
      .i_issue_ctx    (issue_ctx),
      .i_issue_step   (round_r),
      .i_theta        (theta_rd),
      .o_result_valid (result_valid),
      .o_result_ctx   (result_ctx),
      .o_result_step  (result_step),
      .o_result       (result)
  );

  // first and last step of every zone, zero where nothing was predicted
  always_ff @(posedge i_clk) begin
    if ((state_r == ST_MODEL) && i_mframe_valid) begin
      first_r <= '0;
      last_r  <= '0;
    end else if (result_valid) begin
      if (result_step == '0) begin
        first_r[result_ctx] <= result;
      end
      if (result_step == last_step_r) begin
        last_r[result_ctx] <= result;
      end
    end
  end

  // theta store and solve
  fw_pred_solve #(
      .VARIANT(VARIANT)
  ) u_solve (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_pair_valid      (i_pair_valid),
      .i_pair            (i_pair),
      .o_pair_ready      (o_pair_ready),
      .o_theta_valid     (o_theta_valid),
      .o_theta           (o_theta),
      .i_theta_ready     (i_theta_ready),
      .i_theta_load_valid(i_theta_load_valid),
      .i_theta_load      (i_theta_load),
      .o_div_valid       (o_div_valid),
      .o_div             (o_div),
      .i_div_ready       (i_div_ready),
      .i_div_res_valid   (i_div_res_valid),
      .i_div_res         (i_div_res),
      .o_div_res_credit  (o_div_res_credit),
      .o_pivot_valid     (o_pivot_valid),
      .o_pivot_ctx       (o_pivot_ctx),
      .i_theta_rd_ctx    (issue_ctx),
      .o_theta_rd        (theta_rd),
      .i_host_rd_valid   (i_host_rd_valid),
      .i_host_rd_addr    (i_host_rd_addr),
      .o_host_rd_valid   (o_host_rd_valid),
      .o_host_rd_data    (o_host_rd_data)
  );

  // combination: select and polarity, weight products, sums
  assign combine_zone = CTX_IDX_W'(combine_r);
  assign combine_valid = (state_r == ST_COMBINE) && (int'(combine_r) < ZONES);

  always_ff @(posedge i_clk) begin
    if (state_r != ST_COMBINE) begin
      combine_r <= '0;
    end else begin
      combine_r <= combine_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_valid_r  <= 1'b0;
      prod_valid_r <= 1'b0;
    end else begin
      sel_valid_r  <= combine_valid;
      prod_valid_r <= sel_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sel_last_r   <= polarize(last_r[combine_zone], polarity_r[combine_zone]);
    sel_first_r  <= polarize(first_r[combine_zone], polarity_r[combine_zone]);
    sel_weight_r <= zone_enable_r[combine_zone] ? $signed(weight_r[combine_zone]) : '0;
  end

  always_ff @(posedge i_clk) begin
    prod_last_hi_r <= PART_HI_W'($signed(sel_last_r[SAMPLE_W-1:SPLIT_W])) * PART_HI_W'(sel_weight_r);
    prod_last_lo_r <= PART_LO_W'($signed({1'b0, sel_last_r[SPLIT_W-1:0]}))
        * PART_LO_W'(sel_weight_r);
    prod_first_hi_r <= PART_HI_W'($signed(sel_first_r[SAMPLE_W-1:SPLIT_W]))
        * PART_HI_W'(sel_weight_r);
    prod_first_lo_r <= PART_LO_W'($signed({1'b0, sel_first_r[SPLIT_W-1:0]}))
        * PART_LO_W'(sel_weight_r);
  end

  always_ff @(posedge i_clk) begin
    if (state_r != ST_COMBINE) begin
      sum_last_r  <= '0;
      sum_first_r <= '0;
    end else if (prod_valid_r) begin
      sum_last_r  <= sum_last_r + (SUM_W'(prod_last_hi_r) <<< SPLIT_W) + SUM_W'(prod_last_lo_r);
      sum_first_r <= sum_first_r + (SUM_W'(prod_first_hi_r) <<< SPLIT_W)
          + SUM_W'(prod_first_lo_r);
    end
  end

  assign chat  = sat_combined(SCALED_W'(sum_last_r >>> WEIGHT_FRAC));
  assign chat1 = sat_combined(SCALED_W'(sum_first_r >>> WEIGHT_FRAC));

  // residual against the one-step prediction of the frame before
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chat1_valid_r <= 1'b0;
    end else if ((state_r == ST_MODEL) && i_mframe_valid && frame_r.abort) begin
      chat1_valid_r <= 1'b0;
    end else if (state_r == ST_RESULT) begin
      chat1_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_RESULT) begin
      chat1_prev_r <= chat1;
      chat_r       <= chat;
      ahat_r       <= sat_amplitude((SAMPLE_W - AMP_SHIFT)'(chat >>> AMP_SHIFT));
      resid_r      <= chat1_valid_r
          ? RESID_W'(frame_r.combined) - RESID_W'(chat1_prev_r) : '0;
    end
  end

  assign resid_abs = (resid_r < 0) ? RESID_W'(-resid_r) : RESID_W'(resid_r);

  always_ff @(posedge i_clk) begin
    if (state_r == ST_FLAG) begin
      irregular_r <= pred_en_r && (resid_limit_r != '0) && (32'(resid_abs) > resid_limit_r);
    end
  end

  // output, an abort carries no prediction
  assign o_frame_valid = (state_r == ST_OUT);
  assign o_frame = frame_r;

  always_comb begin
    o_pred = '0;
    if (!frame_r.abort) begin
      o_pred.irregular = irregular_r;
      o_pred.pred_combined = chat_r;
      o_pred.pred_amplitude = ahat_r;
      o_pred.residual = resid_r;
      o_pred.period = period_r;
      o_pred.rate_bin = bin_r;
    end
  end

`ifndef SYNTHESIS
  mframe_matches_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mframe_take |-> (i_mframe.frame == frame_r.frame) && (i_mframe.abort == frame_r.abort));

  mframe_taken_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mframe_take |-> i_mframe_valid);

  no_operand_during_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_ISSUE) |-> (i_operand_valid == '0));

  rate_before_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_OUT) && !frame_r.abort |-> !rate_go_r);

  results_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_COMBINE) |-> (outstanding_r == '0) && !result_valid);

  frame_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_frame_valid && !i_frame_ready |=> o_frame_valid && $stable(o_frame) && $stable(o_pred));

  no_result_without_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    result_valid |-> (outstanding_r != '0));
`endif

endmodule

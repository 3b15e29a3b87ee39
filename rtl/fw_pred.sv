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
    output logic          [           1:0] o_half_busy,
    input  logic [QR_SLOTS-1:0][ZONES-1:0] i_record,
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
  localparam int COMBINE_LEN = 3;
  localparam int COMBINE_W = $clog2(COMBINE_LEN + 1);
  localparam int SPLIT_W = SAMPLE_W / 2;
  localparam int PART_HI_W = SPLIT_W + WEIGHT_W;
  localparam int PART_LO_W = SPLIT_W + 1 + WEIGHT_W;
  localparam int SUM_W = COMBINE_SUM_W;
  localparam int SCALED_W = COMBINE_SCALED_W;

  typedef logic [MAX_ORDER-1:0][THETA_W-1:0] theta_vec_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_MODEL,
    ST_ISSUE,
    ST_COMBINE,
    ST_RESULT,
    ST_FLAG,
    ST_OUT
  } state_e;


  // frame held at the input while the frame ahead is predicted
  logic                                                 in_valid_r;
  frame_sample_t                                        in_r;
  logic                                                 in_accept;
  logic                                                 in_epoch_r;
  logic                                                 in_rated_r;
  logic          [      PERIOD_W-1:0]                   in_period_r;
  logic          [    RATE_BIN_W-1:0]                   in_bin_r;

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

  // model frames, one per operand bank half
  model_frame_t                                         mframe_r      [2];
  logic          [               1:0]                   half_busy_r;
  logic                                                 head_half_r;
  logic                                                 mframe_take;
  logic                                                 head_ready;
  logic                                                 release_half;
  logic                                                 abort_done;
  logic                                                 fill_half_r;

  // theta of the frame in prediction, kept by the solve until the half is released
  logic                                                 theta_rd_en;
  logic                                                 theta_rd_half;
  logic          [     CTX_IDX_W-1:0]                   theta_rd_ctx;
  theta_vec_t                                           theta_rd_data;

  // steps
  logic          [         ZONES-1:0]                   predict_r;
  logic                                                 step_start;
  logic                                                 step_busy;
  logic                                                 step_done;
  logic                                                 result_valid;
  logic          [     CTX_IDX_W-1:0]                   result_ctx;
  logic          [   PRED_STEP_W-1:0]                   result_step;
  logic signed   [      SAMPLE_W-1:0]                   result;

  // combination of the zone predictions
  logic          [     COMBINE_W-1:0]                   combine_r;
  logic                                                 sel_valid_r;
  logic                                                 sel_first_r;
  logic                                                 sel_last_r;
  logic          [         ZONES-1:0]                   frame_polarity;
  logic signed   [      SAMPLE_W-1:0]                   sel_value_r;
  logic signed   [      WEIGHT_W-1:0]                   sel_weight_r;
  logic                                                 prod_valid_r;
  logic                                                 prod_first_r;
  logic                                                 prod_last_r;
  logic signed   [     PART_HI_W-1:0]                   prod_hi_r;
  logic signed   [     PART_LO_W-1:0]                   prod_lo_r;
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

  // The input register takes a frame while the one ahead is predicted, and the rate bin of
  // the frame goes back at once. Conditioning waits for that bin before it starts the next
  // frame, whose zone samples can then reach the array during the prediction.
  assign in_accept = i_frame_valid && !in_valid_r;
  assign o_frame_ready = !in_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      in_rated_r <= 1'b0;
    end else begin
      // an abort has no rate bin
      if (in_accept) begin
        in_valid_r <= 1'b1;
        in_rated_r <= i_frame.abort;
      end else if (accept) begin
        in_valid_r <= 1'b0;
      end
      if (rate_valid) begin
        in_rated_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_accept) begin
      in_r <= i_frame;
    end
    if (rate_valid) begin
      in_period_r <= period;
      in_bin_r <= rate_bin;
    end
  end

  // frame sequence, one frame at a time
  assign accept = (state_r == ST_IDLE) && in_valid_r && in_rated_r;
  assign take = accept && (in_r.epoch != epoch_r);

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
          if (head_ready) begin
            state_r <= frame_r.abort ? ST_OUT : ST_ISSUE;
          end
        end
        ST_ISSUE: begin
          if (step_done) begin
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
      frame_r <= in_r;
    end
  end

  // frame group, taken with the first frame that carries the new epoch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r       <= 1'b0;
      taken_r       <= 1'b0;
      zone_enable_r <= '0;
      weight_r      <= '0;
      last_step_r   <= '0;
      pred_en_r     <= 1'b0;
      resid_limit_r <= '0;
    end else begin
      taken_r <= take;
      if (take) begin
        epoch_r       <= in_r.epoch;
        zone_enable_r <= i_frame_cfg.zone_enable[ZONES-1:0];
        weight_r      <= i_frame_cfg.weight[ZONES-1:0];
        last_step_r   <= i_frame_cfg.delay_comp;
        pred_en_r     <= i_frame_cfg.pred_en;
        resid_limit_r <= i_frame_cfg.resid_limit;
      end
    end
  end

  // The rate fields are taken when the first frame of the new epoch enters, because its rate
  // is formed there. The group stays pending until the rest is taken with the same frame.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_epoch_r    <= 1'b0;
      rate_hyst_r   <= '0;
      rate_smooth_r <= '0;
      rate_edge_r   <= '0;
    end else if (in_accept && (i_frame.epoch != in_epoch_r)) begin
      in_epoch_r    <= i_frame.epoch;
      rate_hyst_r   <= i_frame_cfg.rate_hyst;
      rate_smooth_r <= i_frame_cfg.rate_smooth;
      rate_edge_r   <= i_frame_cfg.rate_edge;
    end
  end

  assign o_frame_taken = taken_r;

  // rate, from the frame sample alone so conditioning can go on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rate_go_r <= 1'b0;
    end else begin
      rate_go_r <= in_accept;
    end
  end

  fw_pred_rate u_rate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (rate_go_r),
      .i_abort    (in_r.abort),
      .i_low_count(in_r.low_count),
      .i_combined (in_r.combined),
      .i_hyst     (rate_hyst_r),
      .i_smooth   (rate_smooth_r),
      .i_edge     (rate_edge_r),
      .o_valid    (rate_valid),
      .o_period   (period),
      .o_bin      (rate_bin)
  );

  always_ff @(posedge i_clk) begin
    if (accept) begin
      period_r <= in_period_r;
      bin_r    <= in_bin_r;
    end
  end

  assign o_rate_valid = rate_valid;
  assign o_rate_bin = rate_bin;

  // Model frames are taken into the half they name while that half is free, so the array can
  // fill one half while the other is predicted.
  assign o_mframe_ready = !half_busy_r[i_mframe.half];
  assign mframe_take = i_mframe_valid && o_mframe_ready;
  assign head_ready = half_busy_r[head_half_r];
  assign abort_done = (state_r == ST_MODEL) && head_ready && frame_r.abort;
  assign release_half = step_done;
  assign step_start = (state_r == ST_MODEL) && head_ready && !frame_r.abort;
  assign o_half_busy = half_busy_r;

  // The array fills the half after that of the last model frame taken, and the half of the
  // frame after it once that half is released. An abort frees its half and leaves the operands
  // in it, so the host samples of an abandoned frame go to the next frame, which takes the same
  // half.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_busy_r <= '0;
      head_half_r <= 1'b0;
      fill_half_r <= 1'b0;
    end else begin
      if (mframe_take && !i_mframe.abort) begin
        fill_half_r <= !i_mframe.half;
      end
      if (mframe_take) begin
        half_busy_r[i_mframe.half] <= 1'b1;
      end
      if (release_half) begin
        half_busy_r[head_half_r] <= 1'b0;
        head_half_r <= !head_half_r;
      end else if (abort_done) begin
        half_busy_r[head_half_r] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (mframe_take) begin
      mframe_r[i_mframe.half] <= i_mframe;
    end
  end

  // steps of every context, the results of contexts with nothing to predict are dropped
  always_ff @(posedge i_clk) begin
    if (step_start) begin
      predict_r <= zone_enable_r & mframe_r[head_half_r].fresh[ZONES-1:0];
    end
  end

  fw_pred_step #(
      .ZONES(ZONES)
  ) u_step (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_operand_valid(i_operand_valid),
      .i_operand      (i_operand),
      .i_operand_half (i_operand[0].half),
      .o_theta_rd_en  (theta_rd_en),
      .o_theta_rd_half(theta_rd_half),
      .o_theta_rd_ctx (theta_rd_ctx),
      .i_theta_rd_data(theta_rd_data),
      .i_release      (release_half),
      .i_release_half (head_half_r),
      .i_start        (step_start),
      .i_half         (head_half_r),
      .o_busy         (step_busy),
      .o_done         (step_done),
      .o_result_valid (result_valid),
      .o_result_ctx   (result_ctx),
      .o_result_step  (result_step),
      .o_result       (result)
  );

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
      .i_record          (i_record),
      .i_snap            (mframe_take),
      .i_snap_half       (i_mframe.half),
      .i_snap_slot       (i_mframe.slot),
      .i_release         (release_half || abort_done),
      .i_release_half    (head_half_r),
      .i_pred_rd_en      (theta_rd_en),
      .i_pred_rd_half    (theta_rd_half),
      .i_pred_rd_ctx     (theta_rd_ctx),
      .o_pred_rd_data    (theta_rd_data),
      .i_host_rd_valid   (i_host_rd_valid),
      .i_host_rd_addr    (i_host_rd_addr),
      .o_host_rd_valid   (o_host_rd_valid),
      .o_host_rd_data    (o_host_rd_data)
  );

  // The first and the last step of every predicted zone are weighted and summed as they come
  // out, in any zone order. A zone with nothing to predict adds zero.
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
      sel_valid_r  <= result_valid && predict_r[result_ctx]
          && ((result_step == '0) || (result_step == last_step_r));
      prod_valid_r <= sel_valid_r;
    end
  end

  // polarity in band with the frame
  assign frame_polarity = frame_r.polarity[ZONES-1:0];

  always_ff @(posedge i_clk) begin
    sel_first_r  <= (result_step == '0);
    sel_last_r   <= (result_step == last_step_r);
    sel_value_r  <= polarize(result, frame_polarity[result_ctx]);
    sel_weight_r <= $signed(weight_r[result_ctx]);
  end

  always_ff @(posedge i_clk) begin
    prod_first_r <= sel_first_r;
    prod_last_r  <= sel_last_r;
    prod_hi_r    <= PART_HI_W'($signed(sel_value_r[SAMPLE_W-1:SPLIT_W])) * PART_HI_W'(sel_weight_r);
    prod_lo_r    <= PART_LO_W'($signed({1'b0, sel_value_r[SPLIT_W-1:0]})) * PART_LO_W'(sel_weight_r);
  end

  always_ff @(posedge i_clk) begin
    if (step_start) begin
      sum_last_r  <= '0;
      sum_first_r <= '0;
    end else if (prod_valid_r) begin
      if (prod_last_r) begin
        sum_last_r <= sum_last_r + (SUM_W'(prod_hi_r) <<< SPLIT_W) + SUM_W'(prod_lo_r);
      end
      if (prod_first_r) begin
        sum_first_r <= sum_first_r + (SUM_W'(prod_hi_r) <<< SPLIT_W) + SUM_W'(prod_lo_r);
      end
    end
  end

  assign chat  = sat_combined(SCALED_W'(sum_last_r >>> WEIGHT_FRAC));
  assign chat1 = sat_combined(SCALED_W'(sum_first_r >>> WEIGHT_FRAC));

  // residual against the one-step prediction of the frame before
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chat1_valid_r <= 1'b0;
    end else if (abort_done) begin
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
    (state_r == ST_MODEL) && head_ready |-> (mframe_r[head_half_r].frame == frame_r.frame)
        && (mframe_r[head_half_r].abort == frame_r.abort));

  no_operand_to_busy_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_operand_valid != '0) |-> !half_busy_r[i_operand[0].half]);

  mframe_in_fill_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mframe_take |-> (i_mframe.half == fill_half_r));

  halves_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mframe_take && (half_busy_r != '0) |-> (i_mframe.half != head_half_r));

  step_only_in_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_busy |-> (state_r == ST_ISSUE));

  // one rate per frame, formed while the frame waits at the input
  rate_of_held_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rate_valid |-> in_valid_r && !in_rated_r);

  // Every product of a combination uses the polarity vector that came in with the frame being
  // combined, checked against a copy taken from the input register.
  logic [    ZONES-1:0] port_polarity_r;
  logic [  FRAME_W-1:0] port_frame_r;
  logic                 sel_check_r;
  logic                 sel_polarity_r;
  logic signed [SAMPLE_W-1:0] sel_result_r;

  always_ff @(posedge i_clk) begin
    if (accept) begin
      port_polarity_r <= in_r.polarity[ZONES-1:0];
      port_frame_r <= in_r.frame;
    end
    sel_check_r <= result_valid && predict_r[result_ctx];
    sel_polarity_r <= port_polarity_r[result_ctx];
    sel_result_r <= result;
  end

  combines_with_frame_vector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sel_check_r |-> (sel_value_r == polarize(sel_result_r, sel_polarity_r)));

  combines_frame_of_model :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    result_valid |-> (state_r inside {ST_ISSUE, ST_COMBINE}) &&
      (mframe_r[head_half_r].frame == port_frame_r));

  frame_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_frame_valid && !i_frame_ready |=> o_frame_valid && $stable(o_frame) && $stable(o_pred));
`endif

endmodule

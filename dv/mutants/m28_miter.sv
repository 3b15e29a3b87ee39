module fw_gate_hist_miter
  import fw_pkg::*;
  import fw_reg_pkg::*;
(
    input logic          i_clk,
    input logic          i_rst_n,
    input logic          i_frame_valid,
    input frame_sample_t i_frame,
    input pred_fields_t  i_pred,
    input logic          i_marker_ready,
    input frame_cfg_t    i_frame_cfg
);

  localparam int CUTS = MAX_GATES - 1;

  // reference unit, with the reference histogram inside
  logic          frame_ready;
  logic          marker_valid;
  marker_req_t   marker;
  logic          result_valid;
  frame_result_t result;
  logic          frame_taken;
  logic          reject;

  fw_gate u_gate (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_frame_valid (i_frame_valid),
      .i_frame       (i_frame),
      .i_pred        (i_pred),
      .o_frame_ready (frame_ready),
      .o_marker_valid(marker_valid),
      .o_marker      (marker),
      .i_marker_ready(i_marker_ready),
      .o_result_valid(result_valid),
      .o_result      (result),
      .i_frame_cfg   (i_frame_cfg),
      .o_frame_taken (frame_taken),
      .o_reject      (reject)
  );

  // faulty histogram, fed with the very requests that the reference histogram receives
  logic                            mutant_ready;
  logic                            mutant_done;
  logic                            mutant_learning;
  logic [CUTS-1:0][HIST_BIN_W-1:0] mutant_cut;

  fw_gate_hist_mutant u_mutant (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req_valid   (u_gate.u_hist.i_req_valid),
      .o_req_ready   (mutant_ready),
      .i_req_clear   (u_gate.u_hist.i_req_clear),
      .i_req_admit   (u_gate.u_hist.i_req_admit),
      .i_req_bin     (u_gate.u_hist.i_req_bin),
      .i_req_weight  (u_gate.u_hist.i_req_weight),
      .i_req_descend (u_gate.u_hist.i_req_descend),
      .i_req_cuts    (u_gate.u_hist.i_req_cuts),
      .i_req_single  (u_gate.u_hist.i_req_single),
      .i_req_gates   (u_gate.u_hist.i_req_gates),
      .i_req_fraction(u_gate.u_hist.i_req_fraction),
      .i_req_window  (u_gate.u_hist.i_req_window),
      .o_done        (mutant_done),
      .o_learning    (mutant_learning),
      .o_cut         (mutant_cut)
  );

  // reset in the first cycle, then at will
  logic started = 1'b0;

  always_ff @(posedge i_clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!i_rst_n);
  end

  // result held, from the done pulse to the next request
  logic take;
  logic held_r;

  assign take = u_gate.u_hist.i_req_valid && u_gate.u_hist.o_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
    end else if (take) begin
      held_r <= 1'b0;
    end else if (u_gate.u_hist.o_done) begin
      held_r <= 1'b1;
    end
  end

  // flag as the reference and the mutant would set it now
  logic ref_learning_now;
  logic mutant_learning_now;

  assign ref_learning_now = u_gate.u_hist.count_r < u_gate.u_hist.window_r;
  assign mutant_learning_now = u_mutant.count_r < u_mutant.window_r;

  // the flag is equal wherever fw_gate reads it, and every other handshake is equal
  a_learning_read :
  assert property (@(posedge i_clk) !(started && u_gate.in_go &&
    u_gate.u_hist.o_learning != mutant_learning));
  a_ready :
  assert property (@(posedge i_clk) !(started && u_gate.u_hist.o_req_ready != mutant_ready));
  a_done :
  assert property (@(posedge i_clk) !(started && u_gate.u_hist.o_done != mutant_done));

  // sequencer, window count and length equal in both histograms
  a_state :
  assert property (@(posedge i_clk) !(started && u_gate.u_hist.state_r != u_mutant.state_r));
  a_count :
  assert property (@(posedge i_clk) !(started && u_gate.u_hist.count_r != u_mutant.count_r));
  a_window :
  assert property (@(posedge i_clk) !(started && u_gate.u_hist.window_r != u_mutant.window_r));
  a_walk_step :
  assert property (@(posedge i_clk) !(started &&
    u_gate.u_hist.walk_step_r != u_mutant.walk_step_r));
  a_drain :
  assert property (@(posedge i_clk) !(started && u_gate.u_hist.drain_r != u_mutant.drain_r));
  a_slot :
  assert property (@(posedge i_clk) !(started && u_gate.u_hist.slot_r != u_mutant.slot_r));
  a_level :
  assert property (@(posedge i_clk) !(started && u_gate.u_hist.level_r != u_mutant.level_r));
  a_done_reg :
  assert property (@(posedge i_clk) !(started && u_gate.u_hist.done_r != u_mutant.done_r));

  // request copies are equal once a request is taken
  a_request :
  assert property (@(posedge i_clk) !(started && !u_gate.u_hist.o_req_ready && (
    u_gate.u_hist.admit_r != u_mutant.admit_r ||
    u_gate.u_hist.remove_r != u_mutant.remove_r ||
    u_gate.u_hist.descend_r != u_mutant.descend_r ||
    u_gate.u_hist.cuts_r != u_mutant.cuts_r)));

  // the done pulse follows the last state, with the reference flag already set
  a_done_idle :
  assert property (@(posedge i_clk) !(started && u_gate.u_hist.o_done &&
    !u_gate.u_hist.o_req_ready));
  a_done_flag :
  assert property (@(posedge i_clk) !(started && u_gate.u_hist.o_done &&
    u_gate.u_hist.learning_r != ref_learning_now));

  // while the result is held both flags show the window as it is
  a_held_idle :
  assert property (@(posedge i_clk) !(started && held_r && !u_gate.u_hist.o_req_ready));
  a_held_ref :
  assert property (@(posedge i_clk) !(started && held_r &&
    u_gate.u_hist.learning_r != ref_learning_now));
  a_held_mutant :
  assert property (@(posedge i_clk) !(started && held_r &&
    u_mutant.learning_r != mutant_learning_now));

  // fw_gate reads a result only while it is held, and sends no request while one is in flight
  a_read_held :
  assert property (@(posedge i_clk) !(started && u_gate.in_done_r && !held_r));
  a_done_sent :
  assert property (@(posedge i_clk) !(started && u_gate.in_done_r && !u_gate.in_sent_r));
  a_busy_sent :
  assert property (@(posedge i_clk) !(started &&
    (!u_gate.u_hist.o_req_ready || u_gate.u_hist.o_done) &&
    !(u_gate.in_valid_r && u_gate.in_sent_r && !u_gate.in_done_r)));

endmodule

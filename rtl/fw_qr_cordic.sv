module fw_qr_cordic
  import fw_pkg::*;
#(
    parameter bit VECTORING = 1'b0,
    parameter int META_W = 8,
    parameter int SLOTS = 2,
    parameter int RETIRE_LEAD = 0,
    parameter int ITERATIONS = CORDIC_ITER,
    localparam int SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int DIR_W = ITERATIONS + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                       i_valid,
    input logic        [  META_W-1:0] i_meta,
    input logic        [  SLOT_W-1:0] i_slot,
    input logic                       i_pass,
    input logic signed [ ARRAY_W-1:0] i_value,
    input logic        [SIGMA0_W-1:0] i_factor,
    input logic                       i_scale,
    input logic                       i_wide,
    input logic signed [ ARRAY_W-1:0] i_x,

    // Direction decisions, one per iteration stage and bit ITERATIONS for the pre-rotation. The
    // vectoring pipeline sends them straight from its stage registers, and each rotation pipeline
    // keeps its own records, so the decision crosses between pipelines flop to flop.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [DIR_W-1:0]             i_dir_write,
    input  logic [DIR_W-1:0][SLOT_W-1:0] i_dir_slot,
    input  logic [DIR_W-1:0]             i_dir_up,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [DIR_W-1:0]             o_dir_write,
    output logic [DIR_W-1:0][SLOT_W-1:0] o_dir_slot,
    output logic [DIR_W-1:0]             o_dir_up,

    output logic                      o_valid,
    output logic       [  META_W-1:0] o_meta,
    output logic signed [ARRAY_W-1:0] o_value,
    output logic signed [ARRAY_W-1:0] o_x,

    // the same operation RETIRE_LEAD cycles before it leaves
    output logic              o_retire_valid,
    output logic [META_W-1:0] o_retire_meta
);

  localparam int SCALE_STAGES = 3;
  localparam int COMP_STAGES = 4;
  localparam int W = CORDIC_W;

  // A shortened pipeline has a smaller gain, so its compensation constant is computed for its own
  // iteration count. At CORDIC_ITER the computed constant must equal the specified one.
  localparam logic [CORDIC_KINV_W-1:0] KINV = cordic_kinv(ITERATIONS);

  if (ITERATIONS < 1 || ITERATIONS > CORDIC_ITER) begin : g_iterations_check
    $error("fw_qr_cordic: ITERATIONS must be 1 to %0d, not %0d", CORDIC_ITER, ITERATIONS);
  end

  if (cordic_kinv(CORDIC_ITER) != CORDIC_KINV) begin : g_kinv_check
    $error("fw_qr_cordic: cordic_kinv(%0d) is %0d, not CORDIC_KINV", CORDIC_ITER,
           cordic_kinv(CORDIC_ITER));
  end

  typedef struct packed {
    logic              valid;
    logic              pass;
    logic [SLOT_W-1:0] slot;
    logic [META_W-1:0] meta;
  } ctl_t;

  ctl_t                       front_r [SCALE_STAGES];
  logic signed [ARRAY_W-1:0]  x_r     [SCALE_STAGES];
  logic signed [ARRAY_W-1:0]  scaled;

  ctl_t                       ctl_r   [ITERATIONS+1];
  logic signed [      W-1:0]  a_r     [ITERATIONS+1];
  logic signed [      W-1:0]  xs_r    [ITERATIONS+1];
  logic signed [      W-1:0]  a_pre;
  logic signed [      W-1:0]  x_pre;
  logic                       pre_negate;
  logic        [ITERATIONS-1:0] up;
  // the vectoring pipeline keeps no records
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [SLOTS-1:0][DIR_W-1:0] dir_r;
  /* verilator lint_on UNUSEDSIGNAL */

  ctl_t                       back_r  [COMP_STAGES];

  fw_qr_scale u_scale (
      .i_clk   (i_clk),
      .i_value (i_value),
      .i_factor(i_factor),
      .i_enable(i_scale),
      .i_wide  (i_wide),
      .o_value (scaled)
  );

  // control and row operand beside the scale multiply
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < SCALE_STAGES; s++) begin
        front_r[s].valid <= 1'b0;
      end
    end else begin
      front_r[0].valid <= i_valid;
      for (int s = 1; s < SCALE_STAGES; s++) begin
        front_r[s].valid <= front_r[s-1].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    front_r[0].pass <= i_pass;
    front_r[0].slot <= i_slot;
    front_r[0].meta <= i_meta;
    x_r[0] <= i_x;
    for (int s = 1; s < SCALE_STAGES; s++) begin
      front_r[s].pass <= front_r[s-1].pass;
      front_r[s].slot <= front_r[s-1].slot;
      front_r[s].meta <= front_r[s-1].meta;
      x_r[s] <= x_r[s-1];
    end
  end

  // pre-rotation, decided by the vectoring and recorded for the rotations
  assign a_pre = W'(scaled) <<< CORDIC_GUARD;
  assign x_pre = W'(x_r[SCALE_STAGES-1]) <<< CORDIC_GUARD;

  if (VECTORING) begin : g_pre_vec
    assign pre_negate = a_pre[W-1] && !front_r[SCALE_STAGES-1].pass;
  end else begin : g_pre_rot
    assign pre_negate = dir_r[front_r[SCALE_STAGES-1].slot][ITERATIONS]
        && !front_r[SCALE_STAGES-1].pass;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k <= ITERATIONS; k++) begin
        ctl_r[k].valid <= 1'b0;
      end
    end else begin
      ctl_r[0].valid <= front_r[SCALE_STAGES-1].valid;
      for (int k = 1; k <= ITERATIONS; k++) begin
        ctl_r[k].valid <= ctl_r[k-1].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ctl_r[0].pass <= front_r[SCALE_STAGES-1].pass;
    ctl_r[0].slot <= front_r[SCALE_STAGES-1].slot;
    ctl_r[0].meta <= front_r[SCALE_STAGES-1].meta;
    a_r[0] <= pre_negate ? -a_pre : a_pre;
    xs_r[0] <= pre_negate ? -x_pre : x_pre;
  end

  // one iteration per stage, a pass operation keeps its value
  for (genvar k = 0; k < ITERATIONS; k++) begin : g_iter
    logic signed [W-1:0] a_shift;
    logic signed [W-1:0] x_shift;
    logic signed [W-1:0] a_step;
    logic signed [W-1:0] x_step;

    if (VECTORING) begin : g_decide
      assign up[k] = !xs_r[k][W-1];
    end else begin : g_apply
      assign up[k] = dir_r[ctl_r[k].slot][k];
    end

    assign a_shift = xs_r[k] >>> k;
    assign x_shift = a_r[k] >>> k;
    assign a_step = ctl_r[k].pass ? '0 : a_shift;
    assign x_step = ctl_r[k].pass ? '0 : x_shift;

    always_ff @(posedge i_clk) begin
      ctl_r[k+1].pass <= ctl_r[k].pass;
      ctl_r[k+1].slot <= ctl_r[k].slot;
      ctl_r[k+1].meta <= ctl_r[k].meta;
      a_r[k+1] <= up[k] ? a_r[k] + a_step : a_r[k] - a_step;
      xs_r[k+1] <= up[k] ? xs_r[k] - x_step : xs_r[k] + x_step;
    end
  end

  // direction decisions, sent by the stage that decides each bit
  if (VECTORING) begin : g_send
    assign o_dir_write[ITERATIONS] = front_r[SCALE_STAGES-1].valid
        && !front_r[SCALE_STAGES-1].pass;
    assign o_dir_slot[ITERATIONS] = front_r[SCALE_STAGES-1].slot;
    assign o_dir_up[ITERATIONS] = pre_negate;

    for (genvar k = 0; k < ITERATIONS; k++) begin : g_stage
      assign o_dir_write[k] = ctl_r[k].valid && !ctl_r[k].pass;
      assign o_dir_slot[k] = ctl_r[k].slot;
      assign o_dir_up[k] = up[k];
    end

    assign dir_r = '0;
  end else begin : g_record
    always_ff @(posedge i_clk) begin
      for (int s = 0; s < SLOTS; s++) begin
        for (int k = 0; k <= ITERATIONS; k++) begin
          if (i_dir_write[k] && (i_dir_slot[k] == SLOT_W'(s))) begin
            dir_r[s][k] <= i_dir_up[k];
          end
        end
      end
    end

    assign o_dir_write = '0;
    assign o_dir_slot = '0;
    assign o_dir_up = '0;
  end

  // gain compensation, the zeroed element of a vectoring is dropped
  fw_qr_comp #(
      .KINV(KINV)
  ) u_comp_r (
      .i_clk  (i_clk),
      .i_value(a_r[ITERATIONS]),
      .i_pass (ctl_r[ITERATIONS].pass),
      .o_value(o_value)
  );

  if (VECTORING) begin : g_x_vec
    assign o_x = '0;
  end else begin : g_x_rot
    fw_qr_comp #(
        .KINV(KINV)
    ) u_comp_v (
        .i_clk  (i_clk),
        .i_value(xs_r[ITERATIONS]),
        .i_pass (ctl_r[ITERATIONS].pass),
        .o_value(o_x)
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < COMP_STAGES; s++) begin
        back_r[s].valid <= 1'b0;
      end
    end else begin
      back_r[0].valid <= ctl_r[ITERATIONS].valid;
      for (int s = 1; s < COMP_STAGES; s++) begin
        back_r[s].valid <= back_r[s-1].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    back_r[0].pass <= ctl_r[ITERATIONS].pass;
    back_r[0].slot <= ctl_r[ITERATIONS].slot;
    back_r[0].meta <= ctl_r[ITERATIONS].meta;
    for (int s = 1; s < COMP_STAGES; s++) begin
      back_r[s].pass <= back_r[s-1].pass;
      back_r[s].slot <= back_r[s-1].slot;
      back_r[s].meta <= back_r[s-1].meta;
    end
  end

  assign o_valid = back_r[COMP_STAGES-1].valid;
  assign o_meta  = back_r[COMP_STAGES-1].meta;
  assign o_retire_valid = back_r[COMP_STAGES-1-RETIRE_LEAD].valid;
  assign o_retire_meta  = back_r[COMP_STAGES-1-RETIRE_LEAD].meta;

`ifndef SYNTHESIS
  pass_keeps_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ctl_r[ITERATIONS].valid && ctl_r[ITERATIONS].pass
        |-> a_r[ITERATIONS][CORDIC_GUARD-1:0] == '0);

  if (VECTORING) begin : g_vec_checks
    boundary_non_negative :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctl_r[0].valid && !ctl_r[0].pass |-> !a_r[0][W-1]);
  end
`endif

endmodule

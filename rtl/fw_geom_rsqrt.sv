module fw_geom_rsqrt
  import fw_pkg::*;
#(
    parameter  int NEWTON_STEPS = RSQRT_STEPS,
    localparam int S_W = 34,
    localparam int E_W = 5,
    localparam int M_W = 24,
    localparam int Y_W = 21
) (
    input logic i_clk,

    input logic [S_W-1:0] i_square,

    output logic [Y_W-1:0] o_root,
    output logic [E_W-1:0] o_exponent
);

  localparam int STEP_STAGES = 7;
  localparam int T1_W = Y_W;
  localparam int T2_W = 22;
  localparam int T3_W = 22;
  localparam logic [T3_W-1:0] THREE = T3_W'(3) << 20;

  // parameter bounds
  if (NEWTON_STEPS < 1 || NEWTON_STEPS > RSQRT_STEPS) begin : g_steps_check
    $error("fw_geom_rsqrt: NEWTON_STEPS must be 1 to %0d, not %0d", RSQRT_STEPS, NEWTON_STEPS);
  end

  // operands that ride beside the multipliers
  typedef struct packed {
    logic [M_W-1:0] mantissa;
    logic [E_W-1:0] exponent;
    logic           zero;
  } scale_t;

  // exponent
  logic   [ S_W-1:0] square_r;
  logic   [ E_W-1:0] exponent;
  logic   [ E_W-1:0] exponent_r;
  logic              zero_r;

  // mantissa
  // the normalized square sits in bits [S_W-1:10], and the bits around it are not kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [S_W+31:0] shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  scale_t            norm_r;

  // seed
  logic   [     5:0] seed_index;
  logic   [ Y_W-1:0] seed;
  logic   [ Y_W-1:0] seed_r;
  scale_t            seed_scale_r;

  // Newton steps
  logic   [ Y_W-1:0] step_root    [NEWTON_STEPS+1];
  scale_t            step_scale   [NEWTON_STEPS+1];

  // exponent, half the index of the leading one
  always_comb begin
    exponent = '0;
    for (int bit_index = 0; bit_index < S_W; bit_index++) begin
      if (i_square[bit_index]) begin
        exponent = E_W'(bit_index / 2);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    square_r   <= i_square;
    exponent_r <= exponent;
    zero_r     <= (i_square == '0);
  end

  // mantissa in [2^22, 2^24)
  assign shifted = {32'd0, square_r} << (6'd32 - {exponent_r, 1'b0});

  always_ff @(posedge i_clk) begin
    norm_r.mantissa <= shifted[S_W-1:10];
    norm_r.exponent <= exponent_r;
    norm_r.zero     <= zero_r;
  end

  // seed from the upper mantissa bits
  assign seed_index = norm_r.mantissa[M_W-1:M_W-6] - 6'd16;

  fw_geom_rsqrt_seed u_seed (
      .i_index(seed_index),
      .o_seed (seed)
  );

  always_ff @(posedge i_clk) begin
    seed_r       <= seed;
    seed_scale_r <= norm_r;
  end

  assign step_root[0]  = seed_r;
  assign step_scale[0] = seed_scale_r;

  // y = y (3 - m y^2) / 2, seven stages a step
  for (genvar n = 0; n < NEWTON_STEPS; n++) begin : g_step
    // each step keeps only the middle bits of its products
    /* verilator lint_off UNUSEDSIGNAL */
    logic   [   2*Y_W-1:0] square_product;
    logic   [T1_W+M_W-1:0] scaled_product;
    logic   [Y_W+T3_W-1:0] root_product;
    /* verilator lint_on UNUSEDSIGNAL */
    logic   [    T1_W-1:0] t1;
    logic   [    T2_W-1:0] t2;
    logic   [    T3_W-1:0] t3_r;
    logic   [     Y_W-1:0] root_delay_r   [          5];
    scale_t                scale_delay_r  [STEP_STAGES];
    logic   [     Y_W-1:0] root_next;

    // y * y
    fw_geom_mul #(
        .A_W(Y_W),
        .B_W(Y_W)
    ) u_square (
        .i_clk    (i_clk),
        .i_a      (step_root[n]),
        .i_b      (step_root[n]),
        .o_product(square_product)
    );

    assign t1 = square_product[20+:T1_W];

    // t1 * m
    fw_geom_mul #(
        .A_W(T1_W),
        .B_W(M_W)
    ) u_scale (
        .i_clk    (i_clk),
        .i_a      (t1),
        .i_b      (scale_delay_r[1].mantissa),
        .o_product(scaled_product)
    );

    assign t2 = scaled_product[22+:T2_W];

    // 3 - m y^2
    always_ff @(posedge i_clk) begin
      t3_r <= THREE - T3_W'(t2);
    end

    // y * t3
    fw_geom_mul #(
        .A_W(Y_W),
        .B_W(T3_W)
    ) u_root (
        .i_clk    (i_clk),
        .i_a      (root_delay_r[4]),
        .i_b      (t3_r),
        .o_product(root_product)
    );

    assign root_next = root_product[21+:Y_W];

    // operand delays
    always_ff @(posedge i_clk) begin
      root_delay_r[0]  <= step_root[n];
      scale_delay_r[0] <= step_scale[n];
      for (int stage = 1; stage < 5; stage++) begin
        root_delay_r[stage] <= root_delay_r[stage-1];
      end
      for (int stage = 1; stage < STEP_STAGES; stage++) begin
        scale_delay_r[stage] <= scale_delay_r[stage-1];
      end
    end

    assign step_root[n+1]  = root_next;
    assign step_scale[n+1] = scale_delay_r[STEP_STAGES-1];
  end

  assign o_root     = step_root[NEWTON_STEPS];
  assign o_exponent = step_scale[NEWTON_STEPS].exponent;

`ifndef SYNTHESIS
  // The pipeline has no reset, so the checks start once it holds only real operands. The
  // counter is simulation-only and its initial value is the one exception to reset.
  localparam int FILL = rsqrt_latency(NEWTON_STEPS);
  /* verilator lint_off PROCASSINIT */
  int filled_r = 0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    if (filled_r < FILL) begin
      filled_r <= filled_r + 1;
    end
  end

  // the root stays within one and the correction factor stays positive
  for (genvar n = 1; n <= NEWTON_STEPS; n++) begin : g_checks
    root_bounded :
    assert property (@(posedge i_clk) filled_r < FILL || step_scale[n].zero ||
        (step_root[n] <= Y_W'(1 << 20)));
  end

  for (genvar n = 0; n < NEWTON_STEPS; n++) begin : g_positive
    t3_positive :
    assert property (@(posedge i_clk) filled_r < FILL || g_step[n].scale_delay_r[4].zero ||
        (g_step[n].t3_r != '0 && g_step[n].t3_r <= THREE));
  end
`endif

endmodule

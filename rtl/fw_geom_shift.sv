module fw_geom_shift
  import fw_pkg::*;
#(
    parameter  int NEWTON_STEPS = RSQRT_STEPS,
    localparam int DIFF_W       = COORD_W + 1,
    localparam int OFFSET_W     = TOF_W + COORD_W
) (
    input logic i_clk,

    // midpoint sums, crystal differences and TOF offset of one lane
    input logic        [   POS_W-1:0] i_sum_z,
    input logic signed [XY_POS_W-1:0] i_sum_x,
    input logic signed [XY_POS_W-1:0] i_sum_y,
    input logic signed [  DIFF_W-1:0] i_diff_z,
    input logic signed [  DIFF_W-1:0] i_diff_x,
    input logic signed [  DIFF_W-1:0] i_diff_y,
    input logic signed [OFFSET_W-1:0] i_offset,

    // shifted positions, shift_latency(NEWTON_STEPS) cycles later
    output logic        [   POS_W-1:0] o_pos_z,
    output logic signed [XY_POS_W-1:0] o_pos_x,
    output logic signed [XY_POS_W-1:0] o_pos_y
);

  localparam int AXES = 3;
  localparam int MAG_W = COORD_W;
  localparam int SQUARE_W = 2 * MAG_W;
  localparam int NORM_W = 34;
  localparam int ROOT_W = 21;
  localparam int EXP_W = 5;
  localparam int RSQRT_LATENCY = rsqrt_latency(NEWTON_STEPS);
  localparam int COS_FRAC = 20;
  localparam int COS_W = COS_FRAC + 2;
  localparam int DIR_W = DIFF_W + ROOT_W + 1;
  localparam int SHIFT_W = OFFSET_W + COS_W;
  localparam int WIDE_W = SHIFT_W - 23 + 2;
  localparam logic signed [COS_W-1:0] COS_MAX = COS_W'(1 << COS_FRAC);
  localparam logic signed [COS_W-1:0] COS_MIN = -COS_W'(1 << COS_FRAC);

  // stage timing from the inputs
  localparam int DIFF_AT = 1 + 2 + 1 + RSQRT_LATENCY;
  localparam int OFFSET_AT = DIFF_AT + 3;
  localparam int SUM_AT = OFFSET_AT + 3;

  typedef struct packed {
    logic [POS_W-1:0]           z;
    logic signed [XY_POS_W-1:0] x;
    logic signed [XY_POS_W-1:0] y;
  } sums_t;

  // operand delays
  logic signed [  DIFF_W-1:0] diff             [     AXES];
  logic signed [  DIFF_W-1:0] diff_delay_r     [  DIFF_AT] [AXES];
  logic signed [OFFSET_W-1:0] offset_delay_r   [OFFSET_AT];
  sums_t                      sums_in;
  sums_t                      sums_delay_r     [   SUM_AT];

  // squared length
  logic        [   MAG_W-1:0] magnitude_r      [     AXES];
  logic        [SQUARE_W-1:0] square           [     AXES];
  logic        [  NORM_W-1:0] length_sq_r;

  // reciprocal length
  logic        [  ROOT_W-1:0] root;
  logic        [   EXP_W-1:0] exponent;
  logic        [   EXP_W-1:0] exponent_r;
  logic        [   EXP_W-1:0] exponent_delay_r;

  // direction cosines and offsets
  logic signed [   DIR_W-1:0] direction        [     AXES];
  logic signed [   COS_W-1:0] cosine_r         [     AXES];
  logic signed [ SHIFT_W-1:0] offset_product   [     AXES];
  logic signed [  WIDE_W-1:0] shift_r          [     AXES];

  // positions
  logic signed [  WIDE_W-1:0] pos_z_wide;
  logic signed [  WIDE_W-1:0] pos_x_wide;
  logic signed [  WIDE_W-1:0] pos_y_wide;
  logic        [   POS_W-1:0] pos_z_r;
  logic signed [XY_POS_W-1:0] pos_x_r;
  logic signed [XY_POS_W-1:0] pos_y_r;

  assign diff[0] = i_diff_x;
  assign diff[1] = i_diff_y;
  assign diff[2] = i_diff_z;
  assign sums_in = '{z: i_sum_z, x: i_sum_x, y: i_sum_y};

  always_ff @(posedge i_clk) begin
    diff_delay_r[0]   <= diff;
    offset_delay_r[0] <= i_offset;
    sums_delay_r[0]   <= sums_in;
    for (int stage = 1; stage < DIFF_AT; stage++) begin
      diff_delay_r[stage] <= diff_delay_r[stage-1];
    end
    for (int stage = 1; stage < OFFSET_AT; stage++) begin
      offset_delay_r[stage] <= offset_delay_r[stage-1];
    end
    for (int stage = 1; stage < SUM_AT; stage++) begin
      sums_delay_r[stage] <= sums_delay_r[stage-1];
    end
  end

  // squared length
  always_ff @(posedge i_clk) begin
    for (int axis = 0; axis < AXES; axis++) begin
      magnitude_r[axis] <= MAG_W'(diff[axis][DIFF_W-1] ? -diff[axis] : diff[axis]);
    end
  end

  for (genvar axis = 0; axis < AXES; axis++) begin : g_square
    fw_geom_mul #(
        .A_W(MAG_W),
        .B_W(MAG_W)
    ) u_square (
        .i_clk    (i_clk),
        .i_a      (magnitude_r[axis]),
        .i_b      (magnitude_r[axis]),
        .o_product(square[axis])
    );
  end

  always_ff @(posedge i_clk) begin
    length_sq_r <= NORM_W'(square[0]) + NORM_W'(square[1]) + NORM_W'(square[2]);
  end

  // reciprocal length, root * 2^-exponent / 2^20
  fw_geom_rsqrt #(
      .NEWTON_STEPS(NEWTON_STEPS)
  ) u_rsqrt (
      .i_clk     (i_clk),
      .i_square  (length_sq_r),
      .o_root    (root),
      .o_exponent(exponent)
  );

  // direction cosines with 20 fraction bits
  for (genvar axis = 0; axis < AXES; axis++) begin : g_direction
    fw_geom_mul #(
        .A_W   (DIFF_W),
        .B_W   (ROOT_W + 1),
        .SIGNED(1'b1)
    ) u_direction (
        .i_clk    (i_clk),
        .i_a      (diff_delay_r[DIFF_AT-1][axis]),
        .i_b      ({1'b0, root}),
        .o_product(direction[axis])
    );
  end

  // the exponent waits two cycles for the direction product
  always_ff @(posedge i_clk) begin
    exponent_r       <= exponent;
    exponent_delay_r <= exponent_r;
  end

  always_ff @(posedge i_clk) begin
    for (int axis = 0; axis < AXES; axis++) begin
      logic signed [DIR_W-1:0] scaled;
      scaled = direction[axis] >>> exponent_delay_r;
      if (scaled > DIR_W'(COS_MAX)) begin
        cosine_r[axis] <= COS_MAX;
      end else if (scaled < DIR_W'(COS_MIN)) begin
        cosine_r[axis] <= COS_MIN;
      end else begin
        cosine_r[axis] <= COS_W'(scaled);
      end
    end
  end

  // offset along each axis, rounded half up
  for (genvar axis = 0; axis < AXES; axis++) begin : g_offset
    fw_geom_mul #(
        .A_W   (OFFSET_W),
        .B_W   (COS_W),
        .SIGNED(1'b1)
    ) u_offset (
        .i_clk    (i_clk),
        .i_a      (offset_delay_r[OFFSET_AT-1]),
        .i_b      (cosine_r[axis]),
        .o_product(offset_product[axis])
    );

    // (p + 2^22) >>> 23 equals ((p >>> 22) + 1) >>> 1, which needs only the upper bits
    always_ff @(posedge i_clk) begin
      shift_r[axis] <= WIDE_W'(((offset_product[axis] >>> 22) + 1) >>> 1);
    end
  end

  // positions, clamped to their ranges
  assign pos_x_wide = WIDE_W'(sums_delay_r[SUM_AT-1].x) + shift_r[0];
  assign pos_y_wide = WIDE_W'(sums_delay_r[SUM_AT-1].y) + shift_r[1];
  assign pos_z_wide = WIDE_W'({1'b0, sums_delay_r[SUM_AT-1].z}) + shift_r[2];

  always_ff @(posedge i_clk) begin
    if (pos_z_wide < 0) begin
      pos_z_r <= '0;
    end else if (pos_z_wide > WIDE_W'({POS_W{1'b1}})) begin
      pos_z_r <= '1;
    end else begin
      pos_z_r <= POS_W'(pos_z_wide);
    end
    pos_x_r <= clamp_xy(pos_x_wide);
    pos_y_r <= clamp_xy(pos_y_wide);
  end

  function automatic logic signed [XY_POS_W-1:0] clamp_xy(logic signed [WIDE_W-1:0] value);
    if (value > WIDE_W'(2 ** (XY_POS_W - 1) - 1)) begin
      return {1'b0, {(XY_POS_W - 1) {1'b1}}};
    end else if (value < -WIDE_W'(2 ** (XY_POS_W - 1))) begin
      return {1'b1, {(XY_POS_W - 1) {1'b0}}};
    end
    return XY_POS_W'(value);
  endfunction

  assign o_pos_z = pos_z_r;
  assign o_pos_x = pos_x_r;
  assign o_pos_y = pos_y_r;

endmodule

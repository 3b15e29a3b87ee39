module fw_cond_biquad
  import fw_pkg::*;
  import fw_reg_pkg::*;
#(
    parameter int ZONES = 4,
    localparam int ZONE_IDX_W = $clog2(ZONES),
    localparam int VALUE_W = 32,
    localparam int SECTION_W = $clog2(MAX_SECTIONS),
    localparam int STATE_AW = ZONE_IDX_W + SECTION_W
) (
    input  logic                                                             i_clk,
    input  logic                                                             i_rst_n,
    input  logic                                                             i_valid,
    input  logic        [  ZONE_IDX_W-1:0]                                   i_zone,
    input  logic signed [     VALUE_W-1:0]                                   i_u,
    input  logic                                                             i_bypass,
    input  logic                                                             i_seen,
    output logic                                                             o_ready,
    input  logic        [             2:0]                                   i_sections,
    input  logic        [MAX_SECTIONS-1:0][COEF_PER_SECTION-1:0][COEF_W-1:0] i_coef,
    input  logic                                                             i_clear_all,
    input  logic                                                             i_clear_zone,
    input  logic        [  ZONE_IDX_W-1:0]                                   i_clear_index,
    output logic                                                             o_valid,
    output logic        [  ZONE_IDX_W-1:0]                                   o_zone,
    output logic signed [     VALUE_W-1:0]                                   o_v,
    output logic                                                             o_seen,
    output logic                                                             o_busy
);

  localparam int TAPS = COEF_PER_SECTION;
  localparam int MAC_W = VALUE_W + COEF_W + 5;
  localparam int ROUND_W = MAC_W - COEF_FRAC;
  localparam int STATE_W = 4 * VALUE_W;
  localparam int TAP_U = 0;
  localparam int TAP_U1 = 1;
  localparam int TAP_U2 = 2;
  localparam int TAP_V1 = 3;
  localparam int TAP_V2 = 4;
  localparam logic [TAPS-1:0] FEEDBACK_TAPS = (TAPS'(1) << TAP_V1) | (TAPS'(1) << TAP_V2);
  localparam logic [MAC_W-1:0] ROUND_HALF = MAC_W'(1) << (COEF_FRAC - 1);

  localparam int STAGES = 6;
  localparam int STAGE_A = 0;
  localparam int STAGE_E = 4;
  localparam int STAGE_X = 5;
  localparam logic signed [ROUND_W-1:0] VALUE_MAX = (ROUND_W'(1) <<< (VALUE_W - 1)) - 1;
  localparam logic signed [ROUND_W-1:0] VALUE_MIN = -(ROUND_W'(1) <<< (VALUE_W - 1));

  typedef logic [COEF_PER_SECTION-1:0][COEF_W-1:0] coef_row_t;

  typedef struct packed {
    logic [ZONE_IDX_W-1:0] zone;
    logic [SECTION_W-1:0]  section;
    logic                  last;
    logic                  bypass;
    logic                  seen;
  } slot_t;

  typedef struct packed {
    logic signed [VALUE_W-1:0] u1;
    logic signed [VALUE_W-1:0] u2;
    logic signed [VALUE_W-1:0] v1;
    logic signed [VALUE_W-1:0] v2;
  } state_t;

  // slot control per stage
  logic                                          issue_valid;
  slot_t                                         issue;
  logic signed [  VALUE_W-1:0]                   issue_u;
  logic        [   STAGES-1:0]                   valid_r;
  slot_t                                         slot_r        [STAGES];
  logic        [SECTION_W-1:0]                   last_section;
  logic                                          recirculate;

  // section state
  logic                                          ram_rd_en;
  logic                                          ram_wr_en;
  logic        [ STATE_AW-1:0]                   ram_rd_addr;
  logic        [ STATE_AW-1:0]                   ram_wr_addr;
  state_t                                        ram_rd_data;
  state_t                                        ram_wr_data;
  logic        [    ZONES-1:0][MAX_SECTIONS-1:0] state_valid_r;
  state_t                                        state_sel;
  coef_row_t                                     coef_sel;

  // multiply and accumulate
  logic signed [  VALUE_W-1:0]                   a_u_r;
  logic        [     TAPS-1:0][     VALUE_W-1:0] b_op_r;
  coef_row_t                                     b_coef_r;
  logic        [    MAC_W-1:0]                   mac_sum;
  logic        [    MAC_W-1:0]                   mac_carry;
  logic        [    MAC_W-1:0]                   c_sum_r;
  logic        [    MAC_W-1:0]                   c_carry_r;
  logic signed [    MAC_W-1:0]                   d_mac_r;
  logic signed [  ROUND_W-1:0]                   rounded;
  logic signed [  VALUE_W-1:0]                   e_v_r;
  logic signed [  VALUE_W-1:0]                   v;

  // words carried to the write back
  logic signed [  VALUE_W-1:0]                   c_u_r;
  logic signed [  VALUE_W-1:0]                   c_u1_r;
  logic signed [  VALUE_W-1:0]                   c_v1_r;
  logic signed [  VALUE_W-1:0]                   d_u_r;
  logic signed [  VALUE_W-1:0]                   d_u1_r;
  logic signed [  VALUE_W-1:0]                   d_v1_r;
  logic signed [  VALUE_W-1:0]                   e_u_r;
  logic signed [  VALUE_W-1:0]                   e_u1_r;
  logic signed [  VALUE_W-1:0]                   e_v1_r;
  logic signed [  VALUE_W-1:0]                   x_v_r;
  logic signed [  VALUE_W-1:0]                   x_u_r;
  logic signed [  VALUE_W-1:0]                   x_u1_r;
  logic signed [  VALUE_W-1:0]                   x_v1_r;

  // issue, a returning zone goes ahead of a new one
  assign last_section = (i_sections == '0) ? '0 : SECTION_W'(i_sections - 3'd1);
  assign recirculate = valid_r[STAGE_X] && !slot_r[STAGE_X].last;
  assign o_ready = !recirculate;

  always_comb begin
    issue_valid = recirculate || i_valid;
    if (recirculate) begin
      issue.zone = slot_r[STAGE_X].zone;
      issue.section = slot_r[STAGE_X].section + 1'b1;
      issue.bypass = slot_r[STAGE_X].bypass;
      issue.seen = slot_r[STAGE_X].seen;
      issue_u = x_v_r;
    end else begin
      issue.zone = i_zone;
      issue.section = '0;
      issue.bypass = i_bypass;
      issue.seen = i_seen;
      issue_u = i_u;
    end
    issue.last = (issue.section == last_section);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], issue_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    slot_r[STAGE_A] <= issue;
    for (int i = 1; i < STAGES; i++) begin
      slot_r[i] <= slot_r[i-1];
    end
  end

  // state read and write back, one row per zone and section
  assign ram_wr_data = '{u1: x_u_r, u2: x_u1_r, v1: x_v_r, v2: x_v1_r};
  assign ram_rd_en   = issue_valid && !issue.bypass;
  assign ram_rd_addr = {issue.zone, issue.section};
  assign ram_wr_en   = valid_r[STAGE_X] && !slot_r[STAGE_X].bypass;
  assign ram_wr_addr = {slot_r[STAGE_X].zone, slot_r[STAGE_X].section};

  fw_ram_1r1w #(
      .WIDTH(STATE_W),
      .DEPTH(ZONES * MAX_SECTIONS)
  ) u_state (
      .i_clk    (i_clk),
      .i_wr_en  (ram_wr_en),
      .i_wr_addr(ram_wr_addr),
      .i_wr_data(ram_wr_data),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_addr),
      .o_rd_data(ram_rd_data)
  );

  // states not yet written since the zone started read as zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_valid_r <= '0;
    end else begin
      for (int z = 0; z < ZONES; z++) begin
        if (i_clear_all || (i_clear_zone && (i_clear_index == z[ZONE_IDX_W-1:0]))) begin
          state_valid_r[z] <= '0;
        end else if (ram_wr_en && (slot_r[STAGE_X].zone == z[ZONE_IDX_W-1:0])) begin
          state_valid_r[z][slot_r[STAGE_X].section] <= 1'b1;
        end
      end
    end
  end

  // stage a: operands and coefficients of the section
  always_ff @(posedge i_clk) begin
    a_u_r <= issue_u;
  end

  assign state_sel = state_valid_r[slot_r[STAGE_A].zone][slot_r[STAGE_A].section]
      ? ram_rd_data : '0;
  assign coef_sel = i_coef[slot_r[STAGE_A].section];

  always_ff @(posedge i_clk) begin
    b_op_r[TAP_U] <= a_u_r;
    b_op_r[TAP_U1] <= state_sel.u1;
    b_op_r[TAP_U2] <= state_sel.u2;
    b_op_r[TAP_V1] <= state_sel.v1;
    b_op_r[TAP_V2] <= state_sel.v2;
    b_coef_r <= coef_sel;
  end

  // stage b: all five products reduced to one sum and one carry row
  fw_booth_csa #(
      .TERMS   (TAPS),
      .A_W     (VALUE_W),
      .B_W     (COEF_W),
      .OUT_W   (MAC_W),
      .SUBTRACT(FEEDBACK_TAPS),
      .OFFSET  (ROUND_HALF)
  ) u_mac (
      .i_a    (b_op_r),
      .i_b    (b_coef_r),
      .o_sum  (mac_sum),
      .o_carry(mac_carry)
  );

  always_ff @(posedge i_clk) begin
    c_sum_r <= mac_sum;
    c_carry_r <= mac_carry;
    c_u_r <= b_op_r[TAP_U];
    c_u1_r <= b_op_r[TAP_U1];
    c_v1_r <= b_op_r[TAP_V1];
  end

  // stage c: the one carry-propagate add
  always_ff @(posedge i_clk) begin
    d_mac_r <= signed'(c_sum_r) + signed'(c_carry_r);
    d_u_r   <= c_u_r;
    d_u1_r  <= c_u1_r;
    d_v1_r  <= c_v1_r;
  end

  // stage d: scale back and saturate
  assign rounded = ROUND_W'(d_mac_r >>> COEF_FRAC);

  always_ff @(posedge i_clk) begin
    if (rounded > VALUE_MAX) begin
      e_v_r <= VALUE_W'(VALUE_MAX);
    end else if (rounded < VALUE_MIN) begin
      e_v_r <= VALUE_W'(VALUE_MIN);
    end else begin
      e_v_r <= VALUE_W'(rounded);
    end
    e_u_r  <= d_u_r;
    e_u1_r <= d_u1_r;
    e_v1_r <= d_v1_r;
  end

  // stage e: bypass select
  assign v = slot_r[STAGE_E].bypass ? e_u_r : e_v_r;

  always_ff @(posedge i_clk) begin
    x_v_r  <= v;
    x_u_r  <= e_u_r;
    x_u1_r <= e_u1_r;
    x_v1_r <= e_v1_r;
  end

  // zone leaves after its last section
  assign o_valid = valid_r[STAGE_X] && slot_r[STAGE_X].last;
  assign o_zone = slot_r[STAGE_X].zone;
  assign o_v = x_v_r;
  assign o_seen = slot_r[STAGE_X].seen;
  assign o_busy = (valid_r != '0);

`ifndef SYNTHESIS
  sections_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(i_sections) <= MAX_SECTIONS);

  one_issue_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recirculate |-> !o_ready);

  clear_all_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear_all |-> !o_busy);

  state_read_write_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(ram_rd_en && ram_wr_en && (ram_rd_addr == ram_wr_addr)));
`endif

endmodule

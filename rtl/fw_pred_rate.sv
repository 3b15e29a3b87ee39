module fw_pred_rate
  import fw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // one closed frame or abort, inputs held until the answer
    input logic                       i_valid,
    input logic                       i_abort,
    input logic                       i_low_count,
    input logic signed [SAMPLE_W-1:0] i_combined,
    input logic        [        15:0] i_hyst,
    input logic        [         3:0] i_smooth,
    input logic        [RATE_BINS-2:0][15:0] i_edge,

    // period and bin after the frame, none for an abort
    output logic                  o_valid,
    output logic [  PERIOD_W-1:0] o_period,
    output logic [RATE_BIN_W-1:0] o_bin
);

  localparam int INTERVAL_W = 12;
  localparam int EDGES = RATE_BINS - 1;
  localparam int CMP_W = SAMPLE_W + 1;
  localparam int DIFF_W = PERIOD_W + 1;
  localparam logic [INTERVAL_W-1:0] INTERVAL_MAX = '1;

  typedef enum logic [1:0] {
    FIRED_NONE,
    FIRED_ONCE,
    FIRED_MORE
  } fired_e;

  function automatic logic [RATE_BIN_W-1:0] count_above(input logic [EDGES-1:0] above);
    logic [RATE_BIN_W-1:0] total;
    total = '0;
    for (int i = 0; i < EDGES; i++) begin
      total = total + RATE_BIN_W'(above[i]);
    end
    return total;
  endfunction

  // detector state
  logic                           armed_r;
  logic        [INTERVAL_W-1:0]   interval_r;
  fired_e                         fired_r;
  logic        [  PERIOD_W-1:0]   period_r;

  // stage a: crossing decision
  logic        [INTERVAL_W-1:0]   interval_inc;
  logic signed [     CMP_W-1:0]   hyst;
  logic                           fire;
  logic                           b_valid_r;
  logic                           b_fire_r;
  fired_e                         b_fired_r;
  logic        [  PERIOD_W-1:0]   b_target_r;
  logic signed [    DIFF_W-1:0]   b_diff_r;
  logic        [           3:0]   b_smooth_r;

  // stages c and d: edge compares and count
  logic                           p_valid_r;
  logic                           c_valid_r;
  logic        [     EDGES-1:0]   c_above_r;
  logic                           d_valid_r;
  logic        [RATE_BIN_W-1:0]   d_bin_r;

  assign interval_inc = (interval_r == INTERVAL_MAX) ? interval_r : interval_r + 1'b1;
  assign hyst = CMP_W'($signed({1'b0, i_hyst}));
  assign fire = armed_r && (CMP_W'(i_combined) >= hyst);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r    <= 1'b0;
      interval_r <= '0;
      fired_r    <= FIRED_NONE;
      b_valid_r  <= 1'b0;
      b_fire_r   <= 1'b0;
    end else begin
      b_valid_r <= i_valid && !i_abort;
      b_fire_r  <= 1'b0;
      if (i_valid && i_abort) begin
        armed_r    <= 1'b0;
        interval_r <= '0;
        fired_r    <= FIRED_NONE;
      end else if (i_valid) begin
        interval_r <= interval_inc;
        if (!i_low_count) begin
          if (fire) begin
            b_fire_r   <= 1'b1;
            interval_r <= '0;
            armed_r    <= 1'b0;
            fired_r    <= (fired_r == FIRED_NONE) ? FIRED_ONCE : FIRED_MORE;
          end else if (CMP_W'(i_combined) <= -hyst) begin
            armed_r <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    b_fired_r  <= fired_r;
    b_target_r <= PERIOD_W'(interval_inc) << 4;
    b_diff_r   <= DIFF_W'({interval_inc, 4'b0}) - DIFF_W'(period_r);
    b_smooth_r <= i_smooth;
  end

  // stage b: smoothed period
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_r <= '0;
    end else if (i_valid && i_abort) begin
      period_r <= '0;
    end else if (b_fire_r) begin
      case (b_fired_r)
        FIRED_ONCE: period_r <= b_target_r;
        FIRED_MORE: period_r <= PERIOD_W'($signed(DIFF_W'(period_r)) + (b_diff_r >>> b_smooth_r));
        default:    period_r <= period_r;
      endcase
    end
  end

  // stage c: edge compares on the updated period, no period reads as bin 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_valid_r <= 1'b0;
      c_valid_r <= 1'b0;
    end else begin
      p_valid_r <= b_valid_r;
      c_valid_r <= p_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < EDGES; i++) begin
      c_above_r[i] <= (i_edge[i] != '0) && (period_r >= i_edge[i]);
    end
  end

  // stage d: bin
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
      d_bin_r   <= '0;
    end else begin
      d_valid_r <= c_valid_r;
      if (c_valid_r) begin
        d_bin_r <= count_above(c_above_r);
      end
    end
  end

  assign o_valid = d_valid_r;
  assign o_period = period_r;
  assign o_bin = d_bin_r;

`ifndef SYNTHESIS
  one_frame_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> !b_valid_r && !p_valid_r && !c_valid_r && !d_valid_r);

  inputs_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_valid_r |-> $stable(i_edge) && $stable(i_smooth));
`endif

endmodule

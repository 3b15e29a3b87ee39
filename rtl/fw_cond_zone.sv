module fw_cond_zone
  import fw_pkg::*;
  import fw_reg_pkg::*;
#(
    parameter int ZONES = 4,
    parameter int ZONE_SLOTS = 8,
    localparam int ZONE_IDX_W = $clog2(ZONES),
    localparam int CREDIT_W = $clog2(ZONE_SLOTS + 1),
    localparam int PAD_W = 3
) (
    input  logic                                                             i_clk,
    input  logic                                                             i_rst_n,
    input  logic                                                             i_valid,
    input  logic        [  ZONE_IDX_W-1:0]                                   i_zone,
    input  logic                                                             i_enabled,
    input  logic                                                             i_below,
    input  logic signed [       COD_W-1:0]                                   i_cod,
    input  logic signed [       COD_W-1:0]                                   i_cod_y,
    input  logic        [             3:0]                                   i_shift,
    input  logic        [             2:0]                                   i_sections,
    input  logic        [MAX_SECTIONS-1:0][COEF_PER_SECTION-1:0][COEF_W-1:0] i_coef,
    input  logic        [       PAD_W-1:0]                                   i_pad,
    input  logic                                                             i_clear,
    output logic                                                             o_busy,
    output logic                                                             o_valid,
    output logic        [  ZONE_IDX_W-1:0]                                   o_zone,
    output logic                                                             o_seen,
    output logic signed [    SAMPLE_W-1:0]                                   o_y,
    output logic signed [    SAMPLE_W-1:0]                                   o_u,
    output logic                                                             o_filter_busy,
    output logic        [    CREDIT_W-1:0]                                   o_entry_count,
    output logic                                                             o_step_valid,
    output logic        [  ZONE_IDX_W-1:0]                                   o_step_zone,
    output logic                                                             o_step_enabled,
    output logic                                                             o_step_below,
    output logic                                                             o_step_first,
    output logic signed [    SAMPLE_W-1:0]                                   o_step_a,
    output logic signed [    SAMPLE_W-1:0]                                   o_step_v
);

  localparam int VALUE_W = 32;
  localparam int BASE_W = ACC_W;
  localparam int BASE_FRAC = 16;
  localparam int DIFF_W = COD_W + 1;
  localparam int GUARD_BITS = 8;
  localparam int HOLD_W = 2 * (COD_W + BASE_W);
  localparam int LINE_DEPTH = 7;
  localparam int LINE_W = LINE_DEPTH * SAMPLE_W;
  localparam int ENTRY_W = ZONE_IDX_W + VALUE_W + 2;
  localparam int ROUNDED_W = VALUE_W - GUARD_BITS + 1;

  typedef logic [LINE_DEPTH-1:0][SAMPLE_W-1:0] line_t;

  typedef struct packed {
    logic                       enabled;
    logic signed [SAMPLE_W-1:0] delayed;
    logic signed [SAMPLE_W-1:0] u;
  } side_t;

  typedef struct packed {
    logic [ZONE_IDX_W-1:0]     zone;
    logic signed [VALUE_W-1:0] u;
    logic                      bypass;
    logic                      seen;
  } entry_t;

  function automatic logic signed [SAMPLE_W-1:0] sat_diff(input logic signed [DIFF_W-1:0] value);
    if (value > DIFF_W'(SAMPLE_MAX)) begin
      return SAMPLE_MAX;
    end else if (value < DIFF_W'(SAMPLE_MIN)) begin
      return SAMPLE_MIN;
    end
    return SAMPLE_W'(value);
  endfunction

  function automatic logic signed [SAMPLE_W-1:0] sat_output(
      input logic signed [ROUNDED_W-1:0] value);
    if (value > ROUNDED_W'(SAMPLE_MAX)) begin
      return SAMPLE_MAX;
    end else if (value < ROUNDED_W'(SAMPLE_MIN)) begin
      return SAMPLE_MIN;
    end
    return SAMPLE_W'(value);
  endfunction

  // load stage
  logic                                          load_valid_r;
  logic        [   ZONE_IDX_W-1:0]               load_zone_r;
  logic                                          load_enabled_r;
  logic                                          load_below_r;
  logic signed [        COD_W-1:0]               load_cod_r;
  logic signed [        COD_W-1:0]               load_cod_y_r;
  logic        [       HOLD_W-1:0]               hold_rd_data;
  line_t                                         line_rd_data;
  logic        [HOLD_W+LINE_W-1:0]               hold_row;
  logic signed [        COD_W-1:0]               held;
  logic signed [       BASE_W-1:0]               base;
  logic signed [        COD_W-1:0]               held_y;
  logic signed [       BASE_W-1:0]               base_y;
  logic        [        ZONES-1:0]               seen_r;
  logic                                          load_seen;
  logic                                          load_first;
  logic                                          load_keep;
  logic signed [        COD_W-1:0]               load_x;
  logic signed [       DIFF_W-1:0]               load_diff;
  logic signed [        COD_W-1:0]               load_x_y;
  logic signed [       DIFF_W-1:0]               load_diff_y;

  // baseline step stage
  logic                                          step_valid_r;
  logic        [   ZONE_IDX_W-1:0]               step_zone_r;
  logic                                          step_enabled_r;
  logic                                          step_below_r;
  logic                                          step_first_r;
  logic                                          step_keep_r;
  logic signed [        COD_W-1:0]               step_x_r;
  logic signed [       BASE_W-1:0]               step_base_r;
  logic signed [       DIFF_W-1:0]               step_diff_r;
  logic signed [        COD_W-1:0]               step_x_y_r;
  logic signed [       BASE_W-1:0]               step_base_y_r;
  logic signed [       DIFF_W-1:0]               step_diff_y_r;
  logic signed [         BASE_W:0]               base_step;
  logic signed [       BASE_W-1:0]               base_next;
  logic signed [         BASE_W:0]               base_step_y;
  logic signed [       BASE_W-1:0]               base_next_y;
  logic signed [     SAMPLE_W-1:0]               diff_sat;
  logic signed [     SAMPLE_W-1:0]               transaxial;

  // padding delay line
  line_t                                         step_line_r;
  logic        [        PAD_W-1:0]               step_fill_r;
  line_t                                         line_next;
  logic        [        PAD_W-1:0]               fill_next;
  logic        [        ZONES-1:0][   PAD_W-1:0] fill_r;
  logic        [        ZONES-1:0]               pending_r;
  logic        [        ZONES-1:0][SAMPLE_W-1:0] last_w_r;
  logic signed [     SAMPLE_W-1:0]               delayed;
  side_t                                         side_in;
  logic                                          side_ready;
  logic                                          side_valid;
  logic        [     CREDIT_W-1:0]               side_count;
  side_t                                         side_out;
  logic signed [     SAMPLE_W-1:0]               filter_w;

  // entry queue and filter
  entry_t                                        entry_in;
  logic                                          entry_push;
  logic                                          entry_ready;
  logic                                          entry_valid;
  entry_t                                        entry_out;
  logic                                          entry_pop;
  logic                                          filter_valid;
  logic        [   ZONE_IDX_W-1:0]               filter_zone;
  logic signed [      VALUE_W-1:0]               filter_v;
  logic                                          filter_seen;
  logic                                          filter_busy;
  logic signed [    ROUNDED_W-1:0]               rounded;

  // output stage
  logic                                          out_valid_r;
  logic        [   ZONE_IDX_W-1:0]               out_zone_r;
  logic                                          out_seen_r;
  logic signed [     SAMPLE_W-1:0]               out_y_r;
  logic signed [     SAMPLE_W-1:0]               out_u_r;

  // held values, baselines and delay line per zone
  fw_ram_1r1w #(
      .WIDTH(HOLD_W + LINE_W),
      .DEPTH(ZONES)
  ) u_hold (
      .i_clk    (i_clk),
      .i_wr_en  (step_valid_r && step_enabled_r),
      .i_wr_addr(step_zone_r),
      .i_wr_data({step_x_r, base_next, step_x_y_r, base_next_y, line_next}),
      .i_rd_en  (i_valid),
      .i_rd_addr(i_zone),
      .o_rd_data(hold_row)
  );

  assign {hold_rd_data, line_rd_data} = hold_row;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_valid_r <= 1'b0;
      step_valid_r <= 1'b0;
    end else begin
      load_valid_r <= i_valid;
      step_valid_r <= load_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      load_zone_r    <= i_zone;
      load_enabled_r <= i_enabled;
      load_below_r   <= i_below;
      load_cod_r     <= i_cod;
      load_cod_y_r   <= i_cod_y;
    end
  end

  // hold, first valid value, difference
  assign {held, base, held_y, base_y} = hold_rd_data;
  assign load_seen = seen_r[load_zone_r];
  assign load_first = !load_below_r && !load_seen;
  assign load_keep = load_seen || !load_below_r;
  assign load_x = load_below_r ? held : load_cod_r;
  assign load_diff = load_first ? DIFF_W'(0) : DIFF_W'(load_x) - DIFF_W'(base >>> BASE_FRAC);
  assign load_x_y = load_below_r ? held_y : load_cod_y_r;
  assign load_diff_y = load_first ? DIFF_W'(0) : DIFF_W'(load_x_y) - DIFF_W'(base_y >>> BASE_FRAC);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= '0;
    end else if (i_clear) begin
      seen_r <= '0;
    end else if (load_valid_r) begin
      seen_r[load_zone_r] <= load_enabled_r && load_keep;
    end
  end

  assign o_busy = load_valid_r || step_valid_r;

  always_ff @(posedge i_clk) begin
    step_zone_r    <= load_zone_r;
    step_enabled_r <= load_enabled_r;
    step_below_r   <= load_below_r;
    step_first_r   <= load_first;
    step_keep_r    <= load_keep;
    step_x_r       <= load_x;
    step_base_r    <= base;
    step_diff_r    <= load_diff;
    step_x_y_r     <= load_x_y;
    step_base_y_r  <= base_y;
    step_diff_y_r  <= load_diff_y;
    step_line_r    <= line_rd_data;
    step_fill_r    <= fill_r[load_zone_r];
  end

  // baseline step
  assign base_step = ((BASE_W + 1)'(step_diff_r) <<< BASE_FRAC) >>> i_shift;
  assign base_next = step_first_r ? (BASE_W'(step_x_r) <<< BASE_FRAC)
      : BASE_W'((BASE_W + 1)'(step_base_r) + base_step);
  assign diff_sat = sat_diff(step_diff_r);

  // transaxial signal, same hold and baseline, no filter
  assign base_step_y = ((BASE_W + 1)'(step_diff_y_r) <<< BASE_FRAC) >>> i_shift;
  assign base_next_y = step_first_r ? (BASE_W'(step_x_y_r) <<< BASE_FRAC)
      : BASE_W'((BASE_W + 1)'(step_base_y_r) + base_step_y);

  assign transaxial = (step_enabled_r && step_keep_r) ? sat_diff(step_diff_y_r) : '0;

  // both signals of the step stage for automatic polarity
  assign o_step_valid = step_valid_r;
  assign o_step_zone = step_zone_r;
  assign o_step_enabled = step_enabled_r;
  assign o_step_below = step_below_r;
  assign o_step_first = step_first_r;
  assign o_step_a = diff_sat;
  assign o_step_v = transaxial;

  // delay line
  // The output of the previous frame waits in last_w_r and joins the line here, so the row is
  // written once per frame, by the step stage. A line restarts at the first valid cod and while
  // its zone is disabled, and entries beyond the fill count read as zero.
  always_comb begin
    line_next = step_line_r;
    fill_next = step_fill_r;
    if (step_first_r) begin
      fill_next = '0;
    end else if (pending_r[step_zone_r]) begin
      line_next = line_t'({step_line_r[LINE_DEPTH-2:0], last_w_r[step_zone_r]});
      if (step_fill_r != PAD_W'(LINE_DEPTH)) begin
        fill_next = step_fill_r + 1'b1;
      end
    end
  end

  assign delayed = ((i_pad != '0) && (i_pad <= fill_next)) ? line_next[i_pad-1'b1] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r    <= '0;
      pending_r <= '0;
    end else if (i_clear) begin
      fill_r    <= '0;
      pending_r <= '0;
    end else begin
      if (step_valid_r) begin
        fill_r[step_zone_r]    <= step_enabled_r ? fill_next : '0;
        pending_r[step_zone_r] <= 1'b0;
      end
      if (filter_valid && side_out.enabled) begin
        pending_r[filter_zone] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (filter_valid && side_out.enabled) begin
      last_w_r[filter_zone] <= filter_w;
    end
  end

  // delayed and transaxial values wait for the zone in order
  assign side_in = '{enabled: step_enabled_r, delayed: delayed, u: transaxial};

  fw_fifo #(
      .WIDTH($bits(side_t)),
      .DEPTH(ZONE_SLOTS)
  ) u_side_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(step_valid_r),
      .i_data (side_in),
      .o_ready(side_ready),
      .o_valid(side_valid),
      .o_data (side_out),
      .i_ready(filter_valid),
      .o_count(side_count)
  );

  // disabled zones pass the filter as bypass entries to keep zone order
  assign entry_push = step_valid_r;

  always_comb begin
    entry_in.zone = step_zone_r;
    entry_in.u = '0;
    entry_in.bypass = !step_enabled_r || !step_keep_r || (i_sections == '0);
    entry_in.seen = step_enabled_r && step_keep_r;
    if (step_enabled_r && step_keep_r) begin
      entry_in.u = VALUE_W'(diff_sat) <<< GUARD_BITS;
    end
  end

  fw_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(ZONE_SLOTS)
  ) u_entry_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(entry_push),
      .i_data (entry_in),
      .o_ready(entry_ready),
      .o_valid(entry_valid),
      .o_data (entry_out),
      .i_ready(entry_pop),
      .o_count(o_entry_count)
  );

  // biquad cascade
  fw_cond_biquad #(
      .ZONES(ZONES)
  ) u_biquad (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (entry_valid),
      .i_zone       (entry_out.zone),
      .i_u          (entry_out.u),
      .i_bypass     (entry_out.bypass),
      .i_seen       (entry_out.seen),
      .o_ready      (entry_pop),
      .i_sections   (i_sections),
      .i_coef       (i_coef),
      .i_clear_all  (i_clear),
      .i_clear_zone (load_valid_r && load_enabled_r && load_first),
      .i_clear_index(load_zone_r),
      .o_valid      (filter_valid),
      .o_zone       (filter_zone),
      .o_v          (filter_v),
      .o_seen       (filter_seen),
      .o_busy       (filter_busy)
  );

  assign o_filter_busy = filter_busy || entry_valid;

  // guard bits off with rounding
  assign rounded = ROUNDED_W'(((VALUE_W + 1)'(filter_v) + (1 << (GUARD_BITS - 1))) >>> GUARD_BITS);
  assign filter_w = sat_output(rounded);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= filter_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    out_zone_r <= filter_zone;
    out_seen_r <= filter_seen;
    out_y_r    <= (i_pad == '0) ? filter_w : side_out.delayed;
    out_u_r    <= side_out.u;
  end

  assign o_valid = out_valid_r;
  assign o_zone  = out_zone_r;
  assign o_seen  = out_seen_r;
  assign o_y     = out_y_r;
  assign o_u     = out_u_r;

`ifndef SYNTHESIS
  entry_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_push |-> entry_ready);

  side_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_valid_r |-> side_ready);

  side_covers_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) side_count >= o_entry_count);

  side_with_zone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) filter_valid |-> side_valid);

  zone_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (int'(i_zone) < ZONES));
`endif

endmodule

module fw_geom
  import fw_pkg::*;
  import fw_reg_pkg::*;
#(
    parameter  int VARIANT      = VARIANT_CLINICAL,
    parameter  int LANES        = lanes_of(VARIANT),
    parameter  int ZONES        = zones_of(VARIANT),
    parameter  int NEWTON_STEPS = RSQRT_STEPS,
    localparam int RINGS        = rings_of(VARIANT),
    localparam int CRYSTALS     = 1 << XTAL_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // events and frame control from ingress
    input logic                      i_valid,
    input ingress_lane_t [LANES-1:0] i_lanes,

    // lanes with position and zone
    output logic                   o_valid,
    output geom_lane_t [LANES-1:0] o_lanes,

    // configuration, only the window, zone and TOF fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_cfg_t i_frame_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       o_frame_taken,

    // ring coordinate table writes, upper address bits are unused with fewer rings
    input logic               i_ring_wr_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ RING_W-1:0] i_ring_wr_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [COORD_W-1:0] i_ring_wr_data,

    // transaxial coordinate table writes, total-body only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                 i_xtal_wr_valid,
    input logic [   XTAL_W-1:0] i_xtal_wr_addr,
    input logic [2*COORD_W-1:0] i_xtal_wr_data
    /* verilator lint_on UNUSEDSIGNAL */
);

  // parameter bounds
  if (LANES < 1 || LANES > lanes_of(VARIANT)) begin : g_lanes_check
    $error("fw_geom: LANES must be 1 to %0d, not %0d", lanes_of(VARIANT), LANES);
  end

  if (ZONES < 1 || ZONES > zones_of(VARIANT)) begin : g_zones_check
    $error("fw_geom: ZONES must be 1 to %0d, not %0d", zones_of(VARIANT), ZONES);
  end

  localparam bit TRANSAXIAL = (VARIANT == VARIANT_TOTAL_BODY);
  localparam int RING_ADDR_W = $clog2(RINGS);
  localparam int DIFF_W = COORD_W + 1;
  localparam int OFFSET_W = TOF_W + COORD_W;
  localparam int SHIFT_LATENCY = shift_latency(NEWTON_STEPS);
  localparam int LATENCY = TRANSAXIAL ? 2 + SHIFT_LATENCY + 2 : 4;

  typedef struct packed {
    logic [POS_W-1:0]            axial_lo;
    logic [POS_W-1:0]            axial_hi;
    logic [ZONES-1:0]            zone_enable;
    logic [ZONES-1:0][POS_W-1:0] zone_lo;
    logic [ZONES-1:0][POS_W-1:0] zone_hi;
  } geom_cfg_t;

  // lane fields that ride along the datapath
  typedef struct packed {
    lane_kind_e         kind;
    logic               epoch;
    logic [FRAME_W-1:0] frame;
    logic               delayed;
  } lane_info_t;

  // coordinate read
  logic       [  LANES-1:0]                  read_en;
  logic       [2*LANES-1:0]                  ring_rd_en;
  logic       [2*LANES-1:0][RING_ADDR_W-1:0] ring_rd_addr;
  logic       [2*LANES-1:0][    COORD_W-1:0] ring_rd_data;
  logic       [  LANES-1:0][    COORD_W-1:0] coord_a;
  logic       [  LANES-1:0][    COORD_W-1:0] coord_b;
  logic                                      read_valid_r;
  lane_info_t [  LANES-1:0]                  read_info_r;

  // positions before the window and zone compares
  logic                                      pos_valid;
  lane_info_t [  LANES-1:0]                  pos_info;
  logic       [  LANES-1:0][      POS_W-1:0] pos_z;
  logic       [  LANES-1:0][   XY_POS_W-1:0] pos_x;
  logic       [  LANES-1:0][   XY_POS_W-1:0] pos_y;

  // window and zone compares
  geom_cfg_t                                 shadow_cfg;
  geom_cfg_t                                 active_cfg_r;
  logic                                      active_epoch_r;
  logic       [  LANES-1:0]                  lane_new_epoch;
  logic                                      cfg_take;
  logic                                      frame_taken_r;
  geom_cfg_t  [  LANES-1:0]                  lane_cfg;
  logic       [  LANES-1:0]                  in_window;
  logic       [  LANES-1:0][      ZONES-1:0] zone_hit;
  logic                                      cmp_valid_r;
  lane_info_t [  LANES-1:0]                  cmp_info_r;
  logic       [  LANES-1:0][      POS_W-1:0] cmp_pos_r;
  logic       [  LANES-1:0][   XY_POS_W-1:0] cmp_pos_x_r;
  logic       [  LANES-1:0][   XY_POS_W-1:0] cmp_pos_y_r;
  logic       [  LANES-1:0]                  cmp_window_r;
  logic       [  LANES-1:0][      ZONES-1:0] cmp_hit_r;

  // zone select
  geom_lane_t [  LANES-1:0]                  out_lanes;
  logic                                      out_valid_r;
  geom_lane_t [  LANES-1:0]                  out_lanes_r;

  // ring table, one copy per read, ring A of lane l on copy 2l and ring B on copy 2l + 1
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      read_en[l] = i_valid && (i_lanes[l].kind == LANE_EVENT);
      ring_rd_en[2*l] = read_en[l];
      ring_rd_en[2*l+1] = read_en[l];
      ring_rd_addr[2*l] = i_lanes[l].ring_a[RING_ADDR_W-1:0];
      ring_rd_addr[2*l+1] = i_lanes[l].ring_b[RING_ADDR_W-1:0];
      coord_a[l] = ring_rd_data[2*l];
      coord_b[l] = ring_rd_data[2*l+1];
    end
  end

  fw_geom_table #(
      .ENTRY_W(COORD_W),
      .ENTRIES(RINGS),
      .READS  (2 * LANES)
  ) u_ring (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(i_ring_wr_valid),
      .i_wr_addr (i_ring_wr_addr[RING_ADDR_W-1:0]),
      .i_wr_data (i_ring_wr_data),
      .i_rd_en   (ring_rd_en),
      .i_rd_addr (ring_rd_addr),
      .o_rd_data (ring_rd_data)
  );

  // stage 1, table read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      read_info_r[l].kind    <= i_valid ? i_lanes[l].kind : LANE_NONE;
      read_info_r[l].epoch   <= i_lanes[l].epoch;
      read_info_r[l].frame   <= i_lanes[l].frame;
      read_info_r[l].delayed <= i_lanes[l].delayed;
    end
  end

  if (!TRANSAXIAL) begin : g_axial
    logic                              sum_valid_r;
    lane_info_t [LANES-1:0]            sum_info_r;
    logic       [LANES-1:0][POS_W-1:0] sum_pos_r;

    // stage 2, midpoint sum
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        sum_valid_r <= 1'b0;
      end else begin
        sum_valid_r <= read_valid_r;
      end
    end

    always_ff @(posedge i_clk) begin
      sum_info_r <= read_info_r;
      for (int l = 0; l < LANES; l++) begin
        sum_pos_r[l] <= {1'b0, coord_a[l]} + {1'b0, coord_b[l]};
      end
    end

    assign pos_valid = sum_valid_r;
    assign pos_info  = sum_info_r;
    assign pos_z     = sum_pos_r;
    assign pos_x     = '0;
    assign pos_y     = '0;
  end else begin : g_transaxial
    localparam int XY_W = 2 * COORD_W;

    logic       [      2*LANES-1:0]               xtal_rd_en;
    logic       [      2*LANES-1:0][  XTAL_W-1:0] xtal_rd_addr;
    logic       [      2*LANES-1:0][    XY_W-1:0] xtal_rd_data;
    logic       [      COORD_W-1:0]               shadow_width;
    logic       [      COORD_W-1:0]               front_width_r;
    logic                                         front_epoch_r;
    logic       [        LANES-1:0]               front_new_epoch;
    logic       [        LANES-1:0][ COORD_W-1:0] lane_width;
    logic                                         sum_valid_r;
    lane_info_t [        LANES-1:0]               sum_info_r;
    logic       [        LANES-1:0][   POS_W-1:0] sum_z_r;
    logic       [        LANES-1:0][XY_POS_W-1:0] sum_x_r;
    logic       [        LANES-1:0][XY_POS_W-1:0] sum_y_r;
    logic       [        LANES-1:0][  DIFF_W-1:0] diff_z_r;
    logic       [        LANES-1:0][  DIFF_W-1:0] diff_x_r;
    logic       [        LANES-1:0][  DIFF_W-1:0] diff_y_r;
    logic       [        LANES-1:0][OFFSET_W-1:0] offset_r;
    logic       [        LANES-1:0][   TOF_W-1:0] read_tof_r;
    logic       [SHIFT_LATENCY-1:0]               shift_valid_r;
    lane_info_t [        LANES-1:0]               shift_info_r    [SHIFT_LATENCY];

    // transaxial table, crystal A of lane l on copy 2l and crystal B on copy 2l + 1
    always_comb begin
      for (int l = 0; l < LANES; l++) begin
        xtal_rd_en[2*l] = read_en[l];
        xtal_rd_en[2*l+1] = read_en[l];
        xtal_rd_addr[2*l] = i_lanes[l].xtal_a;
        xtal_rd_addr[2*l+1] = i_lanes[l].xtal_b;
      end
    end

    fw_geom_table #(
        .ENTRY_W(XY_W),
        .ENTRIES(CRYSTALS),
        .READS  (2 * LANES)
    ) u_xtal (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_wr_valid(i_xtal_wr_valid),
        .i_wr_addr (i_xtal_wr_addr),
        .i_wr_data (i_xtal_wr_data),
        .i_rd_en   (xtal_rd_en),
        .i_rd_addr (xtal_rd_addr),
        .o_rd_data (xtal_rd_data)
    );

    always_ff @(posedge i_clk) begin
      for (int l = 0; l < LANES; l++) begin
        read_tof_r[l] <= i_lanes[l].tof;
      end
    end

    // The bin width is taken at this stage, ahead of the window compares, so it keeps an active
    // copy and epoch of its own. Both take the same shadow because the commit stays pending
    // until the compare stage has taken it too.
    assign shadow_width = i_frame_cfg.tof_ctrl[COORD_W-1:0];

    always_comb begin
      for (int l = 0; l < LANES; l++) begin
        front_new_epoch[l] = read_valid_r && (read_info_r[l].kind != LANE_NONE) &&
            (read_info_r[l].epoch != front_epoch_r);
        lane_width[l] = front_new_epoch[l] ? shadow_width : front_width_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        front_width_r <= '0;
        front_epoch_r <= 1'b0;
      end else if (|front_new_epoch) begin
        front_width_r <= shadow_width;
        front_epoch_r <= !front_epoch_r;
      end
    end

    // stage 2, sums, differences and TOF offset
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        sum_valid_r <= 1'b0;
      end else begin
        sum_valid_r <= read_valid_r;
      end
    end

    always_ff @(posedge i_clk) begin
      sum_info_r <= read_info_r;
      for (int l = 0; l < LANES; l++) begin
        logic signed [COORD_W-1:0] x_a;
        logic signed [COORD_W-1:0] y_a;
        logic signed [COORD_W-1:0] x_b;
        logic signed [COORD_W-1:0] y_b;
        x_a = xtal_rd_data[2*l][COORD_W-1:0];
        y_a = xtal_rd_data[2*l][XY_W-1:COORD_W];
        x_b = xtal_rd_data[2*l+1][COORD_W-1:0];
        y_b = xtal_rd_data[2*l+1][XY_W-1:COORD_W];
        sum_z_r[l]  <= {1'b0, coord_a[l]} + {1'b0, coord_b[l]};
        sum_x_r[l]  <= XY_POS_W'(x_a) + XY_POS_W'(x_b);
        sum_y_r[l]  <= XY_POS_W'(y_a) + XY_POS_W'(y_b);
        diff_z_r[l] <= {1'b0, coord_b[l]} - {1'b0, coord_a[l]};
        diff_x_r[l] <= DIFF_W'(x_b) - DIFF_W'(x_a);
        diff_y_r[l] <= DIFF_W'(y_b) - DIFF_W'(y_a);
        offset_r[l] <= OFFSET_W'($signed(read_tof_r[l]) * $signed({1'b0, lane_width[l]}));
      end
    end

    // TOF shift along the LOR
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      fw_geom_shift #(
          .NEWTON_STEPS(NEWTON_STEPS)
      ) u_shift (
          .i_clk   (i_clk),
          .i_sum_z (sum_z_r[l]),
          .i_sum_x (sum_x_r[l]),
          .i_sum_y (sum_y_r[l]),
          .i_diff_z(diff_z_r[l]),
          .i_diff_x(diff_x_r[l]),
          .i_diff_y(diff_y_r[l]),
          .i_offset(offset_r[l]),
          .o_pos_z (pos_z[l]),
          .o_pos_x (pos_x[l]),
          .o_pos_y (pos_y[l])
      );
    end

    // lane fields wait beside the shift
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        shift_valid_r <= '0;
      end else begin
        shift_valid_r <= {shift_valid_r[SHIFT_LATENCY-2:0], sum_valid_r};
      end
    end

    always_ff @(posedge i_clk) begin
      shift_info_r[0] <= sum_info_r;
      for (int stage = 1; stage < SHIFT_LATENCY; stage++) begin
        shift_info_r[stage] <= shift_info_r[stage-1];
      end
    end

    assign pos_valid = shift_valid_r[SHIFT_LATENCY-1];
    assign pos_info  = shift_info_r[SHIFT_LATENCY-1];
  end

  // configuration choice
  assign shadow_cfg.axial_lo    = i_frame_cfg.axial_lo;
  assign shadow_cfg.axial_hi    = i_frame_cfg.axial_hi;
  assign shadow_cfg.zone_enable = i_frame_cfg.zone_enable[ZONES-1:0];
  assign shadow_cfg.zone_lo     = i_frame_cfg.zone_lo[ZONES-1:0];
  assign shadow_cfg.zone_hi     = i_frame_cfg.zone_hi[ZONES-1:0];

  // A lane of a newly stamped frame is compared against the shadow in the same cycle that the
  // active copy takes it, so both lanes of a beat that straddles the swap see the right values.
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_new_epoch[l] = pos_valid && (pos_info[l].kind != LANE_NONE) &&
          (pos_info[l].epoch != active_epoch_r);
      lane_cfg[l] = lane_new_epoch[l] ? shadow_cfg : active_cfg_r;
    end
    cfg_take = |lane_new_epoch;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_cfg_r   <= '0;
      active_epoch_r <= 1'b0;
      frame_taken_r  <= 1'b0;
    end else begin
      if (cfg_take) begin
        active_cfg_r   <= shadow_cfg;
        active_epoch_r <= !active_epoch_r;
      end
      frame_taken_r <= cfg_take;
    end
  end

  // window and zone compares
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      in_window[l] = (pos_z[l] >= lane_cfg[l].axial_lo) && (pos_z[l] <= lane_cfg[l].axial_hi);
      for (int z = 0; z < ZONES; z++) begin
        zone_hit[l][z] = lane_cfg[l].zone_enable[z] && (pos_z[l] >= lane_cfg[l].zone_lo[z]) &&
            (pos_z[l] <= lane_cfg[l].zone_hi[z]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_valid_r <= 1'b0;
    end else begin
      cmp_valid_r <= pos_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    cmp_info_r   <= pos_info;
    cmp_pos_r    <= pos_z;
    cmp_pos_x_r  <= pos_x;
    cmp_pos_y_r  <= pos_y;
    cmp_window_r <= in_window;
    cmp_hit_r    <= zone_hit;
  end

  // lowest enabled zone
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      out_lanes[l].kind    = cmp_info_r[l].kind;
      out_lanes[l].epoch   = cmp_info_r[l].epoch;
      out_lanes[l].frame   = cmp_info_r[l].frame;
      out_lanes[l].zone    = '0;
      out_lanes[l].delayed = cmp_info_r[l].delayed;
      out_lanes[l].pos_z   = cmp_pos_r[l];
      out_lanes[l].pos_x   = cmp_pos_x_r[l];
      out_lanes[l].pos_y   = cmp_pos_y_r[l];
      for (int z = ZONES - 1; z >= 0; z--) begin
        if (cmp_hit_r[l][z]) begin
          out_lanes[l].zone = ZONE_W'(unsigned'(z));
        end
      end
      if ((cmp_info_r[l].kind == LANE_EVENT) && !(cmp_window_r[l] && (|cmp_hit_r[l]))) begin
        out_lanes[l].kind = LANE_NONE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= cmp_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    out_lanes_r <= out_lanes;
  end

  assign o_valid       = out_valid_r;
  assign o_lanes       = out_lanes_r;
  assign o_frame_taken = frame_taken_r;

`ifndef SYNTHESIS
  // fixed latency, no back-pressure
  valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LATENCY o_valid);

  idle_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid |-> ##LATENCY !o_valid);

  // within a beat the epoch can only change once, from one lane to a later one
  for (genvar l = 1; l < LANES; l++) begin : g_epoch_order
    epoch_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_new_epoch[l-1] && (pos_info[l].kind != LANE_NONE) |-> lane_new_epoch[l]);
  end

  // a new epoch is taken at most once per commit
  taken_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_frame_taken |=> !o_frame_taken);

  for (genvar l = 0; l < LANES; l++) begin : g_zone_range
    event_zone_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && (o_lanes[l].kind == LANE_EVENT) |-> (int'(o_lanes[l].zone) < ZONES));
  end

  // the total-body check looks back over the whole shift pipeline, which only costs simulation time
  /* verilator lint_off TICKCOUNT */
  for (genvar l = 0; l < LANES; l++) begin : g_control_passes
    control_passes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && (i_lanes[l].kind inside {LANE_CLOSE, LANE_ABORT}) |-> ##LATENCY
          (o_lanes[l].kind == $past(
        i_lanes[l].kind, LATENCY
    )) && (o_lanes[l].epoch == $past(
        i_lanes[l].epoch, LATENCY
    )) && (o_lanes[l].frame == $past(
        i_lanes[l].frame, LATENCY
    )));
  end
  /* verilator lint_on TICKCOUNT */
`endif

endmodule

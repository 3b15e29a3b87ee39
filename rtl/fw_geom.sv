module fw_geom
  import fw_pkg::*;
  import fw_reg_pkg::*;
#(
    parameter  int VARIANT = VARIANT_CLINICAL,
    localparam int LANES   = lanes_of(VARIANT),
    localparam int ZONES   = zones_of(VARIANT),
    localparam int RINGS   = rings_of(VARIANT)
) (
    input logic i_clk,
    input logic i_rst_n,

    // events and frame control from ingress, transaxial and TOF fields are not used in this build
    input logic                      i_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input ingress_lane_t [LANES-1:0] i_lanes,
    /* verilator lint_on UNUSEDSIGNAL */

    // lanes with position and zone
    output logic                   o_valid,
    output geom_lane_t [LANES-1:0] o_lanes,

    // configuration, only the window and zone fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_cfg_t i_frame_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       o_frame_taken,

    // ring coordinate table writes, upper address bits are unused with fewer rings
    input logic               i_ring_wr_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ RING_W-1:0] i_ring_wr_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [COORD_W-1:0] i_ring_wr_data
);

  localparam int RING_ADDR_W = $clog2(RINGS);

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
  logic       [LANES-1:0]              read_en;
  logic       [LANES-1:0][COORD_W-1:0] coord_a;
  logic       [LANES-1:0][COORD_W-1:0] coord_b;
  logic                                read_valid_r;
  lane_info_t [LANES-1:0]              read_info_r;

  // midpoint sum
  logic                                sum_valid_r;
  lane_info_t [LANES-1:0]              sum_info_r;
  logic       [LANES-1:0][  POS_W-1:0] sum_pos_r;

  // window and zone compares
  geom_cfg_t                           shadow_cfg;
  geom_cfg_t                           active_cfg_r;
  logic                                active_epoch_r;
  logic       [LANES-1:0]              lane_new_epoch;
  logic                                cfg_take;
  logic                                frame_taken_r;
  geom_cfg_t  [LANES-1:0]              lane_cfg;
  logic       [LANES-1:0]              in_window;
  logic       [LANES-1:0][  ZONES-1:0] zone_hit;
  logic                                cmp_valid_r;
  lane_info_t [LANES-1:0]              cmp_info_r;
  logic       [LANES-1:0][  POS_W-1:0] cmp_pos_r;
  logic       [LANES-1:0]              cmp_window_r;
  logic       [LANES-1:0][  ZONES-1:0] cmp_hit_r;

  // zone select
  geom_lane_t [LANES-1:0]              out_lanes;
  logic                                out_valid_r;
  geom_lane_t [LANES-1:0]              out_lanes_r;

  // coordinate tables, one copy per read
  for (genvar l = 0; l < LANES; l++) begin : g_table
    assign read_en[l] = i_valid && (i_lanes[l].kind == LANE_EVENT);

    fw_ram_1r1w #(
        .WIDTH(COORD_W),
        .DEPTH(RINGS)
    ) u_ring_a (
        .i_clk    (i_clk),
        .i_wr_en  (i_ring_wr_valid),
        .i_wr_addr(i_ring_wr_addr[RING_ADDR_W-1:0]),
        .i_wr_data(i_ring_wr_data),
        .i_rd_en  (read_en[l]),
        .i_rd_addr(i_lanes[l].ring_a[RING_ADDR_W-1:0]),
        .o_rd_data(coord_a[l])
    );

    fw_ram_1r1w #(
        .WIDTH(COORD_W),
        .DEPTH(RINGS)
    ) u_ring_b (
        .i_clk    (i_clk),
        .i_wr_en  (i_ring_wr_valid),
        .i_wr_addr(i_ring_wr_addr[RING_ADDR_W-1:0]),
        .i_wr_data(i_ring_wr_data),
        .i_rd_en  (read_en[l]),
        .i_rd_addr(i_lanes[l].ring_b[RING_ADDR_W-1:0]),
        .o_rd_data(coord_b[l])
    );
  end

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
      lane_new_epoch[l] = sum_valid_r && (sum_info_r[l].kind != LANE_NONE) &&
          (sum_info_r[l].epoch != active_epoch_r);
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

  // stage 3, window and zone compares
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      in_window[l] = (sum_pos_r[l] >= lane_cfg[l].axial_lo) &&
          (sum_pos_r[l] <= lane_cfg[l].axial_hi);
      for (int z = 0; z < ZONES; z++) begin
        zone_hit[l][z] = lane_cfg[l].zone_enable[z] && (sum_pos_r[l] >= lane_cfg[l].zone_lo[z]) &&
            (sum_pos_r[l] <= lane_cfg[l].zone_hi[z]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_valid_r <= 1'b0;
    end else begin
      cmp_valid_r <= sum_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    cmp_info_r   <= sum_info_r;
    cmp_pos_r    <= sum_pos_r;
    cmp_window_r <= in_window;
    cmp_hit_r    <= zone_hit;
  end

  // stage 4, lowest enabled zone
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      out_lanes[l].kind    = cmp_info_r[l].kind;
      out_lanes[l].epoch   = cmp_info_r[l].epoch;
      out_lanes[l].frame   = cmp_info_r[l].frame;
      out_lanes[l].zone    = '0;
      out_lanes[l].delayed = cmp_info_r[l].delayed;
      out_lanes[l].pos_z   = cmp_pos_r[l];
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
  localparam int LATENCY = 4;

  // fixed latency, no back-pressure
  valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LATENCY o_valid);

  idle_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid |-> ##LATENCY !o_valid);

  // within a beat the epoch can only change once, from one lane to a later one
  for (genvar l = 1; l < LANES; l++) begin : g_epoch_order
    epoch_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_new_epoch[l-1] && (sum_info_r[l].kind != LANE_NONE) |-> lane_new_epoch[l]);
  end

  // a new epoch is taken at most once per commit
  taken_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_frame_taken |=> !o_frame_taken);

  for (genvar l = 0; l < LANES; l++) begin : g_zone_range
    event_zone_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && (o_lanes[l].kind == LANE_EVENT) |-> (int'(o_lanes[l].zone) < ZONES));
  end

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
`endif

endmodule

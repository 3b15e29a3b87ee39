module fw_csr_decode
  import fw_pkg::*;
  import fw_reg_pkg::*;
  import fw_csr_pkg::*;
#(
    parameter int VARIANT = VARIANT_CLINICAL
) (
    input logic i_clk,
    input logic i_rst_n,

    // accesses from the front end
    input logic              i_wr_start,
    input logic [ADDR_W-1:0] i_wr_addr,
    input logic [DATA_W-1:0] i_wr_data,
    input logic [STRB_W-1:0] i_wr_strb,
    input logic              i_rd_start,
    input logic [ADDR_W-1:0] i_rd_addr,

    // decoded write, one cycle later
    output logic    o_wr_exec,
    output target_t o_wr_target,
    output logic    o_wr_refused,
    output logic    o_wr_frame_group,
    output logic    o_wr_model_group,
    output logic    o_wr_needs_idle,
    output logic    o_wr_is_commit,
    output logic    o_wr_is_push,
    output logic    o_wr_trace_locked,

    // decoded read, one cycle later
    output logic    o_rd_exec,
    output target_t o_rd_target,
    output logic    o_rd_refused
);

  localparam int ZONES = zones_of(VARIANT);
  localparam int RINGS = rings_of(VARIANT);
  localparam int CRYSTALS = crystals_of(VARIANT);

  function automatic logic readable(target_t target);
    int slot;
    slot = int'(target.index);
    case (target.space)
      SPACE_CONTROL: return slot < CONTROL_SLOTS && CONTROL_READABLE[slot];
      SPACE_COUNTER: return counter_mapped(slot);
      SPACE_FRAME: return frame_mapped(slot, ZONES);
      SPACE_MODEL: return model_mask(slot) != '0;
      SPACE_HOST: return host_mask(slot) != '0;
      SPACE_TRACE: return slot == SLOT_TRACE_HEAD || trace_mask(slot) != '0;
      SPACE_WINDOW: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic writable(target_t target);
    int slot;
    slot = int'(target.index);
    case (target.space)
      SPACE_CONTROL: return slot < CONTROL_SLOTS && CONTROL_WRITABLE[slot];
      SPACE_COUNTER: return counter_mapped(slot);
      SPACE_FRAME: return frame_mapped(slot, ZONES);
      SPACE_MODEL: return model_mask(slot) != '0;
      SPACE_HOST: return host_mask(slot) != '0;
      SPACE_TRACE: return trace_mask(slot) != '0;
      SPACE_COEF: return 1'b1;
      SPACE_RING: return slot < RINGS;
      SPACE_XTAL: return slot < CRYSTALS;
      default: return 1'b0;
    endcase
  endfunction

  // field values that are refused
  function automatic logic value_legal(target_t target, logic [DATA_W-1:0] data);
    int   slot;
    int   count;
    int   lag;
    logic legal;
    slot  = int'(target.index);
    count = int'(data[GATE_CTRL_COUNT_LSB+:GATE_CTRL_COUNT_W]);
    lag   = int'(data[TAP_LAG_LSB+:TAP_LAG_W]);
    legal = 1'b1;
    case (target.space)
      SPACE_CONTROL: begin
        if (slot == SLOT_RING_COUNT) begin
          legal = int'(data[RING_W:0]) <= RINGS;
        end else if (slot == SLOT_XTAL_COUNT) begin
          legal = int'(data[XTAL_W:0]) <= MAX_CRYSTALS;
        end
      end
      SPACE_FRAME: begin
        if (slot == SLOT_FRAME_LEN) begin
          legal = data[FRAME_W-1:0] != '0;
        end else if (slot == SLOT_SECTIONS) begin
          legal = int'(data[SECTIONS_W-1:0]) <= MAX_SECTIONS;
        end else if (slot == SLOT_GATE_CTRL) begin
          legal = count >= MIN_GATES && count <= MAX_GATES &&
              !(data[GATE_CTRL_REJECT_EN] && count == MAX_GATES) &&
              data[GATE_CTRL_MODE_LSB+:GATE_CTRL_MODE_W] != '1;
        end
      end
      SPACE_MODEL: begin
        if (slot == SLOT_ORDER) begin
          legal = int'(data[ORDER_W-1:0]) >= 1 && int'(data[ORDER_W-1:0]) <= MAX_ORDER;
        end else if (slot == SLOT_BLOCK_LEN) begin
          legal = int'(data[BLOCK_LEN_W-1:0]) >= MIN_BLOCK_LEN &&
              int'(data[BLOCK_LEN_W-1:0]) <= MAX_BLOCK_LEN;
        end else if (slot >= SLOT_TAP && slot < SLOT_TAP + MAX_ORDER) begin
          legal = lag >= 1 && lag <= MAX_LAG;
        end
      end
      default: legal = 1'b1;
    endcase
    return legal;
  endfunction

  target_t wr_target;
  target_t rd_target;

  // address decode and field checks
  assign wr_target = decode(i_wr_addr);
  assign rd_target = decode(i_rd_addr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wr_exec <= 1'b0;
      o_wr_target <= '0;
      o_wr_refused <= 1'b0;
      o_wr_frame_group <= 1'b0;
      o_wr_model_group <= 1'b0;
      o_wr_needs_idle <= 1'b0;
      o_wr_is_commit <= 1'b0;
      o_wr_is_push <= 1'b0;
      o_wr_trace_locked <= 1'b0;
      o_rd_exec <= 1'b0;
      o_rd_target <= '0;
      o_rd_refused <= 1'b0;
    end else begin
      o_wr_exec <= i_wr_start;
      if (i_wr_start) begin
        o_wr_target <= wr_target;
        o_wr_refused <= !writable(
            wr_target
        ) || i_wr_strb != '1 || !value_legal(
            wr_target, i_wr_data
        );
        o_wr_frame_group <= wr_target.space inside {SPACE_FRAME, SPACE_COEF};
        o_wr_model_group <= wr_target.space == SPACE_MODEL;
        o_wr_needs_idle <= wr_target.space inside {SPACE_RING, SPACE_XTAL} ||
            (wr_target.space == SPACE_CONTROL &&
             int'(wr_target.index) inside {SLOT_RING_COUNT, SLOT_XTAL_COUNT});
        o_wr_is_commit <= wr_target.space == SPACE_CONTROL && int'(wr_target.index) == SLOT_COMMIT;
        o_wr_is_push <= wr_target.space == SPACE_HOST && int'(wr_target.index) == SLOT_HOST_PUSH &&
            i_wr_data[HOST_PUSH_PUSH];
        o_wr_trace_locked <= wr_target.space == SPACE_TRACE &&
            int'(wr_target.index) inside {SLOT_TRACE_BASE_LO, SLOT_TRACE_BASE_HI, SLOT_TRACE_SLOTS};
      end
      o_rd_exec <= i_rd_start;
      if (i_rd_start) begin
        o_rd_target  <= rd_target;
        o_rd_refused <= !readable(rd_target);
      end
    end
  end

endmodule

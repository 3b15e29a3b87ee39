package fw_csr_pkg;

  import fw_pkg::*;
  import fw_reg_pkg::*;

  localparam int STRB_W = DATA_W / 8;

  // model window, byte offsets of 16 contexts
  localparam int MODEL_WINDOW_W = 13;
  localparam int MODEL_READ_LIMIT = 64;

  localparam int INDEX_W = MODEL_WINDOW_W - 2;
  localparam int CONTROL_SLOTS = (int'(REG_CNT_KEEP) - int'(REG_ID)) >> 2;
  localparam int COUNTER_SLOTS = (int'(REG_FRAME_LEN) - int'(REG_CNT_KEEP)) >> 2;
  localparam int COUNTER_SLOT_W = $clog2(COUNTER_SLOTS);
  localparam int FRAME_SLOTS = (int'(REG_ORDER) - int'(REG_FRAME_LEN)) >> 2;
  localparam int FRAME_SLOT_W = $clog2(FRAME_SLOTS);
  localparam int MODEL_SLOTS = 32;
  localparam int MODEL_SLOT_W = $clog2(MODEL_SLOTS);
  localparam int HOST_SLOTS = 4;
  localparam int HOST_SLOT_W = $clog2(HOST_SLOTS);
  localparam int TRACE_SLOTS = 8;
  localparam int TRACE_SLOT_W = $clog2(TRACE_SLOTS);
  localparam logic [ADDR_W-1:0] MODEL_END = REG_ORDER + ADDR_W'(4 * MODEL_SLOTS);
  localparam logic [ADDR_W-1:0] HOST_END = REG_HOST_Y + ADDR_W'(4 * HOST_SLOTS);
  localparam logic [ADDR_W-1:0] TRACE_END = REG_TRACE_BASE_LO + ADDR_W'(4 * TRACE_SLOTS);

  // field widths and limits
  localparam int BASELINE_W = 4;
  localparam int SECTIONS_W = 3;
  localparam int WINDOW_LEN_W = 11;
  localparam int ORDER_W = 4;
  localparam int BLOCK_LEN_W = 11;
  localparam int POINTER_W = 16;
  localparam int TRACE_BASE_ALIGN = 12;
  localparam int HIST_SHIFT_W = 4;
  localparam int TOF_CTRL_W = 32;
  localparam int POL_FLOOR_W = 32;
  localparam int MIN_GATES = 2;
  localparam int MIN_BLOCK_LEN = 4;
  localparam int MAX_BLOCK_LEN = 1024;
  localparam int MAX_LAG = 32;
  localparam int MAX_CRYSTALS = 1 << XTAL_W;
  localparam logic [15:0] AMP_MIN_RESET = 16'h8000;
  localparam logic [15:0] AMP_MAX_RESET = 16'h7FFF;
  localparam int ORDER_RESET = 4;
  localparam int BLOCK_LEN_RESET = 16;
  localparam int SIGMA0_RESET = 'h100;

  typedef enum logic [3:0] {
    SPACE_NONE,
    SPACE_CONTROL,
    SPACE_COUNTER,
    SPACE_FRAME,
    SPACE_MODEL,
    SPACE_HOST,
    SPACE_TRACE,
    SPACE_COEF,
    SPACE_RING,
    SPACE_XTAL,
    SPACE_WINDOW
  } space_e;

  typedef struct packed {
    space_e             space;
    logic [INDEX_W-1:0] index;
  } target_t;

  function automatic int slot_of(logic [ADDR_W-1:0] addr, logic [ADDR_W-1:0] base);
    return (int'(addr) - int'(base)) >>> 2;
  endfunction

  function automatic logic [DATA_W-1:0] ones(int width);
    return DATA_W'((64'd1 << width) - 64'd1);
  endfunction

  function automatic logic [DATA_W-1:0] bit_at(int position);
    return DATA_W'(1) << position;
  endfunction

  // control slots
  localparam int SLOT_ID = slot_of(REG_ID, REG_ID);
  localparam int SLOT_CONFIG = slot_of(REG_CONFIG, REG_ID);
  localparam int SLOT_CTRL = slot_of(REG_CTRL, REG_ID);
  localparam int SLOT_COMMIT = slot_of(REG_COMMIT, REG_ID);
  localparam int SLOT_STATUS = slot_of(REG_STATUS, REG_ID);
  localparam int SLOT_IRQ_STATUS = slot_of(REG_IRQ_STATUS, REG_ID);
  localparam int SLOT_IRQ_ENABLE = slot_of(REG_IRQ_ENABLE, REG_ID);
  localparam int SLOT_TIME_LO = slot_of(REG_TIME_LO, REG_ID);
  localparam int SLOT_TIME_HI = slot_of(REG_TIME_HI, REG_ID);
  localparam int SLOT_FRAME = slot_of(REG_FRAME, REG_ID);
  localparam int SLOT_RING_COUNT = slot_of(REG_RING_COUNT, REG_ID);
  localparam int SLOT_XTAL_COUNT = slot_of(REG_XTAL_COUNT, REG_ID);
  localparam int SLOT_INLINE_GATE = slot_of(REG_INLINE_GATE, REG_ID);
  localparam int SLOT_POL_EFFECTIVE = slot_of(REG_POL_EFFECTIVE, REG_ID);
  localparam int SLOT_POL_DISAGREE = slot_of(REG_POL_DISAGREE, REG_ID);

  localparam logic [CONTROL_SLOTS-1:0] CONTROL_WRITABLE = CONTROL_SLOTS'(
      (1 << SLOT_CTRL) | (1 << SLOT_COMMIT) | (1 << SLOT_IRQ_STATUS) | (1 << SLOT_IRQ_ENABLE) |
      (1 << SLOT_RING_COUNT) | (1 << SLOT_XTAL_COUNT) | (1 << SLOT_POL_DISAGREE));
  localparam logic [CONTROL_SLOTS-1:0] CONTROL_READABLE = CONTROL_WRITABLE | CONTROL_SLOTS'(
      (1 << SLOT_ID) | (1 << SLOT_CONFIG) | (1 << SLOT_STATUS) | (1 << SLOT_TIME_LO) |
      (1 << SLOT_TIME_HI) | (1 << SLOT_FRAME) | (1 << SLOT_INLINE_GATE) |
      (1 << SLOT_POL_EFFECTIVE));

  // counter slots
  localparam int SLOT_CNT_ABORT = slot_of(REG_CNT_ABORT, REG_CNT_KEEP);
  localparam int SLOT_CNT_POL_FLIP = slot_of(REG_CNT_POL_FLIP, REG_CNT_KEEP);
  localparam int SLOT_CNT_POL_DISAGREE = slot_of(REG_CNT_POL_DISAGREE, REG_CNT_KEEP);
  localparam int SLOT_GATE_EVENTS = slot_of(REG_GATE_EVENTS, REG_CNT_KEEP);

  // frame group slots
  localparam int SLOT_FRAME_LEN = slot_of(REG_FRAME_LEN, REG_FRAME_LEN);
  localparam int SLOT_AXIAL_LO = slot_of(REG_AXIAL_LO, REG_FRAME_LEN);
  localparam int SLOT_AXIAL_HI = slot_of(REG_AXIAL_HI, REG_FRAME_LEN);
  localparam int SLOT_ZONE_ENABLE = slot_of(REG_ZONE_ENABLE, REG_FRAME_LEN);
  localparam int SLOT_MIN_COUNT = slot_of(REG_MIN_COUNT, REG_FRAME_LEN);
  localparam int SLOT_BASELINE = slot_of(REG_BASELINE, REG_FRAME_LEN);
  localparam int SLOT_SECTIONS = slot_of(REG_SECTIONS, REG_FRAME_LEN);
  localparam int SLOT_POLARITY = slot_of(REG_POLARITY, REG_FRAME_LEN);
  localparam int SLOT_GATE_CTRL = slot_of(REG_GATE_CTRL, REG_FRAME_LEN);
  localparam int SLOT_HYSTERESIS = slot_of(REG_HYSTERESIS, REG_FRAME_LEN);
  localparam int SLOT_AMP_MIN = slot_of(REG_AMP_MIN, REG_FRAME_LEN);
  localparam int SLOT_AMP_MAX = slot_of(REG_AMP_MAX, REG_FRAME_LEN);
  localparam int SLOT_WINDOW_LEN = slot_of(REG_WINDOW_LEN, REG_FRAME_LEN);
  localparam int SLOT_QUIESCENT = slot_of(REG_QUIESCENT, REG_FRAME_LEN);
  localparam int SLOT_RESID_LIMIT = slot_of(REG_RESID_LIMIT, REG_FRAME_LEN);
  localparam int SLOT_RATE_CTRL = slot_of(REG_RATE_CTRL, REG_FRAME_LEN);
  localparam int SLOT_HIST_SHIFT = slot_of(REG_HIST_SHIFT, REG_FRAME_LEN);
  localparam int SLOT_TOF_CTRL = slot_of(REG_TOF_CTRL, REG_FRAME_LEN);
  localparam int SLOT_POL_CTRL = slot_of(REG_POL_CTRL, REG_FRAME_LEN);
  localparam int SLOT_POL_LOCK = slot_of(REG_POL_LOCK, REG_FRAME_LEN);
  localparam int SLOT_POL_FLOOR = slot_of(REG_POL_FLOOR, REG_FRAME_LEN);
  localparam int SLOT_THRESHOLD = slot_of(REG_THRESHOLD, REG_FRAME_LEN);
  localparam int SLOT_WEIGHT = slot_of(REG_WEIGHT, REG_FRAME_LEN);
  localparam int SLOT_ZONE_LO = slot_of(REG_ZONE_LO, REG_FRAME_LEN);
  localparam int SLOT_ZONE_HI = slot_of(REG_ZONE_HI, REG_FRAME_LEN);
  localparam int SLOT_RATE_EDGE = slot_of(REG_RATE_EDGE, REG_FRAME_LEN);
  localparam int ZONE_STRIDE = 2;

  // model group slots
  localparam int SLOT_ORDER = slot_of(REG_ORDER, REG_ORDER);
  localparam int SLOT_BLOCK_LEN = slot_of(REG_BLOCK_LEN, REG_ORDER);
  localparam int SLOT_FORGET = slot_of(REG_FORGET, REG_ORDER);
  localparam int SLOT_SIGMA0 = slot_of(REG_SIGMA0, REG_ORDER);
  localparam int SLOT_PIVOT_FLOOR = slot_of(REG_PIVOT_FLOOR, REG_ORDER);
  localparam int SLOT_HOST_SAMPLE = slot_of(REG_HOST_SAMPLE, REG_ORDER);
  localparam int SLOT_EXT_SOURCE = slot_of(REG_EXT_SOURCE, REG_ORDER);
  localparam int SLOT_TAP = slot_of(REG_TAP, REG_ORDER);
  localparam int SLOT_THETA0 = slot_of(REG_THETA0, REG_ORDER);

  // host sample slots
  localparam int SLOT_HOST_Y = slot_of(REG_HOST_Y, REG_HOST_Y);
  localparam int SLOT_HOST_U = slot_of(REG_HOST_U, REG_HOST_Y);
  localparam int SLOT_HOST_PUSH = slot_of(REG_HOST_PUSH, REG_HOST_Y);
  localparam int SLOT_PIVOT_FLAGS = slot_of(REG_PIVOT_FLAGS, REG_HOST_Y);

  // trace slots
  localparam int SLOT_TRACE_BASE_LO = slot_of(REG_TRACE_BASE_LO, REG_TRACE_BASE_LO);
  localparam int SLOT_TRACE_BASE_HI = slot_of(REG_TRACE_BASE_HI, REG_TRACE_BASE_LO);
  localparam int SLOT_TRACE_SLOTS = slot_of(REG_TRACE_SLOTS, REG_TRACE_BASE_LO);
  localparam int SLOT_TRACE_HEAD = slot_of(REG_TRACE_HEAD, REG_TRACE_BASE_LO);
  localparam int SLOT_TRACE_TAIL = slot_of(REG_TRACE_TAIL, REG_TRACE_BASE_LO);

  localparam logic [DATA_W-1:0] GATE_CTRL_MASK = (ones(
      GATE_CTRL_COUNT_W
  ) << GATE_CTRL_COUNT_LSB) | bit_at(
      GATE_CTRL_REJECT_EN
  ) | bit_at(
      GATE_CTRL_PRED_EN
  ) | (ones(
      GATE_CTRL_MODE_W
  ) << GATE_CTRL_MODE_LSB) | (ones(
      GATE_CTRL_DELAY_W
  ) << GATE_CTRL_DELAY_LSB);
  localparam logic [DATA_W-1:0] FORGET_MASK = (ones(
      16
  ) << FORGET_VALUE_LSB) | bit_at(
      FORGET_ENABLE
  );
  localparam logic [DATA_W-1:0] RATE_CTRL_MASK = (ones(
      RATE_CTRL_HYST_W
  ) << RATE_CTRL_HYST_LSB) | (ones(
      RATE_CTRL_SMOOTH_W
  ) << RATE_CTRL_SMOOTH_LSB);
  localparam logic [DATA_W-1:0] POL_CTRL_MASK = (ones(
      POL_CTRL_AUTO_W
  ) << POL_CTRL_AUTO_LSB) | bit_at(
      POL_CTRL_REARM
  ) | bit_at(
      POL_CTRL_REF_SIGN
  ) | (ones(
      POL_CTRL_K_W
  ) << POL_CTRL_K_LSB);
  localparam logic [DATA_W-1:0] POL_LOCK_MASK = (ones(
      POL_LOCK_LEN_W
  ) << POL_LOCK_LEN_LSB) | (ones(
      POL_LOCK_HOLD_W
  ) << POL_LOCK_HOLD_LSB) | (ones(
      POL_LOCK_RHO2_W
  ) << POL_LOCK_RHO2_LSB);
  localparam logic [DATA_W-1:0] HOST_PUSH_MASK = (ones(
      HOST_PUSH_CONTEXT_W
  ) << HOST_PUSH_CONTEXT_LSB) | bit_at(
      HOST_PUSH_PUSH
  );
  localparam logic [DATA_W-1:0] TAP_MASK = (ones(
      TAP_LAG_W
  ) << TAP_LAG_LSB) | bit_at(
      TAP_SRC_U
  ) | bit_at(
      TAP_NEGATE
  );

  // automatic polarity is built in the total-body variant only
  function automatic logic polarity_of(int variant);
    return variant == VARIANT_TOTAL_BODY;
  endfunction

  // implemented bits of each slot; a slot without bits is unmapped, except that the automatic
  // polarity slots stay mapped with no bits where polarity is not built
  function automatic logic [DATA_W-1:0] frame_mask(int slot, int zones, logic polarity);
    logic [DATA_W-1:0] mask;
    mask = '0;
    if (slot == SLOT_FRAME_LEN) begin
      mask = ones(FRAME_W);
    end else if (slot == SLOT_AXIAL_LO || slot == SLOT_AXIAL_HI) begin
      mask = ones(POS_W);
    end else if (slot == SLOT_ZONE_ENABLE || slot == SLOT_POLARITY) begin
      mask = ones(zones);
    end else if (slot == SLOT_MIN_COUNT || slot == SLOT_RESID_LIMIT) begin
      mask = ones(DATA_W);
    end else if (slot == SLOT_BASELINE) begin
      mask = ones(BASELINE_W);
    end else if (slot == SLOT_SECTIONS) begin
      mask = ones(SECTIONS_W);
    end else if (slot == SLOT_GATE_CTRL) begin
      mask = GATE_CTRL_MASK;
    end else if (slot == SLOT_HYSTERESIS || slot == SLOT_AMP_MIN || slot == SLOT_AMP_MAX ||
                 slot == SLOT_QUIESCENT) begin
      mask = ones(AMP_W);
    end else if (slot == SLOT_WINDOW_LEN) begin
      mask = ones(WINDOW_LEN_W);
    end else if (slot == SLOT_RATE_CTRL) begin
      mask = RATE_CTRL_MASK;
    end else if (slot == SLOT_HIST_SHIFT) begin
      mask = ones(HIST_SHIFT_W);
    end else if (slot == SLOT_TOF_CTRL) begin
      mask = ones(TOF_CTRL_W);
    end else if (slot == SLOT_POL_CTRL) begin
      mask = polarity ? POL_CTRL_MASK : '0;
    end else if (slot == SLOT_POL_LOCK) begin
      mask = polarity ? POL_LOCK_MASK : '0;
    end else if (slot == SLOT_POL_FLOOR) begin
      mask = polarity ? ones(POL_FLOOR_W) : '0;
    end else if (slot >= SLOT_THRESHOLD && slot < SLOT_THRESHOLD + MAX_GATES - 1) begin
      mask = ones(AMP_W);
    end else if (slot >= SLOT_WEIGHT && slot < SLOT_WEIGHT + MAX_ZONES) begin
      mask = ones(WEIGHT_W);
    end else if (slot >= SLOT_ZONE_LO && slot < SLOT_ZONE_LO + ZONE_STRIDE * MAX_ZONES) begin
      mask = ones(POS_W);
    end else if (slot >= SLOT_RATE_EDGE && slot < SLOT_RATE_EDGE + RATE_BINS - 1) begin
      mask = ones(16);
    end
    return mask;
  endfunction

  function automatic logic [DATA_W-1:0] frame_reset(int slot);
    logic [DATA_W-1:0] value;
    value = '0;
    if (slot == SLOT_FRAME_LEN) begin
      value = DATA_W'(1);
    end else if (slot == SLOT_GATE_CTRL) begin
      value = DATA_W'(MIN_GATES) << GATE_CTRL_COUNT_LSB;
    end else if (slot == SLOT_AMP_MIN) begin
      value = DATA_W'(AMP_MIN_RESET);
    end else if (slot == SLOT_AMP_MAX) begin
      value = DATA_W'(AMP_MAX_RESET);
    end
    return value;
  endfunction

  function automatic logic [DATA_W-1:0] model_mask(int slot);
    logic [DATA_W-1:0] mask;
    mask = '0;
    if (slot == SLOT_ORDER) begin
      mask = ones(ORDER_W);
    end else if (slot == SLOT_BLOCK_LEN) begin
      mask = ones(BLOCK_LEN_W);
    end else if (slot == SLOT_FORGET) begin
      mask = FORGET_MASK;
    end else if (slot == SLOT_SIGMA0) begin
      mask = ones(SIGMA0_W);
    end else if (slot == SLOT_HOST_SAMPLE || slot == SLOT_EXT_SOURCE) begin
      mask = ones(MAX_ZONES);
    end else if (slot == SLOT_PIVOT_FLOOR) begin
      mask = ones(DATA_W);
    end else if (slot >= SLOT_TAP && slot < SLOT_TAP + MAX_ORDER) begin
      mask = TAP_MASK;
    end else if (slot >= SLOT_THETA0 && slot < SLOT_THETA0 + MAX_ORDER) begin
      mask = ones(DATA_W);
    end
    return mask;
  endfunction

  function automatic logic [DATA_W-1:0] model_reset(int slot);
    logic [DATA_W-1:0] value;
    value = '0;
    if (slot == SLOT_ORDER) begin
      value = DATA_W'(ORDER_RESET);
    end else if (slot == SLOT_BLOCK_LEN) begin
      value = DATA_W'(BLOCK_LEN_RESET);
    end else if (slot == SLOT_SIGMA0) begin
      value = DATA_W'(SIGMA0_RESET);
    end
    return value;
  endfunction

  // HOST_PUSH keeps its context, bit 31 reads the pending push
  function automatic logic [DATA_W-1:0] host_mask(int slot);
    logic [DATA_W-1:0] mask;
    mask = '0;
    if (slot == SLOT_HOST_Y || slot == SLOT_HOST_U) begin
      mask = ones(SAMPLE_W);
    end else if (slot == SLOT_HOST_PUSH) begin
      mask = HOST_PUSH_MASK;
    end else if (slot == SLOT_PIVOT_FLAGS) begin
      mask = ones(MAX_ZONES);
    end
    return mask;
  endfunction

  function automatic logic [DATA_W-1:0] trace_mask(int slot);
    logic [DATA_W-1:0] mask;
    mask = '0;
    if (slot == SLOT_TRACE_BASE_LO || slot == SLOT_TRACE_BASE_HI) begin
      mask = ones(DATA_W);
    end else if (slot == SLOT_TRACE_SLOTS || slot == SLOT_TRACE_TAIL) begin
      mask = ones(POINTER_W);
    end
    return mask;
  endfunction

  // address decode
  function automatic target_t decode(logic [ADDR_W-1:0] addr);
    target_t target;
    target.space = SPACE_NONE;
    target.index = '0;
    if (addr < REG_CNT_KEEP) begin
      target.space = SPACE_CONTROL;
      target.index = INDEX_W'((addr - REG_ID) >> 2);
    end else if (addr < REG_FRAME_LEN) begin
      target.space = SPACE_COUNTER;
      target.index = INDEX_W'((addr - REG_CNT_KEEP) >> 2);
    end else if (addr < REG_ORDER) begin
      target.space = SPACE_FRAME;
      target.index = INDEX_W'((addr - REG_FRAME_LEN) >> 2);
    end else if (addr < MODEL_END) begin
      target.space = SPACE_MODEL;
      target.index = INDEX_W'((addr - REG_ORDER) >> 2);
    end else if (addr >= REG_HOST_Y && addr < HOST_END) begin
      target.space = SPACE_HOST;
      target.index = INDEX_W'((addr - REG_HOST_Y) >> 2);
    end else if (addr >= REG_TRACE_BASE_LO && addr < TRACE_END) begin
      target.space = SPACE_TRACE;
      target.index = INDEX_W'((addr - REG_TRACE_BASE_LO) >> 2);
    end else if (addr >= WIN_COEF && addr <= WIN_COEF_END) begin
      target.space = SPACE_COEF;
      target.index = INDEX_W'((addr - WIN_COEF) >> 2);
    end else if (addr >= WIN_RING && addr <= WIN_RING_END) begin
      target.space = SPACE_RING;
      target.index = INDEX_W'((addr - WIN_RING) >> 2);
    end else if (addr >= WIN_XTAL && addr <= WIN_XTAL_END) begin
      target.space = SPACE_XTAL;
      target.index = INDEX_W'((addr - WIN_XTAL) >> 2);
    end else if (addr >= WIN_MODEL && addr <= WIN_MODEL_END) begin
      target.space = SPACE_WINDOW;
      target.index = INDEX_W'((addr - WIN_MODEL) >> 2);
    end
    return target;
  endfunction

  function automatic logic frame_mapped(int slot, int zones);
    return frame_mask(slot, zones, 1'b1) != '0;
  endfunction

  function automatic logic counter_mapped(int slot);
    return slot <= SLOT_CNT_POL_DISAGREE || (slot >= SLOT_GATE_EVENTS && slot < COUNTER_SLOTS);
  endfunction

endpackage

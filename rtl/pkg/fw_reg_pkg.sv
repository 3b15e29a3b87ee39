package fw_reg_pkg;

  import fw_pkg::*;

  localparam int ADDR_W = 16;
  localparam int DATA_W = 32;

  localparam logic [DATA_W-1:0] ID_VALUE = 32'h4657_4447;

  // control and status
  localparam logic [ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [ADDR_W-1:0] REG_CONFIG = 16'h0004;
  localparam logic [ADDR_W-1:0] REG_CTRL = 16'h0008;
  localparam logic [ADDR_W-1:0] REG_COMMIT = 16'h000C;
  localparam logic [ADDR_W-1:0] REG_STATUS = 16'h0010;
  localparam logic [ADDR_W-1:0] REG_IRQ_STATUS = 16'h0014;
  localparam logic [ADDR_W-1:0] REG_IRQ_ENABLE = 16'h0018;
  localparam logic [ADDR_W-1:0] REG_TIME_LO = 16'h001C;
  localparam logic [ADDR_W-1:0] REG_TIME_HI = 16'h0020;
  localparam logic [ADDR_W-1:0] REG_FRAME = 16'h0024;
  localparam logic [ADDR_W-1:0] REG_RING_COUNT = 16'h0028;
  localparam logic [ADDR_W-1:0] REG_XTAL_COUNT = 16'h002C;
  localparam logic [ADDR_W-1:0] REG_INLINE_GATE = 16'h0030;
  localparam logic [ADDR_W-1:0] REG_POL_EFFECTIVE = 16'h0034;
  localparam logic [ADDR_W-1:0] REG_POL_DISAGREE = 16'h0038;

  // counters, cleared by any write
  localparam logic [ADDR_W-1:0] REG_CNT_KEEP = 16'h0040;
  localparam logic [ADDR_W-1:0] REG_CNT_TYPE = 16'h0044;
  localparam logic [ADDR_W-1:0] REG_CNT_RANGE = 16'h0048;
  localparam logic [ADDR_W-1:0] REG_CNT_GAP = 16'h004C;
  localparam logic [ADDR_W-1:0] REG_CNT_STALL = 16'h0050;
  localparam logic [ADDR_W-1:0] REG_CNT_FRAMES = 16'h0054;
  localparam logic [ADDR_W-1:0] REG_CNT_MARKERS = 16'h0058;
  localparam logic [ADDR_W-1:0] REG_CNT_LOW_ZONE = 16'h005C;
  localparam logic [ADDR_W-1:0] REG_CNT_REJECT = 16'h0060;
  localparam logic [ADDR_W-1:0] REG_CNT_PIVOT = 16'h0064;
  localparam logic [ADDR_W-1:0] REG_CNT_TRACE_OVF = 16'h0068;
  localparam logic [ADDR_W-1:0] REG_CNT_TRACE_DROP = 16'h006C;
  localparam logic [ADDR_W-1:0] REG_CNT_ABORT = 16'h0070;
  localparam logic [ADDR_W-1:0] REG_CNT_POL_FLIP = 16'h0074;
  localparam logic [ADDR_W-1:0] REG_CNT_POL_DISAGREE = 16'h0078;
  localparam logic [ADDR_W-1:0] REG_GATE_EVENTS = 16'h0080;
  localparam logic [ADDR_W-1:0] REG_GATE_DWELL = 16'h00C0;

  // frame group shadow registers
  localparam logic [ADDR_W-1:0] REG_FRAME_LEN = 16'h0100;
  localparam logic [ADDR_W-1:0] REG_AXIAL_LO = 16'h0104;
  localparam logic [ADDR_W-1:0] REG_AXIAL_HI = 16'h0108;
  localparam logic [ADDR_W-1:0] REG_ZONE_ENABLE = 16'h010C;
  localparam logic [ADDR_W-1:0] REG_MIN_COUNT = 16'h0110;
  localparam logic [ADDR_W-1:0] REG_BASELINE = 16'h0114;
  localparam logic [ADDR_W-1:0] REG_SECTIONS = 16'h0118;
  localparam logic [ADDR_W-1:0] REG_POLARITY = 16'h011C;
  localparam logic [ADDR_W-1:0] REG_GATE_CTRL = 16'h0120;
  localparam logic [ADDR_W-1:0] REG_HYSTERESIS = 16'h0124;
  localparam logic [ADDR_W-1:0] REG_AMP_MIN = 16'h0128;
  localparam logic [ADDR_W-1:0] REG_AMP_MAX = 16'h012C;
  localparam logic [ADDR_W-1:0] REG_WINDOW_LEN = 16'h0130;
  localparam logic [ADDR_W-1:0] REG_QUIESCENT = 16'h0134;
  localparam logic [ADDR_W-1:0] REG_RESID_LIMIT = 16'h0138;
  localparam logic [ADDR_W-1:0] REG_RATE_CTRL = 16'h013C;
  localparam logic [ADDR_W-1:0] REG_THRESHOLD = 16'h0140;
  localparam logic [ADDR_W-1:0] REG_WEIGHT = 16'h0180;
  localparam logic [ADDR_W-1:0] REG_HIST_SHIFT = 16'h01C0;
  localparam logic [ADDR_W-1:0] REG_TOF_CTRL = 16'h01C4;
  localparam logic [ADDR_W-1:0] REG_POL_CTRL = 16'h01C8;
  localparam logic [ADDR_W-1:0] REG_POL_LOCK = 16'h01CC;
  localparam logic [ADDR_W-1:0] REG_POL_FLOOR = 16'h01D0;
  localparam logic [ADDR_W-1:0] REG_ZONE_LO = 16'h0200;
  localparam logic [ADDR_W-1:0] REG_ZONE_HI = 16'h0204;
  localparam logic [ADDR_W-1:0] REG_RATE_EDGE = 16'h0280;

  // model group shadow registers
  localparam logic [ADDR_W-1:0] REG_ORDER = 16'h0300;
  localparam logic [ADDR_W-1:0] REG_BLOCK_LEN = 16'h0304;
  localparam logic [ADDR_W-1:0] REG_FORGET = 16'h0308;
  localparam logic [ADDR_W-1:0] REG_SIGMA0 = 16'h030C;
  localparam logic [ADDR_W-1:0] REG_PIVOT_FLOOR = 16'h0310;
  localparam logic [ADDR_W-1:0] REG_HOST_SAMPLE = 16'h0314;
  localparam logic [ADDR_W-1:0] REG_EXT_SOURCE = 16'h0318;
  localparam logic [ADDR_W-1:0] REG_TAP = 16'h0320;
  localparam logic [ADDR_W-1:0] REG_THETA0 = 16'h0340;

  // host sample port and pivot flags
  localparam logic [ADDR_W-1:0] REG_HOST_Y = 16'h0380;
  localparam logic [ADDR_W-1:0] REG_HOST_U = 16'h0384;
  localparam logic [ADDR_W-1:0] REG_HOST_PUSH = 16'h0388;
  localparam logic [ADDR_W-1:0] REG_PIVOT_FLAGS = 16'h038C;

  // trace writer
  localparam logic [ADDR_W-1:0] REG_TRACE_BASE_LO = 16'h0500;
  localparam logic [ADDR_W-1:0] REG_TRACE_BASE_HI = 16'h0504;
  localparam logic [ADDR_W-1:0] REG_TRACE_SLOTS = 16'h0508;
  localparam logic [ADDR_W-1:0] REG_TRACE_HEAD = 16'h050C;
  localparam logic [ADDR_W-1:0] REG_TRACE_TAIL = 16'h0510;

  // table windows
  localparam logic [ADDR_W-1:0] WIN_COEF = 16'h1000;
  localparam logic [ADDR_W-1:0] WIN_COEF_END = 16'h17FF;
  localparam logic [ADDR_W-1:0] WIN_RING = 16'h2000;
  localparam logic [ADDR_W-1:0] WIN_RING_END = 16'h2FFF;
  localparam logic [ADDR_W-1:0] WIN_XTAL = 16'h3000;
  localparam logic [ADDR_W-1:0] WIN_XTAL_END = 16'h3FFF;
  localparam logic [ADDR_W-1:0] WIN_MODEL = 16'h4000;
  localparam logic [ADDR_W-1:0] WIN_MODEL_END = 16'h5FFF;

  localparam int COEF_WORDS_PER_BIN = 32;
  localparam int COEF_PER_SECTION = 5;
  localparam int COEF_PAD_WORD = 20;
  localparam int COEF_ADDR_W = 9;

  // register fields
  localparam int CONFIG_VARIANT_LSB = 0;
  localparam int CONFIG_VARIANT_W = 4;
  localparam int CONFIG_LANES_LSB = 4;
  localparam int CONFIG_LANES_W = 4;
  localparam int CONFIG_ZONES_LSB = 8;
  localparam int CONFIG_ZONES_W = 8;
  localparam int CONFIG_RINGS_LSB = 16;
  localparam int CONFIG_RINGS_W = 12;
  localparam int CONFIG_REC_VERSION_LSB = 28;
  localparam int CONFIG_REC_VERSION_W = 4;

  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_TRACE_ENABLE = 1;

  localparam int COMMIT_FRAME = 0;
  localparam int COMMIT_MODEL = 1;

  localparam int STATUS_ENABLED = 0;
  localparam int STATUS_SCANNING = 1;
  localparam int STATUS_FRAME_PENDING = 2;
  localparam int STATUS_MODEL_PENDING = 3;

  localparam int IRQ_W = 9;
  localparam int IRQ_FRAME_DONE = 0;
  localparam int IRQ_MALFORMED = 1;
  localparam int IRQ_TAG_GAP = 2;
  localparam int IRQ_STALL = 3;
  localparam int IRQ_COMMIT_DONE = 4;
  localparam int IRQ_PIVOT = 5;
  localparam int IRQ_TRACE_ERROR = 6;
  localparam int IRQ_TRACE_OVERFLOW = 7;
  localparam int IRQ_POLARITY = 8;

  localparam int GATE_CTRL_COUNT_LSB = 0;
  localparam int GATE_CTRL_COUNT_W = 5;
  localparam int GATE_CTRL_REJECT_EN = 8;
  localparam int GATE_CTRL_PRED_EN = 9;
  localparam int GATE_CTRL_MODE_LSB = 12;
  localparam int GATE_CTRL_MODE_W = 2;
  localparam int GATE_CTRL_DELAY_LSB = 16;
  localparam int GATE_CTRL_DELAY_W = 3;

  localparam int TAP_LAG_LSB = 0;
  localparam int TAP_LAG_W = 6;
  localparam int TAP_SRC_U = 8;
  localparam int TAP_NEGATE = 9;

  localparam int FORGET_VALUE_LSB = 0;
  localparam int FORGET_VALUE_W = 16;
  localparam int FORGET_ENABLE = 16;

  localparam int RATE_CTRL_HYST_LSB = 0;
  localparam int RATE_CTRL_HYST_W = 16;
  localparam int RATE_CTRL_SMOOTH_LSB = 16;
  localparam int RATE_CTRL_SMOOTH_W = 4;

  localparam int POL_CTRL_AUTO_LSB = 0;
  localparam int POL_CTRL_AUTO_W = 16;
  localparam int POL_CTRL_REARM = 16;
  localparam int POL_CTRL_REF_SIGN = 17;
  localparam int POL_CTRL_K_LSB = 20;
  localparam int POL_CTRL_K_W = 4;

  localparam int POL_LOCK_LEN_LSB = 0;
  localparam int POL_LOCK_LEN_W = 16;
  localparam int POL_LOCK_HOLD_LSB = 16;
  localparam int POL_LOCK_HOLD_W = 8;
  localparam int POL_LOCK_RHO2_LSB = 24;
  localparam int POL_LOCK_RHO2_W = 8;

  localparam int HOST_PUSH_CONTEXT_LSB = 0;
  localparam int HOST_PUSH_CONTEXT_W = 4;
  localparam int HOST_PUSH_PUSH = 31;

  typedef enum logic [1:0] {
    GATE_MODE_FIXED     = 2'd0,
    GATE_MODE_EQUAL     = 2'd1,
    GATE_MODE_QUIESCENT = 2'd2
  } gate_mode_e;

  // owners of the frame group, each reports when it has taken a commit
  localparam int OWNER_INGRESS = 0;
  localparam int OWNER_GEOM = 1;
  localparam int OWNER_DIV = 2;
  localparam int OWNER_COND = 3;
  localparam int OWNER_GATE = 4;
  localparam int OWNER_PRED = 5;
  localparam int FRAME_OWNERS = 6;

  typedef struct packed {
    logic [FRAME_W-1:0]                        frame_len;
    logic [POS_W-1:0]                          axial_lo;
    logic [POS_W-1:0]                          axial_hi;
    logic [MAX_ZONES-1:0]                      zone_enable;
    logic [MAX_ZONES-1:0][POS_W-1:0]           zone_lo;
    logic [MAX_ZONES-1:0][POS_W-1:0]           zone_hi;
    logic [31:0]                               min_count;
    logic [3:0]                                baseline_shift;
    logic [2:0]                                sections;
    logic                                      coef_swap;
    logic [MAX_ZONES-1:0]                      polarity;
    logic [MAX_ZONES-1:0][WEIGHT_W-1:0]        weight;
    logic [GATE_CTRL_COUNT_W-1:0]              gate_count;
    logic                                      reject_en;
    logic                                      pred_en;
    gate_mode_e                                gate_mode;
    logic [GATE_CTRL_DELAY_W-1:0]              delay_comp;
    logic [AMP_W-1:0]                          hysteresis;
    logic [AMP_W-1:0]                          amp_min;
    logic [AMP_W-1:0]                          amp_max;
    logic [MAX_GATES-2:0][AMP_W-1:0]           threshold;
    logic [10:0]                               window_len;
    logic [15:0]                               quiescent;
    logic [31:0]                               resid_limit;
    logic [RATE_BINS-2:0][15:0]                rate_edge;
    logic [RATE_CTRL_HYST_W-1:0]               rate_hyst;
    logic [RATE_CTRL_SMOOTH_W-1:0]             rate_smooth;
    logic [3:0]                                hist_shift;
    logic [31:0]                               tof_ctrl;
    logic [MAX_ZONES-1:0]                      pol_auto;
    logic                                      pol_rearm;
    logic                                      pol_ref_sign;
    logic [POL_CTRL_K_W-1:0]                   pol_k;
    logic [POL_LOCK_LEN_W-1:0]                 pol_lock_len;
    logic [POL_LOCK_HOLD_W-1:0]                pol_hold;
    logic [POL_LOCK_RHO2_W-1:0]                pol_rho2;
    logic [31:0]                               pol_floor;
  } frame_cfg_t;

  typedef struct packed {
    logic [TAP_LAG_W-1:0] lag;
    logic                 src_u;
    logic                 negate;
  } tap_t;

  typedef struct packed {
    logic [3:0]                  order;
    logic [10:0]                 block_len;
    logic                        forget_en;
    logic [15:0]                 forget;
    logic [SIGMA0_W-1:0]         sigma0;
    logic [31:0]                 pivot_floor;
    logic [MAX_ZONES-1:0]        host_sample;
    logic [MAX_ZONES-1:0]        ext_source;
    tap_t [MAX_ORDER-1:0]        taps;
    logic [MAX_ORDER-1:0][31:0]  theta0;
  } model_cfg_t;

endpackage

package fw_pkg;

  // variants
  localparam int VARIANT_CLINICAL = 0;
  localparam int VARIANT_TOTAL_BODY = 1;

  localparam int MAX_LANES = 2;
  localparam int MAX_ZONES = 16;
  localparam int MAX_GATES = 16;
  localparam int MAX_SECTIONS = 4;
  localparam int MAX_ORDER = 8;
  localparam int RATE_BINS = 16;

  function automatic int lanes_of(int variant);
    return (variant == VARIANT_TOTAL_BODY) ? 2 : 1;
  endfunction

  function automatic int zones_of(int variant);
    return (variant == VARIANT_TOTAL_BODY) ? 16 : 4;
  endfunction

  function automatic int rings_of(int variant);
    return (variant == VARIANT_TOTAL_BODY) ? 1024 : 256;
  endfunction

  function automatic int crystals_of(int variant);
    return (variant == VARIANT_TOTAL_BODY) ? 1024 : 0;
  endfunction

  // input hold: frames in process above which s_axis waits
  localparam int FRAME_LIMIT = 1;

  // list-mode word
  localparam int WORD_W = 64;
  localparam int KEEP_W = WORD_W / 8;
  localparam int RING_W = 10;
  localparam int XTAL_W = 10;
  localparam int TOF_W = 8;
  localparam int GATE_W = 4;
  localparam int TAG_W = 32;
  localparam int TIME_W = 48;
  localparam int FRAME_W = 16;
  localparam int ZONE_W = 4;
  localparam int SUBTYPE_W = 4;

  typedef enum logic [1:0] {
    WORD_EVENT    = 2'b00,
    WORD_TIME     = 2'b01,
    WORD_MARKER   = 2'b10,
    WORD_RESERVED = 2'b11
  } word_type_e;

  typedef struct packed {
    word_type_e              kind;
    logic [RING_W-1:0]       ring_a;
    logic [XTAL_W-1:0]       xtal_a;
    logic [RING_W-1:0]       ring_b;
    logic [XTAL_W-1:0]       xtal_b;
    logic signed [TOF_W-1:0] tof;
    logic                    delayed;
    logic [GATE_W-1:0]       gate;
    logic [8:0]              reserved;
  } event_word_t;

  typedef struct packed {
    word_type_e       kind;
    logic [29:0]      reserved;
    logic [TAG_W-1:0] tag;
  } time_word_t;

  typedef struct packed {
    word_type_e           kind;
    logic [SUBTYPE_W-1:0] subtype;
    logic [57:0]          payload;
  } marker_word_t;

  localparam logic [SUBTYPE_W-1:0] SUBTYPE_GATE = 4'd0;

  // reject reason flags
  localparam int REJECT_W = 4;
  localparam int REJECT_LOW_COUNT = 0;
  localparam int REJECT_IRREGULAR = 1;
  localparam int REJECT_RANGE = 2;
  localparam int REJECT_LEARNING = 3;

  localparam logic [GATE_W-1:0] GATE_REJECT = 4'd15;

  typedef struct packed {
    word_type_e               kind;
    logic [SUBTYPE_W-1:0]     subtype;
    logic [FRAME_W-1:0]       frame;
    logic [GATE_W-1:0]        retro_gate;
    logic [GATE_W-1:0]        inline_gate;
    logic [REJECT_W-1:0]      reject;
    logic signed [15:0]       amplitude;
    logic [13:0]              reserved;
  } gate_marker_t;

  // fixed-point formats
  localparam int COORD_W = 16;
  localparam int POS_W = COORD_W + 1;
  localparam int XY_POS_W = COORD_W + 2;
  localparam int ACC_W = 48;
  localparam int ACC_HALF_W = ACC_W / 2;
  localparam int COD_W = 32;
  localparam int COD_FRAC = 8;
  localparam int SAMPLE_W = 24;
  localparam int AMP_W = 16;
  localparam int AMP_SHIFT = 4;
  localparam int COEF_W = 18;
  localparam int COEF_FRAC = 16;
  localparam int WEIGHT_W = 16;
  localparam int WEIGHT_FRAC = 14;
  localparam int DIV_NUM_W = 64;
  localparam int DIV_DEN_W = 48;
  localparam int DIV_QUO_W = 32;
  localparam int DIV_TAG_W = 16;

  // automatic polarity, per zone: means with 8 fraction bits, second moments, warm-up count;
  // the common shift brings every term of the test within SAMPLE_W bits signed
  localparam int POL_MEAN_W = 32;
  localparam int POL_MEAN_FRAC = 8;
  localparam int POL_MOMENT_W = 48;
  localparam int POL_WARM_W = 16;
  localparam int POL_TERM_W = SAMPLE_W;

  // TOF shift, Newton steps of its reciprocal square root and the latencies they set
  localparam int RSQRT_STEPS = 2;

  function automatic int rsqrt_latency(int steps);
    return 3 + 7 * steps;
  endfunction

  function automatic int shift_latency(int steps);
    return rsqrt_latency(steps) + 11;
  endfunction

  // signal limits, polarity and the weighted zone combination, shared by the measured and the
  // predicted amplitude
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MAX = signed'({1'b0, {(SAMPLE_W - 1) {1'b1}}});
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MIN = signed'({1'b1, {(SAMPLE_W - 1) {1'b0}}});
  localparam logic signed [AMP_W-1:0] AMP_MAX = signed'({1'b0, {(AMP_W - 1) {1'b1}}});
  localparam logic signed [AMP_W-1:0] AMP_MIN = signed'({1'b1, {(AMP_W - 1) {1'b0}}});
  localparam int COMBINE_SUM_W = SAMPLE_W + WEIGHT_W + 4;
  localparam int COMBINE_SCALED_W = COMBINE_SUM_W - WEIGHT_FRAC;

  function automatic logic signed [SAMPLE_W-1:0] polarize(input logic signed [SAMPLE_W-1:0] value,
                                                          input logic flip);
    if (!flip) begin
      return value;
    end
    return (value == SAMPLE_MIN) ? SAMPLE_MAX : -value;
  endfunction

  function automatic logic signed [SAMPLE_W-1:0] sat_combined(
      input logic signed [COMBINE_SCALED_W-1:0] value);
    if (value > COMBINE_SCALED_W'(SAMPLE_MAX)) begin
      return SAMPLE_MAX;
    end else if (value < COMBINE_SCALED_W'(SAMPLE_MIN)) begin
      return SAMPLE_MIN;
    end
    return SAMPLE_W'(value);
  endfunction

  function automatic logic signed [AMP_W-1:0] sat_amplitude(
      input logic signed [SAMPLE_W-AMP_SHIFT-1:0] value);
    if (value > (SAMPLE_W - AMP_SHIFT)'(AMP_MAX)) begin
      return AMP_MAX;
    end else if (value < (SAMPLE_W - AMP_SHIFT)'(AMP_MIN)) begin
      return AMP_MIN;
    end
    return AMP_W'(value);
  endfunction

  // ingress to tag: one beat of the pass-through path
  typedef struct packed {
    logic              valid;
    logic [WORD_W-1:0] word;
    logic              retag;
    logic              dwell;
    logic              close;
  } stream_lane_t;

  // ingress to geom: events and in-band frame control
  typedef enum logic [1:0] {
    LANE_NONE  = 2'd0,
    LANE_EVENT = 2'd1,
    LANE_CLOSE = 2'd2,
    LANE_ABORT = 2'd3
  } lane_kind_e;

  typedef struct packed {
    lane_kind_e              kind;
    logic                    epoch;
    logic [FRAME_W-1:0]      frame;
    logic [RING_W-1:0]       ring_a;
    logic [XTAL_W-1:0]       xtal_a;
    logic [RING_W-1:0]       ring_b;
    logic [XTAL_W-1:0]       xtal_b;
    logic signed [TOF_W-1:0] tof;
    logic                    delayed;
  } ingress_lane_t;

  // geom to codacc
  typedef struct packed {
    lane_kind_e         kind;
    logic               epoch;
    logic [FRAME_W-1:0] frame;
    logic [ZONE_W-1:0]  zone;
    logic                       delayed;
    logic [POS_W-1:0]           pos_z;
    logic signed [XY_POS_W-1:0] pos_x;
    logic signed [XY_POS_W-1:0] pos_y;
  } geom_lane_t;

  // frame path item header, from codacc onwards
  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    logic [ZONE_W-1:0]  zone;
    logic               last;
    logic               epoch;
    logic               abort;
  } item_hdr_t;

  // codacc to div
  typedef struct packed {
    item_hdr_t               hdr;
    logic signed [ACC_W-1:0] sum_z;
    logic signed [ACC_W-1:0] sum_w;
    logic signed [ACC_W-1:0] sum_x;
    logic signed [ACC_W-1:0] sum_y;
  } cod_req_t;

  // div to cond
  typedef struct packed {
    item_hdr_t               hdr;
    logic                    below;
    logic signed [ACC_W-1:0] net;
    logic signed [COD_W-1:0] cod;
  } cod_res_t;

  // sums and transaxial centers of a zone, beside each result for the trace
  typedef struct packed {
    logic signed [ACC_W-1:0] sum_z;
    logic signed [ACC_W-1:0] sum_x;
    logic signed [ACC_W-1:0] sum_y;
    logic signed [COD_W-1:0] cod_x;
    logic signed [COD_W-1:0] cod_y;
  } cod_side_t;

  // solve requester to div
  typedef struct packed {
    logic [DIV_TAG_W-1:0]        tag;
    logic signed [DIV_NUM_W-1:0] num;
    logic signed [DIV_DEN_W-1:0] den;
    logic signed [DIV_DEN_W-1:0] floor;
  } div_req_t;

  typedef struct packed {
    logic [DIV_TAG_W-1:0]        tag;
    logic                        below;
    logic signed [DIV_QUO_W-1:0] quot;
  } div_res_t;

  // cond to gate
  typedef struct packed {
    logic [FRAME_W-1:0]         frame;
    logic                       epoch;
    logic                       abort;
    logic                       low_count;
    logic                       clear_window;
    logic [MAX_ZONES-1:0]       polarity;
    logic                       lock;
    logic [MAX_ZONES-1:0]       disagree;
    logic [ACC_W-1:0]           weight;
    logic signed [SAMPLE_W-1:0] combined;
    logic signed [AMP_W-1:0]    amplitude;
  } frame_sample_t;

  // cond to qrarr, one conditioned sample per zone and frame
  typedef struct packed {
    item_hdr_t                  hdr;
    logic                       valid_sample;
    logic                       restart;
    logic signed [SAMPLE_W-1:0] y;
    logic signed [SAMPLE_W-1:0] u;
  } zone_sample_t;

  // gate to tag
  typedef struct packed {
    logic [FRAME_W-1:0]      frame;
    logic [GATE_W-1:0]       retro_gate;
    logic [GATE_W-1:0]       inline_gate;
    logic [REJECT_W-1:0]     reject;
    logic signed [AMP_W-1:0] amplitude;
  } marker_req_t;

  // counter increments towards the register block
  typedef struct packed {
    logic [1:0] keep_drop;
    logic [1:0] bad_type;
    logic [1:0] bad_range;
    logic [1:0] tag_gap;
    logic       stall;
    logic [1:0] frames;
    logic       abort;
  } ingress_stats_t;

  typedef struct packed {
    logic              valid;
    logic [GATE_W-1:0] gate;
    logic [1:0]        events;
    logic [1:0]        tags;
  } gate_stats_t;

  // breathing model formats
  localparam int CTX_W = ZONE_W;
  localparam int TAP_IDX_W = 3;
  localparam int LAG_W = 6;
  localparam int MAX_HORIZON = 8;
  localparam int PRED_STEP_W = 3;
  localparam int PRED_LANES = 2;
  localparam int QR_SLOTS = 4;
  localparam int QR_SLOT_W = 2;
  localparam int ARRAY_W = 40;
  localparam int ARRAY_FRAC = 8;
  localparam int THETA_W = 32;
  localparam int THETA_FRAC = 24;
  localparam int SIGMA0_W = 24;
  localparam int FORGET_FRAC = 16;
  localparam int CORDIC_ITER = 24;
  localparam int CORDIC_GUARD = 6;
  localparam int CORDIC_W = ARRAY_W + 2 + CORDIC_GUARD;
  localparam int CORDIC_KINV_W = 24;
  localparam logic [CORDIC_KINV_W-1:0] CORDIC_KINV = 24'd10188014;
  localparam int CORDIC_COMP_SHIFT = CORDIC_KINV_W + CORDIC_GUARD;

  // round(2^24 / K) of a CORDIC of the given iteration count, CORDIC_KINV at CORDIC_ITER
  function automatic logic [CORDIC_KINV_W-1:0] cordic_kinv(int iterations);
    real gain;
    real step;
    gain = 1.0;
    step = 1.0;
    for (int k = 0; k < iterations; k++) begin
      gain = gain * $sqrt(1.0 + step);
      step = step / 4.0;
    end
    return CORDIC_KINV_W'($rtoi(real'(1 << CORDIC_KINV_W) / gain + 0.5));
  endfunction
  localparam int RB_WORDS = MAX_ORDER * (MAX_ORDER + 3) / 2;
  localparam int BLOCK_CNT_W = 11;
  localparam int RESID_W = SAMPLE_W + 1;
  localparam int PERIOD_W = 16;
  localparam int RATE_BIN_W = 4;
  localparam int MODEL_OFFSET_W = 9;
  localparam int MODEL_ADDR_W = CTX_W + MODEL_OFFSET_W;

  // histogram gating
  localparam int HIST_BINS = 256;
  localparam int HIST_BIN_W = 8;
  localparam int HIST_NODE_W = 58;
  localparam int WINDOW_MAX = 1024;

  // motion trace
  localparam int TRACE_DATA_W = 64;
  localparam int TRACE_ADDR_W = 64;

  // solve pair, fw_qrarr to fw_pred
  typedef struct packed {
    logic [CTX_W-1:0]           ctx;
    logic [TAP_IDX_W-1:0]       index;
    logic                       last;
    logic signed [ARRAY_W-1:0]  rhs;
    logic signed [ARRAY_W-1:0]  pivot;
    logic [31:0]                floor;
  } solve_pair_t;

  // theta returned to fw_qrarr at a block end, kept or replaced
  typedef struct packed {
    logic [CTX_W-1:0]                           ctx;
    logic                                       kept;
    logic [MAX_ORDER-1:0][THETA_W-1:0]          theta;
  } theta_ret_t;

  // prediction operand written by the tap unit, one tap of one step, on the lane of the step's
  // lowest bit
  typedef struct packed {
    logic                       half;
    logic [CTX_W-1:0]           ctx;
    logic [TAP_IDX_W-1:0]       tap;
    logic [PRED_STEP_W-1:0]     step;
    logic                       use_pred;
    logic [PRED_STEP_W-1:0]     src_step;
    logic                       negate;
    logic signed [SAMPLE_W:0]   value;
  } pred_operand_t;

  // fw_qrarr to fw_pred, every context has taken the samples of one frame, and its operands are
  // in one half of the operand banks
  typedef struct packed {
    logic                       half;
    logic [QR_SLOT_W-1:0]       slot;
    logic [FRAME_W-1:0]         frame;
    logic                       abort;
    logic [MAX_ZONES-1:0]       fresh;
  } model_frame_t;

  // QR array jobs, each one vectoring and up to MAX_ORDER rotations of one context
  typedef enum logic [2:0] {
    QR_UPDATE = 3'd0,
    QR_LOAD   = 3'd1,
    QR_SOLVE  = 3'd2,
    QR_PLACE  = 3'd3,
    QR_RESET  = 3'd4
  } qr_job_e;

  localparam int QR_LEVEL_W = 4;
  localparam int QR_Q_W = 3;

  // one operation of the QR scheduler, q = 0 is the b column
  typedef struct packed {
    logic                  valid;
    logic [CTX_W-1:0]      ctx;
    qr_job_e               kind;
    logic [QR_LEVEL_W-1:0] level;
    logic [QR_LEVEL_W-1:0] span;
    logic [QR_LEVEL_W-1:0] order;
    logic [QR_Q_W-1:0]     q;
    logic                  last;
    logic                  slot;
  } qr_op_t;

  // fw_pred takes the solve pair at the head of the array's FIFO within this many cycles,
  // because its one request waits at most for the oldest solve credit to come back from the
  // divider
  localparam int QR_PAIR_TAKE = 40;

  // cycles from the moment a job may issue until it has left the pipelines, with model window
  // reads at any rate
  function automatic int qr_job_bound(int contexts, int order_max, int latency);
    return (contexts + 2) * ((order_max + 1) / 2 + 2) + latency + 2;
  endfunction

  // cycles a place may wait for a pair slot on top of the job bound; the places of the other
  // contexts queued ahead of it each take one slot, and with every slot held one is freed within
  // a job bound and the consumer's take time
  function automatic int qr_pair_wait(int contexts, int order_max, int latency, int take);
    return contexts * (qr_job_bound(contexts, order_max, latency) + take);
  endfunction

  // cycles a context may spend in the scheduler for one sample, its solve and its reset,
  // with the theta round trip and the pair slot waits excluded; the successor of a job
  // becomes ready in the cycle after its retirement
  function automatic int qr_bound(int order, int contexts, int order_max, int latency);
    int jobs;
    jobs = order + order * (order + 1) / 2 + order + order;
    return jobs * (qr_job_bound(contexts, order_max, latency) + 1);
  endfunction

  // fw_pred to fw_gate, the frame sample with its prediction
  typedef struct packed {
    logic                       irregular;
    logic signed [SAMPLE_W-1:0] pred_combined;
    logic signed [AMP_W-1:0]    pred_amplitude;
    logic signed [RESID_W-1:0]  residual;
    logic [PERIOD_W-1:0]        period;
    logic [RATE_BIN_W-1:0]      rate_bin;
  } pred_fields_t;

  // fw_gate to fw_trace, one per frame with a marker
  typedef struct packed {
    logic [FRAME_W-1:0]         frame;
    logic [FRAME_W-1:0]         stamp;
    logic [GATE_W-1:0]          retro_gate;
    logic [GATE_W-1:0]          inline_gate;
    logic [REJECT_W-1:0]        reject;
    logic signed [SAMPLE_W-1:0] combined;
    logic signed [AMP_W-1:0]    amplitude;
    pred_fields_t               pred;
    logic [MAX_ZONES-1:0]       zone_enable;
    logic [MAX_ZONES-1:0]       polarity;
    logic [MAX_ZONES-1:0]       disagree;
  } frame_result_t;

  // fw_ingress to fw_trace, extended time of each closing tag
  typedef struct packed {
    logic [FRAME_W-1:0]         frame;
    logic [TIME_W-1:0]          time_ext;
  } frame_close_t;

endpackage

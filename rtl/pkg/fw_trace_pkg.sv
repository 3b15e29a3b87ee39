package fw_trace_pkg;

  import fw_pkg::*;

  // record layout
  localparam int HDR_WORDS = 4;
  localparam int HDR_WORD_W = 2;

  function automatic int zone_words_of(int variant);
    return (variant == VARIANT_TOTAL_BODY) ? 6 : 3;
  endfunction

  function automatic int record_words_of(int variant);
    return HDR_WORDS + zones_of(variant) * zone_words_of(variant);
  endfunction

  // polarity bits in the last zone word, total-body only
  localparam int REC_POLARITY_BIT = 32;
  localparam int REC_DISAGREE_BIT = 33;

  // record layout version, 1 where the last zone word carries the polarity bits
  function automatic int record_version_of(int variant);
    return (variant == VARIANT_TOTAL_BODY) ? 1 : 0;
  endfunction

  // slot size in bytes as a power of two: 128 and 1,024
  function automatic int slot_shift_of(int variant);
    return (variant == VARIANT_TOTAL_BODY) ? 10 : 7;
  endfunction

  // stored bits of one zone: sums, then centers
  function automatic int zone_bits_of(int variant);
    return (variant == VARIANT_TOTAL_BODY) ? 4 * ACC_W + 3 * COD_W : 2 * ACC_W + COD_W;
  endfunction

  // record buffer: slots shared by frames being staged and records being written
  localparam int BUF_SLOTS = 16;
  localparam int BUF_SLOT_W = $clog2(BUF_SLOTS);
  localparam int HELD_MAX = 8;
  localparam int HELD_W = $clog2(HELD_MAX + 1);

  // one entry per frame in process, rounded up to a power of two for the pointer wrap
  localparam int CLOSE_DEPTH = 4;
  localparam int STAGED_DEPTH = 4;

  // write master
  localparam int OUTSTANDING_MAX = 4;
  localparam int OUTSTANDING_W = $clog2(OUTSTANDING_MAX + 1);
  localparam int RING_PTR_W = 16;
  localparam int WFIFO_DEPTH = 4;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  // one beat read from the record buffer
  typedef struct packed {
    logic [BUF_SLOT_W-1:0] slot;
    logic                  header;
    logic [ZONE_W-1:0]     zone;
    logic [2:0]            word;
  } rec_read_t;

endpackage

module fw_trace_rec
  import fw_pkg::*;
  import fw_trace_pkg::*;
#(
    parameter  int VARIANT = VARIANT_CLINICAL,
    localparam int LANES   = lanes_of(VARIANT),
    localparam int ZONES   = zones_of(VARIANT)
) (
    input logic i_clk,
    input logic i_rst_n,

    // frame closes from ingress, lane 0 first
    input logic         [LANES-1:0] i_close_valid,
    input frame_close_t [LANES-1:0] i_close,

    // results taken by conditioning
    input logic      i_cod_valid,
    input cod_res_t  i_cod_res,
    input cod_side_t i_cod_side,

    // frame results, one per marker
    input logic          i_result_valid,
    input frame_result_t i_result,

    input logic i_trace_enable,

    // records waiting to be issued
    output logic                  o_rec_valid,
    output logic [BUF_SLOT_W-1:0] o_rec_slot,
    input  logic                  i_rec_pop,

    // slots handed back by the write master
    input logic                  i_release_head_valid,
    input logic [BUF_SLOT_W-1:0] i_release_head_slot,
    input logic                  i_release_sent_valid,
    input logic [BUF_SLOT_W-1:0] i_release_sent_slot,

    // record beats, data one cycle after the request
    input  logic                         i_rd_valid,
    input  rec_read_t                    i_rd,
    output logic      [TRACE_DATA_W-1:0] o_rd_data,

    output logic o_overflow,
    output logic o_busy
);

  localparam int ZONE_BITS = zone_bits_of(VARIANT);
  localparam int ZONE_ADDR_W = BUF_SLOT_W + $clog2(ZONES);
  localparam int CLOSE_PTR_W = $clog2(CLOSE_DEPTH);
  localparam int CLOSE_CNT_W = $clog2(CLOSE_DEPTH + 1);
  localparam logic [ZONE_W-1:0] LAST_ZONE = ZONE_W'(ZONES - 1);
  localparam int FRAMES_MAX = FRAME_LIMIT + LANES;

  typedef struct packed {
    logic                  lost;
    logic [BUF_SLOT_W-1:0] slot;
    logic [ZONES-1:0]      below;
  } staged_t;

  localparam int STAGED_W = $bits(staged_t);

  typedef logic [HDR_WORDS-1:0][TRACE_DATA_W-1:0] header_t;

  localparam int HEADER_W = $bits(header_t);

  // registered inputs
  logic                                       cod_valid_r;
  cod_res_t                                   cod_res_r;
  // the clinical record carries sum_z only
  /* verilator lint_off UNUSEDSIGNAL */
  cod_side_t                                  cod_side_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       result_valid_r;
  // the clinical record carries no polarity bits
  /* verilator lint_off UNUSEDSIGNAL */
  frame_result_t                              result_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // slot pool
  logic          [             BUF_SLOTS-1:0] free_r;
  logic          [             BUF_SLOTS-1:0] free_nxt;
  logic                                       free_any;
  logic          [            BUF_SLOT_W-1:0] free_first;
  logic          [                HELD_W-1:0] held_r;
  logic          [                HELD_W-1:0] held_nxt;

  // staging
  logic                                       stage_active_r;
  logic                                       stage_lost_r;
  logic          [            BUF_SLOT_W-1:0] stage_slot_r;
  logic          [                 ZONES-1:0] stage_below_r;
  logic          [                ZONE_W-1:0] stage_zone_r;
  logic                                       item_zone;
  logic                                       item_abort;
  logic                                       item_lost;
  logic          [            BUF_SLOT_W-1:0] item_slot;
  logic                                       alloc;
  logic                                       abort_release;
  logic                                       zone_wr;
  logic          [           ZONE_ADDR_W-1:0] zone_wr_addr;
  logic          [             ZONE_BITS-1:0] zone_wr_data;
  staged_t                                    staged_in;
  staged_t                                    staged_out;
  logic                                       staged_push;
  logic                                       staged_valid;
  logic                                       staged_ready;
  logic          [$clog2(STAGED_DEPTH+1)-1:0] staged_count;

  // close queue
  frame_close_t  [           CLOSE_DEPTH-1:0] close_q_r;
  logic          [           CLOSE_PTR_W-1:0] close_wr_r;
  logic          [           CLOSE_PTR_W-1:0] close_rd_r;
  logic          [           CLOSE_CNT_W-1:0] close_count_r;
  logic          [                 LANES-1:0] close_push;
  logic          [           CLOSE_CNT_W-1:0] close_push_count;
  logic                                       close_pop;
  frame_close_t                               close_head;

  // result decision
  logic                                       take;
  logic                                       drop_overflow;
  logic                                       result_release;
  header_t                                    header;

  // record queue
  logic                                       rec_ready;
  logic          [    $clog2(HELD_MAX+1)-1:0] rec_count;

  // read side
  logic                                       rd_header_r;
  logic          [                       2:0] rd_word_r;
  logic          [              HEADER_W-1:0] rd_header_bits;
  header_t                                    rd_header;
  logic          [             ZONE_BITS-1:0] rd_zone;
  logic          [          TRACE_DATA_W-1:0] rd_zone_word;

  // input registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cod_valid_r    <= 1'b0;
      result_valid_r <= 1'b0;
    end else begin
      cod_valid_r    <= i_cod_valid;
      result_valid_r <= i_result_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cod_valid) begin
      cod_res_r  <= i_cod_res;
      cod_side_r <= i_cod_side;
    end
    if (i_result_valid) begin
      result_r <= i_result;
    end
  end

  // lowest free slot
  always_comb begin
    free_any   = |free_r;
    free_first = '0;
    for (int i = BUF_SLOTS - 1; i >= 0; i--) begin
      if (free_r[i]) begin
        free_first = BUF_SLOT_W'(i);
      end
    end
  end

  // staging of zone results
  assign item_abort = cod_valid_r && cod_res_r.hdr.abort;
  assign item_zone = cod_valid_r && !cod_res_r.hdr.abort;
  assign alloc = item_zone && !stage_active_r && free_any;
  assign item_lost = stage_active_r ? stage_lost_r : !free_any;
  assign item_slot = stage_active_r ? stage_slot_r : free_first;
  assign abort_release = item_abort && stage_active_r && !stage_lost_r;

  assign zone_wr = item_zone && !item_lost;
  assign zone_wr_addr = {item_slot, cod_res_r.hdr.zone[$clog2(ZONES)-1:0]};

  if (VARIANT == VARIANT_TOTAL_BODY) begin : g_zone_total_body
    assign zone_wr_data = {
      cod_res_r.below ? COD_W'(0) : cod_side_r.cod_y,
      cod_res_r.below ? COD_W'(0) : cod_side_r.cod_x,
      cod_res_r.below ? COD_W'(0) : cod_res_r.cod,
      cod_side_r.sum_y,
      cod_side_r.sum_x,
      cod_side_r.sum_z,
      cod_res_r.net
    };
  end else begin : g_zone_clinical
    assign zone_wr_data = {
      cod_res_r.below ? COD_W'(0) : cod_res_r.cod, cod_side_r.sum_z, cod_res_r.net
    };
  end

  always_comb begin
    staged_in                                              = '0;
    staged_in.lost                                         = item_lost;
    staged_in.slot                                         = item_slot;
    staged_in.below                                        = stage_active_r ? stage_below_r : '0;
    staged_in.below[cod_res_r.hdr.zone[$clog2(ZONES)-1:0]] = cod_res_r.below;
  end

  assign staged_push = item_zone && cod_res_r.hdr.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_active_r <= 1'b0;
    end else if (item_abort || staged_push) begin
      stage_active_r <= 1'b0;
    end else if (item_zone) begin
      stage_active_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (item_zone) begin
      stage_lost_r  <= item_lost;
      stage_slot_r  <= item_slot;
      stage_below_r <= staged_in.below;
      stage_zone_r  <= cod_res_r.hdr.zone;
    end
  end

  fw_ram_1r1w #(
      .WIDTH(ZONE_BITS),
      .DEPTH(BUF_SLOTS * ZONES)
  ) u_zone_ram (
      .i_clk    (i_clk),
      .i_wr_en  (zone_wr),
      .i_wr_addr(zone_wr_addr),
      .i_wr_data(zone_wr_data),
      .i_rd_en  (i_rd_valid && !i_rd.header),
      .i_rd_addr({i_rd.slot, i_rd.zone[$clog2(ZONES)-1:0]}),
      .o_rd_data(rd_zone)
  );

  fw_fifo #(
      .WIDTH(STAGED_W),
      .DEPTH(STAGED_DEPTH)
  ) u_staged (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(staged_push),
      .i_data (staged_in),
      .o_ready(staged_ready),
      .o_valid(staged_valid),
      .o_data (staged_out),
      .i_ready(result_valid_r),
      .o_count(staged_count)
  );

  // close queue, up to LANES pushes per cycle
  always_comb begin
    close_push = i_close_valid;
    close_push_count = '0;
    for (int i = 0; i < LANES; i++) begin
      close_push_count = close_push_count + CLOSE_CNT_W'(close_push[i]);
    end
  end

  assign close_pop  = result_valid_r && (close_count_r != '0);
  assign close_head = close_q_r[close_rd_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_wr_r    <= '0;
      close_rd_r    <= '0;
      close_count_r <= '0;
    end else begin
      close_wr_r    <= close_wr_r + CLOSE_PTR_W'(close_push_count);
      close_rd_r    <= close_rd_r + CLOSE_PTR_W'(close_pop);
      close_count_r <= close_count_r + close_push_count - CLOSE_CNT_W'(close_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (close_push[0]) begin
      close_q_r[close_wr_r] <= i_close[0];
    end
    for (int i = 1; i < LANES; i++) begin
      if (close_push[i]) begin
        close_q_r[close_wr_r+CLOSE_PTR_W'(close_push[0])] <= i_close[i];
      end
    end
  end

  // header words of the record
  always_comb begin
    header = '0;
    header[0][15:0] = result_r.frame;
    header[0][31:16] = result_r.stamp;
    header[0][35:32] = result_r.retro_gate;
    header[0][39:36] = result_r.inline_gate;
    header[0][43:40] = result_r.reject;
    header[0][47:44] = result_r.pred.rate_bin;
    header[0][63:48] = result_r.pred.period;
    header[1][47:0] = close_head.time_ext;
    header[1][63:48] = result_r.amplitude;
    header[2][23:0] = result_r.combined;
    header[2][47:24] = result_r.pred.pred_combined;
    header[2][63:48] = result_r.pred.pred_amplitude;
    header[3][24:0] = result_r.pred.residual;
    header[3][32+:ZONES] = staged_out.below;
    header[3][63:48] = result_r.zone_enable;
  end

  // take, drop whole, or leave the frame out
  assign take = result_valid_r && i_trace_enable && !staged_out.lost && held_r != HELD_W'(HELD_MAX);
  assign drop_overflow = result_valid_r && i_trace_enable && !take;
  assign result_release = result_valid_r && !take && !staged_out.lost;

  fw_ram_1r1w #(
      .WIDTH(HEADER_W),
      .DEPTH(BUF_SLOTS)
  ) u_header_ram (
      .i_clk    (i_clk),
      .i_wr_en  (take),
      .i_wr_addr(staged_out.slot),
      .i_wr_data(HEADER_W'(header)),
      .i_rd_en  (i_rd_valid && i_rd.header),
      .i_rd_addr(i_rd.slot),
      .o_rd_data(rd_header_bits)
  );

  assign rd_header = header_t'(rd_header_bits);

  fw_fifo #(
      .WIDTH(BUF_SLOT_W),
      .DEPTH(HELD_MAX)
  ) u_records (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(take),
      .i_data (staged_out.slot),
      .o_ready(rec_ready),
      .o_valid(o_rec_valid),
      .o_data (o_rec_slot),
      .i_ready(i_rec_pop),
      .o_count(rec_count)
  );

  // slot pool and held records
  always_comb begin
    free_nxt = free_r;
    if (alloc) begin
      free_nxt[free_first] = 1'b0;
    end
    if (abort_release) begin
      free_nxt[stage_slot_r] = 1'b1;
    end
    if (result_release) begin
      free_nxt[staged_out.slot] = 1'b1;
    end
    if (i_release_head_valid) begin
      free_nxt[i_release_head_slot] = 1'b1;
    end
    if (i_release_sent_valid) begin
      free_nxt[i_release_sent_slot] = 1'b1;
    end
  end

  assign held_nxt = held_r + HELD_W'(take) - HELD_W'(i_release_head_valid) -
      HELD_W'(i_release_sent_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '1;
      held_r <= '0;
    end else begin
      free_r <= free_nxt;
      held_r <= held_nxt;
    end
  end

  // record beats
  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      rd_header_r <= i_rd.header;
      rd_word_r   <= i_rd.word;
    end
  end

  if (VARIANT == VARIANT_TOTAL_BODY) begin : g_word_total_body
    logic [$clog2(ZONES)-1:0] rd_zone_r;
    logic [      2*ZONES-1:0] polarity_rd_data;
    logic [        ZONES-1:0] rd_polarity;
    logic [        ZONES-1:0] rd_disagree;

    // polarity and disagreement vectors of each slot, read beside its zone words
    fw_ram_1r1w #(
        .WIDTH(2 * ZONES),
        .DEPTH(BUF_SLOTS)
    ) u_polarity_ram (
        .i_clk    (i_clk),
        .i_wr_en  (take),
        .i_wr_addr(staged_out.slot),
        .i_wr_data({result_r.disagree[ZONES-1:0], result_r.polarity[ZONES-1:0]}),
        .i_rd_en  (i_rd_valid && !i_rd.header),
        .i_rd_addr(i_rd.slot),
        .o_rd_data(polarity_rd_data)
    );

    assign rd_polarity = polarity_rd_data[ZONES-1:0];
    assign rd_disagree = polarity_rd_data[2*ZONES-1:ZONES];

    always_ff @(posedge i_clk) begin
      if (i_rd_valid) begin
        rd_zone_r <= i_rd.zone[$clog2(ZONES)-1:0];
      end
    end

    always_comb begin
      rd_zone_word = '0;
      case (rd_word_r)
        3'd0: rd_zone_word[ACC_W-1:0] = rd_zone[0*ACC_W+:ACC_W];
        3'd1: rd_zone_word[ACC_W-1:0] = rd_zone[1*ACC_W+:ACC_W];
        3'd2: rd_zone_word[ACC_W-1:0] = rd_zone[2*ACC_W+:ACC_W];
        3'd3: rd_zone_word[ACC_W-1:0] = rd_zone[3*ACC_W+:ACC_W];
        3'd4: rd_zone_word = rd_zone[4*ACC_W+:2*COD_W];
        default: begin
          rd_zone_word[COD_W-1:0] = rd_zone[4*ACC_W+2*COD_W+:COD_W];
          rd_zone_word[REC_POLARITY_BIT] = rd_polarity[rd_zone_r];
          rd_zone_word[REC_DISAGREE_BIT] = rd_disagree[rd_zone_r];
        end
      endcase
    end
  end else begin : g_word_clinical
    always_comb begin
      rd_zone_word = '0;
      case (rd_word_r)
        3'd0: rd_zone_word[ACC_W-1:0] = rd_zone[0+:ACC_W];
        3'd1: rd_zone_word[ACC_W-1:0] = rd_zone[ACC_W+:ACC_W];
        default: rd_zone_word[COD_W-1:0] = rd_zone[2*ACC_W+:COD_W];
      endcase
    end
  end

  assign o_rd_data = rd_header_r ? rd_header[rd_word_r[HDR_WORD_W-1:0]] : rd_zone_word;
  assign o_overflow = drop_overflow;
  assign o_busy = result_valid_r;

`ifndef SYNTHESIS
  // the input hold keeps both queues and the slot pool from running out
  initial begin
    assert (CLOSE_DEPTH >= FRAMES_MAX && STAGED_DEPTH >= FRAMES_MAX &&
        FRAMES_MAX + HELD_MAX <= BUF_SLOTS)
    else $fatal(1, "trace queues smaller than the frames in process");
    assert ((CLOSE_DEPTH & (CLOSE_DEPTH - 1)) == 0)
    else $fatal(1, "close queue depth not a power of two");
  end

  // every marker finds its close and its staged zones
  a_close_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_valid_r |-> close_count_r != '0);
  a_staged_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_valid_r |-> staged_valid);
  a_close_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    result_valid_r && close_count_r != '0 |-> close_head.frame == result_r.frame);

  // zones of a frame come after its close
  a_staged_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    CLOSE_CNT_W'(staged_count) <= close_count_r);

  // queues and slots hold no more than the frames in process
  a_close_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    close_count_r + close_push_count - CLOSE_CNT_W'(close_pop) <= CLOSE_CNT_W'(FRAMES_MAX));
  a_staged_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) staged_push |-> staged_ready);
  a_staged_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(staged_count) + int'(stage_active_r) <= FRAMES_MAX);
  a_slot_for_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc || !item_zone || stage_active_r);
  a_slots_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $countones(~free_r) <= FRAMES_MAX + int'(held_r));
  a_records_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> rec_ready);

  // zones of a frame arrive in order
  a_zone_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    item_zone |-> cod_res_r.hdr.zone == (stage_active_r ? stage_zone_r + 1'b1 : '0));
  a_last_zone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    item_zone |-> cod_res_r.hdr.last == (cod_res_r.hdr.zone == LAST_ZONE));
  a_abort_between_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) item_abort |-> !stage_active_r);

  // a slot is never handed back twice or while free
  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release_head_valid |-> !free_r[i_release_head_slot]);
  a_release_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release_sent_valid |-> !free_r[i_release_sent_slot]);
  a_release_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release_head_valid && i_release_sent_valid |-> i_release_head_slot != i_release_sent_slot);
  a_records_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) HELD_W'(rec_count) <= held_r);
  a_held_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r <= HELD_W'(HELD_MAX));
  a_held_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    held_r + HELD_W'(take) >= HELD_W'(i_release_head_valid) + HELD_W'(i_release_sent_valid));
`endif

endmodule

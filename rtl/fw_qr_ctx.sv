module fw_qr_ctx
  import fw_pkg::*;
  import fw_reg_pkg::*;
#(
    parameter  int VARIANT           = VARIANT_CLINICAL,
    parameter  int CONTEXTS          = zones_of(VARIANT),
    parameter  int CORDIC_ITERATIONS = CORDIC_ITER,
    localparam int CTX_IDX_W         = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // operations of this cycle
    input qr_op_t i_vec_op,
    input qr_op_t i_rot_a_op,
    input qr_op_t i_rot_b_op,

    // configuration of each context and the theta of the block reset in flight
    /* verilator lint_off UNUSEDSIGNAL */
    input model_cfg_t                                 i_active_cfg,
    input model_cfg_t                                 i_pend_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [ CONTEXTS-1:0]                 i_took,
    input logic       [ CONTEXTS-1:0]                 i_full,
    input logic       [MAX_ORDER-1:0][   THETA_W-1:0] i_hold_theta,
    input logic       [ CONTEXTS-1:0][QR_LEVEL_W-1:0] i_ctx_order,

    // update rows from the taps
    input logic                         i_row_valid,
    input logic        [ CTX_IDX_W-1:0] i_row_ctx,
    input logic        [QR_LEVEL_W-1:0] i_row_index,
    input logic signed [   ARRAY_W-1:0] i_row_value,

    // model window read of one [R | b] element, data two cycles later
    input  logic                              i_rd_go,
    input  logic [CTX_IDX_W-1:0]              i_rd_ctx,
    input  logic [          1:0]              i_rd_pipe,
    input  logic [          4:0]              i_rd_addr,
    output logic [          2:0][ARRAY_W-1:0] o_rd_data,

    // last operation of a job, solve pairs
    output logic                        o_ret_valid,
    output logic        [CTX_IDX_W-1:0] o_ret_ctx,
    output logic                        o_pair_push,
    output solve_pair_t                 o_pair
);

  // parameter bounds
  if (CONTEXTS < 2 || CONTEXTS > zones_of(VARIANT)) begin : g_contexts_check
    $error("fw_qr_ctx: CONTEXTS must be 2 to %0d, not %0d", zones_of(VARIANT), CONTEXTS);
  end

  localparam int DIAG_DEPTH = CONTEXTS * MAX_ORDER;
  localparam int OFF_DEPTH = CONTEXTS * MAX_ORDER * 4;
  localparam int DIAG_AW = $clog2(DIAG_DEPTH);
  localparam int OFF_AW = $clog2(OFF_DEPTH);
  localparam int ROW_WORDS = MAX_ORDER + 1;
  localparam int RETIRE_LEAD = 2;

  // pipeline side data, written back when the operation leaves
  typedef struct packed {
    logic [CTX_IDX_W-1:0]  ctx;
    logic                  ram_we;
    logic                  scratch;
    logic [4:0]            addr;
    logic                  row_we;
    logic [QR_LEVEL_W-1:0] row_index;
    logic                  row_from_value;
    logic                  fill;
    logic                  last;
  } meta_t;

  typedef enum logic [1:0] {
    SRC_RAM,
    SRC_ROW,
    SRC_CONST
  } src_e;

  // operand plan of one operation, between the RAM read and the pipeline
  typedef struct packed {
    logic                      valid;
    meta_t                     meta;
    logic                      pass;
    logic                      scale;
    logic                      wide;
    logic                      zero;
    src_e                      src;
    logic signed [ARRAY_W-1:0] constant;
    logic [SIGMA0_W-1:0]       factor;
    logic                      slot;
    logic                      pivot;
    logic                      emit;
  } plan_t;

  // row buffer, one update or solve row per context
  // packed, so synthesis keeps it in flops rather than inferring a memory
  logic        [  CONTEXTS-1:0][ROW_WORDS-1:0][  ARRAY_W-1:0] row_r;

  // operation stages
  qr_op_t                                                     op_r        [3];
  plan_t                                                      plan        [3];
  plan_t                                                      plan_r      [3];
  logic signed [   ARRAY_W-1:0]                               x_r         [3];
  logic signed [   ARRAY_W-1:0]                               stored      [3];
  logic signed [   ARRAY_W-1:0]                               value       [3];
  logic        [           3:0]                               x_index     [3];
  logic                                                       rd_scratch  [3];
  logic                                                       rd_en       [3];

  // banks
  logic        [   ARRAY_W-1:0]                               rb_rd_data  [3];
  logic        [   ARRAY_W-1:0]                               sc_rd_data  [3];
  logic                                                       rb_we       [3];
  logic                                                       sc_we       [3];
  logic        [    OFF_AW-1:0]                               wr_addr     [3];
  logic        [    OFF_AW-1:0]                               rd_addr     [3];
  logic signed [   ARRAY_W-1:0]                               wr_data     [3];
  logic        [    OFF_AW-1:0]                               bank_rd_addr[3];
  logic                                                       bank_rd_rb  [3];

  // pipelines
  // only the vectoring pipeline sends direction decisions
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [           2:0][CORDIC_ITERATIONS:0]          dir_write;
  logic        [           2:0][CORDIC_ITERATIONS:0][0:0]     dir_slot;
  logic        [           2:0][CORDIC_ITERATIONS:0]          dir_up;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                       out_valid   [3];
  meta_t                                                      out_meta    [3];
  logic signed [   ARRAY_W-1:0]                               out_value   [3];
  logic signed [   ARRAY_W-1:0]                               out_x       [3];
  logic                                                       retire_valid[3];
  meta_t                                                      retire_meta [3];

  // rows whose off-diagonal R elements read as zero, from a reset until the next update fills
  // them, so a reset row writes only R_ii and b_i
  logic        [  CONTEXTS-1:0][MAX_ORDER-1:0]                blank_r;
  logic        [           2:0]                               rd_blank_r;

  logic signed [   ARRAY_W-1:0]                               pivot_r;
  logic        [QR_LEVEL_W-1:0]                               place_span;

  function automatic model_cfg_t cfg_of(input logic took);
    return took ? i_pend_cfg : i_active_cfg;
  endfunction

  // row buffer writes from the taps and from the pipelines
  always_ff @(posedge i_clk) begin
    if (i_row_valid) begin
      row_r[i_row_ctx][i_row_index] <= i_row_value;
    end
    for (int p = 0; p < 3; p++) begin
      if (out_valid[p] && out_meta[p].row_we) begin
        row_r[out_meta[p].ctx][out_meta[p].row_index] <=
            out_meta[p].row_from_value ? out_value[p] : out_x[p];
      end
    end
  end

  // blank rows, set by a reset row and cleared when the last result of an update row is written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blank_r <= '1;
    end else begin
      for (int p = 1; p < 3; p++) begin
        if (out_valid[p] && out_meta[p].fill && out_meta[p].last) begin
          blank_r[out_meta[p].ctx][out_meta[p].addr[4:2]] <= 1'b0;
        end
      end
      if (op_r[0].valid && op_r[0].kind == QR_RESET) begin
        blank_r[CTX_IDX_W'(op_r[0].ctx)][3'(op_r[0].level-1'b1)] <= 1'b1;
      end
    end
  end

  // issue stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < 3; p++) begin
        op_r[p].valid <= 1'b0;
      end
    end else begin
      op_r[0].valid <= i_vec_op.valid;
      op_r[1].valid <= i_rot_a_op.valid;
      op_r[2].valid <= i_rot_b_op.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    op_r[0][$bits(qr_op_t)-2:0] <= i_vec_op[$bits(qr_op_t)-2:0];
    op_r[1][$bits(qr_op_t)-2:0] <= i_rot_a_op[$bits(qr_op_t)-2:0];
    op_r[2][$bits(qr_op_t)-2:0] <= i_rot_b_op[$bits(qr_op_t)-2:0];
  end

  // operand plan of each operation
  for (genvar p = 0; p < 3; p++) begin : g_plan
    logic       [QR_LEVEL_W-1:0] level;
    logic       [QR_LEVEL_W-1:0] order;
    logic       [QR_LEVEL_W-1:0] span;
    logic       [QR_LEVEL_W-1:0] q;
    logic       [QR_LEVEL_W-1:0] column;
    logic       [ CTX_IDX_W-1:0] ctx;
    logic       [           2:0] row;
    /* verilator lint_off UNUSEDSIGNAL */
    model_cfg_t                  cfg;
    /* verilator lint_on UNUSEDSIGNAL */

    assign level = op_r[p].level;
    assign row = 3'(level - 1'b1);
    assign order = op_r[p].order;
    assign span = op_r[p].span;
    assign q = (p == 0) ? '0 : QR_LEVEL_W'(op_r[p].q);
    assign column = level + q;
    assign ctx = CTX_IDX_W'(op_r[p].ctx);
    assign cfg = cfg_of(i_took[ctx]);

    always_comb begin
      plan[p] = '0;
      plan[p].valid = op_r[p].valid;
      plan[p].meta.ctx = ctx;
      plan[p].meta.last = op_r[p].last;
      plan[p].meta.addr = {3'(level - 1'b1), q[2:1]};
      plan[p].slot = op_r[p].slot;
      plan[p].src = SRC_RAM;
      plan[p].factor = SIGMA0_W'(cfg.forget);
      rd_scratch[p] = 1'b0;
      rd_en[p] = op_r[p].valid;
      x_index[p] = (p != 0 && q == '0) ? 4'(MAX_ORDER) : 4'(column - 1'b1);
      case (op_r[p].kind)
        QR_UPDATE: begin
          plan[p].zero = (p != 0) && (q != '0) && blank_r[ctx][row];
          plan[p].scale = cfg.forget_en;
          plan[p].meta.ram_we = 1'b1;
          plan[p].meta.fill = 1'b1;
          plan[p].meta.row_we = (p != 0) && (level != order);
          plan[p].meta.row_index = QR_LEVEL_W'(x_index[p]);
        end
        QR_SOLVE: begin
          rd_scratch[p] = 1'b1;
          plan[p].zero = (p != 0) && (q != '0) && (column == span);
          plan[p].meta.scratch = 1'b1;
          plan[p].meta.ram_we = 1'b1;
          plan[p].meta.row_we = (p != 0);
          plan[p].meta.row_index = QR_LEVEL_W'(x_index[p]);
        end
        QR_LOAD: begin
          plan[p].zero = (p != 0) && (q != '0) && blank_r[ctx][row];
          plan[p].pass = 1'b1;
          plan[p].meta.row_we = 1'b1;
          plan[p].meta.row_from_value = 1'b1;
          plan[p].meta.row_index = (p != 0 && q == '0) ? QR_LEVEL_W'(MAX_ORDER) : order - column;
        end
        QR_PLACE: begin
          rd_en[p] = 1'b0;
          plan[p].pass = 1'b1;
          plan[p].src = SRC_ROW;
          plan[p].meta.scratch = 1'b1;
          plan[p].meta.ram_we = 1'b1;
          plan[p].pivot = (p == 0);
          plan[p].emit = (p != 0);
        end
        default: begin
          rd_en[p] = 1'b0;
          plan[p].pass = 1'b1;
          plan[p].src = SRC_CONST;
          plan[p].meta.ram_we = 1'b1;
          if (p == 0) begin
            plan[p].constant = ARRAY_W'(cfg.sigma0);
          end else begin
            plan[p].scale = 1'b1;
            plan[p].wide = 1'b1;
            plan[p].factor = SIGMA0_W'(cfg.sigma0);
            plan[p].constant = ARRAY_W'(signed'(i_full[ctx] ? cfg.theta0[level-1'b1]
                                                             : i_hold_theta[level-1'b1]));
          end
        end
      endcase
      rd_addr[p] = {ctx, plan[p].meta.addr};
    end
  end

  // the model window takes a bank read port in a cycle without an operation
  always_comb begin
    for (int p = 0; p < 3; p++) begin
      bank_rd_addr[p] = rd_addr[p];
      bank_rd_rb[p]   = rd_en[p] && !rd_scratch[p];
      if (i_rd_go) begin
        bank_rd_addr[p] = {i_rd_ctx, i_rd_addr};
        bank_rd_rb[p]   = (i_rd_pipe == 2'(p));
      end
    end
  end

  for (genvar p = 0; p < 3; p++) begin : g_bank
    localparam int DEPTH = (p == 0) ? DIAG_DEPTH : OFF_DEPTH;
    localparam int AW = (p == 0) ? DIAG_AW : OFF_AW;
    logic [AW-1:0] rd_a;
    logic [AW-1:0] wr_a;
    logic [AW-1:0] rd_b;

    if (p == 0) begin : g_diag
      assign rd_a = bank_rd_addr[p][OFF_AW-1:2];
      assign wr_a = wr_addr[p][OFF_AW-1:2];
      assign rd_b = rd_addr[p][OFF_AW-1:2];
    end else begin : g_off
      assign rd_a = bank_rd_addr[p];
      assign wr_a = wr_addr[p];
      assign rd_b = rd_addr[p];
    end

    fw_ram_1r1w #(
        .WIDTH(ARRAY_W),
        .DEPTH(DEPTH)
    ) u_rb (
        .i_clk    (i_clk),
        .i_wr_en  (rb_we[p]),
        .i_wr_addr(wr_a),
        .i_wr_data(wr_data[p]),
        .i_rd_en  (bank_rd_rb[p]),
        .i_rd_addr(rd_a),
        .o_rd_data(rb_rd_data[p])
    );

    fw_ram_1r1w #(
        .WIDTH(ARRAY_W),
        .DEPTH(DEPTH)
    ) u_scratch (
        .i_clk    (i_clk),
        .i_wr_en  (sc_we[p]),
        .i_wr_addr(wr_a),
        .i_wr_data(wr_data[p]),
        .i_rd_en  (rd_en[p] && rd_scratch[p]),
        .i_rd_addr(rd_b),
        .o_rd_data(sc_rd_data[p])
    );
  end

  // operand stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < 3; p++) begin
        plan_r[p].valid <= 1'b0;
      end
    end else begin
      for (int p = 0; p < 3; p++) begin
        plan_r[p].valid <= plan[p].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < 3; p++) begin
      plan_r[p][$bits(plan_t)-2:0] <= plan[p][$bits(plan_t)-2:0];
      x_r[p] <= signed'(row_r[CTX_IDX_W'(op_r[p].ctx)][x_index[p]]);
    end
  end

  always_comb begin
    for (int p = 0; p < 3; p++) begin
      stored[p] = plan_r[p].meta.scratch ? signed'(sc_rd_data[p]) : signed'(rb_rd_data[p]);
      case (plan_r[p].src)
        SRC_ROW:   value[p] = x_r[p];
        SRC_CONST: value[p] = plan_r[p].constant;
        default:   value[p] = plan_r[p].zero ? '0 : stored[p];
      endcase
    end
  end

  // CORDIC pipelines, the vectoring first
  for (genvar p = 0; p < 3; p++) begin : g_cordic
    fw_qr_cordic #(
        .VECTORING  (p == 0),
        .META_W     ($bits(meta_t)),
        .SLOTS      (2),
        .RETIRE_LEAD(RETIRE_LEAD),
        .ITERATIONS (CORDIC_ITERATIONS)
    ) u_cordic (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_valid (plan_r[p].valid),
        .i_meta  (plan_r[p].meta),
        .i_slot  (plan_r[p].slot),
        .i_pass  (plan_r[p].pass),
        .i_value (value[p]),
        .i_factor(plan_r[p].factor),
        .i_scale (plan_r[p].scale),
        .i_wide  (plan_r[p].wide),
        .i_x     (x_r[p]),
        .i_dir_write(dir_write[0]),
        .i_dir_slot (dir_slot[0]),
        .i_dir_up   (dir_up[0]),
        .o_dir_write(dir_write[p]),
        .o_dir_slot (dir_slot[p]),
        .o_dir_up   (dir_up[p]),
        .o_valid (out_valid[p]),
        .o_meta  (out_meta[p]),
        .o_value (out_value[p]),
        .o_x     (out_x[p]),

        .o_retire_valid(retire_valid[p]),
        .o_retire_meta (retire_meta[p])
    );
  end

  // write back
  always_comb begin
    for (int p = 0; p < 3; p++) begin
      rb_we[p]   = out_valid[p] && out_meta[p].ram_we && !out_meta[p].scratch;
      sc_we[p]   = out_valid[p] && out_meta[p].ram_we && out_meta[p].scratch;
      wr_addr[p] = {out_meta[p].ctx, out_meta[p].addr};
      wr_data[p] = out_value[p];
    end
  end

  // A job retires two cycles before its last result is written. Its successor issues in the
  // cycle of that write at the earliest and reads the row buffer and banks one cycle later.
  // The last update level writes no row, so a new sample's row is never overwritten.
  assign o_ret_valid = (retire_valid[1] && retire_meta[1].last)
      || (retire_valid[2] && retire_meta[2].last);
  assign o_ret_ctx = (retire_valid[2] && retire_meta[2].last) ? retire_meta[2].ctx
                                                               : retire_meta[1].ctx;

  // solve pairs leave with the b operand of each place
  always_ff @(posedge i_clk) begin
    if (plan_r[0].valid && plan_r[0].pivot) begin
      pivot_r <= x_r[0];
    end
  end

  assign o_pair_push = plan_r[1].valid && plan_r[1].emit;

  always_comb begin
    o_pair = '0;
    o_pair.ctx = CTX_W'(plan_r[1].meta.ctx);
    o_pair.index = TAP_IDX_W'(i_ctx_order[plan_r[1].meta.ctx] - place_span);
    o_pair.last = (place_span == i_ctx_order[plan_r[1].meta.ctx]);
    o_pair.rhs = x_r[1];
    o_pair.pivot = pivot_r;
    o_pair.floor = cfg_of(i_took[plan_r[1].meta.ctx]).pivot_floor;
  end

  assign place_span = QR_LEVEL_W'(plan_r[1].meta.addr[4:2]) + QR_LEVEL_W'(1);


  // model window, b is word 0 of rotation bank A
  always_ff @(posedge i_clk) begin
    rd_blank_r[0] <= 1'b0;
    rd_blank_r[1] <= blank_r[i_rd_ctx][i_rd_addr[4:2]] && (i_rd_addr[1:0] != '0);
    rd_blank_r[2] <= blank_r[i_rd_ctx][i_rd_addr[4:2]];
  end

  always_comb begin
    for (int p = 0; p < 3; p++) begin
      o_rd_data[p] = rd_blank_r[p] ? '0 : rb_rd_data[p];
    end
  end

endmodule

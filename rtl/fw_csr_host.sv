module fw_csr_host
  import fw_pkg::*;
  import fw_reg_pkg::*;
  import fw_csr_pkg::*;
#(
    parameter int VARIANT = VARIANT_CLINICAL
) (
    input logic i_clk,
    input logic i_rst_n,

    // accepted writes and reads of the host registers
    input  logic                   i_write,
    input  logic [HOST_SLOT_W-1:0] i_write_slot,
    input  logic [     DATA_W-1:0] i_write_data,
    input  logic [HOST_SLOT_W-1:0] i_read_slot,
    output logic [     DATA_W-1:0] o_read_data,
    output logic                   o_push_pending,

    // model window reads from the decode stage
    input  logic               i_window_start,
    input  logic [INDEX_W-1:0] i_window_index,
    output logic               o_window_done,

    // host sample port
    output logic                o_host_push_valid,
    output logic [   CTX_W-1:0] o_host_push_ctx,
    output logic [SAMPLE_W-1:0] o_host_y,
    output logic [SAMPLE_W-1:0] o_host_u,
    input  logic                i_host_push_taken,

    // model window read
    output logic                      o_model_rd_valid,
    output logic [MODEL_WINDOW_W-1:0] o_model_rd_addr,
    input  logic                      i_model_rd_done,

    // solve pivots below the floor
    input logic             i_pivot_valid,
    input logic [CTX_W-1:0] i_pivot_ctx
);

  localparam int ZONES = zones_of(VARIANT);

  logic [ SAMPLE_W-1:0] host_y_r;
  logic [ SAMPLE_W-1:0] host_u_r;
  logic [    CTX_W-1:0] push_ctx_r;
  logic                 push_pending_r;
  logic [    CTX_W-1:0] push_target_r;
  logic [ SAMPLE_W-1:0] push_y_r;
  logic [ SAMPLE_W-1:0] push_u_r;
  logic                 push_start;
  logic [MAX_ZONES-1:0] pivot_flags_r;
  logic [MAX_ZONES-1:0] pivot_set;
  logic [MAX_ZONES-1:0] pivot_clear;
  logic                 window_wait_r;

  // sample registers and push
  // A push to a context at or above ZONES is accepted and dropped here. The pushed context and
  // pair are copied, so they hold with the valid while the host rewrites HOST_Y, HOST_U and
  // the context field.
  assign push_start = i_write && int'(i_write_slot) == SLOT_HOST_PUSH &&
      i_write_data[HOST_PUSH_PUSH] && int'(i_write_data[HOST_PUSH_CONTEXT_LSB+:CTX_W]) < ZONES;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_y_r       <= '0;
      host_u_r       <= '0;
      push_ctx_r     <= '0;
      push_pending_r <= 1'b0;
    end else begin
      if (i_write && int'(i_write_slot) == SLOT_HOST_Y) begin
        host_y_r <= i_write_data[SAMPLE_W-1:0];
      end
      if (i_write && int'(i_write_slot) == SLOT_HOST_U) begin
        host_u_r <= i_write_data[SAMPLE_W-1:0];
      end
      if (i_write && int'(i_write_slot) == SLOT_HOST_PUSH) begin
        push_ctx_r <= i_write_data[HOST_PUSH_CONTEXT_LSB+:CTX_W];
      end
      if (push_start) begin
        push_pending_r <= 1'b1;
      end else if (i_host_push_taken) begin
        push_pending_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_start) begin
      push_target_r <= i_write_data[HOST_PUSH_CONTEXT_LSB+:CTX_W];
      push_y_r      <= host_y_r;
      push_u_r      <= host_u_r;
    end
  end

  // pivot flags, a report wins over a clear of the same bit
  always_comb begin
    pivot_set = '0;
    if (i_pivot_valid) begin
      pivot_set[i_pivot_ctx] = 1'b1;
    end
  end

  assign pivot_clear = (i_write && int'(i_write_slot) == SLOT_PIVOT_FLAGS) ?
      i_write_data[MAX_ZONES-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pivot_flags_r <= '0;
    end else begin
      pivot_flags_r <= (pivot_flags_r & ~pivot_clear) | pivot_set;
    end
  end

  // model window read, answered within MODEL_READ_LIMIT cycles
  assign o_window_done = (window_wait_r || i_window_start) && i_model_rd_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_wait_r <= 1'b0;
    end else if (o_window_done) begin
      window_wait_r <= 1'b0;
    end else if (i_window_start) begin
      window_wait_r <= 1'b1;
    end
  end

  // read mux
  always_comb begin
    o_read_data = '0;
    case (int'(i_read_slot))
      SLOT_HOST_Y: o_read_data = DATA_W'(host_y_r);
      SLOT_HOST_U: o_read_data = DATA_W'(host_u_r);
      SLOT_HOST_PUSH: begin
        o_read_data[HOST_PUSH_CONTEXT_LSB+:CTX_W] = push_ctx_r;
        o_read_data[HOST_PUSH_PUSH] = push_pending_r;
      end
      SLOT_PIVOT_FLAGS: o_read_data = DATA_W'(pivot_flags_r);
      default: o_read_data = '0;
    endcase
  end

  assign o_push_pending    = push_pending_r;
  assign o_host_push_valid = push_pending_r;
  assign o_host_push_ctx   = push_target_r;
  assign o_host_y          = push_y_r;
  assign o_host_u          = push_pending_r ? push_u_r : host_u_r;
  assign o_model_rd_valid  = i_window_start;
  assign o_model_rd_addr   = {i_window_index, 2'b00};

`ifndef SYNTHESIS
  localparam int AGE_W = $clog2(MODEL_READ_LIMIT + 1);

  logic [AGE_W-1:0] window_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !window_wait_r) begin
      window_age_r <= '0;
    end else if (window_age_r != AGE_W'(MODEL_READ_LIMIT)) begin
      window_age_r <= window_age_r + 1'b1;
    end
  end

  // the model answers only what was asked, and within its bound
  push_taken_when_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_host_push_taken |-> push_pending_r);

  window_done_when_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_model_rd_done |-> window_wait_r || i_window_start);

  window_read_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    window_age_r < AGE_W'(MODEL_READ_LIMIT));

  one_window_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_window_start |-> !window_wait_r);

  // a push holds its context and pair until taken
  push_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_host_push_valid && !i_host_push_taken |=> o_host_push_valid && $stable(
      o_host_push_ctx
  ) && $stable(
      o_host_y
  ) && $stable(
      o_host_u
  ));

  push_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_host_push_valid |-> int'(o_host_push_ctx) < ZONES);
`endif

endmodule

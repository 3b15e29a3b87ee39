module fw_csr_axil
  import fw_reg_pkg::*;
#(
    localparam int STRB_W = DATA_W / 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // axi4-lite slave
    input  logic [ADDR_W-1:0] i_awaddr,
    input  logic              i_awvalid,
    output logic              o_awready,
    input  logic [DATA_W-1:0] i_wdata,
    input  logic [STRB_W-1:0] i_wstrb,
    input  logic              i_wvalid,
    output logic              o_wready,
    output logic [       1:0] o_bresp,
    output logic              o_bvalid,
    input  logic              i_bready,
    input  logic [ADDR_W-1:0] i_araddr,
    input  logic              i_arvalid,
    output logic              o_arready,
    output logic [DATA_W-1:0] o_rdata,
    output logic [       1:0] o_rresp,
    output logic              o_rvalid,
    input  logic              i_rready,

    // register access
    output logic              o_wr_start,
    output logic [ADDR_W-1:0] o_wr_addr,
    output logic [DATA_W-1:0] o_wr_data,
    output logic [STRB_W-1:0] o_wr_strb,
    input  logic              i_wr_done,
    input  logic              i_wr_error,
    output logic              o_rd_start,
    output logic [ADDR_W-1:0] o_rd_addr,
    input  logic              i_rd_done,
    input  logic              i_rd_error,
    input  logic [DATA_W-1:0] i_rd_data
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic              live_r;
  logic              aw_full_r;
  logic [ADDR_W-1:0] aw_addr_r;
  logic              w_full_r;
  logic [DATA_W-1:0] w_data_r;
  logic [STRB_W-1:0] w_strb_r;
  logic              wr_busy_r;
  logic              wr_start_r;
  logic              bvalid_r;
  logic [       1:0] bresp_r;
  logic              rd_busy_r;
  logic              rd_start_r;
  logic [ADDR_W-1:0] ar_addr_r;
  logic              rvalid_r;
  logic [       1:0] rresp_r;
  logic [DATA_W-1:0] rdata_r;

  logic              aw_fire;
  logic              w_fire;
  logic              b_fire;
  logic              ar_fire;
  logic              r_fire;
  logic              wr_ready;

  // handshakes
  // Reset is ANDed in because the flops behind the readies still hold their old state in the
  // first cycle of a reset.
  assign o_awready = i_rst_n & live_r & ~aw_full_r;
  assign o_wready = i_rst_n & live_r & ~w_full_r;
  assign o_arready = i_rst_n & live_r & ~rd_busy_r;

  assign aw_fire = i_awvalid & o_awready;
  assign w_fire = i_wvalid & o_wready;
  assign b_fire = bvalid_r & i_bready;
  assign ar_fire = i_arvalid & o_arready;
  assign r_fire = rvalid_r & i_rready;

  assign wr_ready = ~wr_busy_r & (aw_full_r | aw_fire) & (w_full_r | w_fire);

  // ports stay closed in the first cycle after reset is released
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  // write address and data, held until the response is taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_full_r  <= 1'b0;
      aw_addr_r  <= '0;
      w_full_r   <= 1'b0;
      w_data_r   <= '0;
      w_strb_r   <= '0;
      wr_busy_r  <= 1'b0;
      wr_start_r <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_full_r <= 1'b1;
        aw_addr_r <= i_awaddr;
      end else if (b_fire) begin
        aw_full_r <= 1'b0;
      end

      if (w_fire) begin
        w_full_r <= 1'b1;
        w_data_r <= i_wdata;
        w_strb_r <= i_wstrb;
      end else if (b_fire) begin
        w_full_r <= 1'b0;
      end

      if (wr_ready) begin
        wr_busy_r <= 1'b1;
      end else if (b_fire) begin
        wr_busy_r <= 1'b0;
      end
      wr_start_r <= wr_ready;
    end
  end

  // write response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r <= 1'b0;
      bresp_r  <= RESP_OKAY;
    end else begin
      if (i_wr_done) begin
        bvalid_r <= 1'b1;
        bresp_r  <= i_wr_error ? RESP_SLVERR : RESP_OKAY;
      end else if (b_fire) begin
        bvalid_r <= 1'b0;
      end
    end
  end

  // read address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_busy_r  <= 1'b0;
      rd_start_r <= 1'b0;
      ar_addr_r  <= '0;
    end else begin
      if (ar_fire) begin
        rd_busy_r <= 1'b1;
        ar_addr_r <= i_araddr;
      end else if (r_fire) begin
        rd_busy_r <= 1'b0;
      end
      rd_start_r <= ar_fire;
    end
  end

  // read response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rvalid_r <= 1'b0;
      rresp_r  <= RESP_OKAY;
      rdata_r  <= '0;
    end else begin
      if (i_rd_done) begin
        rvalid_r <= 1'b1;
        rresp_r  <= i_rd_error ? RESP_SLVERR : RESP_OKAY;
        rdata_r  <= i_rd_error ? '0 : i_rd_data;
      end else if (r_fire) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  assign o_bvalid = i_rst_n & bvalid_r;
  assign o_bresp = bresp_r;
  assign o_rvalid = i_rst_n & rvalid_r;
  assign o_rresp = rresp_r;
  assign o_rdata = rdata_r;

  assign o_wr_start = wr_start_r;
  assign o_wr_addr = aw_addr_r;
  assign o_wr_data = w_data_r;
  assign o_wr_strb = w_strb_r;
  assign o_rd_start = rd_start_r;
  assign o_rd_addr = ar_addr_r;

`ifndef SYNTHESIS
  // master obligations
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid && !o_awready |=> i_awvalid && $stable(
      i_awaddr
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wvalid && !o_wready |=> i_wvalid && $stable(
      i_wdata
  ) && $stable(
      i_wstrb
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid && !o_arready |=> i_arvalid && $stable(
      i_araddr
  ));

  // responses hold until taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bvalid && !i_bready |=> o_bvalid && $stable(
      o_bresp
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rvalid && !i_rready |=> o_rvalid && $stable(
      o_rresp
  ) && $stable(
      o_rdata
  ));

  // one transaction per channel
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_done |-> !bvalid_r && wr_busy_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_done |-> !rvalid_r && rd_busy_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_ready |-> !bvalid_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_start |-> aw_full_r && w_full_r && !o_awready && !o_wready);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_start |-> !o_arready);

  // closed in reset and in the cycle after
  assert property (@(posedge i_clk) !i_rst_n |=> !o_awready && !o_wready && !o_arready);
  assert property (@(posedge i_clk) !i_rst_n |=> !o_bvalid && !o_rvalid);
`endif

endmodule

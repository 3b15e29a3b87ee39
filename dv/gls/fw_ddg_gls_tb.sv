`timescale 1ns / 1ps

module fw_ddg_gls_tb #(
  parameter int VARIANT = 0,
  localparam int LANES = VARIANT == 0 ? 1 : 2,
  localparam int STREAM_W = 64 * LANES,
  localparam int STREAM_KEEP_W = 8 * LANES
) (
  input  logic                     clk,
  input  logic                     rst_n,

  input  logic [STREAM_W-1:0]      s_axis_tdata,
  input  logic [STREAM_KEEP_W-1:0] s_axis_tkeep,
  input  logic                     s_axis_tlast,
  input  logic                     s_axis_tvalid,
  output logic                     s_axis_tready,

  output logic [STREAM_W-1:0]      m_axis_tdata,
  output logic [STREAM_KEEP_W-1:0] m_axis_tkeep,
  output logic                     m_axis_tlast,
  output logic                     m_axis_tvalid,
  input  logic                     m_axis_tready,

  input  logic [15:0]              s_axil_awaddr,
  input  logic [2:0]               s_axil_awprot,
  input  logic                     s_axil_awvalid,
  output logic                     s_axil_awready,
  input  logic [31:0]              s_axil_wdata,
  input  logic [3:0]               s_axil_wstrb,
  input  logic                     s_axil_wvalid,
  output logic                     s_axil_wready,
  output logic [1:0]               s_axil_bresp,
  output logic                     s_axil_bvalid,
  input  logic                     s_axil_bready,
  input  logic [15:0]              s_axil_araddr,
  input  logic [2:0]               s_axil_arprot,
  input  logic                     s_axil_arvalid,
  output logic                     s_axil_arready,
  output logic [31:0]              s_axil_rdata,
  output logic [1:0]               s_axil_rresp,
  output logic                     s_axil_rvalid,
  input  logic                     s_axil_rready,

  output logic [63:0]              m_axi_awaddr,
  output logic [7:0]               m_axi_awlen,
  output logic [2:0]               m_axi_awsize,
  output logic [1:0]               m_axi_awburst,
  output logic [3:0]               m_axi_awcache,
  output logic [2:0]               m_axi_awprot,
  output logic                     m_axi_awvalid,
  input  logic                     m_axi_awready,
  output logic [63:0]              m_axi_wdata,
  output logic [7:0]               m_axi_wstrb,
  output logic                     m_axi_wlast,
  output logic                     m_axi_wvalid,
  input  logic                     m_axi_wready,
  input  logic [1:0]               m_axi_bresp,
  input  logic                     m_axi_bvalid,
  output logic                     m_axi_bready,

  output logic                     irq,

  // sampled once per clock by the testbench
  output logic [7:0]               tb_flags,
  output logic [STREAM_W+STREAM_KEEP_W:0] tb_s_beat,
  output logic [STREAM_W+STREAM_KEEP_W:0] tb_m_beat
);

  logic axil_active;
  logic port_active;

  fw_ddg dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_s_axis_tdata(s_axis_tdata),
    .i_s_axis_tkeep(s_axis_tkeep),
    .i_s_axis_tlast(s_axis_tlast),
    .i_s_axis_tvalid(s_axis_tvalid),
    .o_s_axis_tready(s_axis_tready),
    .o_m_axis_tdata(m_axis_tdata),
    .o_m_axis_tkeep(m_axis_tkeep),
    .o_m_axis_tlast(m_axis_tlast),
    .o_m_axis_tvalid(m_axis_tvalid),
    .i_m_axis_tready(m_axis_tready),
    .i_s_axil_awaddr(s_axil_awaddr),
    .i_s_axil_awprot(s_axil_awprot),
    .i_s_axil_awvalid(s_axil_awvalid),
    .o_s_axil_awready(s_axil_awready),
    .i_s_axil_wdata(s_axil_wdata),
    .i_s_axil_wstrb(s_axil_wstrb),
    .i_s_axil_wvalid(s_axil_wvalid),
    .o_s_axil_wready(s_axil_wready),
    .o_s_axil_bresp(s_axil_bresp),
    .o_s_axil_bvalid(s_axil_bvalid),
    .i_s_axil_bready(s_axil_bready),
    .i_s_axil_araddr(s_axil_araddr),
    .i_s_axil_arprot(s_axil_arprot),
    .i_s_axil_arvalid(s_axil_arvalid),
    .o_s_axil_arready(s_axil_arready),
    .o_s_axil_rdata(s_axil_rdata),
    .o_s_axil_rresp(s_axil_rresp),
    .o_s_axil_rvalid(s_axil_rvalid),
    .i_s_axil_rready(s_axil_rready),
    .o_m_axi_awaddr(m_axi_awaddr),
    .o_m_axi_awlen(m_axi_awlen),
    .o_m_axi_awsize(m_axi_awsize),
    .o_m_axi_awburst(m_axi_awburst),
    .o_m_axi_awcache(m_axi_awcache),
    .o_m_axi_awprot(m_axi_awprot),
    .o_m_axi_awvalid(m_axi_awvalid),
    .i_m_axi_awready(m_axi_awready),
    .o_m_axi_wdata(m_axi_wdata),
    .o_m_axi_wstrb(m_axi_wstrb),
    .o_m_axi_wlast(m_axi_wlast),
    .o_m_axi_wvalid(m_axi_wvalid),
    .i_m_axi_wready(m_axi_wready),
    .i_m_axi_bresp(m_axi_bresp),
    .i_m_axi_bvalid(m_axi_bvalid),
    .o_m_axi_bready(m_axi_bready),
    .o_irq(irq)
  );

  // handshake summary
  assign axil_active = (s_axil_awvalid && s_axil_awready) || (s_axil_wvalid && s_axil_wready)
                    || s_axil_bvalid || (s_axil_arvalid && s_axil_arready)
                    || (s_axil_rvalid && s_axil_rready);
  assign port_active = s_axis_tready || s_axil_awready || s_axil_wready || s_axil_arready
                    || m_axis_tvalid || m_axi_awvalid || m_axi_wvalid || irq;

  assign tb_flags = {irq, port_active, axil_active, rst_n,
                     m_axis_tready, m_axis_tvalid, s_axis_tready, s_axis_tvalid};
  assign tb_s_beat = {s_axis_tlast, s_axis_tkeep, s_axis_tdata};
  assign tb_m_beat = {m_axis_tlast, m_axis_tkeep, m_axis_tdata};

endmodule

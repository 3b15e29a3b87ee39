`timescale 1ns / 1ps

module fw_ddg_xstart_tb;

  parameter int VARIANT = 0;
  localparam int LANES = VARIANT == 0 ? 1 : 2;
  localparam int STREAM_W = 64 * LANES;
  localparam int STREAM_KEEP_W = 8 * LANES;
  localparam int CONTROL_OUTPUTS = 11;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  wire                     s_axis_tready;
  wire [     STREAM_W-1:0] m_axis_tdata;
  wire [STREAM_KEEP_W-1:0] m_axis_tkeep;
  wire                     m_axis_tlast;
  wire                     m_axis_tvalid;
  wire                     s_axil_awready;
  wire                     s_axil_wready;
  wire [              1:0] s_axil_bresp;
  wire                     s_axil_bvalid;
  wire                     s_axil_arready;
  wire [             31:0] s_axil_rdata;
  wire [              1:0] s_axil_rresp;
  wire                     s_axil_rvalid;
  wire [             63:0] m_axi_awaddr;
  wire [              7:0] m_axi_awlen;
  wire [              2:0] m_axi_awsize;
  wire [              1:0] m_axi_awburst;
  wire [              3:0] m_axi_awcache;
  wire [              2:0] m_axi_awprot;
  wire                     m_axi_awvalid;
  wire [             63:0] m_axi_wdata;
  wire [              7:0] m_axi_wstrb;
  wire                     m_axi_wlast;
  wire                     m_axi_wvalid;
  wire                     m_axi_bready;
  wire                     irq;

  // inputs idle, ready inputs high
  fw_ddg dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_s_axis_tdata  ({STREAM_W{1'b0}}),
      .i_s_axis_tkeep  ({STREAM_KEEP_W{1'b0}}),
      .i_s_axis_tlast  (1'b0),
      .i_s_axis_tvalid (1'b0),
      .o_s_axis_tready (s_axis_tready),
      .o_m_axis_tdata  (m_axis_tdata),
      .o_m_axis_tkeep  (m_axis_tkeep),
      .o_m_axis_tlast  (m_axis_tlast),
      .o_m_axis_tvalid (m_axis_tvalid),
      .i_m_axis_tready (1'b1),
      .i_s_axil_awaddr (16'h0),
      .i_s_axil_awprot (3'h0),
      .i_s_axil_awvalid(1'b0),
      .o_s_axil_awready(s_axil_awready),
      .i_s_axil_wdata  (32'h0),
      .i_s_axil_wstrb  (4'h0),
      .i_s_axil_wvalid (1'b0),
      .o_s_axil_wready (s_axil_wready),
      .o_s_axil_bresp  (s_axil_bresp),
      .o_s_axil_bvalid (s_axil_bvalid),
      .i_s_axil_bready (1'b1),
      .i_s_axil_araddr (16'h0),
      .i_s_axil_arprot (3'h0),
      .i_s_axil_arvalid(1'b0),
      .o_s_axil_arready(s_axil_arready),
      .o_s_axil_rdata  (s_axil_rdata),
      .o_s_axil_rresp  (s_axil_rresp),
      .o_s_axil_rvalid (s_axil_rvalid),
      .i_s_axil_rready (1'b1),
      .o_m_axi_awaddr  (m_axi_awaddr),
      .o_m_axi_awlen   (m_axi_awlen),
      .o_m_axi_awsize  (m_axi_awsize),
      .o_m_axi_awburst (m_axi_awburst),
      .o_m_axi_awcache (m_axi_awcache),
      .o_m_axi_awprot  (m_axi_awprot),
      .o_m_axi_awvalid (m_axi_awvalid),
      .i_m_axi_awready (1'b1),
      .o_m_axi_wdata   (m_axi_wdata),
      .o_m_axi_wstrb   (m_axi_wstrb),
      .o_m_axi_wlast   (m_axi_wlast),
      .o_m_axi_wvalid  (m_axi_wvalid),
      .i_m_axi_wready  (1'b1),
      .i_m_axi_bresp   (2'b00),
      .i_m_axi_bvalid  (1'b0),
      .o_m_axi_bready  (m_axi_bready),
      .o_irq           (irq)
  );

  // checked outputs, in this order
  wire [CONTROL_OUTPUTS-1:0] control = {
    s_axis_tready,
    m_axis_tvalid,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    irq
  };

  // the specification holds these low in reset and in the first cycle after it
  localparam logic [CONTROL_OUTPUTS-1:0] LOW_IN_RESET = 11'b11110101101;

  wire [STREAM_W+STREAM_KEEP_W+1+32+4+64+8+3+2+4+3+64+8+1-1:0] payload = {
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    s_axil_rdata,
    s_axil_bresp,
    s_axil_rresp,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast
  };

  string names[CONTROL_OUTPUTS] = '{
      "o_s_axis_tready",
      "o_m_axis_tvalid",
      "o_s_axil_awready",
      "o_s_axil_wready",
      "o_s_axil_bvalid",
      "o_s_axil_arready",
      "o_s_axil_rvalid",
      "o_m_axi_awvalid",
      "o_m_axi_wvalid",
      "o_m_axi_bready",
      "o_irq"
  };

  int reset_cycles = 1;
  int idle_cycles = 200;
  int errors = 0;
  int failed_cycles[CONTROL_OUTPUTS];
  string dump_file;

  always #1 clk = ~clk;

  function automatic int unknown_bits(input logic [CONTROL_OUTPUTS-1:0] value);
    int count = 0;
    for (int i = 0; i < CONTROL_OUTPUTS; i++) begin
      if (value[i] !== 1'b0 && value[i] !== 1'b1) count++;
    end
    return count;
  endfunction

  // only the first failure of each output is printed
  task automatic check(input string phase, input int cycle, input bit low_rule);
    logic value;
    bit unknown;
    bit high;
    for (int i = 0; i < CONTROL_OUTPUTS; i++) begin
      value = control[CONTROL_OUTPUTS-1-i];
      unknown = value !== 1'b0 && value !== 1'b1;
      high = low_rule && LOW_IN_RESET[CONTROL_OUTPUTS-1-i] && value === 1'b1;
      if (unknown || high) begin
        errors++;
        if (failed_cycles[i] == 0 && high) begin
          $display("FAIL %s cycle %0d: %s is 1, the reset rule wants 0", phase, cycle, names[i]);
        end else if (failed_cycles[i] == 0) begin
          $display("FAIL %s cycle %0d: %s is %b", phase, cycle, names[i], value);
        end
        failed_cycles[i]++;
      end
    end
  endtask

  // outputs are sampled a quarter period before each rising edge
  initial begin
    int unknown_at_start;
    int payload_unknown;

    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    void'($value$plusargs("idle_cycles=%d", idle_cycles));
    if ($value$plusargs("dump=%s", dump_file)) begin
      $dumpfile(dump_file);
      $dumpvars(0, dut);
    end

    // reset unknown until just before the first edge, as at power-up
    rst_n = 1'bx;
    #0.25;
    unknown_at_start = unknown_bits(control);
    $display("before reset %0d of %0d control outputs are unknown", unknown_at_start,
             CONTROL_OUTPUTS);
    if (unknown_at_start == 0) begin
      errors++;
      $display("FAIL every control output is known before reset, so the start was not X");
    end
    #0.25 rst_n = 1'b0;

    for (int cycle = 1; cycle <= reset_cycles; cycle++) begin
      @(negedge clk);
      if (cycle == reset_cycles) rst_n = 1'b1;
      #0.5 check(cycle == reset_cycles ? "first cycle sampled high" : "reset", cycle, 1'b1);
    end

    for (int cycle = 1; cycle <= idle_cycles; cycle++) begin
      @(negedge clk);
      #0.5 check("after reset", cycle, 1'b0);
    end

    payload_unknown = 0;
    for (int i = 0; i < $bits(payload); i++) begin
      if (payload[i] !== 1'b0 && payload[i] !== 1'b1) payload_unknown++;
    end
    $display("payload outputs after %0d idle cycles: %0d of %0d bits unknown (not checked)",
             idle_cycles, payload_unknown, $bits(payload));

    for (int i = 0; i < CONTROL_OUTPUTS; i++) begin
      if (failed_cycles[i] > 0) begin
        $display("FAIL %s failed in %0d sampled cycles", names[i], failed_cycles[i]);
      end
    end

    if (errors == 0) begin
      $display("PASS %0d control outputs known from a %0d-cycle reset through %0d idle cycles",
               CONTROL_OUTPUTS, reset_cycles, idle_cycles);
      $finish;
    end
    $fatal(1, "%0d control output errors", errors);
  end

endmodule

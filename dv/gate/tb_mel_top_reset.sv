// Every register starts unknown here, as in a gate-level run without a start state. The inputs
// stay idle and at zero, so any unknown control output after reset comes from the design.
module tb_mel_top_reset;
  import mel_pkg::*;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned IdleCycles = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic s_axil_awready;
  logic s_axil_wready;
  logic s_axil_bvalid;
  logic [1:0] s_axil_bresp;
  logic s_axil_arready;
  logic s_axil_rvalid;
  logic [MEL_AXIL_DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic m_axi_awvalid;
  logic [MEL_AXI_ID_W-1:0] m_axi_awid;
  logic [MEL_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic [MEL_AXI_DATA_W-1:0] m_axi_wdata;
  logic [MEL_AXI_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bready;
  logic m_axi_arvalid;
  logic [MEL_AXI_ID_W-1:0] m_axi_arid;
  logic [MEL_ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rready;
  logic [MEL_NUM_CQ-1:0] irq;

  always #5 clk = ~clk;

  mel_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr ('0),
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  ('0),
      .s_axil_wstrb  (4'b0000),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b0),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr ('0),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b0),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (1'b0),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (1'b0),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (1'b0),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     ('0),
      .m_axi_bresp   (2'b00),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (1'b0),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (1'b0),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     ('0),
      .m_axi_rdata   ('0),
      .m_axi_rresp   (2'b00),
      .m_axi_rlast   (1'b0),
      .irq           (irq)
  );

  logic [10+MEL_NUM_CQ-1:0] control;

  assign control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    irq
  };

  // checked from the second reset cycle on, because the reset is asynchronous
  int unsigned unknown_cycles = 0;
  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= 2 && $isunknown(control)) begin
      unknown_cycles <= unknown_cycles + 1;
      if (unknown_cycles < 5) begin
        $display("cycle %0d: control outputs unknown: %b", cycle, control);
      end
    end
  end

  initial begin
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    repeat (IdleCycles) @(negedge clk);
    if (unknown_cycles != 0) begin
      $display("TEST FAILED: control outputs unknown in %0d cycles", unknown_cycles);
      $fatal(1, "unknown control outputs");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

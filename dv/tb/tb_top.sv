module tb_top;

  /* verilator lint_off WIDTHEXPAND */  // testbench arithmetic mixes 32- and 64-bit counters
  /* verilator lint_off WIDTHTRUNC */  // byte and field slices of 64-bit addresses are intended
  /* verilator lint_off BLKSEQ */  // behavioural bookkeeping is blocking, outputs use nonblocking
  /* verilator lint_off PROCASSINIT */  // testbench variables start from declared values
  /* verilator lint_off UNUSEDSIGNAL */  // monitors take whole channels and use part of them
  /* verilator lint_off SYNCASYNCNET */  // the monitors sample the reset that the engine takes asynchronously

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic mem_rst_n = 1'b1;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 5_000_000;

  always #5 clk = ~clk;
  always @(posedge clk) cycle++;

  logic         s_axil_awvalid;
  logic         s_axil_awready;
  logic [ 15:0] s_axil_awaddr;
  logic [  2:0] s_axil_awprot;
  logic         s_axil_wvalid;
  logic         s_axil_wready;
  logic [ 31:0] s_axil_wdata;
  logic [  3:0] s_axil_wstrb;
  logic         s_axil_bvalid;
  logic         s_axil_bready;
  logic [  1:0] s_axil_bresp;
  logic         s_axil_arvalid;
  logic         s_axil_arready;
  logic [ 15:0] s_axil_araddr;
  logic [  2:0] s_axil_arprot;
  logic         s_axil_rvalid;
  logic         s_axil_rready;
  logic [ 31:0] s_axil_rdata;
  logic [  1:0] s_axil_rresp;

  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [  3:0] m_axi_awid;
  logic [ 63:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic [  3:0] m_axi_awcache;
  logic [  2:0] m_axi_awprot;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [511:0] m_axi_wdata;
  logic [ 63:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [  3:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [  3:0] m_axi_arid;
  logic [ 63:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic [  3:0] m_axi_arcache;
  logic [  2:0] m_axi_arprot;
  logic         m_axi_rvalid;
  logic         m_axi_rready;
  logic [  3:0] m_axi_rid;
  logic [511:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;

  logic [  3:0] irq;

  mel_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .irq           (irq)
  );

  mel_axi_mem mem (
      .clk    (clk),
      .rst_n  (mem_rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arcache(m_axi_arcache),
      .arprot (m_axi_arprot),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast)
  );

  mel_axi_mon mon (
      .clk    (clk),
      .rst_n  (mem_rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arcache(m_axi_arcache),
      .arprot (m_axi_arprot),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rlast  (m_axi_rlast)
  );

  mel_fetch_mon fetch_mon (
      .clk         (clk),
      .rst_n       (rst_n),
      .lite_awvalid(s_axil_awvalid),
      .lite_awready(s_axil_awready),
      .lite_awaddr (s_axil_awaddr),
      .lite_wvalid (s_axil_wvalid),
      .lite_wready (s_axil_wready),
      .lite_wdata  (s_axil_wdata),
      .lite_bvalid (s_axil_bvalid),
      .lite_bready (s_axil_bready),
      .lite_bresp  (s_axil_bresp),
      .lite_arvalid(s_axil_arvalid),
      .lite_arready(s_axil_arready),
      .lite_araddr (s_axil_araddr),
      .lite_rvalid (s_axil_rvalid),
      .lite_rready (s_axil_rready),
      .lite_rdata  (s_axil_rdata),
      .arvalid     (m_axi_arvalid),
      .arready     (m_axi_arready),
      .arid        (m_axi_arid),
      .araddr      (m_axi_araddr),
      .arlen       (m_axi_arlen),
      .rvalid      (m_axi_rvalid),
      .rready      (m_axi_rready),
      .rid         (m_axi_rid),
      .rresp       (m_axi_rresp),
      .rlast       (m_axi_rlast),
      .bvalid      (m_axi_bvalid),
      .bready      (m_axi_bready),
      .bid         (m_axi_bid),
      .bresp       (m_axi_bresp)
  );

  mel_axil_drv axil (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  mel_host host ();

  mel_tests tests ();

  mel_tests_err tests_err ();

  mel_tests_target tests_target ();

  mel_tests_cmd tests_cmd ();

  mel_tests_case tests_case ();
  mel_tests_mig tests_mig ();
  mel_tests_stress tests_stress ();
  mel_tests_cache tests_cache ();
  mel_tests_ring tests_ring ();
  mel_tests_fp8 tests_fp8 ();

  // rising edges since the last reset release, and the first AXI4-Lite transfer
  int unsigned edges_since_reset = 0;
  int unsigned first_axil_edge = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_since_reset <= 0;
      first_axil_edge   <= 0;
    end else begin
      edges_since_reset <= edges_since_reset + 1;
      if (first_axil_edge == 0 && ((s_axil_awvalid && s_axil_awready) ||
                                   (s_axil_wvalid && s_axil_wready) ||
                                   (s_axil_arvalid && s_axil_arready)))
        first_axil_edge <= edges_since_reset + 1;
    end
  end

  // joint reset of the engine and the memory, released at a falling edge
  task automatic apply_reset(input int unsigned cycles = 5);
    @(negedge clk);
    rst_n = 1'b0;
    mem_rst_n = 1'b0;
    mel_model_dpi::mel_model_engine_reset();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    mem_rst_n = 1'b1;
  endtask

  // a falling edge at the start resets the engine before the first clock edge
  initial begin
    #1;
    rst_n = 1'b0;
    mem_rst_n = 1'b0;
  end

  initial begin
    void'($value$plusargs("max_cycles=%d", max_cycles));
    wait (cycle >= max_cycles);
    $display("watchdog: %0d jobs outstanding, %0d records, %0d read and %0d write bursts",
             host.outstanding.size(), host.records_seen, mem.read_bursts, mem.write_bursts);
    $display("TEST FAILED");
    $fatal(1, "watchdog: %0d cycles", max_cycles);
  end

endmodule

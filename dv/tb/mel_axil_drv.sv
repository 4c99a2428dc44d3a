module mel_axil_drv #(
    parameter int unsigned ADDR_WIDTH = 16,
    parameter int unsigned DATA_WIDTH = 32
) (
    input logic clk,
    input logic rst_n,

    output logic                    awvalid,
    input  logic                    awready,
    output logic [  ADDR_WIDTH-1:0] awaddr,
    output logic [             2:0] awprot,
    output logic                    wvalid,
    input  logic                    wready,
    output logic [  DATA_WIDTH-1:0] wdata,
    output logic [DATA_WIDTH/8-1:0] wstrb,
    input  logic                    bvalid,
    output logic                    bready,
    input  logic [             1:0] bresp,
    output logic                    arvalid,
    input  logic                    arready,
    output logic [  ADDR_WIDTH-1:0] araddr,
    output logic [             2:0] arprot,
    input  logic                    rvalid,
    output logic                    rready,
    input  logic [  DATA_WIDTH-1:0] rdata,
    input  logic [             1:0] rresp
);

  /* verilator lint_off WIDTHEXPAND */  // testbench arithmetic mixes 32- and 64-bit counters
  /* verilator lint_off WIDTHTRUNC */  // byte and field slices of 64-bit addresses are intended
  /* verilator lint_off BLKSEQ */  // behavioural bookkeeping is blocking, outputs use nonblocking
  /* verilator lint_off PROCASSINIT */  // testbench variables start from declared values
  /* verilator lint_off UNUSEDSIGNAL */  // monitors take whole channels and use part of them

  int unsigned max_delay = 3;
  int unsigned errors = 0;
  int unsigned writes = 0;
  int unsigned reads = 0;
  bit write_busy = 1'b0;
  bit read_busy = 1'b0;

  initial begin
    awvalid = 1'b0;
    awaddr  = '0;
    awprot  = '0;
    wvalid  = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    bready  = 1'b0;
    arvalid = 1'b0;
    araddr  = '0;
    arprot  = '0;
    rready  = 1'b0;
    void'($value$plusargs("axil_delay=%d", max_delay));
  end

  // every change is made after the falling edge, so ready and valid inputs
  // sampled here are the values the next rising edge will see
  task automatic settle();
    #1;
  endtask

  task automatic random_wait();
    repeat ($urandom_range(max_delay)) @(negedge clk);
  endtask

  task automatic send_aw(input logic [ADDR_WIDTH-1:0] addr, input bit immediate);
    if (!immediate) begin
      random_wait();
      @(negedge clk);
    end
    awvalid = 1'b1;
    awaddr  = addr;
    settle();
    while (!awready) begin
      @(negedge clk);
      settle();
    end
    @(negedge clk);
    awvalid = 1'b0;
  endtask

  task automatic send_w(input logic [DATA_WIDTH-1:0] data, input logic [DATA_WIDTH/8-1:0] strobes,
                        input bit immediate);
    if (!immediate) begin
      random_wait();
      @(negedge clk);
    end
    wvalid = 1'b1;
    wdata  = data;
    wstrb  = strobes;
    settle();
    while (!wready) begin
      @(negedge clk);
      settle();
    end
    @(negedge clk);
    wvalid = 1'b0;
  endtask

  // a call made at a falling edge with immediate set drives its valid before
  // the next rising edge, which is how the first cycle after reset is reached
  task automatic write32_resp(input logic [ADDR_WIDTH-1:0] addr, input logic [DATA_WIDTH-1:0] data,
                              output logic [1:0] resp, input bit immediate = 1'b0,
                              input logic [DATA_WIDTH/8-1:0] strobes = '1);
    while (write_busy) @(negedge clk);
    write_busy = 1'b1;
    fork
      send_aw(addr, immediate);
      send_w(data, strobes, immediate);
    join
    random_wait();
    bready = 1'b1;
    settle();
    while (!bvalid) begin
      @(negedge clk);
      settle();
    end
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
    writes++;
    write_busy = 1'b0;
  endtask

  task automatic read32_resp(input logic [ADDR_WIDTH-1:0] addr, output logic [DATA_WIDTH-1:0] data,
                             output logic [1:0] resp, input bit immediate = 1'b0);
    while (read_busy) @(negedge clk);
    read_busy = 1'b1;
    if (!immediate) begin
      random_wait();
      @(negedge clk);
    end
    arvalid = 1'b1;
    araddr  = addr;
    settle();
    while (!arready) begin
      @(negedge clk);
      settle();
    end
    @(negedge clk);
    arvalid = 1'b0;
    random_wait();
    rready = 1'b1;
    settle();
    while (!rvalid) begin
      @(negedge clk);
      settle();
    end
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
    reads++;
    read_busy = 1'b0;
  endtask

  // checked accesses
  task automatic write32(input logic [ADDR_WIDTH-1:0] addr, input logic [DATA_WIDTH-1:0] data,
                         input bit immediate = 1'b0);
    logic [1:0] resp;
    write32_resp(addr, data, resp, immediate);
    if (resp != 2'b00) begin
      errors++;
      $error("axil write %h <= %h: bresp %0d", addr, data, resp);
    end
  endtask

  task automatic read32(input logic [ADDR_WIDTH-1:0] addr, output logic [DATA_WIDTH-1:0] data,
                        input bit immediate = 1'b0);
    logic [1:0] resp;
    read32_resp(addr, data, resp, immediate);
    if (resp != 2'b00) begin
      errors++;
      $error("axil read %h: rresp %0d", addr, resp);
    end
    if ($isunknown(data)) begin
      errors++;
      $error("axil read %h: data %h has unknown bits", addr, data);
    end
  endtask

  task automatic expect32(input logic [ADDR_WIDTH-1:0] addr, input logic [DATA_WIDTH-1:0] value,
                          input logic [DATA_WIDTH-1:0] mask = '1);
    logic [DATA_WIDTH-1:0] data;
    read32(addr, data);
    if ((data & mask) != (value & mask)) begin
      errors++;
      $error("axil read %h: %h, expected %h under mask %h", addr, data, value, mask);
    end
  endtask

  // subordinate side rules
  property hold_until_ready(valid, ready);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid;
  endproperty

  b_hold :
  assert property (hold_until_ready(bvalid, bready));
  b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> $stable(bresp));
  r_hold :
  assert property (hold_until_ready(rvalid, rready));
  r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> $stable(
      {rdata, rresp}
  ));
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !awready && !wready && !arready && !bvalid && !rvalid);
  known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awready, wready, arready, bvalid, rvalid}
  ));

endmodule

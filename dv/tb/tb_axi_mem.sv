module tb_axi_mem;

  /* verilator lint_off WIDTHEXPAND */  // testbench arithmetic mixes 32- and 64-bit counters
  /* verilator lint_off WIDTHTRUNC */  // byte and field slices of 64-bit addresses are intended
  /* verilator lint_off BLKSEQ */  // behavioural bookkeeping is blocking, outputs use nonblocking
  /* verilator lint_off PROCASSINIT */  // testbench variables start from declared values
  /* verilator lint_off SYNCASYNCNET */  // the checker samples the reset the memory takes asynchronously
  /* verilator lint_off UNUSEDSIGNAL */  // monitors take whole channels and use part of them

  localparam int unsigned IdWidth = 4;
  localparam int unsigned NumIds = 2 ** IdWidth;
  localparam int unsigned LineBytes = 64;
  localparam longint unsigned Window = 64'h0001_0000_0000;
  localparam longint unsigned WindowBytes = 1 << 20;
  localparam longint unsigned WatchdogCycles = 2_000_000;

  typedef bit [511:0] line_t;
  typedef bit [63:0] strb_t;

  typedef struct {
    bit [IdWidth-1:0] id;
    longint unsigned  addr;
    int unsigned      len;
    bit [1:0]         resp;
    bit               lands;
  } request_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic         awvalid = 1'b0;
  logic         awready;
  logic [  3:0] awid = '0;
  logic [ 63:0] awaddr = '0;
  logic [  7:0] awlen = '0;
  logic [  2:0] awsize = 3'd6;
  logic [  1:0] awburst = 2'b01;
  logic         wvalid = 1'b0;
  logic         wready;
  logic [511:0] wdata = '0;
  logic [ 63:0] wstrb = '0;
  logic         wlast = 1'b0;
  logic         bvalid;
  logic         bready = 1'b0;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         arvalid = 1'b0;
  logic         arready;
  logic [  3:0] arid = '0;
  logic [ 63:0] araddr = '0;
  logic [  7:0] arlen = '0;
  logic [  2:0] arsize = 3'd6;
  logic [  1:0] arburst = 2'b01;
  logic         rvalid;
  logic         rready = 1'b0;
  logic [  3:0] rid;
  logic [511:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;

  mel_axi_mem mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awcache(4'd0),
      .awprot (3'd0),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .bvalid (bvalid),
      .bready (bready),
      .bid    (bid),
      .bresp  (bresp),
      .arvalid(arvalid),
      .arready(arready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arcache(4'd0),
      .arprot (3'd0),
      .rvalid (rvalid),
      .rready (rready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast)
  );

  // expected contents and responses
  line_t expected[longint unsigned];
  request_t pending_writes[NumIds][$];
  request_t pending_reads[NumIds][$];
  int unsigned read_beat[NumIds];
  int unsigned errors = 0;
  int unsigned writes_done = 0;
  int unsigned reads_done = 0;
  int unsigned beats_read = 0;
  int unsigned beats_written = 0;
  int unsigned error_reads_seen = 0;
  int unsigned error_writes_seen = 0;
  int unsigned rready_stall_pct = 0;
  int unsigned bready_stall_pct = 0;
  longint unsigned error_lo = 0;
  longint unsigned error_hi = 0;
  longint unsigned cycles = 0;

  function automatic void fail(input string what);
    errors++;
    $error("%s", what);
  endfunction

  function automatic line_t expected_line(input longint unsigned addr);
    return expected.exists(addr / LineBytes) ? expected[addr/LineBytes] : '0;
  endfunction

  function automatic line_t random_line();
    line_t line;
    for (int i = 0; i < 16; i++) line[32*i+:32] = $urandom();
    return line;
  endfunction

  // random burst inside the window, never across 4 KiB
  function automatic request_t random_request(input longint unsigned base,
                                              input longint unsigned bytes);
    request_t request;
    int unsigned room;
    request.id = IdWidth'($urandom_range(NumIds - 1));
    request.addr = base + longint'($urandom_range(int'(bytes / LineBytes) - 1)) * LineBytes;
    room = (4096 - request.addr % 4096) / LineBytes;
    request.len = $urandom_range((room > 64 ? 64 : room) - 1);
    request.resp = 2'b00;
    request.lands = 1'b0;
    return request;
  endfunction

  // manager channels, driven at the falling edge so ready is settled when sampled
  task automatic wait_ready(const ref logic ready);
    #1;
    while (!ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
  endtask

  task automatic send_aw(input request_t request);
    @(negedge clk);
    awvalid = 1'b1;
    awid = request.id;
    awaddr = request.addr;
    awlen = 8'(request.len);
    wait_ready(awready);
    @(negedge clk);
    awvalid = 1'b0;
  endtask

  task automatic send_w(input request_t request, input bit random_strobes);
    for (int beat = 0; beat <= request.len; beat++) begin
      line_t data = random_line();
      strb_t strobes = random_strobes ? {$urandom(), $urandom()} : '1;
      longint unsigned addr = request.addr + beat * LineBytes;
      line_t line = expected_line(addr);
      @(negedge clk);
      if ($urandom_range(3) == 0) begin
        wvalid = 1'b0;
        repeat ($urandom_range(3)) @(negedge clk);
      end
      if (request.resp == 2'b00 || request.lands) begin
        for (int b = 0; b < 64; b++) if (strobes[b]) line[8*b+:8] = data[8*b+:8];
        expected[addr/LineBytes] = line;
      end
      wvalid = 1'b1;
      wdata  = data;
      wstrb  = strobes;
      wlast  = beat == request.len;
      wait_ready(wready);
      beats_written++;
    end
    @(negedge clk);
    wvalid = 1'b0;
    wlast  = 1'b0;
  endtask

  task automatic write_burst(input request_t request, input bit data_first);
    pending_writes[request.id].push_back(request);
    if (data_first) begin
      send_w(request, 1'b1);
      send_aw(request);
    end else begin
      fork
        send_aw(request);
        send_w(request, 1'b1);
      join
    end
  endtask

  task automatic read_burst(input request_t request);
    pending_reads[request.id].push_back(request);
    @(negedge clk);
    arvalid = 1'b1;
    arid = request.id;
    araddr = request.addr;
    arlen = 8'(request.len);
    wait_ready(arready);
    @(negedge clk);
    arvalid = 1'b0;
  endtask

  // response checks
  always @(posedge clk) begin
    request_t request;
    longint unsigned addr;
    if (rst_n) begin
      cycles++;
      if (bvalid && bready) begin
        if (pending_writes[bid].size() == 0)
          fail($sformatf("b on id %0d with nothing pending", bid));
        else begin
          request = pending_writes[bid].pop_front();
          if (bresp != request.resp)
            fail($sformatf(
                 "bresp %0d for write at %h, expected %0d", bresp, request.addr, request.resp));
          if (bresp != 0) error_writes_seen++;
          writes_done++;
        end
      end
      if (rvalid && rready) begin
        beats_read++;
        if (pending_reads[rid].size() == 0)
          fail($sformatf("r on id %0d with nothing pending", rid));
        else begin
          request = pending_reads[rid][0];
          addr = request.addr + read_beat[rid] * LineBytes;
          if (rresp != request.resp)
            fail($sformatf("rresp %0d at %h, expected %0d", rresp, addr, request.resp));
          else if (rresp == 0 && rdata != expected_line(addr))
            fail($sformatf(
                 "read data at %h\n expected %h\n seen     %h", addr, expected_line(addr), rdata));
          if (rlast != (read_beat[rid] == request.len))
            fail($sformatf("rlast %0d on beat %0d of %0d", rlast, read_beat[rid], request.len + 1));
          if (read_beat[rid] == request.len) begin
            void'(pending_reads[rid].pop_front());
            read_beat[rid] = 0;
            reads_done++;
            if (rresp != 0) error_reads_seen++;
          end else read_beat[rid]++;
        end
      end
      rready <= !(rready_stall_pct != 0 && $urandom_range(99) < rready_stall_pct);
      bready <= !(bready_stall_pct != 0 && $urandom_range(99) < bready_stall_pct);
    end
  end

  function automatic int unsigned in_flight();
    int unsigned count = 0;
    for (int i = 0; i < NumIds; i++) count += pending_reads[i].size() + pending_writes[i].size();
    return count;
  endfunction

  task automatic drain(input int unsigned limit);
    int unsigned waited = 0;
    while (in_flight() != 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (in_flight() != 0) fail($sformatf("%0d transactions still open", in_flight()));
  endtask

  // write a region, then read it back under reordering
  task automatic traffic(input int unsigned count, input longint unsigned base,
                         input longint unsigned bytes);
    request_t request;
    for (int i = 0; i < count; i++) begin
      request = random_request(base, bytes);
      request.resp = mem.range_resp(1'b0, request.addr, request.addr + (request.len + 1) * 64);
      write_burst(request, $urandom_range(7) == 0);
    end
    drain(200_000);
    for (int i = 0; i < count; i++) begin
      request = random_request(base, bytes);
      request.resp = mem.range_resp(1'b1, request.addr, request.addr + (request.len + 1) * 64);
      read_burst(request);
    end
    drain(200_000);
  endtask

  task automatic reset_memory();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    for (int i = 0; i < NumIds; i++) begin
      pending_reads[i].delete();
      pending_writes[i].delete();
      read_beat[i] = 0;
    end
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  initial begin
    int unsigned reads_before;
    request_t request;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // backdoor access
    mem.write32(Window + 4, 32'h1234_5678);
    mem.write8(Window + 9, 8'hA5);
    if (mem.read32(
            Window + 4
        ) != 32'h1234_5678 || mem.read8(
            Window + 9
        ) != 8'hA5 || mem.read16(
            Window + 8
        ) != 16'hA500 || mem.read64(
            Window + 1024
        ) != 0)
      fail("backdoor read back");
    expected[Window/LineBytes] = mem.read_line(Window);

    // ordinary traffic with reordering
    mem.set_latency(40, 35);
    traffic(300, Window, WindowBytes);
    if (mem.reordered_reads == 0 || mem.reordered_writes == 0)
      fail($sformatf(
           "no reordering seen: reads %0d writes %0d", mem.reordered_reads, mem.reordered_writes));
    if (mem.w_before_aw == 0) fail("no early write data counted");

    // busy counters count handshakes
    if (mem.r_busy_cycles != beats_read || mem.w_busy_cycles != beats_written)
      fail($sformatf(
           "busy counters r %0d/%0d w %0d/%0d",
           mem.r_busy_cycles,
           beats_read,
           mem.w_busy_cycles,
           beats_written
           ));

    // heavy backpressure on every channel
    mem.set_backpressure(60, 60, 60, 60, 60);
    rready_stall_pct = 50;
    bready_stall_pct = 50;
    traffic(100, Window, WindowBytes);
    mem.set_backpressure(0, 0, 0, 0, 0);
    rready_stall_pct = 0;
    bready_stall_pct = 0;

    // errors by range
    error_lo = Window + 16 * 4096;
    error_hi = error_lo + 8 * 4096;
    mem.add_read_error(error_lo, error_hi, 2'b10);
    mem.add_write_error(error_lo + 4096, error_lo + 2 * 4096, 2'b11);
    traffic(200, Window + 12 * 4096, 16 * 4096);
    if (error_reads_seen == 0 || error_writes_seen == 0)
      fail($sformatf(
           "range errors not seen: reads %0d writes %0d", error_reads_seen, error_writes_seen));
    mem.clear_errors();

    // errors by count
    error_reads_seen  = 0;
    error_writes_seen = 0;
    mem.fail_nth_write(3, 2'b10);
    mem.fail_nth_read(2, 2'b11);
    for (int i = 0; i < 4; i++) begin
      request = random_request(Window, WindowBytes);
      if (i == 2) request.resp = 2'b10;
      write_burst(request, 1'b0);
      drain(10_000);
    end
    for (int i = 0; i < 4; i++) begin
      request = random_request(Window, WindowBytes);
      if (i == 1) request.resp = 2'b11;
      read_burst(request);
      drain(10_000);
    end
    if (error_reads_seen != 1 || error_writes_seen != 1) fail("counted errors");

    // errors that land: two SLVERR writes store their data, and the next DECERR one does not
    begin
      request_t landed[3];
      error_writes_seen = 0;
      mem.add_write_error(Window, Window + WindowBytes, 2'b10, 1'b1, 2);
      mem.add_write_error(Window, Window + WindowBytes, 2'b11);
      for (int i = 0; i < 3; i++) begin
        landed[i] = random_request(Window, WindowBytes);
        landed[i].resp = i < 2 ? 2'b10 : 2'b11;
        landed[i].lands = i < 2;
        if (mem.range_lands(landed[i].addr, landed[i].addr + 64) != landed[i].lands)
          fail($sformatf("write %0d of the landing range reports lands %0d", i, !landed[i].lands));
        write_burst(landed[i], 1'b0);
        drain(10_000);
      end
      mem.clear_errors();
      if (error_writes_seen != 3)
        fail($sformatf("%0d of 3 landing writes failed", error_writes_seen));
      for (int i = 0; i < 3; i++) begin
        request = landed[i];
        request.resp = 2'b00;
        read_burst(request);
      end
      drain(10_000);
    end

    // a range that answers its first write OKAY and its second with the error, and a response
    // held back for one write
    begin
      longint unsigned sent;
      error_writes_seen = 0;
      mem.add_write_error(Window, Window + WindowBytes, 2'b10, 1'b0, 1, 1);
      for (int i = 0; i < 3; i++) begin
        request = random_request(Window, WindowBytes);
        request.resp = i == 1 ? 2'b10 : 2'b00;
        write_burst(request, 1'b0);
        drain(10_000);
      end
      mem.clear_errors();
      if (error_writes_seen != 1)
        fail($sformatf("%0d errors from a range that skips one write", error_writes_seen));
      mem.set_latency(10, 5);
      mem.add_write_delay(Window, Window + WindowBytes, 2000, 1);
      for (int i = 0; i < 2; i++) begin
        request = random_request(Window, WindowBytes);
        sent = cycles;
        write_burst(request, 1'b0);
        drain(10_000);
        if ((i == 0) != (cycles - sent >= 2000))
          fail($sformatf("write %0d of the held range answered after %0d cycles", i, cycles - sent));
      end
      mem.clear_errors();
    end

    // reset drops what is in flight
    mem.set_latency(200, 10);
    reads_before = reads_done;
    for (int i = 0; i < 20; i++) read_burst(random_request(Window, WindowBytes));
    request = random_request(Window + 64 * 4096, 4096);
    request.len = 3;
    fork
      send_aw(request);
    join
    repeat (20) @(posedge clk);
    if (mem.outstanding() == 0) fail("nothing outstanding before reset");
    reset_memory();
    if (mem.outstanding() != 0 || mem.dropped_at_reset == 0) fail("reset kept transactions");
    repeat (300) @(posedge clk);
    if (reads_done != reads_before) fail("response after reset");
    mem.set_latency(10, 5);
    traffic(50, Window, WindowBytes);

    // protocol checker catches a burst across 4 KiB
    mem.stop_on_protocol_error = 1'b0;
    request.id = 0;
    request.addr = Window + 4096 - 128;
    request.len = 3;
    request.resp = 0;
    read_burst(request);
    drain(1000);
    if (mem.protocol_errors != 1) fail("4 KiB crossing not flagged");
    mem.stop_on_protocol_error = 1'b1;

    $display("axi_mem: %0d writes, %0d reads, %0d reordered reads, %0d reordered writes",
             writes_done, reads_done, mem.reordered_reads, mem.reordered_writes);
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

endmodule

module mel_axi_mem #(
    parameter int unsigned ID_WIDTH   = 4,
    parameter int unsigned ADDR_WIDTH = 64,
    parameter int unsigned DATA_WIDTH = 512
) (
    input logic clk,
    input logic rst_n,

    input  logic                    awvalid,
    output logic                    awready,
    input  logic [    ID_WIDTH-1:0] awid,
    input  logic [  ADDR_WIDTH-1:0] awaddr,
    input  logic [             7:0] awlen,
    input  logic [             2:0] awsize,
    input  logic [             1:0] awburst,
    input  logic [             3:0] awcache,
    input  logic [             2:0] awprot,
    input  logic                    wvalid,
    output logic                    wready,
    input  logic [  DATA_WIDTH-1:0] wdata,
    input  logic [DATA_WIDTH/8-1:0] wstrb,
    input  logic                    wlast,
    output logic                    bvalid,
    input  logic                    bready,
    output logic [    ID_WIDTH-1:0] bid,
    output logic [             1:0] bresp,

    input  logic                  arvalid,
    output logic                  arready,
    input  logic [  ID_WIDTH-1:0] arid,
    input  logic [ADDR_WIDTH-1:0] araddr,
    input  logic [           7:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,
    input  logic [           3:0] arcache,
    input  logic [           2:0] arprot,
    output logic                  rvalid,
    input  logic                  rready,
    output logic [  ID_WIDTH-1:0] rid,
    output logic [DATA_WIDTH-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast
);

  /* verilator lint_off WIDTHEXPAND */  // testbench arithmetic mixes 32- and 64-bit counters
  /* verilator lint_off WIDTHTRUNC */  // byte and field slices of 64-bit addresses are intended
  /* verilator lint_off BLKSEQ */  // behavioural bookkeeping is blocking, outputs use nonblocking
  /* verilator lint_off PROCASSINIT */  // testbench variables start from declared values
  /* verilator lint_off UNUSEDSIGNAL */  // monitors take whole channels and use part of them

  localparam int unsigned LineBytes = DATA_WIDTH / 8;
  localparam int unsigned LineShift = $clog2(LineBytes);
  localparam int unsigned MaxLen = 63;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;

  typedef bit [DATA_WIDTH-1:0] line_t;
  typedef bit [DATA_WIDTH/8-1:0] strb_t;

  typedef struct {
    bit [ID_WIDTH-1:0] id;
    longint unsigned   addr;
    int unsigned       len;
    longint unsigned   due;
    bit [1:0]          resp;
    bit                lands;
    int unsigned       beat;
    longint unsigned   serial;
    int unsigned       hold;
  } burst_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit [1:0]        resp;
  } error_range_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit [1:0]        resp;
    bit              lands;
    int unsigned     count;
    int unsigned     used;
    int unsigned     skip;
    int unsigned     passed;
  } write_error_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    int unsigned     cycles;
    int unsigned     count;
    int unsigned     used;
  } write_delay_t;

  typedef struct {
    line_t data;
    strb_t strb;
    bit    last;
  } wbeat_t;

  // storage, one entry per written line
  line_t storage[longint unsigned];

  // settings
  int unsigned read_latency_mean = 20;
  int unsigned read_latency_spread = 10;
  int unsigned write_latency_mean = 20;
  int unsigned write_latency_spread = 10;
  int unsigned ar_stall_pct = 0;
  int unsigned aw_stall_pct = 0;
  int unsigned w_stall_pct = 0;
  int unsigned r_gap_pct = 0;
  int unsigned b_gap_pct = 0;
  bit reorder = 1'b1;
  bit stop_on_protocol_error = 1'b1;

  error_range_t read_errors[$];
  write_error_t write_errors[$];
  error_range_t read_delays[$];
  int unsigned read_delay_cycles[$];
  write_delay_t write_delays[$];
  int unsigned read_fail_countdown = 0;
  bit [1:0] read_fail_resp = 2'b10;
  int unsigned write_fail_countdown = 0;
  bit [1:0] write_fail_resp = 2'b10;

  // statistics
  longint unsigned cycle = 0;
  longint unsigned stat_cycles = 0;
  longint unsigned r_busy_cycles = 0;
  longint unsigned w_busy_cycles = 0;
  longint unsigned read_bursts = 0;
  longint unsigned write_bursts = 0;
  longint unsigned read_errors_sent = 0;
  longint unsigned write_errors_sent = 0;
  longint unsigned w_before_aw = 0;
  longint unsigned reordered_reads = 0;
  longint unsigned reordered_writes = 0;
  longint unsigned dropped_at_reset = 0;
  int unsigned protocol_errors = 0;
  int unsigned max_reads_outstanding = 0;
  int unsigned max_writes_outstanding = 0;

  // outstanding transactions
  burst_t reads[$];
  burst_t writes_wait_data[$];
  burst_t writes_wait_resp[$];
  wbeat_t early_beats[$];
  longint unsigned read_serial = 0;
  longint unsigned write_serial = 0;
  longint unsigned last_read_served = 0;
  longint unsigned last_write_served = 0;
  bit r_active = 1'b0;
  int r_index = 0;

  initial begin
    void'($value$plusargs("mem_lat=%d", read_latency_mean));
    write_latency_mean  = read_latency_mean;
    read_latency_spread = read_latency_mean / 2;
    void'($value$plusargs("mem_spread=%d", read_latency_spread));
    write_latency_spread = read_latency_spread;
    void'($value$plusargs("mem_rlat=%d", read_latency_mean));
    void'($value$plusargs("mem_wlat=%d", write_latency_mean));
    void'($value$plusargs("mem_ar_stall=%d", ar_stall_pct));
    void'($value$plusargs("mem_aw_stall=%d", aw_stall_pct));
    void'($value$plusargs("mem_w_stall=%d", w_stall_pct));
    void'($value$plusargs("mem_r_gap=%d", r_gap_pct));
    void'($value$plusargs("mem_b_gap=%d", b_gap_pct));
    if ($test$plusargs("mem_in_order")) reorder = 1'b0;
  end

  // configuration
  task automatic set_latency(input int unsigned mean, input int unsigned spread);
    read_latency_mean = mean;
    read_latency_spread = spread;
    write_latency_mean = mean;
    write_latency_spread = spread;
  endtask

  task automatic set_backpressure(input int unsigned ar_pct, input int unsigned aw_pct,
                                  input int unsigned w_pct, input int unsigned r_pct,
                                  input int unsigned b_pct);
    ar_stall_pct = ar_pct;
    aw_stall_pct = aw_pct;
    w_stall_pct = w_pct;
    r_gap_pct = r_pct;
    b_gap_pct = b_pct;
  endtask

  task automatic add_read_error(input longint unsigned lo, input longint unsigned hi,
                                input bit [1:0] resp);
    read_errors.push_back('{lo, hi, resp});
  endtask

  // reads that touch the range are answered the given number of cycles later
  task automatic add_read_delay(input longint unsigned lo, input longint unsigned hi,
                                input int unsigned cycles);
    read_delays.push_back('{lo, hi, 2'b00});
    read_delay_cycles.push_back(cycles);
  endtask

  // A write that lands is answered with the error but stores its data all the same. A range
  // with a count answers only that many writes and then lets later ones pass to the next range,
  // and one with a skip first answers that many writes OKAY.
  task automatic add_write_error(input longint unsigned lo, input longint unsigned hi,
                                 input bit [1:0] resp, input bit lands = 1'b0,
                                 input int unsigned count = 0, input int unsigned skip = 0);
    write_errors.push_back('{lo, hi, resp, lands, count, 0, skip, 0});
  endtask

  // held write responses
  task automatic add_write_delay(input longint unsigned lo, input longint unsigned hi,
                                 input int unsigned cycles, input int unsigned count = 0);
    write_delays.push_back('{lo, hi, cycles, count, 0});
  endtask

  // the n-th read or write burst accepted from now on fails, n counting from 1
  task automatic fail_nth_read(input int unsigned n, input bit [1:0] resp);
    read_fail_countdown = n;
    read_fail_resp = resp;
  endtask

  task automatic fail_nth_write(input int unsigned n, input bit [1:0] resp);
    write_fail_countdown = n;
    write_fail_resp = resp;
  endtask

  task automatic clear_errors();
    read_errors.delete();
    write_errors.delete();
    read_delays.delete();
    read_delay_cycles.delete();
    write_delays.delete();
    read_fail_countdown  = 0;
    write_fail_countdown = 0;
  endtask

  task automatic clear_stats();
    stat_cycles   = 0;
    r_busy_cycles = 0;
    w_busy_cycles = 0;
  endtask

  // backdoor
  function automatic line_t read_line(input longint unsigned addr);
    longint unsigned key = addr >> LineShift;
    return storage.exists(key) ? storage[key] : '0;
  endfunction

  function automatic void write_line(input longint unsigned addr, input line_t data);
    storage[addr>>LineShift] = data;
  endfunction

  function automatic void write8(input longint unsigned addr, input byte unsigned data);
    line_t line = read_line(addr);
    line[(addr%LineBytes)*8+:8] = data;
    storage[addr>>LineShift] = line;
  endfunction

  function automatic byte unsigned read8(input longint unsigned addr);
    line_t line = read_line(addr);
    return line[(addr%LineBytes)*8+:8];
  endfunction

  function automatic void write16(input longint unsigned addr, input shortint unsigned data);
    write8(addr, data[7:0]);
    write8(addr + 1, data[15:8]);
  endfunction

  function automatic shortint unsigned read16(input longint unsigned addr);
    return {read8(addr + 1), read8(addr)};
  endfunction

  function automatic void write32(input longint unsigned addr, input int unsigned data);
    for (int i = 0; i < 4; i++) write8(addr + i, data[8*i+:8]);
  endfunction

  function automatic int unsigned read32(input longint unsigned addr);
    int unsigned value = 0;
    for (int i = 0; i < 4; i++) value[8*i+:8] = read8(addr + i);
    return value;
  endfunction

  function automatic void write64(input longint unsigned addr, input longint unsigned data);
    write32(addr, data[31:0]);
    write32(addr + 4, data[63:32]);
  endfunction

  function automatic longint unsigned read64(input longint unsigned addr);
    return {read32(addr + 4), read32(addr)};
  endfunction

  function automatic void fill(input longint unsigned addr, input longint unsigned bytes,
                               input byte unsigned value);
    for (longint unsigned i = 0; i < bytes; i++) write8(addr + i, value);
  endfunction

  function automatic int unsigned outstanding();
    return reads.size() + writes_wait_data.size() + writes_wait_resp.size();
  endfunction

  // helpers
  function automatic longint unsigned draw_latency(input int unsigned mean,
                                                   input int unsigned spread);
    int unsigned low = (mean > spread) ? mean - spread : 1;
    return longint'($urandom_range(mean + spread, low));
  endfunction

  function automatic bit spent(input write_error_t range);
    return range.count != 0 && range.used >= range.count;
  endfunction

  function automatic int write_error_at(input longint unsigned lo, input longint unsigned hi);
    foreach (write_errors[i])
    if (lo < write_errors[i].hi && write_errors[i].lo < hi && !spent(write_errors[i])) return i;
    return -1;
  endfunction

  function automatic bit [1:0] range_resp(input bit is_read, input longint unsigned lo,
                                          input longint unsigned hi);
    int pick;
    if (is_read) begin
      foreach (read_errors[i])
      if (lo < read_errors[i].hi && read_errors[i].lo < hi) return read_errors[i].resp;
      return RespOkay;
    end
    pick = write_error_at(lo, hi);
    return pick < 0 ? RespOkay : write_errors[pick].resp;
  endfunction

  function automatic bit range_lands(input longint unsigned lo, input longint unsigned hi);
    int pick = write_error_at(lo, hi);
    return pick >= 0 && write_errors[pick].lands;
  endfunction

  function automatic bit stall(input int unsigned pct);
    return pct != 0 && $urandom_range(99) < pct;
  endfunction

  function automatic void protocol_error(input string what);
    protocol_errors++;
    if (stop_on_protocol_error) $error("axi protocol: %s", what);
    else $display("axi protocol: %s", what);
  endfunction

  function automatic void check_request(input string channel, input longint unsigned addr,
                                        input int unsigned len, input bit [2:0] size,
                                        input bit [1:0] burst);
    if (len > MaxLen) protocol_error($sformatf("%s len %0d above %0d", channel, len, MaxLen));
    if (size != 3'(LineShift)) protocol_error($sformatf("%s size %0d", channel, size));
    if (burst != BurstIncr) protocol_error($sformatf("%s burst type %0d", channel, burst));
    if (addr % LineBytes != 0) protocol_error($sformatf("%s address %h unaligned", channel, addr));
    if ((addr % 4096) + (len + 1) * LineBytes > 4096)
      protocol_error($sformatf("%s burst at %h of %0d beats crosses 4 KiB", channel, addr, len + 1
                     ));
  endfunction

  // oldest burst of a random id among those due, so order holds within an id
  function automatic int pick_due(input bit is_read);
    bit [2**ID_WIDTH-1:0] seen = '0;
    int candidates[$];
    int size = is_read ? reads.size() : writes_wait_resp.size();
    for (int i = 0; i < size; i++) begin
      burst_t burst = is_read ? reads[i] : writes_wait_resp[i];
      if (!seen[burst.id]) begin
        seen[burst.id] = 1'b1;
        if (burst.due <= cycle) candidates.push_back(i);
      end
      if (!reorder) break;
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic burst_t write_beat(input burst_t burst, input wbeat_t beat);
    longint unsigned key = (burst.addr >> LineShift) + burst.beat;
    bit expect_last = (burst.beat == burst.len);
    if (beat.last != expect_last)
      protocol_error(
          $sformatf(
          "wlast %0d on beat %0d of %0d at %h", beat.last, burst.beat, burst.len + 1, burst.addr));
    if (burst.resp == RespOkay || burst.lands) begin
      line_t line = storage.exists(key) ? storage[key] : '0;
      for (int b = 0; b < LineBytes; b++) if (beat.strb[b]) line[8*b+:8] = beat.data[8*b+:8];
      storage[key] = line;
    end
    burst.beat++;
    return burst;
  endfunction

  // drop everything in flight
  task automatic drop_all();
    dropped_at_reset += outstanding();
    reads.delete();
    writes_wait_data.delete();
    writes_wait_resp.delete();
    early_beats.delete();
    r_active = 1'b0;
  endtask

  always @(posedge clk or negedge rst_n) begin
    burst_t burst;
    burst_t done;
    int pick;
    longint unsigned beat_addr;
    bit [1:0] beat_resp;
    if (!rst_n) begin
      drop_all();
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      bvalid <= 1'b0;
      rvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
    end else begin
      cycle++;
      stat_cycles++;

      // read address
      if (arvalid && arready) begin
        burst.id = arid;
        burst.addr = araddr;
        burst.len = arlen;
        burst.due = cycle + draw_latency(read_latency_mean, read_latency_spread);
        burst.beat = 0;
        burst.lands = 1'b0;
        burst.hold = 0;
        burst.serial = read_serial++;
        check_request("read", araddr, arlen, arsize, arburst);
        foreach (read_delays[i])
        if (araddr < read_delays[i].hi && read_delays[i].lo < araddr + (arlen + 1) * LineBytes)
          burst.due += read_delay_cycles[i];
        burst.resp = RespOkay;
        if (read_fail_countdown != 0) begin
          read_fail_countdown--;
          if (read_fail_countdown == 0) burst.resp = read_fail_resp;
        end
        if (burst.resp != RespOkay || range_resp(
                1'b1, araddr, araddr + (arlen + 1) * LineBytes
            ) != RespOkay)
          read_errors_sent++;
        reads.push_back(burst);
        read_bursts++;
        if (reads.size() > max_reads_outstanding) max_reads_outstanding = reads.size();
      end
      arready <= !stall(ar_stall_pct);

      // write address
      if (awvalid && awready) begin
        burst.id = awid;
        burst.addr = awaddr;
        burst.len = awlen;
        burst.due = 0;
        burst.beat = 0;
        burst.serial = write_serial++;
        check_request("write", awaddr, awlen, awsize, awburst);
        burst.hold = 0;
        foreach (write_delays[i])
        if (awaddr < write_delays[i].hi &&
            write_delays[i].lo < awaddr + (awlen + 1) * LineBytes &&
            (write_delays[i].count == 0 || write_delays[i].used < write_delays[i].count)) begin
          write_delays[i].used++;
          burst.hold += write_delays[i].cycles;
        end
        pick = write_error_at(awaddr, awaddr + (awlen + 1) * LineBytes);
        if (pick >= 0 && write_errors[pick].passed < write_errors[pick].skip) begin
          write_errors[pick].passed++;
          pick = -1;
        end
        burst.resp = pick < 0 ? RespOkay : write_errors[pick].resp;
        burst.lands = pick >= 0 && write_errors[pick].lands;
        if (pick >= 0) write_errors[pick].used++;
        if (write_fail_countdown != 0) begin
          write_fail_countdown--;
          if (write_fail_countdown == 0) begin
            burst.resp  = write_fail_resp;
            burst.lands = 1'b0;
          end
        end
        if (burst.resp != RespOkay) write_errors_sent++;
        writes_wait_data.push_back(burst);
        write_bursts++;
      end
      awready <= !stall(aw_stall_pct);

      // write data, beats ahead of their address wait in early_beats
      if (wvalid && wready) begin
        w_busy_cycles++;
        if (writes_wait_data.size() == 0) w_before_aw++;
        early_beats.push_back('{wdata, wstrb, wlast});
      end
      while (early_beats.size() != 0 && writes_wait_data.size() != 0) begin
        burst = write_beat(writes_wait_data[0], early_beats.pop_front());
        writes_wait_data[0] = burst;
        if (burst.beat > burst.len) begin
          done = writes_wait_data.pop_front();
          done.due = cycle + draw_latency(write_latency_mean, write_latency_spread) + done.hold;
          writes_wait_resp.push_back(done);
        end
      end
      if (writes_wait_data.size() + writes_wait_resp.size() > max_writes_outstanding)
        max_writes_outstanding = writes_wait_data.size() + writes_wait_resp.size();
      wready <= !stall(w_stall_pct);

      // write response
      if (!bvalid || bready) begin
        pick = stall(b_gap_pct) ? -1 : pick_due(1'b0);
        if (pick >= 0) begin
          done = writes_wait_resp[pick];
          writes_wait_resp.delete(pick);
          if (done.serial < last_write_served) reordered_writes++;
          last_write_served = done.serial;
          bvalid <= 1'b1;
          bid <= done.id;
          bresp <= done.resp;
        end else begin
          bvalid <= 1'b0;
        end
      end

      // read data, one burst at a time on the channel
      if (rvalid && rready) begin
        r_busy_cycles++;
        reads[r_index].beat++;
        if (reads[r_index].beat > reads[r_index].len) begin
          reads.delete(r_index);
          r_active = 1'b0;
        end
      end
      if (!rvalid || rready) begin
        if (!r_active && !stall(r_gap_pct)) begin
          r_index = pick_due(1'b1);
          if (r_index >= 0) begin
            r_active = 1'b1;
            if (reads[r_index].serial < last_read_served) reordered_reads++;
            last_read_served = reads[r_index].serial;
          end
        end
        if (r_active && !(reads[r_index].beat != 0 && stall(r_gap_pct))) begin
          burst = reads[r_index];
          rvalid <= 1'b1;
          rid <= burst.id;
          beat_addr = burst.addr + burst.beat * LineBytes;
          beat_resp = burst.resp != RespOkay ? burst.resp :
              range_resp(1'b1, beat_addr, beat_addr + LineBytes);
          rresp <= beat_resp;
          rlast <= burst.beat == burst.len;
          rdata <= (beat_resp == RespOkay) ? read_line(
              beat_addr
          ) : {(DATA_WIDTH / 32) {32'hDEAD_BEEF}};
        end else begin
          rvalid <= 1'b0;
        end
      end
    end
  end

  // manager side rules
  property hold_until_ready(valid, ready);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid;
  endproperty

  property stable_until_ready(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(
        payload
    );
  endproperty

  aw_hold :
  assert property (hold_until_ready(awvalid, awready));
  aw_stable :
  assert property (stable_until_ready(
      awvalid, awready, {awid, awaddr, awlen, awsize, awburst, awcache, awprot}
  ));
  w_hold :
  assert property (hold_until_ready(wvalid, wready));
  w_stable :
  assert property (stable_until_ready(wvalid, wready, {wdata, wstrb, wlast}));
  ar_hold :
  assert property (hold_until_ready(arvalid, arready));
  ar_stable :
  assert property (stable_until_ready(
      arvalid, arready, {arid, araddr, arlen, arsize, arburst, arcache, arprot}
  ));
  valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awvalid, wvalid, arvalid, bready, rready}
  ));

endmodule

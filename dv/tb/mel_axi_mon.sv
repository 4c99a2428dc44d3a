module mel_axi_mon (
    input logic clk,
    input logic rst_n,

    input logic         awvalid,
    input logic         awready,
    input logic [  3:0] awid,
    input logic [ 63:0] awaddr,
    input logic [  7:0] awlen,
    input logic [  3:0] awcache,
    input logic [  2:0] awprot,
    input logic         wvalid,
    input logic         wready,
    input logic [511:0] wdata,
    input logic [ 63:0] wstrb,
    input logic         wlast,
    input logic         bvalid,
    input logic         bready,
    input logic [  3:0] bid,
    input logic [  1:0] bresp,
    input logic         arvalid,
    input logic         arready,
    input logic [  3:0] arid,
    input logic [ 63:0] araddr,
    input logic [  7:0] arlen,
    input logic [  3:0] arcache,
    input logic [  2:0] arprot,
    input logic         rvalid,
    input logic         rready,
    input logic [  3:0] rid,
    input logic         rlast
);

  /* verilator lint_off WIDTHEXPAND */  // testbench arithmetic mixes 32- and 64-bit counters
  /* verilator lint_off WIDTHTRUNC */  // byte and field slices of 64-bit addresses are intended
  /* verilator lint_off BLKSEQ */  // behavioural bookkeeping is blocking, outputs use nonblocking
  /* verilator lint_off PROCASSINIT */  // testbench variables start from declared values
  /* verilator lint_off UNUSEDSIGNAL */  // monitors take whole channels and use part of them

  localparam int unsigned LineBytes = 64;
  localparam int unsigned NumRings = 4;
  localparam longint unsigned HeadBytes = 65536;
  localparam longint unsigned NormOffset = 32 * 65536;
  localparam logic [3:0] CacheBits = 4'b0011;
  localparam logic [1:0] CtxInvalid = 2'd0;

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    bit [3:0]        id;
    int unsigned     beats_seen;
    longint unsigned issued;
    bit [511:0]      data[$];
  } write_t;

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
  } read_t;

  // configuration from the host
  longint unsigned table_base = 0;
  longint unsigned table_entries = 0;
  longint unsigned sq_base[NumRings];
  longint unsigned sq_entries[NumRings];
  longint unsigned cq_base[NumRings];
  longint unsigned cq_entries[NumRings];

  // traffic state
  write_t awaiting_data[$];
  write_t awaiting_resp[16][$];
  read_t reads_open[16][$];
  bit [512+64:0] early_beats[$];
  int unsigned line_pending[longint unsigned];
  bit line_failed[longint unsigned];

  // guarded ring pages and the entries last written OKAY
  int guarded_page[longint unsigned];
  bit [511:0] acked_entry[int];
  longint unsigned acked_at[int];
  int unsigned guard_checks = 0;

  typedef struct {
    int              ctx;
    longint unsigned issued;
    longint unsigned at;
    bit [511:0]      data;
  } entry_write_t;

  // entry writes answered OKAY
  entry_write_t entry_history[$];

  // byte ranges where a test lets a read and a write of one address be outstanding at once
  longint unsigned shared_lo[$];
  longint unsigned shared_hi[$];
  int unsigned shared_hits = 0;

  // output scale words of E4M3 jobs, which are written with word strobes
  longint unsigned scale_lo[$];
  longint unsigned scale_hi[$];
  int unsigned scale_beats = 0;

  // results
  int unsigned violations = 0;
  int unsigned table_checks = 0;
  int unsigned desc_fetched[NumRings];
  int unsigned desc_fetch_count[int unsigned];
  int unsigned cycles_out_of_reset = 0;
  int unsigned record_acks[NumRings];
  int unsigned record_errors[NumRings];
  longint unsigned last_record_ack[NumRings];

  initial begin
    for (int n = 0; n < NumRings; n++) begin
      sq_entries[n]      = 0;
      cq_entries[n]      = 0;
      desc_fetched[n]    = 0;
      record_acks[n]     = 0;
      record_errors[n]   = 0;
      last_record_ack[n] = 0;
    end
  end

  function automatic void violation(input string what);
    violations++;
    $error("axi monitor: %s", what);
  endfunction

  task automatic set_table(input longint unsigned base, input longint unsigned entries);
    table_base = base;
    table_entries = entries;
  endtask

  task automatic set_sq(input int n, input longint unsigned base, input longint unsigned entries);
    sq_base[n] = base;
    sq_entries[n] = entries;
  endtask

  task automatic set_cq(input int n, input longint unsigned base, input longint unsigned entries);
    cq_base[n] = base;
    cq_entries[n] = entries;
  endtask

  // a fetched descriptor is claimed by exactly one record
  function automatic bit claim_descriptor(input int n, input int unsigned index);
    int unsigned key = n * 65536 + index;
    if (!desc_fetch_count.exists(key) || desc_fetch_count[key] == 0) return 1'b0;
    desc_fetch_count[key]--;
    return 1'b1;
  endfunction

  function automatic int unsigned unclaimed_descriptors();
    int unsigned count = 0;
    foreach (desc_fetch_count[key]) count += desc_fetch_count[key];
    return count;
  endfunction

  function automatic bit overlaps(input longint unsigned a, input int unsigned alen,
                                  input longint unsigned b, input int unsigned blen);
    return a < b + (blen + 1) * LineBytes && b < a + (alen + 1) * LineBytes;
  endfunction

  task automatic allow_shared(input longint unsigned lo, input longint unsigned hi);
    shared_lo.push_back(lo);
    shared_hi.push_back(hi);
  endtask

  task automatic clear_shared();
    shared_lo.delete();
    shared_hi.delete();
  endtask

  function automatic void add_scale_range(input longint unsigned lo, input longint unsigned hi);
    scale_lo.push_back(lo);
    scale_hi.push_back(hi);
  endfunction

  function automatic bit in_scales(input longint unsigned lo, input longint unsigned hi);
    foreach (scale_lo[i]) if (lo < scale_hi[i] && scale_lo[i] < hi) return 1'b1;
    return 1'b0;
  endfunction

  // every enabled byte lies in a whole enabled word of some job's output scales
  function automatic void check_scale_strobes(input longint unsigned addr,
                                              input bit [63:0] strobes);
    scale_beats++;
    for (int w = 0; w < 16; w++) begin
      bit [3:0] word = strobes[4*w+:4];
      if (word != 4'h0 && word != 4'hF) begin
        violation($sformatf("output scale write at %h strobes %h, part of word %0d", addr, strobes,
                            w));
        return;
      end
      if (word == 4'hF && !in_scales(addr + 4 * w, addr + 4 * w + 4)) begin
        violation($sformatf("output scale write at %h strobes %h, word %0d is no scale word", addr,
                            strobes, w));
        return;
      end
    end
  endfunction

  // the bytes two overlapping bursts have in common lie in one allowed range
  function automatic bit shared_ok(input longint unsigned a, input int unsigned alen,
                                   input longint unsigned b, input int unsigned blen);
    longint unsigned lo = a > b ? a : b;
    longint unsigned a_end = a + (alen + 1) * LineBytes;
    longint unsigned b_end = b + (blen + 1) * LineBytes;
    longint unsigned hi = a_end < b_end ? a_end : b_end;
    foreach (shared_lo[i])
    if (lo >= shared_lo[i] && hi <= shared_hi[i]) begin
      shared_hits++;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit in_table(input longint unsigned addr);
    return table_entries != 0 && addr >= table_base && addr < table_base + table_entries * 64;
  endfunction

  // every line of the head's selected state and normalizer must hold OKAY data
  function automatic void check_area(input longint unsigned entry_addr, input int head,
                                     input longint unsigned area, input bit dim128);
    int unsigned dim = dim128 ? 128 : 64;
    longint unsigned state = area + head * HeadBytes;
    longint unsigned norm = area + NormOffset + head * 512;
    int unsigned bad = 0;
    longint unsigned first_bad = 0;
    for (
        longint unsigned line = state / LineBytes;
        line < (state + dim * dim * 4) / LineBytes;
        line++
    ) begin
      if ((line_pending.exists(
              line
          ) && line_pending[line] != 0) || (line_failed.exists(
              line
          ) && line_failed[line])) begin
        if (bad == 0) first_bad = line * LineBytes;
        bad++;
      end
    end
    for (
        longint unsigned line = norm / LineBytes; line < (norm + dim * 4 + 63) / LineBytes; line++
    ) begin
      if ((line_pending.exists(
              line
          ) && line_pending[line] != 0) || (line_failed.exists(
              line
          ) && line_failed[line])) begin
        if (bad == 0) first_bad = line * LineBytes;
        bad++;
      end
    end
    if (bad != 0)
      violation($sformatf(
                "table entry at %h selects head %0d in area %h with %0d lines not written OKAY, first at %h",
                entry_addr,
                head,
                area,
                bad,
                first_bad
                ));
  endfunction

  function automatic int unsigned entry_cur(input bit [511:0] entry, input int head);
    if (entry[215:212] == 0) return entry[128+head];
    return head < 8 ? entry[128+4*head+:4] : entry[288+4*(head-8)+:4];
  endfunction

  function automatic int unsigned entry_run(input bit [511:0] entry, input int head);
    return entry[215:212] == 0 ? 0 : entry[384+4*head+:4];
  endfunction

  function automatic longint unsigned entry_area(input bit [511:0] entry, input int unsigned slot);
    if (entry[215:212] == 0) return slot[0] ? entry[127:64] : entry[63:0];
    return entry[63:0] + slot * longint'(entry[95:64]);
  endfunction

  // area of a run position
  function automatic longint unsigned named_area(input bit [511:0] entry, input int head,
                                                 input int unsigned back);
    int unsigned areas = entry[215:212] == 0 ? 2 : entry[215:212];
    return entry_area(entry, (entry_cur(entry, head) + areas - back % areas) % areas);
  endfunction

  function automatic void check_entry(input longint unsigned addr, input bit [511:0] entry);
    bit [31:0] fresh = entry[191:160];
    bit [1:0] state = entry[193:192];
    int unsigned heads = entry[205:200];
    bit dim128 = entry[208];
    table_checks++;
    if (state == CtxInvalid) return;
    for (int h = 0; h < heads && h < 32; h++)
    if (!fresh[h])
      for (int unsigned back = 0; back <= entry_run(entry, h); back++)
        check_area(addr, h, named_area(entry, h, back), dim128);
  endfunction

  function automatic void guard_ring(input int ctx, input longint unsigned base,
                                   input longint unsigned bytes);
    for (longint unsigned page = base / 4096; page < (base + bytes + 4095) / 4096; page++)
      guarded_page[page] = ctx;
  endfunction

  function automatic void clear_guards();
    guarded_page.delete();
  endfunction

  // bytes named by an entry
  function automatic bit names(input bit [511:0] entry, input longint unsigned addr,
                               input longint unsigned bytes);
    int unsigned dim = entry[208] ? 128 : 64;
    if (entry[193:192] == CtxInvalid) return 1'b0;
    for (int h = 0; h < entry[205:200] && h < 32; h++) begin
      if (entry[160+h]) continue;
      for (int unsigned back = 0; back <= entry_run(entry, h); back++) begin
        longint unsigned area = named_area(entry, h, back);
        longint unsigned state = area + h * HeadBytes;
        longint unsigned norm = area + NormOffset + h * 512;
        if ((addr < state + dim * dim * 4 && state < addr + bytes) ||
            (addr < norm + dim * 4 && norm < addr + bytes))
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A state write may go only where neither the entry in memory nor the one the engine holds
  // names a state, which for a job that cuts a run means after its write-ahead has returned.
  function automatic void guard_write(input longint unsigned addr, input int unsigned len);
    longint unsigned bytes = (len + 1) * LineBytes;
    int ctx;
    bit [511:0] in_memory;
    if (!guarded_page.exists(addr / 4096)) return;
    ctx = guarded_page[addr/4096];
    in_memory = tb_top.mem.read_line(table_base + 64 * ctx);
    guard_checks++;
    if (names(in_memory, addr, bytes))
      violation($sformatf("write at %h into an area that the entry of ctx %0d in memory names",
                          addr, ctx));
    else if (acked_entry.exists(ctx) && names(acked_entry[ctx], addr, bytes))
      violation($sformatf("write at %h into an area that ctx %0d named at its last entry write",
                          addr, ctx));
  endfunction

  function automatic void mark_lines(input write_t write, input bit [1:0] resp);
    for (longint unsigned i = 0; i <= write.len; i++) begin
      longint unsigned line = write.addr / LineBytes + i;
      if (line_pending.exists(line) && line_pending[line] != 0) line_pending[line]--;
      line_failed[line] = resp != 2'b00;
    end
  endfunction

  // every write in flight is lost with the reset, so its lines count as failed
  function automatic void drop_all();
    foreach (awaiting_data[i]) mark_lines(awaiting_data[i], 2'b10);
    for (int id = 0; id < 16; id++) begin
      for (int i = 0; i < awaiting_resp[id].size(); i++) mark_lines(awaiting_resp[id][i], 2'b10);
      awaiting_resp[id].delete();
      reads_open[id].delete();
    end
    awaiting_data.delete();
    early_beats.delete();
    desc_fetch_count.delete();
    acked_entry.delete();
    acked_at.delete();
  endfunction

  function automatic void take_beat(input bit [511:0] data, input bit [63:0] strobes,
                                    input bit last);
    write_t write = awaiting_data[0];
    bit is_record = write.id < NumRings;
    longint unsigned addr = write.addr + write.beats_seen * LineBytes;
    if (is_record) begin
      if (strobes != 64'hFFFF && strobes != 64'hFFFF << 16 && strobes != 64'hFFFF << 32 &&
          strobes != 64'hFFFF << 48)
        violation($sformatf("record write at %h strobes %h", write.addr, strobes));
    end else if (in_scales(addr, addr + LineBytes)) check_scale_strobes(addr, strobes);
    else if (strobes != '1) violation($sformatf("write at %h strobes %h", addr, strobes));
    if (last != (write.beats_seen == write.len))
      violation($sformatf("wlast %0d on beat %0d of write at %h", last, write.beats_seen, write.addr
                ));
    if (in_table(addr)) write.data.push_back(data);
    write.beats_seen++;
    if (write.beats_seen > write.len) begin
      void'(awaiting_data.pop_front());
      awaiting_resp[write.id].push_back(write);
    end else awaiting_data[0] = write;
  endfunction

  function automatic void count_descriptors(input longint unsigned base, input int unsigned len);
    for (int n = 0; n < NumRings; n++) begin
      if (sq_entries[n] == 0) continue;
      for (int unsigned beat = 0; beat <= len; beat++) begin
        longint unsigned addr = base + beat * LineBytes;
        if (addr >= sq_base[n] && addr < sq_base[n] + sq_entries[n] * 64) begin
          int unsigned index = int'((addr - sq_base[n]) / 64);
          desc_fetched[n]++;
          if (desc_fetch_count.exists(n * 65536 + index)) desc_fetch_count[n*65536+index]++;
          else desc_fetch_count[n*65536+index] = 1;
        end
      end
    end
  endfunction

  function automatic void open_write(input longint unsigned addr, input int unsigned len,
                                     input bit [3:0] id);
    write_t write;
    write.addr = addr;
    write.len = len;
    write.id = id;
    write.beats_seen = 0;
    write.issued = tb_top.cycle;
    for (longint unsigned i = 0; i <= len; i++) begin
      longint unsigned line = addr / LineBytes + i;
      if (line_pending.exists(line)) line_pending[line]++;
      else line_pending[line] = 1;
    end
    awaiting_data.push_back(write);
  endfunction

  // from the second edge of a reset, since a start with the reset already low clears the
  // engine only at the first rising edge
  logic rst_seen = 1'b0;
  always @(posedge clk) begin
    rst_seen <= !rst_n;
    if (!rst_n && rst_seen && (awvalid || wvalid || arvalid))
      violation("manager valid asserted in reset");
  end

  always @(posedge clk or negedge rst_n) begin
    write_t write;
    read_t read;
    bit [512+64:0] beat;
    if (!rst_n) begin
      drop_all();
      cycles_out_of_reset = 0;
    end else begin
      cycles_out_of_reset++;

      if (cycles_out_of_reset > 3 && !(rready && bready))
        violation("rready or bready low outside reset");

      // read address
      if (arvalid && arready) begin
        if (arcache != CacheBits || arprot != 3'd0)
          violation($sformatf("read at %h with cache %b prot %b", araddr, arcache, arprot));
        if (arid < NumRings) violation($sformatf("read at %h on record id %0d", araddr, arid));
        for (int id = 0; id < 16; id++)
        for (int i = 0; i < awaiting_resp[id].size(); i++)
        if (overlaps(araddr, arlen, awaiting_resp[id][i].addr, awaiting_resp[id][i].len) &&
            !shared_ok(araddr, arlen, awaiting_resp[id][i].addr, awaiting_resp[id][i].len))
          violation(
              $sformatf(
              "read at %h while a write at %h is outstanding", araddr, awaiting_resp[id][i].addr));
        foreach (awaiting_data[i])
        if (overlaps(araddr, arlen, awaiting_data[i].addr, awaiting_data[i].len) &&
            !shared_ok(araddr, arlen, awaiting_data[i].addr, awaiting_data[i].len))
          violation($sformatf(
                    "read at %h while a write at %h is outstanding", araddr, awaiting_data[i].addr
                    ));
        count_descriptors(araddr, arlen);
        read.addr = araddr;
        read.len  = arlen;
        reads_open[arid].push_back(read);
      end

      // write address
      if (awvalid && awready) begin
        if (awcache != CacheBits || awprot != 3'd0)
          violation($sformatf("write at %h with cache %b prot %b", awaddr, awcache, awprot));
        if (awid < NumRings) begin
          if (cq_entries[awid] != 0 && (awaddr < cq_base[awid] ||
                                        awaddr >= cq_base[awid] + cq_entries[awid] * 16))
            violation($sformatf("record id %0d writes %h outside its ring", awid, awaddr));
          if (awlen != 0)
            violation($sformatf("record write at %h of %0d beats", awaddr, awlen + 1));
        end
        for (int id = 0; id < 16; id++)
        for (int i = 0; i < reads_open[id].size(); i++)
        if (overlaps(awaddr, awlen, reads_open[id][i].addr, reads_open[id][i].len) &&
            !shared_ok(awaddr, awlen, reads_open[id][i].addr, reads_open[id][i].len))
          violation($sformatf(
                    "write at %h while a read at %h is outstanding", awaddr, reads_open[id][i].addr
                    ));
        if (awid >= NumRings && !in_table(awaddr)) guard_write(awaddr, awlen);
        open_write(awaddr, awlen, awid);
      end

      // write data
      if (wvalid && wready) early_beats.push_back({wlast, wstrb, wdata});
      while (early_beats.size() != 0 && awaiting_data.size() != 0) begin
        beat = early_beats.pop_front();
        take_beat(beat[511:0], beat[575:512], beat[576]);
      end

      // write response, then the table-entry check on its acknowledgement
      if (bvalid && bready) begin
        if (awaiting_resp[bid].size() == 0)
          violation($sformatf("write response on id %0d with no write", bid));
        else begin
          write = awaiting_resp[bid].pop_front();
          mark_lines(write, bresp);
          if (bid < NumRings) begin
            if (bresp == 2'b00) record_acks[bid]++;
            else record_errors[bid]++;
            last_record_ack[bid] = tb_top.cycle;
          end
          if (bresp == 2'b00 && in_table(write.addr))
            foreach (write.data[i]) begin
              automatic int ctx = int'((write.addr + i * LineBytes - table_base) / 64);
              check_entry(write.addr + i * LineBytes, write.data[i]);
              acked_entry[ctx] = write.data[i];
              acked_at[ctx] = tb_top.cycle;
              entry_history.push_back('{ctx, write.issued, tb_top.cycle, write.data[i]});
              if (entry_history.size() > 4096) void'(entry_history.pop_front());
            end
        end
      end

      // read data
      if (rvalid && rready && rlast) begin
        if (reads_open[rid].size() == 0)
          violation($sformatf("read data on id %0d with no read", rid));
        else void'(reads_open[rid].pop_front());
      end
    end
  end

endmodule

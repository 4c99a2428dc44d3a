module mel_spill_check (
    input logic clk,
    input logic rst_n,

    input logic         awvalid,
    input logic         awready,
    input logic [  3:0] awid,
    input logic [ 63:0] awaddr,
    input logic [  7:0] awlen,
    input logic         wvalid,
    input logic         wready,
    input logic [511:0] wdata
);

  /* verilator lint_off WIDTHEXPAND */  // testbench arithmetic mixes 32- and 64-bit counters
  /* verilator lint_off WIDTHTRUNC */  // byte and field slices of 64-bit addresses are intended
  /* verilator lint_off BLKSEQ */  // behavioural bookkeeping is blocking, outputs use nonblocking
  /* verilator lint_off PROCASSINIT */  // testbench variables start from declared values
  /* verilator lint_off UNUSEDSIGNAL */  // monitors take whole channels and use part of them
  import mel_model_dpi::*;
  import mel_tb_pkg::CodeOk;
  import mel_tb_pkg::CodeTableWrite;

  localparam int unsigned LineBytes = 64;
  localparam int unsigned NumRings = 4;
  localparam longint unsigned HeadBytes = 65536;
  localparam longint unsigned NormOffset = 32 * 65536;
  localparam int unsigned PrintLimit = 4;

  typedef struct {
    longint unsigned seq;
    longint unsigned addr;
    int unsigned     len;
  } burst_t;

  typedef struct {
    longint unsigned seq;
    bit              known;
    int unsigned     tag;
  } entry_t;

  typedef struct {
    longint unsigned seq;
    longint unsigned addr;
    int unsigned     beats;
  } table_write_t;

  bit active = 1'b0;

  // write addresses in issue order, table writes waiting for their data
  longint unsigned aw_seq = 0;
  bit is_table[$];
  table_write_t table_open[$];
  int unsigned beats_left[$];
  bit [511:0] beats[$];

  // entry writes and ring bursts of each context since the last reset
  entry_t entries[int][$];
  burst_t bursts[int][$];

  // results
  int unsigned next_record = 0;
  int unsigned jobs_checked = 0;
  int unsigned ab_jobs = 0;
  int unsigned other_code = 0;
  int unsigned failures = 0;
  longint unsigned lines_checked = 0;
  int unsigned areas_seen[int unsigned];

  function automatic bit in_table(input longint unsigned addr);
    return host.num_ctx != 0 && addr >= host.table_base &&
        addr < host.table_base + 64 * longint'(host.num_ctx);
  endfunction

  function automatic void fail(input string what);
    failures++;
    if (failures <= 20) host.fail({"spills: ", what});
    else host.errors++;
  endfunction

  // address and data
  function automatic void take_address(input longint unsigned addr, input int unsigned len,
                                       input bit [3:0] id);
    aw_seq++;
    beats_left.push_back(len + 1);
    is_table.push_back(id >= NumRings && in_table(addr));
    if (is_table[$]) begin
      table_open.push_back('{aw_seq, addr, 0});
      for (int unsigned beat = 0; beat <= len; beat++)
        entries[int'((addr + beat * LineBytes - host.table_base) / 64)].push_back('{aw_seq, 0, 0});
    end else if (id >= NumRings && tb_top.mon.guarded_page.exists(addr / 4096))
      bursts[tb_top.mon.guarded_page[addr/4096]].push_back('{aw_seq, addr, len});
  endfunction

  function automatic void take_beat(input bit [511:0] data);
    if (is_table[0]) begin
      table_write_t write = table_open[0];
      int ctx = int'((write.addr + write.beats * LineBytes - host.table_base) / 64);
      for (int i = entries[ctx].size() - 1; i >= 0; i--)
      if (entries[ctx][i].seq == write.seq) begin
        entries[ctx][i].known = 1'b1;
        entries[ctx][i].tag   = data[255:224];
        break;
      end
      table_open[0].beats++;
    end
    beats_left[0]--;
    if (beats_left[0] == 0) begin
      if (is_table[0]) void'(table_open.pop_front());
      void'(beats_left.pop_front());
      void'(is_table.pop_front());
    end
  endfunction

  // one job against the areas the model wrote
  function automatic void check_job(input int unsigned tag);
    int unsigned words[16];
    int unsigned fields[4];
    bit [511:0] entry;
    int ctx;
    int unsigned head0;
    int unsigned heads;
    int unsigned writes;
    int unsigned areas;
    int unsigned state_total;
    int unsigned norm_total;
    longint unsigned base;
    longint unsigned span;
    longint unsigned commit_seq = 0;
    longint unsigned start_seq = 0;
    int unsigned hits[longint unsigned];
    bit wanted[longint unsigned];
    int unsigned printed = 0;
    string what;

    if (mel_model_job_spills(tag, words, fields) == 0) return;
    if (!(host.record_code[tag] inside {CodeOk, CodeTableWrite})) begin
      other_code++;
      return;
    end
    for (int w = 0; w < 16; w++) entry[32*w+:32] = words[w];
    ctx = int'(fields[0]);
    head0 = fields[1];
    heads = fields[2];
    writes = fields[3];
    areas = entry[215:212];
    state_total = (entry[208] ? 128 * 128 * 4 : 64 * 64 * 4) / LineBytes;
    norm_total = (entry[208] ? 128 * 4 : 64 * 4) / LineBytes;
    what = $sformatf("job %0d ctx %0d", tag, ctx);

    // commit write, found by the job's host tag, and the entry write before it
    foreach (entries[ctx][i])
    if (entries[ctx][i].known && entries[ctx][i].tag == tag) begin
      commit_seq = entries[ctx][i].seq;
      break;
    end
    if (commit_seq == 0) begin
      fail($sformatf("%s: no entry write carries its host tag", what));
      return;
    end
    foreach (entries[ctx][i]) if (entries[ctx][i].seq < commit_seq) start_seq = entries[ctx][i].seq;

    if (areas == 0) ab_jobs++;
    else begin
      base = entry[63:0];
      span = areas * longint'(entry[95:64]);
      foreach (bursts[ctx][i])
      if (bursts[ctx][i].seq > start_seq && bursts[ctx][i].seq < commit_seq &&
          bursts[ctx][i].addr >= base && bursts[ctx][i].addr < base + span)
        for (int unsigned beat = 0; beat <= bursts[ctx][i].len; beat++) begin
          longint unsigned line = bursts[ctx][i].addr + beat * LineBytes;
          hits[line] = hits.exists(line) ? hits[line] + 1 : 1;
        end

      // areas cur+1 to cur+W of every head of the job, each line once
      for (int unsigned h = head0; h < head0 + heads; h++) begin
        int unsigned written = 0;
        for (int unsigned i = 1; i <= writes; i++) begin
          int unsigned slot = (tb_top.mon.entry_cur(entry, h) + i) % areas;
          longint unsigned state = tb_top.mon.entry_area(entry, slot) + h * HeadBytes;
          longint unsigned norm = tb_top.mon.entry_area(entry, slot) + NormOffset + h * 512;
          int unsigned state_lines = 0;
          int unsigned norm_lines = 0;
          int unsigned repeats = 0;
          for (int unsigned n = 0; n < state_total + norm_total; n++) begin
            longint unsigned line = n < state_total ? state + n * LineBytes :
                                                      norm + (n - state_total) * LineBytes;
            wanted[line] = 1'b1;
            if (!hits.exists(line)) continue;
            if (n < state_total) state_lines++;
            else norm_lines++;
            if (hits[line] > 1) repeats++;
          end
          lines_checked += state_total + norm_total;
          if (state_lines != 0 || norm_lines != 0) written++;
          if ((state_lines != state_total || norm_lines != norm_total || repeats != 0) &&
              printed++ < PrintLimit)
            fail($sformatf({"%s head %0d area %0d (cur+%0d of %0d): %0d of %0d state lines and ",
                            "%0d of %0d z lines written, %0d more than once"}, what, h, slot, i,
                           writes, state_lines, state_total, norm_lines, norm_total, repeats));
        end
        areas_seen[written] = areas_seen.exists(written) ? areas_seen[written] + 1 : 1;
      end

      // anything else in the ring
      foreach (hits[line])
      if (!wanted.exists(line) && printed++ < PrintLimit)
        fail($sformatf("%s: write at %h (area %0d, offset %h), outside the areas cur+1 to cur+%0d",
                       what, line, (line - base) / entry[95:64], (line - base) % entry[95:64],
                       writes));
      jobs_checked++;
    end

    // nothing before the commit is needed again
    while (entries[ctx].size() != 0 && entries[ctx][0].seq < commit_seq)
      void'(entries[ctx].pop_front());
    while (bursts[ctx].size() != 0 && bursts[ctx][0].seq < commit_seq)
      void'(bursts[ctx].pop_front());
  endfunction

  // A record is written after its commit write has returned, so the commit is always logged
  // before the host takes the record.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      is_table.delete();
      table_open.delete();
      beats_left.delete();
      beats.delete();
      entries.delete();
      bursts.delete();
    end else if (active) begin
      if (awvalid && awready) take_address(awaddr, awlen, awid);
      if (wvalid && wready) beats.push_back(wdata);
      while (beats.size() != 0 && beats_left.size() != 0) take_beat(beats.pop_front());
      while (next_record < host.completion_order.size()) begin
        check_job(host.completion_order[next_record]);
        next_record++;
      end
    end
  end

  task automatic start();
    active = 1'b1;
    next_record = host.completion_order.size();
  endtask

  task automatic report(input string name);
    string seen = "";
    foreach (areas_seen[n]) seen = {seen, $sformatf(" %0d with %0d,", areas_seen[n], n)};
    $display("%s: %0d ring jobs checked for their state and z writes (%0d lines), %0d A/B jobs",
             name, jobs_checked, lines_checked, ab_jobs);
    $display("%s: heads by areas written:%s", name, seen.substr(0, seen.len() - 2));
    if (other_code != 0)
      $display("%s: %0d jobs the model ran with a record code other than OK or TABLE_WRITE", name,
               other_code);
    if (jobs_checked == 0) fail("no ring job was checked");
  endtask

endmodule

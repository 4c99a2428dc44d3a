module mel_tests_mig;

  /* verilator lint_off WIDTHEXPAND */  // testbench arithmetic mixes 32- and 64-bit counters
  /* verilator lint_off WIDTHTRUNC */  // byte and field slices of 64-bit addresses are intended
  /* verilator lint_off BLKSEQ */  // behavioural bookkeeping is blocking, outputs use nonblocking
  /* verilator lint_off PROCASSINIT */  // testbench variables start from declared values
  /* verilator lint_off UNUSEDSIGNAL */  // monitors take whole channels and use part of them
  import mel_model_dpi::*;
  import mel_tb_pkg::*;

  localparam bit [31:0] Eps = 32'h3586_37BD;
  localparam int FmapElu1 = 2;
  localparam int GateScalar = 1;
  localparam int GateVector = 2;
  localparam bit [1:0] RespSlvErr = 2'b10;
  localparam longint unsigned HeadBytes = 65536;
  localparam longint unsigned NormOffset = 32 * 65536;
  localparam longint unsigned AreaBytes = NormOffset + 32 * 512;
  localparam bit [15:0] RegStatus = 16'h00C;
  localparam bit [15:0] RegCmd = 16'h300;
  localparam bit [15:0] RegCmdPost = 16'h31C;

  string command = "reset";
  bit [1:0] resp = RespSlvErr;
  int unsigned iterations = 16;

  initial begin
    int unsigned value;
    void'($value$plusargs("cmd=%s", command));
    void'($value$plusargs("iterations=%d", iterations));
    if ($value$plusargs("resp=%d", value)) resp = 2'(value);
  end

  function automatic bit selected(input string test);
    return tests.selected(test);
  endfunction

  function automatic bit [31:0] param();
    return host.param0(tests.is128(), FmapElu1, GateScalar, 1'b1);
  endfunction

  function automatic bit [31:0] unused_heads(input int heads);
    return heads >= 32 ? '0 : 32'hFFFF_FFFF << heads;
  endfunction

  function automatic int unsigned head_lines();
    return (tests.dim * tests.dim * 4 + tests.dim * 4) / 64;
  endfunction

  // copy writes into one destination range and the table write of one entry, from the ports
  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
  } burst_t;

  burst_t open_writes[16][$];
  longint unsigned watch_lo = 0;
  longint unsigned watch_hi = 0;
  longint unsigned watch_entry = '1;
  int unsigned copy_lines_issued = 0;
  int unsigned copy_lines_ok = 0;
  int unsigned copy_lines_failed = 0;
  longint unsigned last_copy_ok = 0;
  int unsigned table_writes = 0;
  longint unsigned table_aw_cycle = 0;
  longint unsigned table_b_cycle = 0;

  always @(posedge tb_top.clk or negedge tb_top.rst_n) begin
    if (!tb_top.rst_n) begin
      for (int id = 0; id < 16; id++) open_writes[id].delete();
    end else begin
      if (tb_top.m_axi_awvalid && tb_top.m_axi_awready) begin
        burst_t burst;
        burst.addr  = tb_top.m_axi_awaddr;
        burst.beats = tb_top.m_axi_awlen + 1;
        open_writes[tb_top.m_axi_awid].push_back(burst);
        if (burst.addr >= watch_lo && burst.addr < watch_hi) copy_lines_issued += burst.beats;
        if (burst.addr == watch_entry) begin
          table_writes++;
          table_aw_cycle = tb_top.cycle;
        end
      end
      if (tb_top.m_axi_bvalid && tb_top.m_axi_bready && open_writes[tb_top.m_axi_bid].size() != 0)
      begin
        burst_t burst;
        burst = open_writes[tb_top.m_axi_bid].pop_front();
        if (burst.addr >= watch_lo && burst.addr < watch_hi) begin
          if (tb_top.m_axi_bresp == 2'b00) begin
            copy_lines_ok += burst.beats;
            last_copy_ok = tb_top.cycle;
          end else copy_lines_failed += burst.beats;
        end
        if (burst.addr == watch_entry) table_b_cycle = tb_top.cycle;
      end
    end
  end

  function automatic void watch(input int ctx, input longint unsigned new_area);
    watch_lo = new_area;
    watch_hi = new_area + AreaBytes;
    watch_entry = host.table_base + 64 * ctx;
    copy_lines_issued = 0;
    copy_lines_ok = 0;
    copy_lines_failed = 0;
    table_writes = 0;
    table_aw_cycle = 0;
    table_b_cycle = 0;
  endfunction

  // reads and writes that touch the areas of one context, against the spans it may use
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
  } span_t;

  span_t guard_areas[$];
  span_t guard_reads[$];
  span_t guard_writes[$];
  bit guard_on = 1'b0;
  int unsigned guard_read_lines = 0;
  int unsigned guard_write_lines = 0;
  int unsigned guard_faults = 0;
  longint unsigned guard_aw[16][$];
  int unsigned guard_aw_beats[16][$];
  bit guard_written[longint unsigned];

  function automatic bit in_spans(input longint unsigned addr, input span_t spans[$]);
    foreach (spans[i]) if (addr >= spans[i].lo && addr < spans[i].hi) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void guard_burst(input bit write, input longint unsigned addr,
                                      input int unsigned beats);
    for (int unsigned beat = 0; beat < beats; beat++) begin
      longint unsigned line = addr + 64 * beat;
      if (!in_spans(line, guard_areas)) continue;
      if (write) guard_write_lines++;
      else guard_read_lines++;
      if (write ? !in_spans(line, guard_writes) : !in_spans(line, guard_reads)) begin
        guard_faults++;
        if (guard_faults <= 10)
          host.fail($sformatf("%s of line %h is outside the spans the engine may %s",
                              write ? "write" : "read", line, write ? "write" : "read"));
      end
    end
  endfunction

  // write responses are paired with their addresses from reset on, so that a response to a
  // write issued before the MIGRATE is never taken for a copy write
  always @(posedge tb_top.clk) begin
    if (!tb_top.rst_n) begin
      for (int id = 0; id < 16; id++) begin
        guard_aw[id].delete();
        guard_aw_beats[id].delete();
      end
    end else begin
      if (guard_on && tb_top.m_axi_arvalid && tb_top.m_axi_arready)
        guard_burst(1'b0, tb_top.m_axi_araddr, tb_top.m_axi_arlen + 1);
      if (tb_top.m_axi_awvalid && tb_top.m_axi_awready) begin
        if (guard_on) guard_burst(1'b1, tb_top.m_axi_awaddr, tb_top.m_axi_awlen + 1);
        guard_aw[tb_top.m_axi_awid].push_back(tb_top.m_axi_awaddr);
        guard_aw_beats[tb_top.m_axi_awid].push_back(tb_top.m_axi_awlen + 1);
      end
      if (tb_top.m_axi_bvalid && tb_top.m_axi_bready && guard_aw[tb_top.m_axi_bid].size() != 0)
      begin
        automatic longint unsigned addr = guard_aw[tb_top.m_axi_bid].pop_front();
        automatic int unsigned beats = guard_aw_beats[tb_top.m_axi_bid].pop_front();
        if (tb_top.m_axi_bresp == 2'b00)
          for (int unsigned beat = 0; beat < beats; beat++)
          if (in_spans(addr + 64 * beat, guard_writes)) guard_written[addr+64*beat] = 1'b1;
      end
    end
  end

  // selected areas in device memory against the model's last committed state
  function automatic void compare_area(input string what, input longint unsigned seen_addr,
                                       input longint unsigned model_addr,
                                       input longint unsigned bytes);
    for (longint unsigned offset = 0; offset < bytes; offset += 4) begin
      bit [31:0] seen = tb_top.mem.read32(seen_addr + offset);
      bit [31:0] expected = mel_model_mem_read32(model_addr + offset);
      host.words_compared++;
      if (seen != expected) host.mismatch(what, seen_addr + offset, expected, seen);
    end
  endfunction

  function automatic void check_ctx(input int ctx, input string what);
    longint unsigned entry = host.table_base + 64 * ctx;
    bit [511:0] seen = tb_top.mem.read_line(entry);
    bit [511:0] expected;
    int unsigned dim;
    for (int w = 0; w < 16; w++) expected[32*w+:32] = mel_model_mem_read32(entry + 4 * w);
    if (seen != expected)
      host.fail($sformatf("%s: ctx %0d table entry\n  seen     %h\n  expected %h", what, ctx,
                          seen, expected));
    dim = expected[208] ? 128 : 64;
    for (int h = 0; h < expected[205:200] && h < 32; h++) begin
      longint unsigned seen_area = seen[128+h] ? seen[127:64] : seen[63:0];
      longint unsigned model_area = expected[128+h] ? expected[127:64] : expected[63:0];
      if (expected[160+h]) continue;
      compare_area($sformatf("%s ctx %0d head %0d state", what, ctx, h), seen_area + h * HeadBytes,
                   model_area + h * HeadBytes, dim * dim * 4);
      compare_area($sformatf("%s ctx %0d head %0d z", what, ctx, h),
                   seen_area + NormOffset + h * 512, model_area + NormOffset + h * 512, dim * 4);
    end
  endfunction

  task automatic expect_code(input int unsigned tag, input bit [7:0] code);
    host.outstanding[tag].expect_code = code;
  endtask

  // new areas for the context, then the MIGRATE
  task automatic migrate(input int ctx, input int cq, output longint unsigned new_area,
                         input bit watched = 1'b1);
    host.contexts[ctx].area_a = host.alloc(AreaBytes, 4096);
    host.contexts[ctx].area_b = host.alloc(AreaBytes, 4096);
    new_area = host.contexts[ctx].area_a;
    if (watched) watch(ctx, new_area);
    host.post_cmd(CmdMigrate, ctx, cq);
  endtask

  // a command whose registers are written ahead, so that only CMD_POST is timed
  task automatic stage_cmd(input bit [3:0] op, input int ctx, input bit [5:0] heads,
                           output job_t job);
    job.is_cmd = 1'b1;
    foreach (job.words[i]) job.words[i] = 0;
    job.tag = host.next_tag++;
    job.ctx = ctx;
    job.ring = 0;
    job.slot = 0;
    job.may_abort = 1'b0;
    job.expect_code = -1;
    job.skip_entry = 1'b0;
    job.unchecked = 1'b0;
    job.words[0] = ctx;
    job.words[1] = host.contexts[ctx].area_a[31:0];
    job.words[2] = host.contexts[ctx].area_a[63:32];
    job.words[3] = host.contexts[ctx].area_b[31:0];
    job.words[4] = host.contexts[ctx].area_b[63:32];
    job.words[5] = {22'd0, 1'b0, tests.is128(), 2'd0, heads};
    job.words[6] = job.tag;
    job.words[7] = {26'd0, 2'd0, op};
    for (int i = 0; i < 7; i++) host.reg_write(RegCmd + 16'(4 * i), job.words[i]);
  endtask

  task automatic post_staged(input job_t job);
    logic [1:0] answer;
    job.submitted = tb_top.cycle;
    if (job.words[7][3:0] inside {CmdReset, CmdDelete})
      foreach (host.outstanding[tag])
      if (host.outstanding[tag].ctx == job.ctx) host.outstanding[tag].may_abort = 1'b1;
    host.outstanding[job.tag] = job;
    tb_top.axil.write32_resp(RegCmdPost, job.words[7], answer);
    if (answer != 2'b00) host.fail($sformatf("CMD_POST of tag %0d answered %0d", job.tag, answer));
  endtask

  // code of a command record still held in completion ring 0
  function automatic bit [7:0] code_of(input int unsigned tag);
    for (int i = 0; i < (1 << host.ring_log2[0]); i++) begin
      longint unsigned slot = host.cq_base[0] + 16 * i;
      bit [31:0] word = tb_top.mem.read32(slot + 4);
      if (tb_top.mem.read32(slot) == tag && word[13:12] != 0) return word[7:0];
    end
    host.fail($sformatf("no record of tag %0d in the completion ring", tag));
    return 8'hFF;
  endfunction

  function automatic longint unsigned area_a_of(input int ctx);
    bit [511:0] entry = host.entry_line(ctx);
    return entry[63:0];
  endfunction

  // copy read error on head 5, then the context runs on and migrates again
  task automatic test_read_error();
    longint unsigned source;
    longint unsigned new_area;
    tests.bring_up(1);
    host.profile_commit(0, param(), Eps);
    host.ctx_create(0, 8, tests.is128(), 0, unused_heads(8));
    tests.run_job(0, 0, 0, 4, 2);
    host.wait_done();

    source = host.contexts[0].area_a + 5 * HeadBytes;
    host.inject_read_error(source + 64 * 37, 64, resp);
    migrate(0, 0, new_area);
    host.wait_done();
    host.clear_injected();
    $display("mig_read_error: %0d copy lines written OKAY, %0d failed, %0d table writes",
             copy_lines_ok, copy_lines_failed, table_writes);
    if (table_writes != 0) host.fail("a MIGRATE with a copy read error wrote the table entry");
    check_ctx(0, "after the failed copy");

    tests.run_job(0, 0, 0, 8, 2);
    host.wait_done();
    check_ctx(0, "after a job on the old areas");
    migrate(0, 0, new_area);
    host.wait_done();
    check_ctx(0, "after the second MIGRATE");
    tests.run_job(0, 0, 0, 8, 1);
    tests.close();
  endtask

  // the last copy writes of a 32-head context fail; which one is last depends on the order
  // within a head, so both the last state line and the z block of head 31 answer SLVERR
  task automatic test_write_error();
    longint unsigned new_area;
    int unsigned dim = tests.dim;
    tests.bring_up(1);
    host.profile_commit(0, param(), Eps);
    host.ctx_create(0, 32, tests.is128(), 0, '0);
    tests.run_job(0, 0, 0, 16, 1);
    host.wait_done();

    host.contexts[0].area_a = host.alloc(AreaBytes, 4096);
    host.contexts[0].area_b = host.alloc(AreaBytes, 4096);
    new_area = host.contexts[0].area_a;
    host.inject_write_error(new_area + 31 * HeadBytes + dim * dim * 4 - 64, 64, resp);
    host.inject_write_error(new_area + NormOffset + 31 * 512, dim * 4, resp);
    watch(0, new_area);
    host.post_cmd(CmdMigrate, 0, 0);
    host.wait_done();
    host.clear_injected();
    $display("mig_write_error: %0d copy lines issued, %0d OKAY, %0d failed, %0d table writes",
             copy_lines_issued, copy_lines_ok, copy_lines_failed, table_writes);
    if (copy_lines_failed == 0) host.fail("no copy write met the injected error");
    if (table_writes != 0) host.fail("a MIGRATE with a copy write error wrote the table entry");
    check_ctx(0, "after the failed copy");

    tests.run_job(0, 0, 0, 32, 1);
    host.wait_done();
    check_ctx(0, "after a job on the old areas");
    tests.close();
  endtask

  // RESET or DELETE posted behind a MIGRATE whose table fill is held, so it must abort it
  task automatic test_reset_fill();
    longint unsigned new_area;
    int unsigned migrate_tag;
    int unsigned reset_tag;
    tests.bring_up(1);
    host.profile_commit(0, param(), Eps);
    host.ctx_create(0, 4, tests.is128(), 0, unused_heads(4));
    host.ctx_create(1, 2, tests.is128(), 0, unused_heads(2));
    tests.run_job(1, 0, 0, 2, 1);
    tb_top.mem.add_read_delay(host.table_base, host.table_base + 64, 2000);
    migrate(0, 0, new_area);
    migrate_tag = host.last_tag();
    if (command == "delete") host.post_cmd(CmdDelete, 0, 0);
    else host.post_cmd(CmdReset, 0, 0, 4, tests.is128());
    reset_tag = host.last_tag();
    expect_code(migrate_tag, CodeAborted);
    tests.run_job(1, 0, 0, 2, 1);
    host.wait_done();
    tb_top.mem.clear_errors();
    if (host.order_of(reset_tag) < host.order_of(migrate_tag))
      host.fail("the RESET completed ahead of the MIGRATE it aborted");
    check_ctx(0, {"after the ", command});
    tests.run_job(0, 0, 0, 4, 2);
    host.wait_done();
    check_ctx(0, "after a later job");
    tests.close();
  endtask

  // RESET posted twice in mid-copy, with the read of head 1 held, then at stepped offsets
  // from the last copy OKAY; record and table must agree
  task automatic test_reset_commit();
    int unsigned aborted = 0;
    int unsigned committed = 0;
    int unsigned total = 2 * head_lines();
    tests.bring_up(1);
    tb_top.mem.set_latency(60, 0);
    host.profile_commit(0, param(), Eps);
    for (int n = 0; n < iterations; n++) begin
      int ctx = n + 1;
      bit early = n < 2;
      longint unsigned new_area;
      longint unsigned posted;
      int unsigned lines_at_post;
      int unsigned migrate_tag;
      job_t reset;
      host.ctx_create(ctx, 2, tests.is128(), 0, unused_heads(2));
      tests.run_job(ctx, 0, 0, 1, 1);
      host.wait_done();
      if (early)
        tb_top.mem.add_read_delay(host.contexts[ctx].area_a + HeadBytes,
                                  host.contexts[ctx].area_a + 2 * HeadBytes, 3000);
      migrate(ctx, 0, new_area);
      migrate_tag = host.last_tag();
      stage_cmd(CmdReset, ctx, 2, reset);
      if (early) begin
        while (n == 0 && copy_lines_ok < total / 2 && host.outstanding.exists(migrate_tag))
          @(posedge tb_top.clk);
      end else begin
        while (copy_lines_ok < total && host.outstanding.exists(migrate_tag))
          @(posedge tb_top.clk);
        repeat (6 * (n - 2)) @(posedge tb_top.clk);
      end
      posted = tb_top.cycle;
      lines_at_post = copy_lines_ok;
      post_staged(reset);
      host.wait_done();
      tb_top.mem.clear_errors();
      if (code_of(migrate_tag) == CodeAborted) aborted++;
      else committed++;
      if (early)
        $display("mig_reset_commit: RESET posted with %0d of %0d copy lines written, MIGRATE completed with %h",
                 lines_at_post, total, code_of(migrate_tag));
      else
        $display(
            "mig_reset_commit: RESET posted %0d cycles after the last copy OKAY, table write issued at %0d and answered at %0d, MIGRATE completed with %h",
            posted - last_copy_ok, table_writes ? longint'(table_aw_cycle - last_copy_ok) : -1,
            table_writes ? longint'(table_b_cycle - last_copy_ok) : -1, code_of(migrate_tag));
      if (early && code_of(migrate_tag) != CodeAborted)
        host.fail($sformatf("ctx %0d MIGRATE was not aborted by a RESET posted in mid-copy", ctx));
      if (table_writes > 0 && table_aw_cycle < posted && code_of(migrate_tag) == CodeAborted)
        host.fail($sformatf("ctx %0d MIGRATE reports ABORTED though its table write issued first",
                            ctx));
      check_ctx(ctx, "after the RESET");
    end
    $display("mig_reset_commit: %0d MIGRATEs aborted, %0d committed", aborted, committed);
    if (committed == 0) host.fail("no RESET arrived after the commit point");
    tests.close();
  endtask

  // joint reset while the copy is half done, then an access in the first cycle after it
  task automatic test_reset_copy();
    job_t resubmit[$];
    longint unsigned new_area;
    bit [511:0] old_entry;
    tests.bring_up(1);
    host.profile_commit(0, param(), Eps);
    host.ctx_create(0, 8, tests.is128(), 0, unused_heads(8));
    tests.run_job(0, 0, 0, 8, 1);
    host.wait_done();
    old_entry = host.entry_line(0);
    migrate(0, 0, new_area);
    while (copy_lines_ok < 4 * head_lines() && tb_top.cycle < 2_000_000) @(posedge tb_top.clk);
    host.stop_polling();
    $display("mig_reset_copy: reset with %0d of %0d copy lines written", copy_lines_ok,
             8 * head_lines());
    if (copy_lines_ok < 4 * head_lines()) host.fail("the copy never got half way");

    tests.first_cycle_access();
    if (host.entry_line(0) != old_entry) host.fail("the table entry changed by a reset in mid-copy");
    host.recover(resubmit);
    check_ctx(0, "after the reset");
    for (int s = 0; s < 8; s++) begin
      host.prof_version[s] = 0;
      host.prof_current[s] = 0;
      host.prof_pending[s] = 0;
      host.prof_superseded[s] = 0;
    end
    host.init();
    host.ring_setup(0, 6, 8'd1);
    host.profile_commit(0, param(), Eps);
    host.start_polling();
    tests.run_job(0, 0, 0, 8, 1);
    host.wait_done();
    migrate(0, 0, new_area);
    host.wait_done();
    check_ctx(0, "after a MIGRATE that completed");
    tests.run_job(0, 0, 0, 8, 1);
    tests.close();
  endtask

  // two MIGRATEs in flight at once beside jobs of a third context
  task automatic test_two();
    longint unsigned new_area[2];
    tests.bring_up(1);
    tb_top.mem.set_latency(80, 40);
    host.profile_commit(0, param(), Eps);
    for (int c = 0; c < 3; c++) host.ctx_create(c, 8, tests.is128(), 0, unused_heads(8));
    tests.run_job(0, 0, 0, 4, 1);
    tests.run_job(1, 0, 4, 4, 1);
    host.wait_done();
    migrate(0, 0, new_area[0], 1'b0);
    migrate(1, 0, new_area[1], 1'b0);
    for (int j = 0; j < 3; j++) tests.run_job(2, 0, 0, 8, 2);
    host.wait_done();
    for (int c = 0; c < 2; c++) begin
      if (area_a_of(c) != new_area[c])
        host.fail($sformatf("ctx %0d does not name its new area A", c));
      check_ctx(c, "after two MIGRATEs");
    end
    for (int c = 0; c < 2; c++) tests.run_job(c, 0, 0, 8, 2);
    host.wait_done();
    for (int c = 0; c < 2; c++) check_ctx(c, "after jobs on the new areas");
    tests.close();
  endtask

  // MIGRATE behind INVALIDATE with ALL while the refill of its entry is held
  task automatic test_behind_invalidate_all();
    int unsigned delays[3] = '{600, 1800, 5000};
    tests.bring_up(1);
    host.profile_commit(0, param(), Eps);
    host.ctx_create(0, 2, tests.is128(), 0, unused_heads(2));
    foreach (delays[n]) begin
      longint unsigned new_area;
      int unsigned migrate_tag;
      tests.run_job(0, 0, 0, 2, 1);
      host.wait_done();
      tb_top.mem.add_read_delay(host.table_base, host.table_base + 64, delays[n]);
      host.post_cmd(CmdInvalidate, 0, 0, 0, 0, 0, 1);
      migrate(0, 0, new_area);
      migrate_tag = host.last_tag();
      host.wait_done();
      tb_top.mem.clear_errors();
      $display(
          "mig_behind_invalidate_all: refill held %0d cycles, table write issued %0d cycles after the last copy OKAY",
          delays[n], table_writes ? longint'(table_aw_cycle - last_copy_ok) : -1);
      if (area_a_of(0) != new_area)
        host.fail($sformatf("table names %h after the MIGRATE to %h", area_a_of(0), new_area));
      check_ctx(0, "after the MIGRATE");

      // a job reads its entry from the cache, so it would carry the old areas back
      tests.run_job(0, 0, 0, 2, 1);
      host.wait_done();
      check_ctx(0, "after a job behind the MIGRATE");
    end
    tests.close();
  endtask

  function automatic bit [7:0] recorded_code(input int unsigned tag);
    if (host.record_code.exists(tag)) return host.record_code[tag];
    host.fail($sformatf("tag %0d has no record", tag));
    return 8'hFF;
  endfunction

  // A MIGRATE whose table write lands in memory but is answered SLVERR, while a later write
  // of the entry would fail without landing, then RESUME (after INVALIDATE with ALL under
  // +invalidate). The entry may then name the old or the new areas.
  task automatic test_migrate_landed();
    bit invalidate = $test$plusargs("invalidate");
    bit [511:0] kept;
    bit [511:0] landed;
    bit [511:0] resumed;
    longint unsigned new_area;
    longint unsigned new_b;
    int unsigned migrate_tag;
    job_t job;
    tests.bring_up(1);
    host.profile_commit(0, param(), Eps);
    host.ctx_create(0, 4, tests.is128(), 0, unused_heads(4) | 32'h8);
    host.ctx_create(1, 2, tests.is128(), 0, unused_heads(2));

    // heads 0 and 1 in area B, head 2 in area A, head 3 FRESH
    tests.run_job(0, 0, 0, 2, 2);
    host.wait_done();
    kept = host.entry_line(0);
    check_ctx(0, "before the MIGRATE");

    host.inject_write_error(host.table_base, 64, RespSlvErr, 1'b1, 1);
    host.inject_write_error(host.table_base, 64, RespSlvErr);
    migrate(0, 0, new_area);
    migrate_tag = host.last_tag();
    new_b = host.contexts[0].area_b;
    tests.run_job(1, 0, 0, 2, 1);
    host.wait_done();
    host.clear_injected();
    landed = host.entry_line(0);
    $display("mig_landed: %0d copy lines written OKAY, %0d failed, %0d table writes, MIGRATE completed with %h",
             copy_lines_ok, copy_lines_failed, table_writes, recorded_code(migrate_tag));
    if (recorded_code(migrate_tag) != CodeTableWrite)
      host.fail("the MIGRATE whose table write failed did not complete with TABLE_WRITE");
    if (copy_lines_ok != 3 * head_lines() || copy_lines_failed != 0)
      host.fail("the copy did not write the three heads in use");
    if (table_writes != 1)
      host.fail($sformatf("%0d writes of the entry, expected the MIGRATE's alone", table_writes));
    if (landed[63:0] != new_area || landed[127:64] != new_b || landed[159:128] != 0)
      host.fail("the MIGRATE's table write did not land in memory");
    check_ctx(0, "after the landed MIGRATE");

    if (invalidate) begin
      host.post_cmd(CmdInvalidate, 0, 0, 0, 0, 0, 1);
      host.wait_done();
    end
    job = host.make_job(0, 0, 0, 4, 1);
    host.submit(job, 0);
    host.wait_done();
    if (recorded_code(job.tag) != CodeCtxFaulted)
      host.fail("a job after the failed MIGRATE was not refused with CTX_FAULTED");

    host.post_cmd(CmdResume, 0, 0);
    host.wait_done();
    if (recorded_code(host.last_tag()) != CodeOk) host.fail("RESUME did not complete with OK");
    resumed = host.entry_line(0);
    $display("mig_landed: the entry names the %s areas after RESUME",
             resumed[127:0] == kept[127:0] ? "old" : resumed[127:0] == landed[127:0] ? "new" :
             "neither pair of");
    if (resumed[127:0] != kept[127:0] && resumed[127:0] != landed[127:0])
      host.fail($sformatf("the entry names areas %h and %h after RESUME", resumed[63:0],
                          resumed[127:64]));
    check_ctx(0, "after RESUME");

    // a job on every head computes from the state that the entry names
    tests.run_job(0, 0, 0, 4, 2);
    tests.run_job(1, 0, 0, 2, 1);
    host.wait_done();
    check_ctx(0, "after a job behind RESUME");
    tests.close();
  endtask

  // the prefill load of the prefill target with a migration posted early in it
  task automatic test_starve();
    job_t batch[$];
    longint unsigned new_area;
    longint unsigned migrate_posted;
    longint unsigned migrate_done = 0;
    longint unsigned load_done;
    int unsigned migrate_tag;
    int last_load_order = -1;
    int unsigned contexts = 8;
    int unsigned heads = 8;
    int unsigned token_count = 512;
    int unsigned latency = 150;
    void'($value$plusargs("contexts=%d", contexts));
    void'($value$plusargs("tokens=%d", token_count));
    tests.bring_up(1, 5);
    tb_top.mem.set_latency(latency, latency / 3);
    host.profile_commit(0, host.param0(tests.is128(), FmapElu1, GateVector, 1'b1), Eps);
    host.ctx_create(contexts, heads, tests.is128(), 0, unused_heads(heads));
    for (int c = 0; c < contexts; c++) begin
      job_t job;
      host.ctx_create(c, heads, tests.is128(), 0, unused_heads(heads), c == 0);
      if (c == 0) job = host.make_job(c, 0, 0, heads, token_count);
      else begin
        longint unsigned output_base = host.alloc(longint'(heads) * token_count * 2 * tests.dim,
                                                  4096);
        job = batch[0];
        job.words[0] = {13'd0, 3'd0, 16'(c)};
        job.words[12] = output_base[31:0];
        job.words[13] = output_base[63:32];
        job.ctx = c;
        job.unchecked = 1'b1;
      end
      batch.push_back(job);
    end
    foreach (batch[i]) host.queue_job(batch[i], 0);
    host.doorbell(0);
    repeat (20_000) @(posedge tb_top.clk);
    migrate_posted = tb_top.cycle;
    migrate(contexts, 0, new_area);
    migrate_tag = host.last_tag();
    fork
      begin
        while (host.outstanding.exists(migrate_tag)) @(posedge tb_top.clk);
        migrate_done = tb_top.cycle;
      end
      begin
        bit pending;
        do begin
          @(posedge tb_top.clk);
          pending = 1'b0;
          foreach (batch[i]) if (host.outstanding.exists(batch[i].tag)) pending = 1'b1;
        end while (pending);
        load_done = tb_top.cycle;
      end
    join
    $display(
        "mig_starve: MIGRATE of %0d heads posted at cycle %0d, its record taken at %0d, the load's last record at %0d",
        heads, migrate_posted, migrate_done, load_done);
    foreach (batch[i])
    if (host.order_of(batch[i].tag) > last_load_order) last_load_order = host.order_of(batch[i].tag);
    if (host.order_of(migrate_tag) > last_load_order)
      host.fail("the MIGRATE completed after the last record of the prefill load");
    host.wait_done();
    check_ctx(contexts, "after the MIGRATE");
    tests.close();
  endtask

  // state and z spans of the heads a MIGRATE copies, from the area each head selects
  function automatic void copy_spans(input bit [511:0] entry, input longint unsigned new_area,
                                     output span_t sources[$], output span_t targets[$]);
    int unsigned dim = entry[208] ? 128 : 64;
    sources.delete();
    targets.delete();
    for (int h = 0; h < entry[205:200] && h < 32; h++) begin
      longint unsigned source = entry[128+h] ? entry[127:64] : entry[63:0];
      if (entry[160+h]) continue;
      sources.push_back('{source + h * HeadBytes, source + h * HeadBytes + dim * dim * 4});
      sources.push_back('{source + NormOffset + h * 512, source + NormOffset + h * 512 + dim * 4});
      targets.push_back('{new_area + h * HeadBytes, new_area + h * HeadBytes + dim * dim * 4});
      targets.push_back('{new_area + NormOffset + h * 512,
                          new_area + NormOffset + h * 512 + dim * 4});
    end
  endfunction

  function automatic bit spans_meet(input span_t one, input span_t others[$]);
    foreach (others[i]) if (one.lo < others[i].hi && others[i].lo < one.hi) return 1'b1;
    return 1'b0;
  endfunction

  // MIGRATE onto a new area A that overlaps its source area at a shifted offset, while two
  // other contexts run jobs
  task automatic test_overlap();
    bit [511:0] entry;
    bit [511:0] expected;
    bit [31:0] status;
    span_t sources[$];
    span_t targets[$];
    longint unsigned old_a;
    longint unsigned old_b;
    longint unsigned new_area;
    longint unsigned shift = 4096 * $urandom_range(1, 3);
    longint unsigned started;
    int unsigned migrate_tag;
    int unsigned lines_expected = 0;
    int unsigned lines_missing = 0;
    tests.bring_up(2);
    tb_top.mem.set_latency(60, 40);
    host.profile_commit(0, param(), Eps);
    host.ctx_create(0, 4, tests.is128(), 0, unused_heads(4));
    host.ctx_create(1, 2, tests.is128(), 1, unused_heads(2));
    host.ctx_create(2, 3, tests.is128(), 1, unused_heads(3));

    // heads 0 and 1 move to area B, so the copy reads both areas
    tests.run_job(0, 0, 0, 2, 2);
    host.wait_done();
    entry = host.entry_line(0);
    old_a = entry[63:0];
    old_b = entry[127:64];
    new_area = old_a + shift;
    copy_spans(entry, new_area, sources, targets);

    // the monitor lets reads and writes meet only on the bytes both read and written
    foreach (sources[i])
      foreach (targets[j])
        if (sources[i].lo < targets[j].hi && targets[j].lo < sources[i].hi)
          tb_top.mon.allow_shared(sources[i].lo > targets[j].lo ? sources[i].lo : targets[j].lo,
                                  sources[i].hi < targets[j].hi ? sources[i].hi : targets[j].hi);
    if (tb_top.mon.shared_lo.size() == 0) host.fail("the new area does not overlap the source");
    guard_areas = '{'{old_a, old_a + AreaBytes}, '{old_b, old_b + AreaBytes},
                    '{new_area, new_area + AreaBytes}};
    guard_reads = sources;
    guard_writes = targets;
    guard_written.delete();
    foreach (targets[i]) lines_expected += (targets[i].hi - targets[i].lo) / 64;
    $display("mig_overlap: area A %h to %h (shift %0d bytes), %0d byte ranges both read and written",
             old_a, new_area, shift, tb_top.mon.shared_lo.size());

    for (int j = 0; j < 2; j++) begin
      tests.run_job(1, 0, 0, 2, 1 + j, 1);
      tests.run_job(2, 0, 0, 3, 2, 1);
    end
    host.contexts[0].area_a = new_area;
    host.contexts[0].area_b = host.alloc(AreaBytes, 4096);
    guard_areas.push_back('{host.contexts[0].area_b, host.contexts[0].area_b + AreaBytes});
    watch(0, new_area);
    guard_on = 1'b1;
    started = tb_top.cycle;
    host.post_cmd(CmdMigrate, 0, 0);
    migrate_tag = host.last_tag();
    for (int j = 0; j < 3; j++) begin
      tests.run_job(1, 0, 0, 2, 2, 1);
      tests.run_job(2, 0, 1, 2, 1, 1);
    end
    host.wait_tag(migrate_tag, 500_000);
    guard_on = 1'b0;
    host.wait_done(2_000_000);
    tb_top.mon.clear_shared();

    foreach (guard_written[line]) lines_missing++;
    lines_missing = lines_expected - lines_missing;
    $display(
        "mig_overlap: MIGRATE completed with %h after %0d cycles, %0d lines read and %0d written in its areas, %0d table writes, %0d shared accesses",
        code_of(migrate_tag), tb_top.cycle - started, guard_read_lines, guard_write_lines,
        table_writes, tb_top.mon.shared_hits);
    if (code_of(migrate_tag) != CodeOk) host.fail("the MIGRATE did not complete with OK");
    if (lines_missing != 0)
      host.fail($sformatf("%0d lines of the new area were not written OKAY", lines_missing));
    if (table_writes != 1)
      host.fail($sformatf("the MIGRATE wrote its table entry %0d times", table_writes));
    host.reg_read(RegStatus, status);
    if (status[1]) host.fail("the response watchdog fired");

    // the entry follows the model, and so does every head copied from bytes nothing wrote
    entry = host.entry_line(0);
    for (int w = 0; w < 16; w++)
      expected[32*w+:32] = mel_model_mem_read32(host.table_base + 4 * w);
    if (entry != expected)
      host.fail($sformatf("after the MIGRATE: ctx 0 table entry\n  seen     %h\n  expected %h",
                          entry, expected));
    if (area_a_of(0) != new_area)
      host.fail($sformatf("ctx 0 names area A %h after the MIGRATE to %h", area_a_of(0), new_area));
    for (int i = 0; i < sources.size(); i++)
      if (!spans_meet(sources[i], targets))
        compare_area($sformatf("copy of span %0d", i), targets[i].lo, targets[i].lo,
                     targets[i].hi - targets[i].lo);

    // a RESET starts the context over on its new areas
    host.post_cmd(CmdReset, 0, 0, 4, tests.is128());
    host.wait_done();
    tests.run_job(0, 0, 0, 4, 2);
    tests.run_job(1, 0, 0, 2, 1, 1);
    host.wait_done();
    check_ctx(0, "after the RESET and a job");
    tests.close();
  endtask

  // ctx 0 with its areas overlapped
  localparam longint unsigned OverlapShift = 4096;
  localparam int OverlapHeads = 10;

  bit undefined_line[longint unsigned];

  function automatic span_t state_span(input longint unsigned area, input int head,
                                       input int unsigned dim);
    return '{area + head * HeadBytes, area + head * HeadBytes + dim * dim * 4};
  endfunction

  function automatic span_t norm_span(input longint unsigned area, input int head,
                                      input int unsigned dim);
    return '{area + NormOffset + head * 512, area + NormOffset + head * 512 + dim * 4};
  endfunction

  function automatic bit [511:0] model_entry(input int ctx);
    bit [511:0] entry;
    for (int w = 0; w < 16; w++)
      entry[32*w+:32] = mel_model_mem_read32(host.table_base + 64 * ctx + 4 * w);
    return entry;
  endfunction

  // every line of both areas of ctx 0 that holds a defined value, against the model
  function automatic int unsigned compare_defined(input string what, output int unsigned skipped,
                                                  output int unsigned differ);
    bit [511:0] entry = model_entry(0);
    int unsigned dim = entry[208] ? 128 : 64;
    bit lines[longint unsigned];
    int unsigned compared = 0;
    skipped = 0;
    differ = 0;
    for (int h = 0; h < OverlapHeads; h++)
      for (int b = 0; b < 2; b++) begin
        span_t spans[2];
        spans[0] = state_span(b ? entry[127:64] : entry[63:0], h, dim);
        spans[1] = norm_span(b ? entry[127:64] : entry[63:0], h, dim);
        foreach (spans[s])
          for (longint unsigned line = spans[s].lo; line < spans[s].hi; line += 64) lines[line] = 1'b1;
      end
    foreach (lines[line]) begin
      if (undefined_line.exists(line)) begin
        skipped++;
        for (int w = 0; w < 16; w++)
          if (tb_top.mem.read32(line + 4 * w) != mel_model_mem_read32(line + 4 * w)) begin
            differ++;
            break;
          end
      end else begin
        host.compare($sformatf("%s ctx 0 line", what), line, 64);
        compared++;
      end
    end
    return compared;
  endfunction

  // a job on ctx 0 between jobs of ctx 1 and 2, and what the specification leaves defined after it
  task automatic overlap_job(input int h0, input int count, input int token_count);
    bit [511:0] entry = model_entry(0);
    int unsigned dim = entry[208] ? 128 : 64;
    bit read_lines[longint unsigned];
    bit shared_lines[longint unsigned];
    bit next_undefined[longint unsigned];
    bit written_once[longint unsigned];
    int unsigned write_lines = 0;
    int unsigned new_undefined = 0;
    int unsigned compared;
    int unsigned skipped;
    int unsigned differ;
    int unsigned lines_written = 0;
    bit tainted_read = 1'b0;
    span_t runs[$];
    job_t job;
    longint unsigned started = tb_top.cycle;

    // spans the job may read and write
    guard_reads.delete();
    guard_writes.delete();
    guard_written.delete();
    for (int h = h0; h < h0 + count; h++) begin
      longint unsigned source = entry[128+h] ? entry[127:64] : entry[63:0];
      longint unsigned target = entry[128+h] ? entry[63:0] : entry[127:64];
      guard_writes.push_back(state_span(target, h, dim));
      guard_writes.push_back(norm_span(target, h, dim));
      if (entry[160+h]) continue;
      guard_reads.push_back(state_span(source, h, dim));
      guard_reads.push_back(norm_span(source, h, dim));
    end
    foreach (guard_reads[i])
      for (longint unsigned line = guard_reads[i].lo; line < guard_reads[i].hi; line += 64)
        read_lines[line] = 1'b1;
    foreach (guard_writes[i])
      for (longint unsigned line = guard_writes[i].lo; line < guard_writes[i].hi; line += 64) begin
        write_lines++;
        if (read_lines.exists(line)) shared_lines[line] = 1'b1;
      end

    // each element is computed from the element at the same offset of the source, so a
    // written line is defined unless its source line is shared or already undefined
    next_undefined = undefined_line;
    for (int h = h0; h < h0 + count; h++) begin
      longint unsigned source = entry[128+h] ? entry[127:64] : entry[63:0];
      longint unsigned target = entry[128+h] ? entry[63:0] : entry[127:64];
      span_t from[2];
      span_t to[2];
      from[0] = state_span(source, h, dim);
      from[1] = norm_span(source, h, dim);
      to[0] = state_span(target, h, dim);
      to[1] = norm_span(target, h, dim);
      for (int s = 0; s < 2; s++)
        for (longint unsigned offset = 0; offset < to[s].hi - to[s].lo; offset += 64) begin
          longint unsigned line = to[s].lo + offset;
          bit fresh = entry[160+h];
          bit bad = !fresh && (shared_lines.exists(from[s].lo + offset) ||
                               undefined_line.exists(from[s].lo + offset));
          if (!fresh && undefined_line.exists(from[s].lo + offset)) tainted_read = 1'b1;
          if (written_once.exists(line)) bad = 1'b1;
          written_once[line] = 1'b1;
          if (bad) begin
            next_undefined[line] = 1'b1;
            new_undefined++;
          end else if (next_undefined.exists(line)) next_undefined.delete(line);
        end
    end

    // the monitor takes a read and a write outstanding together only on shared lines
    foreach (shared_lines[line])
      if (runs.size() != 0 && runs[$].hi == line) runs[$].hi = line + 64;
      else runs.push_back('{line, line + 64});
    foreach (runs[i]) tb_top.mon.allow_shared(runs[i].lo, runs[i].hi);

    job = host.make_job(0, 0, h0, count, token_count);
    job.data_undefined = shared_lines.size() != 0 || tainted_read;
    tests.run_job(1, 0, 0, 2, 1 + token_count, 1);
    host.submit(job, 0);
    tests.run_job(2, 0, 0, 3, 2, 0);
    tests.run_job(1, 0, 1, 1, 1, 1);
    host.wait_tag(job.tag, 1_000_000);
    tb_top.mon.clear_shared();
    guard_reads.delete();
    guard_writes.delete();
    undefined_line = next_undefined;

    foreach (guard_written[line]) lines_written++;
    if (lines_written != write_lines)
      host.fail($sformatf("job %0d wrote %0d of the %0d lines of its target spans OKAY", job.tag,
                          lines_written, write_lines));
    if (!host.record_code.exists(job.tag) || host.record_code[job.tag] != CodeOk)
      host.fail($sformatf("job %0d on overlapped areas has no record with OK", job.tag));
    compared = compare_defined($sformatf("after job %0d", job.tag), skipped, differ);
    $display(
        "ab_overlap: job %0d heads %0d to %0d done in %0d cycles, %0d of %0d target lines shared, %0d written undefined, outputs %s, %0d lines compared, %0d undefined (%0d of them unlike the model)",
        job.tag, h0, h0 + count - 1, tb_top.cycle - started, shared_lines.size(), write_lines,
        new_undefined, job.data_undefined ? "undefined" : "checked", compared, skipped, differ);
  endtask

  // area B of ctx 0 starts 4 KiB into its area A, so each head's state overlaps its own (and at
  // d = 128 the next head's) state in A, and the z block of head h is that of head h + 8 in A
  task automatic test_ab_overlap();
    longint unsigned area_a;
    longint unsigned area_b;
    bit [31:0] status;
    tests.bring_up(2);
    tb_top.mem.set_latency(60, 40);
    host.profile_commit(0, param(), Eps);
    host.ctx_create(0, OverlapHeads, tests.is128(), 0, unused_heads(OverlapHeads) | 32'h200);
    host.ctx_create(1, 2, tests.is128(), 1, unused_heads(2));
    host.ctx_create(2, 3, tests.is128(), 0, unused_heads(3));
    area_a = host.contexts[0].area_a;
    area_b = area_a + OverlapShift;
    host.contexts[0].area_b = area_b;
    host.put32(host.table_base + 8, area_b[31:0]);
    host.put32(host.table_base + 12, area_b[63:32]);
    undefined_line.delete();
    guard_areas = '{'{area_a, area_a + AreaBytes}, '{area_b, area_b + AreaBytes}};
    guard_on = 1'b1;

    // heads 0 to 8 to B, fresh head 9 alone, then back to A in two parts, then all heads
    overlap_job(0, 9, 2);
    overlap_job(9, 1, 1);
    overlap_job(0, 4, 1);
    overlap_job(4, 6, 2);
    overlap_job(0, OverlapHeads, 1);
    host.wait_done(2_000_000);
    guard_on = 1'b0;
    $display("ab_overlap: %0d lines read and %0d written in the areas of ctx 0, %0d shared accesses",
             guard_read_lines, guard_write_lines, tb_top.mon.shared_hits);
    if (guard_read_lines == 0 || guard_write_lines == 0)
      host.fail("no access to the areas of ctx 0 was seen");
    host.reg_read(RegStatus, status);
    if (status[1]) host.fail("the response watchdog fired");

    // a RESET onto separate areas starts the context over
    host.contexts[0].area_a = host.alloc(AreaBytes, 4096);
    host.contexts[0].area_b = host.alloc(AreaBytes, 4096);
    host.post_cmd(CmdReset, 0, 0, OverlapHeads, tests.is128(), 1);
    host.wait_done();
    tests.run_job(0, 0, 0, OverlapHeads, 2);
    tests.run_job(1, 0, 0, 2, 1, 1);
    host.wait_done();
    check_ctx(0, "after the RESET and a job");
    check_ctx(1, "at the end");
    check_ctx(2, "at the end");
    tests.close();
  endtask

  initial if (selected("mig_read_error")) test_read_error();
  initial if (selected("mig_write_error")) test_write_error();
  initial if (selected("mig_reset_fill")) test_reset_fill();
  initial if (selected("mig_reset_commit")) test_reset_commit();
  initial if (selected("mig_reset_copy")) test_reset_copy();
  initial if (selected("mig_two")) test_two();
  initial if (selected("mig_behind_invalidate_all")) test_behind_invalidate_all();
  initial if (selected("mig_starve")) test_starve();
  initial if (selected("mig_overlap")) test_overlap();
  initial if (selected("ab_overlap")) test_ab_overlap();
  initial if (selected("mig_landed")) test_migrate_landed();

endmodule

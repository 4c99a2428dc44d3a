module mel_tests_target;

  /* verilator lint_off WIDTHEXPAND */  // testbench arithmetic mixes 32- and 64-bit counters
  /* verilator lint_off WIDTHTRUNC */  // byte and field slices of 64-bit addresses are intended
  /* verilator lint_off BLKSEQ */  // behavioural bookkeeping is blocking, outputs use nonblocking
  /* verilator lint_off PROCASSINIT */  // testbench variables start from declared values
  /* verilator lint_off UNUSEDSIGNAL */  // monitors take whole channels and use part of them
  import mel_tb_pkg::*;

  localparam bit [31:0] Eps = 32'h3586_37BD;
  localparam int FmapElu1 = 2;
  localparam int FmapRelu = 1;
  localparam int GateScalar = 1;
  localparam int GateVector = 2;
  localparam bit [15:0] RegPerfCycles = 16'h020;
  localparam bit [15:0] RegPerfArrayBusy = 16'h024;
  localparam bit [15:0] RegPerfRBeats = 16'h028;
  localparam bit [15:0] RegPerfWBeats = 16'h02C;
  localparam bit [15:0] RegPerfCtrl = 16'h030;
  localparam bit [15:0] RegProfStatus = 16'h440;

  // limits of the specification, in percent
  localparam real PrefillArrayBusy = 85.0;
  localparam real DecodeReadBusy = 80.0;
  localparam real ReconfigLoss = 1.0;
  localparam int unsigned CommitRoleCycles = 32;
  localparam int unsigned CommitPeriod = 2000;

  int unsigned contexts = 8;
  int unsigned heads = 8;
  int unsigned tokens = 512;
  int unsigned latency = 150;
  int unsigned sampled = 1;
  int unsigned migrations = 8;
  int unsigned w_stall = 0;

  initial begin
    void'($value$plusargs("contexts=%d", contexts));
    void'($value$plusargs("heads=%d", heads));
    void'($value$plusargs("tokens=%d", tokens));
    void'($value$plusargs("latency=%d", latency));
    void'($value$plusargs("sampled=%d", sampled));
    void'($value$plusargs("migrations=%d", migrations));
    void'($value$plusargs("w_stall=%d", w_stall));
  end

  function automatic bit selected(input string test);
    return tests.selected(test);
  endfunction

  task automatic report(input string name, input real measured, input real limit,
                        input bit at_least);
    bit pass = at_least ? measured >= limit : measured <= limit;
    $display("TARGET %s %0.2f %0.2f %s", name, measured, limit, pass ? "PASS" : "FAIL");
    if (!pass) host.fail($sformatf("target %s missed", name));
  endtask

  // contexts past the sample share the inputs of the first job and skip the model
  task automatic build_load(input int first_ctx, input int count, input int ring,
                            output job_t batch[$]);
    job_t job;
    for (int c = 0; c < count; c++) begin
      int ctx = first_ctx + c;
      bit checked = ctx < sampled;
      if (!host.contexts.exists(ctx))
        host.ctx_create(ctx, heads, tests.is128(), ring, unused_heads(), checked);
      if (checked || batch.size() == 0) job = host.make_job(ctx, 0, 0, heads, tokens);
      else begin
        longint unsigned output_base = host.alloc(longint'(heads) * tokens * 2 * tests.dim, 4096);
        job = batch[0];
        job.words[0] = {13'd0, 3'd0, 16'(ctx)};
        job.words[12] = output_base[31:0];
        job.words[13] = output_base[63:32];
        job.ctx = ctx;
      end
      job.unchecked = !checked;
      batch.push_back(job);
    end
  endtask

  function automatic bit [31:0] unused_heads();
    return 32'hFFFF_FFFF << heads;
  endfunction

  task automatic start_counters();
    host.reg_write(RegPerfCtrl, 32'h1);
    tb_top.mem.clear_stats();
  endtask

  // the load's time ends with the record of its last job; other work, such as a migration
  // posted beside it, is waited for afterwards and does not count
  task automatic run_load(input job_t batch[$], input int ring, output longint unsigned cycles);
    longint unsigned start;
    int unsigned pending;
    foreach (batch[i]) host.queue_job(batch[i], ring);
    start = tb_top.cycle;
    host.doorbell(ring);
    do begin
      @(posedge tb_top.clk);
      pending = 0;
      foreach (batch[i]) if (host.outstanding.exists(batch[i].tag)) pending++;
    end while (pending != 0 && tb_top.cycle - start < 50_000_000);
    cycles = tb_top.cycle - start;
  endtask

  task automatic test_prefill();
    job_t batch[$];
    longint unsigned cycles;
    bit [31:0] perf_cycles;
    bit [31:0] busy;
    tests.bring_up(1, 5);
    tb_top.mem.set_latency(latency, latency / 3);
    host.profile_commit(0, host.param0(tests.is128(), FmapElu1, GateVector, 1'b1), Eps);
    build_load(0, contexts, 0, batch);
    start_counters();
    run_load(batch, 0, cycles);
    host.wait_done();
    host.reg_read(RegPerfCycles, perf_cycles);
    host.reg_read(RegPerfArrayBusy, busy);
    $display("prefill: %0d jobs of %0d heads and %0d tokens in %0d cycles, array busy %0d of %0d",
             contexts, heads, tokens, cycles, busy, perf_cycles);
    report("prefill_array_busy", 100.0 * busy / perf_cycles, PrefillArrayBusy, 1'b1);
    tests.close();
  endtask

  task automatic test_decode();
    job_t batch[$];
    longint unsigned cycles;
    bit [31:0] perf_cycles;
    bit [31:0] r_beats;
    bit [31:0] w_beats;
    real r_busy;
    real w_busy;
    tokens = 1;
    tests.bring_up(4, 6);
    tb_top.mem.set_latency(latency, latency / 3);
    tb_top.mem.set_backpressure(0, 0, w_stall, 0, 0);
    host.profile_commit(0, host.param0(tests.is128(), FmapElu1, GateScalar, 1'b1), Eps);
    for (int n = 0; n < 4; n++) begin
      job_t ring_batch[$];
      build_load(n * contexts / 4, contexts / 4, n, ring_batch);
      foreach (ring_batch[i]) batch.push_back(ring_batch[i]);
    end
    start_counters();
    foreach (batch[i]) host.queue_job(batch[i], batch[i].ctx * 4 / contexts);
    for (int n = 0; n < 4; n++) host.doorbell(n);
    host.wait_done(50_000_000);
    host.reg_read(RegPerfCycles, perf_cycles);
    host.reg_read(RegPerfRBeats, r_beats);
    host.reg_read(RegPerfWBeats, w_beats);
    r_busy = 100.0 * tb_top.mem.r_busy_cycles / tb_top.mem.stat_cycles;
    w_busy = 100.0 * tb_top.mem.w_busy_cycles / tb_top.mem.stat_cycles;
    $display("decode: %0d contexts of %0d heads, %0d cycles, R beats %0d, W beats %0d", contexts,
             heads, tb_top.mem.stat_cycles, tb_top.mem.r_busy_cycles, tb_top.mem.w_busy_cycles);
    $display("decode: engine counters %0d R and %0d W beats in %0d cycles", r_beats, w_beats,
             perf_cycles);
    $display("decode: W busy %0.2f%%, WREADY held low on %0d%% of cycles, memory latency %0d",
             w_busy, w_stall, latency);
    report("decode_r_busy", r_busy, DecodeReadBusy, 1'b1);
    tests.close();
  endtask

  // commits to slot 1 every 2,000 cycles and migrations of idle contexts during the load
  task automatic disturb(input int migrate_first, ref bit running, output int unsigned late);
    int unsigned commits = 0;
    int unsigned moved = 0;
    bit [31:0] status;
    late = 0;
    while (running) begin
      longint unsigned posted;
      host.profile_commit(1, host.param0(
                          tests.is128(), commits % 2 ? FmapRelu : FmapElu1, GateScalar, 1'b1), Eps);
      posted = host.last_commit_cycle;
      commits++;

      // no job holds slot 1, so the status read that samples 32 cycles after the commit must
      // show it current
      while (tb_top.cycle < posted + CommitRoleCycles - 2) @(negedge tb_top.clk);
      host.reg_read(RegProfStatus + 4, status);
      if (status[16] || status[15:0] != host.prof_version[1]) begin
        late++;
        $display("reconfiguration: commit %0d to slot 1 still pending: %h", commits, status);
      end

      if (moved < migrations && commits % 8 == 4) begin
        host.migrate(migrate_first + moved, 1);
        moved++;
      end
      while (running && tb_top.cycle < posted + CommitPeriod) @(posedge tb_top.clk);
    end
    $display("reconfiguration: %0d commits, %0d migrations posted", commits, moved);
  endtask

  task automatic test_reconfig();
    job_t batch[$];
    longint unsigned quiet_cycles;
    longint unsigned busy_cycles;
    longint unsigned load_end;
    int unsigned late;
    bit running;
    real loss;
    tests.bring_up(2, 6);
    tb_top.mem.set_latency(latency, latency / 3);
    host.profile_commit(0, host.param0(tests.is128(), FmapElu1, GateVector, 1'b1), Eps);
    host.profile_commit(1, host.param0(tests.is128(), FmapElu1, GateScalar, 1'b1), Eps);
    for (int c = 0; c < migrations; c++)
      host.ctx_create(contexts + c, heads, tests.is128(), 1, unused_heads(), 1'b0);

    build_load(0, contexts, 0, batch);
    run_load(batch, 0, quiet_cycles);

    batch.delete();
    sampled = 0;
    build_load(0, contexts, 0, batch);
    running = 1'b1;
    fork
      disturb(contexts, running, late);
      begin
        run_load(batch, 0, busy_cycles);
        running = 1'b0;
      end
    join
    load_end = tb_top.cycle;
    host.wait_done();
    $display("reconfiguration: migrations done %0d cycles after the load", tb_top.cycle - load_end);
    loss = 100.0 * (real'(busy_cycles) - real'(quiet_cycles)) / real'(quiet_cycles);
    $display("reconfiguration: load alone %0d cycles, with commits and migrations %0d cycles",
             quiet_cycles, busy_cycles);
    report("reconfig_throughput_loss", loss, ReconfigLoss, 1'b0);
    report("reconfig_late_commits", late, 0, 1'b0);
    tests.close();
  endtask

  initial if (selected("target_prefill")) test_prefill();
  initial if (selected("target_decode")) test_decode();
  initial if (selected("target_reconfig")) test_reconfig();

endmodule

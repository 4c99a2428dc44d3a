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
  localparam longint unsigned RingStride = 64'h20_4000;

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
  int unsigned ring_areas = 10;

  initial begin
    void'($value$plusargs("contexts=%d", contexts));
    void'($value$plusargs("heads=%d", heads));
    void'($value$plusargs("tokens=%d", tokens));
    void'($value$plusargs("latency=%d", latency));
    void'($value$plusargs("sampled=%d", sampled));
    void'($value$plusargs("migrations=%d", migrations));
    void'($value$plusargs("w_stall=%d", w_stall));
    void'($value$plusargs("ring_areas=%d", ring_areas));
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

  // Prefill on ring contexts. Passes are told apart by the output row they write, so each head's
  // passes are timed from the pass interface that the scoreboard watches, and the spills by
  // their AW into the rings.
  bit watch_passes = 1'b0;
  longint unsigned out_base[int];
  longint unsigned pass_start_at[int][int];
  longint unsigned pass_done_at[int][int];
  int unsigned page_passes[int][$];
  longint unsigned array_until = 0;
  int unsigned holds_open = 0;
  int unsigned holds_most = 0;
  longint unsigned idle_in_hold = 0;
  longint unsigned idle_all_held = 0;
  longint unsigned idle_other = 0;
  longint unsigned watched_cycles = 0;
  int unsigned pages_in_use = 0;
  longint unsigned snapshot_beats = 0;
  longint unsigned last_spill_beats = 0;
  longint unsigned other_ring_beats = 0;
  int unsigned snapshot_bursts = 0;
  int unsigned heads_started = 0;
  longint unsigned idle_by_running[9];
  longint unsigned idle_in_hold_waiting = 0;
  longint unsigned last_done_on_page[int];
  longint unsigned turnover_sum = 0;
  longint unsigned turnover_min = '1;
  int unsigned turnovers = 0;

  function automatic int pass_head(input longint unsigned addr, output int token);
    longint unsigned head_bytes = longint'(tokens) * 2 * tests.dim;
    foreach (out_base[c])
    if (addr >= out_base[c] && addr < out_base[c] + heads * head_bytes) begin
      token = int'((addr - out_base[c]) % head_bytes / (2 * tests.dim));
      return c * 32 + int'((addr - out_base[c]) / head_bytes);
    end
    token = -1;
    return -1;
  endfunction

  function automatic bit snapshot_token(input int token);
    int unsigned w = tokens < ring_areas - 1 ? tokens : ring_areas - 1;
    return token >= int'(tokens - w) && token < int'(tokens) - 1;
  endfunction

  // called by the scoreboard's pass hook every cycle
  function automatic void pass_cycle(input bit in_reset, input bit started, input int page,
                                     input longint unsigned addr, input bit done,
                                     input int done_page);
    int unsigned pass_cycles = tests.dim * tests.dim / 256;
    if (!watch_passes || in_reset) return;
    watched_cycles++;
    if (done && page_passes.exists(done_page) && page_passes[done_page].size() != 0) begin
      int key = page_passes[done_page].pop_front();
      int head = key / 8192;
      int token = key % 8192;
      pass_done_at[head][token] = tb_top.cycle;
      if (token == int'(tokens) - 1) last_done_on_page[done_page] = tb_top.cycle;
      if (snapshot_token(token) && !pass_start_at[head].exists(token + 1)) holds_open++;
      if (holds_open > holds_most) holds_most = holds_open;
    end
    if (started) begin
      int token;
      int head = pass_head(addr, token);
      if (head >= 0) begin
        pass_start_at[head][token] = tb_top.cycle;
        page_passes[page].push_back(head * 8192 + token);
        if (token == 0) begin
          pages_in_use++;
          heads_started++;
          if (last_done_on_page.exists(page)) begin
            longint unsigned gap = tb_top.cycle - last_done_on_page[page];
            turnover_sum += gap;
            turnovers++;
            if (gap < turnover_min) turnover_min = gap;
          end
        end
        if (token > 0 && snapshot_token(token - 1) && pass_done_at.exists(head) &&
            pass_done_at[head].exists(token - 1))
          holds_open--;
        if (token == int'(tokens) - 1) pages_in_use--;
        if (tb_top.cycle + pass_cycles > array_until) array_until = tb_top.cycle + pass_cycles;
      end
    end
    if (!started && tb_top.cycle >= array_until) begin
      int running = int'(pages_in_use) - int'(holds_open);
      idle_by_running[running < 0 ? 0 : running > 8 ? 8 : running]++;
      if (holds_open != 0 && heads_started < contexts * heads) idle_in_hold_waiting++;
      if (holds_open != 0 && holds_open >= pages_in_use) idle_all_held++;
      else if (holds_open != 0) idle_in_hold++;
      else idle_other++;
    end
  endfunction

  // spill bursts into the rings, by the area they start in
  function automatic void ring_write(input longint unsigned addr, input int unsigned beats);
    int unsigned w = tokens < ring_areas - 1 ? tokens : ring_areas - 1;
    foreach (out_base[c]) begin
      longint unsigned base = host.contexts[c].area_a;
      if (addr >= base && addr < base + ring_areas * RingStride) begin
        int unsigned area = (addr - base) / RingStride;
        if (area == w) last_spill_beats += beats;
        else if (area >= 1 && area < w) begin
          snapshot_beats += beats;
          snapshot_bursts++;
        end else other_ring_beats += beats;
      end
    end
  endfunction

  task automatic test_prefill_ring();
    job_t batch[$];
    longint unsigned cycles;
    bit [31:0] perf_cycles;
    bit [31:0] busy;
    bit [31:0] r_beats;
    bit [31:0] w_beats;
    int unsigned w = tokens < ring_areas - 1 ? tokens : ring_areas - 1;
    int unsigned pass_cycles = tests.dim * tests.dim / 256;
    int unsigned spill_beats = (tests.dim * tests.dim * 4 + tests.dim * 4) / 64;
    longint unsigned hold_sum = 0;
    longint unsigned hold_min = '1;
    longint unsigned hold_max = 0;
    longint unsigned step_sum = 0;
    longint unsigned step_min = '1;
    string idle_text = "";
    longint unsigned steps = 0;
    longint unsigned snap_gap_sum = 0;
    longint unsigned last_head_end = 0;
    int unsigned timed_heads = 0;
    tests.bring_up(1, 5);
    tb_top.mem.set_latency(latency, latency / 3);
    host.profile_commit(0, host.param0(tests.is128(), FmapElu1, GateVector, 1'b1), Eps);
    for (int c = 0; c < contexts; c++)
      host.ring_ctx_create(c, heads, tests.is128(), 0, ring_areas, 0, 0, unused_heads(), c < sampled);
    build_load(0, contexts, 0, batch);
    foreach (batch[i]) out_base[batch[i].ctx] = host.job_addr(batch[i], 12);
    start_counters();
    watch_passes = 1'b1;
    run_load(batch, 0, cycles);
    host.wait_done();
    watch_passes = 1'b0;
    host.reg_read(RegPerfCycles, perf_cycles);
    host.reg_read(RegPerfArrayBusy, busy);
    host.reg_read(RegPerfRBeats, r_beats);
    host.reg_read(RegPerfWBeats, w_beats);

    // per head: the wait of each snapshot, from the snapshot pass leaving to the head's next
    // pass, against the step between two passes of the head away from the snapshots
    foreach (pass_start_at[head]) begin
      longint unsigned hold = 0;
      bit complete = pass_start_at[head].size() == tokens;
      for (int t = 0; t < int'(tokens) && complete; t++)
        if (!pass_done_at[head].exists(t)) complete = 1'b0;
      if (!complete) begin
        host.fail($sformatf("prefill on rings: head %0d of ctx %0d has %0d passes timed", head % 32,
                            head / 32, pass_start_at[head].size()));
        continue;
      end
      timed_heads++;
      for (int t = 1; t < int'(tokens - w); t++) begin
        step_sum += pass_start_at[head][t] - pass_start_at[head][t-1];
        steps++;
        if (pass_start_at[head][t] - pass_start_at[head][t-1] < step_min)
          step_min = pass_start_at[head][t] - pass_start_at[head][t-1];
      end
      for (int t = tokens - w; t < int'(tokens) - 1; t++) begin
        hold += pass_start_at[head][t+1] - pass_done_at[head][t];
        snap_gap_sum += pass_start_at[head][t+1] - pass_start_at[head][t];
      end
      hold_sum += hold;
      if (hold < hold_min) hold_min = hold;
      if (hold > hold_max) hold_max = hold;
    end
    $display("prefill on rings: %0d jobs of %0d heads and %0d tokens on rings of %0d in %0d cycles, array busy %0d of %0d",
             contexts, heads, tokens, ring_areas, cycles, busy, perf_cycles);
    $display("prefill on rings: %0d R and %0d W beats, memory R busy %0d and W busy %0d of %0d cycles",
             r_beats, w_beats, tb_top.mem.r_busy_cycles, tb_top.mem.w_busy_cycles,
             tb_top.mem.stat_cycles);
    $display("prefill on rings: %0d snapshots of %0d beats per head, %0d snapshot beats in %0d bursts, %0d beats of last spills, %0d other beats into the rings",
             w - 1, spill_beats, snapshot_beats, snapshot_bursts, last_spill_beats,
             other_ring_beats);
    if (timed_heads != 0 && steps != 0) begin
      $display("prefill on rings: %0d heads timed, a pass every %0.1f cycles per head away from the snapshots (a pass takes %0d)",
               timed_heads, real'(step_sum) / steps, pass_cycles);
      $display("prefill on rings: snapshot hold per head (snapshot pass done to next pass start, %0d snapshots) mean %0.1f, min %0d, max %0d cycles, %0.1f per snapshot",
               w - 1, real'(hold_sum) / timed_heads, hold_min, hold_max,
               real'(hold_sum) / timed_heads / (w - 1));
      $display("prefill on rings: pass to pass across a snapshot %0.1f cycles per head, against %0.1f away from them",
               real'(snap_gap_sum) / timed_heads / (w - 1), real'(step_sum) / steps);
    end
    $display("prefill on rings: %0d cycles watched, array idle %0d with every page in use held by a snapshot, %0d with some held, %0d with none held; at most %0d pages held at once",
             watched_cycles, idle_all_held, idle_in_hold, idle_other, holds_most);
    foreach (idle_by_running[n]) idle_text = {idle_text, $sformatf(" %0d", idle_by_running[n])};
    $display("prefill on rings: array idle cycles by the number of heads between their first and last pass and not held, 0 to 8:%s",
             idle_text);
    $display("prefill on rings: %0d idle cycles with a head held while heads of later jobs still waited for a page",
             idle_in_hold_waiting);
    $display("prefill on rings: shortest step between two passes of one head %0d cycles", step_min);
    if (turnovers != 0)
      $display("prefill on rings: a page passes from a head's last pass to the next head's first pass in %0.1f cycles on average (%0d turnovers, shortest %0d), its last spill and the next head's fill",
               real'(turnover_sum) / turnovers, turnovers, turnover_min);
    $display("TARGET prefill_ring_array_busy %0.2f - INFO", 100.0 * busy / perf_cycles);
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

  // reconfiguration run: contexts 0 to 7 carry the prefill load on slot 0, context 0 in two
  // jobs; idle contexts follow them, and two decode contexts hold slot 1
  localparam int DecodeContexts = 2;
  localparam int unsigned DecodeGap = 16000;
  localparam int unsigned SplitTokens = 64;

  bit decode_tag[int unsigned];
  longint unsigned ring1_acks[$];
  longint unsigned commit_posted[int unsigned];
  int unsigned currents[$];
  longint unsigned current_seen[$];
  bit watch_status = 1'b0;
  bit running = 1'b0;
  bit posting = 1'b0;
  bit [15:0] read_addr = '0;
  longint unsigned read_issued = 0;

  // spill bursts of the prefill on rings, record acknowledgements of ring 1, and PROF_STATUS
  // samples of slot 1 timed by their AR
  always @(posedge tb_top.clk) begin
    if (watch_passes && tb_top.m_axi_awvalid && tb_top.m_axi_awready)
      ring_write(tb_top.m_axi_awaddr, tb_top.m_axi_awlen + 1);
    if (tb_top.m_axi_bvalid && tb_top.m_axi_bready && tb_top.m_axi_bid == 1)
      ring1_acks.push_back(tb_top.cycle);
    if (tb_top.s_axil_arvalid && tb_top.s_axil_arready) begin
      read_addr   = tb_top.s_axil_araddr;
      read_issued = tb_top.cycle;
    end
    if (watch_status && tb_top.s_axil_rvalid && tb_top.s_axil_rready &&
        read_addr == RegProfStatus + 4 && tb_top.s_axil_rdata[15:0] != currents[$]) begin
      currents.push_back(tb_top.s_axil_rdata[15:0]);
      current_seen.push_back(read_issued);
    end
  end

  // the CMD registers take one command at a time
  task automatic post_migrate(input int ctx, output int unsigned tag);
    while (posting) @(posedge tb_top.clk);
    posting = 1'b1;
    host.migrate(ctx, 0);
    tag = host.last_tag();
    posting = 1'b0;
  endtask

  task automatic reconfig_load(input int unsigned first_idle, output job_t batch[$],
                               output job_t second);
    job_t job;
    job_t shared;
    job = host.make_job(0, 0, 0, heads, SplitTokens);
    batch.push_back(job);
    second = host.make_job(0, 0, 0, heads, tokens - SplitTokens);
    shared = host.make_job(1, 0, 0, heads, tokens);
    shared.unchecked = 1'b1;
    batch.push_back(shared);
    for (int ctx = 2; ctx < first_idle; ctx++) begin
      longint unsigned output_base = host.alloc(longint'(heads) * tokens * 2 * tests.dim, 4096);
      job = shared;
      job.words[0] = {13'd0, 3'd0, 16'(ctx)};
      job.words[12] = output_base[31:0];
      job.words[13] = output_base[63:32];
      job.ctx = ctx;
      batch.push_back(job);
    end
  endtask

  // the second job of context 0 is queued once its first descriptor is fetched, so that a
  // MIGRATE can be posted between them
  task automatic run_reconfig_load(input job_t batch[$], input job_t second, input bit migrate,
                                   output longint unsigned cycles, output int unsigned tags[$],
                                   output int unsigned migrate_tag);
    longint unsigned start;
    int unsigned fetched = tb_top.mon.desc_fetched[0];
    bit pending;
    foreach (batch[i]) host.queue_job(batch[i], 0);
    start = tb_top.cycle;
    host.doorbell(0);
    while (tb_top.mon.desc_fetched[0] == fetched) @(posedge tb_top.clk);
    migrate_tag = 0;
    if (migrate) post_migrate(0, migrate_tag);
    host.submit(second, 0);
    foreach (batch[i]) tags.push_back(batch[i].tag);
    tags.push_back(second.tag);
    do begin
      @(posedge tb_top.clk);
      pending = 1'b0;
      foreach (tags[i]) if (host.outstanding.exists(tags[i])) pending = 1'b1;
    end while (pending && tb_top.cycle - start < 50_000_000);
    cycles = tb_top.cycle - start;
  endtask

  task automatic decode_stream(input int ctx);
    while (running) begin
      job_t job = host.make_job(ctx, 1, 0, 1, 1);
      host.submit(job, 1);
      decode_tag[job.tag] = 1'b1;
      while (host.outstanding.exists(job.tag)) @(posedge tb_top.clk);
      repeat (DecodeGap) @(posedge tb_top.clk);
    end
  endtask

  task automatic commit_stream(output int unsigned commits,
                               output int unsigned waited, output int unsigned superseded);
    commits = 0;
    waited = 0;
    superseded = 0;
    while (running) begin
      int unsigned newest = host.prof_version[1];
      longint unsigned posted;
      host.profile_commit(1, host.param0(1'b0, commits % 2 ? FmapRelu : FmapElu1, GateScalar,
                                         1'b1), Eps);
      posted = host.last_commit_cycle;
      commit_posted[host.prof_version[1]] = posted;
      commits++;
      if (host.prof_version[1] == newest) superseded++;
      else if (host.prof_pending[1] != 0) waited++;
      while (running && tb_top.cycle < posted + CommitPeriod) @(posedge tb_top.clk);
    end
  endtask

  task automatic poll_status();
    bit [31:0] status;
    do begin
      @(negedge tb_top.clk);
      tb_top.axil.read32(RegProfStatus + 4, status, 1'b1);
    end while (running || status[16] || host.outstanding.size() != 0);
  endtask

  // a commit retires once the bank that was old when it became current has drained, and
  // never before its own posting
  task automatic commit_latency(output longint worst, output int unsigned measured);
    longint unsigned drained[int unsigned];
    int unsigned decode_done = 0;
    int unsigned late_shown = 0;
    worst = 0;
    measured = 0;
    foreach (host.completion_order[i]) begin
      int unsigned tag = host.completion_order[i];
      int unsigned version;
      if (!decode_tag.exists(tag)) continue;
      if (decode_done >= ring1_acks.size()) begin
        host.fail("fewer record acknowledgements than records on ring 1");
        return;
      end
      version = host.record_version[tag];
      if (!drained.exists(version) || drained[version] < ring1_acks[decode_done])
        drained[version] = ring1_acks[decode_done];
      decode_done++;
    end
    for (int k = 2; k < currents.size(); k++) begin
      int unsigned version = currents[k];
      longint unsigned ready = commit_posted.exists(version) ? commit_posted[version] : 0;
      longint latency;
      if (drained.exists(currents[k-2]) && drained[currents[k-2]] > ready)
        ready = drained[currents[k-2]];
      latency = longint'(current_seen[k]) - longint'(ready);
      measured++;
      if (latency < 0)
        host.fail($sformatf("version %0d became current %0d cycles before version %0d drained",
                            version, -latency, currents[k-2]));
      if (latency > CommitRoleCycles && late_shown < 10) begin
        late_shown++;
        $display(
            "reconfiguration: version %0d posted at %0d, version %0d drained at %0d, first seen current at %0d",
            version, commit_posted.exists(version) ? commit_posted[version] : 0, currents[k-2],
            drained.exists(currents[k-2]) ? drained[currents[k-2]] : 0, current_seen[k]);
      end
      if (latency > worst) worst = latency;
    end
  endtask

  task automatic test_reconfig();
    job_t batch[$];
    job_t second;
    int unsigned load_tags[$];
    int unsigned migrate_tags[$];
    int unsigned first_idle = contexts;
    int unsigned first_decode = contexts + migrations;
    longint unsigned quiet_cycles;
    longint unsigned busy_cycles;
    longint unsigned start;
    int unsigned commits;
    int unsigned waited;
    int unsigned superseded;
    int unsigned measured;
    int unsigned late_migrations = 0;
    int unsigned posted_after = 0;
    int last_load_order = -1;
    int unsigned prefill_migrate;
    longint worst;
    real loss;
    tests.bring_up(2, 6);
    tb_top.mem.set_latency(latency, latency / 3);
    host.profile_commit(0, host.param0(tests.is128(), FmapElu1, GateVector, 1'b1), Eps);
    host.profile_commit(1, host.param0(1'b0, FmapElu1, GateScalar, 1'b1), Eps);
    for (int c = 0; c < contexts; c++)
      host.ctx_create(c, heads, tests.is128(), 0, unused_heads(), c == 0);
    for (int c = first_idle; c < first_decode; c++)
      host.ctx_create(c, heads, tests.is128(), 0, unused_heads());
    for (int c = first_decode; c < first_decode + DecodeContexts; c++)
      host.ctx_create(c, 1, 1'b0, 1, 32'hFFFF_FFFE);

    reconfig_load(first_idle, batch, second);
    run_reconfig_load(batch, second, 1'b0, quiet_cycles, load_tags, prefill_migrate);
    host.wait_done();

    batch.delete();
    load_tags.delete();
    reconfig_load(first_idle, batch, second);
    currents = '{0, host.prof_current[1]};
    current_seen = '{0, 0};
    watch_status = 1'b1;
    running = 1'b1;
    start = tb_top.cycle;
    fork
      commit_stream(commits, waited, superseded);
      poll_status();
      for (int c = first_decode; c < first_decode + DecodeContexts; c++)
        fork
          automatic int ctx = c;
          decode_stream(ctx);
        join_none
      for (int m = 0; m < migrations; m++) begin
        int unsigned tag;
        while (tb_top.cycle < start + quiet_cycles * (m + 1) / (migrations + 2))
          @(posedge tb_top.clk);
        if (!running) posted_after++;
        post_migrate(first_idle + m, tag);
        migrate_tags.push_back(tag);
      end
      begin
        run_reconfig_load(batch, second, 1'b1, busy_cycles, load_tags, prefill_migrate);
        running = 1'b0;
      end
    join
    host.wait_done();
    watch_status = 1'b0;

    // ordering and state of the migrations
    foreach (load_tags[i])
    if (host.order_of(load_tags[i]) > last_load_order) last_load_order = host.order_of(load_tags[i]);
    migrate_tags.push_back(prefill_migrate);
    foreach (migrate_tags[i])
    if (host.order_of(migrate_tags[i]) > last_load_order) begin
      late_migrations++;
      $display("reconfiguration: MIGRATE tag %0d completed after the last record of the load",
               migrate_tags[i]);
    end
    for (int c = 0; c <= first_idle + migrations - 1; c++)
    if (c == 0 || c >= first_idle) tests_mig.check_ctx(c, "after the reconfiguration load");

    commit_latency(worst, measured);
    loss = 100.0 * (real'(busy_cycles) - real'(quiet_cycles)) / real'(quiet_cycles);
    $display("reconfiguration: load alone %0d cycles, with commits, decode jobs and migrations %0d cycles",
             quiet_cycles, busy_cycles);
    $display("reconfiguration: %0d commits to slot 1, %0d waited for a drain, %0d superseded a pending one",
             commits, waited, superseded);
    $display("reconfiguration: %0d role changes measured, the worst %0d cycles after its old bank drained",
             measured, worst);
    $display("reconfiguration: %0d migrations posted during the load, %0d completed after its last record",
             migrate_tags.size(), late_migrations);
    if (posted_after != 0)
      host.fail($sformatf("%0d migrations were posted after the load had ended", posted_after));
    if (waited == 0 || superseded == 0)
      host.fail("no commit waited for a drain or none was queued behind a pending one");
    if (measured == 0) host.fail("no commit retirement was measured");
    report("reconfig_throughput_loss", loss, ReconfigLoss, 1'b0);
    report("reconfig_commit_retire_cycles", worst, CommitRoleCycles, 1'b0);
    report("reconfig_late_migrations", late_migrations, 0, 1'b0);
    tests.close();
  endtask

  initial if (selected("target_prefill")) test_prefill();
  initial if (selected("target_prefill_ring")) test_prefill_ring();
  initial if (selected("target_decode")) test_decode();
  initial if (selected("target_reconfig")) test_reconfig();

endmodule

module mel_tests;

  /* verilator lint_off WIDTHEXPAND */  // testbench arithmetic mixes 32- and 64-bit counters
  /* verilator lint_off WIDTHTRUNC */  // byte and field slices of 64-bit addresses are intended
  /* verilator lint_off BLKSEQ */  // behavioural bookkeeping is blocking, outputs use nonblocking
  /* verilator lint_off PROCASSINIT */  // testbench variables start from declared values
  /* verilator lint_off UNUSEDSIGNAL */  // monitors take whole channels and use part of them
  import mel_tb_pkg::*;

  localparam bit [31:0] Eps = 32'h3586_37BD;
  localparam bit [31:0] EpsLarge = 32'h3A83_126F;
  localparam int FmapIdentity = 0;
  localparam int FmapRelu = 1;
  localparam int FmapElu1 = 2;
  localparam int FmapQuad = 3;
  localparam int GateNone = 0;
  localparam int GateScalar = 1;
  localparam int GateVector = 2;
  localparam int unsigned NumRings = 4;
  localparam bit [15:0] RegConfig = 16'h004;
  localparam bit [15:0] RegCtrl = 16'h008;
  localparam bit [15:0] RegSqBase = 16'h100;
  localparam bit [15:0] SqWeight = 16'h14;
  localparam bit [15:0] SqStatus = 16'h1C;

  string name = "";
  int unsigned dim = 128;
  int unsigned heads = 4;
  int unsigned tokens = 64;
  int unsigned jobs = 2;

  function automatic bit selected(input string test);
    string chosen = "";
    void'($value$plusargs("test=%s", chosen));
    return chosen == test;
  endfunction

  function automatic bit is128();
    return dim == 128;
  endfunction

  task automatic bring_up(input int rings = 1, input int unsigned log2_size = 6);
    tb_top.apply_reset();
    host.init();
    for (int n = 0; n < rings; n++) host.ring_setup(n, log2_size, 8'(n + 1));
    host.start_polling();
  endtask

  task automatic run_job(input int ctx, input int slot, input int h0, input int count,
                         input int token_count, input int ring = 0);
    job_t job = host.make_job(ctx, slot, h0, count, token_count);
    host.submit(job, ring);
  endtask

  task automatic close();
    host.wait_done();
    host.stop_polling();
    host.finish(name);
  endtask

  // the first transfer may be offered in the first cycle after reset and is
  // taken on the fourth rising edge
  task automatic first_cycle_access();
    logic [31:0] id;
    logic [31:0] base;
    tb_top.apply_reset();
    fork
      tb_top.axil.write32(16'h010, 32'h1234_5640, 1'b1);
      tb_top.axil.read32(16'h000, id, 1'b1);
    join
    if (tb_top.first_axil_edge != 4)
      host.fail($sformatf("first AXI4-Lite transfer on edge %0d after reset", tb_top.first_axil_edge
                ));
    if (id != 32'h4D45_4C31) host.fail($sformatf("ID reads %h in the first access", id));
    tb_top.axil.read32(16'h010, base);
    if (base != 32'h1234_5640)
      host.fail($sformatf("CTX_BASE_LO reads %h after a first-cycle write", base));
  endtask

  // tests
  task automatic test_decode();
    bring_up();
    host.profile_commit(0, host.param0(is128(), FmapElu1, GateScalar, 1'b1), Eps);
    host.ctx_create(0, heads, is128(), 0);
    host.ctx_create(1, heads, is128(), 0, '0);
    for (int j = 0; j < jobs; j++) begin
      run_job(0, 0, 0, heads, 1);
      run_job(1, 0, 0, heads, 1);
    end
    close();
  endtask

  task automatic test_prefill();
    bring_up();
    host.profile_commit(0, host.param0(is128(), FmapElu1, GateVector, 1'b1), Eps);
    host.ctx_create(0, heads, is128(), 0);
    run_job(0, 0, 0, heads, tokens);
    run_job(0, 0, 0, heads, 1);
    close();
  endtask

  task automatic test_partial_heads();
    bring_up();
    host.profile_commit(0, host.param0(is128(), FmapElu1, GateScalar, 1'b1), Eps);
    host.ctx_create(0, 8, is128(), 0, 32'h0000_00F0);
    run_job(0, 0, 0, 4, 2);
    run_job(0, 0, 4, 4, 2);
    run_job(0, 0, 0, 8, 2);
    run_job(0, 0, 2, 3, 1);
    close();
  endtask

  task automatic test_norm();
    bring_up();
    host.profile_commit(0, host.param0(is128(), FmapElu1, GateScalar, 1'b1), Eps);
    host.profile_commit(1, host.param0(is128(), FmapElu1, GateScalar, 1'b0), Eps);
    host.profile_commit(2, host.param0(is128(), FmapElu1, GateScalar, 1'b1, 1'b1), Eps);
    host.ctx_create(0, 2, is128(), 0);
    for (int j = 0; j < 2; j++) for (int slot = 0; slot < 3; slot++) run_job(0, slot, 0, 2, 3);
    close();
  endtask

  task automatic test_gating();
    bring_up();
    host.profile_commit(0, host.param0(is128(), FmapElu1, GateNone, 1'b1), Eps);
    host.profile_commit(1, host.param0(is128(), FmapElu1, GateScalar, 1'b1), Eps);
    host.profile_commit(2, host.param0(is128(), FmapElu1, GateVector, 1'b1), Eps);
    host.ctx_create(0, 2, is128(), 0);
    for (int j = 0; j < 2; j++) for (int slot = 0; slot < 3; slot++) run_job(0, slot, 0, 2, 3);
    close();
  endtask

  task automatic test_fmap();
    bring_up();
    host.profile_commit(0, host.param0(is128(), FmapIdentity, GateScalar, 1'b0), Eps);
    host.profile_commit(1, host.param0(is128(), FmapRelu, GateScalar, 1'b1), Eps);
    host.profile_commit(2, host.param0(is128(), FmapElu1, GateScalar, 1'b1), Eps);
    host.profile_commit(3, host.param0(is128(), FmapQuad, GateScalar, 1'b1), Eps);
    host.ctx_create(0, 2, is128(), 0);
    for (int j = 0; j < 2; j++) for (int slot = 0; slot < 4; slot++) run_job(0, slot, 0, 2, 3);
    close();
  endtask

  // log-decay of -inf, -0 and +0 gives decays of exactly 0 and 1
  task automatic test_decay_edges();
    bit [15:0] edge_values[4] = '{16'hFF80, 16'h8000, 16'h0000, 16'hFF80};
    bring_up();
    host.profile_commit(0, host.param0(is128(), FmapElu1, GateVector, 1'b1), Eps);
    host.profile_commit(1, host.param0(is128(), FmapElu1, GateScalar, 1'b1), Eps);
    host.ctx_create(0, 2, is128(), 0, '0);
    for (int slot = 0; slot < 2; slot++) begin
      for (int j = 0; j < 2; j++) begin
        job_t job = host.make_job(0, slot, 0, 2, 4);
        longint unsigned g = host.job_addr(job, 10);
        for (longint unsigned offset = 0; offset < 2 * 4 * 2 * dim; offset += 64) begin
          bit [511:0] line;
          for (int e = 0; e < 32; e++)
          line[16*e+:16] = (j == 0) ? edge_values[(e+offset/64)%4] :
              ($urandom_range(1) ? edge_values[$urandom_range(3)] : 16'hBC00);
          host.put_line(g + offset, line);
        end
        host.submit(job, 0);
      end
    end
    close();
  endtask

  // q = -k and q = 0 with the identity map put the denominator at or below epsilon
  task automatic test_small_denominator();
    bring_up();
    host.profile_commit(0, host.param0(is128(), FmapIdentity, GateNone, 1'b1), EpsLarge);
    for (int c = 0; c < 2; c++) begin
      job_t job;
      longint unsigned q;
      longint unsigned k;
      host.ctx_create(c, 1, is128(), 0);
      job = host.make_job(c, 0, 0, 1, 1);
      q   = host.job_addr(job, 4);
      k   = host.job_addr(job, 6);
      for (longint unsigned offset = 0; offset < 2 * dim; offset += 64) begin
        bit [511:0] line = tb_top.mem.read_line(k + offset);
        for (int e = 0; e < 32; e++) line[16*e+15] = ~line[16*e+15];
        host.put_line(q + offset, c == 0 ? line : '0);
      end
      host.submit(job, 0);
    end
    close();
  endtask

  // contexts of both head dimensions spread over the four rings
  task automatic test_multi_ring();
    job_t batch[$];
    bring_up(4);
    host.profile_commit(0, host.param0(1'b1, FmapElu1, GateScalar, 1'b1), Eps);
    host.profile_commit(1, host.param0(1'b0, FmapElu1, GateVector, 1'b1), Eps);
    for (int c = 0; c < 8; c++) host.ctx_create(c, 2 + c % 3, c % 2 == 0, c % 4, c < 4 ? '1 : '0);
    for (int j = 0; j < 3; j++)
      for (int c = 0; c < 8; c++) begin
        job_t job = host.make_job(c, c % 2, 0, 2 + c % 3, 1 + j);
        host.queue_job(job, c % 4);
      end
    for (int n = 0; n < 4; n++) host.doorbell(n);
    close();
  endtask

  function automatic int unsigned weight_sum(input int unsigned weights[NumRings]);
    int unsigned total = 0;
    foreach (weights[n]) total += weights[n];
    return total;
  endfunction

  // Whole rounds from fetch start on, each with exactly the weights sampled at its start: some
  // rounds of the early weights, then rounds of the late ones. A round that starts at or before
  // fetch early_end began before the weight write and takes the early weights, one that starts
  // after late_start the late ones, and one between may take either. Returns the most rounds
  // matched before the order runs out, or -1. The order within a round is left to the fetch
  // monitor, so the write is placed to within a round, not to one fetch.
  function automatic int fit_rounds(
      input int order[$], input int unsigned start, input int unsigned early[NumRings],
      input int unsigned late[NumRings], input int early_end, input int late_start);
    int best = -1;
    for (
        int early_rounds = 0;
        early_rounds == 0 || int'(start + (early_rounds - 1) * weight_sum(early)) <= late_start;
        early_rounds++
    ) begin
      int unsigned at = start;
      int matched = 0;
      bit fits = 1'b1;
      for (int round = 0; fits; round++) begin
        bit use_late = round >= early_rounds;
        int unsigned weights[NumRings];
        int unsigned count[NumRings] = '{0, 0, 0, 0};
        if ((use_late && int'(at) <= early_end) || (!use_late && int'(at) > late_start)) begin
          fits = 1'b0;
          break;
        end
        foreach (weights[n]) weights[n] = use_late ? late[n] : early[n];
        if (at + weight_sum(weights) > order.size()) break;
        for (int unsigned i = at; i < at + weight_sum(weights); i++) count[order[i]]++;
        foreach (count[n]) if (count[n] != weights[n]) fits = 1'b0;
        if (fits) matched++;
        at += weight_sum(weights);
      end
      if (fits && matched > best) best = matched;
    end
    return best;
  endfunction

  // The fetches before the first whole round are what is left of the round under way at the
  // doorbell, at most the early weights of each ring. Every such split is tried, and the order
  // within a round is left to the fetch monitor.
  function automatic int round_phase(input int order[$], input int unsigned early[NumRings],
                                     input int unsigned late[NumRings], input int early_end,
                                     input int late_start, input int unsigned rounds);
    for (int unsigned phase = 0; phase < weight_sum(early); phase++) begin
      int unsigned count[NumRings] = '{0, 0, 0, 0};
      bit fits = order.size() >= phase;
      for (int unsigned i = 0; i < phase && fits; i++) count[order[i]]++;
      foreach (count[n]) if (count[n] > early[n]) fits = 1'b0;
      if (fits && fit_rounds(order, phase, early, late, early_end, late_start) >= int'(rounds))
        return int'(phase);
    end
    return -1;
  endfunction

  function automatic string weight_text(input int unsigned weights[NumRings]);
    return $sformatf("%0d %0d %0d %0d", weights[0], weights[1], weights[2], weights[3]);
  endfunction

  // Rings 1 to 3 fill the job table with jobs whose q reads are held back, then every ring is
  // given work for the round under way and the rounds checked after it. Each entry that frees is
  // then one arbitration among four rings with work and credit. With a change, ring 0's weight
  // is written after ring 0's first fetch that follows another ring's, past the first round.
  // Each ring has contexts of its own, so that the records of a context come in submission order.
  task automatic ring_fair_phase(input int unsigned early[NumRings],
                                 input int unsigned late[NumRings], input int unsigned table_jobs,
                                 input int contexts_per_ring);
    localparam int unsigned HoldCycles = 1000;
    localparam int unsigned Rounds = 3;
    bit change = 1'b0;
    int unsigned supply[NumRings];
    int unsigned entries;
    int unsigned first;
    int early_end = -1;
    int late_start = -1;
    int order[$];
    int phase;
    string text = "";
    string described = weight_text(early);
    int unsigned early_total = weight_sum(early);
    bit [31:0] status;
    longint unsigned start;

    foreach (early[n]) if (early[n] != late[n]) change = 1'b1;
    for (int n = 0; n < NumRings; n++) begin
      host.sq_weight[n] = early[n];
      host.reg_write(RegSqBase + 16'(32 * n) + SqWeight, early[n]);
      supply[n] = (Rounds + 1) * early[n] + (change ? Rounds * late[n] : 0) + 1;
    end

    // the fill
    for (int unsigned j = 0; j < table_jobs; j++) begin
      int ring = 1 + j % 3;
      job_t job = host.make_job(ring * contexts_per_ring + (j / 3) % contexts_per_ring, 0, 0, 1, 1);
      tb_top.mem.add_read_delay(host.job_addr(job, 4), host.job_addr(job, 4) + 128, HoldCycles);
      host.queue_job(job, ring);
    end
    for (int n = 1; n < NumRings; n++) host.doorbell(n);
    start = tb_top.cycle;
    do begin
      entries = 0;
      for (int n = 1; n < NumRings; n++) begin
        host.reg_read(RegSqBase + 16'(32 * n) + SqStatus, status);
        entries += status[15:8];
      end
    end while (entries != table_jobs && tb_top.cycle - start < HoldCycles / 2);
    if (entries != table_jobs)
      host.fail($sformatf("%0d of %0d job-table entries taken by the fill", entries, table_jobs));

    // every ring rung while the table is full
    first = tb_top.fetch_mon.fetch_ring.size();
    for (int n = 0; n < NumRings; n++)
      for (int unsigned j = 0; j < supply[n]; j++) begin
        job_t job = host.make_job(n * contexts_per_ring + j % contexts_per_ring, 0, 0, 1, 1);
        host.queue_job(job, n);
      end
    for (int n = 0; n < NumRings; n++) host.doorbell(n);
    if (tb_top.fetch_mon.fetch_ring.size() != first)
      host.fail("a descriptor was fetched before every ring was rung, so the table was not full");

    // the weight write, between two fetches
    if (change) begin
      start = tb_top.cycle;
      while (early_end < 0 && tb_top.cycle - start < 100_000) begin
        int unsigned seen;
        @(posedge tb_top.clk);
        seen = tb_top.fetch_mon.fetch_ring.size();
        if (seen > first + early_total && tb_top.fetch_mon.fetch_ring[seen-1] == 0 &&
            tb_top.fetch_mon.fetch_ring[seen-2] != 0)
          early_end = int'(seen - first) - 1;
      end
      if (early_end < 0) host.fail("ring 0 was not fetched after another ring");
      host.sq_weight[0] = late[0];
      host.reg_write(RegSqBase + SqWeight, late[0]);
      late_start = int'(tb_top.fetch_mon.fetch_ring.size() - first);
      described = {
        described, " then ", weight_text(late), $sformatf(" after fetch %0d", early_end)
      };
    end
    host.wait_done();
    tb_top.mem.clear_errors();

    // the order while every ring still had work
    for (int i = first; i < tb_top.fetch_mon.fetch_ring.size(); i++) begin
      int n = tb_top.fetch_mon.fetch_ring[i];
      if (supply[n] == 1) break;
      supply[n]--;
      order.push_back(n);
    end
    foreach (order[i]) text = {text, $sformatf("%0d", order[i])};
    phase = round_phase(order, early, late, early_end, late_start, change ? Rounds + 1 : Rounds);
    if (phase < 0)
      host.fail(
          $sformatf(
          "weights %s: fetch order %s is not in rounds of exactly the weights", described, text));
    else
      $display(
          "%s: weights %s, fetch order %s, first whole round at fetch %0d",
          name,
          described,
          text,
          phase
      );
  endtask

  task automatic test_ring_fair();
    int unsigned static_weights[NumRings] = '{3, 1, 2, 1};
    int unsigned early[NumRings] = '{2, 1, 3, 1};
    int unsigned late[NumRings] = '{1, 1, 3, 1};
    int contexts_per_ring = 2;
    bit [31:0] config_value;
    bring_up(NumRings);
    host.profile_commit(0, host.param0(1'b0, FmapElu1, GateScalar, 1'b1), Eps);
    for (int c = 0; c < NumRings * contexts_per_ring; c++)
      host.ctx_create(c, 1, 1'b0, c / contexts_per_ring);
    host.reg_read(RegConfig, config_value);
    ring_fair_phase(static_weights, static_weights, config_value[31:24], contexts_per_ring);
    ring_fair_phase(early, late, config_value[31:24], contexts_per_ring);
    close();
  endtask

  // Every ring is rung while the engine is off, so that the first choice after reset is made
  // among four rings. The second batch finds every ring empty partway through a round.
  task automatic test_ring_first();
    bring_up(NumRings);
    host.profile_commit(0, host.param0(1'b0, FmapElu1, GateScalar, 1'b1), Eps);
    for (int n = 0; n < NumRings; n++) host.ctx_create(n, 1, 1'b0, n);
    for (int batch = 0; batch < 2; batch++) begin
      int unsigned first = tb_top.fetch_mon.fetch_ring.size();
      string text = "";
      host.reg_write(RegCtrl, 32'h0);
      for (int n = 0; n < NumRings; n++) begin
        job_t job = host.make_job(n, 0, 0, 1, 1);
        host.queue_job(job, n);
      end
      for (int n = 0; n < NumRings; n++) host.doorbell(n);
      if (tb_top.fetch_mon.fetch_ring.size() != first)
        host.fail("a descriptor was fetched while the engine was off");
      host.reg_write(RegCtrl, 32'h1);
      host.wait_done();
      for (int i = first; i < tb_top.fetch_mon.fetch_ring.size(); i++) begin
        text = {text, $sformatf("%0d", tb_top.fetch_mon.fetch_ring[i])};
      end
      $display("%s: batch %0d fetch order %s", name, batch, text);
    end
    close();
  endtask

  task automatic test_random();
    bring_up(2);
    tb_top.mem.set_latency(60, 55);
    tb_top.mem.set_backpressure(25, 25, 25, 25, 25);
    host.profile_commit(0, host.param0(1'b1, FmapElu1, GateScalar, 1'b1), Eps);
    host.profile_commit(1, host.param0(1'b1, FmapRelu, GateVector, 1'b0), Eps);
    host.profile_commit(2, host.param0(1'b0, FmapElu1, GateVector, 1'b1), Eps);
    host.profile_commit(3, host.param0(1'b0, FmapQuad, GateNone, 1'b1), Eps);
    for (int c = 0; c < 6; c++) host.ctx_create(c, 1 + $urandom_range(5), c % 2 == 0, c % 2, '0);
    for (int j = 0; j < jobs; j++) begin
      int c = $urandom_range(5);
      int count = 1 + $urandom_range(host.contexts[c].heads - 1);
      int h0 = $urandom_range(host.contexts[c].heads - count);
      int slot = (host.contexts[c].dim128 ? 0 : 2) + $urandom_range(1);
      run_job(c, slot, h0, count, 1 + $urandom_range(7), c % 2);
      if ($urandom_range(3) == 0) repeat ($urandom_range(500)) @(posedge tb_top.clk);
    end
    close();
  endtask

  // joint reset with jobs in flight, then recovery by the committed host tags
  task automatic test_reset_traffic();
    job_t resubmit[$];
    bit [31:0] param = host.param0(is128(), FmapElu1, GateScalar, 1'b1);
    bring_up();
    tb_top.mem.set_latency(40, 30);
    host.profile_commit(0, param, Eps);
    for (int c = 0; c < 4; c++) host.ctx_create(c, 2, is128(), 0);
    for (int j = 0; j < 3; j++) for (int c = 0; c < 4; c++) run_job(c, 0, 0, 2, 1 + j);
    repeat (1500 + $urandom_range(3000)) @(posedge tb_top.clk);
    host.stop_polling();
    $display("reset with %0d jobs outstanding, %0d records seen", host.outstanding.size(),
             host.records_seen);

    first_cycle_access();
    host.recover(resubmit);
    for (int s = 0; s < 8; s++) begin
      host.prof_version[s] = 0;
      host.prof_current[s] = 0;
      host.prof_pending[s] = 0;
      host.prof_superseded[s] = 0;
    end
    host.init();
    host.ring_setup(0, 6, 8'd1);
    host.profile_commit(0, param, Eps);
    host.start_polling();
    foreach (resubmit[i]) host.submit(resubmit[i], 0);
    close();
  endtask

  // a long job ahead of a short one on one ring, under random write-response latency
  task automatic test_out_of_order();
    int unsigned long_tag;
    int unsigned short_tag;
    job_t job;
    bring_up();
    tb_top.mem.set_latency(50, 49);
    host.profile_commit(0, host.param0(1'b1, FmapElu1, GateScalar, 1'b1), Eps);
    host.ctx_create(0, 2, 1'b1, 0);
    host.ctx_create(1, 1, 1'b1, 0);
    job = host.make_job(0, 0, 0, 2, tokens);
    host.submit(job, 0);
    long_tag = job.tag;
    job = host.make_job(1, 0, 0, 1, 1);
    host.submit(job, 0);
    short_tag = job.tag;
    for (int j = 0; j < 3; j++) run_job(1, 0, 0, 1, 1);
    host.wait_done();
    if (host.completion_order.size() == 0 || host.completion_order[0] != short_tag)
      host.fail($sformatf(
                "short job %0d did not complete ahead of long job %0d", short_tag, long_tag));
    close();
  endtask

  initial begin
    void'($value$plusargs("test=%s", name));
    void'($value$plusargs("dim=%d", dim));
    void'($value$plusargs("heads=%d", heads));
    void'($value$plusargs("tokens=%d", tokens));
    void'($value$plusargs("jobs=%d", jobs));
    $display("test %s: dim %0d heads %0d tokens %0d jobs %0d", name, dim, heads, tokens, jobs);
    if (!(name inside {"decode", "prefill", "partial_heads", "norm", "gating", "fmap",
                       "decay_edges", "small_denominator", "multi_ring", "random",
                       "reset_traffic", "out_of_order", "err_job",
                       "err_last_state_write", "err_desc_halt", "err_ctx_read",
                       "err_record_write", "err_reset_fresh", "target_prefill",
                       "target_prefill_ring", "target_decode",
                       "target_reconfig", "cmd_sequence", "cmd_behind_desc",
                       "mig_read_error", "mig_write_error", "mig_reset_fill",
                       "mig_reset_commit", "mig_reset_copy", "mig_two",
                       "mig_behind_invalidate_all", "mig_starve", "mig_overlap", "mig_landed",
                       "ab_overlap",
                       "invalidate_younger", "invalidate_evict", "invalidate_all_commit",
                       "profile_supersede", "irq", "case", "ring_fair", "ring_first",
                       "stress", "cache_churn", "ring", "target_rollback", "fp8"})) begin
      $display("TEST FAILED");
      $fatal(1, "unknown test '%s'", name);
    end
  end

  // one process per test keeps each generated coroutine small
  initial if (selected("decode")) test_decode();
  initial if (selected("prefill")) test_prefill();
  initial if (selected("partial_heads")) test_partial_heads();
  initial if (selected("norm")) test_norm();
  initial if (selected("gating")) test_gating();
  initial if (selected("fmap")) test_fmap();
  initial if (selected("decay_edges")) test_decay_edges();
  initial if (selected("small_denominator")) test_small_denominator();
  initial if (selected("multi_ring")) test_multi_ring();
  initial if (selected("random")) test_random();
  initial if (selected("reset_traffic")) test_reset_traffic();
  initial if (selected("out_of_order")) test_out_of_order();
  initial if (selected("ring_fair")) test_ring_fair();
  initial if (selected("ring_first")) test_ring_first();

endmodule

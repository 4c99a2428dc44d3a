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
                       "err_record_write", "err_reset_fresh", "target_prefill", "target_decode",
                       "target_reconfig", "cmd_sequence", "cmd_behind_desc",
                       "mig_read_error", "mig_write_error", "mig_reset_fill",
                       "mig_reset_commit", "mig_reset_copy", "mig_two",
                       "mig_behind_invalidate_all", "mig_starve", "mig_overlap", "ab_overlap",
                       "invalidate_younger", "invalidate_evict", "invalidate_all_commit",
                       "profile_supersede", "irq", "case",
                       "stress", "cache_churn"})) begin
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

endmodule

module mel_tests_ring;

  /* verilator lint_off WIDTHEXPAND */  // testbench arithmetic mixes 32- and 64-bit counters
  /* verilator lint_off WIDTHTRUNC */  // byte and field slices of 64-bit addresses are intended
  /* verilator lint_off BLKSEQ */  // behavioural bookkeeping is blocking, outputs use nonblocking
  /* verilator lint_off PROCASSINIT */  // testbench variables start from declared values
  /* verilator lint_off UNUSEDSIGNAL */  // monitors take whole channels and use part of them
  import mel_model_dpi::*;
  import mel_tb_pkg::*;

  localparam bit [31:0] Eps = 32'h3586_37BD;
  localparam int FmapElu1 = 2;
  localparam int GateVector = 2;
  localparam bit [1:0] RespSlvErr = 2'b10;
  localparam bit [1:0] CtxActive = 2'd1;
  localparam bit [1:0] CtxFaulted = 2'd3;
  localparam longint unsigned HeadBytes = 65536;
  localparam longint unsigned NormOffset = 32 * 65536;
  localparam longint unsigned RingStride = 64'h20_4000;
  localparam bit [15:0] RegCtrl = 16'h008;
  localparam bit [15:0] RegStatus = 16'h00C;
  localparam bit [15:0] RegCmdPost = 16'h31C;
  localparam bit [15:0] RegCmdStatus = 16'h320;

  string chosen = "";
  int unsigned rb1_tokens = 64;
  int unsigned epochs = 3;
  int unsigned epoch_ops = 24;

  initial begin
    void'($value$plusargs("case=%s", chosen));
    void'($value$plusargs("rb1_tokens=%d", rb1_tokens));
    void'($value$plusargs("epochs=%d", epochs));
    void'($value$plusargs("epoch_ops=%d", epoch_ops));
    if (tests.selected("ring") && !(chosen inside {"contexts", "rb1", "rb2", "rb3", "m4",
                                                   "random"})) begin
      $display("TEST FAILED");
      $fatal(1, "unknown ring case '%s'", chosen);
    end
  end

  function automatic bit selected(input string name);
    return tests.selected("ring") && chosen == name;
  endfunction

  // state and z writes of every job
  mel_spill_check spills (
      .clk    (tb_top.clk),
      .rst_n  (tb_top.rst_n),
      .awvalid(tb_top.m_axi_awvalid),
      .awready(tb_top.m_axi_awready),
      .awid   (tb_top.m_axi_awid),
      .awaddr (tb_top.m_axi_awaddr),
      .awlen  (tb_top.m_axi_awlen),
      .wvalid (tb_top.m_axi_wvalid),
      .wready (tb_top.m_axi_wready),
      .wdata  (tb_top.m_axi_wdata)
  );

  initial if (tests.selected("ring")) spills.start();

  task automatic close();
    spills.report({"ring_", chosen});
    tests.close();
  endtask

  // helpers
  function automatic longint unsigned entry_addr(input int ctx);
    return host.table_base + 64 * ctx;
  endfunction

  function automatic bit [511:0] entry_of(input int ctx);
    return host.entry_line(ctx);
  endfunction

  function automatic int unsigned cur_of(input int ctx, input int head);
    return tb_top.mon.entry_cur(entry_of(ctx), head);
  endfunction

  function automatic int unsigned run_of(input int ctx, input int head);
    return tb_top.mon.entry_run(entry_of(ctx), head);
  endfunction

  function automatic void expect_code(input int unsigned tag, input bit [7:0] code,
                                      input string what);
    if (!host.record_code.exists(tag)) host.fail($sformatf("%s: tag %0d has no record", what, tag));
    else if (host.record_code[tag] != code)
      host.fail($sformatf("%s: tag %0d completed with %h, expected %h", what, tag,
                          host.record_code[tag], code));
  endfunction

  function automatic void expect_ring(input int ctx, input int head, input int unsigned cur,
                                      input int unsigned run, input string what);
    if (cur_of(ctx, head) != cur || run_of(ctx, head) != run)
      host.fail($sformatf("%s: ctx %0d head %0d has cur %0d run %0d, expected %0d and %0d", what,
                          ctx, head, cur_of(ctx, head), run_of(ctx, head), cur, run));
  endfunction

  function automatic void expect_state(input int ctx, input bit [1:0] state, input string what);
    bit [511:0] entry = entry_of(ctx);
    if (entry[193:192] != state)
      host.fail($sformatf("%s: ctx %0d in state %0d, expected %0d", what, ctx, entry[193:192],
                          state));
  endfunction

  task automatic bring_up(input int rings = 1, input int unsigned log2_size = 6);
    tests.bring_up(rings, log2_size);
    host.profile_commit(0, host.param0(1'b0, FmapElu1, GateVector, 1'b1), Eps);
    host.profile_commit(1, host.param0(1'b1, FmapElu1, GateVector, 1'b1), Eps);
  endtask

  function automatic int slot_of(input int ctx);
    return host.contexts[ctx].dim128 ? 1 : 0;
  endfunction

  // verify job from head0
  task automatic job(input int ctx, input int tokens, output int unsigned tag, input int head0 = 0,
                     input int heads = -1, input bit ring_now = 1'b1);
    job_t batch;
    if (heads < 0) heads = host.contexts[ctx].heads - head0;
    batch = host.make_job(ctx, slot_of(ctx), head0, heads, tokens);
    host.queue_job(batch, host.contexts[ctx].ring);
    if (ring_now) host.doorbell(host.contexts[ctx].ring);
    tag = batch.tag;
  endtask

  task automatic rollback(input int ctx, input int positions, output int unsigned tag,
                          input bit in_ring = 1'b1, input int head0 = 0, input int heads = -1);
    host.rollback(ctx, positions, host.contexts[ctx].ring, in_ring, head0, heads);
    tag = host.last_tag();
  endtask

  task automatic command(input bit [3:0] op, input int ctx, output int unsigned tag,
                         input bit in_ring = 1'b0);
    job_t cmd = host.make_cmd(op, ctx, host.cmd_config(host.contexts[ctx].heads,
                                                       host.contexts[ctx].dim128));
    if (in_ring) begin
      host.enqueue_cmd(cmd, host.contexts[ctx].ring);
      host.doorbell(host.contexts[ctx].ring);
    end else host.post(cmd, host.contexts[ctx].ring);
    tag = cmd.tag;
  endtask

  task automatic resume(input int ctx);
    int unsigned tag;
    command(CmdResume, ctx, tag);
    host.wait_done();
    expect_code(tag, CodeOk, "resume");
  endtask

  // rollbacks of every length
  task automatic rollback_each(input int ctx, input int areas);
    int unsigned tag;
    for (int n = 1; n <= areas - 2; n++) begin
      int unsigned cur = cur_of(ctx, 0);
      job(ctx, areas - 1, tag);
      rollback(ctx, n, tag);
      host.wait_done();
      expect_code(tag, CodeOk, $sformatf("rollback %0d on a ring of %0d", n, areas));
      expect_ring(ctx, 0, (cur + areas - 1 - n) % areas, areas - 2 - n,
                  $sformatf("rollback %0d", n));
    end
  endtask

  // joint engine reset
  task automatic engine_reset(input bit quiesce);
    bit [31:0] status;
    longint unsigned start = tb_top.cycle;
    if (quiesce) begin
      host.reg_write(RegCtrl, 32'h3);
      do
        host.reg_read(RegStatus, status);
      while (status[3:2] != 2'b11 && tb_top.cycle - start < 200_000);
      if (status[3:2] != 2'b11) host.fail($sformatf("STATUS %h after the quiesce", status));
    end
    host.stop_polling();
    tests.first_cycle_access();
    for (int s = 0; s < 8; s++) begin
      host.prof_version[s] = 0;
      host.prof_current[s] = 0;
      host.prof_pending[s] = 0;
      host.prof_superseded[s] = 0;
    end
    host.init();
    for (int n = 0; n < 4; n++) if (host.ring_on[n]) host.ring_setup(n, host.ring_log2[n], 8'(n + 1));
    host.profile_commit(0, host.param0(1'b0, FmapElu1, GateVector, 1'b1), Eps);
    host.profile_commit(1, host.param0(1'b1, FmapElu1, GateVector, 1'b1), Eps);
    host.start_polling();
  endtask

  // one ring walked through
  task automatic walk_ring(input int ctx, input int areas);
    int unsigned tag;
    int unsigned refused;
    int unsigned behind;
    string what = $sformatf("ring of %0d", areas);

    // fresh first job
    job(ctx, 1, tag);
    rollback(ctx, 1, refused);
    job(ctx, 1, behind);
    host.wait_done();
    expect_code(refused, CodeRollbackRange, {what, ": rollback after a first job of 1 token"});
    expect_code(behind, CodeCtxFaulted, {what, ": job behind a refused rollback"});
    expect_state(ctx, CtxFaulted, {what, ": refused rollback"});
    resume(ctx);

    // jobs of 1 to 24 tokens
    for (int tokens = 1; tokens <= (areas == 10 ? 9 : areas + 1); tokens++) begin
      job(ctx, tokens, tag);
      host.wait_done();
    end
    job(ctx, 24, tag);
    host.wait_done();
    expect_ring(ctx, 0, cur_of(ctx, 0), areas - 2, {what, ": after a long job"});

    // rollbacks behind full runs
    rollback_each(ctx, areas);

    // posted and single-head rollbacks
    job(ctx, 2, tag);
    host.wait_done();
    rollback(ctx, 1, tag, 1'b0);
    host.wait_done();
    expect_code(tag, CodeOk, {what, ": posted rollback"});
    job(ctx, 2, tag, 1, 1);
    rollback(ctx, 1, tag, 1'b1, 1, 1);
    host.wait_done();
    expect_code(tag, CodeOk, {what, ": rollback of head 1"});
  endtask

  task automatic test_contexts();
    int unsigned tag;
    int unsigned last_refused;
    int areas[3] = '{3, 4, 10};
    int positions[2] = '{0, 9};
    bit [511:0] kept;
    bit [31:0] layout;
    job_t cmd;
    bring_up(2);

    // rings set up by RESET
    for (int i = 0; i < 3; i++) host.ring_reset(i, 2, i == 1, areas[i], 0, i != 1);
    host.ring_reset(3, 2, 1'b0, 10, 1);
    host.wait_done();
    for (int i = 0; i < 3; i++) walk_ring(i, areas[i]);

    // three-token first job
    job(3, 3, tag);
    rollback(3, 2, tag);
    host.wait_done();
    expect_code(tag, CodeOk, "rollback 2 after a first job of 3 tokens");
    expect_ring(3, 0, 1, 0, "rollback 2 after a first job of 3 tokens");

    // positions and heads refused
    job(3, 9, tag);
    host.wait_done();
    foreach (positions[i]) begin
      kept = entry_of(3);
      rollback(3, positions[i], tag);
      host.wait_done();
      expect_code(tag, CodeRollbackRange, $sformatf("rollback of %0d", positions[i]));
      expect_ring(3, 0, tb_top.mon.entry_cur(kept, 0), tb_top.mon.entry_run(kept, 0),
                  $sformatf("rollback of %0d", positions[i]));
      resume(3);
    end
    rollback(3, 1, tag, 1'b1, 0, 0);
    host.wait_done();
    expect_code(tag, CodeRollbackRange, "rollback of no heads");
    resume(3);
    rollback(3, 1, tag, 1'b1, 1, 2);
    host.wait_done();
    expect_code(tag, CodeRollbackRange, "rollback past the head count");

    // states that refuse a rollback
    kept = entry_of(3);
    rollback(3, 1, tag);
    host.wait_done();
    expect_code(tag, CodeCtxFaulted, "rollback of a faulted context");
    if (entry_of(3) != kept) host.fail("a rollback of a faulted context wrote the entry");
    resume(3);
    command(CmdSuspend, 3, tag, 1'b1);
    host.wait_done();
    kept = entry_of(3);
    rollback(3, 1, tag);
    host.wait_done();
    expect_code(tag, CodeCtxSuspended, "rollback of a suspended context");
    if (entry_of(3) != kept) host.fail("a rollback of a suspended context wrote the entry");
    resume(3);
    command(CmdDelete, 3, tag, 1'b1);
    rollback(3, 1, tag);
    host.wait_done();
    expect_code(tag, CodeCtxInvalid, "rollback of a deleted context");

    // rollback of an A/B pair
    host.ctx_create(8, 2, 1'b0, 0, '0);
    rollback(8, 1, tag);
    host.wait_done();
    expect_code(tag, CodeRollbackRange, "rollback of an A/B context");
    resume(8);
    job(8, 3, tag);
    host.wait_done();

    // refused command descriptors
    kept = entry_of(0);
    cmd = host.as_descriptor(host.make_cmd(CmdRollback, 0, host.cmd_config(1, 1'b0, 1'b0, 0, 0, 1)));
    cmd.words[9] = 32'h100;
    host.enqueue_cmd(cmd, 0);
    cmd = host.as_descriptor(host.make_cmd(CmdRollback, 0, host.cmd_config(1, 1'b0, 1'b0, 0, 0, 1)));
    cmd.words[1][29] = 1'b1;
    host.enqueue_cmd(cmd, 0);
    cmd = host.as_descriptor(host.make_cmd(4'd9, 0, 0));
    host.enqueue_cmd(cmd, 0);
    cmd = host.as_descriptor(host.make_cmd(CmdReset, 0, host.cmd_config(2, 1'b0, 1'b1, 2)));
    host.enqueue_cmd(cmd, 0);
    cmd = host.as_descriptor(host.make_cmd(CmdMigrate, 0, host.cmd_config(2, 1'b0, 1'b0, 11)));
    host.enqueue_cmd(cmd, 0);
    cmd = host.as_descriptor(host.make_cmd(CmdReset, 0, host.cmd_config(2, 1'b0, 1'b1, 5)));
    cmd.words[6] = 0;
    host.enqueue_cmd(cmd, 0);
    last_refused = cmd.tag;
    host.doorbell(0);
    host.wait_done();
    for (int t = last_refused - 5; t <= last_refused; t++)
      expect_code(t, t < last_refused - 3 ? CodeBadDesc : CodeBadCmd, "refused command descriptor");
    if (entry_of(0) != kept) host.fail("a refused command descriptor changed the entry");

    // entry with RING 2
    host.ring_ctx_create(9, 1, 1'b0, 0, 4, 0, 0);
    layout = tb_top.mem.read32(entry_addr(9) + 24);
    host.put32(entry_addr(9) + 24, {layout[31:24], 4'd2, layout[19:0]});
    job(9, 1, tag);
    host.wait_done();
    expect_code(tag, CodeCtxInvalid, "job on an entry with RING 2");
    close();
  endtask

  // writes into the run
  longint unsigned watch_lo = 0;
  longint unsigned watch_hi = 0;
  longint unsigned first_run_aw = 0;
  longint unsigned first_aw = 0;

  always @(posedge tb_top.clk)
    if (tb_top.m_axi_awvalid && tb_top.m_axi_awready && tb_top.m_axi_awaddr >= watch_lo &&
        tb_top.m_axi_awaddr < watch_hi) begin
      if (first_aw == 0) first_aw = tb_top.cycle;
      if (first_run_aw == 0 && tb_top.m_axi_awaddr >= watch_lo + 2 * RingStride)
        first_run_aw = tb_top.cycle;
    end

  function automatic longint unsigned first_entry_ack(input int ctx, input longint unsigned since);
    foreach (tb_top.mon.entry_history[i])
    if (tb_top.mon.entry_history[i].ctx == ctx && tb_top.mon.entry_history[i].at >= since)
      return tb_top.mon.entry_history[i].at;
    return 0;
  endfunction

  task automatic test_rb1();
    int unsigned tag;
    int unsigned first;
    int unsigned refused;
    longint unsigned sent;
    longint unsigned ahead_ack;
    job_t resubmit[$];
    bring_up(1);
    tb_top.mem.set_latency(60, 40);

    // ring of 10, cur 0, run 8, so areas 2 to 9 hold the run
    host.ring_ctx_create(0, 1, 1'b0, 0, 10, 0, 8, '0);
    watch_lo = host.contexts[0].area_a;
    watch_hi = watch_lo + 10 * RingStride;
    host.inject_write_error(entry_addr(0), 64, RespSlvErr, 1'b0, 1, 1);
    sent = tb_top.cycle;
    job(0, rb1_tokens, first);
    host.wait_done();
    host.clear_injected();
    ahead_ack = first_entry_ack(0, sent);
    $display("rb1: job of %0d tokens, write-ahead answered at %0d, first write into the run at %0d",
             rb1_tokens, ahead_ack, first_run_aw);
    if (ahead_ack == 0 || first_run_aw == 0) host.fail("rb1: no write-ahead or no write into the run");
    else if (first_run_aw <= ahead_ack)
      host.fail("rb1: a state write entered the run before the write-ahead returned");
    expect_code(first, CodeTableWrite, "rb1: job with a failed commit");
    expect_ring(0, 0, 0, 0, "rb1: entry after the failed commit");
    resume(0);
    rollback(0, 1, refused);
    host.wait_done();
    expect_code(refused, CodeRollbackRange, "rb1: rollback 1 after the failed commit");
    resume(0);
    rollback(0, 8, refused);
    host.wait_done();
    expect_code(refused, CodeRollbackRange, "rb1: rollback 8 after the failed commit");
    resume(0);

    // reset in mid-snapshot
    host.ring_ctx_create(1, 1, 1'b0, 0, 10, 0, 8, '0);
    watch_lo = host.contexts[1].area_a;
    watch_hi = watch_lo + 10 * RingStride;
    first_aw = 0;
    first_run_aw = 0;
    job(1, rb1_tokens, tag);
    while (first_aw == 0 && host.outstanding.exists(tag)) @(posedge tb_top.clk);
    if (!host.outstanding.exists(tag)) host.fail("rb1: the job ended before the reset");
    engine_reset(1'b1);
    host.recover(resubmit);
    $display("rb1: reset after the first snapshot write at %0d, entry run %0d", first_aw,
             run_of(1, 0));
    rollback(1, 8, tag);
    host.wait_done();
    if (host.record_code[tag] != CodeRollbackRange && host.record_code[tag] != CodeOk)
      host.fail($sformatf("rb1: rollback 8 after the reset completed with %h", host.record_code[tag]));
    if (host.ahead_settled == 0 && host.record_code[tag] == CodeRollbackRange)
      host.fail("rb1: rollback refused although the write-ahead never reached memory");
    close();
  endtask

  // refused rollback and MIGRATE
  task automatic test_rb2();
    int unsigned tag;
    int unsigned behind;
    bit [511:0] kept;
    bring_up(1);
    tb_top.mem.set_latency(40, 30);
    for (int c = 0; c < 4; c++) host.ring_ctx_create(c, 2, 1'b0, 0, 10, 3, 5, '0);

    // rollback beyond the run
    kept = entry_of(0);
    rollback(0, 6, tag);
    job(0, 4, behind);
    host.wait_done();
    expect_code(tag, CodeRollbackRange, "rb2: rollback beyond the run");
    expect_code(behind, CodeCtxFaulted, "rb2: job behind the refused rollback");
    expect_state(0, CtxFaulted, "rb2: refused rollback");
    if (entry_of(0)[191:0] != kept[191:0] || entry_of(0)[511:224] != kept[511:224])
      host.fail("rb2: the refused rollback changed more than the state and fault code");
    resume(0);

    // migration to a ring of 10
    job(1, 9, tag);
    host.ring_migrate(1, 10, 0);
    rollback(1, 8, tag);
    host.wait_done();
    expect_code(tag, CodeOk, "rb2: rollback 8 after a migration to a ring of 10");

    // migration to a ring of 4
    job(2, 9, tag);
    host.ring_migrate(2, 4, 0);
    rollback(2, 3, tag);
    job(2, 1, behind);
    host.wait_done();
    expect_code(tag, CodeRollbackRange, "rb2: rollback 3 after a migration to a ring of 4");
    expect_code(behind, CodeCtxFaulted, "rb2: job behind rollback 3");
    resume(2);
    rollback(2, 2, tag);
    host.wait_done();
    expect_code(tag, CodeOk, "rb2: rollback 2 after a migration to a ring of 4");

    // migration to an A/B pair
    host.ring_migrate(3, 0, 0);
    rollback(3, 3, tag);
    job(3, 1, behind);
    host.wait_done();
    expect_code(tag, CodeRollbackRange, "rb2: rollback 3 after a migration to an A/B pair");
    expect_code(behind, CodeCtxFaulted, "rb2: job behind it");
    close();
  endtask

  // full command queue
  task automatic test_rb3();
    int unsigned tag;
    int unsigned queued[$];
    bit [31:0] status;
    logic [1:0] resp;
    longint unsigned start;
    tb_top.apply_reset();
    host.init();
    host.ring_setup(0, 6, 8'd1);
    for (int n = 1; n < 4; n++) host.ring_setup(n, 2, 8'd1);
    host.profile_commit(0, host.param0(1'b0, FmapElu1, GateVector, 1'b1), Eps);
    host.profile_commit(1, host.param0(1'b1, FmapElu1, GateVector, 1'b1), Eps);
    host.start_polling();
    for (int c = 0; c < 4; c++) host.ring_ctx_create(c, 2, 1'b0, 0, 10, 0, 8, '0);
    for (int n = 1; n < 4; n++) host.ctx_create(4 + n, 1, 1'b0, n, '0);

    // Completion ring 1 holds three unread records, so the four commands posted to it wait in
    // the queue. Rings 2 and 3 hold two each.
    for (int n = 1; n < 4; n++) begin
      host.ring_held[n] = 1'b1;
      for (int j = 0; j < (n == 1 ? 3 : 2); j++) job(4 + n, 1, tag);
    end
    start = tb_top.cycle;
    while ((tb_top.mon.record_acks[1] < 3 || tb_top.mon.record_acks[2] < 2 ||
            tb_top.mon.record_acks[3] < 2) && tb_top.cycle - start < 200_000)
      @(posedge tb_top.clk);
    for (int i = 0; i < 4; i++) begin
      command(CmdInvalidate, 5, tag);
      queued.push_back(tag);
    end
    host.reg_read(RegCmdStatus, status);
    if (status[2:0] != 0) host.fail($sformatf("rb3: %0d free command entries, expected none", status[2:0]));
    tb_top.axil.write32_resp(RegCmdPost, {26'd0, 2'd1, CmdInvalidate}, resp);
    if (resp != 2'b10) host.fail($sformatf("rb3: CMD_POST to a full queue answered %0d", resp));

    // verify rounds on ring 0
    for (int round = 0; round < 3; round++) begin
      for (int c = 0; c < 4; c++) begin
        job(c, 5, tag, 0, -1, 1'b0);
        rollback(c, 1 + (c + round) % 4, tag, 1'b1, 0, -1);
      end
      host.doorbell(0);
      start = tb_top.cycle;
      while (host.outstanding.size() > queued.size() + 7 && tb_top.cycle - start < 2_000_000)
        @(posedge tb_top.clk);
      foreach (host.outstanding[t])
      if (host.outstanding[t].ring == 0)
        host.fail($sformatf("rb3: tag %0d of ring 0 did not complete beside the full queue", t));
      host.reg_read(RegCmdStatus, status);
      if (status[2:0] != 0) host.fail("rb3: the command queue drained while ring 1 was full");
    end

    // queue drained
    for (int n = 1; n < 4; n++) host.ring_held[n] = 1'b0;
    host.wait_done();
    foreach (queued[i]) expect_code(queued[i], CodeOk, "rb3: queued invalidate");
    for (int c = 0; c < 4; c++) host.compare_ctx($sformatf("rb3: ctx %0d at the end", c), c);
    close();
  endtask

  // job, rollback and reset
  function automatic void check_rollback_tags(input int ctx, input int unsigned rollback_tag);
    foreach (tb_top.mon.entry_history[i])
    if (tb_top.mon.entry_history[i].ctx == ctx &&
        tb_top.mon.entry_history[i].data[255:224] == rollback_tag &&
        tb_top.mon.entry_history[i].data[287:256] != 1)
      host.fail($sformatf("m4: ctx %0d entry carries rollback tag %0d after %0d commits", ctx,
                          rollback_tag, tb_top.mon.entry_history[i].data[287:256]));
  endfunction

  task automatic test_m4();
    int unsigned tag;
    int unsigned first;
    int unsigned back;
    int unsigned reset_tag;
    int unsigned delays[8] = '{0, 150, 400, 900, 1100, 1300, 1600, 3000};
    longint unsigned start;
    bit [511:0] kept;
    job_t cmd;
    job_t resubmit[$];
    bring_up(1);
    tb_top.mem.set_latency(50, 40);

    // The RESET is rung at a different point of the job each round. Every other round ends in
    // a joint reset as soon as the rollback's entry write returns.
    host.ring_reset(0, 1, 1'b0, 4, 0);
    host.wait_done();
    foreach (delays[i]) begin
      job(0, 3, first, 0, -1, 1'b0);
      rollback(0, 1, back, 1'b1, 0, -1);
      start = tb_top.cycle;
      repeat (delays[i]) @(posedge tb_top.clk);
      cmd = host.make_cmd(CmdReset, 0, host.cmd_config(1));
      host.enqueue_cmd(cmd, 0);
      host.doorbell(0);
      reset_tag = cmd.tag;
      if (i % 2 == 1) begin
        while (host.outstanding.exists(reset_tag) && first_entry_tag(0, back, start) == 0)
          @(posedge tb_top.clk);
        if (host.outstanding.exists(reset_tag)) begin
          $display("m4: joint reset after the rollback's entry write");
          engine_reset(1'b0);
          resubmit.delete();
          host.recover(resubmit);
          foreach (resubmit[j]) host.submit(resubmit[j], 0);
        end
      end
      host.wait_done();
      check_rollback_tags(0, back);
      if (host.record_code.exists(back) && host.record_code[back] == CodeOk &&
          host.record_code[first] != CodeOk)
        host.fail("m4: the rollback acted on an entry without its job");
      if (host.record_code.exists(first) && host.record_code[first] == CodeAborted &&
          host.record_code[back] != CodeAborted)
        host.fail("m4: the reset aborted the job but not the rollback behind it");
      $display("m4: reset after %0d cycles, job %h, rollback %h", delays[i],
               host.record_code.exists(first) ? host.record_code[first] : 8'hFF,
               host.record_code.exists(back) ? host.record_code[back] : 8'hFF);
    end

    // held write-ahead refused
    host.ring_ctx_create(1, 1, 1'b0, 0, 10, 0, 8, '0);
    kept = entry_of(1);
    tb_top.mem.add_write_delay(entry_addr(1), entry_addr(1) + 64, 2000, 1);
    host.inject_write_error(entry_addr(1), 64, RespSlvErr, 1'b0, 1);
    start = tb_top.cycle;
    job(1, 9, tag);
    host.wait_done();
    host.clear_injected();
    expect_code(tag, CodeTableWrite, "m4: held write-ahead refused");
    if (tb_top.cycle - start < 2000) host.fail("m4: the job ended before its write-ahead returned");
    if (entry_of(1) != kept) host.fail("m4: the refused write-ahead changed the entry");
    resume(1);
    rollback(1, 8, tag);
    host.wait_done();
    expect_code(tag, CodeOk, "m4: rollback 8 after the refused write-ahead");

    // refused snapshot write
    host.ring_ctx_create(2, 1, 1'b0, 0, 10, 0, 8, '0);
    host.inject_write_error(host.contexts[2].area_a + 2 * RingStride + 4096, 64, RespSlvErr);
    job(2, 5, tag);
    host.wait_done();
    host.clear_injected();
    expect_code(tag, CodeStateWrite, "m4: refused snapshot write");
    expect_state(2, CtxFaulted, "m4: refused snapshot write");
    expect_ring(2, 0, 0, 4, "m4: refused snapshot write");
    resume(2);
    rollback(2, 4, tag);
    host.wait_done();
    expect_code(tag, CodeOk, "m4: rollback 4 after the refused snapshot write");
    close();
  endtask

  function automatic longint unsigned first_entry_tag(input int ctx, input int unsigned tag,
                                                      input longint unsigned since);
    foreach (tb_top.mon.entry_history[i])
    if (tb_top.mon.entry_history[i].ctx == ctx && tb_top.mon.entry_history[i].at >= since &&
        tb_top.mon.entry_history[i].data[255:224] == tag)
      return tb_top.mon.entry_history[i].at;
    return 0;
  endfunction

  // random traffic
  localparam int RandomContexts = 12;
  localparam int MaxInFlight = 3;

  int unsigned ops_sent[string];
  bit entry_victim[int];

  function automatic int in_flight(input int ctx);
    int count = 0;
    foreach (host.outstanding[t]) if (host.outstanding[t].ctx == ctx) count++;
    return count;
  endfunction

  function automatic void count_op(input string name);
    ops_sent[name] = ops_sent.exists(name) ? ops_sent[name] + 1 : 1;
  endfunction

  // one bus error
  task automatic inject_random_error(input int ctx, input int kind);
    bit [511:0] entry = host.shadow_line(ctx);
    int unsigned areas = entry[215:212] == 0 ? 2 : entry[215:212];
    int unsigned slot = $urandom_range(areas - 1);
    longint unsigned area = tb_top.mon.entry_area(entry, slot);
    int head = $urandom_range(host.contexts[ctx].heads - 1);
    case (kind % 4)
      0: begin
        host.inject_write_error(entry_addr(ctx), 64, RespSlvErr, 1'b0, 1, $urandom_range(2));
        entry_victim[ctx] = 1'b1;
        count_op("entry write error");
      end
      1: begin
        host.inject_write_error(area + head * HeadBytes + 64 * $urandom_range(200), 64, RespSlvErr);
        count_op("state write error");
      end
      2: begin
        host.inject_write_error(area + NormOffset + head * 512, 64, 2'b11);
        count_op("z write error");
      end
      default: begin
        host.inject_read_error(area + head * HeadBytes + 64 * $urandom_range(200), 64, RespSlvErr);
        count_op("state read error");
      end
    endcase
  endtask

  // The write-ahead of a job aborted by RESET or DELETE may take an armed entry error that the
  // model never sees, so a context with one gets neither in its epoch.
  task automatic random_op(input int ctx, input bit jobs_only);
    int unsigned tag;
    int pick = jobs_only ? 0 : $urandom_range(99);
    int heads = host.contexts[ctx].heads;
    bit [511:0] entry = host.shadow_line(ctx);
    int areas = entry[215:212];
    job_t cmd;
    if (entry_victim.exists(ctx) && pick >= 80 && pick < 89) pick = 0;
    if (pick < 55) begin
      int count = 1 + $urandom_range(heads - 1);
      int head0 = $urandom_range(heads - count);
      job(ctx, 1 + $urandom_range($urandom_range(1) ? 4 : 12), tag, head0, count);
      count_op("job");
    end else if (pick < 80) begin
      // mostly within the shortest run of the heads when the context is idle
      int positions = 1 + $urandom_range(3);
      int shortest = 15;
      for (int h = 0; h < heads; h++)
        if (entry[160+h]) shortest = 0;
        else if (tb_top.mon.entry_run(entry, h) < shortest) shortest = tb_top.mon.entry_run(entry, h);
      if (in_flight(ctx) != 0) positions = 1;
      else if (shortest > 0) positions = 1 + $urandom_range(shortest - 1);
      if ($urandom_range(19) == 0) positions = 9 * $urandom_range(1);
      if (areas == 0 && $urandom_range(3) != 0) return;
      rollback(ctx, positions, tag);
      count_op("rollback");
    end else if (pick < 89) begin
      // a job right ahead of it, so that some RESETs and DELETEs abort
      job(ctx, 1 + $urandom_range(8), tag, 0, -1, 1'b0);
      cmd = host.make_cmd(pick < 86 ? CmdReset : CmdDelete, ctx,
                          host.cmd_config(heads, host.contexts[ctx].dim128));
      host.enqueue_cmd(cmd, host.contexts[ctx].ring);
      host.doorbell(host.contexts[ctx].ring);
      count_op(pick < 86 ? "reset behind a job" : "delete behind a job");
    end else if (pick < 94) begin
      int choices[4] = '{0, 3, 4, 10};
      host.ring_migrate(ctx, choices[$urandom_range(3)], host.contexts[ctx].ring);
      count_op("migrate");
    end else begin
      command(CmdSuspend, ctx, tag, 1'b1);
      command(CmdResume, ctx, tag, 1'b1);
      count_op("suspend and resume");
    end
  endtask

  // posted settling commands
  task automatic settle_contexts();
    int unsigned tag;
    for (int c = 0; c < RandomContexts; c++) begin
      int state = mel_model_context_state(c);
      if (state == 0) begin
        job_t cmd = host.make_cmd(CmdReset, c, host.cmd_config(host.contexts[c].heads,
                                                             host.contexts[c].dim128));
        host.post(cmd, host.contexts[c].ring);
      end else if (state != 1 || $urandom_range(7) == 0) command(CmdResume, c, tag);
    end
    host.wait_done();
  endtask

  task automatic test_random();
    int unsigned codes[bit [7:0]];
    int unsigned tag;
    int areas[3] = '{3, 4, 10};
    job_t resubmit[$];
    bring_up(4);
    tb_top.mem.set_latency(40, 30);
    tb_top.mem.set_backpressure(10, 10, 10, 10, 10);
    for (int c = 0; c < RandomContexts; c++)
      if (c < 8) host.ring_reset(c, 1 + $urandom_range(2), c % 4 == 3, areas[$urandom_range(2)], c % 4,
                                 $urandom_range(1));
      else host.ctx_create(c, 1 + $urandom_range(2), 1'b0, c % 4, '0);
    host.wait_done();

    for (int epoch = 0; epoch < epochs; epoch++) begin
      int victims[$];
      for (int e = 0; e < 2; e++) begin
        int ctx = $urandom_range(RandomContexts - 1);
        if (!(ctx inside {victims})) begin
          inject_random_error(ctx, 2 * epoch + e);
          victims.push_back(ctx);
        end
      end
      for (int op = 0; op < epoch_ops; op++) begin
        int ctx = $urandom_range(RandomContexts - 1);
        while (in_flight(ctx) >= MaxInFlight) @(posedge tb_top.clk);
        random_op(ctx, 1'b0);
        if ($urandom_range(3) == 0) repeat ($urandom_range(400)) @(posedge tb_top.clk);
      end
      host.wait_done();
      host.clear_injected();
      entry_victim.delete();
      settle_contexts();
      for (int c = 0; c < RandomContexts; c++)
        if (host.contexts[c].areas != 0 && $urandom_range(3) == 0) begin
          rollback(c, 1, tag, 1'b0);
          host.wait_done();
          count_op("posted rollback");
        end
      settle_contexts();
    end

    // engine reset in mid-traffic
    for (int op = 0; op < epoch_ops; op++) random_op($urandom_range(RandomContexts - 1), 1'b1);
    repeat (500 + $urandom_range(3000)) @(posedge tb_top.clk);
    $display("ring random: engine reset with %0d entries outstanding", host.outstanding.size());
    engine_reset($urandom_range(1));
    host.recover(resubmit);
    foreach (resubmit[i]) host.submit(resubmit[i], resubmit[i].ring);
    host.wait_done();
    foreach (ops_sent[name]) $display("ring random: %0d %s", ops_sent[name], name);
    foreach (host.record_code[t]) codes[host.record_code[t]]++;
    foreach (codes[code]) $display("ring random: code %02h in %0d records", code, codes[code]);
    $display("ring random: %0d write-aheads taken from memory or the bus", host.ahead_settled);
    close();
  endtask

  // rollback target run
  localparam real WriteBusyTarget = 80.0;
  localparam int unsigned RollbackFixedCycles = 64 + 2 * 128;

  int unsigned target_contexts = 64;
  int unsigned target_heads = 32;
  int unsigned target_rounds = 3;
  int unsigned target_sampled = 1;
  int unsigned target_latency = 150;
  longint unsigned record_beat[int unsigned];
  bit measuring = 1'b0;

  initial begin
    void'($value$plusargs("contexts=%d", target_contexts));
    void'($value$plusargs("heads=%d", target_heads));
    void'($value$plusargs("rounds=%d", target_rounds));
    void'($value$plusargs("sampled=%d", target_sampled));
    void'($value$plusargs("latency=%d", target_latency));
  end

  longint unsigned desc_beat[int unsigned];
  bit desc_read[16][$];

  function automatic bit in_submission_ring(input longint unsigned addr);
    for (int n = 0; n < 4; n++)
      if (host.ring_on[n] && addr >= host.sq_base[n] && addr < host.sq_base[n] + (64 << host.ring_log2[n]))
        return 1'b1;
    return 1'b0;
  endfunction

  // record beats and descriptor arrivals by tag
  always @(posedge tb_top.clk) begin
    if (measuring && tb_top.m_axi_wvalid && tb_top.m_axi_wready)
      for (int lane = 0; lane < 4; lane++)
      if (tb_top.m_axi_wstrb == 64'hFFFF << (16 * lane) &&
          !record_beat.exists(tb_top.m_axi_wdata[128*lane+:32]))
        record_beat[tb_top.m_axi_wdata[128*lane+:32]] = tb_top.cycle;
    if (measuring && tb_top.m_axi_arvalid && tb_top.m_axi_arready)
      for (int unsigned beat = 0; beat <= tb_top.m_axi_arlen; beat++)
        desc_read[tb_top.m_axi_arid].push_back(
            in_submission_ring(tb_top.m_axi_araddr + 64 * beat));
    if (measuring && tb_top.m_axi_rvalid && tb_top.m_axi_rready &&
        desc_read[tb_top.m_axi_rid].size() != 0 && desc_read[tb_top.m_axi_rid].pop_front() &&
        !desc_beat.exists(tb_top.m_axi_rdata[95:64]))
      desc_beat[tb_top.m_axi_rdata[95:64]] = tb_top.cycle;
  end

  // entry write round trip
  function automatic longint unsigned entry_trip(input int ctx, input int unsigned tag);
    foreach (tb_top.mon.entry_history[i])
    if (tb_top.mon.entry_history[i].ctx == ctx && tb_top.mon.entry_history[i].data[255:224] == tag)
      return tb_top.mon.entry_history[i].at - tb_top.mon.entry_history[i].issued;
    return 0;
  endfunction

  function automatic string entry_fields(input bit [511:0] entry);
    string text = $sformatf("state %0d fresh %h tag %0d commits %0d ring %0d heads %0d, cur/run",
                            entry[193:192], entry[191:160], entry[255:224], entry[287:256],
                            entry[215:212], entry[205:200]);
    for (int h = 0; h < entry[205:200] && h < 32; h++)
      text = {text, $sformatf(" %0d/%0d", tb_top.mon.entry_cur(entry, h), tb_top.mon.entry_run(entry, h))};
    return text;
  endfunction

  // At the end every context's table entry in memory must equal the model's, and every area of
  // every head in use, named by the run or not, must hold the model's state and z, compared by
  // a hash of each. A clock edge follows each head, so that no single step of the simulation
  // holds the whole comparison.
  task automatic check_all_contexts();
    int unsigned entries_differ = 0;
    longint unsigned areas_hashed = 0;
    longint unsigned areas_named = 0;
    longint unsigned areas_differ = 0;
    for (int c = 0; c < target_contexts; c++) begin
      bit [511:0] seen = host.entry_line(c);
      bit [511:0] want = host.shadow_line(c);
      int unsigned areas = want[215:212];
      if (seen != want) begin
        entries_differ++;
        host.fail($sformatf("rollback target: ctx %0d table entry %s, model %s", c,
                            entry_fields(seen), entry_fields(want)));
        continue;
      end
      if (want[193:192] == 2'd0 || areas < 3) begin
        host.fail($sformatf("rollback target: ctx %0d is not a ring context at the end: %s", c,
                            entry_fields(want)));
        continue;
      end
      for (int h = 0; h < want[205:200] && h < 32; h++) begin
        if (want[160+h]) continue;
        for (int unsigned slot = 0; slot < areas; slot++) begin
          longint unsigned area = tb_top.mon.entry_area(want, slot);
          int unsigned back = (tb_top.mon.entry_cur(want, h) + areas - slot) % areas;
          bit named = back <= tb_top.mon.entry_run(want, h);
          longint unsigned device = tb_top.tests_stress.board.area_hash(1'b0, area, h, want[208]);
          longint unsigned model = tb_top.tests_stress.board.area_hash(1'b1, area, h, want[208]);
          areas_hashed++;
          if (named) areas_named++;
          if (device != model) begin
            areas_differ++;
            host.fail($sformatf(
                      "rollback target: ctx %0d head %0d area %0d (%s) state and z hash %h, model %h",
                      c, h, slot, named ? $sformatf("position -%0d", back) : "outside the run",
                      device, model));
          end
        end
        @(posedge tb_top.clk);
      end
    end
    $display("rollback target: %0d table entries against the model at the end, %0d differ",
             target_contexts, entries_differ);
    $display("rollback target: %0d areas hashed against the model at the end (%0d named by a run position), %0d differ",
             areas_hashed, areas_named, areas_differ);
    if (areas_hashed == 0) host.fail("rollback target: no area was compared at the end");
  endtask

  task automatic test_target();
    int unsigned older[int unsigned];
    int unsigned owner[int unsigned];
    int unsigned rollbacks = 0;
    int unsigned late = 0;
    longint unsigned worst = 0;
    longint unsigned worst_trip = 0;
    longint worst_margin = 0;
    int unsigned worst_tag = 0;
    int unsigned fetched_late = 0;
    bit have_shared = 1'b0;
    job_t model_job;
    real w_busy;
    bring_up(4);
    tb_top.mem.set_latency(target_latency, target_latency / 3);
    for (int c = 0; c < target_contexts; c++)
      host.ring_ctx_create(c, target_heads, tests.is128(), c % 4, 10, 0, 0, '1);
    tb_top.mem.clear_stats();
    measuring = 1'b1;
    for (int round = 0; round < target_rounds; round++)
      for (int c = 0; c < target_contexts; c++) begin
        int positions = $urandom_range(4);
        int unsigned tag;
        job_t batch;
        // shared inputs past the sample
        if (c < target_sampled || !have_shared) begin
          model_job = host.make_job(c, slot_of(c), 0, target_heads, 5);
          have_shared = c >= target_sampled;
          batch = model_job;
        end else begin
          longint unsigned output_base = host.alloc(longint'(target_heads) * 5 * 2 * tests.dim, 4096);
          batch = model_job;
          batch.words[0] = {13'd0, 3'(slot_of(c)), 16'(c)};
          batch.words[12] = output_base[31:0];
          batch.words[13] = output_base[63:32];
          batch.ctx = c;
        end
        // every context runs through the model, past the sample with its areas checked at the end
        batch.state_at_end = c >= target_sampled;
        host.queue_job(batch, c % 4);
        tag = batch.tag;
        if (positions != 0) begin
          job_t cmd = host.make_cmd(CmdRollback, c, host.cmd_config(target_heads, 1'b0, 1'b0, 0, 0,
                                                                    positions));
          cmd.state_at_end = c >= target_sampled;
          host.enqueue_cmd(cmd, c % 4);
          older[cmd.tag] = tag;
          owner[cmd.tag] = c;
        end
        if (c % 4 == 3) for (int n = 0; n < 4; n++) host.doorbell(n);
      end
    for (int n = 0; n < 4; n++) host.doorbell(n);
    host.wait_done(200_000_000);
    measuring = 1'b0;

    // A rollback becomes runnable once the record of the job ahead of it is written and its own
    // descriptor has arrived, since the engine acts on no entry whose descriptor is still to
    // come. From then to its own record it may take the fixed part of the bound plus the round
    // trip of its own entry write.
    foreach (older[tag]) begin
      longint unsigned trip = entry_trip(int'(owner[tag]), tag);
      longint unsigned runnable;
      longint unsigned taken;
      rollbacks++;
      if (!record_beat.exists(tag) || !record_beat.exists(older[tag]) || !desc_beat.exists(tag) ||
          trip == 0) begin
        host.fail($sformatf("rollback %0d lacks a record, descriptor or entry write", tag));
        continue;
      end
      runnable = record_beat[older[tag]] > desc_beat[tag] ? record_beat[older[tag]] : desc_beat[tag];
      if (desc_beat[tag] > record_beat[older[tag]]) fetched_late++;
      taken = record_beat[tag] - runnable;
      if (taken > RollbackFixedCycles + trip) late++;
      if (taken > worst) begin
        worst = taken;
        worst_trip = trip;
        worst_tag = tag;
      end
      if (longint'(taken) - longint'(trip) > worst_margin) worst_margin = longint'(taken) - longint'(trip);
    end
    w_busy = 100.0 * tb_top.mem.w_busy_cycles / tb_top.mem.stat_cycles;
    $display("rollback target: %0d contexts of %0d heads, %0d rounds, %0d rollbacks, %0d cycles",
             target_contexts, target_heads, target_rounds, rollbacks, tb_top.mem.stat_cycles);
    $display("rollback target: W busy %0d of %0d cycles", tb_top.mem.w_busy_cycles,
             tb_top.mem.stat_cycles);
    $display("rollback target: longest rollback %0d cycles (tag %0d, entry write round trip %0d), %0d over %0d plus their round trip",
             worst, worst_tag, worst_trip, late, RollbackFixedCycles);
    $display("rollback target: %0d rollbacks arrived after the record of their job", fetched_late);
    if (rollbacks == 0) host.fail("rollback target: no rollback was sent");
    check_all_contexts();
    tb_top.tests_target.report("rollback_w_busy", w_busy, WriteBusyTarget, 1'b1);
    tb_top.tests_target.report("rollback_latency_beyond_round_trip", worst_margin,
                               RollbackFixedCycles, 1'b0);
    tests.close();
  endtask

  initial if (selected("contexts")) test_contexts();
  initial if (selected("rb1")) test_rb1();
  initial if (selected("rb2")) test_rb2();
  initial if (selected("rb3")) test_rb3();
  initial if (selected("m4")) test_m4();
  initial if (selected("random")) test_random();
  initial if (tests.selected("target_rollback")) test_target();

endmodule

module mel_tests_cmd;

  /* verilator lint_off WIDTHEXPAND */  // testbench arithmetic mixes 32- and 64-bit counters
  /* verilator lint_off WIDTHTRUNC */  // byte and field slices of 64-bit addresses are intended
  /* verilator lint_off BLKSEQ */  // behavioural bookkeeping is blocking, outputs use nonblocking
  /* verilator lint_off PROCASSINIT */  // testbench variables start from declared values
  /* verilator lint_off UNUSEDSIGNAL */  // monitors take whole channels and use part of them
  import mel_tb_pkg::*;

  localparam bit [31:0] Eps = 32'h3586_37BD;
  localparam int FmapRelu = 1;
  localparam int FmapElu1 = 2;
  localparam int GateScalar = 1;
  localparam int GateVector = 2;
  localparam bit [1:0] RespSlvErr = 2'b10;
  localparam longint unsigned HeadBytes = 65536;
  localparam longint unsigned AreaBytes = 32 * 65536 + 32 * 512;
  localparam bit [15:0] RegCqBase = 16'h200;
  localparam bit [15:0] CqHead = 16'h10;
  localparam bit [15:0] CqIrqCount = 16'h14;
  localparam bit [15:0] CqIrqTimer = 16'h18;
  localparam bit [15:0] RegProfStatus = 16'h440;
  localparam int unsigned CommitRoleCycles = 32;

  string command = "reset";

  initial void'($value$plusargs("cmd=%s", command));

  function automatic bit selected(input string test);
    return tests.selected(test);
  endfunction

  function automatic bit [31:0] param(input int fmap, input int gating);
    return host.param0(tests.is128(), fmap, gating, 1'b1);
  endfunction

  task automatic step_job(input int ctx, input int count, input int token_count);
    tests.run_job(ctx, 0, 0, count, token_count);
    host.wait_done();
  endtask

  task automatic step_cmd(input bit [3:0] op, input int ctx, input bit [5:0] heads = 0,
                          input bit new_areas = 0, input bit all = 0);
    host.post_cmd(op, ctx, 0, heads, tests.is128(), new_areas, all);
    host.wait_done();
  endtask

  task automatic wait_fetched(input int ring, input int unsigned count);
    while (tb_top.mon.desc_fetched[ring] < count) @(posedge tb_top.clk);
  endtask

  task automatic expect_after(input int unsigned later, input int unsigned earlier);
    if (host.order_of(later) <= host.order_of(earlier))
      host.fail($sformatf("record of tag %0d is not after the record of tag %0d", later, earlier));
  endtask

  // every command and its refusals, one at a time, each against the model
  task automatic test_cmd_sequence();
    tests.bring_up(1);
    host.profile_commit(0, param(FmapElu1, GateScalar), Eps);
    host.ctx_create(0, 4, tests.is128(), 0, '0);
    host.ctx_create(1, 2, tests.is128(), 0, '0);
    step_job(0, 4, 2);

    step_cmd(CmdSuspend, 0);
    step_job(0, 2, 1);
    step_cmd(CmdSuspend, 0);
    step_cmd(CmdResume, 0);
    step_job(0, 4, 2);
    step_cmd(CmdResume, 0);

    host.contexts[0].area_a = host.alloc(AreaBytes, 4096);
    host.contexts[0].area_b = host.alloc(AreaBytes, 4096);
    step_cmd(CmdMigrate, 0);
    step_job(0, 4, 2);

    step_cmd(CmdReset, 1, 3);
    step_job(1, 3, 2);
    step_cmd(CmdReset, 1, 0);
    step_cmd(CmdReset, 1, 33);
    step_cmd(CmdDelete, 1);
    step_job(1, 1, 1);
    step_cmd(CmdDelete, 1);
    step_cmd(CmdResume, 1);
    step_cmd(CmdSuspend, 1);
    step_cmd(CmdMigrate, 1);
    step_cmd(CmdInvalidate, 1);

    step_cmd(CmdInvalidate, 0);
    step_cmd(CmdInvalidate, 0, 0, 0, 1);
    step_cmd(4'd8, 0);
    step_cmd(4'd0, 0);
    step_cmd(CmdSuspend, host.num_ctx + 1);

    host.contexts[1].area_a = host.alloc(AreaBytes, 4096);
    host.contexts[1].area_b = host.alloc(AreaBytes, 4096);
    step_cmd(CmdReset, 1, 2, 1);
    step_job(1, 2, 2);
    step_job(0, 4, 1);
    tests.close();
  endtask

  // a command posted while the descriptor of an older job of its context is still in flight
  task automatic test_cmd_behind_desc();
    job_t job;
    int unsigned cmd_tag;
    tests.bring_up(1);
    tb_top.mem.set_latency(400, 0);
    host.profile_commit(0, param(FmapElu1, GateScalar), Eps);
    host.ctx_create(0, 2, tests.is128(), 0, '0);
    job = host.make_job(0, 0, 0, 2, 4);
    if (command == "reset") begin
      job.expect_code = CodeAborted;
      job.skip_entry  = 1'b1;
    end
    host.submit(job, 0);
    wait_fetched(0, 1);
    case (command)
      "reset":   host.post_cmd(CmdReset, 0, 0, 2, tests.is128());
      "suspend": host.post_cmd(CmdSuspend, 0, 0);
      "migrate": host.migrate(0, 0);
      default:   host.fail({"unknown command ", command});
    endcase
    cmd_tag = host.last_tag();
    host.wait_done();
    expect_after(cmd_tag, job.tag);
    step_job(0, 2, 1);
    tests.close();
  endtask

  // INVALIDATE and INVALIDATE with ALL, each between an older and younger jobs of one context
  task automatic test_invalidate_younger();
    job_t job;
    int unsigned older;
    int unsigned fence;
    int unsigned fence_all;
    int unsigned younger[$];
    tests.bring_up(1);
    host.profile_commit(0, param(FmapElu1, GateScalar), Eps);
    host.ctx_create(0, 2, tests.is128(), 0, '0);
    host.ctx_create(1, 1, tests.is128(), 0, '0);
    job = host.make_job(0, 0, 0, 2, 32);
    host.submit(job, 0);
    older = job.tag;
    wait_fetched(0, 1);
    host.post_cmd(CmdInvalidate, 0, 0);
    fence = host.last_tag();
    for (int j = 0; j < 2; j++) begin
      job = host.make_job(0, 0, 0, 2, 2);
      host.submit(job, 0);
      younger.push_back(job.tag);
    end
    tests.run_job(1, 0, 0, 1, 2);
    wait_fetched(0, 4);
    host.post_cmd(CmdInvalidate, 0, 0, 0, 0, 0, 1);
    fence_all = host.last_tag();
    tests.run_job(0, 0, 0, 2, 2);
    host.wait_done();
    expect_after(fence, older);
    foreach (younger[i]) begin
      expect_after(younger[i], fence);
      expect_after(fence_all, younger[i]);
    end
    tests.close();
  endtask

  // the line of context 0 must survive a delayed refill while 70 other contexts pass
  task automatic test_invalidate_evict();
    int unsigned fence;
    tests.bring_up(1, 7);
    host.profile_commit(0, param(FmapElu1, GateScalar), Eps);
    host.ctx_create(0, 2, tests.is128(), 0, '0);
    step_job(0, 2, 2);
    tb_top.mem.add_read_delay(host.table_base, host.table_base + 64, 6000);
    host.post_cmd(CmdInvalidate, 0, 0);
    fence = host.last_tag();
    for (int c = 1; c <= 70; c++) begin
      host.ctx_create(c, 1, tests.is128(), 0);
      tests.run_job(c, 0, 0, 1, 1);
    end
    host.wait_done();
    tb_top.mem.clear_errors();
    step_job(0, 2, 2);
    for (int c = 1; c <= 70; c += 23) tests.run_job(c, 0, 0, 1, 1);
    tests.close();
  endtask

  // INVALIDATE with ALL whose refill of B returns after B's table write, optionally a failed B
  task automatic test_invalidate_all_commit();
    job_t job;
    int unsigned fence;
    int unsigned older;
    bit fail_b = $test$plusargs("fail");
    tests.bring_up(1);
    host.profile_commit(0, param(FmapElu1, GateScalar), Eps);
    host.ctx_create(0, 1, tests.is128(), 0, '0);
    host.ctx_create(1, 2, tests.is128(), 0, '0);
    step_job(1, 2, 1);

    tb_top.mem.add_read_delay(host.table_base + 64, host.table_base + 128, 3000);
    if (fail_b)
      host.inject_read_error(host.contexts[1].area_b + HeadBytes + 64 * 7, 64, RespSlvErr);
    tests.run_job(0, 0, 0, 1, 8);
    older = host.last_tag();
    wait_fetched(0, 2);
    host.post_cmd(CmdInvalidate, 0, 0, 0, 0, 0, 1);
    fence = host.last_tag();
    job   = host.make_job(1, 0, 0, 2, 32);
    host.submit(job, 0);
    host.wait_done();
    host.clear_injected();
    expect_after(fence, older);
    step_job(1, 2, 2);
    tests.close();
  endtask

  // a commit that retires at once, then two more while a long job holds the old buffer
  task automatic test_profile_supersede();
    job_t job;
    bit [31:0] status;
    int unsigned acks;
    longint unsigned ack_cycle;
    longint unsigned issued;
    int unsigned held_tag;
    int unsigned early_tag;
    tests.bring_up(1);
    host.profile_commit(0, param(FmapElu1, GateScalar), Eps);
    host.ctx_create(0, 1, tests.is128(), 0, '0);
    host.ctx_create(1, 1, tests.is128(), 0, '0);
    job = host.make_job(0, 0, 0, 1, tests.tokens);
    host.submit(job, 0);
    held_tag = job.tag;
    wait_fetched(0, 1);
    repeat (300) @(posedge tb_top.clk);

    host.profile_commit(0, param(FmapRelu, GateScalar), Eps);
    host.reg_read(RegProfStatus, status);
    if (status[16] || status[15:0] != 2 || status[31:24] != 1)
      host.fail($sformatf("commit with a free old buffer: PROF_STATUS %h", status));
    host.profile_commit(0, param(FmapElu1, GateVector), Eps);
    host.reg_read(RegProfStatus, status);
    if (!status[16] || status[15:0] != 2 || status[23:20] != 0)
      host.fail($sformatf("commit behind the held buffer: PROF_STATUS %h", status));
    host.profile_commit(0, param(FmapRelu, GateVector), Eps);
    host.reg_read(RegProfStatus, status);
    if (!status[16] || status[15:0] != 2 || status[23:20] != 1)
      host.fail($sformatf("superseding commit: PROF_STATUS %h", status));

    // a job admitted while the commit is pending takes the current version
    job = host.make_job(1, 0, 0, 1, 1);
    host.submit(job, 0);
    early_tag = job.tag;
    host.wait_tag(early_tag);
    if (host.record_version[early_tag] != 2)
      host.fail($sformatf(
                "job admitted during the pending commit ran on version %0d",
                host.record_version[early_tag]
                ));
    if (!host.outstanding.exists(held_tag)) host.fail("the holding job finished too early");

    // role change timed from the acknowledgement of the holding job's record
    host.stop_polling();
    acks = tb_top.mon.record_acks[0];
    while (tb_top.mon.record_acks[0] == acks) @(posedge tb_top.clk);
    ack_cycle = tb_top.mon.last_record_ack[0];
    do begin
      @(negedge tb_top.clk);
      issued = tb_top.cycle;
      tb_top.axil.read32(RegProfStatus, status, 1'b1);
    end while (status[16] && tb_top.cycle - ack_cycle < 10_000);
    $display(
        "profile_supersede: version %0d current %0d cycles after the holding record was acknowledged",
        status[15:0], issued - ack_cycle);
    if (status[16] || status[15:0] != 3 || status[23:20] != 1 || status[31:24] != 0)
      host.fail($sformatf("after the drain: PROF_STATUS %h", status));
    if (issued - ack_cycle > CommitRoleCycles)
      host.fail($sformatf("commit became current %0d cycles after the drain", issued - ack_cycle));
    host.start_polling();
    host.wait_tag(held_tag);
    if (host.record_version[held_tag] != 1)
      host.fail($sformatf("holding job reports version %0d", host.record_version[held_tag]));

    for (int j = 0; j < 2; j++) begin
      job = host.make_job(j, 0, 0, 1, 2);
      host.submit(job, 0);
      host.wait_tag(job.tag);
      if (host.record_version[job.tag] != 3)
        host.fail(
            $sformatf(
            "job %0d after the drain ran on version %0d", job.tag, host.record_version[job.tag]));
    end
    tests.close();
  endtask

  task automatic wait_records(input int unsigned count);
    while (tb_top.mon.record_acks[0] < count) @(posedge tb_top.clk);
  endtask

  task automatic expect_irq(input string what, input logic level);
    if (tb_top.irq[0] !== level) host.fail($sformatf("irq[0] is %b %s", tb_top.irq[0], what));
  endtask

  task automatic consume();
    host.poll_once();
    repeat (2) @(posedge tb_top.clk);
  endtask

  // irq[0] by count threshold, by timer and by IRQ_ENABLE, cleared by CQ_HEAD writes
  task automatic test_irq();
    bit [15:0] cq = RegCqBase;
    longint unsigned ack_cycle;
    longint unsigned irq_rise;
    int unsigned timer = 600;
    tests.bring_up(1);
    host.stop_polling();
    host.profile_commit(0, param(FmapElu1, GateScalar), Eps);
    host.ctx_create(0, 1, tests.is128(), 0, '0);

    host.reg_write(cq + CqIrqCount, 3);
    host.reg_write(cq + CqIrqTimer, 32'h8000_0000);
    for (int j = 0; j < 2; j++) tests.run_job(0, 0, 0, 1, 1);
    wait_records(2);
    repeat (200) @(posedge tb_top.clk);
    expect_irq("with 2 records below a threshold of 3", 1'b0);
    tests.run_job(0, 0, 0, 1, 1);
    wait_records(3);
    repeat (20) @(posedge tb_top.clk);
    expect_irq("with 3 records at a threshold of 3", 1'b1);
    consume();
    expect_irq("after CQ_HEAD caught up", 1'b0);

    host.reg_write(cq + CqIrqCount, 16);
    host.reg_write(cq + CqIrqTimer, 32'h8000_0000 | timer);
    tests.run_job(0, 0, 0, 1, 1);
    wait_records(4);
    ack_cycle = tb_top.mon.last_record_ack[0];
    repeat (timer - 20) @(posedge tb_top.clk);
    expect_irq("before the timer expired", 1'b0);
    while (!tb_top.irq[0] && tb_top.cycle - ack_cycle < 2 * timer) @(negedge tb_top.clk);
    irq_rise = tb_top.cycle;
    $display("irq: timer of %0d cycles raised irq %0d cycles after the record", timer,
             irq_rise - ack_cycle);
    if (!tb_top.irq[0] || irq_rise - ack_cycle < timer || irq_rise - ack_cycle > timer + 16)
      host.fail($sformatf("timer interrupt %0d cycles after the record", irq_rise - ack_cycle));
    consume();
    expect_irq("after the timer interrupt was served", 1'b0);

    host.reg_write(cq + CqIrqCount, 1);
    host.reg_write(cq + CqIrqTimer, 0);
    tests.run_job(0, 0, 0, 1, 1);
    wait_records(5);
    repeat (50) @(posedge tb_top.clk);
    expect_irq("with IRQ_ENABLE clear", 1'b0);
    host.reg_write(cq + CqIrqTimer, 32'h8000_0000);
    repeat (2) @(posedge tb_top.clk);
    expect_irq("once IRQ_ENABLE is set", 1'b1);
    host.reg_write(cq + CqHead, host.cq_count[0] % (1 << host.ring_log2[0]));
    repeat (2) @(posedge tb_top.clk);
    expect_irq("after a CQ_HEAD write that consumes nothing", 1'b1);
    consume();
    expect_irq("after the last record was consumed", 1'b0);
    tests.close();
  endtask

  initial if (selected("cmd_sequence")) test_cmd_sequence();
  initial if (selected("cmd_behind_desc")) test_cmd_behind_desc();
  initial if (selected("invalidate_younger")) test_invalidate_younger();
  initial if (selected("invalidate_evict")) test_invalidate_evict();
  initial if (selected("invalidate_all_commit")) test_invalidate_all_commit();
  initial if (selected("profile_supersede")) test_profile_supersede();
  initial if (selected("irq")) test_irq();

endmodule

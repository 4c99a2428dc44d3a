module mel_tests_err;

  /* verilator lint_off WIDTHEXPAND */  // testbench arithmetic mixes 32- and 64-bit counters
  /* verilator lint_off WIDTHTRUNC */  // byte and field slices of 64-bit addresses are intended
  /* verilator lint_off BLKSEQ */  // behavioural bookkeeping is blocking, outputs use nonblocking
  /* verilator lint_off PROCASSINIT */  // testbench variables start from declared values
  /* verilator lint_off UNUSEDSIGNAL */  // monitors take whole channels and use part of them
  import mel_tb_pkg::*;

  localparam bit [31:0] Eps = 32'h3586_37BD;
  localparam int FmapElu1 = 2;
  localparam int GateScalar = 1;
  localparam int GateVector = 2;
  localparam longint unsigned HeadBytes = 65536;
  localparam bit [1:0] RespSlvErr = 2'b10;
  localparam bit [1:0] RespDecErr = 2'b11;
  localparam bit [15:0] RegSqStatus = 16'h11C;
  localparam bit [15:0] RegSqCtrl = 16'h118;
  localparam bit [15:0] RegCqStatus = 16'h21C;
  localparam bit [15:0] RegProfStatus = 16'h440;

  string error_kind = "state_read";
  bit [1:0] resp = RespSlvErr;

  initial begin
    int unsigned value;
    void'($value$plusargs("error=%s", error_kind));
    if ($value$plusargs("resp=%d", value)) resp = 2'(value);
  end

  function automatic bit selected(input string test);
    return tests.selected(test);
  endfunction

  function automatic bit [31:0] param(input bit dim128, input int gating);
    return host.param0(dim128, FmapElu1, gating, 1'b1);
  endfunction

  function automatic longint unsigned area(input int ctx, input bit b);
    return b ? host.contexts[ctx].area_b : host.contexts[ctx].area_a;
  endfunction

  task automatic expect_entry(input string what, input int ctx, input bit [511:0] expected);
    bit [511:0] seen = host.entry_line(ctx);
    if (seen != expected)
      host.fail($sformatf("%s: ctx %0d table entry %h, expected %h", what, ctx, seen, expected));
  endtask

  task automatic background(input int ctx, input int ring, input int count);
    for (int j = 0; j < count; j++) tests.run_job(ctx, 0, 0, host.contexts[ctx].heads, 2, ring);
  endtask

  // one failing job of context 0 beside traffic of context 1, optionally RESUME and a later job
  task automatic test_job_error();
    job_t job;
    bit [511:0] old_entry;
    longint unsigned addr;
    int unsigned failed_tag;
    tests.bring_up(2);
    host.profile_commit(0, param(1'b0, GateVector), Eps);
    host.ctx_create(0, 2, 1'b0, 0, '0);
    host.ctx_create(1, 2, 1'b0, 1, '0);
    job = host.make_job(0, 0, 0, 2, 4);

    case (error_kind)
      "state_read": addr = area(0, 0) + HeadBytes + 5 * 64;
      "input_read": addr = host.job_addr(job, 6) + job.words[14] + 2 * job.words[15];
      "state_write": addr = area(0, 1) + HeadBytes + 4096;
      "output_write": addr = host.job_addr(job, 12) + job.words[14] + job.words[15];
      "table_write": addr = host.table_base;
      default: host.fail({"unknown error kind ", error_kind});
    endcase
    if (error_kind inside {"state_read", "input_read"}) host.inject_read_error(addr, 64, resp);
    else host.inject_write_error(addr, 64, resp);
    old_entry = host.entry_line(0);

    background(1, 1, 1);
    host.submit(job, 0);
    failed_tag = job.tag;
    background(1, 1, 2);
    host.wait_done();
    if (host.order_of(failed_tag) < 0) host.fail("the failing job has no record");
    if (host.entry_line(0) [159:128] != old_entry[159:128])
      host.fail("a failed job changed the selects in memory");
    if (error_kind == "table_write") expect_entry("after TABLE_WRITE", 0, old_entry);
    else if (host.entry_line(0) [193:192] != 2'd3) host.fail("context 0 is not FAULTED in memory");
    host.clear_injected();

    job = host.make_job(0, 0, 0, 2, 2);
    host.submit(job, 0);
    background(1, 1, 1);
    if ($test$plusargs("resume")) begin
      host.wait_done();
      host.post_cmd(CmdResume, 0, 0);
      host.wait_done();
      tests.run_job(0, 0, 0, 2, 3);
    end
    tests.close();
  endtask

  // SLVERR on the last state line of head 31 of a 32-head job, with another context running
  task automatic test_last_state_write();
    job_t job;
    bit [511:0] old_entry;
    int unsigned dim = tests.dim;
    longint unsigned addr;
    tests.bring_up(2);
    host.profile_commit(0, param(tests.is128(), GateScalar), Eps);
    host.ctx_create(0, 32, tests.is128(), 0, '0);
    host.ctx_create(1, 2, tests.is128(), 1, '0);
    addr = area(0, 1) + 31 * HeadBytes + dim * dim * 4 - 64;
    host.inject_write_error(addr, 64, RespSlvErr);
    old_entry = host.entry_line(0);

    background(1, 1, 1);
    job = host.make_job(0, 0, 0, 32, 1);
    host.submit(job, 0);
    background(1, 1, 3);
    host.wait_done();
    if (host.entry_line(0) [159:128] != old_entry[159:128])
      host.fail("the failed 32-head job changed the selects in memory");
    host.clear_injected();

    if ($test$plusargs("resume")) begin
      host.post_cmd(CmdResume, 0, 0);
      host.wait_done();
      tests.run_job(0, 0, 0, 32, 1);
    end
    background(1, 1, 1);
    tests.close();
  endtask

  // DECERR on the first of three descriptors of one ring, then restart and resubmission
  task automatic test_desc_error();
    job_t jobs[3];
    job_t again;
    bit [31:0] status;
    int unsigned fetched;
    int unsigned records;
    tests.bring_up(2);
    tb_top.mem.set_latency(150, 20);
    host.profile_commit(0, param(1'b0, GateScalar), Eps);
    host.ctx_create(0, 2, 1'b0, 0, '0);
    host.ctx_create(1, 2, 1'b0, 1, '0);
    tb_top.mem.add_read_error(host.sq_base[0], host.sq_base[0] + 64, resp);
    for (int j = 0; j < 3; j++) begin
      jobs[j] = host.make_job(0, 0, 0, 2, 2);
      jobs[j].expect_code = j == 0 ? CodeDescRead : CodeSqHalted;
      host.queue_job(jobs[j], 0);
    end
    host.doorbell(0);
    background(1, 1, 2);

    host.wait_tag(jobs[0].tag);
    repeat (3000) @(posedge tb_top.clk);
    for (int j = 1; j < 3; j++)
      if (host.order_of(jobs[j].tag) < 0)
        host.fail($sformatf("job %0d behind the failed descriptor has no record", jobs[j].tag));
      else if (host.order_of(jobs[j].tag) < host.order_of(jobs[0].tag))
        host.fail($sformatf("job %0d completed ahead of the failed descriptor", jobs[j].tag));
    host.wait_done();
    host.reg_read(RegSqStatus, status);
    if (!status[0]) host.fail("ring 0 is not HALTED after the descriptor error");
    tb_top.mem.clear_errors();

    // nothing is fetched from a halted ring, even after a doorbell
    for (int j = 0; j < 3; j++) begin
      again = jobs[j];
      again.expect_code = -1;
      host.queue_job(again, 0);
    end
    fetched = tb_top.mon.desc_fetched[0];
    records = host.records_seen;
    host.doorbell(0);
    repeat (3000) @(posedge tb_top.clk);
    if (tb_top.mon.desc_fetched[0] != fetched || host.records_seen != records)
      host.fail("the halted ring fetched before RESTART");
    host.reg_write(RegSqCtrl, 32'h3);
    host.reg_read(RegSqStatus, status);
    if (status[0]) host.fail("ring 0 is still HALTED after RESTART");
    tests.close();
  endtask

  // SLVERR on the table read of an uncached context, then a later job and RESUME
  task automatic test_ctx_read_error();
    bit [511:0] old_entry;
    job_t job;
    bit refill = $test$plusargs("refill");
    int unsigned tags[$];
    tests.bring_up(2);
    host.profile_commit(0, param(1'b0, GateScalar), Eps);
    host.ctx_create(0, 2, 1'b0, 0, '0);
    host.ctx_create(1, 2, 1'b0, 1, '0);
    old_entry = host.entry_line(0);
    tb_top.mem.add_read_error(host.table_base, host.table_base + 64, RespSlvErr);
    for (int j = 0; j < 2; j++) begin
      job = host.make_job(0, 0, 0, 2, 2);
      job.expect_code = CodeCtxRead;
      host.queue_job(job, 0);
      tags.push_back(job.tag);
    end
    host.doorbell(0);
    background(1, 1, 2);
    host.wait_done();
    expect_entry("after CTX_READ", 0, old_entry);
    tb_top.mem.clear_errors();

    // the on-chip fault bit outlives the dropped line
    if (refill) begin
      job = host.make_job(0, 0, 0, 2, 2);
      job.expect_code = CodeCtxFaulted;
      host.submit(job, 0);
      host.wait_done();
      expect_entry("after CTX_FAULTED", 0, old_entry);
      host.post_cmd(CmdResume, 0, 0);
      host.outstanding[host.last_tag()].expect_code = 0;
      host.wait_done();
      if (host.entry_line(0) [193:192] != 2'd1 || host.entry_line(0) [191:0] != old_entry[191:0])
        host.fail("RESUME did not leave ctx 0 ACTIVE on its old areas");
      host.put_line(host.table_base, host.entry_line(0));
      for (int j = 0; j < 2; j++) tests.run_job(0, 0, 0, 2, 2);
      host.wait_done();
      if (host.entry_line(
              0
          ) [255:224] != 32'(host.last_tag()) || host.entry_line(
              0
          ) [287:256] != old_entry[287:256] + 2)
        host.fail("resubmitted jobs did not commit with consecutive host tags");
    end
    tests.close();
  endtask

  // SLVERR on a record write of ring 0 while ring 1 carries traffic
  task automatic test_record_error();
    bit [31:0] status;
    int unsigned lost_count = 0;
    int unsigned committed;
    int unsigned fetched;
    int unsigned dropped;
    tests.bring_up(2);
    host.profile_commit(0, param(1'b0, GateScalar), Eps);
    host.profile_commit(1, param(1'b0, GateScalar), Eps);
    host.ctx_create(0, 1, 1'b0, 0, '0);
    host.ctx_create(1, 2, 1'b0, 1, '0);
    host.ctx_create(2, 1, 1'b0, 0, '0);
    tb_top.mem.add_write_error(host.cq_base[0] + 64, host.cq_base[0] + 128, RespSlvErr);
    for (int j = 0; j < 24; j++) begin
      job_t job = host.make_job(j % 2 == 0 ? 0 : 2, 1, 0, 1, 1);
      host.queue_job(job, 0);
    end
    host.doorbell(0);
    background(1, 1, 4);

    // ring 0 faults on its fifth record, its credit holders retire and ring 1 finishes
    do @(posedge tb_top.clk); while (tb_top.mon.record_errors[0] == 0);
    repeat (100) @(posedge tb_top.clk);
    fetched = tb_top.mon.desc_fetched[0];
    repeat (20000) @(posedge tb_top.clk);
    foreach (host.outstanding[tag])
      if (host.outstanding[tag].ring == 1)
        host.fail($sformatf("ring 1 tag %0d did not complete", tag));
    if (tb_top.mon.desc_fetched[0] != fetched) host.fail("ring 0 fetched while its CQ was faulted");
    host.reg_read(RegCqStatus, status);
    if (!status[0]) host.fail("CQ 0 is not FAULTED after the record write error");
    dropped = status[31:16];

    // jobs up to each context's committed tag ran, and their records are gone
    for (int c = 0; c <= 2; c += 2) begin
      int unsigned settle[$];
      committed = tb_top.mem.read32(host.table_base + 64 * c + 28);
      for (int i = 0; i < host.ctx_jobs[c].size(); i++)
      if (host.ctx_jobs[c][i] <= committed) settle.push_back(host.ctx_jobs[c][i]);
      foreach (settle[i]) host.settle_lost(settle[i], i == settle.size() - 1);
      lost_count += settle.size();
    end
    if (dropped + 1 != lost_count)
      host.fail($sformatf(
                "CQ 0 counts %0d dropped records, %0d jobs lost their record", dropped, lost_count
                ));
    $display("record error: %0d records dropped, %0d descriptors of ring 0 fetched", dropped,
             fetched);

    // the slot the lost jobs held must still take a commit
    host.profile_commit(1, param(1'b0, GateVector), Eps);
    repeat (64) @(posedge tb_top.clk);
    host.reg_read(RegProfStatus + 4, status);
    if (status[16] || status[15:0] != 2)
      host.fail($sformatf("commit to slot 1 did not retire: PROF_STATUS %h", status));
    tb_top.mem.clear_errors();
    host.reg_write(RegCqStatus, 32'h1);
    host.reg_read(RegCqStatus, status);
    if (status != 0) host.fail($sformatf("CQ_STATUS reads %h after clearing FAULTED", status));
    tests.close();
  endtask

  // A job that failed on a z write has written area A of its heads, which a RESET selects
  // again with every head FRESH. A job that then fails its start check leaves them FRESH.
  task automatic test_reset_after_write_error();
    tests.bring_up(1);
    host.profile_commit(0, param(1'b0, GateVector), Eps);
    host.ctx_create(0, 2, 1'b0, 0, '0);
    tests.run_job(0, 0, 0, 2, 2);
    host.wait_done();
    if (host.entry_line(0) [129:128] != 2'b11) host.fail("the first job left area A selected");

    host.inject_write_error(area(0, 0) + 32 * HeadBytes + 512, 64, resp);
    tests.run_job(0, 0, 0, 2, 3);
    host.wait_done();
    if (host.entry_line(0) [193:192] != 2'd3) host.fail("context 0 is not FAULTED in memory");
    host.clear_injected();

    host.post_cmd(CmdReset, 0, 0, 6'd2, 1'b0);
    host.wait_done();
    tests.run_job(0, 0, 1, 2, 1);
    host.wait_done();
    tests.run_job(0, 0, 0, 2, 2);
    tests.run_job(0, 0, 0, 2, 1);
    tests.close();
  endtask

  initial if (selected("err_job")) test_job_error();
  initial if (selected("err_last_state_write")) test_last_state_write();
  initial if (selected("err_desc_halt")) test_desc_error();
  initial if (selected("err_ctx_read")) test_ctx_read_error();
  initial if (selected("err_record_write")) test_record_error();
  initial if (selected("err_reset_fresh")) test_reset_after_write_error();

endmodule

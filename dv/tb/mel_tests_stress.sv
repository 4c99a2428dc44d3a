module mel_tests_stress;

  /* verilator lint_off WIDTHEXPAND */  // testbench arithmetic mixes 32- and 64-bit counters
  /* verilator lint_off WIDTHTRUNC */  // byte and field slices of 64-bit addresses are intended
  /* verilator lint_off BLKSEQ */  // behavioural bookkeeping is blocking, outputs use nonblocking
  /* verilator lint_off PROCASSINIT */  // testbench variables start from declared values
  /* verilator lint_off UNUSEDSIGNAL */  // monitors take whole channels and use part of them
  import mel_model_dpi::*;
  import mel_tb_pkg::*;

  localparam int unsigned NumRings = 4;
  localparam int unsigned RingLog2 = 6;
  localparam int unsigned NumSlots = 8;
  localparam int unsigned UnusedSlot = 7;
  localparam longint unsigned HeadBytes = 65536;
  localparam longint unsigned NormOffset = 32 * 65536;
  localparam longint unsigned AreaBytes = NormOffset + 32 * 512;
  localparam bit [1:0] CtxInvalid = 2'd0;
  localparam bit [1:0] CtxActive = 2'd1;
  localparam bit [15:0] RegSqBase = 16'h100;
  localparam bit [15:0] RegCqBase = 16'h200;
  localparam bit [15:0] SqWeight = 16'h14;
  localparam bit [15:0] SqCtrl = 16'h18;
  localparam bit [15:0] SqStatus = 16'h1C;
  localparam bit [15:0] CqStatus = 16'h1C;
  localparam bit [15:0] RegProfStatus = 16'h440;
  localparam bit [31:0] EpsValues[4] = '{
      32'h3586_37BD,
      32'h3A83_126F,
      32'h2EDB_E6FF,
      32'h3C23_D70A
  };

  typedef enum int {
    ErrStateRead,
    ErrZRead,
    ErrInputRead,
    ErrStateWrite,
    ErrZWrite,
    ErrOutputWrite,
    ErrTableWrite,
    ErrCtxRead,
    ErrDescRead,
    ErrRecordWrite,
    ErrKinds
  } error_kind_e;

  string name = "stress";
  int unsigned epochs = 6;
  int unsigned epoch_ops = 40;
  int unsigned working_set = 24;
  int unsigned max_tokens = 4096;
  int unsigned reset_period = 3;
  int unsigned errors_per_epoch = 3;
  int unsigned error_mask = '1;

  mel_scoreboard board ();

  // per-epoch arrangements
  bit victim[int];
  bit needs_reset[int];
  int unsigned cold_next = 0;
  int record_fault_ring = -1;
  int desc_fault_ring = -1;
  bit commits_allowed = 1'b0;
  bit traffic_running = 1'b0;
  int unsigned error_cursor = 0;
  int unsigned record_errors_before[NumRings];
  int unsigned commits = 0;
  int unsigned supersedes = 0;
  int unsigned superseded = 0;
  int unsigned weight_changes = 0;
  int unsigned commands = 0;
  int unsigned jobs_sent = 0;
  int unsigned long_jobs = 0;
  int unsigned armed[ErrKinds];

  function automatic bit [1:0] shadow_state(input int ctx);
    return 2'(mel_model_mem_read32(host.table_base + 64 * ctx + 24));
  endfunction

  function automatic bit [31:0] shadow_word(input int ctx, input int offset);
    return mel_model_mem_read32(host.table_base + 64 * ctx + offset);
  endfunction

  function automatic bit [1:0] random_resp();
    return $urandom_range(1) ? 2'b10 : 2'b11;
  endfunction

  // slots of even number hold d = 64 profiles, odd ones d = 128
  task automatic commit_slot(input int slot);
    bit [31:0] param = host.param0(
        slot % 2 == 1, $urandom_range(3), $urandom_range(2), $urandom_range(1), $urandom_range(1)
    );
    board.hold_refresh = 1'b1;
    board.commit_sequence++;
    host.profile_commit(slot, param, EpsValues[$urandom_range(3)]);
    board.commit_sequence++;
    board.hold_refresh = 1'b0;
    commits++;
  endtask

  task automatic commit_all();
    for (int s = 0; s < UnusedSlot; s++) begin
      bit [31:0] param = host.param0(
          s % 2 == 1, (s + s / 2) % 4, (s / 2) % 3, s % 3 != 0, s % 5 == 1
      );
      host.profile_commit(s, param, EpsValues[s%4]);
    end
  endtask

  task automatic bring_up();
    tb_top.apply_reset();
    host.init();
    for (int n = 0; n < NumRings; n++) host.ring_setup(n, RingLog2, 8'(1 + n));
    commit_all();
  endtask

  function automatic int slot_for(input bit dim128);
    return dim128 ? 1 + 2 * $urandom_range(2) : 2 * $urandom_range(3);
  endfunction

  function automatic int unsigned draw_tokens(input int ctx, input bit allow_long);
    int unsigned pick = $urandom_range(99);
    int unsigned limit = host.contexts[ctx].dim128 ? max_tokens / 2 : max_tokens;
    if (pick < 55) return 1;
    if (pick < 80) return 2 + $urandom_range(14);
    if (pick < 94 || !allow_long) return 17 + $urandom_range(239);
    long_jobs++;
    return limit <= 256 ? limit : 257 + $urandom_range(limit - 257);
  endfunction

  // a job on ctx, now and then malformed, on a wrong slot or past the context's heads
  function automatic job_t draw_job(input int ctx, input bit valid, input bit allow_long);
    int heads = host.contexts[ctx].heads;
    int count = 1 + $urandom_range(heads - 1);
    int h0 = $urandom_range(heads - count);
    int slot = slot_for(host.contexts[ctx].dim128);
    int unsigned tokens;
    int flaw = valid ? 99 : $urandom_range(99);
    job_t job;
    if (count > 2 && $urandom_range(3) != 0) count = 1 + $urandom_range(1);
    tokens = draw_tokens(ctx, allow_long && count <= 2);
    if (tokens > 256 && count > 1) count = 1;
    if (flaw == 0) slot = UnusedSlot;
    if (flaw == 1) slot = slot_for(!host.contexts[ctx].dim128);
    if (flaw == 2) begin
      count = 1;
      h0 = heads < 32 ? heads : 31;
    end
    job = host.make_job(ctx, slot, h0, count, tokens);
    case (flaw)
      // bit 4 is EXT, so the flaw takes the reserved bit above it
      3: job.words[3] = 32'h20;
      4: job.words[1][13:8] = 0;
      5: job.words[1][28:16] = 13'd4097;
      6: job.words[12] += 32;
      7: begin
        job.words[0][15:0] = 16'(host.num_ctx + 7);
        job.ctx = host.num_ctx + 7;
      end
      default: ;
    endcase
    return job;
  endfunction

  function automatic bit usable(input int ctx);
    return !victim.exists(ctx) && host.contexts[ctx].ring != record_fault_ring;
  endfunction

  // A job whose entry read failed cannot be settled from the model, which does not see the
  // error, so a record fault keeps off the rings of the entry read victims.
  function automatic bit record_fault_allowed(input int ring);
    if (ring == desc_fault_ring) return 1'b0;
    foreach (board.ctx_read_armed[ctx]) if (host.contexts[ctx].ring == ring) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int pick_ctx(input bit for_command);
    for (int tries = 0; tries < 100; tries++) begin
      int ctx = $urandom_range(working_set - 1);
      if (!for_command || usable(ctx)) return ctx;
    end
    return -1;
  endfunction

  task automatic send_job(input job_t job, input int ring);
    host.queue_job(job, ring);
    host.doorbell(ring);
    jobs_sent++;
  endtask

  // one of the six commands on a context of the working set
  task automatic send_command();
    int ctx = pick_ctx(1'b1);
    int ring;
    int unsigned pick = $urandom_range(99);
    if (ctx < 0) return;
    ring = host.contexts[ctx].ring;
    commands++;
    if (pick < 15) host.post_cmd(CmdSuspend, ctx, ring);
    else if (pick < 35) host.post_cmd(CmdResume, ctx, ring);
    else if (pick < 50) begin
      bit new_areas = $urandom_range(1);
      bit dim128 = $urandom_range(4) == 0 ? !host.contexts[ctx].dim128 : host.contexts[ctx].dim128;
      int heads = 1 + $urandom_range(7);
      if (new_areas) begin
        host.contexts[ctx].area_a = host.alloc(AreaBytes, 4096);
        host.contexts[ctx].area_b = host.alloc(AreaBytes, 4096);
      end
      host.post_cmd(CmdReset, ctx, ring, 6'(heads), dim128, new_areas);
      host.contexts[ctx].heads  = heads;
      host.contexts[ctx].dim128 = dim128;
    end else if (pick < 58) host.post_cmd(CmdDelete, ctx, ring);
    else if (pick < 80) host.migrate(ctx, ring);
    else if (pick < 93) host.post_cmd(CmdInvalidate, ctx, ring);
    else host.post_cmd(CmdInvalidate, ctx, ring, 0, 0, 0, 1);
  endtask

  // a RESET or RESUME for every context left unusable, then a drain
  task automatic repair();
    int posted = 0;
    foreach (host.contexts[ctx]) begin
      bit [1:0] state = shadow_state(ctx);
      int ring = host.contexts[ctx].ring;
      if (!board.latest.exists(ctx)) continue;
      if (needs_reset.exists(ctx) || state == CtxInvalid) begin
        host.post_cmd(CmdReset, ctx, ring, 6'(host.contexts[ctx].heads), host.contexts[ctx].dim128);
        posted++;
      end else if (state != CtxActive) begin
        host.post_cmd(CmdResume, ctx, ring);
        posted++;
      end
    end
    needs_reset.delete();
    board.ctx_read_armed.delete();
    if (posted != 0) host.wait_done();
  endtask

  // errors
  function automatic longint unsigned random_line(input longint unsigned bytes);
    return 64 * longint'($urandom_range(int'((bytes + 63) / 64) - 1));
  endfunction

  function automatic int pick_victim(input bit need_state);
    for (int tries = 0; tries < 200; tries++) begin
      int ctx = $urandom_range(working_set - 1);
      bit [31:0] fresh = shadow_word(ctx, 20);
      bit [31:0] layout = shadow_word(ctx, 24);
      int heads = host.contexts[ctx].heads;
      bit stateful = 1'b0;
      for (int h = 0; h < heads; h++) if (!fresh[h]) stateful = 1'b1;
      if (!usable(ctx) || shadow_state(ctx) != CtxActive) continue;
      if (layout[13:8] != heads || layout[16] != host.contexts[ctx].dim128) continue;
      if (need_state && !stateful) continue;
      return ctx;
    end
    return -1;
  endfunction

  // the victim is the first job of its context in the epoch, so the areas it uses are known
  task automatic arm(input error_kind_e kind);
    int ctx;
    job_t job;
    bit [1:0] resp = random_resp();
    int unsigned dim;
    longint unsigned entry;
    bit [31:0] select;
    bit [31:0] fresh;
    int head;
    longint unsigned area;
    longint unsigned area_a;
    longint unsigned area_b;
    if (kind == ErrRecordWrite) begin
      int n = $urandom_range(NumRings - 1);
      longint unsigned slot;
      repeat (NumRings) if (!record_fault_allowed(n)) n = (n + 1) % NumRings;
      if (!record_fault_allowed(n)) return;
      slot = host.cq_base[n] + 16 * ((host.cq_count[n] + 1 + $urandom_range(2)) % (1 << RingLog2));
      record_fault_ring = n;
      record_errors_before[n] = tb_top.mon.record_errors[n];
      tb_top.mem.add_write_error(slot, slot + 16, resp);
      armed[kind]++;
      $display("%s: %s on ring %0d at %h, cycle %0d", name, kind.name(), n, slot, host.cycle);
      return;
    end
    if (kind == ErrDescRead) begin
      int n = $urandom_range(NumRings - 1);
      if (n == record_fault_ring) n = (n + 1) % NumRings;
      desc_fault_ring = n;
      armed[kind]++;
      return;
    end
    if (kind == ErrCtxRead) begin
      ctx = working_set + cold_next++;
      if (ctx >= int'(host.num_ctx) || host.contexts[ctx].ring == record_fault_ring) return;
      tb_top.mem.add_read_error(host.table_base + 64 * ctx, host.table_base + 64 * ctx + 64, resp);
      board.ctx_read_armed[ctx] = 1'b1;
      board.step(ctx, '1);
      victim[ctx] = 1'b1;
      needs_reset[ctx] = 1'b1;
      for (int j = 0; j < 2; j++) send_job(draw_job(ctx, 1'b1, 1'b0), host.contexts[ctx].ring);
      armed[kind]++;
      $display("%s: %s on ctx %0d, tags up to %0d, cycle %0d", name, kind.name(), ctx,
               host.last_tag(), host.cycle);
      return;
    end

    ctx = pick_victim(kind == ErrStateRead || kind == ErrZRead);
    if (ctx < 0) return;
    victim[ctx] = 1'b1;
    dim = host.contexts[ctx].dim128 ? 128 : 64;
    entry = host.table_base + 64 * ctx;
    select = shadow_word(ctx, 16);
    fresh = shadow_word(ctx, 20);
    job = host.make_job(ctx, slot_for(host.contexts[ctx].dim128), 0, host.contexts[ctx].heads,
                        1 + $urandom_range(6));
    head = $urandom_range(host.contexts[ctx].heads - 1);
    if (kind == ErrStateRead || kind == ErrZRead)
      while (fresh[head]) head = $urandom_range(host.contexts[ctx].heads - 1);
    area_a = {shadow_word(ctx, 4), shadow_word(ctx, 0)};
    area_b = {shadow_word(ctx, 12), shadow_word(ctx, 8)};
    area = select[head] ? area_b : area_a;
    if (kind == ErrStateWrite || kind == ErrZWrite)
      area = select[head] ? area_a : area_b;
    case (kind)
      ErrStateRead:
      host.inject_read_error(area + head * HeadBytes + random_line(dim * dim * 4), 64, resp);
      ErrZRead:
      host.inject_read_error(area + NormOffset + head * 512 + random_line(dim * 4), 64, resp);
      ErrStateWrite:
      host.inject_write_error(area + head * HeadBytes + random_line(dim * dim * 4), 64, resp);
      ErrZWrite:
      host.inject_write_error(area + NormOffset + head * 512 + random_line(dim * 4), 64, resp);
      ErrInputRead:
      host.inject_read_error(host.job_addr(job, 4 + 2 * $urandom_range(2)) + random_line(
                             longint'(job.words[14]) * host.contexts[ctx].heads), 64, resp);
      ErrOutputWrite:
      host.inject_write_error(host.job_addr(job, 12) + random_line(
                              longint'(job.words[14]) * host.contexts[ctx].heads), 64, resp);
      ErrTableWrite: begin
        host.inject_write_error(entry, 64, resp);
        needs_reset[ctx] = 1'b1;
      end
      default: ;
    endcase
    send_job(job, host.contexts[ctx].ring);
    armed[kind]++;
    $display("%s: %s on ctx %0d head %0d, tag %0d, cycle %0d", name, kind.name(), ctx, head,
             host.last_tag(), host.cycle);
  endtask

  // the last descriptor of the ring in the epoch fails, so nothing younger is fetched
  // before RESTART
  task automatic send_desc_victim();
    job_t job;
    int   ctx;
    int   n = desc_fault_ring;
    if (n < 0) return;
    for (ctx = 0; ctx < int'(working_set); ctx++) if (host.contexts[ctx].ring == n) break;
    job = draw_job(ctx, 1'b1, 1'b0);
    host.queue_job(job, n);
    tb_top.mem.add_read_error(host.sq_base[n] + 64 * job.index,
                              host.sq_base[n] + 64 * job.index + 64, random_resp());
    board.desc_armed[n] = job.index;
    host.doorbell(n);
    $display("%s: descriptor read error on ring %0d index %0d, tag %0d, cycle %0d", name, n,
             job.index, host.last_tag(), host.cycle);
  endtask

  // background drivers
  task automatic commit_driver();
    while (traffic_running) begin
      repeat (200 + $urandom_range(1000)) @(posedge tb_top.clk);
      if (!traffic_running || !commits_allowed) continue;
      begin
        int slot = $urandom_range(UnusedSlot - 1);
        // the superseded count saturates at 15, past which the host could not tell a
        // supersede from a new version
        if (host.prof_superseded[slot] >= 12) continue;
        commit_slot(slot);
        if ($urandom_range(1) == 0) begin
          commit_slot(slot);
          supersedes++;
        end
      end
    end
  endtask

  task automatic weight_driver();
    while (traffic_running) begin
      int n = $urandom_range(NumRings - 1);
      repeat (500 + $urandom_range(2500)) @(posedge tb_top.clk);
      host.reg_write(RegSqBase + 16'(32 * n) + SqWeight, $urandom_range(4));
      weight_changes++;
    end
  endtask

  task automatic traffic(input bit quiet);
    int long_left = 1;
    for (int op = 0; op < int'(epoch_ops); op++) begin
      if (!quiet && $urandom_range(99) < 20) send_command();
      else begin
        int   ctx = pick_ctx(1'b0);
        job_t job;
        if (record_fault_ring >= 0 && $urandom_range(1) == 0)
          ctx = record_fault_ring + NumRings * $urandom_range(
              (working_set - 1 - record_fault_ring) / NumRings
          );
        job = draw_job(ctx, quiet, long_left > 0);
        if (job.words[1][28:16] > 256 && job.words[1][28:16] <= 4096) long_left--;
        send_job(job, host.contexts[ctx].ring);
      end
      if ($urandom_range(3) == 0) repeat ($urandom_range(400)) @(posedge tb_top.clk);
    end
    send_desc_victim();
  endtask

  // a ring whose record write failed: wait for its entries to leave the table, settle the
  // jobs whose records were dropped, then clear FAULTED
  task automatic settle_record_fault();
    int n = record_fault_ring;
    bit [31:0] status;
    int unsigned settled = 0;
    if (n < 0 || tb_top.mon.record_errors[n] == record_errors_before[n]) return;
    do begin
      repeat (200) @(posedge tb_top.clk);
      host.reg_read(RegSqBase + 16'(32 * n) + SqStatus, status);
    end while (status[15:8] != 0);
    repeat (200) @(posedge tb_top.clk);
    board.stop_polling();
    board.poll_once();
    foreach (host.ctx_jobs[ctx]) begin
      int unsigned tags[$] = host.ctx_jobs[ctx];
      foreach (tags[i]) begin
        job_t job = host.outstanding[tags[i]];
        int unsigned key = job.ring * 65536 + job.index;
        if (job.ring != n || !tb_top.mon.desc_fetch_count.exists(
                key
            ) || tb_top.mon.desc_fetch_count[key] == 0)
          continue;
        board.settle(tags[i]);
        settled++;
      end
    end
    host.reg_read(RegCqBase + 16'(32 * n) + CqStatus, status);
    if (!status[0]) host.fail($sformatf("CQ %0d is not FAULTED after its record write error", n));
    if (status[31:16] + 1 != settled)
      host.fail(
          $sformatf(
          "CQ %0d counts %0d dropped records, %0d jobs lost their record", n, status[31:16], settled
          ));
    $display("%s: ring %0d record fault, %0d records dropped", name, n, status[31:16]);
    for (int i = tb_top.mem.write_errors.size() - 1; i >= 0; i--)
      if (tb_top.mem.write_errors[i].lo >= host.cq_base[n] &&
          tb_top.mem.write_errors[i].lo < host.cq_base[n] + (16 << RingLog2))
        tb_top.mem.write_errors.delete(i);
    host.reg_write(RegCqBase + 16'(32 * n) + CqStatus, 32'h1);
    board.start_polling();
  endtask

  task automatic drain();
    longint unsigned start = host.cycle;
    while (host.outstanding.size() != 0 && host.cycle - start < 3_000_000) begin
      repeat (100) @(posedge tb_top.clk);
      if (record_fault_ring >= 0) begin
        int n = record_fault_ring;
        if (tb_top.mon.record_errors[n] != record_errors_before[n]) begin
          settle_record_fault();
          record_fault_ring = -1;
        end
      end
    end
    host.wait_done(1000);
  endtask

  // joint reset with jobs in flight, then resubmission after each context's committed host tag
  task automatic reset_and_recover();
    job_t resubmit[$];
    repeat (500 + $urandom_range(3000)) @(posedge tb_top.clk);
    board.stop_polling();
    $display("%s: joint reset with %0d jobs outstanding", name, host.outstanding.size());
    tests.first_cycle_access();
    board.recover(resubmit);
    for (int s = 0; s < NumSlots; s++) begin
      superseded += host.prof_superseded[s];
      host.prof_version[s] = 0;
      host.prof_current[s] = 0;
      host.prof_pending[s] = 0;
      host.prof_superseded[s] = 0;
    end
    host.init();
    for (int n = 0; n < NumRings; n++) host.ring_setup(n, RingLog2, 8'(1 + n));
    commit_all();
    board.start_polling();
    foreach (resubmit[i]) begin
      job_t job = resubmit[i];
      send_job(job, job.ring);
    end
    $display("%s: %0d jobs resubmitted", name, resubmit.size());
  endtask

  // lost records and joint resets leave the host to name a job's version, which is exact only
  // while no commit is pending
  task automatic settle_profiles();
    for (int s = 0; s < int'(UnusedSlot); s++) begin
      bit [31:0] status;
      int unsigned waited = 0;
      do begin
        host.reg_read(RegProfStatus + 16'(4 * s), status);
        if (status[16]) repeat (50) @(posedge tb_top.clk);
      end while (status[16] &&
      ++waited
      < 100);
      if (status[16])
        host.fail($sformatf("commit to slot %0d still pending with no job in flight", s));
      if (status[15:0] > host.prof_current[s]) host.prof_current[s] = status[15:0];
    end
  endtask

  task automatic run_epoch(input int epoch);
    bit quiet = reset_period != 0 && epoch % reset_period == reset_period - 1;
    repair();
    settle_profiles();
    victim.delete();
    board.desc_armed.delete();
    for (int n = 0; n < NumRings; n++) board.ring_halted[n] = 1'b0;
    record_fault_ring = -1;
    desc_fault_ring   = -1;
    tb_top.mem.set_latency(10 + $urandom_range(140), 5 + $urandom_range(40));
    tb_top.mem.set_backpressure($urandom_range(30), $urandom_range(30), $urandom_range(30),
                                $urandom_range(30), $urandom_range(30));
    if (!quiet)
      for (int e = 0; e < int'(errors_per_epoch); e++) begin
        error_kind_e kind = error_kind_e'(error_cursor++ % ErrKinds);
        if (error_mask[kind]) arm(kind);
      end
    commits_allowed = !quiet && record_fault_ring < 0;
    $display("%s: epoch %0d %s at cycle %0d", name, epoch,
             quiet ? "with joint reset" : "with errors", host.cycle);
    traffic_running = 1'b1;
    fork
      commit_driver();
      weight_driver();
      begin
        traffic(quiet);
        if (quiet) reset_and_recover();
        drain();
        traffic_running = 1'b0;
      end
    join
    host.clear_injected();
    for (int n = 0; n < NumRings; n++)
      if (board.ring_halted[n]) host.reg_write(RegSqBase + 16'(32 * n) + SqCtrl, 32'h3);
  endtask

  task automatic run();
    void'($value$plusargs("epochs=%d", epochs));
    void'($value$plusargs("epoch_ops=%d", epoch_ops));
    void'($value$plusargs("max_tokens=%d", max_tokens));
    void'($value$plusargs("working_set=%d", working_set));
    void'($value$plusargs("error_mask=%h", error_mask));
    void'($value$plusargs("errors_per_epoch=%d", errors_per_epoch));
    void'($value$plusargs("reset_period=%d", reset_period));
    board.active = 1'b1;
    board.watch_rings();
    bring_up();

    // contexts of both dimensions on the four rings, and a pool never touched for table read errors
    for (int c = 0; c < int'(working_set) + int'(epochs); c++) begin
      int heads = c == 4 ? 32 : 1 + $urandom_range(7);
      bit [31:0] fresh = c % 3 == 0 ? '1 : 32'($urandom());
      host.ctx_create(c, heads, c % 2 == 1, c % NumRings, fresh);
      if (c < int'(working_set)) board.step(c, '1);
    end
    board.start_polling();

    for (int epoch = 0; epoch < int'(epochs); epoch++) run_epoch(epoch);
    repair();
    board.stop_polling();

    board.final_compare();
    board.report(name);
    $display("%s: %0d jobs, %0d long, %0d commands, %0d commits, %0d double commits", name,
             jobs_sent, long_jobs, commands, commits, supersedes);
    $display("%s: %0d weight changes", name, weight_changes);
    for (int k = 0; k < ErrKinds; k++) begin
      error_kind_e kind = error_kind_e'(k);
      $display("%s: %s armed %0d times", name, kind.name(), armed[k]);
    end
    for (int s = 0; s < NumSlots; s++) superseded += host.prof_superseded[s];
    $display("%s: %0d commits superseded by the engine's count", name, superseded);
    host.jobs_checked += board.model_runs;
    host.records_seen += board.records;
    if (board.images_checked == 0 || board.model_runs == 0)
      host.fail("the scoreboard checked nothing");
    host.finish(name);
  endtask

  initial if (tests.selected("stress")) run();

endmodule

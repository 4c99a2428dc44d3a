module mel_tests_cache;

  /* verilator lint_off WIDTHEXPAND */  // testbench arithmetic mixes 32- and 64-bit counters
  /* verilator lint_off WIDTHTRUNC */  // byte and field slices of 64-bit addresses are intended
  /* verilator lint_off BLKSEQ */  // behavioural bookkeeping is blocking, outputs use nonblocking
  /* verilator lint_off PROCASSINIT */  // testbench variables start from declared values
  /* verilator lint_off UNUSEDSIGNAL */  // monitors take whole channels and use part of them
  import mel_model_dpi::*;
  import mel_tb_pkg::*;

  localparam int unsigned NumRings = 4;
  localparam int unsigned Window = 8;
  localparam int unsigned Bins = 2 * Window + 1;
  localparam longint unsigned AreaBytes = 32 * 65536 + 32 * 512;
  localparam bit [1:0] CtxSuspended = 2'd2;

  typedef enum int {
    OpInvalidate,
    OpInvalidateAll,
    OpMigrate,
    OpReset,
    OpSuspendResume,
    OpDeleteReset,
    OpRewrite,
    OpKinds
  } op_e;

  typedef struct {
    int          ctx;
    int unsigned tag;
  } rewrite_t;

  typedef struct {
    int          ctx;
    int unsigned due;
  } deferred_t;

  string name = "cache_churn";
  int unsigned phases = 4;
  int unsigned phase_ops = 150;
  int unsigned hot_count = 3;
  int unsigned hot_pool = 12;
  int unsigned cold_count = 160;
  int unsigned entry_errors = 2;
  bit start_failures = 1'b1;

  int hot[$];
  int first_cold = 0;
  int unsigned cold_next = 0;
  int spare_next = 0;
  bit locked[int];
  rewrite_t rewrites[$];
  deferred_t deferred[$];
  int armed_ctx[$];
  bit [511:0] armed_entry[int];

  int unsigned jobs_sent = 0;
  int unsigned hot_jobs = 0;
  int unsigned cold_jobs = 0;
  int unsigned check_jobs = 0;
  int unsigned op_count[OpKinds];
  int unsigned fresh_changes = 0;

  // port events: descriptor arrivals, table reads issued and landed, record and table acks
  bit watching = 1'b0;
  longint unsigned desc_at[int][$];
  longint unsigned fill_at[int][$];
  longint unsigned fill_error_at[int][$];
  longint unsigned release_at[int][$];
  longint unsigned update_at[int][$];
  longint unsigned miss_at[$];
  int miss_ctx[$];
  longint unsigned any_release_at[$];
  int any_release_ctx[$];
  int unsigned fills_open[int];
  int unsigned behind_fill = 0;
  int unsigned descriptors = 0;
  int unsigned table_reads = 0;

  function automatic bit selected(input string test);
    return tests.selected(test);
  endfunction

  function automatic longint unsigned entry_addr(input int ctx);
    return host.table_base + 64 * ctx;
  endfunction

  function automatic int table_ctx(input longint unsigned addr);
    if (host.table_base == 0 || addr < host.table_base ||
        addr >= host.table_base + 64 * longint'(host.num_ctx))
      return -1;
    return int'((addr - host.table_base) / 64);
  endfunction

  function automatic bit in_sq(input longint unsigned addr);
    for (int n = 0; n < NumRings; n++)
    if (host.ring_on[n] && addr >= host.sq_base[n] &&
        addr < host.sq_base[n] + (64 << host.ring_log2[n]))
      return 1'b1;
    return 1'b0;
  endfunction

  // read bursts by id, and writes in address order until their data is complete
  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
  } read_t;

  typedef struct {
    bit [3:0]        id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beats;
    longint unsigned slot;
  } write_t;

  read_t reads_open[16][$];
  write_t writes_open[$];
  bit [63:0] early_strobes[$];
  write_t writes_done[16][$];

  function automatic longint unsigned record_slot(input longint unsigned addr,
                                                  input bit [63:0] strobes);
    for (int g = 0; g < 4; g++) if (strobes[16*g+:16] != 0) return addr + 16 * g;
    return addr;
  endfunction

  always @(posedge tb_top.clk) begin
    if (!tb_top.rst_n) begin
      for (int id = 0; id < 16; id++) begin
        reads_open[id].delete();
        writes_done[id].delete();
      end
      writes_open.delete();
      early_strobes.delete();
      fills_open.delete();
    end else if (watching) begin
      automatic longint unsigned now = tb_top.cycle;

      // read address
      if (tb_top.m_axi_arvalid && tb_top.m_axi_arready) begin
        automatic read_t read;
        automatic int ctx = table_ctx(tb_top.m_axi_araddr);
        read.addr = tb_top.m_axi_araddr;
        read.len  = tb_top.m_axi_arlen;
        read.beat = 0;
        reads_open[tb_top.m_axi_arid].push_back(read);
        if (ctx >= 0) begin
          table_reads++;
          fills_open[ctx] = fills_open.exists(ctx) ? fills_open[ctx] + 1 : 1;
          miss_at.push_back(now);
          miss_ctx.push_back(ctx);
        end
      end

      // read data
      if (tb_top.m_axi_rvalid && tb_top.m_axi_rready && reads_open[tb_top.m_axi_rid].size() != 0)
      begin
        automatic read_t read = reads_open[tb_top.m_axi_rid][0];
        automatic longint unsigned addr = read.addr + 64 * read.beat;
        automatic int ctx = table_ctx(addr);
        if (in_sq(addr) && tb_top.m_axi_rresp == 2'b00) begin
          automatic int desc_ctx = int'(tb_top.m_axi_rdata[15:0]);
          descriptors++;
          desc_at[desc_ctx].push_back(now);
          if (fills_open.exists(desc_ctx) && fills_open[desc_ctx] != 0) behind_fill++;
        end
        if (ctx >= 0) begin
          if (fills_open.exists(ctx) && fills_open[ctx] != 0) fills_open[ctx]--;
          if (tb_top.m_axi_rresp == 2'b00) fill_at[ctx].push_back(now);
          else fill_error_at[ctx].push_back(now);
        end
        read.beat++;
        if (tb_top.m_axi_rlast) void'(reads_open[tb_top.m_axi_rid].pop_front());
        else reads_open[tb_top.m_axi_rid][0] = read;
      end

      // write address and data, matched in order
      if (tb_top.m_axi_awvalid && tb_top.m_axi_awready) begin
        automatic write_t write;
        write.id = tb_top.m_axi_awid;
        write.addr = tb_top.m_axi_awaddr;
        write.len = tb_top.m_axi_awlen;
        write.beats = 0;
        write.slot = tb_top.m_axi_awaddr;
        writes_open.push_back(write);
      end
      if (tb_top.m_axi_wvalid && tb_top.m_axi_wready) early_strobes.push_back(tb_top.m_axi_wstrb);
      while (early_strobes.size() != 0 && writes_open.size() != 0) begin
        automatic write_t write = writes_open[0];
        automatic bit [63:0] strobes = early_strobes.pop_front();
        if (write.beats == 0 && write.id < NumRings) write.slot = record_slot(write.addr, strobes);
        write.beats++;
        if (write.beats > write.len) begin
          void'(writes_open.pop_front());
          writes_done[write.id].push_back(write);
        end else writes_open[0] = write;
      end

      // write response: a record releases its entry's pin, a table write updates the line
      if (tb_top.m_axi_bvalid && tb_top.m_axi_bready && writes_done[tb_top.m_axi_bid].size() != 0)
      begin
        automatic write_t write = writes_done[tb_top.m_axi_bid].pop_front();
        if (tb_top.m_axi_bresp == 2'b00) begin
          if (write.id < NumRings) begin
            automatic int ctx = int'(tb_top.mem.read32(write.slot + 8) & 32'hFFFF);
            release_at[ctx].push_back(now);
            any_release_at.push_back(now);
            any_release_ctx.push_back(ctx);
          end else if (table_ctx(write.addr) >= 0)
            for (int unsigned beat = 0; beat <= write.len; beat++)
            update_at[table_ctx(write.addr+64*beat)].push_back(now);
        end
      end
    end
  end

  // pairs of a descriptor arrival and an event of the same context, by their distance in cycles
  function automatic void pair_up(input longint unsigned events[int][$],
                                  output int unsigned hist[Bins]);
    foreach (hist[b]) hist[b] = 0;
    foreach (desc_at[ctx]) begin
      if (!events.exists(ctx)) continue;
      for (int i = 0; i < desc_at[ctx].size(); i++)
      for (int j = 0; j < events[ctx].size(); j++) begin
        longint signed distance = longint'(desc_at[ctx][i]) - longint'(events[ctx][j]);
        if (distance >= -longint'(Window) && distance <= longint'(Window))
          hist[distance+Window]++;
      end
    end
  endfunction

  // table reads issued within the window of another context's record acknowledgement
  function automatic void pair_misses(output int unsigned hist[Bins]);
    int first = 0;
    foreach (hist[b]) hist[b] = 0;
    foreach (miss_at[i]) begin
      while (first < any_release_at.size() && any_release_at[first] + Window < miss_at[i]) first++;
      for (
          int j = first; j < any_release_at.size() && any_release_at[j] <= miss_at[i] + Window; j++
      )
      if (any_release_ctx[j] != miss_ctx[i])
        hist[longint'(miss_at[i])-longint'(any_release_at[j])+Window]++;
    end
  endfunction

  function automatic string show(input int unsigned hist[Bins]);
    string text = "";
    foreach (hist[b]) text = {text, $sformatf(" %0d:%0d", int'(b) - int'(Window), hist[b])};
    return text;
  endfunction

  function automatic int unsigned total(input int unsigned hist[Bins]);
    int unsigned sum = 0;
    foreach (hist[b]) sum += hist[b];
    return sum;
  endfunction

  function automatic void report_coverage();
    int unsigned near_fill[Bins];
    int unsigned near_error[Bins];
    int unsigned near_release[Bins];
    int unsigned near_update[Bins];
    int unsigned near_miss[Bins];
    pair_up(fill_at, near_fill);
    pair_up(fill_error_at, near_error);
    pair_up(release_at, near_release);
    pair_up(update_at, near_update);
    pair_misses(near_miss);
    $display("%s: %0d descriptors, %0d table reads, %0d descriptors behind an open table read",
             name, descriptors, table_reads, behind_fill);
    $display("%s: descriptor minus table read landing of its context:%s", name, show(near_fill));
    $display("%s: descriptor minus failed table read of its context:%s", name, show(near_error));
    $display("%s: descriptor minus record ack of its context:%s", name, show(near_release));
    $display("%s: descriptor minus table write ack of its context:%s", name, show(near_update));
    $display("%s: table read minus record ack of another context:%s", name, show(near_miss));
    if (behind_fill == 0 || total(near_fill) == 0 || total(near_release) == 0 ||
        total(near_miss) == 0)
      host.fail("the traffic never met a lookup with a fill or a release of its line");
  endfunction

  // jobs
  function automatic int draw_flaw(input int unsigned percent);
    int unsigned pick = $urandom_range(99);
    if (!start_failures) return 0;
    if (pick < percent / 2) return 1;
    if (pick < percent) return 2;
    return 0;
  endfunction

  // a decode job, or one that fails its start check on the head range or the dimension
  function automatic job_t churn_job(input int ctx, input int flaw);
    int heads = host.contexts[ctx].heads;
    int count = $urandom_range(9) < 7 ? 1 : 1 + $urandom_range(heads - 1);
    int h0 = $urandom_range(heads - count);
    int slot = 2 * $urandom_range(3);
    int tokens = $urandom_range(4) == 0 ? 2 + $urandom_range(2) : 1;
    if (flaw == 1) begin
      h0 = heads;
      count = 1;
    end
    if (flaw == 2) slot = 1 + 2 * $urandom_range(2);
    if (flaw != 0) check_jobs++;
    return host.make_job(ctx, slot, h0, count, tokens);
  endfunction

  task automatic queue(input int ctx, input int flaw);
    job_t job = churn_job(ctx, flaw);
    host.queue_job(job, host.contexts[ctx].ring);
    jobs_sent++;
    if (tb_top.tests_stress.board.trace)
      $display("%0d queued tag %0d ctx %0d ring %0d index %0d flaw %0d", host.cycle, job.tag, ctx,
               job.ring, job.index, flaw);
  endtask

  task automatic hot_burst();
    int ctx = hot[$urandom_range(hot.size() - 1)];
    int count = 1 + $urandom_range(3);
    for (int j = 0; j < count; j++) queue(ctx, draw_flaw(60));
    host.doorbell(host.contexts[ctx].ring);
    hot_jobs += count;
  endtask

  task automatic cold_batch();
    bit touched[NumRings] = '{default: 1'b0};
    int count = 1 + $urandom_range(3);
    int ctx = -1;
    for (int j = 0; j < count; j++) begin
      if (ctx < 0 || $urandom_range(9) >= 3) begin
        ctx = first_cold + int'(cold_next);
        cold_next = (cold_next + 1) % cold_count;
      end
      queue(ctx, draw_flaw(60));
      touched[host.contexts[ctx].ring] = 1'b1;
    end
    for (int n = 0; n < NumRings; n++) if (touched[n]) host.doorbell(n);
    cold_jobs += count;
  endtask

  // commands
  task automatic post(input bit [3:0] op, input int ctx, input bit [5:0] heads = 0,
                      input bit new_areas = 0, input bit all = 0);
    if (tb_top.tests_stress.board.trace)
      $display("%0d posting tag %0d op %0d ctx %0d all %0d", host.cycle, host.next_tag, op, ctx,
               all);
    host.post_cmd(op, ctx, host.contexts[ctx].ring, heads, host.contexts[ctx].dim128, new_areas,
                  all);
  endtask

  task automatic reset_ctx(input int ctx, input bit new_areas);
    if (new_areas) begin
      host.contexts[ctx].area_a = host.alloc(AreaBytes, 4096);
      host.contexts[ctx].area_b = host.alloc(AreaBytes, 4096);
    end
    post(CmdReset, ctx, 6'(host.contexts[ctx].heads), new_areas);
  endtask

  task automatic maybe_job(input int ctx);
    if ($urandom_range(1) == 0) return;
    queue(ctx, draw_flaw(50));
    host.doorbell(host.contexts[ctx].ring);
    hot_jobs++;
  endtask

  task automatic hot_command();
    int ctx = hot[$urandom_range(hot.size() - 1)];
    int unsigned pick = $urandom_range(99);
    op_e op;
    if (locked.exists(ctx)) return;
    if (pick < 38) op = OpInvalidate;
    else if (pick < 48) op = OpInvalidateAll;
    else if (pick < 62) op = OpMigrate;
    else if (pick < 72) op = OpReset;
    else if (pick < 82) op = OpSuspendResume;
    else if (pick < 90) op = OpDeleteReset;
    else op = OpRewrite;
    if (!start_failures && op >= OpSuspendResume) op = OpInvalidate;
    op_count[op]++;
    case (op)
      OpInvalidate: begin
        post(CmdInvalidate, ctx);
        maybe_job(ctx);
      end
      OpInvalidateAll: post(CmdInvalidate, ctx, 0, 0, 1);
      OpMigrate: host.migrate(ctx, host.contexts[ctx].ring);
      OpReset: reset_ctx(ctx, $urandom_range(1));
      OpSuspendResume: begin
        post(CmdSuspend, ctx);
        maybe_job(ctx);
        post(CmdResume, ctx);
      end
      OpDeleteReset: begin
        post(CmdDelete, ctx);
        maybe_job(ctx);
        reset_ctx(ctx, 1'b0);
      end
      default: begin
        // the entry is rewritten once the SUSPEND has completed, in a later step
        rewrite_t rewrite;
        rewrite.ctx = ctx;
        rewrite.tag = host.next_tag;
        post(CmdSuspend, ctx);
        rewrites.push_back(rewrite);
        locked[ctx] = 1'b1;
      end
    endcase
  endtask

  // The host may write the entry of a suspended context and then INVALIDATE it. Marking a
  // head FRESH makes a stale line visible, since the next job would load the old state.
  task automatic finish_rewrites();
    for (int i = rewrites.size() - 1; i >= 0; i--) begin
      int ctx = rewrites[i].ctx;
      longint unsigned entry = entry_addr(ctx);
      bit [511:0] line;
      int heads;
      int head;
      if (host.outstanding.exists(rewrites[i].tag)) continue;
      rewrites.delete(i);
      line  = tb_top.tests_stress.board.shadow_entry(ctx);
      heads = line[205:200];
      head  = $urandom_range(heads - 1);
      if (line[193:192] == CtxSuspended && !line[160+head]) begin
        line[160+head] = 1'b1;
        host.put_line(entry, line);
        tb_top.tests_stress.board.step(ctx, '1);
        fresh_changes++;
      end
      post(CmdInvalidate, ctx);
      maybe_job(ctx);
      post(CmdResume, ctx);
      locked.delete(ctx);
    end
  endtask

  // SLVERR or DECERR on the entry of a context never used, whose jobs then race the failed fill
  task automatic arm_entry_error();
    int ctx = spare_next++;
    longint unsigned entry = entry_addr(ctx);
    bit [1:0] resp = $urandom_range(1) ? 2'b10 : 2'b11;
    armed_entry[ctx] = host.entry_line(ctx);
    tb_top.mem.add_read_error(entry, entry + 64, resp);
    tb_top.tests_stress.board.ctx_read_armed[ctx] = 1'b1;
    tb_top.tests_stress.board.step(ctx, '1);
    tb_top.tests_stress.needs_reset[ctx] = 1'b1;
    armed_ctx.push_back(ctx);
    for (int j = 0; j < 2; j++) queue(ctx, 0);
    host.doorbell(host.contexts[ctx].ring);
    for (int j = 0; j < 3; j++) begin
      deferred_t later;
      later.ctx = ctx;
      later.due = $urandom_range(6);
      deferred.push_back(later);
    end
    $display("%s: entry read error %0d on ctx %0d, cycle %0d", name, resp, ctx, host.cycle);
  endtask

  task automatic send_deferred();
    for (int i = deferred.size() - 1; i >= 0; i--)
    if (deferred[i].due == 0) begin
      int ctx = deferred[i].ctx;
      deferred.delete(i);
      queue(ctx, 0);
      host.doorbell(host.contexts[ctx].ring);
    end else deferred[i].due--;
  endtask

  // the first record of an armed context is CTX_READ, and the entry in memory is untouched
  task automatic check_armed();
    foreach (armed_ctx[i]) begin
      int ctx = armed_ctx[i];
      if (!tb_top.tests_stress.board.ctx_read_first.exists(ctx))
        host.fail($sformatf("ctx %0d with a failed entry read has no CTX_READ record", ctx));
      else if (tb_top.tests_stress.board.ctx_read_first[ctx] != CodeCtxRead)
        host.fail($sformatf(
                  "ctx %0d first completed with %h after its entry read failed",
                  ctx,
                  tb_top.tests_stress.board.ctx_read_first[ctx]
                  ));
      if (host.entry_line(ctx) != armed_entry[ctx])
        host.fail($sformatf("entry of ctx %0d was written after its read failed", ctx));
    end
    armed_ctx.delete();
  endtask

  task automatic run_phase(input int phase);
    int unsigned arm_at = entry_errors > phase ? $urandom_range(phase_ops - 1) : phase_ops;
    int unsigned target = 6 + $urandom_range(14);
    hot.delete();
    for (int i = 0; i < int'(hot_count); i++) hot.push_back((3 * phase + i) % int'(hot_pool));
    tb_top.mem.set_latency(10 + $urandom_range(110), 5 + $urandom_range(40));
    tb_top.mem.set_backpressure($urandom_range(20), $urandom_range(20), $urandom_range(20),
                                $urandom_range(20), $urandom_range(20));
    $display("%s: phase %0d, hot contexts %p, %0d in flight, read latency %0d +- %0d, cycle %0d",
             name, phase, hot, target, tb_top.mem.read_latency_mean,
             tb_top.mem.read_latency_spread, host.cycle);
    for (int op = 0; op < int'(phase_ops); op++) begin
      int unsigned pick = $urandom_range(99);
      while (host.outstanding.size() >= target) @(posedge tb_top.clk);
      finish_rewrites();
      send_deferred();
      if (op == arm_at) arm_entry_error();
      if (pick < 55) hot_burst();
      else if (pick < 80) cold_batch();
      else if (pick < 92) hot_command();
      else repeat (100 + $urandom_range(500)) @(posedge tb_top.clk);
      if ($urandom_range(2) != 0) repeat ($urandom_range(30)) @(posedge tb_top.clk);
    end
    while (rewrites.size() != 0 || deferred.size() != 0) begin
      repeat (20) @(posedge tb_top.clk);
      finish_rewrites();
      send_deferred();
    end
    host.wait_done();
    check_armed();
    host.clear_injected();
    tb_top.tests_stress.repair();
  endtask

  task automatic run();
    void'($value$plusargs("phases=%d", phases));
    void'($value$plusargs("phase_ops=%d", phase_ops));
    void'($value$plusargs("hot=%d", hot_count));
    void'($value$plusargs("cold=%d", cold_count));
    void'($value$plusargs("entry_errors=%d", entry_errors));
    void'($value$plusargs("start_failures=%d", start_failures));
    tb_top.tests_stress.board.active = 1'b1;
    tb_top.tests_stress.bring_up();

    // a hot pool, cold contexts that together outnumber the lines, and spares for read errors
    first_cold = int'(hot_pool);
    spare_next = first_cold + int'(cold_count);
    for (int c = 0; c < spare_next + int'(entry_errors); c++) begin
      int heads = c < first_cold ? 1 + $urandom_range(2) : 1 + $urandom_range(1);
      bit [31:0] fresh = (c % 3 == 0) ? '1 : 32'($urandom());
      host.ctx_create(c, heads, 1'b0, c % NumRings, fresh);
      if (c < spare_next) tb_top.tests_stress.board.step(c, '1);
    end
    watching = 1'b1;
    tb_top.tests_stress.board.start_polling();

    for (int phase = 0; phase < int'(phases); phase++) run_phase(phase);
    tb_top.tests_stress.board.stop_polling();
    watching = 1'b0;

    tb_top.tests_stress.board.final_compare();
    tb_top.tests_stress.board.report(name);
    $display("%s: %0d jobs, %0d hot, %0d cold, %0d failing a start check, %0d heads made FRESH",
             name, jobs_sent, hot_jobs, cold_jobs, check_jobs, fresh_changes);
    for (int k = 0; k < OpKinds; k++) begin
      op_e op = op_e'(k);
      $display("%s: %s %0d times", name, op.name(), op_count[k]);
    end
    report_coverage();
    host.jobs_checked += tb_top.tests_stress.board.model_runs;
    host.records_seen += tb_top.tests_stress.board.records;
    if (tb_top.tests_stress.board.images_checked == 0 || tb_top.tests_stress.board.model_runs == 0)
      host.fail("the scoreboard checked nothing");
    host.finish(name);
  endtask

  initial if (selected("cache_churn")) run();

endmodule

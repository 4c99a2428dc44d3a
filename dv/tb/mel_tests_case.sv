module mel_tests_case;

  /* verilator lint_off WIDTHEXPAND */  // testbench arithmetic mixes 32- and 64-bit counters
  /* verilator lint_off WIDTHTRUNC */  // byte and field slices of 64-bit addresses are intended
  /* verilator lint_off BLKSEQ */  // behavioural bookkeeping is blocking, outputs use nonblocking
  /* verilator lint_off PROCASSINIT */  // testbench variables start from declared values
  /* verilator lint_off UNUSEDSIGNAL */  // monitors take whole channels and use part of them
  import mel_model_dpi::*;
  import mel_tb_pkg::*;

  localparam bit [31:0] Eps = 32'h3586_37BD;
  localparam bit [31:0] EpsLarge = 32'h3A83_126F;
  localparam int FmapIdentity = 0;
  localparam int FmapRelu = 1;
  localparam int FmapElu1 = 2;
  localparam int GateNone = 0;
  localparam int GateScalar = 1;
  localparam int GateVector = 2;
  localparam bit [1:0] RespSlvErr = 2'b10;
  localparam longint unsigned HeadBytes = 65536;
  localparam longint unsigned NormOffset = 32 * 65536;
  localparam longint unsigned AreaBytes = 32 * 65536 + 32 * 512;
  localparam bit [15:0] RegPerfCycles = 16'h020;
  localparam bit [15:0] RegPerfArrayBusy = 16'h024;
  localparam bit [15:0] RegProfStatus = 16'h440;
  localparam int unsigned CommitRoleCycles = 32;
  localparam int TensorQ = 4;
  localparam int TensorK = 6;
  localparam int TensorV = 8;
  localparam int TensorG = 10;
  localparam int TensorO = 12;

  function automatic bit selected(input string name);
    string chosen = "";
    void'($value$plusargs("case=%s", chosen));
    return tests.selected("case") && chosen == name;
  endfunction

  initial begin
    automatic string chosen = "";
    void'($value$plusargs("case=%s", chosen));
    if (tests.selected("case") && !(chosen inside {"commit_held_queued", "reset_race_fill",
                                                   "slverr_last_state_write", "decay_edges",
                                                   "small_denominator", "interleave",
                                                   "reset_recovery", "fault_write_error",
                                                   "table_write_resume", "fault_engine_reset",
                                                   "table_write_landed", "prefill_d64",
                                                   "long_2048"})) begin
      $display("TEST FAILED");
      $fatal(1, "unknown case '%s'", chosen);
    end
  end

  // helpers
  function automatic longint unsigned entry_addr(input int ctx);
    return host.table_base + 64 * ctx;
  endfunction

  function automatic longint unsigned row_addr(input job_t job, input int tensor, input int head,
                                               input int token);
    return host.job_addr(job, tensor) + head * job.words[14] + token * job.words[15];
  endfunction

  function automatic void put16(input longint unsigned addr, input bit [15:0] value);
    longint unsigned word = addr & ~64'h3;
    bit [31:0] data = tb_top.mem.read32(word);
    if (addr[1]) data[31:16] = value;
    else data[15:0] = value;
    host.put32(word, data);
  endfunction

  function automatic bit [15:0] get16(input longint unsigned addr);
    return tb_top.mem.read16(addr);
  endfunction

  function automatic longint unsigned head_area(input int ctx, input int head);
    bit [511:0] entry = host.entry_line(ctx);
    return entry[128+head] ? entry[127:64] : entry[63:0];
  endfunction

  task automatic expect_after(input int unsigned later, input int unsigned earlier);
    if (host.order_of(later) <= host.order_of(earlier))
      host.fail($sformatf("record of tag %0d is not after the record of tag %0d", later, earlier));
  endtask

  task automatic expect_prof(input string what, input int slot, input int version,
                             input bit pending, input int superseded, input int old_count);
    bit [31:0] status;
    host.reg_read(RegProfStatus + 16'(4 * slot), status);
    if (status[15:0] != version || status[16] != pending || status[23:20] != superseded ||
        status[31:24] != old_count)
      host.fail($sformatf(
                "%s: PROF_STATUS %h, expected version %0d pending %0d superseded %0d old count %0d",
                what,
                status,
                version,
                pending,
                superseded,
                old_count
                ));
  endtask

  task automatic expect_version(input int unsigned tag, input int unsigned version);
    if (!host.record_version.exists(tag)) host.fail($sformatf("tag %0d has no record", tag));
    else if (host.record_version[tag] != version)
      host.fail($sformatf(
                "tag %0d ran on version %0d, expected %0d", tag, host.record_version[tag], version));
  endtask

  task automatic wait_table_read(input int ctx, input longint unsigned limit = 200_000);
    longint unsigned entry = entry_addr(ctx);
    longint unsigned start = tb_top.cycle;
    bit seen = 1'b0;
    while (!seen && tb_top.cycle - start < limit) begin
      @(posedge tb_top.clk);
      if (tb_top.m_axi_arvalid && tb_top.m_axi_arready && tb_top.m_axi_araddr <= entry &&
          entry < tb_top.m_axi_araddr + 64 * (tb_top.m_axi_arlen + 1))
        seen = 1'b1;
    end
    if (!seen) host.fail($sformatf("no table read of ctx %0d within %0d cycles", ctx, limit));
  endtask

  task automatic new_areas(input int ctx);
    host.contexts[ctx].area_a = host.alloc(AreaBytes, 4096);
    host.contexts[ctx].area_b = host.alloc(AreaBytes, 4096);
  endtask

  // queued commit behind a held bank
  task automatic test_commit_held_queued();
    job_t job;
    int unsigned holder[2];
    int unsigned early;
    int unsigned acks;
    int unsigned ring_jobs = 0;
    longint unsigned ack_cycle;
    longint unsigned issued;
    longint unsigned returned;
    longint unsigned last_pending = 0;
    bit [31:0] status;
    bit dim128 = tests.is128();
    tests.bring_up(1);
    acks = tb_top.mon.record_acks[0];
    host.profile_commit(0, host.param0(dim128, FmapElu1, GateScalar, 1'b1), Eps);
    for (int c = 0; c < 4; c++) host.ctx_create(c, c == 0 ? 2 : 1, dim128, 0, '0);

    job = host.make_job(0, 0, 0, 2, 384);
    host.submit(job, 0);
    holder[0] = job.tag;
    job = host.make_job(1, 0, 0, 1, 96);
    host.submit(job, 0);
    holder[1] = job.tag;
    ring_jobs += 2;
    while (tb_top.mon.desc_fetched[0] < 2) @(posedge tb_top.clk);
    repeat (300) @(posedge tb_top.clk);

    // version 1 becomes the old buffer
    host.profile_commit(0, host.param0(dim128, FmapRelu, GateScalar, 1'b1), Eps);
    expect_prof("commit with a free old buffer", 0, 2, 1'b0, 0, 2);
    host.profile_commit(0, host.param0(dim128, FmapElu1, GateVector, 1'b1), Eps);
    expect_prof("commit behind the held buffer", 0, 2, 1'b1, 0, 2);
    host.profile_commit(0, host.param0(dim128, FmapRelu, GateVector, 1'b0), Eps);
    expect_prof("commit queued behind the pending one", 0, 2, 1'b1, 1, 2);

    job = host.make_job(2, 0, 0, 1, 2);
    host.submit(job, 0);
    early = job.tag;
    ring_jobs++;
    host.wait_tag(early);
    expect_version(early, 2);
    host.wait_tag(holder[1]);
    expect_version(holder[1], 1);
    expect_prof("after the first holder drained", 0, 2, 1'b1, 1, 1);
    if (!host.outstanding.exists(holder[0])) host.fail("the longer holder finished too early");

    // the retire time is bounded above by the return of the first status read that shows it
    host.stop_polling();
    if (tb_top.mon.record_acks[0] - acks >= ring_jobs)
      host.fail("the last holder's record was acknowledged before the timing started");
    while (tb_top.mon.record_acks[0] - acks < ring_jobs) @(posedge tb_top.clk);
    ack_cycle = tb_top.mon.last_record_ack[0];
    do begin
      @(negedge tb_top.clk);
      issued = tb_top.cycle;
      tb_top.axil.read32(RegProfStatus, status, 1'b1);
      returned = tb_top.cycle;
      if (status[16]) last_pending = issued;
    end while (status[16] && tb_top.cycle - ack_cycle < 10_000);
    $display("commit_held_queued: version %0d current between %0d and %0d cycles after the drain",
             status[15:0], last_pending > ack_cycle ? last_pending - ack_cycle : 0,
             returned - ack_cycle);
    if (status[16] || returned - ack_cycle > CommitRoleCycles)
      host.fail($sformatf(
                "queued commit not current %0d cycles after the drain: PROF_STATUS %h",
                returned - ack_cycle,
                status
                ));
    expect_prof("after the drain", 0, 3, 1'b0, 1, 0);
    host.start_polling();
    host.wait_tag(holder[0]);
    expect_version(holder[0], 1);

    // later jobs on version 3
    for (int c = 0; c < 4; c++) begin
      job = host.make_job(c, 0, 0, 1, 3);
      host.submit(job, 0);
      host.wait_tag(job.tag);
      expect_version(job.tag, 3);
    end
    tests.close();
  endtask

  // RESET against a cold fill
  task automatic test_reset_race_fill();
    job_t job;
    int unsigned aborted[2];
    int unsigned reset_tag;
    int unsigned later;
    int unsigned delays[4] = '{30, 100, 250, 600};
    bit dim128 = tests.is128();
    tests.bring_up(2);
    host.profile_commit(0, host.param0(dim128, FmapElu1, GateScalar, 1'b1), Eps);
    host.ctx_create(0, 2, dim128, 0, '0);
    for (int c = 1; c <= 4; c++) host.ctx_create(c, 1, dim128, 0, '0);
    host.ctx_create(5, 2, dim128, 1, '0);

    tb_top.mem.add_read_delay(entry_addr(0), entry_addr(0) + 64, 2000);
    tests.run_job(5, 0, 0, 2, 2, 1);
    for (int j = 0; j < 2; j++) begin
      job = host.make_job(0, 0, 0, 2, 4);
      job.expect_code = CodeAborted;
      job.skip_entry = 1'b1;
      host.queue_job(job, 0);
      aborted[j] = job.tag;
    end
    host.doorbell(0);
    wait_table_read(0);
    new_areas(0);
    host.post_cmd(CmdReset, 0, 0, 2, dim128, 1'b1);
    reset_tag = host.last_tag();
    tests.run_job(0, 0, 0, 2, 3);
    later = host.last_tag();
    tests.run_job(5, 0, 0, 2, 2, 1);
    host.wait_done();
    foreach (aborted[j]) expect_after(reset_tag, aborted[j]);
    expect_after(later, reset_tag);

    // fill returning near the RESET
    foreach (delays[i]) begin
      int c = 1 + i;
      int unsigned aborts = host.jobs_aborted;
      tb_top.mem.add_read_delay(entry_addr(c), entry_addr(c) + 64, delays[i]);
      tests.run_job(c, 0, 0, 1, 2);
      wait_table_read(c);
      new_areas(c);
      host.post_cmd(CmdReset, c, 0, 1, dim128, 1'b1);
      tests.run_job(c, 0, 0, 1, 2);
      host.wait_done();
      $display("reset_race_fill: fill held %0d cycles, job %s", delays[i],
               host.jobs_aborted != aborts ? "aborted" : "completed ahead of the RESET");
    end
    tb_top.mem.clear_errors();
    for (int c = 0; c <= 5; c++) tests.run_job(c, 0, 0, host.contexts[c].heads, 1, c == 5);
    tests.close();
  endtask

  // SLVERR on the last state write
  task automatic test_slverr_last_state_write();
    job_t job;
    job_t again;
    bit [511:0] old_entry;
    bit [511:0] entry;
    int unsigned dim = tests.dim;
    bit dim128 = tests.is128();
    longint unsigned errors_before = tb_top.mem.write_errors_sent;
    longint unsigned addr;
    tests.bring_up(2);
    host.profile_commit(0, host.param0(dim128, FmapElu1, GateScalar, 1'b1), Eps);
    host.ctx_create(0, 32, dim128, 0, '0);
    for (int c = 1; c <= 3; c++) host.ctx_create(c, 2, dim128, 1, '0);
    addr = host.contexts[0].area_b + 31 * HeadBytes + dim * dim * 4 - 64;
    host.inject_write_error(addr, 64, RespSlvErr);
    old_entry = host.entry_line(0);

    for (int c = 1; c <= 3; c++) tests.run_job(c, 0, 0, 2, 2, 1);
    job = host.make_job(0, 0, 0, 32, 2);
    host.submit(job, 0);
    for (int j = 0; j < 2; j++) for (int c = 1; c <= 3; c++) tests.run_job(c, 0, 0, 2, 3, 1);
    host.wait_done();
    entry = host.entry_line(0);
    if (tb_top.mem.write_errors_sent == errors_before)
      host.fail("no write of the 32-head job met the injected SLVERR");
    if (entry[159:128] != old_entry[159:128] || entry[191:160] != old_entry[191:160])
      host.fail("the failed 32-head job changed the selects or FRESH bits in memory");
    if (entry[193:192] != 2'd3 || entry[223:216] != CodeStateWrite)
      host.fail($sformatf("ctx 0 state %0d code %h after the failed job", entry[193:192],
                          entry[223:216]));
    host.clear_injected();

    // rerun from the old area
    host.post_cmd(CmdResume, 0, 0);
    host.wait_done();
    again = job;
    host.submit(again, 0);
    for (int c = 1; c <= 3; c++) tests.run_job(c, 0, 0, 2, 1, 1);
    tests.close();
  endtask

  // decays of exactly 0 and 1
  task automatic test_decay_edges();
    bit [15:0] edge_values[4] = '{16'hFF80, 16'h8000, 16'h0000, 16'hC348};
    job_t zero_jobs[$];
    job_t one_jobs[2];
    int tokens = 5;
    int heads = 2;
    tests.bring_up(1);
    for (int d = 0; d < 2; d++) begin
      host.profile_commit(3 * d, host.param0(d, FmapElu1, GateVector, 1'b1), Eps);
      host.profile_commit(3 * d + 1, host.param0(d, FmapElu1, GateScalar, 1'b1), Eps);
      host.profile_commit(3 * d + 2, host.param0(d, FmapElu1, GateNone, 1'b1), Eps);
    end

    for (int d = 0; d < 2; d++) begin
      int unsigned dim = d ? 128 : 64;
      int base = 4 * d;

      // edge values, a = 0 last
      for (int s = 0; s < 2; s++) begin
        job_t job;
        host.ctx_create(base + s, heads, d, 0, '0);
        job = host.make_job(base + s, 3 * d + s, 0, heads, tokens);
        for (int h = 0; h < heads; h++)
          for (int t = 0; t < tokens; t++)
            if (s == 0)
              for (int i = 0; i < dim; i++)
                put16(row_addr(job, TensorG, h, t) + 2 * i, t == tokens - 1 ?
                      edge_values[3 * $urandom_range(1)] : edge_values[(i + t) % 4]);
            else
              put16(host.job_addr(job, TensorG) + 2 * (h * tokens + t), t == tokens - 1 ?
                    16'hFF80 : edge_values[(h + t) % 4]);
        host.submit(job, 0);
        zero_jobs.push_back(job);
      end

      // signed zero g beside no gating
      host.ctx_create(base + 2, heads, d, 0, '0);
      host.ctx_create(base + 3, heads, d, 0, '0, 1'b0);
      for (int h = 0; h < heads; h++) begin
        longint unsigned from = host.contexts[base+2].area_a;
        longint unsigned to = host.contexts[base+3].area_a;
        for (longint unsigned offset = 0; offset < dim * dim * 4; offset += 64)
          host.put_line(to + h * HeadBytes + offset,
                        tb_top.mem.read_line(from + h * HeadBytes + offset));
        for (longint unsigned offset = 0; offset < dim * 4; offset += 64)
          host.put_line(to + NormOffset + h * 512 + offset,
                        tb_top.mem.read_line(from + NormOffset + h * 512 + offset));
      end
      one_jobs[0] = host.make_job(base + 2, 3 * d, 0, heads, tokens);
      for (int h = 0; h < heads; h++)
        for (int t = 0; t < tokens; t++)
          for (int i = 0; i < dim; i++)
            put16(row_addr(one_jobs[0], TensorG, h, t) + 2 * i, $urandom_range(1) ? 16'h8000 : 0);
      one_jobs[1] = one_jobs[0];
      begin
        longint unsigned output_base = host.alloc(longint'(heads) * tokens * 2 * dim, 4096);
        one_jobs[1].words[0] = {13'd0, 3'(3 * d + 2), 16'(base + 3)};
        one_jobs[1].words[12] = output_base[31:0];
        one_jobs[1].words[13] = output_base[63:32];
        one_jobs[1].ctx = base + 3;
        one_jobs[1].slot = 3 * d + 2;
      end
      host.submit(one_jobs[0], 0);
      host.submit(one_jobs[1], 0);
      host.wait_done();

      // a = 1 against no gating
      for (int h = 0; h < heads; h++) begin
        longint unsigned gated = head_area(base + 2, h);
        longint unsigned plain = head_area(base + 3, h);
        for (longint unsigned offset = 0; offset < dim * dim * 4; offset += 4)
          if (tb_top.mem.read32(gated + h * HeadBytes + offset) !=
              tb_top.mem.read32(plain + h * HeadBytes + offset))
            host.mismatch($sformatf("a = 1 against no gating, head %0d state", h),
                          gated + h * HeadBytes + offset,
                          tb_top.mem.read32(plain + h * HeadBytes + offset),
                          tb_top.mem.read32(gated + h * HeadBytes + offset));
        for (int t = 0; t < tokens; t++)
          for (int i = 0; i < dim; i += 2)
            if (tb_top.mem.read32(row_addr(one_jobs[0], TensorO, h, t) + 2 * i) !=
                tb_top.mem.read32(row_addr(one_jobs[1], TensorO, h, t) + 2 * i))
              host.mismatch($sformatf("a = 1 against no gating, head %0d token %0d output", h, t),
                            row_addr(one_jobs[0], TensorO, h, t) + 2 * i,
                            tb_top.mem.read32(row_addr(one_jobs[1], TensorO, h, t) + 2 * i),
                            tb_top.mem.read32(row_addr(one_jobs[0], TensorO, h, t) + 2 * i));
      end
    end

    // a = 0 on the last token
    foreach (zero_jobs[n]) begin
      job_t job = zero_jobs[n];
      int unsigned dim = host.contexts[job.ctx].dim128 ? 128 : 64;
      int version = host.record_version[job.tag];
      for (int h = 0; h < heads; h++) begin
        longint unsigned area = head_area(job.ctx, h);
        for (int i = 0; i < dim; i++) begin
          bit [31:0] key = mel_model_fmap(
              {get16(row_addr(job, TensorK, h, tokens - 1) + 2 * i), 16'h0}, FmapElu1, job.slot,
              version);
          bit [31:0] z = tb_top.mem.read32(area + NormOffset + h * 512 + 4 * i);
          if (z != key) host.mismatch($sformatf("a = 0, ctx %0d head %0d z", job.ctx, h),
                                      area + NormOffset + h * 512 + 4 * i, key, z);
          for (int j = 0; j < dim; j++) begin
            bit [15:0] value = get16(row_addr(job, TensorV, h, tokens - 1) + 2 * j);
            bit [31:0] expected = mel_model_fp_mul(key, mel_model_bf16_to_fp32(value));
            longint unsigned word_addr = area + h * HeadBytes + 4 * (dim * i + j);
            if (tb_top.mem.read32(word_addr) != expected)
              host.mismatch($sformatf("a = 0, ctx %0d head %0d state", job.ctx, h), word_addr,
                            expected, tb_top.mem.read32(word_addr));
          end
        end
      end
    end
    tests.close();
  endtask

  // denominators at and below epsilon
  task automatic test_small_denominator();
    tests.bring_up(1);
    for (int d = 0; d < 2; d++) begin
      host.profile_commit(2 * d, host.param0(d, FmapIdentity, GateNone, 1'b1), EpsLarge);
      host.profile_commit(2 * d + 1, host.param0(d, FmapIdentity, GateNone, 1'b1), 32'h0);
    end
    for (int d = 0; d < 2; d++) begin
      int unsigned dim = d ? 128 : 64;
      for (int n = 0; n < 6; n++) begin
        int ctx = 6 * d + n;
        job_t job;
        host.ctx_create(ctx, 1, d, 0);
        job = host.make_job(ctx, 2 * d + (n >= 4), 0, 1, 1);
        for (int i = 0; i < dim; i++) begin
          bit [15:0] k = get16(row_addr(job, TensorK, 0, 0) + 2 * i);
          bit [15:0] q;
          case (n)
            0, 5: q = k ^ 16'h8000;
            2: q = {~k[15], k[14:7] - 8'd20, k[6:0]};
            3: q = {k[15], k[14:7] - 8'd20, k[6:0]};
            default: q = 16'h0000;
          endcase
          put16(row_addr(job, TensorQ, 0, 0) + 2 * i, q);
        end
        host.submit(job, 0);
      end
    end
    tests.close();
  endtask

  // output write spans
  job_t spans_jobs[$];
  longint unsigned span_first[$];
  longint unsigned span_last[$];

  always @(posedge tb_top.clk) begin
    if (spans_jobs.size() != 0 && tb_top.m_axi_awvalid && tb_top.m_axi_awready) begin
      foreach (spans_jobs[n]) begin
        automatic longint unsigned base = host.job_addr(spans_jobs[n], TensorO);
        automatic longint unsigned bytes = longint'(spans_jobs[n].words[14]) * spans_jobs[n].words[1][13:8];
        if (tb_top.m_axi_awaddr >= base && tb_top.m_axi_awaddr < base + bytes) begin
          if (span_first[n] == 0) span_first[n] = tb_top.cycle;
          span_last[n] = tb_top.cycle;
        end
      end
    end
  end

  task automatic test_interleave();
    int both = 0;
    tests.bring_up(2);
    host.profile_commit(0, host.param0(1'b1, FmapElu1, GateVector, 1'b1), Eps);
    host.profile_commit(1, host.param0(1'b0, FmapElu1, GateScalar, 1'b1), Eps);
    host.profile_commit(2, host.param0(1'b0, FmapRelu, GateVector, 1'b0), Eps);
    host.profile_commit(3, host.param0(1'b1, FmapRelu, GateScalar, 1'b1), Eps);
    for (int c = 0; c < 8; c++) host.ctx_create(c, c < 6 ? 1 : 2, c % 2 == 0, c % 2, c < 4 ? '0 : '1);
    for (int j = 0; j < 2; j++)
      for (int c = 0; c < 8; c++) begin
        int slot = c % 2 == 0 ? 3 * j : 1 + j;
        job_t job = host.make_job(c, slot, 0, c < 6 ? 1 : 2, 24 + 4 * c);
        host.queue_job(job, c % 2);
        spans_jobs.push_back(job);
        span_first.push_back(0);
        span_last.push_back(0);
      end
    for (int n = 0; n < 2; n++) host.doorbell(n);
    host.wait_done();

    // jobs of each dimension at once
    foreach (spans_jobs[n]) begin
      int count[2] = '{0, 0};
      foreach (spans_jobs[m])
        if (span_first[m] != 0 && span_first[m] <= span_first[n] && span_first[n] <= span_last[m])
          count[host.contexts[spans_jobs[m].ctx].dim128]++;
      if ((count[0] < count[1] ? count[0] : count[1]) > both)
        both = count[0] < count[1] ? count[0] : count[1];
    end
    $display("interleave: up to %0d jobs of each head dimension wrote outputs at once", both);
    if (both < 2) host.fail("jobs of d = 64 and d = 128 did not overlap in the array");
    spans_jobs.delete();
    tests.close();
  endtask

  // table writes by ID
  longint unsigned aw_open[16][$];
  bit aim_armed = 1'b0;
  int unsigned aim_left = 0;
  bit aim_hit = 1'b0;
  longint unsigned aim_entry = 0;

  always @(posedge tb_top.clk or negedge tb_top.mem_rst_n) begin
    if (!tb_top.mem_rst_n) begin
      for (int id = 0; id < 16; id++) aw_open[id].delete();
    end else begin
      if (tb_top.m_axi_awvalid && tb_top.m_axi_awready)
        aw_open[tb_top.m_axi_awid].push_back(tb_top.m_axi_awaddr);
      if (tb_top.m_axi_bvalid && tb_top.m_axi_bready && aw_open[tb_top.m_axi_bid].size() != 0) begin
        automatic longint unsigned addr = aw_open[tb_top.m_axi_bid].pop_front();
        if (aim_armed && tb_top.m_axi_bresp == 2'b00 && addr >= host.table_base &&
            addr < host.table_base + 64 * host.num_ctx) begin
          if (aim_left <= 1) begin
            aim_armed = 1'b0;
            aim_hit   = 1'b1;
            aim_entry = addr;
          end else aim_left--;
        end
      end
    end
  end

  // records read behind the monitor's acknowledgements, so no register access is open at a reset
  bit backdoor_on = 1'b0;

  task automatic start_backdoor();
    int unsigned taken = tb_top.mon.record_acks[0];
    backdoor_on = 1'b1;
    fork
      while (backdoor_on) begin
        @(negedge tb_top.clk);
        while (backdoor_on && taken < tb_top.mon.record_acks[0]) begin
          bit [31:0] record[4];
          longint unsigned slot = host.cq_base[0] + 16 * (host.cq_count[0] % (1 << host.ring_log2[0]));
          for (int i = 0; i < 4; i++) record[i] = tb_top.mem.read32(slot + 4 * i);
          host.take_record(0, record);
          host.cq_count[0]++;
          taken++;
        end
      end
    join_none
  endtask

  task automatic test_reset_recovery();
    job_t resubmit[$];
    bit [31:0] param = host.param0(tests.is128(), FmapElu1, GateScalar, 1'b1);
    int unsigned jobs_of[4];
    int unsigned last_of[4];
    int unsigned aimed_tag;
    int aimed_ctx;
    tests.bring_up();
    host.stop_polling();
    tb_top.mem.set_latency(40, 30);
    host.profile_commit(0, param, Eps);
    for (int c = 0; c < 4; c++) host.ctx_create(c, 2, tests.is128(), 0, '0);
    for (int j = 0; j < 3; j++)
      for (int c = 0; c < 4; c++) begin
        job_t job = host.make_job(c, 0, 0, 2, 2 + j + c);
        host.queue_job(job, 0);
        jobs_of[c]++;
        last_of[c] = job.tag;
      end
    aim_left  = 3 + $urandom_range(3);
    aim_hit   = 1'b0;
    aim_armed = 1'b1;
    start_backdoor();
    host.doorbell(0);
    wait (aim_hit);
    backdoor_on = 1'b0;

    // the reset lands half a cycle after the acknowledgement, before any record write can start
    tests.first_cycle_access();
    aimed_ctx = int'((aim_entry - host.table_base) / 64);
    aimed_tag = tb_top.mem.read32(aim_entry + 28);
    $display("reset_recovery: reset after the table write of tag %0d (ctx %0d), %0d records read",
             aimed_tag, aimed_ctx, host.records_seen);
    if (!host.outstanding.exists(aimed_tag))
      host.fail($sformatf("the record of tag %0d was written before the reset", aimed_tag));

    host.compare_state = 1'b1;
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
    $display("reset_recovery: %0d jobs resubmitted", resubmit.size());
    foreach (resubmit[i]) begin
      host.submit(resubmit[i], 0);
      last_of[resubmit[i].ctx] = resubmit[i].tag;
    end
    host.wait_done();

    // one commit per job
    for (int c = 0; c < 4; c++) begin
      int unsigned count = tb_top.mem.read32(entry_addr(c) + 32);
      int unsigned tag = tb_top.mem.read32(entry_addr(c) + 28);
      if (count != jobs_of[c] || tag != last_of[c])
        host.fail($sformatf(
                  "ctx %0d holds %0d commits up to tag %0d, expected %0d up to tag %0d",
                  c,
                  count,
                  tag,
                  jobs_of[c],
                  last_of[c]
                  ));
    end
    tests.close();
  endtask

  // failed FAULTED write
  task automatic test_fault_write_error();
    job_t job;
    bit [511:0] old_entry;
    tests.bring_up(2);
    host.profile_commit(0, host.param0(1'b0, FmapElu1, GateVector, 1'b1), Eps);
    host.ctx_create(0, 2, 1'b0, 0, '0);
    host.ctx_create(1, 2, 1'b0, 1, '0);
    old_entry = host.entry_line(0);
    host.inject_read_error(host.contexts[0].area_a + HeadBytes + 5 * 64, 64, RespSlvErr);
    host.inject_write_error(entry_addr(0), 64, RespSlvErr);

    // memory and the model keep the old entry, and the fault bit blocks the context
    tests.run_job(1, 0, 0, 2, 2, 1);
    job = host.make_job(0, 0, 0, 2, 4);
    host.submit(job, 0);
    tests.run_job(1, 0, 0, 2, 2, 1);
    host.wait_done();
    if (host.entry_line(0) != old_entry) host.fail("the failed FAULTED write changed the entry");
    host.clear_injected();

    job = host.make_job(0, 0, 0, 2, 2);
    host.submit(job, 0);
    host.wait_done();

    // INVALIDATE rereads the old ACTIVE entry, so only the fault bit blocks the context
    host.post_cmd(CmdInvalidate, 0, 0);
    host.outstanding[host.last_tag()].expect_code = 0;
    host.wait_done();
    for (int j = 0; j < 2; j++) begin
      job = host.make_job(0, 0, 0, 2, 2);
      job.expect_code = CodeCtxFaulted;
      host.submit(job, 0);
    end
    tests.run_job(1, 0, 0, 2, 2, 1);
    host.wait_done();
    if (host.entry_line(0) != old_entry) host.fail("a CTX_FAULTED job changed the entry");

    host.post_cmd(CmdResume, 0, 0);
    host.wait_done();
    if (host.entry_line(0) != old_entry)
      host.fail($sformatf("entry after RESUME %h, expected the old entry %h", host.entry_line(0),
                          old_entry));
    tests.run_job(0, 0, 0, 2, 3);
    tests.run_job(1, 0, 0, 2, 2, 1);
    tests.close();
  endtask

  // table entry in memory against the model, field by field
  task automatic expect_model_entry(input string what, input int ctx);
    bit [511:0] seen = host.entry_line(ctx);
    bit [511:0] expected;
    for (int w = 0; w < 16; w++)
      expected[32*w+:32] = mel_model_mem_read32(entry_addr(ctx) + 4 * w);
    $display("table_write_resume: %s: state %0d fault code %h host tag %0d commits %0d select %h",
             what, seen[193:192], seen[223:216], seen[255:224], seen[287:256], seen[159:128]);
    if (seen != expected)
      host.fail($sformatf("%s: ctx %0d table entry\n  seen     %h\n  expected %h", what, ctx,
                          seen, expected));
  endtask

  // failed table write of a commit, then RESUME with no INVALIDATE between
  task automatic test_table_write_resume();
    job_t job;
    bit [511:0] kept;
    bit [511:0] expected;
    longint unsigned errors_before;
    tests.bring_up(2);
    host.profile_commit(0, host.param0(1'b0, FmapElu1, GateVector, 1'b1), Eps);
    host.ctx_create(0, 2, 1'b0, 0, '0);
    host.ctx_create(1, 2, 1'b0, 1, '0);

    // a state read error and RESUME leave a fault code in the entry, and a one-head job
    // leaves the selects mixed
    host.inject_read_error(host.contexts[0].area_a + HeadBytes + 3 * 64, 64, RespSlvErr);
    tests.run_job(0, 0, 0, 2, 2);
    tests.run_job(1, 0, 0, 2, 2, 1);
    host.wait_done();
    host.clear_injected();
    host.post_cmd(CmdResume, 0, 0);
    host.wait_done();
    tests.run_job(0, 0, 0, 1, 2);
    host.wait_done();
    kept = host.entry_line(0);
    expect_model_entry("before the failed commit", 0);

    // SLVERR on the table write of a commit, with the other context running
    errors_before = tb_top.mem.write_errors_sent;
    host.inject_write_error(entry_addr(0), 64, RespSlvErr);
    tests.run_job(1, 0, 0, 2, 2, 1);
    tests.run_job(0, 0, 0, 2, 3);
    tests.run_job(1, 0, 0, 2, 1, 1);
    host.wait_done();
    host.clear_injected();
    if (tb_top.mem.write_errors_sent == errors_before)
      host.fail("the table write of the commit met no injected error");
    if (host.entry_line(0) != kept) host.fail("the failed table write changed the entry");
    expect_model_entry("after the failed commit", 0);

    // the fault bit holds until RESUME, which writes the cached entry as it was
    tests.run_job(0, 0, 0, 2, 1);
    host.wait_done();
    host.post_cmd(CmdResume, 0, 0);
    host.wait_done();
    expect_model_entry("after RESUME", 0);
    for (int w = 0; w < 16; w++)
      expected[32*w+:32] = mel_model_mem_read32(entry_addr(0) + 4 * w);
    if (expected != kept)
      host.fail($sformatf("the model's entry after RESUME %h is not the entry %h", expected, kept
                ));

    tests.run_job(0, 0, 0, 2, 2);
    tests.run_job(1, 0, 0, 2, 1, 1);
    host.wait_done();
    expect_model_entry("after a job behind RESUME", 0);

    // INVALIDATE rereads the entry, and the cleared fault bit lets the next job run
    host.post_cmd(CmdInvalidate, 0, 0);
    tests.run_job(0, 0, 0, 2, 2);
    host.wait_done();
    expect_model_entry("after INVALIDATE and a job", 0);
    tests.close();
  endtask

  // writes of one table entry at the port, and how many were answered with an error
  bit entry_watch_on = 1'b0;
  longint unsigned entry_watched = 0;
  int unsigned entry_writes = 0;
  int unsigned entry_write_errors = 0;
  bit entry_aw[16][$];

  always @(posedge tb_top.clk or negedge tb_top.rst_n) begin
    if (!tb_top.rst_n) begin
      for (int id = 0; id < 16; id++) entry_aw[id].delete();
    end else begin
      if (tb_top.m_axi_awvalid && tb_top.m_axi_awready) begin
        automatic bit hit = entry_watch_on && tb_top.m_axi_awaddr <= entry_watched &&
            entry_watched < tb_top.m_axi_awaddr + 64 * (tb_top.m_axi_awlen + 1);
        entry_aw[tb_top.m_axi_awid].push_back(hit);
        if (hit) entry_writes++;
      end
      if (tb_top.m_axi_bvalid && tb_top.m_axi_bready && entry_aw[tb_top.m_axi_bid].size() != 0)
        if (entry_aw[tb_top.m_axi_bid].pop_front() && tb_top.m_axi_bresp != 2'b00)
          entry_write_errors++;
    end
  end

  function automatic void count_entry_writes(input int ctx);
    entry_watched = entry_addr(ctx);
    entry_writes = 0;
    entry_write_errors = 0;
    entry_watch_on = 1'b1;
  endfunction

  function automatic bit [511:0] model_line(input int ctx);
    bit [511:0] line;
    for (int w = 0; w < 16; w++) line[32*w+:32] = mel_model_mem_read32(entry_addr(ctx) + 4 * w);
    return line;
  endfunction

  // entry in memory and the selected state of each head in use, against the model
  task automatic expect_model_ctx(input string what, input int ctx);
    bit [511:0] seen = host.entry_line(ctx);
    bit [511:0] expected = model_line(ctx);
    int unsigned dim = expected[208] ? 128 : 64;
    $display("table_write_landed: %s: state %0d host tag %0d commits %0d select %h", what,
             seen[193:192], seen[255:224], seen[287:256], seen[159:128]);
    if (seen != expected)
      host.fail($sformatf("%s: ctx %0d table entry\n  seen     %h\n  expected %h", what, ctx,
                          seen, expected));
    for (int h = 0; h < expected[205:200] && h < 32; h++) begin
      longint unsigned area = expected[128+h] ? expected[127:64] : expected[63:0];
      if (expected[160+h]) continue;
      host.compare($sformatf("%s head %0d state", what, h), area + h * HeadBytes, dim * dim * 4);
      host.compare($sformatf("%s head %0d z", what, h), area + NormOffset + h * 512, dim * 4);
    end
  endtask

  // A commit write lands in memory but is answered SLVERR, and a later write of the entry
  // would fail without landing. INVALIDATE with ALL (none under +cached) and RESUME follow,
  // and the host resubmits the job only when the tag in memory does not cover it.
  task automatic test_table_write_landed();
    bit invalidate = !$test$plusargs("cached");
    job_t job;
    job_t failed;
    bit [511:0] kept;
    bit [511:0] landed;
    bit [511:0] resumed;
    bit [511:0] entry;
    int unsigned failed_tag;
    int unsigned last_tag;
    tests.bring_up(2);
    host.profile_commit(0, host.param0(1'b0, FmapElu1, GateVector, 1'b1), Eps);
    host.ctx_create(0, 2, 1'b0, 0, '0);
    host.ctx_create(1, 2, 1'b0, 1, '0);

    // mixed selects, so that the flip of either head shows
    tests.run_job(0, 0, 0, 1, 2);
    tests.run_job(1, 0, 0, 2, 2, 1);
    host.wait_done();
    expect_model_ctx("before the failed commit", 0);
    kept = model_line(0);

    // the failed commit, with the other context running
    host.inject_write_error(entry_addr(0), 64, RespSlvErr, 1'b1, 1);
    host.inject_write_error(entry_addr(0), 64, RespSlvErr);
    count_entry_writes(0);
    tests.run_job(1, 0, 0, 2, 2, 1);
    failed = host.make_job(0, 0, 0, 2, 3);
    host.submit(failed, 0);
    failed_tag = failed.tag;
    tests.run_job(1, 0, 0, 2, 1, 1);
    host.wait_done();
    host.clear_injected();
    expect_code(failed_tag, CodeTableWrite);
    landed = host.entry_line(0);
    $display("table_write_landed: %0d writes of the entry, %0d answered with an error",
             entry_writes, entry_write_errors);
    if (entry_writes != 1 || entry_write_errors != 1)
      host.fail($sformatf("%0d writes of the entry, expected the failed commit alone",
                          entry_writes));
    if (landed[255:224] != failed_tag || landed[159:128] != (kept[159:128] ^ 32'h3))
      host.fail("the failed commit did not land in memory");
    expect_model_ctx("after the landed commit", 0);
    landed = model_line(0);

    // the fault bit holds, also over a line reread from the landed ACTIVE entry
    if (invalidate) begin
      host.post_cmd(CmdInvalidate, 0, 0, 0, 0, 0, 1);
      host.wait_done();
    end
    job = host.make_job(0, 0, 0, 2, 1);
    host.submit(job, 0);
    host.wait_done();
    expect_code(job.tag, CodeCtxFaulted);
    if (host.entry_line(0) != landed) host.fail("a refused job changed the entry");

    // RESUME writes the entry the engine holds, which INVALIDATE took from memory
    host.post_cmd(CmdResume, 0, 0);
    host.wait_done();
    expect_code(host.last_tag(), 8'h00);
    resumed = host.entry_line(0);
    entry = invalidate ? landed : kept;
    if (resumed != entry)
      host.fail($sformatf("entry after RESUME %h, expected the %s entry %h", resumed,
                          invalidate ? "landed" : "cached", entry));
    expect_model_ctx("after RESUME", 0);

    // the host resubmits the job unless the tag in memory covers it
    last_tag = failed_tag;
    if (resumed[255:224] != failed_tag) begin
      host.submit(failed, 0);
      host.wait_done();
      last_tag = failed.tag;
    end
    $display("table_write_landed: tag %0d in memory after RESUME, failed job %0d %s",
             resumed[255:224], failed_tag,
             last_tag == failed_tag ? "taken as done" : $sformatf("resubmitted as %0d", last_tag));
    entry = host.entry_line(0);
    if (entry[255:224] != last_tag || entry[287:256] != kept[287:256] + 1)
      host.fail($sformatf("ctx 0 holds tag %0d and %0d commits, expected tag %0d and %0d commits",
                          entry[255:224], entry[287:256], last_tag, kept[287:256] + 1));
    expect_model_ctx("with the job applied once", 0);

    // the next jobs compute from that state
    tests.run_job(0, 0, 0, 2, 2);
    tests.run_job(1, 0, 0, 2, 1, 1);
    host.wait_done();
    expect_model_ctx("after a later job", 0);
    tests.close();
  endtask

  // state and entry reads of two contexts after an engine reset
  bit watch_on = 1'b0;
  int watch_ctx[2];
  bit [511:0] watch_entry[2];
  int unsigned entry_reads[2];
  int unsigned state_reads[2];
  int unsigned early_reads[2];
  int unsigned stray_reads[2];

  // a beat counts as stray when its head is FRESH, past the head count or selects the other area
  function automatic void watch_read(input longint unsigned addr, input int unsigned beats);
    for (int w = 0; w < 2; w++) begin
      longint unsigned entry = entry_addr(watch_ctx[w]);
      bit [511:0] line = watch_entry[w];
      if (addr <= entry && entry < addr + 64 * beats) entry_reads[w]++;
      for (int b = 0; b < 2; b++) begin
        longint unsigned area = b ? line[127:64] : line[63:0];
        for (int unsigned beat = 0; beat < beats; beat++) begin
          longint unsigned offset = addr + 64 * beat - area;
          int head;
          if (addr + 64 * beat < area || offset >= AreaBytes) continue;
          head = offset < NormOffset ? int'(offset / HeadBytes) : int'((offset - NormOffset) / 512);
          state_reads[w]++;
          if (entry_reads[w] == 0) early_reads[w]++;
          if (head >= line[205:200] || line[160+head] || line[128+head] != b) stray_reads[w]++;
        end
      end
    end
  endfunction

  always @(posedge tb_top.clk)
    if (watch_on && tb_top.m_axi_arvalid && tb_top.m_axi_arready)
      watch_read(tb_top.m_axi_araddr, tb_top.m_axi_arlen + 1);

  task automatic expect_code(input int unsigned tag, input bit [7:0] code);
    if (!host.record_code.exists(tag)) host.fail($sformatf("tag %0d has no record", tag));
    else if (host.record_code[tag] != code)
      host.fail($sformatf("tag %0d completed with code %h, expected %h", tag, host.record_code[tag],
                          code));
  endtask

  task automatic expect_fields(input string what, input int ctx, input bit [1:0] state,
                               input bit [7:0] code, input bit [31:0] select,
                               input bit [31:0] fresh);
    bit [511:0] entry = host.entry_line(ctx);
    $display("fault_engine_reset: %s: ctx %0d state %0d fault code %h select %h fresh %h tag %0d commits %0d",
             what, ctx, entry[193:192], entry[223:216], entry[159:128], entry[191:160],
             entry[255:224], entry[287:256]);
    if (entry[193:192] != state || entry[223:216] != code || entry[159:128] != select ||
        entry[191:160] != fresh)
      host.fail($sformatf(
                "%s: ctx %0d entry has state %0d code %h select %h fresh %h, expected %0d %h %h %h",
                what,
                ctx,
                entry[193:192],
                entry[223:216],
                entry[159:128],
                entry[191:160],
                state,
                code,
                select,
                fresh
                ));
  endtask

  // fault bits of a table write error and a state write error, then a joint reset in mid-traffic
  task automatic test_fault_engine_reset();
    job_t job;
    job_t resubmit[$];
    bit [31:0] param = host.param0(1'b0, FmapElu1, GateVector, 1'b1);
    bit [511:0] kept[3];
    bit [511:0] held[3];
    bit [511:0] entry;
    int unsigned failed[2];
    int unsigned refused[2];
    int unsigned after[3];
    longint unsigned target;
    int unsigned seen;
    tests.bring_up(2);
    tb_top.mem.set_latency(40, 30);
    host.profile_commit(0, param, Eps);
    for (int c = 0; c < 5; c++) host.ctx_create(c, 2, 1'b0, c < 3 ? 0 : 1, '0);

    // mixed selects on ctx 0, two commits on ctx 2, traffic on ctx 3 and 4
    tests.run_job(0, 0, 0, 1, 2);
    for (int j = 0; j < 2; j++) tests.run_job(2, 0, 0, 2, 2);
    for (int c = 3; c < 5; c++) tests.run_job(c, 0, 0, 2, 3, 1);
    host.wait_done();
    for (int c = 0; c < 3; c++) kept[c] = host.entry_line(c);
    if (kept[0][193:192] != 2'd1 || kept[0][159:128] != 32'h1)
      host.fail($sformatf("ctx 0 starts with state %0d select %h, not ACTIVE with mixed selects",
                          kept[0][193:192], kept[0][159:128]));

    // SLVERR on the commit of ctx 0 and on one state line of ctx 1
    target = kept[1][129] ? kept[1][63:0] : kept[1][127:64];
    host.inject_write_error(entry_addr(0), 64, RespSlvErr);
    host.inject_write_error(target + HeadBytes + 4096, 64, RespSlvErr);
    for (int c = 0; c < 2; c++) begin
      job = host.make_job(c, 0, 0, 2, 3);
      host.submit(job, 0);
      failed[c] = job.tag;
    end
    for (int c = 3; c < 5; c++) tests.run_job(c, 0, 0, 2, 2, 1);
    host.wait_done();
    host.clear_injected();
    expect_code(failed[0], CodeTableWrite);
    expect_code(failed[1], CodeStateWrite);
    if (host.entry_line(0) != kept[0]) host.fail("the failed table write changed the entry of ctx 0");
    expect_fields("after the failed commit", 0, 2'd1, kept[0][223:216], kept[0][159:128], '0);
    expect_fields("after the failed state write", 1, 2'd3, CodeStateWrite, kept[1][159:128], '0);

    // the fault bit refuses ctx 0 although its entry reads ACTIVE
    for (int c = 0; c < 2; c++) begin
      job = host.make_job(c, 0, 0, 2, 2);
      host.submit(job, 0);
      refused[c] = job.tag;
    end
    for (int c = 3; c < 5; c++) tests.run_job(c, 0, 0, 2, 2, 1);
    host.wait_done();
    foreach (refused[c]) expect_code(refused[c], CodeCtxFaulted);
    for (int c = 0; c < 3; c++) held[c] = host.entry_line(c);

    // joint reset once two jobs of ctx 3 and 4 have completed and the others are in flight
    seen = host.records_seen;
    for (int j = 0; j < 4; j++) for (int c = 3; c < 5; c++) tests.run_job(c, 0, 0, 2, 2 + 2 * j, c - 3);
    while (host.records_seen < seen + 2) @(posedge tb_top.clk);
    repeat (100 + $urandom_range(400)) @(posedge tb_top.clk);
    host.stop_polling();
    $display("fault_engine_reset: reset with %0d jobs outstanding and %0d AXI bursts open",
             host.outstanding.size(), tb_top.mem.outstanding());
    if (host.outstanding.size() == 0 || tb_top.mem.outstanding() == 0)
      host.fail("the engine reset met no traffic");
    tests.first_cycle_access();
    host.compare_state = 1'b1;
    host.recover(resubmit);
    for (int s = 0; s < 8; s++) begin
      host.prof_version[s] = 0;
      host.prof_current[s] = 0;
      host.prof_pending[s] = 0;
      host.prof_superseded[s] = 0;
    end
    host.init();
    for (int n = 0; n < 2; n++) host.ring_setup(n, 6, 8'(n + 1));
    host.profile_commit(0, param, Eps);
    for (int c = 0; c < 3; c++)
      if (host.entry_line(c) != held[c])
        host.fail($sformatf("the reset changed the entry of ctx %0d", c));

    // nothing is cached after the reset, so the host may move head 1 of ctx 2 and clear head 0
    entry = host.entry_line(2);
    host.put32(entry_addr(2) + 16, entry[159:128] ^ 32'h2);
    host.put32(entry_addr(2) + 20, entry[191:160] | 32'h1);
    watch_ctx = '{0, 2};
    watch_entry[0] = host.entry_line(0);
    watch_entry[1] = host.entry_line(2);
    for (int w = 0; w < 2; w++) begin
      entry_reads[w] = 0;
      state_reads[w] = 0;
      early_reads[w] = 0;
      stray_reads[w] = 0;
    end
    watch_on = 1'b1;

    // the contexts run again beside the resubmitted traffic
    host.start_polling();
    $display("fault_engine_reset: %0d jobs resubmitted", resubmit.size());
    foreach (resubmit[i]) host.submit(resubmit[i], resubmit[i].ring);
    for (int c = 0; c < 3; c++) begin
      job = host.make_job(c, 0, 0, 2, 3);
      host.submit(job, 0);
      after[c] = job.tag;
    end
    host.wait_done();
    watch_on = 1'b0;
    expect_code(after[0], 8'h00);
    expect_code(after[1], CodeCtxFaulted);
    expect_code(after[2], 8'h00);
    expect_fields("after the reset and a job", 0, 2'd1, kept[0][223:216], kept[0][159:128] ^ 32'h3,
                  '0);
    entry = host.entry_line(0);
    if (entry[255:224] != after[0] || entry[287:256] != kept[0][287:256] + 1)
      host.fail($sformatf("ctx 0 holds tag %0d and %0d commits, expected tag %0d and %0d commits",
                          entry[255:224], entry[287:256], after[0], kept[0][287:256] + 1));
    expect_fields("after the reset and a job", 2, 2'd1, kept[2][223:216], kept[2][159:128] ^ 32'h1,
                  '0);
    for (int w = 0; w < 2; w++) begin
      $display("fault_engine_reset: ctx %0d: %0d entry reads, %0d state beats read, %0d before the entry, %0d from unselected or FRESH heads",
               watch_ctx[w], entry_reads[w], state_reads[w], early_reads[w], stray_reads[w]);
      if (entry_reads[w] == 0 || state_reads[w] == 0 || early_reads[w] != 0 || stray_reads[w] != 0)
        host.fail($sformatf("ctx %0d did not run from its entry in memory after the reset",
                            watch_ctx[w]));
    end

    // ctx 1 keeps FAULTED from its entry until RESUME, which keeps the code
    host.post_cmd(CmdResume, 1, 0);
    host.wait_done();
    expect_fields("after RESUME", 1, 2'd1, CodeStateWrite, kept[1][159:128], '0);
    for (int c = 0; c < 3; c++) tests.run_job(c, 0, 0, 2, 2);
    for (int c = 3; c < 5; c++) tests.run_job(c, 0, 0, 2, 2, 1);
    tests.close();
  endtask

  // d = 64 prefill load
  task automatic test_prefill_d64();
    job_t batch[$];
    longint unsigned cycles;
    bit [31:0] perf_cycles;
    bit [31:0] busy;
    if (tests.is128()) host.fail("prefill_d64 needs +dim=64");
    tests.bring_up(1, 5);
    tb_top.mem.set_latency(tests_target.latency, tests_target.latency / 3);
    host.profile_commit(0, host.param0(1'b0, FmapElu1, GateVector, 1'b1), Eps);
    tests_target.build_load(0, tests_target.contexts, 0, batch);
    tests_target.start_counters();
    tests_target.run_load(batch, 0, cycles);
    host.wait_done();
    host.reg_read(RegPerfCycles, perf_cycles);
    host.reg_read(RegPerfArrayBusy, busy);
    $display("prefill d = 64: %0d jobs of %0d heads and %0d tokens in %0d cycles, array busy %0d of %0d",
             tests_target.contexts, tests_target.heads, tests_target.tokens, cycles, busy,
             perf_cycles);
    $display("TARGET prefill_d64_array_busy %0.2f - INFO", 100.0 * busy / perf_cycles);
    tests.close();
  endtask

  // NumPy check inputs
  function automatic bit [15:0] bf16_of(input real x);
    bit [63:0] bits = $realtobits(x);
    int exponent = int'(bits[62:52]) - 1023 + 127;
    longint unsigned keep = bits[51:45];
    longint unsigned rest = bits[44:0];
    longint unsigned half = 64'h1 << 44;
    if (exponent <= 0) return {bits[63], 15'd0};
    if (rest > half || (rest == half && keep[0])) keep++;
    if (keep == 128) begin
      keep = 0;
      exponent++;
    end
    return {bits[63], 8'(exponent), 7'(keep)};
  endfunction

  function automatic real real_of(input bit [15:0] value);
    real magnitude = (1.0 + value[6:0] / 128.0) * (2.0 ** real'(int'(value[14:7]) - 127));
    if (value[14:7] == 0) magnitude = 0.0;
    return value[15] ? -magnitude : magnitude;
  endfunction

  function automatic real uniform(input real lo, input real hi);
    return lo + (hi - lo) * ($urandom() / 4294967296.0);
  endfunction

  function automatic bit [15:0] decay_input();
    bit [15:0] g;
    real a;
    do begin
      g = bf16_of($ln(uniform(0.9, 1.0)));
      a = $exp(real_of(g));
    end while (a < 0.9 || a >= 1.0);
    return g;
  endfunction

  task automatic fill_row(input longint unsigned addr, input int unsigned bytes, input real lo,
                          input real hi, input bit decay = 1'b0);
    for (int offset = 0; offset < bytes; offset += 64) begin
      bit [511:0] line;
      for (int e = 0; e < 32; e++) line[16*e+:16] = decay ? decay_input() : bf16_of(uniform(lo, hi));
      host.put_line(addr + offset, line);
    end
  endtask

  task automatic test_long_2048();
    int tokens = 2048;
    tests.bring_up(1);
    host.profile_commit(0, host.param0(1'b0, FmapElu1, GateVector, 1'b1), EpsLarge);
    host.profile_commit(1, host.param0(1'b0, FmapElu1, GateScalar, 1'b0), EpsLarge);
    host.profile_commit(2, host.param0(1'b1, FmapElu1, GateVector, 1'b1, 1'b1), EpsLarge);
    for (int c = 0; c < 3; c++) begin
      int unsigned dim = c == 2 ? 128 : 64;
      job_t job;
      host.ctx_create(c, 1, c == 2, 0);
      job = host.make_job(c, c, 0, 1, tokens);
      fill_row(host.job_addr(job, TensorQ), tokens * 2 * dim, -2.0, 2.0);
      fill_row(host.job_addr(job, TensorK), tokens * 2 * dim, -2.0, 2.0);
      fill_row(host.job_addr(job, TensorV), tokens * 2 * dim, -1.0, 1.0);
      fill_row(host.job_addr(job, TensorG), c == 1 ? 2 * tokens : tokens * 2 * dim, 0.0, 0.0, 1'b1);
      host.submit(job, 0);
    end
    tests.close();
  endtask

  initial if (selected("commit_held_queued")) test_commit_held_queued();
  initial if (selected("reset_race_fill")) test_reset_race_fill();
  initial if (selected("slverr_last_state_write")) test_slverr_last_state_write();
  initial if (selected("decay_edges")) test_decay_edges();
  initial if (selected("small_denominator")) test_small_denominator();
  initial if (selected("interleave")) test_interleave();
  initial if (selected("reset_recovery")) test_reset_recovery();
  initial if (selected("fault_write_error")) test_fault_write_error();
  initial if (selected("table_write_resume")) test_table_write_resume();
  initial if (selected("fault_engine_reset")) test_fault_engine_reset();
  initial if (selected("table_write_landed")) test_table_write_landed();
  initial if (selected("prefill_d64")) test_prefill_d64();
  initial if (selected("long_2048")) test_long_2048();

endmodule

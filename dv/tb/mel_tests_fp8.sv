module mel_tests_fp8;

  /* verilator lint_off WIDTHEXPAND */  // testbench arithmetic mixes 32- and 64-bit counters
  /* verilator lint_off WIDTHTRUNC */  // byte and field slices of 64-bit addresses are intended
  /* verilator lint_off BLKSEQ */  // behavioural bookkeeping is blocking, outputs use nonblocking
  /* verilator lint_off PROCASSINIT */  // testbench variables start from declared values
  /* verilator lint_off UNUSEDSIGNAL */  // monitors take whole channels and use part of them
  import mel_tb_pkg::*;
  import mel_model_dpi::*;

  localparam bit [31:0] Eps = 32'h3586_37BD;
  localparam bit [31:0] EpsLarge = 32'h3A83_126F;
  localparam int FmapIdentity = 0;
  localparam int FmapRelu = 1;
  localparam int FmapElu1 = 2;
  localparam int FmapQuad = 3;
  localparam int GateNone = 0;
  localparam int GateScalar = 1;
  localparam int GateVector = 2;
  localparam bit [1:0] RespSlvErr = 2'b10;
  localparam bit [15:0] RegCtrl = 16'h008;
  localparam bit [15:0] RegStatus = 16'h00C;
  localparam bit [15:0] RegSqBase = 16'h100;
  localparam bit [15:0] RegCqBase = 16'h200;
  localparam bit [15:0] SqTail = 16'h0C;
  localparam bit [15:0] SqCtrl = 16'h18;
  localparam bit [15:0] SqStatus = 16'h1C;
  localparam bit [15:0] CqTail = 16'h0C;
  localparam bit [15:0] RegProfStatus = 16'h440;
  localparam bit [15:0] RegPerfCycles = 16'h020;
  localparam bit [15:0] RegPerfArrayBusy = 16'h024;
  localparam bit [31:0] ScaleOne = 32'h3F80_0000;
  localparam bit [31:0] ScaleFloor = 32'h0080_0000;

  // E4M3 patterns and scales at the edges of the formats
  localparam bit [7:0] EdgeBytes[12] = '{
      8'h00, 8'h80, 8'h01, 8'h81, 8'h07, 8'h08, 8'h7E, 8'hFE, 8'h7F, 8'hFF, 8'h38, 8'hB8
  };
  localparam bit [31:0] EdgeScales[12] = '{
      32'h0000_0000,
      32'h8000_0000,
      32'h0000_0001,
      32'h807F_FFFF,
      32'hBF80_0000,
      32'hC000_0000,
      32'h7F80_0000,
      32'hFF80_0000,
      32'h7FC0_0000,
      32'h7F80_0001,
      32'h0080_0000,
      32'h3F80_0000
  };

  string name = "";
  string chosen = "";
  int unsigned rounds = 2;

  initial begin
    void'($value$plusargs("case=%s", chosen));
    void'($value$plusargs("rounds=%d", rounds));
    name = {"fp8_", chosen};
  end

  function automatic bit selected(input string which);
    return tests.selected("fp8") && chosen == which;
  endfunction

  function automatic bit is128();
    return tests.is128();
  endfunction

  task automatic close();
    host.wait_done();
    host.stop_polling();
    host.finish(name);
  endtask

  task automatic commit(input int slot, input bit dim128, input int fmap, input int gating,
                        input bit normalize, input bit fp8_in, input bit fp8_out,
                        input bit round_tz = 1'b0, input bit [31:0] eps = Eps);
    host.profile_commit(slot, host.param0(dim128, fmap, gating, normalize, round_tz, fp8_in,
                                          fp8_out), eps);
  endtask

  task automatic submit_fp8(input int ctx, input int slot, input int heads, input int tokens,
                            input bit fp8_in, input bit fp8_out, input int ring,
                            output int unsigned tag);
    job_t job = host.make_fp8_job(ctx, slot, 0, heads, tokens, fp8_in, fp8_out);
    host.submit(job, ring);
    tag = job.tag;
  endtask

  task automatic submit_bf16(input int ctx, input int slot, input int heads, input int tokens,
                             input int ring, output int unsigned tag);
    job_t job = host.make_job(ctx, slot, 0, heads, tokens);
    host.submit(job, ring);
    tag = job.tag;
  endtask

  task automatic expect_code(input int unsigned tag, input bit [7:0] code, input string what);
    if (!host.record_code.exists(tag)) host.fail($sformatf("%s: tag %0d has no record", what, tag));
    else if (host.record_code[tag] != code)
      host.fail($sformatf("%s: tag %0d completed with %h, expected %h", what, tag,
                          host.record_code[tag], code));
  endtask

  task automatic expect_version(input int unsigned tag, input int unsigned version,
                                input string what);
    if (!host.record_version.exists(tag))
      host.fail($sformatf("%s: tag %0d has no record", what, tag));
    else if (host.record_version[tag] != version)
      host.fail($sformatf("%s: tag %0d ran on version %0d, expected %0d", what, tag,
                          host.record_version[tag], version));
  endtask

  task automatic expect_wrap();
    if (host.pairs_wrapped == 0) host.fail("no pair had its extension slot after the wrap");
  endtask

  // records written to a held ring, read at CQ_TAIL without releasing them
  task automatic wait_records(input int ring, input int unsigned count, input string what,
                              input longint unsigned limit = 400_000);
    bit [31:0] tail;
    longint unsigned start = tb_top.cycle;
    do begin
      repeat (20) @(posedge tb_top.clk);
      host.reg_read(RegCqBase + 16'(32 * ring) + CqTail, tail);
    end while (tail[11:0] != count % (1 << host.cq_log2[ring]) && tb_top.cycle - start < limit);
    if (tail[11:0] != count % (1 << host.cq_log2[ring]))
      host.fail($sformatf("%s: ring %0d has CQ_TAIL %0d, expected %0d", what, ring, tail[11:0],
                          count % (1 << host.cq_log2[ring])));
  endtask

  task automatic release_ring(input int ring);
    host.ring_held[ring] = 1'b0;
  endtask

  // Ring 0 keeps one free completion slot: its completion ring has 4 entries, and two records
  // of context 1 stay unread. The ring's next descriptor takes the last credit. Slot 0 holds
  // E4M3 inputs and output, slot 1 BF16, both at d = 64.
  task automatic last_credit_setup(input int background_rings);
    int unsigned tag;
    tb_top.apply_reset();
    host.init();
    host.ring_setup(0, 3, 8'd1, 2);
    for (int n = 1; n <= background_rings; n++) host.ring_setup(n, 6, 8'(n + 1));
    host.start_polling();
    commit(0, 1'b0, FmapElu1, GateScalar, 1'b1, 1'b1, 1'b1);
    commit(1, 1'b0, FmapElu1, GateScalar, 1'b1, 1'b0, 1'b0);
    host.ctx_create(0, 2, 1'b0, 0, '0);
    host.ctx_create(1, 2, 1'b0, 0, '0);
    host.ring_held[0] = 1'b1;
    for (int j = 0; j < 2; j++) submit_bf16(1, 1, 2, 2, 0, tag);
    wait_records(0, 2, "two records left unread");
  endtask

  // E4M3 decode and prefill jobs in each mix of the two settings, with pairs across the wrap
  task automatic test_jobs();
    int unsigned tag;
    int unsigned heads = tests.heads;
    int unsigned tokens = tests.tokens;
    tests.bring_up(2, 3);
    commit(0, is128(), FmapElu1, GateScalar, 1'b1, 1'b1, 1'b0);
    commit(1, is128(), FmapElu1, GateVector, 1'b1, 1'b0, 1'b1, 1'b1);
    commit(2, is128(), FmapQuad, GateVector, 1'b1, 1'b1, 1'b1);
    commit(3, is128(), FmapElu1, GateScalar, 1'b1, 1'b0, 1'b0);
    for (int c = 0; c < 3; c++) host.ctx_create(c, heads, is128(), c % 2, c == 1 ? '1 : '0);
    host.ctx_create(3, 2, is128(), 0, '0);
    for (int j = 0; j < tests.jobs; j++) begin
      for (int c = 0; c < 3; c++) submit_fp8(c, c, heads, tokens, c != 1, c != 0, c % 2, tag);
      submit_bf16(3, 3, 2, 1, 0, tag);
    end
    close_with_wrap();
  endtask

  task automatic close_with_wrap();
    host.wait_done();
    expect_wrap();
    close();
  endtask

  // [T][H][d] tensors in E4M3 beside BF16 g and output, which keep the descriptor's strides
  task automatic test_dense();
    int unsigned heads = 4;
    int unsigned tokens = 6;
    tests.bring_up(1, 4);
    commit(0, is128(), FmapElu1, GateVector, 1'b1, 1'b1, 1'b0);
    commit(1, is128(), FmapElu1, GateScalar, 1'b1, 1'b1, 1'b0);
    commit(2, is128(), FmapElu1, GateVector, 1'b0, 1'b1, 1'b1);
    for (int c = 0; c < 3; c++) host.ctx_create(c, heads, is128(), 0, '0);
    for (int j = 0; j < 2; j++)
      for (int c = 0; c < 3; c++) begin
        job_t job = host.make_fp8_job(c, c, 0, heads, tokens, 1'b1, c == 2, j == 0);
        host.submit(job, 0);
      end
    close();
  endtask

  // Edge patterns and scales, placed so that each meets every row position. Each context runs
  // one short job, since the NaNs and infinities stay in its state.
  task automatic put_edge_rows(input job_t job, input int heads, input int tokens,
                               input int shift);
    int unsigned dim = is128() ? 128 : 64;
    for (int tensor = 0; tensor < 3; tensor++) begin
      longint unsigned base = host.job_addr(job, 4 + 2 * tensor);
      longint unsigned scales = host.ext_addr(job, 4 + 2 * tensor);
      for (int h = 0; h < heads; h++)
        for (int t = 0; t < tokens; t++) begin
          int row = h * tokens + t + shift + tensor;
          longint unsigned addr = base + h * job.ext[12] + t * job.ext[13];
          for (int offset = 0; offset < dim; offset += 64) begin
            bit [511:0] line = tb_top.mem.read_line(addr + offset);
            for (int e = 0; e < 64; e += 2) line[8*e+:8] = EdgeBytes[(e/2+row)%12];
            host.put_line(addr + offset, line);
          end
          if (row % 2 == 0) host.put32(scales + 4 * (h * tokens + t), EdgeScales[(row/2)%12]);
        end
    end
  endtask

  task automatic test_input_edges();
    int unsigned heads = 2;
    int unsigned tokens = 6;
    tests.bring_up(1, 4);
    commit(0, is128(), FmapIdentity, GateNone, 1'b0, 1'b1, 1'b1);
    commit(1, is128(), FmapElu1, GateScalar, 1'b1, 1'b1, 1'b0);
    commit(2, is128(), FmapRelu, GateVector, 1'b1, 1'b1, 1'b1, 1'b1);
    commit(3, is128(), FmapQuad, GateVector, 1'b1, 1'b1, 1'b1);
    for (int c = 0; c < 8; c++) begin
      job_t job;
      host.ctx_create(c, heads, is128(), 0, c % 2 == 0 ? '1 : '0);
      job = host.make_fp8_job(c, c % 4, 0, heads, tokens, 1'b1, c % 4 != 1);
      put_edge_rows(job, heads, tokens, c);
      host.submit(job, 0);
    end
    close();
  endtask

  // Output rows of all zeros, with one NaN, with one infinity and with a row exponent below
  // -126, each a one-token job of one head on a fresh context. The identity map, no gating and
  // no normalizer make o_j = q_0 k_0 v_j for a k row that holds only element 0.
  function automatic bit [7:0] positive_e4m3(input int unsigned exp_field);
    return {1'b0, 4'(exp_field), 3'($urandom_range(7))};
  endfunction

  task automatic put_row(input longint unsigned addr, input int kind, input int column);
    int unsigned dim = is128() ? 128 : 64;
    for (int offset = 0; offset < dim; offset += 64) begin
      bit [511:0] line;
      for (int e = 0; e < 64; e++) begin
        int i = offset + e;
        case (kind)
          0: line[8*e+:8] = 8'h00;
          1: line[8*e+:8] = i == 0 ? 8'h38 : 8'h00;
          2: line[8*e+:8] = positive_e4m3(7);
          3: line[8*e+:8] = i == column ? 8'h7F : positive_e4m3(7);
          default: line[8*e+:8] = i == column ? 8'h7E : positive_e4m3(1);
        endcase
      end
      host.put_line(addr + offset, line);
    end
  endtask

  task automatic test_output_rows();
    job_t jobs[4][2];
    int unsigned dim = is128() ? 128 : 64;
    int column = 5;
    tests.bring_up(1, 4);
    commit(0, is128(), FmapIdentity, GateNone, 1'b0, 1'b1, 1'b1);
    commit(1, is128(), FmapIdentity, GateNone, 1'b0, 1'b1, 1'b1, 1'b1);
    for (int kind = 0; kind < 4; kind++)
      for (int slot = 0; slot < 2; slot++) begin
        int ctx = 2 * kind + slot;
        job_t job;
        host.ctx_create(ctx, 1, is128(), 0);
        job = host.make_fp8_job(ctx, slot, 0, 1, 1, 1'b1, 1'b1);
        case (kind)
          0: put_row(host.job_addr(job, 4), 0, column);
          1: put_row(host.job_addr(job, 8), 3, column);
          2: begin
            host.put32(host.ext_addr(job, 8), 32'h7B80_0000);
            put_row(host.job_addr(job, 8), 4, column);
          end
          default: begin
            host.put32(host.ext_addr(job, 6), 32'h2000_0000);
            host.put32(host.ext_addr(job, 8), 32'h2000_0000);
            host.put32(host.ext_addr(job, 4), ScaleOne);
            put_row(host.job_addr(job, 4), 2, column);
            put_row(host.job_addr(job, 6), 1, column);
            put_row(host.job_addr(job, 8), 2, column);
          end
        endcase
        if (kind == 1 || kind == 2) begin
          host.put32(host.ext_addr(job, 6), 32'h3D80_0000);
          put_row(host.job_addr(job, 6), 2, column);
          put_row(host.job_addr(job, 4), 2, column);
        end
        host.submit(job, 0);
        jobs[kind][slot] = job;
      end
    host.wait_done();

    // the rows the model expects are the ones this test aims at
    for (int slot = 0; slot < 2; slot++) begin
      int nonfinite[4];
      int zero_bytes[4];
      bit [31:0] scale[4];
      for (int kind = 0; kind < 4; kind++) begin
        longint unsigned row = host.job_addr(jobs[kind][slot], 12);
        nonfinite[kind]  = 0;
        zero_bytes[kind] = 0;
        scale[kind] = mel_model_mem_read32(host.ext_addr(jobs[kind][slot], 10));
        for (int i = 0; i < dim; i++) begin
          byte unsigned value = mel_model_mem_read8(row + i);
          if (value[6:0] == 7'h7F) nonfinite[kind]++;
          if (value[6:0] == 7'h00) zero_bytes[kind]++;
        end
      end
      if (zero_bytes[0] != dim || scale[0] != ScaleOne)
        host.fail($sformatf("zero row: %0d zero bytes, scale %h", zero_bytes[0], scale[0]));
      if (nonfinite[1] != 1) host.fail($sformatf("NaN row: %0d non-finite bytes", nonfinite[1]));
      if (nonfinite[2] != 1 || scale[2] == ScaleOne)
        host.fail($sformatf("infinity row: %0d non-finite bytes, scale %h", nonfinite[2], scale[2]));
      if (scale[3] != ScaleFloor)
        host.fail($sformatf("row below the exponent range: scale %h, expected %h", scale[3],
                            ScaleFloor));
    end
    close();
  endtask

  // E4M3 and BF16 jobs of both head dimensions on two rings, each group of four contexts queued
  // before the doorbells, since a ring of 8 slots holds four pairs at most
  task automatic test_interleave();
    tests.bring_up(2, 3);
    commit(0, 1'b0, FmapElu1, GateScalar, 1'b1, 1'b0, 1'b0);
    commit(1, 1'b0, FmapElu1, GateVector, 1'b1, 1'b1, 1'b1);
    commit(2, 1'b1, FmapElu1, GateVector, 1'b1, 1'b0, 1'b0);
    commit(3, 1'b1, FmapElu1, GateScalar, 1'b1, 1'b1, 1'b0);
    commit(4, 1'b1, FmapRelu, GateVector, 1'b1, 1'b0, 1'b1);
    for (int c = 0; c < 8; c++) host.ctx_create(c, 2, c >= 4, c % 2, c < 2 ? '1 : '0);
    for (int j = 0; j < 2; j++)
      for (int c = 0; c < 8; c++) begin
        int slot = c < 4 ? c % 2 : 2 + (c + j) % 3;
        int tokens = 4 + 3 * c + 5 * j;
        job_t job;
        bit [31:0] value = host.param0_of(slot, host.prof_version[slot]);
        if (value[9:8] == 0) job = host.make_job(c, slot, 0, 2, tokens);
        else job = host.make_fp8_job(c, slot, 0, 2, tokens, value[8], value[9]);
        host.queue_job(job, c % 2);
        if (c % 4 == 3) begin
          host.doorbell(0);
          host.doorbell(1);
        end
      end
    close_with_wrap();
  endtask

  // FP8_IN and FP8_OUT flip on two slots while a long job holds each old buffer. The first
  // flip becomes current at once, and the second waits for the long jobs. Every job carries the
  // EXT setting of the buffer it is expected to take, or of the one before it.
  task automatic expect_status(input string what, input int slot, input int unsigned version,
                               input bit pending, input int unsigned old_count);
    bit [31:0] status;
    host.reg_read(RegProfStatus + 16'(4 * slot), status);
    if (status[15:0] != version || status[16] != pending || status[31:24] != old_count)
      host.fail($sformatf("%s: slot %0d PROF_STATUS %h, expected version %0d pending %0d old count %0d",
                          what, slot, status, version, pending, old_count));
  endtask

  task automatic flip_job(input int ctx, input int slot, input bit fp8_in, input bit fp8_out,
                          input int expected, output int unsigned tag);
    job_t job = fp8_in || fp8_out ? host.make_fp8_job(ctx, slot, 0, 2, 2, fp8_in, fp8_out) :
        host.make_job(ctx, slot, 0, 2, 2);
    if (expected < 0) job.expect_code = CodeBadDesc;
    host.submit(job, slot);
    tag = job.tag;
  endtask

  task automatic test_profile_flip();
    int unsigned long_tags[2];
    int unsigned tags[8];
    bit [31:0] status[2];
    longint unsigned start;
    tests.bring_up(2, 4);
    commit(0, 1'b0, FmapElu1, GateScalar, 1'b1, 1'b1, 1'b0);
    commit(1, 1'b0, FmapElu1, GateScalar, 1'b1, 1'b0, 1'b0);
    for (int c = 0; c < 6; c++) host.ctx_create(c, 2, 1'b0, c % 2, '0);
    submit_fp8(0, 0, 2, 1024, 1'b1, 1'b0, 0, long_tags[0]);
    submit_bf16(1, 1, 2, 1024, 1, long_tags[1]);
    while (tb_top.mon.desc_fetched[0] < 2 || tb_top.mon.desc_fetched[1] < 1) @(posedge tb_top.clk);
    repeat (300) @(posedge tb_top.clk);

    // the held buffer becomes the old one
    commit(0, 1'b0, FmapElu1, GateScalar, 1'b1, 1'b0, 1'b0);
    commit(1, 1'b0, FmapElu1, GateScalar, 1'b1, 1'b1, 1'b1);
    for (int slot = 0; slot < 2; slot++) expect_status("first flip", slot, 2, 1'b0, 1);
    flip_job(2, 0, 1'b1, 1'b0, -1, tags[0]);
    flip_job(3, 1, 1'b0, 1'b0, -1, tags[1]);
    flip_job(2, 0, 1'b0, 1'b0, 2, tags[2]);
    flip_job(3, 1, 1'b1, 1'b1, 2, tags[3]);
    for (int i = 0; i < 4; i++) host.wait_tag(tags[i]);
    expect_version(tags[2], 2, "BF16 job after the first flip");
    expect_version(tags[3], 2, "E4M3 job after the first flip");

    // the second flip waits for the old buffer, and jobs meanwhile take the current one
    commit(0, 1'b0, FmapElu1, GateScalar, 1'b1, 1'b1, 1'b1);
    commit(1, 1'b0, FmapElu1, GateScalar, 1'b1, 1'b0, 1'b0);
    for (int slot = 0; slot < 2; slot++) expect_status("second flip", slot, 2, 1'b1, 1);
    flip_job(4, 0, 1'b0, 1'b0, 2, tags[4]);
    flip_job(5, 1, 1'b1, 1'b1, 2, tags[5]);
    for (int i = 4; i < 6; i++) host.wait_tag(tags[i]);
    expect_version(tags[4], 2, "BF16 job during the pending flip");
    expect_version(tags[5], 2, "E4M3 job during the pending flip");
    if (!host.outstanding.exists(long_tags[0]) || !host.outstanding.exists(long_tags[1]))
      host.fail("a long job ended before the second flip was checked");

    start = tb_top.cycle;
    do begin
      repeat (50) @(posedge tb_top.clk);
      for (int slot = 0; slot < 2; slot++)
        host.reg_read(RegProfStatus + 16'(4 * slot), status[slot]);
    end while ((status[0][15:0] != 3 || status[1][15:0] != 3) && tb_top.cycle - start < 2_000_000);
    if (status[0][15:0] != 3 || status[1][15:0] != 3)
      host.fail($sformatf("second flip not current: PROF_STATUS %h %h", status[0], status[1]));
    flip_job(4, 0, 1'b0, 1'b0, -1, tags[6]);
    flip_job(5, 1, 1'b1, 1'b1, -1, tags[7]);
    flip_job(4, 0, 1'b1, 1'b1, 3, tags[0]);
    flip_job(5, 1, 1'b0, 1'b0, 3, tags[1]);
    host.wait_done();
    expect_version(tags[0], 3, "E4M3 job after the second flip");
    expect_version(tags[1], 3, "BF16 job after the second flip");
    expect_version(long_tags[0], 1, "E4M3 job on the old buffer");
    expect_version(long_tags[1], 1, "BF16 job on the old buffer");
    close();
  endtask

  // ring contexts with E4M3 jobs, rolled back and run again
  task automatic test_ring();
    int unsigned tag;
    tests.bring_up(1, 4);
    commit(0, is128(), FmapElu1, GateVector, 1'b1, 1'b1, 1'b1);
    commit(1, is128(), FmapElu1, GateScalar, 1'b1, 1'b1, 1'b0);
    host.ring_ctx_create(0, 2, is128(), 0, 4);
    host.ring_reset(1, 2, is128(), 5, 0);
    submit_fp8(0, 0, 2, 3, 1'b1, 1'b1, 0, tag);
    submit_fp8(1, 1, 2, 4, 1'b1, 1'b0, 0, tag);
    host.rollback(0, 1, 0);
    host.rollback(1, 2, 0);
    submit_fp8(0, 0, 2, 2, 1'b1, 1'b1, 0, tag);
    submit_fp8(1, 1, 2, 1, 1'b1, 1'b0, 0, tag);
    host.rollback(0, 2, 0);
    submit_fp8(0, 1, 2, 5, 1'b1, 1'b0, 0, tag);
    host.ring_migrate(1, 4, 0);
    host.rollback(1, 1, 0);
    submit_fp8(1, 0, 2, 2, 1'b1, 1'b1, 0, tag);
    close();
  endtask

  // admission checks of pairs, each on an unchanged context, then a pair that runs
  task automatic queue_refused(inout job_t job, input bit [7:0] code);
    job.expect_code = code;
    host.queue_job(job, 0);
  endtask

  task automatic test_bad_desc();
    job_t job;
    job_t cmd;
    int unsigned tag;
    tests.bring_up(1, 5);
    commit(0, 1'b0, FmapElu1, GateScalar, 1'b1, 1'b1, 1'b0);
    commit(1, 1'b0, FmapElu1, GateScalar, 1'b1, 1'b0, 1'b0);
    commit(2, 1'b0, FmapElu1, GateScalar, 1'b1, 1'b0, 1'b1);
    host.ctx_create(0, 2, 1'b0, 0, '0);
    host.ctx_create(1, 2, 1'b0, 0, '0);

    // EXT against the profile
    job = host.make_fp8_job(0, 1, 0, 2, 2, 1'b1, 1'b0);
    queue_refused(job, CodeBadDesc);
    job = host.make_job(0, 0, 0, 2, 2);
    queue_refused(job, CodeBadDesc);
    job = host.make_job(0, 2, 0, 2, 2);
    queue_refused(job, CodeBadDesc);

    // reserved fields of either slot, and the extension's opcode
    job = host.make_fp8_job(0, 0, 0, 2, 2, 1'b1, 1'b0);
    job.words[3][5] = 1'b1;
    queue_refused(job, CodeBadDesc);
    job = host.make_fp8_job(0, 0, 0, 2, 2, 1'b1, 1'b0);
    job.ext[0] = 32'h1;
    queue_refused(job, CodeBadDesc);
    job = host.make_fp8_job(0, 0, 0, 2, 2, 1'b1, 1'b0);
    job.ext[2] = 32'h8000_0000;
    queue_refused(job, CodeBadDesc);
    job = host.make_fp8_job(0, 0, 0, 2, 2, 1'b1, 1'b0);
    job.ext[14] = 32'h40;
    queue_refused(job, CodeBadDesc);
    job = host.make_fp8_job(0, 0, 0, 2, 2, 1'b1, 1'b0);
    job.ext[3][4] = 1'b1;
    queue_refused(job, CodeBadDesc);
    job = host.make_fp8_job(0, 0, 0, 2, 2, 1'b1, 1'b0);
    job.ext[3] = 0;
    queue_refused(job, CodeBadDesc);
    job = host.make_fp8_job(0, 0, 0, 2, 2, 1'b1, 1'b0);
    job.ext[3] = 14;
    queue_refused(job, CodeBadDesc);

    // a stray extension slot and a command with EXT
    job = host.stray_of(host.make_fp8_job(0, 0, 0, 2, 2, 1'b1, 1'b0));
    host.queue_job(job, 0);
    cmd = host.as_descriptor(host.make_cmd(CmdSuspend, 1, 0));
    cmd.words[3][4] = 1'b1;
    host.enqueue_cmd(cmd, 0);

    // alignment of the scale bases and E4M3 strides, after the reserved fields
    job = host.make_fp8_job(0, 0, 0, 2, 2, 1'b1, 1'b0);
    job.ext[4] += 4;
    queue_refused(job, CodeBadAlign);
    job = host.make_fp8_job(0, 0, 0, 2, 2, 1'b1, 1'b0);
    job.ext[13] = 96;
    queue_refused(job, CodeBadAlign);
    job = host.make_fp8_job(0, 0, 0, 2, 2, 1'b1, 1'b0);
    job.ext[10] += 32;
    queue_refused(job, CodeBadAlign);
    job = host.make_fp8_job(0, 0, 0, 2, 2, 1'b1, 1'b0);
    job.ext[12] += 8;
    job.ext[15] = 32'h1;
    queue_refused(job, CodeBadDesc);
    host.doorbell(0);
    host.wait_done();

    submit_fp8(0, 0, 2, 2, 1'b1, 1'b0, 0, tag);
    submit_fp8(1, 2, 2, 2, 1'b0, 1'b1, 0, tag);
    close();
  endtask

  // SLVERR on a beat of row scales: an input scale read, an output scale write, and an input
  // scale that an FP8_OUT job never reads
  task automatic test_scale_errors();
    job_t job;
    int unsigned tag;
    int unsigned tokens = 4;
    tests.bring_up(2, 4);
    commit(0, is128(), FmapElu1, GateScalar, 1'b1, 1'b1, 1'b1);
    commit(1, is128(), FmapElu1, GateVector, 1'b1, 1'b0, 1'b1);
    for (int c = 0; c < 4; c++) host.ctx_create(c, 2, is128(), c % 2, '0);

    job = host.make_fp8_job(0, 0, 0, 2, tokens, 1'b1, 1'b1);
    host.inject_read_error(host.ext_addr(job, 6) + 4 * (tokens + 2) & ~64'h3F, 64, RespSlvErr);
    host.submit(job, 0);
    job = host.make_fp8_job(2, 1, 0, 2, tokens, 1'b0, 1'b1);
    host.inject_write_error(host.ext_addr(job, 10), 64, RespSlvErr);
    host.submit(job, 0);
    job = host.make_fp8_job(1, 1, 0, 2, tokens, 1'b0, 1'b1);
    host.inject_read_error(host.ext_addr(job, 4), 64, RespSlvErr);
    host.submit(job, 1);
    for (int j = 0; j < 2; j++) submit_fp8(3, 0, 2, 2, 1'b1, 1'b1, 1, tag);
    host.wait_done();
    host.clear_injected();

    // both failed contexts are FAULTED until RESUME
    for (int c = 0; c < 4; c += 2) begin
      job = host.make_fp8_job(c, 0, 0, 2, 1, 1'b1, 1'b1);
      host.submit(job, 0);
      host.wait_done();
      expect_code(job.tag, CodeCtxFaulted, "job behind a failed one");
      host.post_cmd(CmdResume, c, 0);
      host.wait_done();
      submit_fp8(c, 0, 2, 2, 1'b1, 1'b1, 0, tag);
    end
    close();
  endtask

  // review finding F2: a pair on the last credit of its completion ring while the other rings
  // fill the job table, so the extension needs neither an entry nor a credit
  task automatic test_last_credit();
    int unsigned tag;
    last_credit_setup(3);
    for (int c = 4; c < 22; c++) host.ctx_create(c, 2, 1'b0, 1, '0);
    for (int c = 4; c < 22; c++) begin
      job_t job = host.make_job(c, 1, 0, 2, 48);
      host.queue_job(job, 1 + c % 3);
    end
    for (int n = 1; n < 4; n++) host.doorbell(n);
    repeat (200) @(posedge tb_top.clk);
    submit_fp8(0, 0, 2, 3, 1'b1, 1'b1, 0, tag);
    wait_records(0, 3, "pair on the last credit");
    release_ring(0);
    host.wait_done();
    if (tb_top.fetch_mon.extension_outside == 0)
      host.fail("no extension read was issued outside the round");
    close();
  endtask

  // Review finding F2: a quiesce right after the first slot of a pair, with the last credit
  // and with free credits. The extension read waits under the quiesce like every transaction,
  // the quiesce still reaches RD_IDLE and WR_IDLE, and the pair is read and completes once the
  // quiesce is cleared.
  function automatic bit read_covers(input longint unsigned addr);
    return tb_top.m_axi_arvalid && tb_top.m_axi_arready && tb_top.m_axi_araddr <= addr &&
        addr < tb_top.m_axi_araddr + 64 * (tb_top.m_axi_arlen + 1);
  endfunction

  task automatic quiesce_after_first(input int ring, input int ctx, input int unsigned tail);
    int unsigned size = 1 << host.ring_log2[ring];
    int unsigned index = host.sq_count[ring] % size;
    longint unsigned first = host.sq_base[ring] + 64 * index;
    longint unsigned second = host.sq_base[ring] + 64 * ((index + 1) % size);
    longint unsigned start;
    int unsigned tag;
    bit [31:0] status;
    bit [31:0] cq_tail;
    bit quiesced = 1'b0;
    bit watching = 1'b1;
    bit second_read = 1'b0;
    bit read_quiesced = 1'b0;
    fork
      while (watching) begin
        @(posedge tb_top.clk);
        if (read_covers(second)) begin
          second_read = 1'b1;
          if (quiesced) read_quiesced = 1'b1;
        end
      end
    join_none
    fork
      begin
        do @(posedge tb_top.clk); while (!read_covers(first));
        host.reg_write(RegCtrl, 32'h3);
        quiesced = 1'b1;
      end
      submit_fp8(ctx, 0, 2, 2, 1'b1, 1'b1, ring, tag);
    join

    // the first slot's data and the extension read may follow the first idle reading
    start = tb_top.cycle;
    do begin
      repeat (500) @(posedge tb_top.clk);
      host.reg_read(RegStatus, status);
    end while (status[3:2] != 2'b11 && tb_top.cycle - start < 200_000);
    repeat (2000) @(posedge tb_top.clk);
    host.reg_read(RegStatus, status);
    host.reg_read(RegCqBase + 16'(32 * ring) + CqTail, cq_tail);
    if (status[3:2] != 2'b11) host.fail($sformatf("STATUS %h long after the quiesce", status));
    if (read_quiesced) host.fail("the extension slot of a pair was read while the quiesce held");
    if (status[0] && cq_tail[11:0] != tail % (1 << host.cq_log2[ring]))
      host.fail("STATUS.IDLE set before the pair under the quiesce completed");
    host.reg_write(RegCtrl, 32'h1);
    quiesced = 1'b0;
    wait_records(ring, tail, "pair after the quiesce");
    watching = 1'b0;
    if (!second_read) host.fail("the extension slot of a pair was not read after the quiesce");
  endtask

  task automatic test_quiesce();
    int unsigned tag;
    last_credit_setup(1);
    tb_top.mem.set_latency(100, 10);
    host.ctx_create(2, 2, 1'b0, 1, '0);
    quiesce_after_first(0, 0, 3);
    if (tb_top.fetch_mon.extension_outside == 0)
      host.fail("no extension read was issued outside the round");
    release_ring(0);
    host.wait_done();
    quiesce_after_first(1, 2, 1);
    submit_fp8(0, 0, 2, 2, 1'b1, 1'b1, 0, tag);
    close();
  endtask

  // review finding F2: SQ_TAIL written between the two slots while other rings run. Each pair
  // either runs or completes as two BAD_DESC records.
  task automatic test_tail_split();
    int unsigned tag;
    tests.bring_up(4, 4);
    commit(0, 1'b0, FmapElu1, GateScalar, 1'b1, 1'b1, 1'b0);
    commit(1, 1'b0, FmapElu1, GateVector, 1'b1, 1'b0, 1'b0);
    for (int c = 0; c < 8; c++) host.ctx_create(c, 2, 1'b0, c % 4, '0);
    for (int r = 0; r < 3 * rounds; r++) begin
      job_t job = host.make_fp8_job(0, 0, 0, 2, 2, 1'b1, 1'b0);
      for (int n = 1; n < 4; n++) begin
        submit_bf16(n + 4 * (r % 2), 1, 2, 1 + r % 3, n, tag);
      end
      job.split_ok = 1'b1;
      host.queue_job(job, 0);
      host.reg_write(RegSqBase + SqTail, (job.index + 1) % (1 << host.ring_log2[0]));
      repeat ($urandom_range(r * 40)) @(posedge tb_top.clk);
      host.doorbell(0);
      host.wait_done();
    end
    $display("%s: %0d of %0d pairs split by the tail", name, host.pairs_split, 3 * rounds);
    close();
  endtask

  // review finding F3: SLVERR on the first slot of a pair that holds the last credit, so the
  // extension slot is not fetched before the halt. A restart that keeps SQ_HEAD fetches it
  // alone.
  task automatic test_first_slot_error();
    job_t job;
    bit [31:0] status;
    bit [511:0] kept[2];
    int unsigned stray_tag;
    int unsigned tag;
    last_credit_setup(1);
    tb_top.mem.set_latency(60, 10);
    for (int c = 0; c < 2; c++) kept[c] = host.entry_line(c);

    job = host.make_fp8_job(0, 0, 0, 2, 2, 1'b1, 1'b1);
    job.expect_code = CodeDescRead;
    job.split_ok = 1'b1;
    tb_top.mem.add_read_error(host.sq_base[0] + 64 * (host.sq_count[0] % 8),
                              host.sq_base[0] + 64 * (host.sq_count[0] % 8) + 64, RespSlvErr);
    host.submit(job, 0);
    wait_records(0, 3, "DESC_READ of the first slot");
    host.reg_read(RegSqBase + SqStatus, status);
    if (!status[0]) host.fail("ring 0 is not HALTED after the failed first slot");
    tb_top.mem.clear_errors();
    release_ring(0);
    host.wait_tag(job.tag);
    stray_tag = host.last_tag();
    repeat (2000) @(posedge tb_top.clk);
    if (!host.outstanding.exists(stray_tag))
      host.fail("the extension slot completed before the ring was restarted");

    host.reg_write(RegSqBase + SqCtrl, 32'h3);
    host.wait_done();
    expect_code(job.tag, CodeDescRead, "first slot of the pair");
    expect_code(stray_tag, CodeBadDesc, "extension slot after the restart");
    for (int c = 0; c < 2; c++)
      if (host.entry_line(c) != kept[c]) host.fail($sformatf("ctx %0d entry changed", c));

    submit_fp8(0, 0, 2, 2, 1'b1, 1'b1, 0, tag);
    close();
  endtask

  // review finding F5: a ring of two slots publishes one slot at a time, so every pair on it
  // completes with BAD_DESC and its extension slot with another
  task automatic test_two_slot_ring();
    job_t job;
    int unsigned tag;
    bit [511:0] kept;
    tb_top.apply_reset();
    host.init();
    host.ring_setup(0, 1, 8'd1);
    host.ring_setup(1, 4, 8'd1);
    host.start_polling();
    commit(0, 1'b0, FmapElu1, GateScalar, 1'b1, 1'b1, 1'b1);
    commit(1, 1'b0, FmapElu1, GateScalar, 1'b1, 1'b0, 1'b0);
    host.ctx_create(0, 2, 1'b0, 0, '0);
    host.ctx_create(1, 2, 1'b0, 0, '0);
    kept = host.entry_line(0);
    for (int r = 0; r < 2; r++) begin
      job_t pair = host.make_fp8_job(0, 0, 0, 2, 2, 1'b1, 1'b1);
      submit_bf16(1, 1, 2, 1, 0, tag);
      host.wait_done();
      job = pair;
      job.has_ext = 1'b0;
      job.expect_code = CodeBadDesc;
      host.submit(job, 0);
      host.wait_done();
      job = host.stray_of(pair);
      host.submit(job, 0);
      host.wait_done();
    end
    if (host.entry_line(0) != kept) host.fail("ctx 0 entry changed by refused pairs");
    submit_fp8(0, 0, 2, 2, 1'b1, 1'b1, 1, tag);
    close();
  endtask

  // loads of the target runs, with every context past the sample reusing the first job's inputs
  task automatic build_load(input int first_ctx, input int count, input int ring,
                            input bit fp8_in, input bit fp8_out, output job_t batch[$]);
    job_t job;
    int unsigned heads = tests_target.heads;
    int unsigned tokens = tests_target.tokens;
    int unsigned dim = is128() ? 128 : 64;
    for (int c = 0; c < count; c++) begin
      int ctx = first_ctx + c;
      bit checked = ctx < tests_target.sampled;
      if (!host.contexts.exists(ctx))
        host.ctx_create(ctx, heads, is128(), ring, 32'hFFFF_FFFF << heads, checked);
      if (checked || batch.size() == 0)
        job = host.make_fp8_job(ctx, 0, 0, heads, tokens, fp8_in, fp8_out);
      else begin
        longint unsigned output_base = host.alloc(longint'(heads) * tokens * 2 * dim, 4096);
        longint unsigned scale_base = host.alloc(longint'(heads) * tokens * 4, 64);
        job = batch[0];
        job.words[0] = {13'd0, 3'd0, 16'(ctx)};
        job.words[12] = output_base[31:0];
        job.words[13] = output_base[63:32];
        job.ext[10] = scale_base[31:0];
        job.ext[11] = scale_base[63:32];
        tb_top.mon.add_scale_range(scale_base, scale_base + longint'(heads) * tokens * 4);
        job.ctx = ctx;
      end
      job.unchecked = !checked;
      batch.push_back(job);
    end
  endtask

  task automatic target_prefill(input bit at_least);
    job_t batch[$];
    longint unsigned cycles;
    bit [31:0] perf_cycles;
    bit [31:0] busy;
    tests.bring_up(1, 5);
    tb_top.mem.set_latency(tests_target.latency, tests_target.latency / 3);
    commit(0, is128(), FmapElu1, GateVector, 1'b1, 1'b1, 1'b1);
    build_load(0, tests_target.contexts, 0, 1'b1, 1'b1, batch);
    tests_target.start_counters();
    tests_target.run_load(batch, 0, cycles);
    host.wait_done();
    host.reg_read(RegPerfCycles, perf_cycles);
    host.reg_read(RegPerfArrayBusy, busy);
    $display("fp8 prefill: %0d jobs of %0d heads and %0d tokens at d = %0d in %0d cycles, array busy %0d of %0d",
             tests_target.contexts, tests_target.heads, tests_target.tokens, tests.dim, cycles, busy,
             perf_cycles);
    if (at_least) tests_target.report("fp8_prefill_array_busy", 100.0 * busy / perf_cycles, 85.0, 1'b1);
    else $display("TARGET fp8_prefill_d64_array_busy %0.2f (for information)", 100.0 * busy / perf_cycles);
    close();
  endtask

  task automatic target_decode();
    job_t batch[$];
    int unsigned contexts = tests_target.contexts;
    tests_target.tokens = 1;
    tests.bring_up(4, 6);
    tb_top.mem.set_latency(tests_target.latency, tests_target.latency / 3);
    commit(0, is128(), FmapElu1, GateScalar, 1'b1, 1'b1, 1'b1);
    for (int n = 0; n < 4; n++) begin
      job_t ring_batch[$];
      build_load(n * contexts / 4, contexts / 4, n, 1'b1, 1'b1, ring_batch);
      foreach (ring_batch[i]) batch.push_back(ring_batch[i]);
    end
    tests_target.start_counters();
    foreach (batch[i]) host.queue_job(batch[i], batch[i].ctx * 4 / contexts);
    for (int n = 0; n < 4; n++) host.doorbell(n);
    host.wait_done(50_000_000);
    $display("fp8 decode: %0d contexts of %0d heads, R busy %0d and W busy %0d of %0d cycles",
             contexts, tests_target.heads, tb_top.mem.r_busy_cycles, tb_top.mem.w_busy_cycles,
             tb_top.mem.stat_cycles);
    tests_target.report("fp8_decode_r_busy",
                        100.0 * tb_top.mem.r_busy_cycles / tb_top.mem.stat_cycles, 80.0, 1'b1);
    close();
  endtask

  // The E4M3 configurations of the NumPy accuracy check, one 2,048-token job each. Rows are
  // quantized to nearest with the FP32 scale max|x| / 448.
  task automatic quantize_rows(input longint unsigned base, input longint unsigned scales,
                               input int unsigned rows, input int unsigned dim, input real lo,
                               input real hi);
    for (int unsigned r = 0; r < rows; r++) begin
      real values[128];
      real largest = 0.0;
      shortreal scale;
      for (int i = 0; i < dim; i++) begin
        values[i] = tb_top.tests_case.uniform(lo, hi);
        if ((values[i] < 0 ? -values[i] : values[i]) > largest)
          largest = values[i] < 0 ? -values[i] : values[i];
      end
      scale = shortreal'(largest / 448.0);
      for (int offset = 0; offset < dim; offset += 64) begin
        bit [511:0] line;
        for (int e = 0; e < 64; e++)
        line[8*e+:8] = 8'(mel_model_fp8_narrow($shortrealtobits(shortreal'(values[offset+e] / scale)),
                                               0, 0));
        host.put_line(base + r * dim + offset, line);
      end
      host.put32(scales + 4 * r, $shortrealtobits(scale));
    end
  endtask

  task automatic put_long_job(input int ctx, input int slot, input bit dim128, input bit scalar,
                              input bit fp8_in, input bit fp8_out);
    int unsigned tokens = 2048;
    int unsigned dim = dim128 ? 128 : 64;
    job_t job;
    host.ctx_create(ctx, 1, dim128, 0);
    job = host.make_fp8_job(ctx, slot, 0, 1, tokens, fp8_in, fp8_out);
    if (fp8_in) begin
      quantize_rows(host.job_addr(job, 4), host.ext_addr(job, 4), tokens, dim, -2.0, 2.0);
      quantize_rows(host.job_addr(job, 6), host.ext_addr(job, 6), tokens, dim, -2.0, 2.0);
      quantize_rows(host.job_addr(job, 8), host.ext_addr(job, 8), tokens, dim, -1.0, 1.0);
    end else begin
      tb_top.tests_case.fill_row(host.job_addr(job, 4), tokens * 2 * dim, -2.0, 2.0);
      tb_top.tests_case.fill_row(host.job_addr(job, 6), tokens * 2 * dim, -2.0, 2.0);
      tb_top.tests_case.fill_row(host.job_addr(job, 8), tokens * 2 * dim, -1.0, 1.0);
    end
    tb_top.tests_case.fill_row(host.job_addr(job, 10), scalar ? 2 * tokens : tokens * 2 * dim, 0.0,
                               0.0, 1'b1);
    host.submit(job, 0);
  endtask

  task automatic target_long(input bit fp8_in);
    tests.bring_up(1);
    if (fp8_in) begin
      commit(0, 1'b0, FmapElu1, GateVector, 1'b1, 1'b1, 1'b0, 1'b0, EpsLarge);
      commit(1, 1'b1, FmapElu1, GateVector, 1'b1, 1'b1, 1'b1, 1'b1, EpsLarge);
      put_long_job(0, 0, 1'b0, 1'b0, 1'b1, 1'b0);
      put_long_job(1, 1, 1'b1, 1'b0, 1'b1, 1'b1);
    end else begin
      commit(0, 1'b0, FmapElu1, GateScalar, 1'b0, 1'b0, 1'b1, 1'b0, EpsLarge);
      put_long_job(0, 0, 1'b0, 1'b1, 1'b0, 1'b1);
    end
    close();
  endtask

  initial if (selected("jobs")) test_jobs();
  initial if (selected("dense")) test_dense();
  initial if (selected("input_edges")) test_input_edges();
  initial if (selected("output_rows")) test_output_rows();
  initial if (selected("interleave")) test_interleave();
  initial if (selected("profile_flip")) test_profile_flip();
  initial if (selected("ring")) test_ring();
  initial if (selected("bad_desc")) test_bad_desc();
  initial if (selected("scale_errors")) test_scale_errors();
  initial if (selected("last_credit")) test_last_credit();
  initial if (selected("quiesce")) test_quiesce();
  initial if (selected("tail_split")) test_tail_split();
  initial if (selected("first_slot_error")) test_first_slot_error();
  initial if (selected("two_slot_ring")) test_two_slot_ring();
  initial if (selected("target_prefill")) target_prefill(1'b1);
  initial if (selected("target_prefill_d64")) target_prefill(1'b0);
  initial if (selected("target_decode")) target_decode();
  initial if (selected("target_long_in")) target_long(1'b1);
  initial if (selected("target_long_out")) target_long(1'b0);

  // a case name that no task takes fails at once
  initial
    if (tests.selected("fp8") && !(chosen inside {"jobs", "dense", "input_edges", "output_rows",
        "interleave", "profile_flip", "ring", "bad_desc", "scale_errors", "last_credit", "quiesce",
        "tail_split", "first_slot_error", "two_slot_ring", "target_prefill", "target_prefill_d64",
        "target_decode", "target_long_in", "target_long_out"})) begin
      $display("TEST FAILED");
      $fatal(1, "unknown fp8 case '%s'", chosen);
    end

endmodule

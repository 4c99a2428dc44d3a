module mel_host;

  /* verilator lint_off WIDTHEXPAND */  // testbench arithmetic mixes 32- and 64-bit counters
  /* verilator lint_off WIDTHTRUNC */  // byte and field slices of 64-bit addresses are intended
  /* verilator lint_off BLKSEQ */  // behavioural bookkeeping is blocking, outputs use nonblocking
  /* verilator lint_off PROCASSINIT */  // testbench variables start from declared values
  /* verilator lint_off UNUSEDSIGNAL */  // monitors take whole channels and use part of them
  import mel_model_dpi::*;
  import mel_tb_pkg::*;

  // registers
  localparam bit [15:0] RegId = 16'h000;
  localparam bit [15:0] RegConfig = 16'h004;
  localparam bit [15:0] RegCtrl = 16'h008;
  localparam bit [15:0] RegCtxBaseLo = 16'h010;
  localparam bit [15:0] RegCtxBaseHi = 16'h014;
  localparam bit [15:0] RegSqBase = 16'h100;
  localparam bit [15:0] RegCqBase = 16'h200;
  localparam bit [15:0] RegCmd = 16'h300;
  localparam bit [15:0] RegCmdPost = 16'h31C;
  localparam bit [15:0] RegProfSlot = 16'h400;
  localparam bit [15:0] RegProfParam0 = 16'h404;
  localparam bit [15:0] RegProfEps = 16'h408;
  localparam bit [15:0] RegProfTableIndex = 16'h40C;
  localparam bit [15:0] RegProfTableData = 16'h410;
  localparam bit [15:0] RegProfCommit = 16'h414;
  localparam bit [15:0] RegProfStatus = 16'h440;
  localparam bit [15:0] SqBaseLo = 16'h00;
  localparam bit [15:0] SqBaseHi = 16'h04;
  localparam bit [15:0] SqSize = 16'h08;
  localparam bit [15:0] SqTail = 16'h0C;
  localparam bit [15:0] SqWeight = 16'h14;
  localparam bit [15:0] SqCtrl = 16'h18;
  localparam bit [15:0] CqBaseLo = 16'h00;
  localparam bit [15:0] CqBaseHi = 16'h04;
  localparam bit [15:0] CqSize = 16'h08;
  localparam bit [15:0] CqTail = 16'h0C;
  localparam bit [15:0] CqHead = 16'h10;
  localparam bit [15:0] CqIrqCount = 16'h14;
  localparam bit [15:0] CqIrqTimer = 16'h18;

  // codes and layouts
  localparam int unsigned NumRings = 4;
  localparam int unsigned NumSlots = 8;
  localparam longint unsigned HeadBytes = 65536;
  localparam longint unsigned NormOffset = 32 * 65536;
  localparam longint unsigned AreaBytes = NormOffset + 32 * 512;
  localparam bit [31:0] RecordPositionMask = ~32'h0FFF_0E00;
  localparam longint unsigned RingStride = 64'h20_4000;

  // tensor value ranges, exponent of BF16 magnitudes
  int unsigned value_exp_lo = 121;
  int unsigned value_exp_hi = 127;
  int unsigned decay_exp_lo = 117;
  int unsigned decay_exp_hi = 122;

  // E4M3 exponent fields and FP32 exponents of the row scales
  int unsigned e4m3_exp_lo = 4;
  int unsigned e4m3_exp_hi = 9;
  int unsigned scale_exp_lo = 123;
  int unsigned scale_exp_hi = 126;

  longint unsigned next_free = 64'h0000_0001_0000_0000;
  longint unsigned table_base = 0;
  int unsigned num_ctx = 0;

  longint unsigned sq_base[NumRings];
  longint unsigned cq_base[NumRings];
  int unsigned ring_log2[NumRings];
  int unsigned sq_count[NumRings];
  int unsigned cq_count[NumRings];
  int unsigned cq_log2[NumRings];
  bit ring_on[NumRings];
  bit ring_held[NumRings];
  bit [31:0] sq_weight[NumRings];

  ctx_t contexts[int];
  profile_t latest_profile[NumSlots];
  bit slot_used[NumSlots];
  int unsigned prof_version[NumSlots];
  int unsigned prof_current[NumSlots];
  int unsigned prof_pending[NumSlots];
  int unsigned prof_superseded[NumSlots];
  longint unsigned last_commit_cycle = 0;
  bit [31:0] version_param0[longint unsigned];

  job_t outstanding[int unsigned];
  int unsigned ctx_jobs[int][$];
  int unsigned next_tag = 1;
  int unsigned completion_order[$];
  int unsigned record_version[int unsigned];
  bit [7:0] record_code[int unsigned];
  bit compare_state = 1'b1;

  bit polling = 1'b0;
  bit poll_stop = 1'b0;
  int unsigned records_seen = 0;
  int unsigned jobs_checked = 0;
  int unsigned jobs_failed = 0;
  int unsigned jobs_aborted = 0;
  int unsigned jobs_unchecked = 0;
  int unsigned mismatches = 0;
  longint unsigned words_compared = 0;
  int unsigned errors = 0;
  int unsigned mismatch_print_limit = 200;
  int unsigned ahead_settled = 0;
  int unsigned pairs_queued = 0;
  int unsigned pairs_wrapped = 0;
  int unsigned pairs_split = 0;
  longint unsigned cycle = 0;

  always @(posedge tb_top.clk) cycle++;

  function automatic void fail(input string what);
    errors++;
    $error("host: %s", what);
  endfunction

  function automatic void mismatch(input string what, input longint unsigned addr,
                                   input bit [31:0] expected, input bit [31:0] seen);
    mismatches++;
    if (mismatches <= mismatch_print_limit)
      $display("MISMATCH %s at %h: expected %h seen %h", what, addr, expected, seen);
    else if (mismatches == mismatch_print_limit + 1)
      $display("MISMATCH further mismatches are counted, not printed");
  endfunction

  function automatic longint unsigned alloc(input longint unsigned bytes,
                                            input longint unsigned align);
    longint unsigned base = (next_free + align - 1) / align * align;
    next_free = base + bytes;
    return base;
  endfunction

  // memory written by the host goes to the memory model and to the shadow alike
  function automatic void put32(input longint unsigned addr, input bit [31:0] data);
    tb_top.mem.write32(addr, data);
    mel_model_mem_write32(addr, data);
  endfunction

  function automatic void put_line(input longint unsigned addr, input bit [511:0] data);
    tb_top.mem.write_line(addr, data);
    for (int i = 0; i < 16; i++) mel_model_mem_write32(addr + i * 4, data[32*i+:32]);
  endfunction

  function automatic bit [15:0] random_bf16(input int unsigned exp_lo, input int unsigned exp_hi,
                                            input bit negative_only);
    bit sign = negative_only ? 1'b1 : 1'($urandom_range(1));
    bit [7:0] exponent = 8'($urandom_range(exp_hi, exp_lo));
    return {sign, exponent, 7'($urandom_range(127))};
  endfunction

  function automatic bit [31:0] random_fp32(input int unsigned exp_lo, input int unsigned exp_hi);
    return {1'($urandom_range(1)), 8'($urandom_range(exp_hi, exp_lo)), 23'($urandom())};
  endfunction

  // compare device memory with the shadow over a range of whole words
  function automatic void compare(input string what, input longint unsigned addr,
                                  input longint unsigned bytes);
    for (longint unsigned line = addr / 64; line * 64 < addr + bytes; line++) begin
      bit [511:0] seen = tb_top.mem.read_line(line * 64);
      for (int w = 0; w < 16; w++) begin
        longint unsigned word_addr = line * 64 + w * 4;
        if (word_addr >= addr && word_addr < addr + bytes) begin
          bit [31:0] expected = mel_model_mem_read32(word_addr);
          words_compared++;
          if (seen[32*w+:32] != expected) mismatch(what, word_addr, expected, seen[32*w+:32]);
        end
      end
    end
  endfunction

  // registers
  bit verbose = 1'b0;
  initial verbose = $test$plusargs("verbose");

  task automatic reg_write(input bit [15:0] addr, input bit [31:0] data);
    tb_top.axil.write32(addr, data);
    if (verbose) $display("%0d host: write %h <= %h", cycle, addr, data);
  endtask

  task automatic reg_read(input bit [15:0] addr, output bit [31:0] data);
    logic [31:0] value;
    tb_top.axil.read32(addr, value);
    data = value;
    if (verbose && addr[15:8] != 8'h02) $display("%0d host: read %h => %h", cycle, addr, data);
  endtask

  task automatic init(input int unsigned contexts_used = 256);
    bit [31:0] value;
    reg_read(RegId, value);
    if (value != 32'h4D45_4C31) fail($sformatf("ID reads %h", value));
    reg_read(RegConfig, value);
    num_ctx = value[15:0] == 0 ? 65536 : value[15:0];
    if (table_base == 0) table_base = alloc(64 * longint'(num_ctx), 4096);
    reg_write(RegCtxBaseLo, table_base[31:0]);
    reg_write(RegCtxBaseHi, table_base[63:32]);
    mel_model_set_ctx_table_base(table_base);
    mel_model_set_num_contexts(int'(num_ctx));
    tb_top.mon.set_table(table_base, num_ctx);
    for (int slot = 0; slot < NumSlots; slot++) begin
      reg_read(RegProfStatus + 16'(4 * slot), value);
      if (value[16:0] != 0)
        fail($sformatf("PROF_STATUS of slot %0d reads %h after reset", slot, value));
    end
    reg_write(RegCtrl, 32'h1);
  endtask

  task automatic ring_setup(input int n, input int unsigned log2_size,
                            input bit [7:0] weight = 8'd1, input int unsigned cq_log2_size = 0);
    bit [15:0] sq = RegSqBase + 16'(32 * n);
    bit [15:0] cq = RegCqBase + 16'(32 * n);
    int unsigned cq_size = cq_log2_size == 0 ? log2_size : cq_log2_size;
    if (!ring_on[n] || ring_log2[n] != log2_size || cq_log2[n] != cq_size) begin
      sq_base[n] = alloc(64 << log2_size, 4096);
      cq_base[n] = alloc(16 << cq_size, 4096);
    end
    ring_log2[n] = log2_size;
    cq_log2[n] = cq_size;
    sq_count[n]  = 0;
    cq_count[n]  = 0;
    sq_weight[n] = {24'd0, weight};
    tb_top.mem.fill(cq_base[n], 16 << cq_size, 8'h00);
    reg_write(sq + SqBaseLo, sq_base[n][31:0]);
    reg_write(sq + SqBaseHi, sq_base[n][63:32]);
    reg_write(sq + SqSize, log2_size);
    reg_write(sq + SqWeight, sq_weight[n]);
    reg_write(cq + CqBaseLo, cq_base[n][31:0]);
    reg_write(cq + CqBaseHi, cq_base[n][63:32]);
    reg_write(cq + CqSize, cq_size);
    reg_write(cq + CqIrqCount, 1);
    reg_write(cq + CqIrqTimer, 32'h8000_0000);
    reg_write(sq + SqCtrl, 1);
    tb_top.mon.set_sq(n, sq_base[n], 1 << log2_size);
    tb_top.mon.set_cq(n, cq_base[n], 1 << cq_size);
    ring_on[n] = 1'b1;
  endtask

  // context entry written straight to memory, allowed while the context is not cached
  task automatic ctx_create(input int ctx, input int heads, input bit dim128, input int ring,
                            input bit [31:0] fresh = '1, input bit fill_state = 1'b1);
    ctx_t entry;
    int unsigned dim = dim128 ? 128 : 64;
    bit [511:0] line = '0;
    entry.heads = heads;
    entry.dim128 = dim128;
    entry.ring = ring;
    entry.area_a = alloc(AreaBytes, 4096);
    entry.area_b = alloc(AreaBytes, 4096);
    entry.areas = 0;
    contexts[ctx] = entry;
    line[63:0] = entry.area_a;
    line[127:64] = entry.area_b;
    line[159:128] = '0;
    line[191:160] = fresh;
    line[193:192] = 2'd1;
    line[205:200] = 6'(heads);
    line[208] = dim128;
    put_line(table_base + 64 * ctx, line);
    for (int h = 0; h < heads; h++) begin
      if (fresh[h] || !fill_state) continue;
      for (longint unsigned offset = 0; offset < dim * dim * 4; offset += 64) begin
        bit [511:0] state;
        for (int w = 0; w < 16; w++) state[32*w+:32] = random_fp32(118, 126);
        put_line(entry.area_a + h * HeadBytes + offset, state);
      end
      for (longint unsigned offset = 0; offset < dim * 4; offset += 64) begin
        bit [511:0] norm;
        for (int w = 0; w < 16; w++)
        norm[32*w+:32] = {1'b0, 8'($urandom_range(126, 120)), 23'($urandom())};
        put_line(entry.area_a + NormOffset + h * 512 + offset, norm);
      end
    end
  endtask

  function automatic void fill_head(input longint unsigned area, input int head,
                                    input bit dim128);
    int unsigned dim = dim128 ? 128 : 64;
    for (longint unsigned offset = 0; offset < dim * dim * 4; offset += 64) begin
      bit [511:0] state;
      for (int w = 0; w < 16; w++) state[32*w+:32] = random_fp32(118, 126);
      put_line(area + head * HeadBytes + offset, state);
    end
    for (longint unsigned offset = 0; offset < dim * 4; offset += 64) begin
      bit [511:0] norm;
      for (int w = 0; w < 16; w++)
      norm[32*w+:32] = {1'b0, 8'($urandom_range(126, 120)), 23'($urandom())};
      put_line(area + NormOffset + head * 512 + offset, norm);
    end
  endfunction

  // guarded ring allocation
  function automatic longint unsigned ring_alloc(input int ctx, input int areas);
    longint unsigned base = alloc(RingStride * areas, 4096);
    tb_top.mon.guard_ring(ctx, base, RingStride * areas);
    return base;
  endfunction

  // ring entry written straight to memory, heads past the count FRESH; without fill_state the
  // areas of the heads in use are left unwritten
  task automatic ring_ctx_create(input int ctx, input int heads, input bit dim128, input int ring,
                                 input int areas, input int cur = 0, input int run = 0,
                                 input bit [31:0] fresh = '1, input bit fill_state = 1'b1);
    ctx_t entry;
    bit [511:0] line = '0;
    entry.heads = heads;
    entry.dim128 = dim128;
    entry.ring = ring;
    entry.areas = areas;
    entry.area_a = ring_alloc(ctx, areas);
    entry.area_b = RingStride;
    contexts[ctx] = entry;
    line[63:0] = entry.area_a;
    line[127:64] = entry.area_b;
    line[191:160] = heads >= 32 ? fresh : fresh | ('1 << heads);
    line[193:192] = 2'd1;
    line[205:200] = 6'(heads);
    line[208] = dim128;
    line[215:212] = 4'(areas);
    for (int h = 0; h < heads; h++) begin
      if (h < 8) line[128+4*h+:4] = 4'(cur);
      else line[288+4*(h-8)+:4] = 4'(cur);
      if (!fresh[h]) line[384+4*h+:4] = 4'(run);
    end
    put_line(table_base + 64 * ctx, line);
    for (int h = 0; h < heads; h++)
      if (!fresh[h] && fill_state) for (int slot = 0; slot < areas; slot++)
        fill_head(entry.area_a + slot * RingStride, h, dim128);
  endtask

  // profiles
  function automatic bit [31:0] param0(input bit dim128, input int fmap, input int gating,
                                       input bit normalize, input bit round_tz = 1'b0,
                                       input bit fp8_in = 1'b0, input bit fp8_out = 1'b0);
    return {22'd0, fp8_out, fp8_in, round_tz, normalize, 2'(gating), 2'(fmap), 1'b0, dim128};
  endfunction

  function automatic bit [31:0] param0_of(input int slot, input int unsigned version);
    longint unsigned key = {32'(slot), 32'(version)};
    return version_param0.exists(key) ? version_param0[key] : '0;
  endfunction

  task automatic refresh_profile(input int slot);
    bit [31:0] status;
    reg_read(RegProfStatus + 16'(4 * slot), status);
    if (status[15:0] > prof_current[slot]) prof_current[slot] = status[15:0];
    if (status[15:0] > prof_version[slot])
      fail(
          $sformatf(
          "slot %0d reports version %0d, only %0d committed", slot, status[15:0], prof_version[slot]
          ));
  endtask

  // a commit that supersedes a pending one takes over its version number
  task automatic profile_commit(input int slot, input bit [31:0] param0_value,
                                input bit [31:0] eps);
    profile_t profile;
    bit [31:0] status;
    bit [31:0] earlier;
    int unsigned version;
    profile.param0 = param0_value;
    profile.eps = eps;
    for (int i = 0; i < TableWords; i++)
      profile.table_words[i] = (i % 3 == 0) ? random_fp32(120, 126) : random_fp32(115, 123);
    reg_write(RegProfSlot, slot);
    reg_write(RegProfParam0, param0_value);
    reg_write(RegProfEps, eps);
    if (param0_value[3:2] == 2'd3) begin
      reg_write(RegProfTableIndex, 0);
      for (int i = 0; i < TableWords; i++) reg_write(RegProfTableData, profile.table_words[i]);
    end
    reg_read(RegProfStatus + 16'(4 * slot), earlier);
    reg_write(RegProfCommit, slot);
    last_commit_cycle = cycle;
    reg_read(RegProfStatus + 16'(4 * slot), status);

    // the superseded count saturates at 15, so past that a supersede is told by the
    // pending commit seen before and its version after
    if ((status[23:20] != prof_superseded[slot] && prof_pending[slot] != 0) ||
        (status[23:20] == 4'hF && earlier[16] &&
         (status[16] ? status[15:0] == earlier[15:0] : status[15:0] == prof_version[slot]))) begin
      version = prof_pending[slot];
      prof_superseded[slot] = status[23:20];
    end else begin
      version = prof_version[slot] + 1;
      prof_version[slot] = version;
    end
    prof_pending[slot] = status[16] ? version : 0;
    if (status[15:0] > version || status[15:0] < prof_current[slot])
      fail($sformatf(
           "slot %0d reports version %0d after commit of version %0d", slot, status[15:0], version
           ));
    if (status[15:0] > prof_current[slot]) prof_current[slot] = status[15:0];
    mel_model_profile_set(slot, version, profile.param0, profile.eps);
    version_param0[{32'(slot), 32'(version)}] = profile.param0;
    for (int i = 0; i < TableWords; i++)
      mel_model_profile_set_table(slot, version, i, profile.table_words[i]);
    latest_profile[slot] = profile;
    slot_used[slot] = 1'b1;
  endtask

  // tensors of one job, each head's rows after the previous head's
  function automatic void fill_tensor(
      input longint unsigned base, input int heads, input int tokens, input int unsigned row_bytes,
      input int unsigned exp_lo, input int unsigned exp_hi, input bit negative_only);
    for (longint unsigned offset = 0; offset < heads * tokens * row_bytes; offset += 64) begin
      bit [511:0] line;
      for (int e = 0; e < 32; e++) line[16*e+:16] = random_bf16(exp_lo, exp_hi, negative_only);
      put_line(base + offset, line);
    end
  endfunction

  function automatic job_t make_job(input int ctx, input int slot, input int h0, input int heads,
                                    input int tokens);
    job_t job;
    int unsigned dim = contexts[ctx].dim128 ? 128 : 64;
    int unsigned row = 2 * dim;
    longint unsigned tensor_bytes = longint'(heads) * tokens * row;
    longint unsigned q = alloc(tensor_bytes, 4096);
    longint unsigned k = alloc(tensor_bytes, 4096);
    longint unsigned v = alloc(tensor_bytes, 4096);
    longint unsigned g = alloc(tensor_bytes, 4096);
    longint unsigned o = alloc(tensor_bytes, 4096);
    fill_tensor(q, heads, tokens, row, value_exp_lo, value_exp_hi, 1'b0);
    fill_tensor(k, heads, tokens, row, value_exp_lo, value_exp_hi, 1'b0);
    fill_tensor(v, heads, tokens, row, value_exp_lo, value_exp_hi, 1'b0);
    fill_tensor(g, heads, tokens, row, decay_exp_lo, decay_exp_hi, 1'b1);
    job.is_cmd = 1'b0;
    job.from_ring = 1'b0;
    job.data_undefined = 1'b0;
    foreach (job.words[i]) job.words[i] = 0;
    job.words[0] = {13'd0, 3'(slot), 16'(ctx)};
    job.words[1] = {3'd0, 13'(tokens), 2'd0, 6'(heads), 3'd0, 5'(h0)};
    job.words[2] = 0;
    job.words[4] = q[31:0];
    job.words[5] = q[63:32];
    job.words[6] = k[31:0];
    job.words[7] = k[63:32];
    job.words[8] = v[31:0];
    job.words[9] = v[63:32];
    job.words[10] = g[31:0];
    job.words[11] = g[63:32];
    job.words[12] = o[31:0];
    job.words[13] = o[63:32];
    job.words[14] = tokens * row;
    job.words[15] = row;
    job.ctx = ctx;
    job.slot = slot;
    job.may_abort = 1'b0;
    job.expect_code = -1;
    job.skip_entry = 1'b0;
    job.unchecked = 1'b0;
    job.state_at_end = 1'b0;
    return job;
  endfunction

  function automatic longint unsigned job_addr(input job_t job, input int word);
    return {job.words[word+1], job.words[word]};
  endfunction

  // E4M3 tensors and row scales
  function automatic bit [7:0] random_e4m3(input int unsigned exp_lo, input int unsigned exp_hi);
    return {1'($urandom_range(1)), 4'($urandom_range(exp_hi, exp_lo)), 3'($urandom_range(7))};
  endfunction

  function automatic void fill_e4m3(input longint unsigned base, input longint unsigned bytes);
    for (longint unsigned offset = 0; offset < bytes; offset += 64) begin
      bit [511:0] line;
      for (int e = 0; e < 64; e++) line[8*e+:8] = random_e4m3(e4m3_exp_lo, e4m3_exp_hi);
      put_line(base + offset, line);
    end
  endfunction

  function automatic void fill_scales(input longint unsigned base, input int unsigned count,
                                      input bit [31:0] marker = '0);
    for (int unsigned i = 0; i < count; i++)
      put32(base + 4 * i, marker != 0 ? marker :
          {1'b0, 8'($urandom_range(scale_exp_hi, scale_exp_lo)), 23'($urandom())});
  endfunction

  function automatic longint unsigned ext_addr(input job_t job, input int word);
    return {job.ext[word+1], job.ext[word]};
  endfunction

  // A job with E4M3 tensors and its extension slot. Dense tensors are laid out as [T][H][d], so
  // the E4M3 and BF16 tensors each take strides of their own.
  function automatic job_t make_fp8_job(input int ctx, input int slot, input int h0,
                                        input int heads, input int tokens, input bit fp8_in,
                                        input bit fp8_out, input bit dense = 1'b0);
    job_t job;
    int unsigned dim = contexts[ctx].dim128 ? 128 : 64;
    longint unsigned wide_bytes = longint'(heads) * tokens * 2 * dim;
    longint unsigned narrow_bytes = longint'(heads) * tokens * dim;
    int unsigned scale_words = heads * tokens;
    longint unsigned tensor[5];
    longint unsigned scale[4];
    for (int i = 0; i < 3; i++) begin
      tensor[i] = alloc(fp8_in ? narrow_bytes : wide_bytes, 4096);
      if (fp8_in) fill_e4m3(tensor[i], narrow_bytes);
      else fill_tensor(tensor[i], heads, tokens, 2 * dim, value_exp_lo, value_exp_hi, 1'b0);
    end
    tensor[3] = alloc(wide_bytes, 4096);
    fill_tensor(tensor[3], heads, tokens, 2 * dim, decay_exp_lo, decay_exp_hi, 1'b1);
    tensor[4] = alloc(fp8_out ? narrow_bytes : wide_bytes, 4096);
    for (int i = 0; i < 4; i++) begin
      scale[i] = alloc(4 * scale_words, 64);
      if (i < 3 && fp8_in) fill_scales(scale[i], scale_words);
    end

    // output scale words start from a marker, so a word the engine never writes shows
    fill_scales(scale[3], scale_words, 32'h7FA5_5A5A);
    tb_top.mon.add_scale_range(scale[3], scale[3] + 4 * scale_words);

    job.is_cmd = 1'b0;
    job.from_ring = 1'b0;
    job.data_undefined = 1'b0;
    job.has_ext = 1'b1;
    foreach (job.words[i]) job.words[i] = 0;
    foreach (job.ext[i]) job.ext[i] = 0;
    job.words[0] = {13'd0, 3'(slot), 16'(ctx)};
    job.words[1] = {3'd0, 13'(tokens), 2'd0, 6'(heads), 3'd0, 5'(h0)};
    job.words[3] = 32'h10;
    for (int i = 0; i < 5; i++) begin
      job.words[4+2*i] = tensor[i][31:0];
      job.words[5+2*i] = tensor[i][63:32];
    end
    job.words[14] = dense ? 2 * dim : tokens * 2 * dim;
    job.words[15] = dense ? heads * 2 * dim : 2 * dim;
    job.ext[3] = {28'd0, OpcodeExt};
    for (int i = 0; i < 4; i++) begin
      job.ext[4+2*i] = scale[i][31:0];
      job.ext[5+2*i] = scale[i][63:32];
    end
    job.ext[12] = dense ? dim : tokens * dim;
    job.ext[13] = dense ? heads * dim : dim;
    job.ctx = ctx;
    job.slot = slot;
    job.may_abort = 1'b0;
    job.expect_code = -1;
    job.skip_entry = 1'b0;
    job.unchecked = 1'b0;
    return job;
  endfunction

  // the extension slot of a pair, queued as a descriptor of its own, which completes in a
  // command record
  function automatic job_t stray_of(input job_t pair);
    job_t job = pair;
    job.words = pair.ext;
    job.is_cmd = 1'b1;
    job.from_ring = 1'b1;
    job.has_ext = 1'b0;
    job.stray = 1'b1;
    job.split_ok = 1'b0;
    job.bad_desc_ok = 1'b0;
    job.expect_code = CodeBadDesc;
    return job;
  endfunction

  // submission
  task automatic wait_ring_room(input int ring, input int unsigned slots = 1);
    int unsigned in_ring;
    do begin
      in_ring = 0;
      foreach (outstanding[tag])
      if ((!outstanding[tag].is_cmd || outstanding[tag].from_ring) && outstanding[tag].ring == ring)
        in_ring += outstanding[tag].has_ext ? 2 : 1;
      if (in_ring + slots >= (1 << ring_log2[ring])) @(posedge tb_top.clk);
    end while (in_ring + slots >= (1 << ring_log2[ring]));
  endtask

  task automatic queue_job(inout job_t job, input int ring);
    int unsigned size = 1 << ring_log2[ring];
    wait_ring_room(ring, job.has_ext ? 2 : 1);
    job.tag = next_tag++;
    if (!job.stray) job.words[2] = job.tag;
    job.ring = ring;
    job.index = sq_count[ring] % size;
    job.version_lo = prof_current[job.slot];
    job.submitted = cycle;
    for (int i = 0; i < 16; i++)
      tb_top.mem.write32(sq_base[ring] + 64 * job.index + 4 * i, job.words[i]);
    sq_count[ring]++;

    // the extension slot follows in the next slot, slot 0 after the wrap
    if (job.has_ext) begin
      int unsigned ext_index = sq_count[ring] % size;
      for (int i = 0; i < 16; i++)
        tb_top.mem.write32(sq_base[ring] + 64 * ext_index + 4 * i, job.ext[i]);
      sq_count[ring]++;
      pairs_queued++;
      if (ext_index == 0) pairs_wrapped++;
    end
    outstanding[job.tag] = job;
    ctx_jobs[job.ctx].push_back(job.tag);
  endtask

  task automatic doorbell(input int ring);
    reg_write(RegSqBase + 16'(32 * ring) + SqTail, sq_count[ring] % (1 << ring_log2[ring]));
  endtask

  task automatic submit(inout job_t job, input int ring);
    queue_job(job, ring);
    doorbell(ring);
  endtask

  function automatic bit [31:0] cmd_config(input int heads, input bit dim128 = 1'b0,
                                           input bit new_areas = 1'b0, input int areas = 0,
                                           input int head0 = 0, input int positions = 0);
    return {4'd0, 4'(positions), 3'd0, 5'(head0), 4'(areas), 2'd0, new_areas, dim128, 2'd0,
            6'(heads)};
  endfunction

  // command in register order
  function automatic job_t make_cmd(input bit [3:0] op, input int ctx, input bit [31:0] config_word,
                                    input bit all = 1'b0);
    job_t job;
    job.is_cmd = 1'b1;
    job.from_ring = 1'b0;
    foreach (job.words[i]) job.words[i] = 0;
    job.ctx = ctx;
    job.slot = 0;
    job.may_abort = 1'b0;
    job.expect_code = -1;
    job.skip_entry = 1'b0;
    job.unchecked = 1'b0;
    job.data_undefined = 1'b0;
    job.state_at_end = 1'b0;
    job.words[0] = ctx;
    if (contexts.exists(ctx)) begin
      job.words[1] = contexts[ctx].area_a[31:0];
      job.words[2] = contexts[ctx].area_a[63:32];
      job.words[3] = contexts[ctx].area_b[31:0];
      job.words[4] = contexts[ctx].area_b[63:32];
    end
    job.words[5] = config_word;
    job.words[7] = {23'd0, all, 4'd0, op};
    return job;
  endfunction

  // aborts by RESET and DELETE
  function automatic void mark_aborts(input job_t job);
    bit [3:0] op = job.from_ring ? job.words[3][3:0] : job.words[7][3:0];
    if (op == CmdReset || op == CmdDelete)
      foreach (outstanding[tag]) if (outstanding[tag].ctx == job.ctx) outstanding[tag].may_abort = 1'b1;
  endfunction

  task automatic post(inout job_t job, input int cq);
    logic [1:0] resp;
    job.tag = next_tag++;
    job.ring = cq;
    job.submitted = cycle;
    job.words[6] = job.tag;
    job.words[7][5:4] = 2'(cq);
    mark_aborts(job);
    for (int i = 0; i < 7; i++) reg_write(RegCmd + 16'(4 * i), job.words[i]);
    outstanding[job.tag] = job;
    do begin
      tb_top.axil.write32_resp(RegCmdPost, job.words[7], resp);
      if (resp == 2'b10) repeat (20) @(posedge tb_top.clk);
      else if (resp != 2'b00) fail($sformatf("CMD_POST answered %0d", resp));
    end while (resp == 2'b10);
  endtask

  task automatic post_cmd(input bit [3:0] op, input int ctx, input int cq,
                          input bit [5:0] heads = 0, input bit dim128 = 0, input bit new_areas = 0,
                          input bit all = 0);
    job_t job = make_cmd(op, ctx, cmd_config(heads, dim128, new_areas), all);
    post(job, cq);
  endtask

  // command as a descriptor
  function automatic job_t as_descriptor(input job_t posted);
    job_t job = posted;
    job.from_ring = 1'b1;
    foreach (job.words[i]) job.words[i] = 0;
    job.words[0] = posted.words[0] & 32'hFFFF;
    job.words[1] = posted.words[5];
    job.words[3] = posted.words[7] & 32'h10F;
    job.words[4] = posted.words[1] & 32'hFFFF_F000;
    job.words[5] = posted.words[2];
    job.words[6] = posted.words[3] & 32'hFFFF_F000;
    job.words[7] = posted.words[4];
    return job;
  endfunction

  task automatic enqueue_cmd(inout job_t job, input int ring);
    if (!job.from_ring) job = as_descriptor(job);
    mark_aborts(job);
    queue_job(job, ring);
  endtask

  // RESET onto new areas
  task automatic ring_reset(input int ctx, input int heads, input bit dim128, input int areas,
                            input int ring, input bit in_ring = 1'b1);
    ctx_t entry;
    job_t job;
    entry.heads = heads;
    entry.dim128 = dim128;
    entry.ring = ring;
    entry.areas = areas;
    if (areas != 0) begin
      entry.area_a = ring_alloc(ctx, areas);
      entry.area_b = RingStride;
    end else begin
      entry.area_a = alloc(AreaBytes, 4096);
      entry.area_b = alloc(AreaBytes, 4096);
    end
    contexts[ctx] = entry;
    job = make_cmd(CmdReset, ctx, cmd_config(heads, dim128, 1'b1, areas));
    if (in_ring) begin
      enqueue_cmd(job, ring);
      doorbell(ring);
    end else post(job, ring);
  endtask

  // MIGRATE onto new areas
  task automatic ring_migrate(input int ctx, input int areas, input int ring,
                              input bit in_ring = 1'b1);
    job_t job;
    contexts[ctx].areas = areas;
    if (areas != 0) begin
      contexts[ctx].area_a = ring_alloc(ctx, areas);
      contexts[ctx].area_b = RingStride;
    end else begin
      contexts[ctx].area_a = alloc(AreaBytes, 4096);
      contexts[ctx].area_b = alloc(AreaBytes, 4096);
    end
    job = make_cmd(CmdMigrate, ctx, cmd_config(0, 1'b0, 1'b0, areas));
    if (in_ring) begin
      enqueue_cmd(job, ring);
      doorbell(ring);
    end else post(job, ring);
  endtask

  task automatic rollback(input int ctx, input int positions, input int ring,
                          input bit in_ring = 1'b1, input int head0 = 0, input int heads = -1,
                          input bit ring_now = 1'b1);
    job_t job;
    if (heads < 0) heads = contexts[ctx].heads - head0;
    job = make_cmd(CmdRollback, ctx, cmd_config(heads, 1'b0, 1'b0, 0, head0, positions));
    if (in_ring) begin
      enqueue_cmd(job, ring);
      if (ring_now) doorbell(ring);
    end else post(job, ring);
  endtask

  // scoreboard
  function automatic int run_model(input job_t job, input int version, output int unsigned record[4]);
    int unsigned desc[16];
    int unsigned ext[16];
    for (int i = 0; i < 16; i++) begin
      desc[i] = job.words[i];
      ext[i]  = job.ext[i];
    end
    if (job.has_ext) return mel_model_run_job_ext(desc, ext, version, record);
    return mel_model_run_job(desc, version, record);
  endfunction

  function automatic bit fp8_out_of(input job_t job);
    int unsigned version = record_version.exists(job.tag) ? record_version[job.tag] : job.version_lo;
    bit [31:0] value = param0_of(job.slot, version);
    return value[9];
  endfunction

  function automatic bit [511:0] shadow_line(input int ctx);
    bit [511:0] line;
    for (int w = 0; w < 16; w++) line[32*w+:32] = mel_model_mem_read32(table_base + 64 * ctx + 4 * w);
    return line;
  endfunction

  // named areas of a head
  function automatic void compare_named(input string what, input bit [511:0] entry, input int h);
    int unsigned dim = entry[208] ? 128 : 64;
    // A FRESH head or one past the head count has no state in any area. Its areas may still hold
    // what an earlier failed job wrote before a RESET, which is undefined.
    if (entry[160+h] || h >= int'(entry[205:200])) return;
    for (int unsigned back = 0; back <= tb_top.mon.entry_run(entry, h); back++) begin
      longint unsigned area = tb_top.mon.named_area(entry, h, back);
      string where = back == 0 ? "" : $sformatf(" position -%0d", back);
      compare($sformatf("%s head %0d%s state", what, h, where), area + h * HeadBytes, dim * dim * 4);
      compare($sformatf("%s head %0d%s z", what, h, where), area + NormOffset + h * 512, dim * 4);
    end
  endfunction

  function automatic void compare_heads(input job_t job, input bit outputs);
    longint unsigned entry = table_base + 64 * job.ctx;
    bit [511:0] line = shadow_line(job.ctx);
    int unsigned dim = line[208] ? 128 : 64;
    int h0 = job.words[1][4:0];
    int heads = job.words[1][13:8];
    int tokens = job.words[1][28:16];
    string tag = $sformatf("job %0d ctx %0d", job.tag, job.ctx);
    if (!job.skip_entry && compare_state) compare({tag, " table entry"}, entry, 64);

    // a job over overlapped areas has its state and outputs checked by its test
    if (job.data_undefined) return;
    for (int h = h0; h < h0 + heads && h < 32; h++) begin
      if (compare_state) compare_named(tag, line, h);
      if (outputs && job.has_ext && fp8_out_of(job)) begin
        for (int t = 0; t < tokens; t++)
        compare($sformatf("%s head %0d token %0d E4M3 output", tag, h, t), job_addr(job, 12) +
                (h - h0) * job.ext[12] + t * job.ext[13], dim);
        compare($sformatf("%s head %0d output scales", tag, h), ext_addr(job, 10) +
                (h - h0) * tokens * 4, tokens * 4);
      end else if (outputs)
        for (int t = 0; t < tokens; t++)
        compare($sformatf("%s head %0d token %0d output", tag, h, t), job_addr(job, 12
                ) + (h - h0) * job.words[14] + t * job.words[15], 2 * dim);
    end
  endfunction

  // Entry and named areas. An A/B pair keeps the entry-only check, because tests of overlapped
  // A/B areas leave bytes undefined that a later command does not touch.
  function automatic void compare_ctx(input string what, input int ctx);
    bit [511:0] line = shadow_line(ctx);
    compare({what, " table entry"}, table_base + 64 * ctx, 64);
    if (line[193:192] == 2'd0 || line[215:212] == 0) return;
    for (int h = 0; h < 32; h++) compare_named(what, line, h);
  endfunction

  // A job aborted after its write-ahead had returned OKAY keeps the shortened run, so the
  // model takes the write-ahead when the monitor saw that entry written since the job was sent.
  function automatic void settle_ahead(input job_t job, input bit from_memory);
    int unsigned desc[16];
    int unsigned want[16];
    bit [511:0] line;
    bit seen = 1'b0;
    for (int w = 0; w < 16; w++) desc[w] = job.words[w];
    if (mel_model_job_ahead(desc, 0, want) == 0) return;
    for (int w = 0; w < 16; w++) line[32*w+:32] = want[w];
    if (from_memory) seen = tb_top.mem.read_line(table_base + 64 * job.ctx) == line;
    else
      foreach (tb_top.mon.entry_history[i])
      if (tb_top.mon.entry_history[i].ctx == job.ctx && tb_top.mon.entry_history[i].at >= job.submitted &&
          tb_top.mon.entry_history[i].data == line)
        seen = 1'b1;
    if (seen) begin
      void'(mel_model_job_ahead(desc, 1, want));
      ahead_settled++;
    end
  endfunction

  // outcomes the model does not cover: descriptor and table read errors, the on-chip fault bit
  function automatic void check_fixed_record(input job_t job, input bit [31:0] record[4]);
    bit [7:0] code = record[1][7:0];
    bit [31:0] fields = {6'(job.words[1][13:8]), 5'(job.words[1][4:0]), 3'(job.slot), 16'(job.ctx)};
    if (code != 8'(job.expect_code))
      fail($sformatf("tag %0d completed with code %h, expected %h", job.tag, code, job.expect_code
           ));
    if (code == CodeDescRead) begin
      if (record[0] != 0 || record[2] != 0 || record[3] != 0 || record[1][8] != 1'b0)
        fail($sformatf(
             "tag %0d DESC_READ record carries fields: %h %h %h %h",
             job.tag,
             record[0],
             record[1],
             record[2],
             record[3]
             ));
      return;
    end
    if (record[0] != (job.stray ? 0 : job.tag))
      fail($sformatf("tag %0d record names tag %0d", job.tag, record[0]));
    if (code == CodeBadDesc && record[3][15:0] != 0)
      fail($sformatf("tag %0d BAD_DESC record has version %0d", job.tag, record[3][15:0]));
    if (job.is_cmd) begin
      if (record[2] != (job.stray ? {16'd0, job.words[0][15:0]} : 32'(job.ctx)) || record[3] != 0)
        fail($sformatf("cmd %0d record fields %h %h", job.tag, record[2], record[3]));
    end else begin
      if (record[2] != fields)
        fail($sformatf("tag %0d record fields %h, expected %h", job.tag, record[2], fields));
      if (record[3][28:16] != job.words[1][28:16])
        fail($sformatf("tag %0d record token count %0d", job.tag, record[3][28:16]));
      if (!job.stray) compare_heads(job, 1'b0);
    end
  endfunction

  function automatic void check_record(input job_t job, input bit [31:0] record[4]);
    int unsigned expected[4];
    int unsigned desc[16];
    int unsigned cmd[8];
    bit [7:0] code = record[1][7:0];
    int unsigned version = record[3][15:0];
    int status;
    jobs_checked++;
    if (code != 0) jobs_failed++;
    if ((job.split_ok || job.bad_desc_ok) && code == CodeBadDesc) job.expect_code = CodeBadDesc;
    if (job.expect_code >= 0) begin
      check_fixed_record(job, record);
      return;
    end
    if (job.unchecked) begin
      jobs_unchecked++;
      if (code != 0) fail($sformatf("job %0d completed with code %h", job.tag, code));
      return;
    end
    if (job.is_cmd) begin
      for (int i = 0; i < 8; i++) cmd[i] = job.words[i];
      if (job.from_ring) begin
        for (int i = 0; i < 16; i++) desc[i] = job.words[i];
        cmd = '{job.words[0] & 32'hFFFF, 0, 0, 0, 0, job.words[1], job.tag, job.words[3]};
      end
      if (code == CodeAborted && job.may_abort) begin
        jobs_aborted++;
        status = mel_model_abort_cmd(cmd, expected);
      end else if (job.from_ring)
        status = mel_model_run_cmd_desc(desc, job.ring, int'(job.index), expected);
      else status = mel_model_run_cmd(cmd, expected);
    end else begin
      if (code == CodeAborted || code == CodeSqHalted || code == CodeDescRead) begin
        if (code == CodeAborted) jobs_aborted++;
        if (code == CodeAborted && job.may_abort) settle_ahead(job, 1'b0);
        if (code == CodeAborted && !job.may_abort)
          fail($sformatf("job %0d ABORTED with no reset or delete of ctx %0d", job.tag, job.ctx));
        else if (code != CodeAborted)
          fail($sformatf("job %0d completed with code %h", job.tag, code));
        return;
      end
      if (version != 0 && (version < job.version_lo || version > prof_version[job.slot]))
        fail($sformatf(
             "job %0d ran on slot %0d version %0d, host allows %0d to %0d",
             job.tag,
             job.slot,
             version,
             job.version_lo,
             prof_version[job.slot]
             ));
      status = run_model(job, int'(version), expected);
    end
    for (int i = 0; i < 4; i++) begin
      bit [31:0] mask = (i == 1) ? RecordPositionMask : '1;
      if (i == 1 && job.data_undefined) mask[8] = 1'b0;
      if ((record[i] & mask) != (expected[i] & mask))
        mismatch($sformatf("%s %0d record word %0d", job.is_cmd ? "cmd" : "job", job.tag, i),
                 cq_base[job.ring], expected[i], record[i]);
    end
    if (job.state_at_end) return;
    if (!job.is_cmd) compare_heads(job, status == 0);
    else if (!(cmd[7][3:0] == CmdInvalidate && cmd[7][8]) && compare_state && job.ctx < num_ctx)
      compare_ctx($sformatf("cmd %0d", job.tag), job.ctx);
  endfunction

  // records between the host's head and the ring's tail
  function automatic void take_record(input int ring, input bit [31:0] record[4]);
    int unsigned size = 1 << cq_log2[ring];
    bit phase = ((cq_count[ring] / size) % 2) == 0;
    bit [1:0] kind = record[1][13:12];
    int unsigned tag = record[0];
    int sq = record[1][11:10];
    int unsigned sq_index = record[1][27:16];
    job_t job;
    records_seen++;
    if (record[1][9] != phase)
      fail($sformatf(
           "ring %0d record %0d has phase %0d, a stale slot", ring, cq_count[ring], record[1][9]));
    if ((kind == 0 && record[1][7:0] == CodeDescRead) || tag == 0) begin
      bit found = 1'b0;
      foreach (outstanding[t])
      if (!found && (!outstanding[t].is_cmd || outstanding[t].from_ring) && outstanding[t].ring == sq &&
            outstanding[t].index == sq_index) begin
        tag   = t;
        found = 1'b1;
      end
    end
    if (!outstanding.exists(tag)) begin
      fail($sformatf(
           "ring %0d record %0d for tag %0d matches no outstanding job: %h %h %h %h",
           ring,
           cq_count[ring],
           tag,
           record[0],
           record[1],
           record[2],
           record[3]
           ));
      return;
    end
    job = outstanding[tag];
    outstanding.delete(tag);
    completion_order.push_back(tag);
    record_version[tag] = record[3][15:0];
    record_code[tag] = record[1][7:0];

    // memory may already hold the effect of a later entry of the context, so its table entry
    // and areas are compared once nothing else of the context is in flight
    compare_state = 1'b1;
    foreach (outstanding[t]) if (outstanding[t].ctx == job.ctx) compare_state = 1'b0;
    if (job.is_cmd != (kind != 0) && record[1][7:0] != CodeDescRead)
      fail($sformatf("tag %0d record kind %0d", tag, kind));
    if (job.is_cmd && kind != 0 && kind != ((job.from_ring ? job.words[3][3:0] : job.words[7][3:0])
                                            == CmdInvalidate ? 2 : 1))
      fail($sformatf("command tag %0d record kind %0d", tag, kind));
    if (job.ring != ring)
      fail($sformatf("tag %0d record in ring %0d, expected %0d", tag, ring, job.ring));
    if (!job.is_cmd || job.from_ring) begin
      if (sq != job.ring || sq_index != job.index)
        fail($sformatf(
             "tag %0d record names ring %0d index %0d, submitted at %0d index %0d",
             tag,
             sq,
             sq_index,
             job.ring,
             job.index
             ));
      if (!tb_top.mon.claim_descriptor(job.ring, job.index))
        fail($sformatf(
             "tag %0d record without a descriptor fetch of ring %0d index %0d",
             tag,
             job.ring,
             job.index
             ));
      if (job.has_ext) begin
        int unsigned ext_index = (job.index + 1) % (1 << ring_log2[job.ring]);
        bit alone = job.split_ok && (record[1][7:0] == CodeBadDesc ||
                                     (record[1][7:0] == CodeDescRead && job.expect_code >= 0));
        if (alone) begin
          // the extension slot comes later as a descriptor of its own
          job_t stray = stray_of(job);
          stray.tag = next_tag++;
          stray.index = ext_index;
          stray.submitted = cycle;
          outstanding[stray.tag] = stray;
          ctx_jobs[stray.ctx].push_back(stray.tag);
          pairs_split++;
        end else if (!tb_top.mon.claim_descriptor(job.ring, ext_index))
          fail($sformatf("pair tag %0d record without a read of its extension slot %0d", tag,
                         ext_index));
      end
      for (int i = 0; i < ctx_jobs[job.ctx].size(); i++)
      if (ctx_jobs[job.ctx][i] == tag) begin
        ctx_jobs[job.ctx].delete(i);
        break;
      end
    end else if (sq != 0 || sq_index != 0)
      fail($sformatf("command tag %0d record names ring %0d index %0d", tag, sq, sq_index));
    check_record(job, record);
  endfunction

  task automatic poll_once();
    bit [31:0] tail;
    bit [31:0] record[4];
    for (int n = 0; n < NumRings; n++) begin
      int unsigned size;
      if (!ring_on[n] || ring_held[n]) continue;
      size = 1 << cq_log2[n];
      reg_read(RegCqBase + 16'(32 * n) + CqTail, tail);
      if (tail[11:0] == cq_count[n] % size) continue;
      while (cq_count[n] % size != tail[11:0]) begin
        longint unsigned slot = cq_base[n] + 16 * (cq_count[n] % size);
        for (int i = 0; i < 4; i++) record[i] = tb_top.mem.read32(slot + 4 * i);
        take_record(n, record);
        cq_count[n]++;
      end
      reg_write(RegCqBase + 16'(32 * n) + CqHead, cq_count[n] % size);
    end
  endtask

  task automatic start_polling();
    poll_stop = 1'b0;
    polling   = 1'b1;
    fork
      begin
        while (!poll_stop) begin
          poll_once();
          repeat (4) @(posedge tb_top.clk);
        end
        polling = 1'b0;
      end
    join_none
  endtask

  task automatic stop_polling();
    poll_stop = 1'b1;
    while (polling) @(posedge tb_top.clk);
  endtask

  task automatic wait_done(input longint unsigned limit = 10_000_000);
    longint unsigned start = cycle;
    while (outstanding.size() != 0 && cycle - start < limit) @(posedge tb_top.clk);
    if (outstanding.size() != 0) begin
      foreach (outstanding[tag])
      fail($sformatf(
           "tag %0d (%s ctx %0d ring %0d index %0d) never completed",
           tag,
           outstanding[tag].is_cmd ? "command" : "job",
           outstanding[tag].ctx,
           outstanding[tag].ring,
           outstanding[tag].index
           ));
    end
  endtask

  // a joint reset loses what was in flight, so the host settles each context by
  // its committed host tag and resubmits the jobs after it
  task automatic recover(output job_t resubmit[$]);
    int unsigned committed[int];
    foreach (ctx_jobs[ctx]) begin
      longint unsigned entry = table_base + 64 * ctx;
      committed[ctx] = tb_top.mem.read32(entry + 28);
    end
    foreach (ctx_jobs[ctx]) begin
      bit passed = committed[ctx] == 0 || !outstanding.exists(committed[ctx]);
      bit first = 1'b1;
      for (int i = 0; i < ctx_jobs[ctx].size(); i++) begin
        job_t job = outstanding[ctx_jobs[ctx][i]];
        if (!passed) begin
          int unsigned desc[16];
          int unsigned expected[4];
          for (int w = 0; w < 16; w++) desc[w] = job.words[w];
          // Memory holds the areas of the last committed entry, so only that one is compared.
          compare_state = job.tag == committed[ctx];
          if (job.is_cmd) begin
            void'(mel_model_run_cmd_desc(desc, job.ring, int'(job.index), expected));
            if (compare_state) compare_ctx($sformatf("cmd %0d", job.tag), ctx);
          end else begin
            void'(run_model(job, int'(job.version_lo), expected));
            compare_heads(job, 1'b1);
          end
          jobs_checked++;
          if (job.tag == committed[ctx]) passed = 1'b1;
        end else begin
          // The first job after the last commit may have cut its run before the reset.
          if (first && !job.is_cmd) settle_ahead(job, 1'b1);
          first = 1'b0;
          resubmit.push_back(job);
        end
      end
    end
    outstanding.delete();
    ctx_jobs.delete();
  endtask

  // errors go to the memory model and to the reference model alike
  task automatic inject_read_error(input longint unsigned addr, input longint unsigned bytes,
                                   input bit [1:0] resp);
    tb_top.mem.add_read_error(addr, addr + bytes, resp);
    mel_model_inject_read_error(addr, addr + bytes, int'(resp));
  endtask

  // lands and count serve table entries only, each written in one burst
  task automatic inject_write_error(input longint unsigned addr, input longint unsigned bytes,
                                    input bit [1:0] resp, input bit lands = 1'b0,
                                    input int unsigned count = 0, input int unsigned skip = 0);
    tb_top.mem.add_write_error(addr, addr + bytes, resp, lands, count, skip);
    if (skip != 0)
      mel_model_inject_entry_write_error_after(addr, addr + bytes, int'(resp), int'(lands),
                                               int'(count), int'(skip));
    else if (lands || count != 0)
      mel_model_inject_entry_write_error(addr, addr + bytes, int'(resp), int'(lands), int'(count));
    else mel_model_inject_write_error(addr, addr + bytes, int'(resp));
  endtask

  task automatic clear_injected();
    tb_top.mem.clear_errors();
    mel_model_clear_errors();
  endtask

  function automatic bit [511:0] entry_line(input int ctx);
    return tb_top.mem.read_line(table_base + 64 * ctx);
  endfunction

  function automatic int unsigned last_tag();
    return next_tag - 1;
  endfunction

  task automatic wait_tag(input int unsigned tag, input longint unsigned limit = 2_000_000);
    longint unsigned start = cycle;
    while (outstanding.exists(tag) && cycle - start < limit) @(posedge tb_top.clk);
    if (outstanding.exists(tag)) fail($sformatf("tag %0d did not complete", tag));
  endtask

  function automatic int order_of(input int unsigned tag);
    foreach (completion_order[i]) if (completion_order[i] == tag) return i;
    return -1;
  endfunction

  task automatic migrate(input int ctx, input int cq);
    contexts[ctx].area_a = alloc(AreaBytes, 4096);
    contexts[ctx].area_b = alloc(AreaBytes, 4096);
    post_cmd(CmdMigrate, ctx, cq);
  endtask

  // a job whose record was dropped still ran, so the shadow takes its effect; the caller
  // compares once the context's last such job is applied
  function automatic void settle_lost(input int unsigned tag, input bit check);
    job_t job = outstanding[tag];
    int unsigned desc[16];
    int unsigned expected[4];
    void'(run_model(job, int'(prof_current[job.slot]), expected));
    if (check) compare_heads(job, 1'b1);
    jobs_checked++;
    void'(tb_top.mon.claim_descriptor(job.ring, job.index));
    outstanding.delete(tag);
    for (int i = 0; i < ctx_jobs[job.ctx].size(); i++)
    if (ctx_jobs[job.ctx][i] == tag) begin
      ctx_jobs[job.ctx].delete(i);
      break;
    end
  endfunction

  // closing checks shared by every test
  task automatic finish(input string name);
    int unsigned unclaimed = tb_top.mon.unclaimed_descriptors();
    if (unclaimed != 0) fail($sformatf("%0d fetched descriptors have no record", unclaimed));
    if (outstanding.size() != 0) fail($sformatf("%0d jobs without a record", outstanding.size()));
    if (jobs_checked == 0) fail("no job was checked");
    $display(
        "%s: %0d records, %0d checked, %0d failed, %0d aborted, %0d unchecked, %0d words compared",
        name, records_seen, jobs_checked, jobs_failed, jobs_aborted, jobs_unchecked,
        words_compared);
    $display("%s: %0d table-entry writes checked for their selected areas", name,
             tb_top.mon.table_checks);
    if (tb_top.mon.guarded_page.size() != 0) begin
      $display("%s: %0d writes into rings checked against the areas their entries name", name,
               tb_top.mon.guard_checks);
      if (tb_top.mon.guard_checks == 0) fail("no write into a ring was checked");
    end
    $display("%s: record order of %0d records checked against %0d older entries", name,
             tb_top.tests_stress.board.records_ordered, tb_top.tests_stress.board.older_checked);
    $display("%s: read busy %0d, write busy %0d of %0d cycles", name, tb_top.mem.r_busy_cycles,
             tb_top.mem.w_busy_cycles, tb_top.mem.stat_cycles);
    tb_top.fetch_mon.report(name);
    if (pairs_queued != 0)
      $display("%s: %0d pairs, %0d across the wrap, %0d split, %0d output scale beats checked",
               name, pairs_queued, pairs_wrapped, pairs_split, tb_top.mon.scale_beats);
    if (errors == 0 && mismatches == 0 && tb_top.mon.violations == 0 &&
        tb_top.fetch_mon.violations == 0 && tb_top.mem.protocol_errors == 0 &&
        tb_top.axil.errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%s: %0d errors, %0d mismatches, %0d monitor violations, %0d protocol errors",
             name, errors, mismatches, tb_top.mon.violations + tb_top.fetch_mon.violations,
             tb_top.mem.protocol_errors);
    end
  endtask

endmodule

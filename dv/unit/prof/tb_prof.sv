module tb_prof;
  import mel_pkg::*;

  localparam mel_cfg_t CFG = MEL_CFG_DEFAULT;
  localparam int unsigned Slots = MEL_NUM_SLOTS;
  localparam int unsigned MaxJobs = CFG.num_jobs;
  localparam int unsigned TableWords = 192;
  localparam int unsigned RetireLimit = 32;

  logic clk = 1'b0;
  logic rst_n;
  longint unsigned cycle = 0;
  longint unsigned watchdog = 400000;
  int unsigned errors = 0;
  string test_name = "random";

  always #5 clk = ~clk;

  // dut ports
  logic profw_valid;
  mel_profw_t profw;
  logic commit_valid;
  logic [MEL_SLOT_W-1:0] commit_slot;
  mel_prof_status_t status[MEL_NUM_SLOTS];
  mel_prof_params_t staging[MEL_NUM_SLOTS];
  logic acq_valid;
  logic [MEL_SLOT_W-1:0] acq_slot;
  mel_prof_acq_t acq;
  logic rel_valid;
  logic [MEL_BUF_W-1:0] rel_buf;
  mel_prof_params_t params[MEL_NUM_BUFS];
  logic tbl_rd_valid;
  logic [MEL_BUF_W-1:0] tbl_rd_buf;
  logic [5:0] tbl_rd_seg;
  logic [95:0] tbl_rd_data;

  mel_prof #(
      .CFG(CFG)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .profw_valid (profw_valid),
      .profw       (profw),
      .commit_valid(commit_valid),
      .commit_slot (commit_slot),
      .status      (status),
      .staging     (staging),
      .acq_valid   (acq_valid),
      .acq_slot    (acq_slot),
      .acq         (acq),
      .rel_valid   (rel_valid),
      .rel_buf     (rel_buf),
      .params      (params),
      .tbl_rd_valid(tbl_rd_valid),
      .tbl_rd_buf  (tbl_rd_buf),
      .tbl_rd_seg  (tbl_rd_seg),
      .tbl_rd_data (tbl_rd_data)
  );

  // profile content as the host wrote it
  typedef struct {
    bit [9:0]  param0;
    bit [31:0] eps;
    bit        param0_known;
    bit        eps_known;
    bit [31:0] table_words[TableWords];
    bit        table_written[TableWords];
  } content_t;

  // slot model at version level
  typedef struct {
    int unsigned version;
    content_t    current;
    bit          has_pending;
    content_t    pending;
    int unsigned old_version;
    int unsigned superseded;
    content_t    stage;
    int unsigned drained_cycles;
  } slot_t;

  typedef struct {
    int unsigned slot;
    int unsigned version;
    bit [MEL_BUF_W-1:0] buf_idx;
  } job_t;

  slot_t slots[Slots];
  job_t jobs[$];
  content_t version_content[Slots][int unsigned];
  bit [MEL_BUF_W-1:0] version_buf[int unsigned][int unsigned];

  function automatic void fail(input string msg);
    errors++;
    $display("TEST FAILED: cycle %0d: %s", cycle, msg);
    $error("%s", msg);
  endfunction

  function automatic void model_reset();
    foreach (slots[s]) begin
      content_t empty;
      empty.param0 = '0;
      empty.eps = '0;
      empty.param0_known = 1'b0;
      empty.eps_known = 1'b0;
      foreach (empty.table_words[i]) begin
        empty.table_words[i]   = '0;
        empty.table_written[i] = 1'b0;
      end
      slots[s].version = 0;
      slots[s].current = empty;
      slots[s].has_pending = 1'b0;
      slots[s].pending = empty;
      slots[s].old_version = 0;
      slots[s].superseded = 0;
      slots[s].stage = empty;
      slots[s].drained_cycles = 0;
    end
    jobs.delete();
    version_buf.delete();
  endfunction

  function automatic int unsigned holders(input int unsigned slot, input int unsigned version);
    int unsigned n = 0;
    if (version == 0) return 0;
    foreach (jobs[j]) if (jobs[j].slot == slot && jobs[j].version == version) n++;
    return n;
  endfunction

  function automatic bit [9:0] param0_bits(input mel_prof_params_t p);
    return {p.fp8_out, p.fp8_in, p.round_tz, p.norm_en, p.gating, p.fmap, 1'b0, p.dim128};
  endfunction

  function automatic bit [9:0] param0_mask(input bit [31:0] data);
    return {data[9:4], data[3:2], 1'b0, data[0]};
  endfunction

  // cycle and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  task automatic idle_inputs();
    profw_valid  = 1'b0;
    profw        = '0;
    commit_valid = 1'b0;
    commit_slot  = '0;
    acq_valid    = 1'b0;
    acq_slot     = '0;
    rel_valid    = 1'b0;
    rel_buf      = '0;
    tbl_rd_valid = 1'b0;
    tbl_rd_buf   = '0;
    tbl_rd_seg   = '0;
  endtask

  // registered state against the model, once per cycle before new stimulus
  task automatic check_status();
    for (int s = 0; s < Slots; s++) begin
      if (status[s].version != slots[s].version) begin
        if (status[s].version == slots[s].version + 1 && slots[s].has_pending) begin
          int unsigned left = holders(s, slots[s].old_version);
          if (left != 0)
            fail($sformatf(
                 "slot %0d retired with %0d jobs on old version %0d", s, left, slots[s].old_version
                 ));
          slots[s].old_version = slots[s].version;
          slots[s].version++;
          slots[s].current = slots[s].pending;
          slots[s].has_pending = 1'b0;
          slots[s].drained_cycles = 0;
        end else begin
          fail($sformatf(
               "slot %0d version %0d, expected %0d", s, status[s].version, slots[s].version));
          slots[s].version = status[s].version;
        end
      end
      if (status[s].pending != slots[s].has_pending)
        fail($sformatf(
             "slot %0d pending %0d, expected %0d", s, status[s].pending, slots[s].has_pending));
      if (status[s].committed != (slots[s].version != 0))
        fail($sformatf("slot %0d committed flag %0d", s, status[s].committed));
      if (status[s].superseded != 4'(slots[s].superseded > 15 ? 15 : slots[s].superseded))
        fail($sformatf(
             "slot %0d superseded %0d, expected %0d", s, status[s].superseded, slots[s].superseded
             ));
      if (status[s].old_count != 8'(holders(s, slots[s].old_version)))
        fail($sformatf(
             "slot %0d old count %0d, expected %0d",
             s,
             status[s].old_count,
             holders(
                 s, slots[s].old_version
             )
             ));
      if (slots[s].has_pending && holders(s, slots[s].old_version) == 0) begin
        slots[s].drained_cycles++;
        if (slots[s].drained_cycles > RetireLimit)
          fail($sformatf(
               "slot %0d pending commit not retired %0d cycles after the drain",
               s,
               slots[s].drained_cycles
               ));
      end
    end
  endtask

  // one cycle of stimulus, with the same-cycle answer checked before the edge
  task automatic step(input bit do_write, input int w_slot, input int kind, input int index,
                      input bit [31:0] data, input bit do_commit, input int c_slot,
                      input bit do_acq, input int a_slot, input int rel_job, input bit do_tbl,
                      input int t_job, input int t_seg);
    job_t taken;
    bit took = 1'b0;
    bit [95:0] tbl_expect;
    bit [2:0] tbl_known;
    @(negedge clk);
    check_status();
    idle_inputs();
    if (do_write) begin
      profw_valid = 1'b1;
      profw.slot  = MEL_SLOT_W'(w_slot);
      profw.kind  = mel_profw_kind_e'(kind);
      profw.index = 8'(index);
      profw.data  = data;
    end
    if (do_commit) begin
      commit_valid = 1'b1;
      commit_slot  = MEL_SLOT_W'(c_slot);
    end
    if (do_acq) begin
      acq_valid = 1'b1;
      acq_slot  = MEL_SLOT_W'(a_slot);
    end
    if (rel_job >= 0) begin
      rel_valid = 1'b1;
      rel_buf   = jobs[rel_job].buf_idx;
    end
    if (do_tbl) begin
      tbl_rd_valid = 1'b1;
      tbl_rd_buf   = jobs[t_job].buf_idx;
      tbl_rd_seg   = 6'(t_seg);
      for (int c = 0; c < 3; c++) begin
        content_t held = version_content[jobs[t_job].slot][jobs[t_job].version];
        tbl_known[c] = 1'b0;
        tbl_expect[32*c+:32] = '0;
        if (held.table_written[3*t_seg+c]) begin
          tbl_known[c] = 1'b1;
          tbl_expect[32*c+:32] = held.table_words[3*t_seg+c];
        end
      end
    end
    #1;
    if (do_acq) begin
      slot_t m = slots[a_slot];
      if (acq.committed != (m.version != 0))
        fail($sformatf("acq slot %0d committed %0d", a_slot, acq.committed));
      if (m.version != 0) begin
        if (acq.version != MEL_VER_W'(m.version))
          fail($sformatf("acq slot %0d version %0d, expected %0d", a_slot, acq.version, m.version));
        if (m.current.param0_known && param0_bits(acq.params) != m.current.param0)
          fail($sformatf(
               "acq slot %0d version %0d param0 %h, expected %h",
               a_slot,
               m.version,
               param0_bits(
                   acq.params
               ),
               m.current.param0
               ));
        if (m.current.eps_known && acq.params.eps != m.current.eps)
          fail($sformatf(
               "acq slot %0d version %0d eps %h, expected %h",
               a_slot,
               m.version,
               acq.params.eps,
               m.current.eps
               ));
        if (params[acq.buf_idx] != acq.params)
          fail($sformatf("params of buffer %0d differ from the acquired ones", acq.buf_idx));
        if (32'(acq.buf_idx) / 4 != a_slot)
          fail($sformatf("acq slot %0d names buffer %0d", a_slot, acq.buf_idx));
        foreach (jobs[j])
        if (jobs[j].slot == a_slot && jobs[j].version != m.version &&
              jobs[j].buf_idx == acq.buf_idx)
          fail($sformatf(
               "slot %0d versions %0d and %0d share buffer %0d",
               a_slot,
               jobs[j].version,
               m.version,
               acq.buf_idx
               ));
        taken.slot = a_slot;
        taken.version = m.version;
        taken.buf_idx = acq.buf_idx;
        took = 1'b1;
      end
    end
    @(posedge clk);
    #1;
    if (do_tbl) begin
      for (int c = 0; c < 3; c++)
      if (tbl_known[c] && tbl_rd_data[32*c+:32] != tbl_expect[32*c+:32])
        fail($sformatf(
             "table buffer %0d segment %0d word %0d reads %h, expected %h",
             tbl_rd_buf,
             t_seg,
             c,
             tbl_rd_data[32*c+:32],
             tbl_expect[32*c+:32]
             ));
    end

    // model update for the events of this edge
    if (rel_job >= 0) jobs.delete(rel_job);
    if (took) jobs.push_back(taken);
    if (do_write) begin
      if (kind == 0) begin
        slots[w_slot].stage.param0 = param0_mask(data);
        slots[w_slot].stage.param0_known = 1'b1;
      end else if (kind == 1) begin
        slots[w_slot].stage.eps = data;
        slots[w_slot].stage.eps_known = 1'b1;
      end else if (index < TableWords) begin
        slots[w_slot].stage.table_words[index]   = data;
        slots[w_slot].stage.table_written[index] = 1'b1;
      end
    end
    if (do_commit) begin
      if (slots[c_slot].has_pending) slots[c_slot].superseded++;
      slots[c_slot].pending = slots[c_slot].stage;
      slots[c_slot].has_pending = 1'b1;
      slots[c_slot].drained_cycles = 0;
      version_content[c_slot][slots[c_slot].version+1] = slots[c_slot].stage;
      // stale contents afterwards, so only rewritten fields are known
      slots[c_slot].stage.param0_known = 1'b0;
      slots[c_slot].stage.eps_known = 1'b0;
      foreach (slots[c_slot].stage.table_written[i]) slots[c_slot].stage.table_written[i] = 1'b0;
    end
  endtask

  task automatic quiet(input int n);
    repeat (n) step(0, 0, 0, 0, 0, 0, 0, 0, 0, -1, 0, 0, 0);
  endtask

  task automatic write_profile(input int slot, input bit [31:0] param0, input bit [31:0] eps,
                               input bit with_table);
    step(1, slot, 0, 0, param0, 0, 0, 0, 0, -1, 0, 0, 0);
    step(1, slot, 1, 0, eps, 0, 0, 0, 0, -1, 0, 0, 0);
    if (with_table)
      for (int i = 0; i < TableWords; i++) step(1, slot, 2, i, $urandom(), 0, 0, 0, 0, -1, 0, 0, 0);
  endtask

  task automatic commit(input int slot);
    step(0, 0, 0, 0, 0, 1, slot, 0, 0, -1, 0, 0, 0);
  endtask

  task automatic acquire(input int slot);
    step(0, 0, 0, 0, 0, 0, 0, 1, slot, -1, 0, 0, 0);
  endtask

  task automatic release_job(input int job);
    step(0, 0, 0, 0, 0, 0, 0, 0, 0, job, 0, 0, 0);
  endtask

  task automatic do_reset(input bit mid);
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    model_reset();
    foreach (version_content[s]) version_content[s].delete();
    repeat (mid ? 3 : 5) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  task automatic staging_readback(input int slot);
    bit [31:0] p0 = $urandom() & 32'h3FD;
    bit [31:0] eps = $urandom();
    step(1, slot, 0, 0, p0, 0, 0, 0, 0, -1, 0, 0, 0);
    step(1, slot, 1, 0, eps, 0, 0, 0, 0, -1, 0, 0, 0);
    quiet(1);
    if (param0_bits(staging[slot]) != param0_mask(p0) || staging[slot].eps != eps)
      fail($sformatf(
           "slot %0d staging reads %h/%h, expected %h/%h",
           slot,
           param0_bits(
               staging[slot]
           ),
           staging[slot].eps,
           param0_mask(
               p0
           ),
           eps
           ));
  endtask

  // directed: commit, supersede, retire only at count zero and within the limit
  task automatic test_directed();
    write_profile(2, 32'h0000_0045, 32'h3A83_126F, 1'b1);
    commit(2);
    quiet(3);
    if (slots[2].version != 1) fail("first commit did not become current at once");
    for (int i = 0; i < 3; i++) acquire(2);
    staging_readback(2);
    commit(2);
    quiet(3);
    if (slots[2].version != 2) fail("second commit with no old buffer did not retire");
    acquire(2);
    write_profile(2, 32'h0000_0309, 32'h3F80_0000, 1'b1);
    commit(2);
    quiet(100);
    if (slots[2].version != 2 || !slots[2].has_pending) fail("commit retired while held");
    // superseding commits while the old buffer is held
    write_profile(2, 32'h0000_01C1, 32'h3C23_D70A, 1'b0);
    commit(2);
    write_profile(2, 32'h0000_0231, 32'h3DCC_CCCD, 1'b1);
    commit(2);
    quiet(20);
    if (status[2].superseded != 4'd2) fail("superseded count is not 2");
    for (int i = 0; i < 64; i++) step(0, 0, 0, 0, 0, 0, 0, 0, 0, -1, 1, 0, i);
    // the three jobs on version 1 hold the old buffer
    for (int i = 0; i < 3; i++) begin
      if (slots[2].version != 2) fail("commit retired before the last release");
      release_job(0);
      if (i < 2) quiet(10);
    end
    quiet(RetireLimit + 2);
    if (slots[2].version != 3) fail("commit did not retire after the drain");
    if (slots[2].current.eps != 32'h3DCC_CCCD) fail("the retired commit is not the latest one");
    acquire(2);
    for (int i = 0; i < 64; i++) step(0, 0, 0, 0, 0, 0, 0, 0, 0, -1, 1, jobs.size() - 1, i);
    // uncommitted slot gives no reference
    acquire(5);
    if (jobs.size() != 2) fail("acquire of an uncommitted slot took a reference");
  endtask

  // random traffic on every slot
  task automatic test_random(input int cycles, input bit with_reset);
    int reset_at = with_reset ? cycles / 2 : -1;
    for (int n = 0; n < cycles; n++) begin
      bit do_write = $urandom_range(0, 3) == 0;
      int w_slot = $urandom_range(0, Slots - 1);
      int kind = $urandom_range(0, 2);
      int index = $urandom_range(0, 199);
      bit do_commit = $urandom_range(0, 40) == 0;
      int c_slot = $urandom_range(0, Slots - 1);
      bit do_acq = $urandom_range(0, 3) == 0 && jobs.size() < MaxJobs;
      int a_slot = $urandom_range(0, Slots - 1);
      int rel_job = (jobs.size() != 0 && $urandom_range(
          0, 4
      ) == 0) ? $urandom_range(
          0, jobs.size() - 1
      ) : -1;
      bit do_tbl = jobs.size() != 0 && $urandom_range(0, 1) == 0;
      int t_job = jobs.size() != 0 ? $urandom_range(0, jobs.size() - 1) : 0;
      if (n == reset_at) begin
        do_reset(1'b1);
        // an access in the first cycle after reset
        acquire(a_slot);
        write_profile(a_slot, 32'h11, 32'h3F80_0000, 1'b0);
        commit(a_slot);
        continue;
      end
      step(do_write, w_slot, kind, index, $urandom(), do_commit, c_slot, do_acq, a_slot, rel_job,
           do_tbl, t_job, $urandom_range(0, 63));
    end
    while (jobs.size() != 0) begin
      release_job(0);
    end
    quiet(RetireLimit + 2);
    foreach (slots[s]) if (slots[s].has_pending) fail($sformatf("slot %0d still pending", s));
  endtask

  // one verdict, since code after $finish can still run in some simulators
  task automatic end_test();
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "test failed");
    end else begin
      $display("TEST PASSED");
      $finish;
    end
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    // a falling edge at the start, so the asynchronous reset also acts from a random state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    idle_inputs();
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    case (test_name)
      "directed": test_directed();
      "random": test_random(20000, 1'b0);
      "reset": test_random(20000, 1'b1);
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    quiet(4);
    end_test();
  end

endmodule

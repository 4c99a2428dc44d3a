module tb_ctx;
  import mel_pkg::*;

  localparam int unsigned Jobs = MEL_CFG_DEFAULT.num_jobs;
  localparam int unsigned Lines = MEL_CACHE_ENTRIES;
  localparam int unsigned MaxCtx = 256;
  localparam logic [63:0] TableBase = 64'h0000_0040_0010_0000;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned DrainCycles = 20000;

  typedef enum int {
    JOB_IDLE,
    JOB_LOOKUP,
    JOB_PINNED,
    JOB_UPDATE,
    JOB_FENCE
  } job_state_e;

  typedef struct {
    int           line;
    int           ctx;
    int           job;
    longint       due;
    bit           beat_sent;
    bit           err;
    logic [511:0] data;
  } rd_pend_t;

  typedef struct {
    int           ctx;
    int           job;
    longint       due;
    bit           err;
    logic [511:0] data;
  } wr_pend_t;

  // clock, reset, cycle count
  logic clk = 1'b0;
  logic rst_n;
  longint cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // dut ports
  mel_ctrl_t ctrl;
  logic lookup_valid;
  logic lookup_ready;
  mel_ctx_lookup_t lookup;
  logic lookup_rsp_valid;
  mel_ctx_lookup_rsp_t lookup_rsp;
  logic [MEL_CSLOT_W-1:0] read_cslot;
  mel_ctx_fields_t read_fields;
  logic read_valid;
  logic ctxu_valid;
  logic ctxu_ready;
  mel_ctxu_t ctxu;
  logic ctxu_rsp_valid;
  mel_ctxu_rsp_t ctxu_rsp;
  logic unpin_valid;
  logic [MEL_CSLOT_W-1:0] unpin_cslot;
  logic rd_req_valid;
  logic rd_req_ready;
  mel_rd_req_t rd_req;
  logic rd_beat_valid;
  mel_rd_beat_t rd_beat;
  logic rd_done_valid;
  mel_rd_done_t rd_done;
  logic wr_req_valid;
  logic wr_req_ready;
  mel_wr_req_t wr_req;
  logic wr_data_valid;
  logic wr_data_ready;
  mel_wr_data_t wr_data;
  logic bevt_valid;
  mel_wr_bevt_t bevt;
  logic idle;

  mel_ctx dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl),
      .lookup_valid(lookup_valid),
      .lookup_ready(lookup_ready),
      .lookup(lookup),
      .lookup_rsp_valid(lookup_rsp_valid),
      .lookup_rsp(lookup_rsp),
      .read_cslot(read_cslot),
      .read_fields(read_fields),
      .read_valid(read_valid),
      .ctxu_valid(ctxu_valid),
      .ctxu_ready(ctxu_ready),
      .ctxu(ctxu),
      .ctxu_rsp_valid(ctxu_rsp_valid),
      .ctxu_rsp(ctxu_rsp),
      .unpin_valid(unpin_valid),
      .unpin_cslot(unpin_cslot),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req(rd_req),
      .rd_beat_valid(rd_beat_valid),
      .rd_beat(rd_beat),
      .rd_done_valid(rd_done_valid),
      .rd_done(rd_done),
      .wr_req_valid(wr_req_valid),
      .wr_req_ready(wr_req_ready),
      .wr_req(wr_req),
      .wr_data_valid(wr_data_valid),
      .wr_data_ready(wr_data_ready),
      .wr_data(wr_data),
      .bevt_valid(bevt_valid),
      .bevt(bevt),
      .idle(idle)
  );

  // knobs
  string test_name = "random";
  int num_ctx = 96;
  int run_cycles = 20000;
  int resets = 0;
  int ready_pct = 75;
  int rd_lat_max = 24;
  int wr_lat_max = 24;
  int rd_err_pct = 4;
  int wr_err_pct = 4;
  int lookup_pct = 40;
  int ctxu_pct = 20;
  int unpin_pct = 25;
  int refill_pct = 5;
  int refill_all_pct = 1;
  int foreign_pct = 20;
  bit traffic_on = 1'b0;
  int hold_rd_ctx = -1;
  int hold_b_ctx = -1;
  int force_rd_err_ctx = -1;
  int force_wr_err_ctx = -1;
  int check_job = -1;
  int line_checks = 0;

  // table memory and its outstanding transactions
  mel_ctx_entry_t mem[MaxCtx];
  rd_pend_t rd_pend[$];
  wr_pend_t wr_wait_data[$];
  wr_pend_t wr_pend[$];

  // reference model
  mel_ctx_fields_t view[MaxCtx];
  int ctx_writes[MaxCtx];
  int ctx_reads[MaxCtx];
  longint ctx_err_cycle[MaxCtx];
  longint ctx_dirty_cycle[MaxCtx];
  longint ctx_fence_cycle[MaxCtx];

  int line_ctx[Lines];
  int line_pins[Lines];
  bit line_lost[Lines];
  bit line_reading[Lines];
  int line_refills[Lines];
  int fences_in_flight;
  int line_done_count[Lines];
  longint line_fill_cycle[Lines];

  job_state_e job_state[Jobs];
  int job_ctx[Jobs];
  int job_line[Jobs];
  longint job_fire_cycle[Jobs];
  mel_ctxu_op_e job_op[Jobs];
  mel_ctx_fields_t job_expect[Jobs];
  bit job_skip[Jobs];
  bit job_b_seen[Jobs];
  bit job_b_err[Jobs];
  bit job_refill_seen[Jobs];
  bit job_refill_err[Jobs];
  bit job_fence_lines[Jobs][Lines];
  int job_fence_count[Jobs][Lines];
  bit job_fence_err[Jobs];
  int job_dirty[Jobs][$];
  bit job_unpin_queued[Jobs];

  // request queues for the driver
  mel_ctx_lookup_t lookup_q[$];
  mel_ctxu_t ctxu_q[$];
  int unpin_q[$];

  // counters
  int lookups_done = 0;
  int lookup_errs = 0;
  int updates_done = 0;
  int update_errs = 0;
  int refills_done = 0;
  int fences_done = 0;
  int evictions = 0;

  function automatic void fail(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  function automatic mel_ctx_fields_t random_fields();
    mel_ctx_fields_t fields;
    fields.area_a       = {$urandom(), $urandom()} & ~64'hfff;
    fields.area_b       = {$urandom(), $urandom()} & ~64'hfff;
    fields.select       = $urandom();
    fields.fresh        = $urandom();
    fields.state        = mel_ctx_state_e'($urandom_range(3));
    fields.head_count   = 6'($urandom_range(32, 1));
    fields.dim128       = 1'($urandom());
    fields.fault_code   = 8'($urandom());
    fields.host_tag     = $urandom();
    fields.commit_count = $urandom_range(1000);
    return fields;
  endfunction

  function automatic mel_ctx_entry_t pack(input mel_ctx_fields_t fields);
    mel_ctx_entry_t entry;
    entry              = '0;
    entry.area_a       = fields.area_a;
    entry.area_b       = fields.area_b;
    entry.select       = fields.select;
    entry.fresh        = fields.fresh;
    entry.state        = fields.state;
    entry.head_count   = fields.head_count;
    entry.dim128       = fields.dim128;
    entry.fault_code   = fields.fault_code;
    entry.host_tag     = fields.host_tag;
    entry.commit_count = fields.commit_count;
    return entry;
  endfunction

  function automatic mel_ctx_fields_t unpack(input mel_ctx_entry_t entry);
    mel_ctx_fields_t fields;
    fields.area_a       = entry.area_a;
    fields.area_b       = entry.area_b;
    fields.select       = entry.select;
    fields.fresh        = entry.fresh;
    fields.state        = entry.state;
    fields.head_count   = entry.head_count;
    fields.dim128       = entry.dim128;
    fields.fault_code   = entry.fault_code;
    fields.host_tag     = entry.host_tag;
    fields.commit_count = entry.commit_count;
    return fields;
  endfunction

  function automatic int addr_ctx(input logic [63:0] addr);
    logic [63:0] offset;
    offset = addr - TableBase;
    if (addr[5:0] != 0 || addr < TableBase || offset[63:6] >= 64'(num_ctx)) begin
      fail($sformatf("table address %h outside the table", addr));
      return 0;
    end
    return int'(offset[63:6]);
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  // model reset, memory contents kept
  function automatic void model_reset();
    rd_pend.delete();
    wr_wait_data.delete();
    wr_pend.delete();
    lookup_q.delete();
    ctxu_q.delete();
    unpin_q.delete();
    for (int ctx = 0; ctx < MaxCtx; ctx++) begin
      ctx_writes[ctx] = 0;
      ctx_reads[ctx] = 0;
      ctx_err_cycle[ctx] = -1;
      ctx_dirty_cycle[ctx] = -1;
      ctx_fence_cycle[ctx] = -1;
    end
    for (int line = 0; line < Lines; line++) begin
      line_ctx[line] = -1;
      line_pins[line] = 0;
      line_lost[line] = 1'b0;
      line_reading[line] = 1'b0;
      line_done_count[line] = 0;
      line_fill_cycle[line] = -1;
      line_refills[line] = 0;
    end
    fences_in_flight = 0;
    for (int job = 0; job < Jobs; job++) begin
      job_state[job] = JOB_IDLE;
      job_unpin_queued[job] = 1'b0;
      job_dirty[job].delete();
    end
  endfunction

  // request makers
  function automatic void queue_lookup(input int job, input int ctx);
    mel_ctx_lookup_t request;
    request.ctx = MEL_CTX_W'(ctx);
    request.job = MEL_JOB_W'(job);
    job_state[job] = JOB_LOOKUP;
    job_ctx[job] = ctx;
    lookup_q.push_back(request);
  endfunction

  function automatic void queue_update(input int job, input mel_ctxu_op_e op);
    mel_ctxu_t request;
    request            = '0;
    request.op         = op;
    request.cslot      = MEL_CSLOT_W'(job_line[job]);
    request.job        = MEL_JOB_W'(job);
    request.head_mask  = $urandom();
    request.host_tag   = $urandom();
    request.fault_code = mel_err_e'($urandom_range(8'h16, 8'h10));
    request.fields     = random_fields();
    job_state[job]     = (op == MEL_CTXU_REFILL_ALL) ? JOB_FENCE : JOB_UPDATE;
    job_op[job]        = op;
    ctxu_q.push_back(request);
  endfunction

  function automatic void queue_unpin(input int job);
    job_unpin_queued[job] = 1'b1;
    unpin_q.push_back(job);
  endfunction

  // The host changes a table entry only with no transfer of it in flight, and then
  // invalidates it.
  function automatic bit host_may_change(input int ctx);
    return ctx_writes[ctx] == 0 && ctx_reads[ctx] == 0;
  endfunction

  function automatic void host_change(input int job, input int ctx);
    mem[ctx] = pack(random_fields());
    ctx_dirty_cycle[ctx] = cycle;
    job_dirty[job].push_back(ctx);
  endfunction

  // random stimulus
  function automatic void random_requests();
    int job;
    job = $urandom_range(Jobs - 1);
    if (lookup_q.size() == 0 && chance(lookup_pct) && job_state[job] == JOB_IDLE) begin
      queue_lookup(job, $urandom_range(num_ctx - 1));
    end
    job = $urandom_range(Jobs - 1);
    if (ctxu_q.size() == 0 && chance(ctxu_pct)) begin
      if (job_state[job] == JOB_PINNED && !job_unpin_queued[job]) begin
        int pick;
        pick = $urandom_range(99);
        if (pick < refill_pct) begin
          if (host_may_change(job_ctx[job]) && !line_lost[job_line[job]]) begin
            host_change(job, job_ctx[job]);
          end
          queue_update(job, MEL_CTXU_REFILL);
        end else if (pick < 50) begin
          queue_update(job, MEL_CTXU_COMMIT);
        end else if (pick < 75) begin
          queue_update(job, MEL_CTXU_FAULT);
        end else begin
          queue_update(job, MEL_CTXU_WRITE);
        end
      end else if (job_state[job] == JOB_IDLE && chance(refill_all_pct)) begin
        for (int count = 0; count < 3; count++) begin
          int ctx;
          ctx = $urandom_range(num_ctx - 1);
          if (host_may_change(ctx)) begin
            host_change(job, ctx);
          end
        end
        queue_update(job, MEL_CTXU_REFILL_ALL);
      end
    end
    job = $urandom_range(Jobs - 1);
    if (chance(unpin_pct) && job_state[job] == JOB_PINNED && !job_unpin_queued[job]) begin
      queue_unpin(job);
    end
  endfunction

  // drive one cycle of inputs
  bit lookup_fired;
  bit ctxu_fired;
  int beat_index;
  int done_index;
  int bevt_index;

  task automatic drive();
    if (lookup_fired) begin
      lookup_valid = 1'b0;
    end
    if (ctxu_fired) begin
      ctxu_valid = 1'b0;
    end
    if (traffic_on) begin
      random_requests();
    end
    if (!lookup_valid && lookup_q.size() != 0) begin
      lookup_valid = 1'b1;
      lookup = lookup_q.pop_front();
    end
    if (!ctxu_valid && ctxu_q.size() != 0) begin
      ctxu_valid = 1'b1;
      ctxu = ctxu_q.pop_front();
    end
    unpin_valid = 1'b0;
    if (unpin_q.size() != 0) begin
      int job;
      job = unpin_q.pop_front();
      unpin_valid = 1'b1;
      unpin_cslot = MEL_CSLOT_W'(job_line[job]);
    end

    // check port, on some pinned job
    begin
      int job;
      job = (check_job >= 0) ? check_job : $urandom_range(Jobs - 1);
      read_cslot = (job_state[job] == JOB_PINNED || job_state[job] == JOB_UPDATE) ?
          MEL_CSLOT_W'(job_line[job]) : MEL_CSLOT_W'($urandom());
    end

    rd_req_ready = chance(ready_pct);
    wr_req_ready = chance(ready_pct);
    wr_data_ready = chance(ready_pct);

    // read returns, in any order
    rd_beat_valid = 1'b0;
    rd_beat = '0;
    beat_index = -1;
    for (int index = 0; index < rd_pend.size(); index++) begin
      if (!rd_pend[index].beat_sent && rd_pend[index].due <= cycle &&
          rd_pend[index].ctx != hold_rd_ctx && (beat_index < 0 || chance(
              50
          ))) begin
        beat_index = index;
      end
    end
    if (beat_index >= 0) begin
      rd_pend[beat_index].data = mem[rd_pend[beat_index].ctx];
      rd_pend[beat_index].err = chance(rd_err_pct) || (rd_pend[beat_index].ctx == force_rd_err_ctx);
      rd_beat_valid = 1'b1;
      rd_beat.dst = MEL_RD_CTXE;
      rd_beat.dst_idx = MEL_DSTIDX_W'(rd_pend[beat_index].line);
      rd_beat.err = rd_pend[beat_index].err;
      rd_beat.data = rd_pend[beat_index].err ? 512'(0) : rd_pend[beat_index].data;
    end else if (chance(foreign_pct)) begin
      rd_beat_valid = 1'b1;
      rd_beat.dst = chance(50) ? MEL_RD_STATE : MEL_RD_TOKEN;
      rd_beat.dst_idx = MEL_DSTIDX_W'($urandom());
      rd_beat.data = {16{$urandom()}};
    end

    rd_done_valid = 1'b0;
    rd_done = '0;
    done_index = -1;
    for (int index = 0; index < rd_pend.size(); index++) begin
      if (rd_pend[index].beat_sent && rd_pend[index].due <= cycle && index != beat_index &&
          (done_index < 0 || chance(
              50
          ))) begin
        done_index = index;
      end
    end
    if (done_index >= 0) begin
      rd_done_valid = 1'b1;
      rd_done.dst = MEL_RD_CTXE;
      rd_done.dst_idx = MEL_DSTIDX_W'(rd_pend[done_index].line);
      rd_done.job = MEL_JOB_W'(rd_pend[done_index].job);
      rd_done.err = rd_pend[done_index].err;
      rd_done.resp = rd_pend[done_index].err ? MEL_RESP_SLVERR : MEL_RESP_OKAY;
    end else if (chance(foreign_pct)) begin
      rd_done_valid = 1'b1;
      rd_done.dst = chance(50) ? MEL_RD_DESC : MEL_RD_ZNORM;
      rd_done.dst_idx = MEL_DSTIDX_W'($urandom());
      rd_done.err = 1'($urandom());
    end

    // write responses, in any order
    bevt_valid = 1'b0;
    bevt = '0;
    bevt_index = -1;
    for (int index = 0; index < wr_pend.size(); index++) begin
      if (wr_pend[index].due <= cycle && wr_pend[index].ctx != hold_b_ctx &&
          (bevt_index < 0 || chance(
              50
          ))) begin
        bevt_index = index;
      end
    end
    if (bevt_index >= 0) begin
      bevt_valid = 1'b1;
      bevt.src   = MEL_WR_TABLE;
      bevt.job   = MEL_JOB_W'(wr_pend[bevt_index].job);
      bevt.last  = 1'b1;
      bevt.err   = wr_pend[bevt_index].err;
      bevt.resp  = wr_pend[bevt_index].err ? MEL_RESP_SLVERR : MEL_RESP_OKAY;
    end else if (chance(foreign_pct)) begin
      bevt_valid = 1'b1;
      bevt.src   = chance(50) ? MEL_WR_SPILL : MEL_WR_REC;
      bevt.job   = MEL_JOB_W'($urandom());
      bevt.last  = 1'($urandom());
      bevt.err   = 1'($urandom());
    end
  endtask

  // what the dut shows before this edge
  function automatic void check_outputs();
    int line;
    line = int'(read_cslot);
    for (int job = 0; job < Jobs; job++) begin
      if ((job_state[job] == JOB_PINNED || job_state[job] == JOB_UPDATE) && job_line[job] == line &&
          !line_reading[line]) begin
        if (line_lost[line]) begin
          if (read_valid) begin
            fail($sformatf("line %0d valid after its fill failed", line));
          end
        end else if (!read_valid && (line_refills[line] != 0 || fences_in_flight != 0)) begin
          // refill not issued yet
        end else if (!read_valid) begin
          fail($sformatf("pinned line %0d (ctx %0d) not valid", line, job_ctx[job]));
        end else begin
          line_checks++;
          if (read_fields !== view[job_ctx[job]]) begin
            fail($sformatf(
                 "line %0d ctx %0d: cached %p, expected %p",
                 line,
                 job_ctx[job],
                 read_fields,
                 view[job_ctx[job]]
                 ));
          end
        end
        break;
      end
    end
    if (idle && (rd_pend.size() != 0 || wr_pend.size() != 0 || wr_wait_data.size() != 0)) begin
      fail("idle with table transfers outstanding");
    end
  endfunction

  function automatic void on_lookup_rsp();
    int job;
    int line;
    int ctx;
    job  = int'(lookup_rsp.job);
    line = int'(lookup_rsp.cslot);
    if (job >= Jobs || job_state[job] != JOB_LOOKUP) begin
      fail($sformatf("lookup answer for job %0d that has no lookup", job));
      return;
    end
    ctx = job_ctx[job];
    lookups_done++;
    if (lookup_rsp.err) begin
      lookup_errs++;
      if (ctx_err_cycle[ctx] < job_fire_cycle[job]) begin
        fail($sformatf("lookup of ctx %0d answered err with no failed fill", ctx));
      end
      job_state[job] = JOB_IDLE;
      return;
    end
    if (line_ctx[line] != ctx || line_lost[line]) begin
      fail($sformatf(
           "lookup of ctx %0d answered line %0d, which holds ctx %0d", ctx, line, line_ctx[line]));
    end
    if (ctx_fence_cycle[ctx] > ctx_dirty_cycle[ctx] && ctx_dirty_cycle[ctx] >= 0 &&
        line_fill_cycle[line] < ctx_dirty_cycle[ctx]) begin
      fail($sformatf("ctx %0d answered from a line filled before its invalidation", ctx));
    end
    for (int other = 0; other < Jobs; other++) begin
      if ((job_state[other] == JOB_PINNED || job_state[other] == JOB_UPDATE) &&
          !line_lost[job_line[other]]) begin
        if (job_ctx[other] == ctx && job_line[other] != line) begin
          fail($sformatf("ctx %0d pinned in lines %0d and %0d", ctx, line, job_line[other]));
        end
        if (job_ctx[other] != ctx && job_line[other] == line) begin
          fail($sformatf("line %0d pinned for ctx %0d and %0d", line, ctx, job_ctx[other]));
        end
      end
    end
    job_line[job] = line;
    job_state[job] = JOB_PINNED;
    job_unpin_queued[job] = 1'b0;
    line_pins[line]++;
  endfunction

  function automatic void on_ctxu_fire();
    int job;
    int line;
    int ctx;
    job = int'(ctxu.job);
    line = int'(ctxu.cslot);
    ctx = job_ctx[job];
    job_b_seen[job] = 1'b0;
    job_refill_seen[job] = 1'b0;
    job_fence_err[job] = 1'b0;
    job_skip[job] = line_lost[line];
    case (ctxu.op)
      MEL_CTXU_COMMIT, MEL_CTXU_FAULT, MEL_CTXU_WRITE: begin
        if (!job_skip[job] && (ctx_writes[ctx] != 0 || line_reading[line])) begin
          fail($sformatf("update of ctx %0d taken with a transfer of it in flight", ctx));
        end
        job_expect[job] = view[ctx];
        if (ctxu.op == MEL_CTXU_COMMIT) begin
          job_expect[job].select = view[ctx].select ^ ctxu.head_mask;
          job_expect[job].fresh = view[ctx].fresh & ~ctxu.head_mask;
          job_expect[job].host_tag = ctxu.host_tag;
          job_expect[job].commit_count = view[ctx].commit_count + 1;
        end else if (ctxu.op == MEL_CTXU_FAULT) begin
          job_expect[job].state = MEL_CTX_FAULTED;
          job_expect[job].fault_code = ctxu.fault_code;
        end else begin
          job_expect[job] = ctxu.fields;
        end
        if (!job_skip[job]) begin
          ctx_writes[ctx]++;
        end
      end
      MEL_CTXU_REFILL: begin
        if (ctx_writes[ctx] != 0) begin
          fail($sformatf("refill of ctx %0d taken with a write of it in flight", ctx));
        end
        line_refills[line]++;
      end
      default: begin
        fences_in_flight++;
        for (int index = 0; index < Lines; index++) begin
          job_fence_lines[job][index] = line_pins[index] != 0 && !line_lost[index];
          job_fence_count[job][index] = line_done_count[index];
        end
      end
    endcase
  endfunction

  function automatic void on_ctxu_rsp();
    int job;
    int ctx;
    job = int'(ctxu_rsp.job);
    if (job >= Jobs || !(job_state[job] inside {JOB_UPDATE, JOB_FENCE})) begin
      fail($sformatf("update answer for job %0d that has no update", job));
      return;
    end
    ctx = job_ctx[job];
    updates_done++;
    if (ctxu_rsp.err) begin
      update_errs++;
    end
    case (job_op[job])
      MEL_CTXU_COMMIT, MEL_CTXU_FAULT, MEL_CTXU_WRITE: begin
        if (job_skip[job]) begin
          if (!ctxu_rsp.err) begin
            fail($sformatf("update of lost line answered ok for job %0d", job));
          end
        end else if (!job_b_seen[job]) begin
          fail($sformatf("update answered before its write response, job %0d", job));
        end else if (ctxu_rsp.err != job_b_err[job]) begin
          fail($sformatf(
               "update answer err %0d, write response err %0d, job %0d",
               ctxu_rsp.err,
               job_b_err[job],
               job
               ));
        end
        job_state[job] = JOB_PINNED;
      end
      MEL_CTXU_REFILL: begin
        refills_done++;
        line_refills[job_line[job]]--;
        if (!job_skip[job] && !job_refill_seen[job]) begin
          fail($sformatf("refill answered before its read, job %0d", job));
        end else if (ctxu_rsp.err != (job_refill_err[job] && !job_skip[job])) begin
          fail($sformatf("refill answer err %0d, read err %0d", ctxu_rsp.err, job_refill_err[job]));
        end
        if (!ctxu_rsp.err) begin
          for (int index = 0; index < job_dirty[job].size(); index++) begin
            ctx_fence_cycle[job_dirty[job][index]] = cycle;
          end
        end
        job_dirty[job].delete();
        job_state[job] = JOB_PINNED;
      end
      default: begin
        fences_done++;
        fences_in_flight--;
        for (int index = 0; index < Lines; index++) begin
          if (job_fence_lines[job][index] && line_done_count[index] == job_fence_count[job][index])
          begin
            fail($sformatf("refill of all answered before pinned line %0d was read", index));
          end
        end
        if (ctxu_rsp.err && !job_fence_err[job]) begin
          fail("refill of all answered err with no failed read");
        end
        if (!ctxu_rsp.err) begin
          for (int index = 0; index < job_dirty[job].size(); index++) begin
            ctx_fence_cycle[job_dirty[job][index]] = cycle;
          end
        end
        job_dirty[job].delete();
        job_state[job] = JOB_IDLE;
      end
    endcase
  endfunction

  function automatic void on_rd_req();
    int ctx;
    int line;
    ctx  = addr_ctx(rd_req.addr);
    line = int'(rd_req.dst_idx);
    if (rd_req.beats != 1 || rd_req.dst != MEL_RD_CTXE || rd_req.dst_off != 0) begin
      fail($sformatf("bad fill request %p", rd_req));
    end
    if (line_reading[line]) begin
      fail($sformatf("second fill of line %0d while one is in flight", line));
    end
    if (ctx_writes[ctx] != 0) begin
      fail($sformatf("fill of ctx %0d while a write of it is outstanding", ctx));
    end
    if (line_ctx[line] >= 0 && line_ctx[line] != ctx) begin
      evictions++;
      if (line_pins[line] != 0) begin
        fail($sformatf(
             "line %0d (ctx %0d) evicted with %0d pins", line, line_ctx[line], line_pins[line]));
      end
      if (ctx_writes[line_ctx[line]] != 0) begin
        fail($sformatf("line %0d (ctx %0d) evicted with a write outstanding", line, line_ctx[line]
             ));
      end
    end
    // a dropped or failed line may still name this context
    for (int other = 0; other < Lines; other++) begin
      if (line_ctx[other] == ctx) begin
        line_ctx[other] = -1;
      end
    end
    line_ctx[line] = ctx;
    line_lost[line] = 1'b0;
    line_reading[line] = 1'b1;
    ctx_reads[ctx]++;
    rd_pend.push_back('{line: line, ctx: ctx, job: int'(rd_req.job),
                      due: cycle + $urandom_range(rd_lat_max, 1), beat_sent: 1'b0, err: 1'b0,
                      data: '0});
  endfunction

  function automatic void on_rd_done(input int index);
    rd_pend_t read;
    read = rd_pend[index];
    rd_pend.delete(index);
    line_reading[read.line] = 1'b0;
    line_done_count[read.line]++;
    ctx_reads[read.ctx]--;
    for (int job = 0; job < Jobs; job++) begin
      if (job_state[job] == JOB_UPDATE && job_op[job] == MEL_CTXU_REFILL &&
          job_line[job] == read.line) begin
        job_refill_seen[job] = 1'b1;
        job_refill_err[job]  = read.err;
      end
      if (job_state[job] == JOB_FENCE && read.err) begin
        job_fence_err[job] = 1'b1;
      end
    end
    if (read.err) begin
      ctx_err_cycle[read.ctx] = cycle;
      line_lost[read.line] = 1'b1;
    end else begin
      view[read.ctx] = unpack(read.data);
      line_fill_cycle[read.line] = cycle;
    end
  endfunction

  function automatic void on_wr_req();
    int ctx;
    int job;
    ctx = addr_ctx(wr_req.addr);
    job = int'(wr_req.job);
    if (wr_req.beats != 1 || job >= Jobs || job_state[job] != JOB_UPDATE || job_ctx[job] != ctx ||
        job_skip[job]) begin
      fail($sformatf("unexpected table write %p", wr_req));
    end
    if (ctx_reads[ctx] != 0) begin
      fail($sformatf("write of ctx %0d while a fill of it is outstanding", ctx));
    end
    wr_wait_data.push_back('{ctx: ctx, job: job, due: 0, err: 1'b0, data: '0});
  endfunction

  function automatic void on_wr_data();
    wr_pend_t write;
    mel_ctx_entry_t expected;
    if (wr_wait_data.size() == 0) begin
      fail("table write data with no request");
      return;
    end
    write = wr_wait_data.pop_front();
    expected = pack(job_expect[write.job]);
    if (wr_data.data !== expected || wr_data.strb !== '1) begin
      fail($sformatf(
           "table write of ctx %0d: got %h, expected %h", write.ctx, wr_data.data, expected));
    end
    write.data = wr_data.data;
    write.due  = cycle + $urandom_range(wr_lat_max, 1);
    write.err  = chance(wr_err_pct) || (write.ctx == force_wr_err_ctx);
    wr_pend.push_back(write);
  endfunction

  function automatic void on_bevt(input int index);
    wr_pend_t write;
    write = wr_pend[index];
    wr_pend.delete(index);
    ctx_writes[write.ctx]--;
    job_b_seen[write.job] = 1'b1;
    job_b_err[write.job]  = write.err;
    if (write.err) begin
      view[write.ctx].state = MEL_CTX_FAULTED;
      view[write.ctx].fault_code = MEL_ERR_TABLE_WRITE;
    end else begin
      mem[write.ctx]  = write.data;
      view[write.ctx] = job_expect[write.job];
    end
  endfunction

  // sample what happens at the coming edge
  task automatic sample ();
    check_outputs();
    if (lookup_rsp_valid) begin
      on_lookup_rsp();
    end
    if (ctxu_rsp_valid) begin
      on_ctxu_rsp();
    end
    lookup_fired = lookup_valid && lookup_ready;
    if (lookup_fired) begin
      job_fire_cycle[int'(lookup.job)] = cycle;
    end
    ctxu_fired = ctxu_valid && ctxu_ready;
    if (ctxu_fired) begin
      on_ctxu_fire();
    end
    if (unpin_valid) begin
      int line;
      line = int'(unpin_cslot);
      for (int job = 0; job < Jobs; job++) begin
        if (job_state[job] == JOB_PINNED && job_unpin_queued[job] && job_line[job] == line) begin
          job_state[job] = JOB_IDLE;
          job_unpin_queued[job] = 1'b0;
          line_pins[line]--;
          break;
        end
      end
    end
    if (rd_req_valid && rd_req_ready) begin
      on_rd_req();
    end
    if (beat_index >= 0) begin
      rd_pend[beat_index].beat_sent = 1'b1;
      rd_pend[beat_index].due = cycle + $urandom_range(4, 1);
    end
    if (done_index >= 0) begin
      on_rd_done(done_index);
    end
    if (wr_req_valid && wr_req_ready) begin
      on_wr_req();
    end
    if (wr_data_valid && wr_data_ready) begin
      on_wr_data();
    end
    if (bevt_index >= 0) begin
      on_bevt(bevt_index);
    end
  endtask

  // one cycle of the environment, inputs change at the falling edge
  always @(negedge clk) begin
    if (rst_n) begin
      drive();
      #1;
      sample ();
    end
  end

  task automatic step();
    @(negedge clk);
    #2;
  endtask

  task automatic quiet_inputs();
    lookup_valid = 1'b0;
    lookup = '0;
    ctxu_valid = 1'b0;
    ctxu = '0;
    unpin_valid = 1'b0;
    unpin_cslot = '0;
    read_cslot = '0;
    rd_req_ready = 1'b0;
    rd_beat_valid = 1'b0;
    rd_beat = '0;
    rd_done_valid = 1'b0;
    rd_done = '0;
    wr_req_ready = 1'b0;
    wr_data_ready = 1'b0;
    bevt_valid = 1'b0;
    bevt = '0;
    lookup_fired = 1'b0;
    ctxu_fired = 1'b0;
    beat_index = -1;
    done_index = -1;
    bevt_index = -1;
  endtask

  // reset with the table side, which drops every transfer in flight
  task automatic apply_reset(input int length);
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    quiet_inputs();
    model_reset();
    repeat (length) @(negedge clk);
    #2;
    rst_n = 1'b1;
  endtask

  // a lookup already waiting in the first cycle after reset
  task automatic first_access(input int ctx);
    queue_lookup(0, ctx);
    lookup_valid = 1'b1;
    lookup = lookup_q.pop_front();
  endtask

  task automatic run(input int cycles);
    repeat (cycles) step();
  endtask

  task automatic wait_job(input int job, input job_state_e state, input int limit);
    int count;
    count = 0;
    while (job_state[job] != state) begin
      step();
      count++;
      if (count > limit) begin
        fail($sformatf("job %0d stuck in state %s", job, job_state[job].name()));
        return;
      end
    end
  endtask

  task automatic drain();
    int count;
    traffic_on = 1'b0;
    hold_rd_ctx = -1;
    hold_b_ctx = -1;
    count = 0;
    forever begin
      bit busy;
      busy = lookup_q.size() != 0 || ctxu_q.size() != 0 || unpin_q.size() != 0 || lookup_valid ||
          ctxu_valid;
      for (int job = 0; job < Jobs; job++) begin
        if (job_state[job] == JOB_PINNED && !job_unpin_queued[job]) begin
          queue_unpin(job);
        end
        if (job_state[job] != JOB_IDLE) begin
          busy = 1'b1;
        end
      end
      if (!busy && rd_pend.size() == 0 && wr_pend.size() == 0) begin
        break;
      end
      step();
      count++;
      if (count > DrainCycles) begin
        fail("traffic did not drain");
        return;
      end
    end
    repeat (4) step();
    if (!idle) begin
      fail("not idle after drain");
    end
    for (int line = 0; line < Lines; line++) begin
      if (dut.line_pins[line] != 0 || dut.line_waits[line] != 0) begin
        fail($sformatf("line %0d left with pins after drain", line));
      end
    end
  endtask

  // directed cases
  task automatic pin(input int job, input int ctx);
    queue_lookup(job, ctx);
    wait_job(job, JOB_PINNED, 2000);
  endtask

  task automatic unpin(input int job);
    queue_unpin(job);
    wait_job(job, JOB_IDLE, 100);
  endtask

  task automatic update(input int job, input mel_ctxu_op_e op);
    queue_update(job, op);
    wait_job(job, (op == MEL_CTXU_REFILL_ALL) ? JOB_IDLE : JOB_PINNED, 4000);
  endtask

  task automatic directed();
    int line;
    rd_err_pct = 0;
    wr_err_pct = 0;

    // fill error seen by three waiting lookups
    hold_rd_ctx = 5;
    force_rd_err_ctx = 5;
    queue_lookup(0, 5);
    queue_lookup(1, 5);
    queue_lookup(2, 5);
    run(60);
    hold_rd_ctx = -1;
    wait_job(0, JOB_IDLE, 500);
    wait_job(1, JOB_IDLE, 500);
    wait_job(2, JOB_IDLE, 500);
    if (lookup_errs != 3) begin
      fail($sformatf("fill error: %0d of 3 lookups answered err", lookup_errs));
    end
    force_rd_err_ctx = -1;
    pin(0, 5);
    unpin(0);

    // refill racing a commit write, write first
    pin(1, 7);
    hold_b_ctx = 7;
    queue_update(1, MEL_CTXU_COMMIT);
    run(40);
    pin(2, 7);
    queue_update(2, MEL_CTXU_REFILL);
    run(60);
    if (rd_pend.size() != 0) begin
      fail("refill read issued while the commit write was outstanding");
    end
    hold_b_ctx = -1;
    wait_job(1, JOB_PINNED, 500);
    wait_job(2, JOB_PINNED, 500);
    if (view[7] !== unpack(mem[7])) begin
      fail("refill after commit does not hold the committed entry");
    end
    unpin(1);
    unpin(2);

    // refill first, commit built from the refilled entry
    pin(3, 9);
    pin(4, 9);
    hold_rd_ctx = 9;
    host_change(3, 9);
    queue_update(3, MEL_CTXU_REFILL);
    run(30);
    queue_update(4, MEL_CTXU_COMMIT);
    run(60);
    if (wr_wait_data.size() != 0 || wr_pend.size() != 0) begin
      fail("commit written while the refill read was outstanding");
    end
    hold_rd_ctx = -1;
    wait_job(3, JOB_PINNED, 500);
    wait_job(4, JOB_PINNED, 500);
    unpin(3);
    unpin(4);

    // eviction pressure while an unpinned line is refilled
    pin(5, 11);
    line = job_line[5];
    unpin(5);
    hold_rd_ctx  = 11;
    job_state[5] = JOB_UPDATE;
    begin
      mel_ctxu_t request;
      request = '0;
      request.op = MEL_CTXU_REFILL;
      request.cslot = MEL_CSLOT_W'(line);
      request.job = MEL_JOB_W'(5);
      job_op[5] = MEL_CTXU_REFILL;
      ctxu_q.push_back(request);
    end
    for (int round = 0; round < 8; round++) begin
      for (int job = 6; job < Jobs; job++) begin
        queue_lookup(job, 20 + round * 12 + job);
      end
      for (int job = 6; job < Jobs; job++) begin
        wait_job(job, JOB_PINNED, 2000);
        queue_unpin(job);
      end
      for (int job = 6; job < Jobs; job++) begin
        wait_job(job, JOB_IDLE, 200);
      end
    end
    if (line_ctx[line] != 11) begin
      fail($sformatf("line %0d evicted during its refill", line));
    end
    hold_rd_ctx = -1;
    wait_job(5, JOB_PINNED, 500);
    job_state[5] = JOB_IDLE;

    // write error keeps the selects
    pin(6, 13);
    force_wr_err_ctx = 13;
    update(6, MEL_CTXU_COMMIT);
    force_wr_err_ctx = -1;
    if (update_errs == 0) begin
      fail("commit with a failed write answered ok");
    end
    if (view[13].select !== unpack(mem[13]).select || view[13].state != MEL_CTX_FAULTED) begin
      fail("failed commit changed the selects or did not fault the context");
    end
    check_job   = 6;
    line_checks = 0;
    run(4);
    check_job = -1;
    if (line_checks == 0) begin
      fail("failed commit: cached entry never checked");
    end
    update(6, MEL_CTXU_REFILL);
    unpin(6);

    // refill of every line with pins held
    pin(7, 15);
    pin(8, 16);
    host_change(9, 15);
    host_change(9, 16);
    update(9, MEL_CTXU_REFILL_ALL);
    run(4);
    unpin(7);
    unpin(8);
    pin(7, 16);
    unpin(7);
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("cycles=%d", run_cycles));
    void'($value$plusargs("ctx=%d", num_ctx));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("ready=%d", ready_pct));
    void'($value$plusargs("rd_err=%d", rd_err_pct));
    void'($value$plusargs("wr_err=%d", wr_err_pct));
    if (test_name == "directed" && num_ctx < 128) begin
      num_ctx = 128;
    end
    if (num_ctx > MaxCtx) begin
      num_ctx = MaxCtx;
    end

    rst_n = 1'b0;
    ctrl = '0;
    ctrl.enable = 1'b1;
    ctrl.ctx_table_base = TableBase;
    ctrl.watchdog_limit = 32'h0010_0000;
    for (int ctx = 0; ctx < MaxCtx; ctx++) begin
      mem[ctx] = pack(random_fields());
    end
    quiet_inputs();
    model_reset();

    repeat (3) @(negedge clk);
    #2;
    rst_n = 1'b1;
    first_access(1);
    while (job_state[0] == JOB_LOOKUP) begin
      step();
    end
    if (job_state[0] == JOB_PINNED) begin
      unpin(0);
    end

    if (test_name == "directed") begin
      directed();
      drain();
    end else begin
      for (int round = 0; round <= resets; round++) begin
        traffic_on = 1'b1;
        run(run_cycles / (resets + 1));
        if (round < resets) begin
          apply_reset($urandom_range(4, 1));
          first_access($urandom_range(num_ctx - 1));
        end
      end
      drain();
    end

    $display("lookups %0d (err %0d), updates %0d (err %0d), refills %0d, fences %0d, evictions %0d",
             lookups_done, lookup_errs, updates_done, update_errs, refills_done, fences_done,
             evictions);
    if (errors == 0 && lookups_done > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "failed");
    end
    $finish;
  end

endmodule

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

  typedef logic [511:0] entry_t;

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
  logic [MEL_CSLOT_W-1:0] read_cslot_prev;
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
  int done_lat_max = 4;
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
  bit hold_reads = 1'b0;
  bit beat_train = 1'b0;
  int follow_job = -1;
  mel_ctxu_t follow_request;
  longint follow_b_cycle = -1;
  longint follow_answer_cycle = -1;

  // table memory and its outstanding transactions
  entry_t mem[MaxCtx];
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
  bit fault_bit[MaxCtx];
  int ctx_fills[MaxCtx];
  int fault_set_now[$];
  int fault_clear_now[$];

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

  // Pins parked on lines with no job behind them, which fill the cache beyond the job count.
  // Their unpins go through unpin_q as -(line + 1).
  int held_lines[$];
  bit unpin_held;

  // counters
  int lookups_done = 0;
  int lookup_errs = 0;
  int updates_done = 0;
  int update_errs = 0;
  int refills_done = 0;
  int fences_done = 0;
  int evictions = 0;
  longint job_b_cycle[Jobs];

  // ring cases reached by the updates
  int cov_ab_commits = 0;
  int cov_fresh_commits = 0;
  int cov_cur_wraps = 0;
  int cov_run_caps = 0;
  int cov_ahead_cuts = 0;
  int cov_rollbacks = 0;
  int cov_rollback_wraps = 0;

  function automatic void fail(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  // a table entry as the host may write it, an A/B pair or a ring of 3 to 10 areas
  function automatic mel_ctx_fields_t random_fields();
    mel_ctx_fields_t fields;
    int areas;
    fields = '0;
    fields.area_a = {$urandom(), $urandom()} & ~64'hfff;
    fields.fresh = $urandom();
    fields.state = mel_ctx_state_e'($urandom_range(3));
    fields.head_count = 6'($urandom_range(32, 1));
    fields.dim128 = 1'($urandom());
    fields.fault_code = 8'($urandom());
    fields.host_tag = $urandom();
    fields.commit_count = $urandom_range(1000);
    if (chance(40)) begin
      fields.area_b = {$urandom(), $urandom()} & ~64'hfff;
      for (int head = 0; head < MEL_MAX_HEADS; head++) begin
        fields.cur[head] = 4'($urandom_range(1));
      end
    end else begin
      areas = $urandom_range(10, 3);
      fields.ring = 4'(areas);
      fields.area_b = 64'($urandom_range(4096, 512)) << 12;
      for (int head = 0; head < MEL_MAX_HEADS; head++) begin
        fields.cur[head] = 4'($urandom_range(areas - 1));
        fields.run[head] = 4'($urandom_range(areas - 2));
      end
    end
    return fields;
  endfunction

  // entry layout of section Context table and state areas, by byte offset
  function automatic entry_t pack(input mel_ctx_fields_t fields);
    entry_t entry;
    entry = '0;
    entry[8*'h00+:64] = fields.area_a;
    entry[8*'h08+:64] = fields.area_b;
    entry[8*'h14+:32] = fields.fresh;
    entry[8*'h18+:2] = fields.state;
    entry[8*'h18+8+:6] = fields.head_count;
    entry[8*'h18+16] = fields.dim128;
    entry[8*'h18+20+:4] = fields.ring;
    entry[8*'h18+24+:8] = fields.fault_code;
    entry[8*'h1C+:32] = fields.host_tag;
    entry[8*'h20+:32] = fields.commit_count;
    for (int head = 0; head < MEL_MAX_HEADS; head++) begin
      if (fields.ring == 0) begin
        entry[8*'h10+head] = fields.cur[head][0];
      end else begin
        if (head < 8) begin
          entry[8*'h10+4*head+:4] = fields.cur[head];
        end else begin
          entry[8*'h24+4*(head-8)+:4] = fields.cur[head];
        end
        entry[8*'h30+4*head+:4] = fields.run[head];
      end
    end
    return entry;
  endfunction

  function automatic mel_ctx_fields_t unpack(input entry_t entry);
    mel_ctx_fields_t fields;
    fields = '0;
    fields.area_a = entry[8*'h00+:64];
    fields.area_b = entry[8*'h08+:64];
    fields.fresh = entry[8*'h14+:32];
    fields.state = mel_ctx_state_e'(entry[8*'h18+:2]);
    fields.head_count = entry[8*'h18+8+:6];
    fields.dim128 = entry[8*'h18+16];
    fields.ring = entry[8*'h18+20+:4];
    fields.fault_code = entry[8*'h18+24+:8];
    fields.host_tag = entry[8*'h1C+:32];
    fields.commit_count = entry[8*'h20+:32];
    for (int head = 0; head < MEL_MAX_HEADS; head++) begin
      if (fields.ring == 0) begin
        fields.cur[head] = {3'b000, entry[8*'h10+head]};
      end else begin
        fields.cur[head] = (head < 8) ? entry[8*'h10+4*head+:4] : entry[8*'h24+4*(head-8)+:4];
        fields.run[head] = entry[8*'h30+4*head+:4];
      end
    end
    return fields;
  endfunction

  function automatic int areas_of(input mel_ctx_fields_t fields);
    return (fields.ring == 0) ? 2 : int'(fields.ring);
  endfunction

  function automatic int smaller(input int first, input int second);
    return (first < second) ? first : second;
  endfunction

  // new fields of an update, by the rules of section Ring contexts and the update kinds
  function automatic mel_ctx_fields_t updated(input mel_ctx_fields_t old, input mel_ctxu_t request);
    mel_ctx_fields_t fields;
    int areas;
    int tokens;
    int writes;
    int positions;
    fields = old;
    areas = areas_of(old);
    tokens = int'(request.tokens);
    writes = smaller(tokens, areas - 1);
    positions = int'(request.positions);
    case (request.op)
      MEL_CTXU_COMMIT: begin
        for (int head = 0; head < MEL_MAX_HEADS; head++) begin
          if (request.head_mask[head]) begin
            fields.cur[head] = 4'((int'(old.cur[head]) + writes) % areas);
            if (old.fresh[head]) begin
              fields.run[head] = 4'(smaller(tokens - 1, areas - 2));
            end else if (tokens <= areas - 2) begin
              fields.run[head] = 4'(smaller(int'(old.run[head]) + tokens, areas - 2));
            end else begin
              fields.run[head] = 4'(areas - 2);
            end
            fields.fresh[head] = 1'b0;
          end
        end
        fields.host_tag = request.host_tag;
        fields.commit_count = old.commit_count + 1;
      end
      MEL_CTXU_AHEAD: begin
        for (int head = 0; head < MEL_MAX_HEADS; head++) begin
          if (request.head_mask[head] && !old.fresh[head] &&
              int'(old.run[head]) > areas - 1 - writes) begin
            fields.run[head] = 4'(areas - 1 - writes);
          end
        end
      end
      MEL_CTXU_ROLLBACK: begin
        for (int head = 0; head < MEL_MAX_HEADS; head++) begin
          if (request.head_mask[head]) begin
            fields.cur[head] = 4'(((int'(old.cur[head]) - positions) % areas + areas) % areas);
            fields.run[head] = 4'(((int'(old.run[head]) - positions) % areas + areas) % areas);
          end
        end
        fields.host_tag = request.host_tag;
      end
      MEL_CTXU_FAULT: begin
        fields.state = MEL_CTX_FAULTED;
        fields.fault_code = request.fault_code;
      end
      MEL_CTXU_WRITE: begin
        fields = request.fields;
      end
      default: begin
      end
    endcase
    return fields;
  endfunction

  // cached fields as the dut must show them
  function automatic mel_ctx_fields_t shown(input int ctx);
    mel_ctx_fields_t fields;
    fields = view[ctx];
    if (fault_bit[ctx]) begin
      fields.state = MEL_CTX_FAULTED;
    end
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
      fault_bit[ctx] = 1'b0;
    end
    fault_set_now.delete();
    fault_clear_now.delete();
    held_lines.delete();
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

  function automatic logic [MEL_TOK_W-1:0] random_tokens();
    int pick;
    pick = $urandom_range(99);
    if (pick < 70) begin
      return MEL_TOK_W'($urandom_range(12, 1));
    end else if (pick < 90) begin
      return MEL_TOK_W'($urandom_range(64, 13));
    end
    return MEL_TOK_W'($urandom_range(MEL_MAX_TOKENS, 65));
  endfunction

  function automatic mel_ctxu_t make_update(input int job, input mel_ctxu_op_e op);
    mel_ctxu_t request;
    request            = '0;
    request.op         = op;
    request.cslot      = MEL_CSLOT_W'(job_line[job]);
    request.job        = MEL_JOB_W'(job);
    request.head_mask  = $urandom();
    request.tokens     = random_tokens();
    request.positions  = 4'($urandom_range(MEL_MAX_ROLLBACK, 1));
    request.host_tag   = $urandom();
    request.fault_code = mel_err_e'($urandom_range(8'h16, 8'h10));
    request.fields     = random_fields();
    return request;
  endfunction

  function automatic void queue_request(input int job, input mel_ctxu_t request);
    job_state[job] = (request.op == MEL_CTXU_REFILL_ALL) ? JOB_FENCE : JOB_UPDATE;
    job_op[job] = request.op;
    ctxu_q.push_back(request);
  endfunction

  function automatic void queue_update(input int job, input mel_ctxu_op_e op);
    queue_request(job, make_update(job, op));
  endfunction

  // The scheduler sends a ROLLBACK only for heads that are not FRESH and whose run reaches back
  // far enough. The heads and the distance are taken from the fields the update will find.
  function automatic int longest_run(input mel_ctx_fields_t fields);
    int longest;
    longest = 0;
    for (int head = 0; head < MEL_MAX_HEADS; head++) begin
      if (!fields.fresh[head] && int'(fields.run[head]) > longest) begin
        longest = int'(fields.run[head]);
      end
    end
    return longest;
  endfunction

  function automatic void aim_rollback(input mel_ctx_fields_t fields, inout mel_ctxu_t request);
    int first;
    request.positions = 4'($urandom_range(smaller(longest_run(fields), MEL_MAX_ROLLBACK), 1));
    request.head_mask = '0;
    first = -1;
    for (int head = 0; head < MEL_MAX_HEADS; head++) begin
      if (!fields.fresh[head] && fields.run[head] >= request.positions) begin
        if (first < 0) begin
          first = head;
        end
        if (chance(60)) begin
          request.head_mask[head] = 1'b1;
        end
      end
    end
    if (request.head_mask == '0 && first >= 0) begin
      request.head_mask[first] = 1'b1;
    end
  endfunction

  // nothing can change the fields of the line before the update is taken
  function automatic bit line_settled(input int job);
    int ctx;
    int line;
    ctx  = job_ctx[job];
    line = job_line[job];
    return !ctxu_valid && ctx_writes[ctx] == 0 && !line_reading[line] && line_refills[line] == 0 &&
        fences_in_flight == 0 && !line_lost[line];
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
        end else if (pick < 40) begin
          queue_update(job, MEL_CTXU_COMMIT);
        end else if (pick < 55) begin
          queue_update(job, MEL_CTXU_AHEAD);
        end else if (pick < 65) begin
          mel_ctx_fields_t fields;
          fields = view[job_ctx[job]];
          if (line_settled(job) && fields.ring != 0 && longest_run(fields) > 0) begin
            mel_ctxu_t request;
            request = make_update(job, MEL_CTXU_ROLLBACK);
            aim_rollback(fields, request);
            queue_request(job, request);
          end else begin
            queue_update(job, MEL_CTXU_COMMIT);
          end
        end else if (pick < 82) begin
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
    unpin_held  = 1'b0;
    if (unpin_q.size() != 0) begin
      int job;
      job = unpin_q.pop_front();
      unpin_valid = 1'b1;
      unpin_held = job < 0;
      unpin_cslot = MEL_CSLOT_W'((job < 0) ? -job - 1 : job_line[job]);
    end

    // check port, on some pinned job; the fields come a cycle after the line number
    read_cslot_prev = read_cslot;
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
      if (!rd_pend[index].beat_sent && (rd_pend[index].due <= cycle || beat_train) &&
          rd_pend[index].ctx != hold_rd_ctx && !hold_reads && (beat_index < 0 || chance(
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
    mel_ctx_fields_t expected;
    line = int'(read_cslot_prev);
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
          expected = shown(job_ctx[job]);
          if (read_fields !== expected) begin
            fail($sformatf(
                 "line %0d ctx %0d: cached %p, expected %p",
                 line,
                 job_ctx[job],
                 read_fields,
                 expected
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

  function automatic void count_ring_update(input mel_ctx_fields_t old, input mel_ctxu_t request);
    int areas;
    int writes;
    areas  = areas_of(old);
    writes = smaller(int'(request.tokens), areas - 1);
    if (request.op == MEL_CTXU_ROLLBACK) begin
      cov_rollbacks++;
    end
    if (request.op == MEL_CTXU_COMMIT && old.ring == 0 && request.head_mask != 0) begin
      cov_ab_commits++;
    end
    for (int head = 0; head < MEL_MAX_HEADS; head++) begin
      if (request.head_mask[head] && old.ring != 0) begin
        case (request.op)
          MEL_CTXU_COMMIT: begin
            cov_fresh_commits += old.fresh[head];
            cov_cur_wraps += (int'(old.cur[head]) + writes >= areas);
            cov_run_caps += !old.fresh[head] &&
                (int'(old.run[head]) + int'(request.tokens) > areas - 2);
          end
          MEL_CTXU_AHEAD: begin
            cov_ahead_cuts += !old.fresh[head] && (int'(old.run[head]) > areas - 1 - writes);
          end
          MEL_CTXU_ROLLBACK: begin
            cov_rollback_wraps += (old.cur[head] < request.positions);
          end
          default: begin
          end
        endcase
      end
    end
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
      MEL_CTXU_COMMIT, MEL_CTXU_FAULT, MEL_CTXU_WRITE, MEL_CTXU_AHEAD, MEL_CTXU_ROLLBACK: begin
        if (!job_skip[job] && (ctx_writes[ctx] != 0 || line_reading[line])) begin
          fail($sformatf("update of ctx %0d taken with a transfer of it in flight", ctx));
        end
        job_expect[job] = updated(shown(ctx), ctxu);
        if (ctxu.op == MEL_CTXU_FAULT) begin
          fault_set_now.push_back(ctx);
        end
        if (!job_skip[job]) begin
          count_ring_update(shown(ctx), ctxu);
          ctx_writes[ctx]++;
        end
      end
      MEL_CTXU_REFILL: begin
        // a refill through a line lost to a failed read reads nothing
        if (!job_skip[job] && ctx_writes[ctx] != 0) begin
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
      MEL_CTXU_COMMIT, MEL_CTXU_FAULT, MEL_CTXU_WRITE, MEL_CTXU_AHEAD, MEL_CTXU_ROLLBACK: begin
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
        if (job == follow_job) begin
          follow_job = -1;
          follow_b_cycle = job_b_cycle[job];
          follow_answer_cycle = cycle;
          queue_request(job, follow_request);
        end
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
    if (ctx_reads[ctx] != 0) begin
      fail($sformatf("second fill of ctx %0d, which now has two lines", ctx));
    end
    ctx_fills[ctx]++;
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
      fault_set_now.push_back(read.ctx);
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
    entry_t   expected;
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
    job_b_cycle[write.job] = cycle;
    job_b_seen[write.job]  = 1'b1;
    job_b_err[write.job]   = write.err;
    if (write.err) begin
      // the entry keeps its fields and old fault code, and only shows FAULTED
      view[write.ctx].state = MEL_CTX_FAULTED;
      fault_set_now.push_back(write.ctx);
    end else begin
      mem[write.ctx]  = write.data;
      view[write.ctx] = job_expect[write.job];
      if (job_op[write.job] == MEL_CTXU_WRITE &&
          job_expect[write.job].state inside {MEL_CTX_ACTIVE, MEL_CTX_INVALID}) begin
        fault_clear_now.push_back(write.ctx);
      end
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
    if (unpin_valid && unpin_held) begin
      line_pins[int'(unpin_cslot)]--;
    end else if (unpin_valid) begin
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
      rd_pend[beat_index].due = cycle + $urandom_range(done_lat_max, 1);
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

    // fault bits, where a set wins over a clear in the same cycle
    foreach (fault_clear_now[index]) begin
      fault_bit[fault_clear_now[index]] = 1'b0;
    end
    foreach (fault_set_now[index]) begin
      fault_bit[fault_set_now[index]] = 1'b1;
    end
    fault_clear_now.delete();
    fault_set_now.delete();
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
    unpin_held = 1'b0;
    read_cslot = '0;
    read_cslot_prev = '0;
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
      if (dut.u_lines.line_pins[line] != 0 || dut.u_lines.line_waits[line] != 0) begin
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
    int errors_before;
    rd_err_pct = 0;
    wr_err_pct = 0;

    // Fill error seen by three waiting lookups. The errors are counted from here, because the
    // first access after reset runs at the default error rate and may already have failed.
    errors_before = lookup_errs;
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
    if (lookup_errs != errors_before + 3) begin
      fail($sformatf("fill error: %0d of 3 lookups answered err", lookup_errs - errors_before));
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

    // write error keeps the current areas
    pin(6, 13);
    force_wr_err_ctx = 13;
    update(6, MEL_CTXU_COMMIT);
    force_wr_err_ctx = -1;
    if (update_errs == 0) begin
      fail("commit with a failed write answered ok");
    end
    if (view[13].cur !== unpack(mem[13]).cur || view[13].state != MEL_CTX_FAULTED) begin
      fail("failed commit changed the current areas or did not fault the context");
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

  // helpers for the fault and race cases
  function automatic void set_entry(input int ctx, input mel_ctx_state_e state);
    mel_ctx_fields_t fields;
    fields = random_fields();
    fields.state = state;
    mem[ctx] = pack(fields);
  endfunction

  function automatic bit ctx_cached(input int ctx);
    for (int line = 0; line < Lines; line++) begin
      if (line_ctx[line] == ctx && !line_lost[line]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic expect_state(input int job, input mel_ctx_state_e state, input string text);
    check_job = job;
    step();
    step();
    if (!read_valid || read_fields.state != state) begin
      fail($sformatf(
           "%s: ctx %0d shows valid %0d state %s, expected %s",
           text,
           job_ctx[job],
           read_valid,
           read_fields.state.name(),
           state.name()
           ));
    end
    check_job = -1;
  endtask

  task automatic write_state(input int job, input mel_ctx_state_e state);
    queue_update(job, MEL_CTXU_WRITE);
    ctxu_q[ctxu_q.size()-1].fields.state = state;
    wait_job(job, JOB_PINNED, 4000);
  endtask

  task automatic expect_update_err(input int job, input mel_ctxu_op_e op, input bit err,
                                   input string text);
    int errors_before;
    errors_before = update_errs;
    update(job, op);
    if ((update_errs != errors_before) != err) begin
      fail($sformatf(
           "%s: update answered err %0d, expected %0d", text, update_errs != errors_before, err));
    end
  endtask

  // push a context out of the cache with lookups of other contexts
  int sweep_next = 0;

  task automatic evict(input int ctx);
    for (int attempt = 0; attempt < 4 && ctx_cached(ctx); attempt++) begin
      for (int round = 0; round < 8; round++) begin
        for (int job = 8; job < Jobs; job++) begin
          queue_lookup(job, 128 + sweep_next);
          sweep_next = (sweep_next + 1) % 128;
        end
        for (int job = 8; job < Jobs; job++) begin
          wait_job(job, JOB_PINNED, 2000);
          queue_unpin(job);
        end
        for (int job = 8; job < Jobs; job++) begin
          wait_job(job, JOB_IDLE, 200);
        end
      end
    end
    if (ctx_cached(ctx)) begin
      fail($sformatf("ctx %0d still cached after the sweep", ctx));
    end
  endtask

  // Fault bit cases. Memory keeps ACTIVE wherever the fault write fails, so only the on-chip
  // bit can report the context as FAULTED.
  task automatic fault_cases();
    int lookup_errors_before;
    rd_err_pct = 0;
    wr_err_pct = 0;

    // failed FAULTED write, then eviction and INVALIDATE refill
    set_entry(30, MEL_CTX_ACTIVE);
    pin(0, 30);
    expect_state(0, MEL_CTX_ACTIVE, "before the fault");
    force_wr_err_ctx = 30;
    expect_update_err(0, MEL_CTXU_FAULT, 1'b1, "failed fault write");
    force_wr_err_ctx = -1;
    expect_state(0, MEL_CTX_FAULTED, "failed fault write");
    if (unpack(mem[30]).state != MEL_CTX_ACTIVE) begin
      fail("failed fault write changed the table");
    end
    unpin(0);
    evict(30);
    pin(0, 30);
    expect_state(0, MEL_CTX_FAULTED, "refill after eviction");
    expect_update_err(0, MEL_CTXU_REFILL, 1'b0, "invalidate");
    expect_state(0, MEL_CTX_FAULTED, "invalidate refill");

    // only RESET, DELETE and RESUME clear the bit
    write_state(0, MEL_CTX_SUSPENDED);
    expect_state(0, MEL_CTX_FAULTED, "suspend");
    expect_update_err(0, MEL_CTXU_COMMIT, 1'b0, "commit on a faulted context");
    expect_state(0, MEL_CTX_FAULTED, "commit on a faulted context");
    if (unpack(mem[30]).state != MEL_CTX_FAULTED) begin
      fail("commit on a faulted context wrote a state other than FAULTED");
    end
    write_state(0, MEL_CTX_ACTIVE);
    expect_state(0, MEL_CTX_ACTIVE, "resume");
    unpin(0);
    evict(30);
    pin(0, 30);
    expect_state(0, MEL_CTX_ACTIVE, "refill after resume");
    unpin(0);

    // failed command write
    set_entry(31, MEL_CTX_ACTIVE);
    pin(1, 31);
    force_wr_err_ctx = 31;
    write_state(1, MEL_CTX_ACTIVE);
    force_wr_err_ctx = -1;
    expect_state(1, MEL_CTX_FAULTED, "failed command write");
    unpin(1);
    evict(31);
    pin(1, 31);
    expect_state(1, MEL_CTX_FAULTED, "refill after a failed command write");
    write_state(1, MEL_CTX_INVALID);
    expect_state(1, MEL_CTX_INVALID, "delete");
    unpin(1);

    // fill error, then a later lookup refills from a table that says ACTIVE
    set_entry(32, MEL_CTX_ACTIVE);
    lookup_errors_before = lookup_errs;
    force_rd_err_ctx = 32;
    hold_rd_ctx = 32;
    queue_lookup(0, 32);
    queue_lookup(1, 32);
    run(20);
    hold_rd_ctx = -1;
    wait_job(0, JOB_IDLE, 500);
    wait_job(1, JOB_IDLE, 500);
    force_rd_err_ctx = -1;
    if (lookup_errs != lookup_errors_before + 2) begin
      fail("fill error: lookups not answered err");
    end
    pin(2, 32);
    expect_state(2, MEL_CTX_FAULTED, "refill after a fill error");
    write_state(2, MEL_CTX_ACTIVE);
    expect_state(2, MEL_CTX_ACTIVE, "reset after a fill error");
    unpin(2);

    // failed INVALIDATE refill
    set_entry(33, MEL_CTX_ACTIVE);
    pin(3, 33);
    force_rd_err_ctx = 33;
    expect_update_err(3, MEL_CTXU_REFILL, 1'b1, "failed invalidate");
    force_rd_err_ctx = -1;
    unpin(3);
    pin(3, 33);
    expect_state(3, MEL_CTX_FAULTED, "refill after a failed invalidate");
    write_state(3, MEL_CTX_ACTIVE);
    unpin(3);

    // failed commit
    set_entry(34, MEL_CTX_ACTIVE);
    pin(4, 34);
    force_wr_err_ctx = 34;
    expect_update_err(4, MEL_CTXU_COMMIT, 1'b1, "failed commit");
    force_wr_err_ctx = -1;
    unpin(4);
    evict(34);
    pin(4, 34);
    expect_state(4, MEL_CTX_FAULTED, "refill after a failed commit");
    write_state(4, MEL_CTX_ACTIVE);
    unpin(4);

    // FAULT through a lost line while the context is cached again in another line
    set_entry(35, MEL_CTX_ACTIVE);
    pin(5, 35);
    force_rd_err_ctx = 35;
    expect_update_err(5, MEL_CTXU_REFILL, 1'b1, "lost line");
    force_rd_err_ctx = -1;
    pin(6, 35);
    if (job_line[6] == job_line[5]) begin
      fail("lost line reused while pinned");
    end
    write_state(6, MEL_CTX_ACTIVE);
    expect_state(6, MEL_CTX_ACTIVE, "resume beside a lost line");
    expect_update_err(5, MEL_CTXU_FAULT, 1'b1, "fault through a lost line");
    expect_state(6, MEL_CTX_FAULTED, "fault through a lost line");
    unpin(5);
    unpin(6);

    // bits do not survive reset
    set_entry(36, MEL_CTX_ACTIVE);
    pin(7, 36);
    force_wr_err_ctx = 36;
    expect_update_err(7, MEL_CTXU_FAULT, 1'b1, "fault before reset");
    force_wr_err_ctx = -1;
    expect_state(7, MEL_CTX_FAULTED, "fault before reset");
    apply_reset(2);
    pin(7, 36);
    expect_state(7, MEL_CTX_ACTIVE, "after reset");
    unpin(7);
  endtask

  // Lookup race cases. The counters record which cycle-level coincidences the stimulus reached
  // where the held lookup is decided.
  int cov_same_b2b = 0;
  int cov_two_b2b = 0;
  int cov_update_same = 0;
  int cov_fill_same = 0;
  int cov_fill_prev = 0;
  int cov_no_victim = 0;
  bit prev_fire_miss = 1'b0;
  int prev_ctx = -1;
  bit prev_done = 1'b0;
  int prev_done_line = -1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_lines.held_valid && prev_fire_miss && !dut.u_lines.hit_any) begin
        if (int'(dut.u_lines.held.ctx) == prev_ctx) begin
          cov_same_b2b++;
        end else begin
          cov_two_b2b++;
        end
      end
      if (dut.u_lines.held_valid && prev_fire_miss && dut.u_lines.hit_any && int'(dut.u_lines.held.ctx) == prev_ctx) begin
        cov_same_b2b++;
      end
      if (dut.u_lines.held_valid && dut.u_lines.ctxu_fire && dut.u_lines.line_tag[dut.u_lines.ctxu_line] == dut.u_lines.held.ctx) begin
        cov_update_same++;
      end
      if (dut.u_lines.held_valid && dut.u_lines.hit_any && dut.u_lines.done_valid && dut.u_lines.done_line == dut.u_lines.hit_line) begin
        cov_fill_same++;
      end
      if (dut.u_lines.held_valid && dut.u_lines.hit_any && prev_done && prev_done_line == int'(dut.u_lines.hit_line)) begin
        cov_fill_prev++;
      end
      if (dut.u_lines.held_valid && !dut.u_lines.hit_any && !dut.u_lines.victim_found) begin
        cov_no_victim++;
      end
      prev_fire_miss = dut.u_lines.lookup_take && !dut.u_lines.hit_any;
      prev_ctx = int'(dut.u_lines.held.ctx);
      prev_done = dut.u_lines.done_valid;
      prev_done_line = int'(dut.u_lines.done_line);
    end else begin
      prev_fire_miss = 1'b0;
      prev_done = 1'b0;
    end
  end

  task automatic hold_pin(input int job, input int ctx);
    pin(job, ctx);
    held_lines.push_back(job_line[job]);
    job_state[job] = JOB_IDLE;
  endtask

  task automatic release_held(input int count);
    for (int index = 0; index < count && held_lines.size() != 0; index++) begin
      unpin_q.push_back(-held_lines.pop_front() - 1);
    end
    while (unpin_q.size() != 0) begin
      step();
    end
  endtask

  task automatic check_shared(input int first, input int second, input int fills,
                              input string text);
    if (job_line[first] != job_line[second]) begin
      fail($sformatf(
           "%s: one context answered in lines %0d and %0d", text, job_line[first], job_line[second]
           ));
    end
    if (ctx_fills[job_ctx[first]] != fills) begin
      fail($sformatf(
           "%s: %0d fills of ctx %0d, expected %0d",
           text,
           ctx_fills[job_ctx[first]],
           job_ctx[first],
           fills
           ));
    end
  endtask

  task automatic race_cases();
    int fills;
    int victim;
    int free_lines;
    int held;
    rd_err_pct = 0;
    wr_err_pct = 0;
    ready_pct = 100;

    // same context, back to back, both miss at the first look
    fills = ctx_fills[40];
    queue_lookup(0, 40);
    queue_lookup(1, 40);
    wait_job(0, JOB_PINNED, 500);
    wait_job(1, JOB_PINNED, 500);
    if (job_fire_cycle[1] != job_fire_cycle[0] + 1) begin
      fail("same-context lookups were not taken in consecutive cycles");
    end
    check_shared(0, 1, fills + 1, "back-to-back lookups");
    unpin(0);
    unpin(1);

    // every line but one pinned, and the only victim refilled by INVALIDATE as two lookups of
    // other contexts arrive
    for (int index = 0; index < Lines - 1; index++) begin
      hold_pin(index % 8, 160 + index);
    end
    pin(3, 43);
    victim = job_line[3];
    unpin(3);
    step();
    free_lines = 0;
    for (int line = 0; line < Lines; line++) begin
      free_lines += (line_pins[line] == 0);
    end
    if (free_lines != 1 || $countones(
            dut.u_lines.line_free | dut.u_lines.line_evictable
        ) != 1) begin
      fail($sformatf(
           "setup: %0d unpinned lines (dut %0d), expected 1",
           free_lines,
           $countones(
               dut.u_lines.line_free | dut.u_lines.line_evictable
           )
           ));
    end
    hold_rd_ctx = 43;
    job_state[3] = JOB_UPDATE;
    job_op[3] = MEL_CTXU_REFILL;
    begin
      mel_ctxu_t request;
      request = '0;
      request.op = MEL_CTXU_REFILL;
      request.cslot = MEL_CSLOT_W'(victim);
      request.job = MEL_JOB_W'(3);
      ctxu_q.push_back(request);
    end
    queue_lookup(0, 41);
    queue_lookup(1, 42);
    run(40);
    if (job_state[0] != JOB_LOOKUP || job_state[1] != JOB_LOOKUP) begin
      fail("a lookup took the line under INVALIDATE");
    end
    hold_rd_ctx = -1;
    wait_job(3, JOB_PINNED, 500);
    job_state[3] = JOB_IDLE;
    wait_job(0, JOB_PINNED, 500);
    if (job_line[0] != victim) begin
      fail($sformatf("first lookup took line %0d, expected the victim %0d", job_line[0], victim));
    end
    run(30);
    if (job_state[1] != JOB_LOOKUP) begin
      fail("second lookup answered with no free line");
    end
    held = held_lines[0];
    release_held(1);
    wait_job(1, JOB_PINNED, 500);
    if (job_line[1] != held || job_line[1] == job_line[0]) begin
      fail($sformatf(
           "second lookup took line %0d, expected the released line %0d", job_line[1], held));
    end

    // INVALIDATE of a pinned line as two lookups of its context arrive
    fills = ctx_fills[41];
    hold_rd_ctx = 41;
    queue_lookup(4, 41);
    step();
    queue_update(0, MEL_CTXU_REFILL);
    queue_lookup(5, 41);
    run(30);
    hold_rd_ctx = -1;
    wait_job(0, JOB_PINNED, 500);
    wait_job(4, JOB_PINNED, 500);
    wait_job(5, JOB_PINNED, 500);
    check_shared(0, 4, fills + 1, "lookups behind INVALIDATE");
    check_shared(0, 5, fills + 1, "lookups behind INVALIDATE");

    // commit write outstanding as two lookups of its context arrive
    hold_b_ctx = 41;
    queue_lookup(6, 41);
    step();
    queue_update(0, MEL_CTXU_COMMIT);
    queue_lookup(7, 41);
    wait_job(6, JOB_PINNED, 500);
    wait_job(7, JOB_PINNED, 500);
    hold_b_ctx = -1;
    wait_job(0, JOB_PINNED, 500);
    check_shared(0, 6, fills + 1, "lookups beside a commit");
    check_shared(0, 7, fills + 1, "lookups beside a commit");
    for (int job = 0; job < 8; job++) begin
      if (job_state[job] == JOB_PINNED) begin
        unpin(job);
      end
    end
    release_held(Lines);

    // FAULT through a lost line as two lookups of its context arrive
    pin(6, 44);
    force_rd_err_ctx = 44;
    update(6, MEL_CTXU_REFILL);
    force_rd_err_ctx = -1;
    fills = ctx_fills[44];
    queue_update(6, MEL_CTXU_FAULT);
    queue_lookup(7, 44);
    queue_lookup(8, 44);
    wait_job(6, JOB_PINNED, 500);
    wait_job(7, JOB_PINNED, 500);
    wait_job(8, JOB_PINNED, 500);
    check_shared(7, 8, fills + 1, "lookups beside a lost line");
    if (job_line[7] == job_line[6]) begin
      fail("lookup answered with the lost line");
    end
    expect_state(7, MEL_CTX_FAULTED, "lookups beside a lost line");
    unpin(6);
    unpin(7);
    unpin(8);

    // second lookup at every offset around the first one's fill, with fixed latencies first
    rd_lat_max   = 1;
    done_lat_max = 1;
    for (int offset = 0; offset < 40; offset++) begin
      if (offset == 10) begin
        rd_lat_max   = 24;
        done_lat_max = 4;
      end
      fills = ctx_fills[45+offset];
      queue_lookup(9, 45 + offset);
      run(offset % 10);
      queue_lookup(10, 45 + offset);
      wait_job(9, JOB_PINNED, 500);
      wait_job(10, JOB_PINNED, 500);
      check_shared(9, 10, fills + 1, "lookup during a fill");
      unpin(9);
      unpin(10);
    end

    $display("race cases: same %0d, two %0d, update %0d, fill %0d, fill before %0d, no victim %0d",
             cov_same_b2b, cov_two_b2b, cov_update_same, cov_fill_same, cov_fill_prev,
             cov_no_victim);
    if (cov_same_b2b == 0 || cov_two_b2b == 0 || cov_update_same == 0 || cov_fill_same == 0 ||
        cov_fill_prev == 0 || cov_no_victim == 0) begin
      fail($sformatf(
           "race cases missed: same %0d, two %0d, update %0d, fill %0d, fill before %0d, no victim %0d",
           cov_same_b2b,
           cov_two_b2b,
           cov_update_same,
           cov_fill_same,
           cov_fill_prev,
           cov_no_victim
           ));
    end
  endtask

  // ring cases
  function automatic mel_ctx_fields_t ring_entry(input int areas, input int fresh_case);
    mel_ctx_fields_t fields;
    fields = random_fields();
    fields.state = MEL_CTX_ACTIVE;
    fields.ring = '0;
    fields.run = '0;
    if (areas == 2) begin
      fields.area_b = {$urandom(), $urandom()} & ~64'hfff;
      for (int head = 0; head < MEL_MAX_HEADS; head++) begin
        fields.cur[head] = 4'($urandom_range(1));
      end
    end else begin
      fields.ring   = 4'(areas);
      fields.area_b = 64'($urandom_range(4096, 512)) << 12;
      for (int head = 0; head < MEL_MAX_HEADS; head++) begin
        fields.cur[head] = 4'($urandom_range(areas - 1));
        fields.run[head] = 4'(chance(50) ? areas - 2 : $urandom_range(areas - 2));
      end
    end
    fields.fresh = (fresh_case == 0) ? '0 : (fresh_case == 1) ? '1 : $urandom();
    return fields;
  endfunction

  task automatic send(input int job, input mel_ctxu_t request);
    queue_request(job, request);
    wait_job(job, JOB_PINNED, 4000);
  endtask

  task automatic set_line(input int job, input mel_ctx_fields_t fields);
    mel_ctxu_t request;
    request = make_update(job, MEL_CTXU_WRITE);
    request.fields = fields;
    send(job, request);
  endtask

  // the read port must show the line of the job as the model holds it
  task automatic check_line(input int job, input string text);
    int checks_before;
    checks_before = line_checks;
    check_job = job;
    step();
    step();
    check_job = -1;
    if (line_checks == checks_before) begin
      fail($sformatf("%s: line of job %0d never checked", text, job));
    end
  endtask

  task automatic ring_cases();
    int sizes[3] = '{3, 4, 10};
    mel_ctxu_op_e token_ops[2] = '{MEL_CTXU_COMMIT, MEL_CTXU_AHEAD};
    mel_ctxu_op_e error_ops[5] = '{
        MEL_CTXU_COMMIT,
        MEL_CTXU_AHEAD,
        MEL_CTXU_ROLLBACK,
        MEL_CTXU_FAULT,
        MEL_CTXU_WRITE
    };
    mel_ctx_fields_t fields;
    mel_ctx_fields_t kept;
    mel_ctxu_t request;
    entry_t original;
    entry_t old_entry;
    int ctx;
    int deepest;
    int errors_before;
    rd_err_pct = 0;
    wr_err_pct = 0;

    // entries kept byte for byte through a fill and a write that changes nothing, some with a
    // RING that no job accepts
    for (int index = 0; index < 48; index++) begin
      ctx = 100 + index;
      fields = random_fields();
      if (index % 8 == 7) begin
        fields.ring = 4'((index % 3 == 0) ? 1 : (index % 3 == 1) ? 2 : $urandom_range(15, 11));
      end
      original = pack(fields);
      mem[ctx] = original;
      pin(0, ctx);
      check_line(0, "filled entry");
      request = make_update(0, MEL_CTXU_AHEAD);
      request.head_mask = '0;
      send(0, request);
      if (mem[ctx] !== original) begin
        fail($sformatf("ctx %0d written back as %h, read as %h", ctx, mem[ctx], original));
      end
      unpin(0);
    end

    // an A/B commit inverts the select bits of its heads and clears their FRESH bits
    ctx = 150;
    mem[ctx] = pack(ring_entry(2, 2));
    pin(0, ctx);
    for (int round = 0; round < 8; round++) begin
      old_entry = mem[ctx];
      request   = make_update(0, MEL_CTXU_COMMIT);
      send(0, request);
      if (mem[ctx][8*'h10+:32] !== (old_entry[8*'h10+:32] ^ request.head_mask) ||
          mem[ctx][8*'h14+:32] !== (old_entry[8*'h14+:32] & ~request.head_mask) ||
          mem[ctx][8*'h18+20+:4] !== 4'd0 || mem[ctx][511:8*'h24] !== '0) begin
        fail($sformatf(
             "A/B commit wrote %h over %h with mask %h", mem[ctx], old_entry, request.head_mask));
      end
      check_line(0, "A/B commit");
    end
    unpin(0);

    foreach (sizes[size]) begin
      ctx = 160 + size;
      mem[ctx] = pack(ring_entry(sizes[size], 0));
      pin(1, ctx);

      // commits and write-aheads of 1 to 12 tokens, on heads that are FRESH, not FRESH and mixed
      foreach (token_ops[op]) begin
        for (int fresh_case = 0; fresh_case < 3; fresh_case++) begin
          for (int tokens = 1; tokens <= 12; tokens++) begin
            set_line(1, ring_entry(sizes[size], fresh_case));
            request = make_update(1, token_ops[op]);
            request.tokens = MEL_TOK_W'(tokens);
            request.head_mask[0] = 1'b1;
            send(1, request);
            check_line(1, (token_ops[op] == MEL_CTXU_COMMIT) ? "commit" : "write-ahead");
          end
        end
      end

      // rollbacks of every distance the ring allows, head 0 passing area 0
      deepest = smaller(sizes[size] - 2, MEL_MAX_ROLLBACK);
      for (int positions = 1; positions <= deepest; positions++) begin
        fields = ring_entry(sizes[size], 0);
        for (int head = 0; head < MEL_MAX_HEADS; head++) begin
          fields.run[head] = 4'($urandom_range(sizes[size] - 2, positions));
        end
        fields.cur[0] = 4'($urandom_range(positions - 1));
        set_line(1, fields);
        request = make_update(1, MEL_CTXU_ROLLBACK);
        request.positions = 4'(positions);
        request.head_mask[0] = 1'b1;
        send(1, request);
        check_line(1, "rollback");
      end
      unpin(1);
    end

    // a failed write of each kind leaves the cached areas and runs and shows FAULTED
    ctx = 170;
    mem[ctx] = pack(ring_entry(4, 0));
    pin(2, ctx);
    foreach (error_ops[index]) begin
      fields = ring_entry(4, 0);
      fields.run = {MEL_MAX_HEADS{4'd2}};
      set_line(2, fields);
      kept = view[ctx];
      request = make_update(2, error_ops[index]);
      request.tokens = 2;
      if (error_ops[index] == MEL_CTXU_ROLLBACK) begin
        aim_rollback(view[ctx], request);
      end
      errors_before = update_errs;
      force_wr_err_ctx = ctx;
      send(2, request);
      force_wr_err_ctx = -1;
      if (update_errs != errors_before + 1) begin
        fail($sformatf("failed %s write answered ok", error_ops[index].name()));
      end
      if (view[ctx].cur !== kept.cur || view[ctx].run !== kept.run ||
          view[ctx].fresh !== kept.fresh) begin
        fail($sformatf("failed %s write changed the model", error_ops[index].name()));
      end
      check_line(2, $sformatf("failed %s write", error_ops[index].name()));
    end
    set_line(2, ring_entry(4, 0));
    unpin(2);

    $display("ring cases: A/B commits %0d, FRESH %0d, wraps %0d, runs capped %0d, cuts %0d",
             cov_ab_commits, cov_fresh_commits, cov_cur_wraps, cov_run_caps, cov_ahead_cuts);
    $display("ring cases: rollbacks %0d, rollback wraps %0d", cov_rollbacks, cov_rollback_wraps);
    if (cov_ab_commits == 0 || cov_fresh_commits == 0 || cov_cur_wraps == 0 || cov_run_caps == 0 ||
        cov_ahead_cuts == 0 || cov_rollbacks == 0 || cov_rollback_wraps == 0) begin
      fail("ring cases missed");
    end
  endtask

  // A write-ahead answered OKAY while fill beats of other lines hold off its copy into the line
  // RAM, then a FAULT of the same job, sent at once, must carry the shortened run.
  task automatic ahead_copy_case();
    mel_ctx_fields_t fields;
    mel_ctxu_t request;
    int ctx;
    int count;
    rd_err_pct = 0;
    wr_err_pct = 0;
    ready_pct = 100;
    ctx = 200;
    fields = ring_entry(4, 0);
    fields.cur[0] = 4'd0;
    fields.run[0] = 4'd2;
    mem[ctx] = pack(fields);
    pin(0, ctx);

    // fills of six other contexts wait for their beats
    hold_reads = 1'b1;
    for (int job = 1; job <= 6; job++) begin
      queue_lookup(job, 210 + job);
    end
    count = 0;
    while (rd_pend.size() < 6 && count < 500) begin
      step();
      count++;
    end

    // a job of two tokens cuts the run of head 0 from 2 to 1
    hold_b_ctx = ctx;
    request = make_update(0, MEL_CTXU_AHEAD);
    request.tokens = 2;
    request.head_mask = 32'h1;
    queue_request(0, request);
    count = 0;
    while (wr_pend.size() == 0 && count < 500) begin
      step();
      count++;
    end
    run(30);

    // the response and the six beats land in consecutive cycles
    follow_request = make_update(0, MEL_CTXU_FAULT);
    follow_job = 0;
    check_job = 0;
    beat_train = 1'b1;
    hold_reads = 1'b0;
    hold_b_ctx = -1;
    wait_job(0, JOB_UPDATE, 500);
    wait_job(0, JOB_PINNED, 500);
    beat_train = 1'b0;
    check_job  = -1;
    if (follow_answer_cycle < 0 || follow_answer_cycle - follow_b_cycle < 6) begin
      fail($sformatf(
           "write-ahead answered %0d cycles after its response, over six fill beats",
           follow_answer_cycle - follow_b_cycle
           ));
    end
    fields = unpack(mem[ctx]);
    if (fields.run[0] != 4'd1 || fields.state != MEL_CTX_FAULTED) begin
      fail($sformatf(
           "FAULT after the write-ahead wrote run %0d, state %s", fields.run[0], fields.state.name()
           ));
    end
    for (int job = 1; job <= 6; job++) begin
      wait_job(job, JOB_PINNED, 500);
      unpin(job);
    end
    set_line(0, ring_entry(4, 0));
    unpin(0);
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
    if (test_name inside {"fault", "race", "ring", "ahead"}) begin
      num_ctx = MaxCtx;
    end
    if (num_ctx > MaxCtx) begin
      num_ctx = MaxCtx;
    end
    if (num_ctx < 1) begin
      num_ctx = 1;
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
    first_access((num_ctx > 1) ? 1 : 0);
    while (job_state[0] == JOB_LOOKUP) begin
      step();
    end
    if (job_state[0] == JOB_PINNED) begin
      unpin(0);
    end

    if (test_name == "directed") begin
      directed();
      drain();
    end else if (test_name == "fault") begin
      fault_cases();
      drain();
    end else if (test_name == "race") begin
      race_cases();
      drain();
    end else if (test_name == "ring") begin
      ring_cases();
      drain();
    end else if (test_name == "ahead") begin
      ahead_copy_case();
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
    $display("ring updates: rollbacks %0d, wraps %0d and %0d, runs capped %0d, cuts %0d",
             cov_rollbacks, cov_cur_wraps, cov_rollback_wraps, cov_run_caps, cov_ahead_cuts);
    if (errors == 0 && lookups_done > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "failed");
    end
    $finish;
  end

endmodule

module tb_err;
  import mel_pkg::*;

  localparam mel_cfg_t CFG = MEL_CFG_DEFAULT;
  localparam int unsigned NumJobs = CFG.num_jobs;
  localparam int unsigned Rings = MEL_NUM_CQ;
  localparam int unsigned DoneLimit = 400;

  logic clk = 1'b0;
  logic rst_n;
  longint unsigned cycle = 0;
  longint unsigned watchdog = 300000;
  int unsigned errors = 0;
  string test_name = "records";

  always #5 clk = ~clk;

  // dut ports
  mel_ctrl_t ctrl;
  logic job_clear_valid;
  logic [MEL_JOB_W-1:0] job_clear_job;
  logic job_err_valid;
  mel_job_err_t job_err;
  logic rd_done_valid;
  mel_rd_done_t rd_done;
  logic bevt_valid;
  mel_wr_bevt_t bevt;
  logic nonfinite_valid;
  logic [MEL_JOB_W-1:0] nonfinite_job;
  logic [31:0] job_failed;
  mel_err_e dut_job_code[32];
  logic rec_valid;
  logic rec_ready;
  mel_rec_req_t rec;
  mel_cq_slot_t cq_slot[MEL_NUM_CQ];
  logic cq_take_valid;
  logic [1:0] cq_take;
  logic wr_req_valid;
  logic wr_req_ready;
  mel_wr_req_t wr_req;
  logic wr_data_valid;
  logic wr_data_ready;
  mel_wr_data_t wr_data;
  logic rec_done_valid;
  mel_rec_done_t rec_done;
  logic rd_idle;
  logic wr_idle;
  logic rd_progress;
  logic wr_progress;
  logic fatal;

  mel_err #(
      .CFG(CFG)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl           (ctrl),
      .job_clear_valid(job_clear_valid),
      .job_clear_job  (job_clear_job),
      .job_err_valid  (job_err_valid),
      .job_err        (job_err),
      .rd_done_valid  (rd_done_valid),
      .rd_done        (rd_done),
      .bevt_valid     (bevt_valid),
      .bevt           (bevt),
      .nonfinite_valid(nonfinite_valid),
      .nonfinite_job  (nonfinite_job),
      .job_failed     (job_failed),
      .job_code       (dut_job_code),
      .rec_valid      (rec_valid),
      .rec_ready      (rec_ready),
      .rec            (rec),
      .cq_slot        (cq_slot),
      .cq_take_valid  (cq_take_valid),
      .cq_take        (cq_take),
      .wr_req_valid   (wr_req_valid),
      .wr_req_ready   (wr_req_ready),
      .wr_req         (wr_req),
      .wr_data_valid  (wr_data_valid),
      .wr_data_ready  (wr_data_ready),
      .wr_data        (wr_data),
      .rec_done_valid (rec_done_valid),
      .rec_done       (rec_done),
      .rd_idle        (rd_idle),
      .wr_idle        (wr_idle),
      .rd_progress    (rd_progress),
      .wr_progress    (wr_progress),
      .fatal          (fatal)
  );

  function automatic void fail(input string msg);
    errors++;
    $display("TEST FAILED: cycle %0d: %s", cycle, msg);
    $error("%s", msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // expected codes by source, from the interface description
  function automatic mel_err_e code_of_rd(input mel_rd_dst_e dst);
    case (dst)
      MEL_RD_DESC: return MEL_ERR_DESC_READ;
      MEL_RD_CTXE: return MEL_ERR_CTX_READ;
      MEL_RD_STATE, MEL_RD_ZNORM, MEL_RD_COPY: return MEL_ERR_STATE_READ;
      default: return MEL_ERR_INPUT_READ;
    endcase
  endfunction

  function automatic mel_err_e code_of_wr(input mel_wr_src_e src);
    case (src)
      MEL_WR_SPILL, MEL_WR_ZSPILL, MEL_WR_COPY: return MEL_ERR_STATE_WRITE;
      MEL_WR_OUT: return MEL_ERR_OUTPUT_WRITE;
      default: return MEL_ERR_TABLE_WRITE;
    endcase
  endfunction

  // job model: 0 free, 1 running, 2 record requested, 3 record in flight
  typedef enum int {
    JobFree,
    JobRunning,
    JobRecord,
    JobWritten
  } job_phase_e;

  job_phase_e job_phase[NumJobs];
  mel_err_e job_code[NumJobs];
  bit job_copy_read[NumJobs];
  bit job_copy_write[NumJobs];
  bit job_nonfinite[NumJobs];
  mel_rec_req_t job_rec[NumJobs];
  longint unsigned job_rec_cycle[NumJobs];

  // completion ring model on the csr side
  longint unsigned ring_base[Rings];
  int unsigned ring_log2[Rings];
  int unsigned ring_wptr[Rings];
  bit ring_phase[Rings];
  bit ring_halted[Rings];

  // records taken and not yet written, then written and not yet acknowledged
  typedef struct {
    int unsigned job;
    int unsigned cq;
    longint unsigned addr;
    mel_record_t record;
  } write_t;

  mel_rec_req_t accepted[Rings][$];
  write_t expected_writes[$];
  mel_wr_req_t reqs_seen[$];
  typedef struct {
    int unsigned job;
    int unsigned cq;
    bit err;
    longint unsigned due;
  } response_t;
  response_t responses[$];
  bit rec_taken = 1'b0;
  int take_ring = -1;
  int unsigned records_written = 0;
  int unsigned records_dropped = 0;
  int unsigned error_codes_seen = 0;
  int unsigned rollback_codes_seen = 0;
  int unsigned copy_read_codes_seen = 0;
  int unsigned copy_write_codes_seen = 0;

  // traffic knobs
  int unsigned ready_percent = 70;
  int unsigned b_error_percent = 5;
  int unsigned halt_percent = 0;
  int unsigned copy_percent = 10;

  task automatic model_reset();
    foreach (job_phase[j]) begin
      job_phase[j] = JobFree;
      job_code[j] = MEL_ERR_OK;
      job_nonfinite[j] = 1'b0;
      job_copy_read[j] = 1'b0;
      job_copy_write[j] = 1'b0;
    end
    foreach (ring_base[n]) begin
      ring_base[n]   = 64'h1_0000_0000 + 64'(n) * 64'h10_0000 + 64'(n) * 64'h40;
      ring_log2[n]   = 2 + n;
      ring_wptr[n]   = 0;
      ring_phase[n]  = 1'b1;
      ring_halted[n] = 1'b0;
      accepted[n].delete();
    end
    expected_writes.delete();
    reqs_seen.delete();
    responses.delete();
  endtask

  always_comb begin
    for (int n = 0; n < Rings; n++) begin
      cq_slot[n].addr   = ring_base[n] + 64'(16 * ring_wptr[n]);
      cq_slot[n].index  = MEL_RING_W'(ring_wptr[n]);
      cq_slot[n].phase  = ring_phase[n];
      cq_slot[n].halted = ring_halted[n];
    end
  end

  task automatic idle_inputs();
    job_clear_valid = 1'b0;
    job_clear_job   = '0;
    job_err_valid   = 1'b0;
    job_err         = '0;
    rd_done_valid   = 1'b0;
    rd_done         = '0;
    bevt_valid      = 1'b0;
    bevt            = '0;
    nonfinite_valid = 1'b0;
    nonfinite_job   = '0;
  endtask

  function automatic mel_rec_req_t random_rec(input int unsigned job);
    mel_rec_req_t r;
    r.job = MEL_JOB_W'(job);
    r.cq = 2'($urandom_range(0, Rings - 1));
    r.code = $urandom_range(0, 3) != 0 ? MEL_ERR_OK :
        $urandom_range(0, 1) ? MEL_ERR_ROLLBACK_RANGE : MEL_ERR_BAD_HEADS;
    r.nonfinite = 1'b0;
    r.kind = mel_rec_kind_e'($urandom_range(0, 2));
    r.sq = 2'($urandom());
    r.sq_index = MEL_RING_W'($urandom());
    r.ctx = 16'($urandom());
    r.slot = 3'($urandom());
    r.head0 = 5'($urandom());
    r.head_count = 6'($urandom());
    r.version = 16'($urandom());
    r.tokens = 13'($urandom());
    r.host_tag = $urandom();
    return r;
  endfunction

  // the record as the specification lays it out, built word by word
  function automatic logic [127:0] record_words(input mel_rec_req_t r, input mel_err_e code,
                                                input bit nonfinite, input bit phase);
    logic [31:0] w[4];
    w[0] = r.host_tag;
    w[1] = {4'b0, r.sq_index, 2'b0, 2'(r.kind), r.sq, phase, nonfinite, 8'(code)};
    w[2] = {2'b0, r.head_count, r.head0, r.slot, r.ctx};
    w[3] = {3'b0, r.tokens, r.version};
    return {w[3], w[2], w[1], w[0]};
  endfunction

  // stimulus and checks, one cycle per call
  task automatic traffic(input int cycles, input bit allow_reset);
    int reset_at = allow_reset ? cycles / 2 : -1;
    for (int n = 0; n < cycles; n++) begin
      bit clear_drive;
      int used_job[$];
      @(negedge clk);
      if (n == reset_at) begin
        rst_n = 1'b0;
        idle_inputs();
        rec_valid = 1'b0;
        rec_taken = 1'b0;
        take_ring = -1;
        dones.delete();
        repeat (2) @(negedge clk);
        model_reset();
        @(posedge clk);
        #1 rst_n = 1'b1;
        // a record request in the first cycle after reset
        job_phase[0] = JobRecord;
        job_rec[0] = random_rec(0);
        job_rec_cycle[0] = cycle;
        @(negedge clk);
      end
      idle_inputs();
      // data is taken only for an accepted request, as the write engine does
      wr_req_ready  = $urandom_range(0, 99) < ready_percent;
      wr_data_ready = $urandom_range(0, 99) < ready_percent && reqs_seen.size() != 0;

      // ring halts driven as the csr would after a record error
      foreach (ring_halted[r])
      if ($urandom_range(0, 999) < halt_percent) ring_halted[r] = !ring_halted[r];

      // allocation of a free job
      clear_drive = 1'b0;
      foreach (job_phase[j])
      if (!clear_drive && job_phase[j] == JobFree && $urandom_range(0, 9) == 0) begin
        job_clear_valid = 1'b1;
        job_clear_job = MEL_JOB_W'(j);
        clear_drive = 1'b1;
        used_job.push_back(j);
      end

      // error events on running jobs, one source per job in a cycle
      foreach (job_phase[j]) begin
        if (job_phase[j] != JobRunning) continue;
        if (!job_err_valid && $urandom_range(0, 60) == 0) begin
          job_err_valid = 1'b1;
          job_err.job   = MEL_JOB_W'(j);
          job_err.code  = $urandom_range(0, 1) ? MEL_ERR_CTX_FAULTED : MEL_ERR_ABORTED;
          used_job.push_back(j);
        end else if (!rd_done_valid && $urandom_range(0, 8) == 0) begin
          rd_done_valid = 1'b1;
          rd_done.job = MEL_JOB_W'(j);
          rd_done.dst = ($urandom_range(0, 99) < copy_percent) ? MEL_RD_COPY :
              mel_rd_dst_e'($urandom_range(0, 4));
          rd_done.err = $urandom_range(0, 30) == 0;
          rd_done.resp = rd_done.err ? MEL_RESP_SLVERR : MEL_RESP_OKAY;
          used_job.push_back(j);
        end else if (!nonfinite_valid && $urandom_range(0, 80) == 0) begin
          nonfinite_valid = 1'b1;
          nonfinite_job   = MEL_JOB_W'(j);
        end
      end

      // write responses: record responses first, in order, then job traffic
      if (responses.size() != 0 && responses[0].due <= cycle) begin
        bevt_valid = 1'b1;
        bevt.src = MEL_WR_REC;
        bevt.job = MEL_JOB_W'(responses[0].job);
        bevt.cq = 2'(responses[0].cq);
        bevt.last = 1'b1;
        bevt.err = responses[0].err;
        bevt.resp = responses[0].err ? MEL_RESP_SLVERR : MEL_RESP_OKAY;
      end else begin
        foreach (job_phase[j]) begin
          if (bevt_valid || job_phase[j] != JobRunning || $urandom_range(0, 8) != 0) continue;
          if (j inside {used_job}) continue;
          bevt_valid = 1'b1;
          bevt.src = ($urandom_range(0, 99) < copy_percent) ? MEL_WR_COPY :
              mel_wr_src_e'($urandom_range(0, 3));
          bevt.job = MEL_JOB_W'(j);
          bevt.cq = 2'($urandom());
          bevt.last = 1'($urandom());
          bevt.err = $urandom_range(0, 30) == 0;
          bevt.resp = bevt.err ? MEL_RESP_DECERR : MEL_RESP_OKAY;
        end
      end

      // record request of a running job, held until taken
      if (!rec_valid) begin
        foreach (job_phase[j])
        if (!rec_valid && job_phase[j] == JobRecord) begin
          rec_valid = 1'b1;
          rec = job_rec[j];
        end
      end
      foreach (job_phase[j])
      if (job_phase[j] == JobRunning && !(j inside {used_job}) && $urandom_range(0, 40) == 0) begin
        job_phase[j] = JobRecord;
        job_rec[j] = random_rec(j);
        job_rec_cycle[j] = cycle;
      end

      #1;
      observe();
      @(posedge clk);
      #1;
      after_edge();
    end
  endtask

  // sampled just before the edge: registered outputs first, then this cycle's handshakes
  task automatic observe();
    bit rec_accept = rec_valid && rec_ready;

    // job_failed follows the first error a cycle later
    for (int j = 0; j < NumJobs; j++)
      if (job_failed[j] != (job_code[j] != MEL_ERR_OK) || dut_job_code[j] != job_code[j])
        fail($sformatf(
             "job_failed[%0d] = %0d, code %h, expected %h",
             j,
             job_failed[j],
             dut_job_code[j],
             job_code[j]
             ));
    if (job_failed[31:NumJobs] != '0) fail("job_failed set past the table");
    check_done();

    // job events
    if (job_clear_valid) begin
      job_phase[job_clear_job] = JobRunning;
      job_code[job_clear_job] = MEL_ERR_OK;
      job_nonfinite[job_clear_job] = 1'b0;
      job_copy_read[job_clear_job] = 1'b0;
      job_copy_write[job_clear_job] = 1'b0;
    end
    if (job_err_valid && job_code[job_err.job] == MEL_ERR_OK) job_code[job_err.job] = job_err.code;
    if (rd_done_valid && rd_done.err && job_code[rd_done.job] == MEL_ERR_OK) begin
      job_code[rd_done.job] = code_of_rd(rd_done.dst);
      job_copy_read[rd_done.job] = rd_done.dst == MEL_RD_COPY;
    end
    if (bevt_valid && bevt.src != MEL_WR_REC && bevt.err && job_code[bevt.job] == MEL_ERR_OK) begin
      job_code[bevt.job] = code_of_wr(bevt.src);
      job_copy_write[bevt.job] = bevt.src == MEL_WR_COPY;
    end
    if (nonfinite_valid) job_nonfinite[nonfinite_job] = 1'b1;
    if (bevt_valid && bevt.src == MEL_WR_REC) void'(responses.pop_front());

    // record accepted: dropped or waiting for its slot
    if (rec_accept) begin
      int unsigned j = rec.job;
      if (job_phase[j] != JobRecord) fail($sformatf("record of job %0d taken twice", j));
      rec_taken = 1'b1;
      if (ring_halted[rec.cq]) begin
        job_phase[j] = JobWritten;
        records_dropped++;
        expect_done(j, rec.cq, 1'b0, 1'b1);
      end else begin
        job_phase[j] = JobWritten;
        accepted[rec.cq].push_back(rec);
      end
    end

    // slot take
    if (cq_take_valid) begin
      mel_rec_req_t r;
      write_t w;
      if (accepted[cq_take].size() == 0)
        fail($sformatf("slot of ring %0d taken by no record", cq_take));
      else begin
        r = accepted[cq_take].pop_front();
        w.job = r.job;
        w.cq = cq_take;
        w.addr = ring_base[cq_take] + 64'(16 * ring_wptr[cq_take]);
        w.record = mel_record_t'(record_words(
            r,
            job_code[r.job] != MEL_ERR_OK ? job_code[r.job] : r.code,
            job_nonfinite[r.job],
            ring_phase[cq_take]
        ));
        if (job_code[r.job] != MEL_ERR_OK) error_codes_seen++;
        else if (r.code == MEL_ERR_ROLLBACK_RANGE) rollback_codes_seen++;
        if (job_copy_read[r.job]) copy_read_codes_seen++;
        if (job_copy_write[r.job]) copy_write_codes_seen++;
        expected_writes.push_back(w);
        take_ring = cq_take;
      end
    end
    foreach (accepted[n])
      if (accepted[n].size() > 1)
        fail($sformatf("ring %0d record accepted without a slot take", n));

    // write channel, requests and data each in order
    if (wr_req_valid && wr_req_ready) reqs_seen.push_back(wr_req);
    if (wr_data_valid && wr_data_ready) begin
      if (reqs_seen.size() == 0) fail("record data ahead of its request");
      else if (expected_writes.size() == 0) fail("record write nobody expects");
      else begin
        mel_wr_req_t q = reqs_seen.pop_front();
        write_t w = expected_writes.pop_front();
        int lane = int'(w.addr[5:4]);
        logic [511:0] data = '0;
        logic [63:0] strb = '0;
        data[128*lane+:128] = w.record;
        strb[16*lane+:16]   = '1;
        if (q.addr != {w.addr[63:6], 6'b0} || q.beats != 1 || q.cq != 2'(w.cq) || q.job != MEL_JOB_W'(w.job))
          fail($sformatf(
               "record request addr %h beats %0d cq %0d job %0d, expected %h 1 %0d %0d",
               q.addr,
               q.beats,
               q.cq,
               q.job,
               {
                 w.addr[63:6], 6'b0
               },
               w.cq,
               w.job
               ));
        if (wr_data.strb != strb)
          fail($sformatf("record strobes %h, expected %h", wr_data.strb, strb));
        if (wr_data.data != data)
          fail($sformatf(
               "job %0d record %h, expected %h", w.job, wr_data.data[128*lane+:128], w.record));
        records_written++;
        responses.push_back('{job: w.job, cq: w.cq, err: $urandom_range(0, 99) < b_error_percent,
                            due: cycle + $urandom_range(2, 30)});
        if (responses.size() > 1 && responses[$].due < responses[$-1].due)
          responses[$].due = responses[$-1].due;
      end
    end
    if (bevt_valid && bevt.src == MEL_WR_REC) expect_done(bevt.job, bevt.cq, bevt.err, 1'b0);

    foreach (job_phase[j])
      if (job_phase[j] != JobFree && job_phase[j] != JobRunning && cycle - job_rec_cycle[j] > DoneLimit)
        fail($sformatf("job %0d record not done %0d cycles after its request", j, DoneLimit));
  endtask

  // record completions expected in the next cycles
  typedef struct {
    int unsigned job;
    int unsigned cq;
    bit err;
    bit dropped;
    longint unsigned by;
  } done_t;
  done_t dones[$];

  task automatic expect_done(input int unsigned job, input int unsigned cq, input bit err,
                             input bit dropped);
    dones.push_back('{job: job, cq: cq, err: err, dropped: dropped, by: cycle + 2});
  endtask

  task automatic check_done();
    if (rec_done_valid) begin
      int found = -1;
      foreach (dones[i]) if (found < 0 && dones[i].job == rec_done.job) found = i;
      if (found < 0) fail($sformatf("rec_done for job %0d not expected", rec_done.job));
      else begin
        done_t d = dones[found];
        if (rec_done.cq != 2'(d.cq) || rec_done.err != d.err || rec_done.dropped != d.dropped)
          fail($sformatf(
               "rec_done job %0d cq %0d err %0d dropped %0d, expected %0d %0d %0d",
               rec_done.job,
               rec_done.cq,
               rec_done.err,
               rec_done.dropped,
               d.cq,
               d.err,
               d.dropped
               ));
        dones.delete(found);
        job_phase[rec_done.job] = JobFree;
      end
    end
    foreach (dones[i])
      if (cycle > dones[i].by) begin
        fail($sformatf("rec_done for job %0d missing", dones[i].job));
        dones.delete(i);
        break;
      end
  endtask

  // inputs that the model drives change only after the edge
  task automatic after_edge();
    if (take_ring >= 0) begin
      ring_wptr[take_ring]++;
      if (ring_wptr[take_ring] == (1 << ring_log2[take_ring])) begin
        ring_wptr[take_ring]  = 0;
        ring_phase[take_ring] = !ring_phase[take_ring];
      end
    end
    take_ring = -1;
    if (rec_taken) rec_valid = 1'b0;
    rec_taken = 1'b0;
  endtask

  task automatic drain();
    int limit = 2000;
    halt_percent  = 0;
    ready_percent = 100;
    while (limit > 0) begin
      bit busy = rec_valid || expected_writes.size() != 0 || responses.size() != 0 || dones.size() != 0;
      foreach (job_phase[j]) busy |= job_phase[j] == JobRecord || job_phase[j] == JobWritten;
      if (!busy) break;
      @(negedge clk);
      idle_inputs();
      wr_req_ready  = 1'b1;
      wr_data_ready = reqs_seen.size() != 0;
      if (responses.size() != 0 && responses[0].due <= cycle) begin
        bevt_valid = 1'b1;
        bevt.src = MEL_WR_REC;
        bevt.job = MEL_JOB_W'(responses[0].job);
        bevt.cq = 2'(responses[0].cq);
        bevt.last = 1'b1;
        bevt.err = responses[0].err;
      end
      if (!rec_valid)
        foreach (job_phase[j])
        if (!rec_valid && job_phase[j] == JobRecord) begin
          rec_valid = 1'b1;
          rec = job_rec[j];
        end
      #1;
      observe();
      @(posedge clk);
      #1;
      after_edge();
      limit--;
    end
    if (limit == 0) fail("records did not drain");
  endtask

  // watchdog against an independent stall counter
  task automatic test_watchdog();
    int unsigned limits[4] = '{20, 1, 0, 300};
    foreach (limits[i]) begin
      int unsigned stall = 0;
      bit expect_fatal = 1'b0;
      rst_n = 1'b0;
      rd_idle = 1'b1;
      wr_idle = 1'b1;
      rd_progress = 1'b0;
      wr_progress = 1'b0;
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      ctrl.watchdog_limit = limits[i];
      for (int n = 0; n < 2000; n++) begin
        @(negedge clk);
        if (fatal != expect_fatal)
          fail($sformatf(
               "limit %0d: fatal %0d, expected %0d after %0d stalled cycles",
               limits[i],
               fatal,
               expect_fatal,
               stall
               ));
        // busy with no progress for long stretches, with progress and idle gaps
        if (n < 400) begin
          rd_idle = $urandom_range(0, 3) == 0;
          wr_idle = $urandom_range(0, 3) == 0;
          rd_progress = !rd_idle && $urandom_range(0, 5) == 0;
          wr_progress = !wr_idle && $urandom_range(0, 5) == 0;
        end else begin
          rd_idle = 1'b0;
          wr_idle = n > 1500;
          rd_progress = 1'b0;
          wr_progress = 1'b0;
        end
        if ((!rd_idle || !wr_idle) && !rd_progress && !wr_progress) stall++;
        else stall = 0;
        if (limits[i] != 0 && stall >= limits[i]) expect_fatal = 1'b1;
      end
      @(negedge clk);
      if (fatal != expect_fatal)
        fail($sformatf("limit %0d: fatal %0d at the end", limits[i], fatal));
      if (limits[i] != 0 && !fatal) fail($sformatf("limit %0d never fired", limits[i]));
    end
    rd_idle = 1'b1;
    wr_idle = 1'b1;
    rd_progress = 1'b0;
    wr_progress = 1'b0;
  endtask

  // A stall of close to 2^32 cycles, with the count deposited rather than waited for. With
  // enable_late the limit is 0 until the count has passed 2^32, then set to 16 mid-stall.
  task automatic test_watchdog_top(input bit enable_late);
    longint unsigned stall;
    bit expect_fatal = 1'b0;
    rst_n = 1'b0;
    rd_idle = 1'b1;
    wr_idle = 1'b1;
    rd_progress = 1'b0;
    wr_progress = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    ctrl.watchdog_limit = enable_late ? 32'd0 : 32'hffff_ffff;
    rd_idle = 1'b0;
    repeat (4) @(negedge clk);
    force dut.stall_cycles = 32'hffff_fff0;
    #1 release dut.stall_cycles;
    stall = 64'hffff_fff0;
    for (int n = 0; n < 64; n++) begin
      if (enable_late && n == 32) ctrl.watchdog_limit = 32'd16;
      stall++;
      if (ctrl.watchdog_limit != 0 && stall >= 64'(ctrl.watchdog_limit)) expect_fatal = 1'b1;
      @(negedge clk);
      if (fatal != expect_fatal)
        fail($sformatf(
             "limit %0d: fatal %0d, expected %0d after %0d stalled cycles",
             ctrl.watchdog_limit,
             fatal,
             expect_fatal,
             stall
             ));
    end
    if (!fatal) fail($sformatf("limit %0d never fired", ctrl.watchdog_limit));
    rd_idle = 1'b1;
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
    ctrl = '0;
    ctrl.enable = 1'b1;
    ctrl.watchdog_limit = 32'h0010_0000;
    idle_inputs();
    rec_valid = 1'b0;
    rec = '0;
    wr_req_ready = 1'b0;
    wr_data_ready = 1'b0;
    rd_idle = 1'b1;
    wr_idle = 1'b1;
    rd_progress = 1'b0;
    wr_progress = 1'b0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    case (test_name)
      "records": begin
        traffic(20000, 1'b0);
        drain();
      end
      "drop": begin
        halt_percent = 8;
        b_error_percent = 10;
        traffic(20000, 1'b0);
        drain();
        if (records_dropped == 0) fail("no record was dropped");
      end
      "reset": begin
        ready_percent = 40;
        traffic(20000, 1'b1);
        drain();
      end
      "copy": begin
        copy_percent = 50;
        traffic(20000, 1'b0);
        drain();
        if (copy_read_codes_seen == 0 || copy_write_codes_seen == 0)
          fail($sformatf(
               "%0d records with a copy read error, %0d with a copy write error",
               copy_read_codes_seen,
               copy_write_codes_seen
               ));
      end
      "watchdog": test_watchdog();
      "watchdog_top": test_watchdog_top(1'b0);
      "watchdog_late": test_watchdog_top(1'b1);
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    $display(
        "%s: %0d records written, %0d dropped, %0d with a job error, %0d copy read, %0d copy write, %0d refused rollbacks",
        test_name, records_written, records_dropped, error_codes_seen, copy_read_codes_seen,
        copy_write_codes_seen, rollback_codes_seen);
    if (!(test_name inside {"watchdog", "watchdog_top", "watchdog_late"}) &&
        (records_written == 0 || error_codes_seen == 0 || rollback_codes_seen == 0))
      fail("traffic reached no record, no job error or no refused rollback");
    end_test();
  end

endmodule

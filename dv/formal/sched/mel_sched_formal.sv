/* verilator lint_off UNUSEDSIGNAL */  // outputs that no property reads are left open
/* verilator lint_off PROCASSINIT */  // the start flag needs a known first value, which a proof may assume
/* verilator lint_off SYNCASYNCNET */  // rst_n also gates the checks, which is no logic
module mel_sched_formal
  import mel_pkg::*;
#(
    parameter int unsigned JOBS    = 4,
    parameter int unsigned PAGES   = 4,
    parameter int unsigned NUM_CTX = 8,
    parameter bit ONE_CONTEXT = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic alloc_valid,
    input mel_alloc_t alloc,
    input logic [MEL_NUM_SQ-1:0] sq_halted,
    input logic rd_beat_valid,
    input mel_rd_beat_t rd_beat,
    input logic rd_done_valid,
    input mel_rd_done_t rd_done,
    input mel_prof_acq_t prof_acq,
    input logic ctx_lookup_ready,
    input logic ctx_lookup_rsp_valid,
    input mel_ctx_lookup_rsp_t ctx_lookup_rsp,
    input mel_ctx_fields_t ctx_read_fields,
    input logic ctx_read_valid,
    input logic ctxu_ready,
    input logic ctxu_rsp_valid,
    input mel_ctxu_rsp_t ctxu_rsp,
    input logic fill_req_ready,
    input logic copy_rd_req_ready,
    input logic copy_wr_req_ready,
    input logic copy_wr_data_ready,
    input logic task_ready,
    input logic [15:0] opnd_ready,
    input logic array_pass_ready,
    input logic norm_pass_ready,
    input logic [15:0] page_hold,
    input logic pass_done_valid,
    input logic [MEL_PAGE_W-1:0] pass_done_page,
    input logic norm_done_valid,
    input logic [MEL_PAGE_W-1:0] norm_done_page,
    input logic sbuf_spill_ready,
    input logic norm_spill_ready,
    input logic sbuf_spill_done_valid,
    input logic [MEL_PAGE_W-1:0] sbuf_spill_done_page,
    input logic norm_spill_done_valid,
    input logic [MEL_PAGE_W-1:0] norm_spill_done_page,
    input logic [JOBS-1:0] job_wr_busy_in,
    input logic [JOBS-1:0] job_failed_in,
    input logic rec_ready,
    input logic rec_done_valid,
    input mel_rec_done_t rec_done
);

  localparam mel_cfg_t Cfg = '{num_ctx: NUM_CTX, num_pages: PAGES, num_jobs: JOBS, ring_slots: 10};
  localparam int unsigned JobIndexW = (JOBS > 1) ? $clog2(JOBS) : 1;
  localparam int unsigned PageIndexW = (PAGES > 1) ? $clog2(PAGES) : 1;

  // Profile parameters and error codes are tied off, and the write engine is seen only
  // through the busy and failed flags of the entries in use.
  mel_ctrl_t ctrl;
  mel_prof_params_t prof_params[MEL_NUM_BUFS];
  mel_err_e job_code[32];
  logic [31:0] job_wr_busy;
  logic [31:0] job_failed;

  always_comb begin
    ctrl = '0;
    for (int buffer = 0; buffer < MEL_NUM_BUFS; buffer++) begin
      prof_params[buffer] = '0;
    end
    for (int job = 0; job < 32; job++) begin
      job_code[job] = MEL_ERR_STATE_WRITE;
    end
    job_wr_busy = 32'(job_wr_busy_in);
    job_failed  = 32'(job_failed_in);
  end

  logic idle;
  logic alloc_ready;
  logic [MEL_JOB_W-1:0] alloc_idx;
  logic [15:0] page_rd_busy;
  logic prof_acq_valid;
  logic [MEL_SLOT_W-1:0] prof_acq_slot;
  logic prof_rel_valid;
  logic [MEL_BUF_W-1:0] prof_rel_buf;
  logic ctx_lookup_valid;
  mel_ctx_lookup_t ctx_lookup;
  logic [MEL_CSLOT_W-1:0] ctx_read_cslot;
  logic ctxu_valid;
  mel_ctxu_t ctxu;
  logic ctx_unpin_valid;
  logic [MEL_CSLOT_W-1:0] ctx_unpin_cslot;
  logic fill_req_valid;
  mel_rd_req_t fill_req;
  logic copy_rd_req_valid;
  mel_rd_req_t copy_rd_req;
  logic copy_wr_req_valid;
  mel_wr_req_t copy_wr_req;
  logic copy_wr_data_valid;
  mel_wr_data_t copy_wr_data;
  logic page_setup_valid;
  mel_page_setup_t page_setup;
  logic task_valid;
  mel_task_t task_cmd;
  logic [15:0] page_abort;
  logic pass_start;
  mel_pass_t pass;
  logic spill_valid;
  mel_spill_t spill;
  logic job_clear_valid;
  logic [MEL_JOB_W-1:0] job_clear_job;
  logic job_err_valid;
  mel_job_err_t job_err;
  logic rec_valid;
  mel_rec_req_t rec;

  // every pair is answered as published half, so it completes with BAD_DESC and drops nothing
  logic ext_req_valid;

  mel_sched #(
      .CFG(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl),
      .fatal(1'b0),
      .idle(idle),
      .alloc_ready(alloc_ready),
      .alloc_idx(alloc_idx),
      .alloc_valid(alloc_valid),
      .alloc(alloc),
      .ext_req_valid(ext_req_valid),
      .ext_req(),
      .ext_rsp_valid(ext_req_valid),
      .ext_rsp('{way: MEL_EXT_MISSING, job: '0}),
      .drop_valid(),
      .drop_job(),
      .sq_halted(sq_halted),
      .rd_beat_valid(rd_beat_valid),
      .rd_beat(rd_beat),
      .rd_done_valid(rd_done_valid),
      .rd_done(rd_done),
      .page_rd_busy(page_rd_busy),
      .prof_acq_valid(prof_acq_valid),
      .prof_acq_slot(prof_acq_slot),
      .prof_acq(prof_acq),
      .prof_rel_valid(prof_rel_valid),
      .prof_rel_buf(prof_rel_buf),
      .prof_params(prof_params),
      .ctx_lookup_valid(ctx_lookup_valid),
      .ctx_lookup_ready(ctx_lookup_ready),
      .ctx_lookup(ctx_lookup),
      .ctx_lookup_rsp_valid(ctx_lookup_rsp_valid),
      .ctx_lookup_rsp(ctx_lookup_rsp),
      .ctx_read_cslot(ctx_read_cslot),
      .ctx_read_fields(ctx_read_fields),
      .ctx_read_valid(ctx_read_valid),
      .ctxu_valid(ctxu_valid),
      .ctxu_ready(ctxu_ready),
      .ctxu(ctxu),
      .ctxu_rsp_valid(ctxu_rsp_valid),
      .ctxu_rsp(ctxu_rsp),
      .ctx_unpin_valid(ctx_unpin_valid),
      .ctx_unpin_cslot(ctx_unpin_cslot),
      .fill_req_valid(fill_req_valid),
      .fill_req_ready(fill_req_ready),
      .fill_req(fill_req),
      .copy_rd_req_valid(copy_rd_req_valid),
      .copy_rd_req_ready(copy_rd_req_ready),
      .copy_rd_req(copy_rd_req),
      .copy_wr_req_valid(copy_wr_req_valid),
      .copy_wr_req_ready(copy_wr_req_ready),
      .copy_wr_req(copy_wr_req),
      .copy_wr_data_valid(copy_wr_data_valid),
      .copy_wr_data_ready(copy_wr_data_ready),
      .copy_wr_data(copy_wr_data),
      .page_setup_valid(page_setup_valid),
      .page_setup(page_setup),
      .task_valid(task_valid),
      .task_ready(task_ready),
      .task_cmd(task_cmd),
      .page_abort(page_abort),
      .opnd_ready(opnd_ready),
      .array_pass_ready(array_pass_ready),
      .norm_pass_ready(norm_pass_ready),
      .page_hold(page_hold),
      .pass_start(pass_start),
      .pass(pass),
      .pass_done_valid(pass_done_valid),
      .pass_done_page(pass_done_page),
      .norm_done_valid(norm_done_valid),
      .norm_done_page(norm_done_page),
      .spill_valid(spill_valid),
      .sbuf_spill_ready(sbuf_spill_ready),
      .norm_spill_ready(norm_spill_ready),
      .spill(spill),
      .sbuf_spill_done_valid(sbuf_spill_done_valid),
      .sbuf_spill_done_page(sbuf_spill_done_page),
      .norm_spill_done_valid(norm_spill_done_valid),
      .norm_spill_done_page(norm_spill_done_page),
      .job_wr_busy(job_wr_busy),
      .job_clear_valid(job_clear_valid),
      .job_clear_job(job_clear_job),
      .job_err_valid(job_err_valid),
      .job_err(job_err),
      .job_failed(job_failed),
      .job_code(job_code),
      .rec_valid(rec_valid),
      .rec_ready(rec_ready),
      .rec(rec),
      .rec_done_valid(rec_done_valid),
      .rec_done(rec_done)
  );

  logic [JOBS-1:0] desc_open;
  logic [JOBS-1:0] desc_beat_seen;
  logic [JOBS-1:0] lookup_open;
  logic [JOBS-1:0] update_open;
  logic [JOBS-1:0] record_open;
  logic [PAGES-1:0] fill_open;
  logic [PAGES-1:0] pass_open;
  logic [PAGES-1:0] norm_open;
  logic [PAGES-1:0] sbuf_spill_open;
  logic [PAGES-1:0] norm_spill_open;
  logic [PAGES-1:0] page_reading;
  logic [1:0] copy_open;
  logic admit_in_order;
  logic lookup_in_order;
  logic page_free;
  logic context_alone;
  logic grant_looked_up;
  logic alloc_entry_free;
  logic record_first;
  logic update_after_copy;
  logic record_after_copy;
  logic context_shared;
  logic context_waits;
  logic context_handoff;
  logic page_reused;
  logic record_in_order;
  logic record_interleaved;
  logic [JOBS-1:0] entry_live;
  logic [PAGES-1:0] page_held;
  logic [JOBS-1:0] entry_admitted;
  logic [JOBS-1:0] entry_recorded;
  logic [JOBS-1:0] entry_pinned;
  logic [MEL_CTX_W-1:0] entry_ctx[JOBS];
  logic [JOBS-1:0] entry_older[JOBS];
  logic [JOBS-1:0] lookup_passed;
  logic [MEL_JOB_W-1:0] page_owner[PAGES];
  logic [PAGES-1:0] spilled_sbuf;
  logic [PAGES-1:0] spilled_norm;
  logic [MEL_JOB_W-1:0] copy_job[2];
  logic [15:0] fetched_ctx[JOBS];
  logic [JOBS-1:0] entry_refused;
  logic [JOBS-1:0] entry_started;
  logic [JOBS-1:0] older_unrecorded[JOBS];
  logic [JOBS-1:0] ahead_seen;
  logic [PAGES-1:0] spill_snapshot;
  logic rollback_allowed;

  mel_sched_track #(
      .JOBS (JOBS),
      .PAGES(PAGES)
  ) track (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_ready(alloc_ready),
      .alloc_idx(alloc_idx),
      .alloc(alloc),
      .rd_beat_valid(rd_beat_valid),
      .rd_beat(rd_beat),
      .rd_done_valid(rd_done_valid),
      .rd_done(rd_done),
      .ctx_lookup_valid(ctx_lookup_valid),
      .ctx_lookup_ready(ctx_lookup_ready),
      .ctx_lookup(ctx_lookup),
      .ctx_lookup_rsp_valid(ctx_lookup_rsp_valid),
      .ctx_lookup_rsp(ctx_lookup_rsp),
      .ctxu_valid(ctxu_valid),
      .ctxu_ready(ctxu_ready),
      .ctxu(ctxu),
      .ctxu_rsp_valid(ctxu_rsp_valid),
      .ctxu_rsp(ctxu_rsp),
      .fill_req_valid(fill_req_valid),
      .fill_req_ready(fill_req_ready),
      .fill_req(fill_req),
      .copy_rd_req_valid(copy_rd_req_valid),
      .copy_rd_req_ready(copy_rd_req_ready),
      .copy_rd_req(copy_rd_req),
      .page_setup_valid(page_setup_valid),
      .page_setup(page_setup),
      .page_abort(page_abort),
      .pass_start(pass_start),
      .pass(pass),
      .pass_done_valid(pass_done_valid),
      .pass_done_page(pass_done_page),
      .norm_done_valid(norm_done_valid),
      .norm_done_page(norm_done_page),
      .spill_valid(spill_valid),
      .spill(spill),
      .sbuf_spill_done_valid(sbuf_spill_done_valid),
      .sbuf_spill_done_page(sbuf_spill_done_page),
      .norm_spill_done_valid(norm_spill_done_valid),
      .norm_spill_done_page(norm_spill_done_page),
      .rec_valid(rec_valid),
      .rec_ready(rec_ready),
      .rec(rec),
      .rec_done_valid(rec_done_valid),
      .rec_done(rec_done),
      .admit_valid(dut.u_jobs.adm_fire),
      .admit_job(MEL_JOB_W'(dut.u_jobs.adm_idx)),
      .admit_code(dut.u_jobs.adm_code),
      .start_valid(dut.u_jobs.start_fire),
      .start_job(MEL_JOB_W'(dut.u_jobs.start_idx)),
      .grant_job(dut.u_jobs.disp_task.job),
      .desc_open(desc_open),
      .desc_beat_seen(desc_beat_seen),
      .lookup_open(lookup_open),
      .update_open(update_open),
      .record_open(record_open),
      .fill_open(fill_open),
      .pass_open(pass_open),
      .norm_open(norm_open),
      .sbuf_spill_open(sbuf_spill_open),
      .norm_spill_open(norm_spill_open),
      .page_reading(page_reading),
      .copy_open(copy_open),
      .admit_in_order(admit_in_order),
      .lookup_in_order(lookup_in_order),
      .page_free(page_free),
      .context_alone(context_alone),
      .grant_looked_up(grant_looked_up),
      .alloc_entry_free(alloc_entry_free),
      .record_first(record_first),
      .update_after_copy(update_after_copy),
      .record_after_copy(record_after_copy),
      .context_shared(context_shared),
      .context_waits(context_waits),
      .context_handoff(context_handoff),
      .page_reused(page_reused),
      .record_in_order(record_in_order),
      .record_interleaved(record_interleaved),
      .entry_live(entry_live),
      .page_held(page_held),
      .entry_admitted(entry_admitted),
      .entry_recorded(entry_recorded),
      .entry_pinned(entry_pinned),
      .entry_ctx(entry_ctx),
      .entry_older(entry_older),
      .lookup_passed(lookup_passed),
      .page_owner(page_owner),
      .spilled_sbuf(spilled_sbuf),
      .spilled_norm(spilled_norm),
      .copy_job(copy_job),
      .fetched_ctx(fetched_ctx),
      .entry_refused(entry_refused),
      .entry_started(entry_started),
      .older_unrecorded(older_unrecorded),
      .ahead_seen(ahead_seen),
      .spill_snapshot(spill_snapshot),
      .rollback_allowed(rollback_allowed)
  );

  // unit state for the lemmas
  logic [3:0] job_state[JOBS];
  logic [JOBS-1:0] job_cmd;
  logic [JOBS-1:0] job_posted;
  mel_ctxu_op_e job_op[JOBS];
  mel_ctx_fields_t job_fields[JOBS];
  mel_cmd_t job_command[JOBS];
  logic [15:0] job_key[JOBS];
  logic [JOBS-1:0] job_blockers[JOBS];
  logic [JOBS-1:0] job_rec_blockers[JOBS];
  mel_err_e job_result[JOBS];
  logic [15:0] job_desc_ctx[JOBS];
  logic [15:0] job_cmd_ctx[JOBS];
  logic [JobIndexW-1:0] order_slot[JOBS];
  mel_ctx_lookup_t lookup_slot[2];
  logic [2:0] page_state[PAGES];
  logic [MEL_JOB_W-1:0] page_job[PAGES];
  logic [PAGES-1:0] page_sdone;
  logic [PAGES-1:0] page_ndone;
  logic [PAGES-1:0] page_abort_sent;
  logic [PAGES-1:0] page_snapshot;
  logic [2:0] half_state[2];

  always_comb begin
    for (int job = 0; job < JOBS; job++) begin
      job_state[job] = 4'(dut.u_jobs.state_q[job]);
      job_cmd[job] = dut.u_jobs.cmd_q[job];
      job_posted[job] = dut.u_jobs.alloc_q[job].is_cmd;
      job_op[job] = dut.u_jobs.op_q[job];
      job_fields[job] = dut.u_jobs.fields_q[job];
      job_command[job] = dut.u_jobs.alloc_q[job].cmd;
      job_key[job] = dut.u_jobs.key_q[job];
      job_blockers[job] = dut.u_jobs.blockers_q[job];
      job_rec_blockers[job] = dut.u_jobs.rec_blockers_q[job];
      job_result[job] = dut.u_jobs.code_q[job];
      job_desc_ctx[job] = dut.u_jobs.desc_q[job].ctx;
      job_cmd_ctx[job] = dut.u_jobs.alloc_q[job].cmd.ctx;
      order_slot[job] = dut.u_jobs.u_admit.u_order.g_ring.storage[job];
    end
    for (int slot = 0; slot < 2; slot++) begin
      lookup_slot[slot] = dut.u_jobs.u_admit.u_lookup.g_ring.storage[slot];
      half_state[slot] = 3'(dut.u_copy.half_q[slot]);
    end
    for (int page = 0; page < PAGES; page++) begin
      page_state[page] = 3'(dut.u_pages.state_q[page]);
      page_job[page] = dut.u_pages.job_q[page];
      page_sdone[page] = dut.u_pages.sdone_q[page];
      page_ndone[page] = dut.u_pages.ndone_q[page];
      page_abort_sent[page] = dut.u_pages.abort_sent_q[page];
      page_snapshot[page] = dut.u_pages.snap_q[page];
    end
  end

  logic inv_encoding;
  logic inv_entries;
  logic inv_records;
  logic inv_order;
  logic inv_lookups;
  logic inv_keys;
  logic inv_dispatch;
  logic inv_pages;
  logic inv_copy;
  logic inv_contexts;
  logic inv_record_order;
  logic inv_ahead;
  logic inv_rollback;

  // an answer held in the entry unit's input register is still open
  logic [JOBS-1:0] answer_open;

  always_comb begin
    answer_open = update_open;
    if (dut.u_jobs.answer_valid_q) begin
      answer_open[dut.u_jobs.answer_q.job[JobIndexW-1:0]] = 1'b1;
    end
  end

  mel_sched_inv #(
      .JOBS(JOBS),
      .PAGES(PAGES),
      .NUM_CTX(Cfg.num_ctx)
  ) inv (
      .entry_live(entry_live),
      .entry_admitted(entry_admitted),
      .entry_recorded(entry_recorded),
      .entry_pinned(entry_pinned),
      .entry_ctx(entry_ctx),
      .entry_older(entry_older),
      .lookup_passed(lookup_passed),
      .lookup_open(lookup_open),
      .update_open(answer_open),
      .record_open(record_open),
      .page_held(page_held),
      .page_owner(page_owner),
      .spilled_sbuf(spilled_sbuf),
      .spilled_norm(spilled_norm),
      .sbuf_spill_open(sbuf_spill_open),
      .norm_spill_open(norm_spill_open),
      .copy_open(copy_open),
      .copy_job(copy_job),
      .desc_open(desc_open),
      .desc_beat_seen(desc_beat_seen),
      .fetched_ctx(fetched_ctx),
      .entry_refused(entry_refused),
      .entry_started(entry_started),
      .older_unrecorded(older_unrecorded),
      .ahead_seen(ahead_seen),
      .spill_snapshot(spill_snapshot),
      .job_state(job_state),
      .job_cmd(job_cmd),
      .job_posted(job_posted),
      .key_valid(dut.u_jobs.key_valid_q),
      .key_global(dut.u_jobs.key_global_q),
      .key(job_key),
      .blockers(job_blockers),
      .pinned(dut.u_jobs.pinned_q),
      .landed(dut.u_jobs.landed_q),
      .desc_ctx(job_desc_ctx),
      .cmd_ctx(job_cmd_ctx),
      .code(job_result),
      .rec_blockers(job_rec_blockers),
      .op(job_op),
      .fields(job_fields),
      .command(job_command),
      .ahead_todo(dut.u_jobs.ahead_todo_q),
      .ahead_open(dut.u_jobs.ahead_open_q),
      .ahead_wait(dut.u_jobs.ahead_wait_q),
      .ahead_fail(dut.u_jobs.ahead_fail_q),
      .abort(dut.u_jobs.abort_q),
      .held(dut.u_jobs.u_admit.held_q),
      .held_idx(dut.u_jobs.u_admit.held_idx_q),
      .held_cmd(dut.u_jobs.u_admit.held_cmd_q),
      .held_posted(dut.u_jobs.u_admit.held_posted_q),
      .held_desc_err(dut.u_jobs.u_admit.held_desc_err_q),
      .desc_err(dut.u_jobs.desc_err_q),
      .held_global(dut.u_jobs.u_admit.held_global_q),
      .held_code(dut.u_jobs.u_admit.held_code_q),
      .held_ctx(dut.u_jobs.u_admit.held_ctx_q),
      .order_count(dut.u_jobs.u_admit.u_order.count),
      .order_rd_ptr(dut.u_jobs.u_admit.u_order.g_ring.rd_ptr),
      .order_wr_ptr(dut.u_jobs.u_admit.u_order.g_ring.wr_ptr),
      .order_slot(order_slot),
      .lookup_count(dut.u_jobs.u_admit.u_lookup.count),
      .lookup_rd_ptr(dut.u_jobs.u_admit.u_lookup.g_ring.rd_ptr),
      .lookup_wr_ptr(dut.u_jobs.u_admit.u_lookup.g_ring.wr_ptr),
      .lookup_slot(lookup_slot),
      .disp_high(dut.u_jobs.u_disp.high_q),
      .disp_out_valid(dut.u_jobs.u_disp.out_valid_q),
      .disp_out_job(dut.u_jobs.u_disp.out_job_q),
      .disp_task_job(dut.u_jobs.disp_task.job),
      .ctxu_valid(ctxu_valid),
      .ctxu_job(ctxu.job),
      .ctxu_op(ctxu.op),
      .rec_valid(rec_valid),
      .rec_job(rec.job),
      .rec_code(rec.code),
      .page_state(page_state),
      .page_job(page_job),
      .page_sdone(page_sdone),
      .page_ndone(page_ndone),
      .page_abort_sent(page_abort_sent),
      .page_snapshot(page_snapshot),
      .copy_owner_valid(dut.u_copy.owner_valid_q),
      .copy_head_valid(dut.u_copy.cursor_q != 3'd0),
      .copy_todo(dut.u_copy.todo_q != '0),
      .copy_owner(dut.u_copy.owner_q),
      .half_state(half_state),
      .copy_rd_valid(copy_rd_req_valid),
      .copy_rd_job(copy_rd_req.job),
      .copy_rd_half(copy_rd_req.dst_idx),
      .inv_encoding(inv_encoding),
      .inv_entries(inv_entries),
      .inv_records(inv_records),
      .inv_order(inv_order),
      .inv_lookups(inv_lookups),
      .inv_keys(inv_keys),
      .inv_dispatch(inv_dispatch),
      .inv_pages(inv_pages),
      .inv_copy(inv_copy),
      .inv_contexts(inv_contexts),
      .inv_record_order(inv_record_order),
      .inv_ahead(inv_ahead),
      .inv_rollback(inv_rollback)
  );

  // the read engine shows a page busy while a fill of it is open
  assign page_rd_busy = 16'(page_reading);

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // allocations held until taken
  logic held_alloc_valid;
  mel_alloc_t held_alloc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_alloc_valid <= 1'b0;
    end else begin
      held_alloc_valid <= alloc_valid && !alloc_ready;
    end
  end

  always_ff @(posedge clk) begin
    held_alloc <= alloc;
  end

  // entries whose migration the copy engine has released
  logic [JOBS-1:0] migrate_copied;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      migrate_copied <= '0;
    end else begin
      for (int job = 0; job < JOBS; job++) begin
        if (alloc_valid && alloc_ready && int'(alloc_idx) == job) begin
          migrate_copied[job] <= 1'b0;
        end else if (dut.release_valid && int'(dut.release_job) == job) begin
          migrate_copied[job] <= 1'b1;
        end
      end
    end
  end

  // environment
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      if (held_alloc_valid) begin
        assume (alloc_valid && alloc == held_alloc);
      end

      // read engine: one descriptor beat then its done, a done per fill, and a done
      // without data beats per copy read. Descriptors carry no EXT, so no pair enters the proof;
      // pairs are checked in simulation.
      if (rd_beat_valid) begin
        assume (rd_beat.dst == MEL_RD_DESC && int'(rd_beat.dst_idx) < JOBS);
        assume (rd_beat.dst_off == '0 && !mel_desc_t'(rd_beat.data).ext);
        assume (desc_open[rd_beat.dst_idx[JobIndexW-1:0]] &&
                !desc_beat_seen[rd_beat.dst_idx[JobIndexW-1:0]]);
      end
      if (rd_done_valid) begin
        assume (rd_done.dst inside {MEL_RD_DESC, MEL_RD_STATE, MEL_RD_ZNORM, MEL_RD_COPY});
        if (rd_done.dst == MEL_RD_DESC) begin
          assume (int'(rd_done.dst_idx) < JOBS);
          assume (desc_beat_seen[rd_done.dst_idx[JobIndexW-1:0]] &&
                  desc_open[rd_done.dst_idx[JobIndexW-1:0]]);
        end else if (rd_done.dst == MEL_RD_COPY) begin
          assume (int'(rd_done.dst_idx) < 2 && copy_open[rd_done.dst_idx[0]]);
        end else begin
          assume (int'(rd_done.dst_idx) < PAGES && fill_open[rd_done.dst_idx[PageIndexW-1:0]]);
        end
      end

      // context cache: one answer per lookup and per update
      if (ctx_lookup_rsp_valid) begin
        assume (int'(ctx_lookup_rsp.job) < JOBS);
        assume (lookup_open[ctx_lookup_rsp.job[JobIndexW-1:0]]);
      end
      if (ctxu_rsp_valid) begin
        assume (int'(ctxu_rsp.job) < JOBS);
        assume (update_open[ctxu_rsp.job[JobIndexW-1:0]]);
      end

      // array, normalizer and spill: a response only for work handed out
      if (pass_done_valid) begin
        assume (int'(pass_done_page) < PAGES && pass_open[pass_done_page[PageIndexW-1:0]]);
      end
      if (norm_done_valid) begin
        assume (int'(norm_done_page) < PAGES && norm_open[norm_done_page[PageIndexW-1:0]]);
      end
      if (sbuf_spill_done_valid) begin
        assume (int'(sbuf_spill_done_page) < PAGES &&
                sbuf_spill_open[sbuf_spill_done_page[PageIndexW-1:0]]);
      end
      if (norm_spill_done_valid) begin
        assume (int'(norm_spill_done_page) < PAGES &&
                norm_spill_open[norm_spill_done_page[PageIndexW-1:0]]);
      end

      // record writer
      if (rec_done_valid) begin
        assume (int'(rec_done.job) < JOBS && record_open[rec_done.job[JobIndexW-1:0]]);
      end
    end
  end

  // A cover run may steer the environment to valid one-head jobs of context 0 that take
  // cleared pages, with every neighbour ready and answering as soon as it may, so that a
  // deep trace is found in fewer solver calls.
  mel_desc_t landed_desc;

  assign landed_desc = mel_desc_t'(rd_beat.data);

  always_comb begin
    if (ONE_CONTEXT && rst_n) begin
      assume (!alloc.is_cmd && sq_halted == '0 && job_failed_in == '0 && job_wr_busy_in == '0);
      assume (ctx_lookup_ready && ctxu_ready && fill_req_ready && task_ready && rec_ready);
      assume (opnd_ready == '1 && page_hold == '0 && array_pass_ready && norm_pass_ready);
      assume (sbuf_spill_ready && norm_spill_ready);
      assume (rd_beat_valid == |(desc_open & ~desc_beat_seen));
      assume (rd_done_valid == |(desc_open & desc_beat_seen));
      assume (ctx_lookup_rsp_valid == |lookup_open && ctxu_rsp_valid == |update_open);
      assume (pass_done_valid == |pass_open && norm_done_valid == |norm_open);
      assume (sbuf_spill_done_valid == |sbuf_spill_open);
      assume (norm_spill_done_valid == |norm_spill_open);
      assume (rec_done_valid == |record_open);
      if (rd_beat_valid) begin
        assume (landed_desc.ctx == '0 && landed_desc.slot == '0 && landed_desc.head0 == '0 &&
                landed_desc.head_count == 6'd1 && landed_desc.tokens == 13'd1);
        assume (landed_desc.rsvd0 == '0 && landed_desc.rsvd1a == '0 &&
                landed_desc.rsvd1b == '0 && landed_desc.rsvd1c == '0 && landed_desc.rsvd3 == '0 &&
                landed_desc.opcode == '0);
        assume (landed_desc.q_addr[5:0] == '0 && landed_desc.k_addr[5:0] == '0 &&
                landed_desc.v_addr[5:0] == '0 && landed_desc.g_addr[5:0] == '0 &&
                landed_desc.o_addr[5:0] == '0 && landed_desc.head_stride[5:0] == '0 &&
                landed_desc.token_stride[5:0] == '0);
        assume (!rd_beat.err);
      end
      if (rd_done_valid) begin
        assume (!rd_done.err);
      end
      assume (prof_acq.committed && !prof_acq.params.dim128);
      assume (!ctx_lookup_rsp.err && !ctxu_rsp.err);
      assume (ctx_read_valid && ctx_read_fields.state == MEL_CTX_ACTIVE &&
              ctx_read_fields.head_count == 6'd1 && !ctx_read_fields.dim128 &&
              ctx_read_fields.fresh[0]);
    end
  end

  // properties
  a_admit_in_order :
  assert property (@(posedge clk) !rst_n || !dut.u_jobs.adm_fire || admit_in_order);

  a_lookup_in_order :
  assert property (@(posedge clk) !rst_n || !(ctx_lookup_valid && ctx_lookup_ready) ||
                   lookup_in_order);

  a_page_free :
  assert property (@(posedge clk) !rst_n || !page_setup_valid || page_free);

  a_page_pinned :
  assert property (@(posedge clk) !rst_n || !page_setup_valid || grant_looked_up);

  a_context_alone :
  assert property (@(posedge clk) !rst_n || !page_setup_valid || context_alone);

  a_alloc_free :
  assert property (@(posedge clk) !rst_n || !(alloc_valid && alloc_ready) || alloc_entry_free);

  a_record_once :
  assert property (@(posedge clk) !rst_n || !(rec_valid && rec_ready) || record_first);

  a_update_after_copy :
  assert property (@(posedge clk) !rst_n || !(ctxu_valid && ctxu_ready) || update_after_copy);

  a_record_after_copy :
  assert property (@(posedge clk) !rst_n || !(rec_valid && rec_ready) || record_after_copy);

  a_record_in_order :
  assert property (@(posedge clk) !rst_n || !(rec_valid && rec_ready) || record_in_order);

  a_spill_after_ahead :
  assert property (@(posedge clk) !rst_n || !spill_valid ||
                   !dut.u_jobs.ahead_wait[spill.job[JobIndexW-1:0]]);

  a_one_ahead :
  assert property (@(posedge clk) !rst_n || !(ctxu_valid && ctxu_ready &&
                   ctxu.op == MEL_CTXU_AHEAD) || !ahead_seen[ctxu.job[JobIndexW-1:0]]);

  a_rollback_range :
  assert property (@(posedge clk) !rst_n || !(ctxu_valid && ctxu.op == MEL_CTXU_ROLLBACK) ||
                   rollback_allowed);

  // lemmas for the induction step
  l_encoding :
  assert property (@(posedge clk) !rst_n || inv_encoding);

  l_entries :
  assert property (@(posedge clk) !rst_n || inv_entries);

  // no descriptor carries EXT, so admission never holds a pair or drops an entry
  logic no_pair;
  always_comb begin
    no_pair = dut.u_jobs.u_admit.absorbed_vec_q == '0 && dut.u_jobs.u_admit.pair_q == '0;
    for (int job = 0; job < JOBS; job++) begin
      if (desc_beat_seen[job] && dut.u_jobs.desc_q[job].ext) no_pair = 1'b0;
    end
  end

  l_no_pair :
  assert property (@(posedge clk) !rst_n || no_pair);

  l_records :
  assert property (@(posedge clk) !rst_n || inv_records);

  l_order :
  assert property (@(posedge clk) !rst_n || inv_order);

  l_lookups :
  assert property (@(posedge clk) !rst_n || inv_lookups);

  l_keys :
  assert property (@(posedge clk) !rst_n || inv_keys);

  l_dispatch :
  assert property (@(posedge clk) !rst_n || inv_dispatch);

  l_pages :
  assert property (@(posedge clk) !rst_n || inv_pages);

  l_copy :
  assert property (@(posedge clk) !rst_n || inv_copy);

  l_contexts :
  assert property (@(posedge clk) !rst_n || inv_contexts);

  l_record_order :
  assert property (@(posedge clk) !rst_n || inv_record_order);

  l_ahead :
  assert property (@(posedge clk) !rst_n || inv_ahead);

  l_rollback :
  assert property (@(posedge clk) !rst_n || inv_rollback);

  // reachability
  c_two_pages :
  cover property (@(posedge clk) rst_n && page_setup_valid && page_held != '0);

  c_record :
  cover property (@(posedge clk) rst_n && rec_valid && rec_ready && !rec_done.dropped);

  c_page_setup :
  cover property (@(posedge clk) rst_n && page_setup_valid);

  c_page_reused :
  cover property (@(posedge clk) rst_n && page_setup_valid && page_reused);

  c_context_shared :
  cover property (@(posedge clk) rst_n && page_setup_valid && context_shared);

  c_context_waits :
  cover property (@(posedge clk) rst_n && page_setup_valid && context_waits);

  c_context_handoff :
  cover property (@(posedge clk) rst_n && page_setup_valid && context_handoff);

  c_entry_reused :
  cover property (@(posedge clk) rst_n && alloc_valid && alloc_ready &&
                  entry_recorded[alloc_idx[JobIndexW-1:0]]);

  c_migrate_read :
  cover property (@(posedge clk) rst_n && copy_rd_req_valid && copy_rd_req_ready);

  c_record_order :
  cover property (@(posedge clk) rst_n && rec_valid && rec_ready && record_interleaved);

  c_ahead_answer :
  cover property (@(posedge clk) rst_n && ctxu_rsp_valid && !ctxu_rsp.err &&
                  dut.u_jobs.ahead_open_q[ctxu_rsp.job[JobIndexW-1:0]]);

  c_rollback :
  cover property (@(posedge clk) rst_n && ctxu_valid && ctxu_ready &&
                  ctxu.op == MEL_CTXU_ROLLBACK);

  c_ring_command :
  cover property (@(posedge clk) rst_n && rec_valid && rec_ready && rec.kind == MEL_REC_CMD &&
                  !job_posted[rec.job[JobIndexW-1:0]]);

  c_migrate_record :
  cover property (@(posedge clk) rst_n && rec_valid && rec_ready &&
                  migrate_copied[rec.job[JobIndexW-1:0]]);

endmodule

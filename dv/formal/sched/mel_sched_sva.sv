/* verilator lint_off UNUSEDSIGNAL */  // a monitor takes whole port structs and uses a few fields
module mel_sched_sva
  import mel_pkg::*;
#(
    parameter int unsigned JOBS    = 4,
    parameter int unsigned PAGES   = 4,
    parameter int unsigned NUM_CTX = 8
) (
    input logic clk,
    input logic rst_n,
    input logic alloc_valid,
    input logic alloc_ready,
    input logic [MEL_JOB_W-1:0] alloc_idx,
    input mel_alloc_t alloc,
    input logic rd_beat_valid,
    input mel_rd_beat_t rd_beat,
    input logic rd_done_valid,
    input mel_rd_done_t rd_done,
    input logic ctx_lookup_valid,
    input logic ctx_lookup_ready,
    input mel_ctx_lookup_t ctx_lookup,
    input logic ctx_lookup_rsp_valid,
    input mel_ctx_lookup_rsp_t ctx_lookup_rsp,
    input logic ctxu_valid,
    input logic ctxu_ready,
    input mel_ctxu_t ctxu,
    input logic ctxu_rsp_valid,
    input mel_ctxu_rsp_t ctxu_rsp,
    input logic fill_req_valid,
    input logic fill_req_ready,
    input mel_rd_req_t fill_req,
    input logic copy_rd_req_valid,
    input logic copy_rd_req_ready,
    input mel_rd_req_t copy_rd_req,
    input logic page_setup_valid,
    input mel_page_setup_t page_setup,
    input logic [15:0] page_abort,
    input logic pass_start,
    input mel_pass_t pass,
    input logic pass_done_valid,
    input logic [MEL_PAGE_W-1:0] pass_done_page,
    input logic norm_done_valid,
    input logic [MEL_PAGE_W-1:0] norm_done_page,
    input logic spill_valid,
    input mel_spill_t spill,
    input logic sbuf_spill_done_valid,
    input logic [MEL_PAGE_W-1:0] sbuf_spill_done_page,
    input logic norm_spill_done_valid,
    input logic [MEL_PAGE_W-1:0] norm_spill_done_page,
    input logic rec_valid,
    input logic rec_ready,
    input mel_rec_req_t rec,
    input logic rec_done_valid,
    input mel_rec_done_t rec_done,
    input logic admit_valid,
    input logic [MEL_JOB_W-1:0] admit_job,
    input mel_err_e admit_code,
    input logic start_valid,
    input logic [MEL_JOB_W-1:0] start_job,
    input logic [MEL_JOB_W-1:0] grant_job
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
      .admit_valid(admit_valid),
      .admit_job(admit_job),
      .admit_code(admit_code),
      .start_valid(start_valid),
      .start_job(start_job),
      .grant_job(grant_job),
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

  localparam int unsigned JobIndexW = (JOBS > 1) ? $clog2(JOBS) : 1;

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
      job_state[job] = 4'(u_jobs.state_q[job]);
      job_cmd[job] = u_jobs.cmd_q[job];
      job_posted[job] = u_jobs.alloc_q[job].is_cmd;
      job_op[job] = u_jobs.op_q[job];
      job_fields[job] = u_jobs.fields_q[job];
      job_command[job] = u_jobs.alloc_q[job].cmd;
      job_key[job] = u_jobs.key_q[job];
      job_blockers[job] = u_jobs.blockers_q[job];
      job_rec_blockers[job] = u_jobs.rec_blockers_q[job];
      job_result[job] = u_jobs.code_q[job];
      job_desc_ctx[job] = u_jobs.desc_q[job].ctx;
      job_cmd_ctx[job] = u_jobs.alloc_q[job].cmd.ctx;
      order_slot[job] = u_jobs.u_admit.u_order.g_ring.storage[job];
    end
    for (int slot = 0; slot < 2; slot++) begin
      lookup_slot[slot] = u_jobs.u_admit.u_lookup.g_ring.storage[slot];
      half_state[slot] = 3'(u_copy.half_q[slot]);
    end
    for (int page = 0; page < PAGES; page++) begin
      page_state[page] = 3'(u_pages.state_q[page]);
      page_job[page] = u_pages.job_q[page];
      page_sdone[page] = u_pages.sdone_q[page];
      page_ndone[page] = u_pages.ndone_q[page];
      page_abort_sent[page] = u_pages.abort_sent_q[page];
      page_snapshot[page] = u_pages.snap_q[page];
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
    if (u_jobs.answer_valid_q) begin
      answer_open[u_jobs.answer_q.job[JobIndexW-1:0]] = 1'b1;
    end
  end

  mel_sched_inv #(
      .JOBS(JOBS),
      .PAGES(PAGES),
      .NUM_CTX(NUM_CTX)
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
      .key_valid(u_jobs.key_valid_q),
      .key_global(u_jobs.key_global_q),
      .key(job_key),
      .blockers(job_blockers),
      .pinned(u_jobs.pinned_q),
      .landed(u_jobs.landed_q),
      .desc_ctx(job_desc_ctx),
      .cmd_ctx(job_cmd_ctx),
      .code(job_result),
      .rec_blockers(job_rec_blockers),
      .op(job_op),
      .fields(job_fields),
      .command(job_command),
      .ahead_todo(u_jobs.ahead_todo_q),
      .ahead_open(u_jobs.ahead_open_q),
      .ahead_wait(u_jobs.ahead_wait_q),
      .ahead_fail(u_jobs.ahead_fail_q),
      .abort(u_jobs.abort_q),
      .held(u_jobs.u_admit.held_q),
      .held_idx(u_jobs.u_admit.held_idx_q),
      .held_cmd(u_jobs.u_admit.held_cmd_q),
      .held_posted(u_jobs.u_admit.held_posted_q),
      .held_desc_err(u_jobs.u_admit.held_desc_err_q),
      .desc_err(u_jobs.desc_err_q),
      .held_global(u_jobs.u_admit.held_global_q),
      .held_code(u_jobs.u_admit.held_code_q),
      .held_ctx(u_jobs.u_admit.held_ctx_q),
      .order_count(u_jobs.u_admit.u_order.count),
      .order_rd_ptr(u_jobs.u_admit.u_order.g_ring.rd_ptr),
      .order_wr_ptr(u_jobs.u_admit.u_order.g_ring.wr_ptr),
      .order_slot(order_slot),
      .lookup_count(u_jobs.u_admit.u_lookup.count),
      .lookup_rd_ptr(u_jobs.u_admit.u_lookup.g_ring.rd_ptr),
      .lookup_wr_ptr(u_jobs.u_admit.u_lookup.g_ring.wr_ptr),
      .lookup_slot(lookup_slot),
      .disp_high(u_jobs.u_disp.high_q),
      .disp_out_valid(u_jobs.u_disp.out_valid_q),
      .disp_out_job(u_jobs.u_disp.out_job_q),
      .disp_task_job(u_jobs.disp_task.job),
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
      .copy_owner_valid(u_copy.owner_valid_q),
      .copy_head_valid(u_copy.cursor_q != 3'd0),
      .copy_todo(u_copy.todo_q != '0),
      .copy_owner(u_copy.owner_q),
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


  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic

  // fetch order
  a_admit_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) admit_valid |-> admit_in_order)
  else $error("mel_sched_sva: entry %0d admitted ahead of an older entry", admit_job);

  a_lookup_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_lookup_valid && ctx_lookup_ready |->
                   lookup_in_order)
  else $error("mel_sched_sva: lookup of entry %0d out of fetch order", ctx_lookup.job);

  // pages
  a_page_free :
  assert property (@(posedge clk) disable iff (!rst_n) page_setup_valid |-> page_free)
  else $error("mel_sched_sva: page %0d set up while another entry holds it", page_setup.page);

  a_page_pinned :
  assert property (@(posedge clk) disable iff (!rst_n) page_setup_valid |-> grant_looked_up)
  else $error("mel_sched_sva: page %0d given to entry %0d, which holds no cache line",
              page_setup.page, grant_job);

  a_context_alone :
  assert property (@(posedge clk) disable iff (!rst_n) page_setup_valid |-> context_alone)
  else $error("mel_sched_sva: entry %0d takes page %0d while another entry of its context holds one",
              grant_job, page_setup.page);

  // retirement
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid && alloc_ready |->
                   alloc_entry_free)
  else $error("mel_sched_sva: entry %0d allocated before its record returned", alloc_idx);

  a_record_once :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid && rec_ready |-> record_first)
  else $error("mel_sched_sva: record of entry %0d that is free or already recorded", rec.job);

  // migrations
  a_update_after_copy :
  assert property (@(posedge clk) disable iff (!rst_n) ctxu_valid && ctxu_ready |->
                   update_after_copy)
  else $error("mel_sched_sva: table update of entry %0d with a copy read open", ctxu.job);

  a_record_after_copy :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid && rec_ready |->
                   record_after_copy)
  else $error("mel_sched_sva: record of entry %0d with a copy read open", rec.job);

  // record order of one context
  a_record_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid && rec_ready |-> record_in_order)
  else $error("mel_sched_sva: record of entry %0d ahead of an older entry of context %0d",
              rec.job, fetched_ctx[rec.job[JobIndexW-1:0]]);

  // ring contexts
  a_spill_after_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) spill_valid |->
                   !u_jobs.ahead_wait[spill.job[JobIndexW-1:0]])
  else $error("mel_sched_sva: spill of entry %0d while its write-ahead is open", spill.job);

  a_one_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) ctxu_valid && ctxu_ready &&
                   ctxu.op == MEL_CTXU_AHEAD |-> !ahead_seen[ctxu.job[JobIndexW-1:0]])
  else $error("mel_sched_sva: second write-ahead of entry %0d", ctxu.job);

  a_rollback_range :
  assert property (@(posedge clk) disable iff (!rst_n) ctxu_valid &&
                   ctxu.op == MEL_CTXU_ROLLBACK |-> rollback_allowed)
  else $error("mel_sched_sva: rollback of entry %0d outside the range of its start fields",
              ctxu.job);

  // lemmas of the induction proof
  a_lemma_encoding :
  assert property (@(posedge clk) disable iff (!rst_n) inv_encoding)
  else $error("mel_sched_sva: state encoding or queue pointers out of range");

  a_lemma_entries :
  assert property (@(posedge clk) disable iff (!rst_n) inv_entries)
  else $error("mel_sched_sva: entry states disagree with the fetch order model");

  a_lemma_records :
  assert property (@(posedge clk) disable iff (!rst_n) inv_records)
  else $error("mel_sched_sva: record or table update disagrees with its entry");

  a_lemma_order :
  assert property (@(posedge clk) disable iff (!rst_n) inv_order)
  else $error("mel_sched_sva: fetch order queue disagrees with the entries");

  a_lemma_lookups :
  assert property (@(posedge clk) disable iff (!rst_n) inv_lookups)
  else $error("mel_sched_sva: lookup queue disagrees with the entries");

  a_lemma_keys :
  assert property (@(posedge clk) disable iff (!rst_n) inv_keys)
  else $error("mel_sched_sva: context keys or blockers disagree with the entries");

  a_lemma_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n) inv_dispatch)
  else $error("mel_sched_sva: head task of an entry that is not running");

  a_lemma_pages :
  assert property (@(posedge clk) disable iff (!rst_n) inv_pages)
  else $error("mel_sched_sva: page states disagree with the page holders");

  a_lemma_copy :
  assert property (@(posedge clk) disable iff (!rst_n) inv_copy)
  else $error("mel_sched_sva: copy engine disagrees with its owner");

  a_lemma_contexts :
  assert property (@(posedge clk) disable iff (!rst_n) inv_contexts)
  else $error("mel_sched_sva: context keys disagree with the fetched contexts");

  a_lemma_record_order :
  assert property (@(posedge clk) disable iff (!rst_n) inv_record_order)
  else $error("mel_sched_sva: record blockers disagree with the admission order");

  a_lemma_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) inv_ahead)
  else $error("mel_sched_sva: write-ahead state disagrees with the table updates");

  a_lemma_rollback :
  assert property (@(posedge clk) disable iff (!rst_n) inv_rollback)
  else $error("mel_sched_sva: rollback update disagrees with its start fields");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind mel_sched mel_sched_sva #(
    .JOBS   (CFG.num_jobs),
    .PAGES  (CFG.num_pages),
    .NUM_CTX(CFG.num_ctx)
) u_sched_sva (
    .*,
    .admit_valid(u_jobs.adm_fire),
    .admit_job(MEL_JOB_W'(u_jobs.adm_idx)),
    .admit_code(u_jobs.adm_code),
    .start_valid(u_jobs.start_fire),
    .start_job(MEL_JOB_W'(u_jobs.start_idx)),
    .grant_job(u_jobs.disp_task.job)
);

/* verilator lint_off UNUSEDSIGNAL */  // a monitor takes whole port structs and uses a few fields
module mel_sched_sva
  import mel_pkg::*;
#(
    parameter int unsigned JOBS  = 4,
    parameter int unsigned PAGES = 4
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
  logic page_reused;
  logic [JOBS-1:0] entry_live;
  logic [PAGES-1:0] page_held;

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
      .page_reused(page_reused),
      .entry_live(entry_live),
      .page_held(page_held)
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

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind mel_sched mel_sched_sva #(
    .JOBS (CFG.num_jobs),
    .PAGES(CFG.num_pages)
) u_sched_sva (
    .*,
    .admit_valid(u_jobs.adm_fire),
    .admit_job(MEL_JOB_W'(u_jobs.adm_idx)),
    .grant_job(u_jobs.disp_task.job)
);

/* verilator lint_off UNUSEDSIGNAL */  // a monitor takes whole port structs and uses a few fields
module mel_sched_track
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

    // inside the scheduler
    input logic admit_valid,
    input logic [MEL_JOB_W-1:0] admit_job,
    input mel_err_e admit_code,
    input logic start_valid,
    input logic [MEL_JOB_W-1:0] start_job,
    input logic [MEL_JOB_W-1:0] grant_job,

    // open requests of the neighbours, per entry
    output logic [JOBS-1:0] desc_open,
    output logic [JOBS-1:0] desc_beat_seen,
    output logic [JOBS-1:0] lookup_open,
    output logic [JOBS-1:0] update_open,
    output logic [JOBS-1:0] record_open,

    // open work, per page
    output logic [PAGES-1:0] fill_open,
    output logic [PAGES-1:0] pass_open,
    output logic [PAGES-1:0] norm_open,
    output logic [PAGES-1:0] sbuf_spill_open,
    output logic [PAGES-1:0] norm_spill_open,
    output logic [PAGES-1:0] page_reading,
    output logic [1:0] copy_open,

    // facts for the properties
    output logic admit_in_order,
    output logic lookup_in_order,
    output logic page_free,
    output logic context_alone,
    output logic grant_looked_up,
    output logic alloc_entry_free,
    output logic record_first,
    output logic update_after_copy,
    output logic record_after_copy,
    output logic context_shared,
    output logic context_waits,
    output logic context_handoff,
    output logic page_reused,
    output logic record_in_order,
    output logic record_interleaved,
    output logic [JOBS-1:0] entry_live,
    output logic [PAGES-1:0] page_held,

    // state of the model, for the lemmas
    output logic [JOBS-1:0] entry_admitted,
    output logic [JOBS-1:0] entry_recorded,
    output logic [JOBS-1:0] entry_pinned,
    output logic [MEL_CTX_W-1:0] entry_ctx[JOBS],
    output logic [JOBS-1:0] entry_older[JOBS],
    output logic [JOBS-1:0] lookup_passed,
    output logic [MEL_JOB_W-1:0] page_owner[PAGES],
    output logic [PAGES-1:0] spilled_sbuf,
    output logic [PAGES-1:0] spilled_norm,
    output logic [MEL_JOB_W-1:0] copy_job[2],
    output logic [15:0] fetched_ctx[JOBS],
    output logic [JOBS-1:0] entry_refused,
    output logic [JOBS-1:0] entry_started,
    output logic [JOBS-1:0] older_unrecorded[JOBS],

    // table updates of ring contexts
    output logic [JOBS-1:0] ahead_seen,
    output logic [PAGES-1:0] spill_snapshot,
    output logic rollback_allowed
);

  localparam int unsigned JobIndexW = (JOBS > 1) ? $clog2(JOBS) : 1;
  localparam int unsigned PageIndexW = (PAGES > 1) ? $clog2(PAGES) : 1;

  typedef logic [JobIndexW-1:0] job_idx_t;
  typedef logic [PageIndexW-1:0] page_idx_t;

  logic alloc_fire;
  logic lookup_fire;
  logic update_fire;
  logic fill_fire;
  logic record_fire;
  job_idx_t lookup_idx;
  job_idx_t grant_idx;

  assign alloc_fire  = alloc_valid && alloc_ready;
  assign lookup_fire = ctx_lookup_valid && ctx_lookup_ready;
  assign update_fire = ctxu_valid && ctxu_ready;
  assign fill_fire   = fill_req_valid && fill_req_ready;
  assign record_fire = rec_valid && rec_ready;

  // entries in fetch order
  // Order is kept as a matrix rather than as sequence numbers, which would wrap while an old
  // entry stays live. A lookup marks itself and every older live entry as passed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_live <= '0;
      entry_admitted <= '0;
      entry_recorded <= '0;
      entry_pinned <= '0;
      lookup_passed <= '0;
      desc_open <= '0;
      desc_beat_seen <= '0;
      lookup_open <= '0;
      update_open <= '0;
      record_open <= '0;
      for (int job = 0; job < JOBS; job++) begin
        entry_older[job] <= '0;
        entry_ctx[job] <= '0;
      end
    end else begin
      for (int job = 0; job < JOBS; job++) begin
        if (alloc_fire && int'(alloc_idx) == job) begin
          entry_live[job] <= 1'b1;
          entry_admitted[job] <= 1'b0;
          entry_recorded[job] <= 1'b0;
          entry_pinned[job] <= 1'b0;
          lookup_passed[job] <= 1'b0;
          entry_older[job] <= '0;
          desc_open[job] <= !alloc.is_cmd;
          desc_beat_seen[job] <= 1'b0;
        end else begin
          if (rec_done_valid && int'(rec_done.job) == job) begin
            entry_live[job] <= 1'b0;
          end
          if (alloc_fire) begin
            entry_older[job][job_idx_t'(alloc_idx)] <= entry_live[job];
          end
          if (lookup_fire && (int'(ctx_lookup.job) == job ||
                              (entry_live[job] && entry_older[job][lookup_idx]))) begin
            lookup_passed[job] <= 1'b1;
          end
        end

        if (rd_beat_valid && rd_beat.dst == MEL_RD_DESC && int'(rd_beat.dst_idx) == job) begin
          desc_beat_seen[job] <= 1'b1;
        end
        if (rd_done_valid && rd_done.dst == MEL_RD_DESC && int'(rd_done.dst_idx) == job) begin
          desc_open[job] <= 1'b0;
        end
        if (admit_valid && int'(admit_job) == job) begin
          entry_admitted[job] <= 1'b1;
        end

        if (ctx_lookup_rsp_valid && int'(ctx_lookup_rsp.job) == job) begin
          lookup_open[job]  <= 1'b0;
          entry_pinned[job] <= !ctx_lookup_rsp.err;
        end
        if (lookup_fire && int'(ctx_lookup.job) == job) begin
          lookup_open[job] <= 1'b1;
          entry_ctx[job]   <= ctx_lookup.ctx;
        end
        if (ctxu_rsp_valid && int'(ctxu_rsp.job) == job) begin
          update_open[job] <= 1'b0;
        end
        if (update_fire && int'(ctxu.job) == job) begin
          update_open[job] <= 1'b1;
        end
        if (rec_done_valid && int'(rec_done.job) == job) begin
          record_open[job] <= 1'b0;
        end
        if (record_fire && int'(rec.job) == job) begin
          record_open[job] <= 1'b1;
          entry_recorded[job] <= 1'b1;
        end
      end
    end
  end

  // page holders, from setup to the abort strobe or both responses of the last spill
  logic [1:0] fill_count[PAGES];
  logic [3:0] pass_count[PAGES];
  logic [3:0] norm_count[PAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_held <= '0;
      spilled_sbuf <= '0;
      spilled_norm <= '0;
      spill_snapshot <= '0;
      sbuf_spill_open <= '0;
      norm_spill_open <= '0;
      for (int page = 0; page < PAGES; page++) begin
        page_owner[page] <= '0;
        fill_count[page] <= '0;
        pass_count[page] <= '0;
        norm_count[page] <= '0;
      end
    end else begin
      for (int page = 0; page < PAGES; page++) begin
        automatic logic sbuf_done = sbuf_spill_done_valid && int'(sbuf_spill_done_page) == page;
        automatic logic norm_done = norm_spill_done_valid && int'(norm_spill_done_page) == page;
        automatic logic started = pass_start && int'(pass.page) == page;
        automatic logic fill_taken = fill_fire && int'(fill_req.dst_idx) == page;
        automatic logic fill_back = rd_done_valid && rd_done.dst inside {MEL_RD_STATE, MEL_RD_ZNORM} &&
            int'(rd_done.dst_idx) == page;

        if (page_setup_valid && int'(page_setup.page) == page) begin
          page_held[page] <= 1'b1;
          page_owner[page] <= grant_job;
          spilled_sbuf[page] <= 1'b0;
          spilled_norm[page] <= 1'b0;
        end else begin
          if (sbuf_done) begin
            spilled_sbuf[page] <= 1'b1;
          end
          if (norm_done) begin
            spilled_norm[page] <= 1'b1;
          end
          // a snapshot leaves the page with its holder
          if (spilled_sbuf[page] && spilled_norm[page] && spill_snapshot[page]) begin
            spilled_sbuf[page] <= 1'b0;
            spilled_norm[page] <= 1'b0;
          end
          if (page_abort[page] ||
              (spilled_sbuf[page] && spilled_norm[page] && !spill_snapshot[page])) begin
            page_held[page] <= 1'b0;
          end
        end

        if (spill_valid && int'(spill.page) == page) begin
          sbuf_spill_open[page] <= 1'b1;
          norm_spill_open[page] <= 1'b1;
          spill_snapshot[page]  <= spill.snapshot;
        end else begin
          if (sbuf_done) begin
            sbuf_spill_open[page] <= 1'b0;
          end
          if (norm_done) begin
            norm_spill_open[page] <= 1'b0;
          end
        end

        fill_count[page] <= fill_count[page] + 2'(fill_taken) - 2'(fill_back);
        pass_count[page] <= pass_count[page] + 4'(started) -
            4'(pass_done_valid && int'(pass_done_page) == page);
        norm_count[page] <= norm_count[page] + 4'(started) -
            4'(norm_done_valid && int'(norm_done_page) == page);
      end
    end
  end

  // the read engine counts a fill from the cycle after it is taken
  logic [PAGES-1:0] fill_taken_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_taken_last <= '0;
    end else begin
      for (int page = 0; page < PAGES; page++) begin
        fill_taken_last[page] <= fill_fire && int'(fill_req.dst_idx) == page;
      end
    end
  end

  always_comb begin
    for (int page = 0; page < PAGES; page++) begin
      fill_open[page] = fill_count[page] != '0;
      pass_open[page] = pass_count[page] != '0;
      norm_open[page] = norm_count[page] != '0;
      page_reading[page] = fill_open[page] || fill_taken_last[page];
    end
  end

  // copy reads open, per half of the copy buffer
  logic copy_fire;
  logic copy_back;

  assign copy_fire = copy_rd_req_valid && copy_rd_req_ready;
  assign copy_back = rd_done_valid && rd_done.dst == MEL_RD_COPY;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_open <= '0;
      copy_job[0] <= '0;
      copy_job[1] <= '0;
    end else begin
      for (int half = 0; half < 2; half++) begin
        if (copy_fire && int'(copy_rd_req.dst_idx) == half) begin
          copy_open[half] <= 1'b1;
          copy_job[half]  <= copy_rd_req.job;
        end else if (copy_back && int'(rd_done.dst_idx) == half) begin
          copy_open[half] <= 1'b0;
        end
      end
    end
  end

  // pages that have been set up and released since reset
  logic [PAGES-1:0] page_released;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_released <= '0;
    end else begin
      for (int page = 0; page < PAGES; page++) begin
        if (page_held[page] && (page_abort[page] ||
                                (spilled_sbuf[page] && spilled_norm[page] && !spill_snapshot[page])))
        begin
          page_released[page] <= 1'b1;
        end
      end
    end
  end

  // entries that saw an older entry of their context take a page
  logic [JOBS-1:0] waiting_now;
  logic [JOBS-1:0] entry_waited;

  always_comb begin
    for (int job = 0; job < JOBS; job++) begin
      waiting_now[job] = entry_live[job] && entry_pinned[job] && entry_older[grant_idx][job] &&
          entry_ctx[job] == entry_ctx[grant_idx];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_waited <= '0;
    end else begin
      for (int job = 0; job < JOBS; job++) begin
        if (alloc_fire && int'(alloc_idx) == job) begin
          entry_waited[job] <= 1'b0;
        end else if (page_setup_valid && waiting_now[job]) begin
          entry_waited[job] <= 1'b1;
        end
      end
    end
  end

  // fetched contexts and admission order of unrecorded entries
  // The context comes from the fetched descriptor or command and the order from the admission
  // strobe, so that neither is taken from the blockers the unit keeps.
  mel_desc_t beat_desc;
  job_idx_t record_idx;
  logic record_exempt;
  logic [JOBS-1:0] record_given;
  logic [JOBS-1:0] older_given;
  logic [JOBS-1:0] entry_passed;

  assign beat_desc  = mel_desc_t'(rd_beat.data);
  assign record_idx = job_idx_t'(rec.job);

  always_comb begin
    record_given = '0;
    if (record_fire) begin
      record_given[record_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_refused <= '0;
      entry_started <= '0;
      older_given <= '0;
      entry_passed <= '0;
      for (int job = 0; job < JOBS; job++) begin
        fetched_ctx[job] <= '0;
        older_unrecorded[job] <= '0;
      end
    end else begin
      for (int job = 0; job < JOBS; job++) begin
        automatic logic same_ctx = fetched_ctx[record_idx] == fetched_ctx[job];

        older_unrecorded[job] <= older_unrecorded[job] & ~record_given;
        if (alloc_fire && int'(alloc_idx) == job) begin
          fetched_ctx[job] <= alloc.cmd.ctx;
          entry_refused[job] <= 1'b0;
          entry_started[job] <= 1'b0;
          older_unrecorded[job] <= '0;
          older_given[job] <= 1'b0;
          entry_passed[job] <= 1'b0;
        end else begin
          if (rd_beat_valid && rd_beat.dst == MEL_RD_DESC && int'(rd_beat.dst_idx) == job &&
              !entry_admitted[job]) begin
            fetched_ctx[job] <= beat_desc.ctx;
          end
          if (admit_valid && int'(admit_job) == job) begin
            entry_refused[job] <= admit_code != MEL_ERR_OK;
            older_unrecorded[job] <= entry_live & entry_admitted & ~entry_recorded & ~record_given;
          end
          if (start_valid && int'(start_job) == job) begin
            entry_started[job] <= 1'b1;
          end
          if (record_given[job]) begin
            older_unrecorded[job] <= '0;
          end

          // an older record of its context, then a younger one of another context
          if (record_fire && older_unrecorded[job][record_idx] && same_ctx) begin
            older_given[job] <= 1'b1;
          end
          if (record_fire && !record_exempt && older_unrecorded[record_idx][job] && !same_ctx &&
              older_given[job]) begin
            entry_passed[job] <= 1'b1;
          end
        end
      end
    end
  end

  // facts for this cycle
  job_idx_t admit_idx;

  assign admit_idx = job_idx_t'(admit_job);
  assign grant_idx = job_idx_t'(grant_job);
  assign lookup_idx = job_idx_t'(ctx_lookup.job);

  always_comb begin
    admit_in_order = entry_live[admit_idx] && !entry_admitted[admit_idx];
    for (int job = 0; job < JOBS; job++) begin
      if (entry_live[job] && !entry_admitted[job] && entry_older[job][admit_idx]) begin
        admit_in_order = 1'b0;
      end
    end

    lookup_in_order = !lookup_passed[lookup_idx];

    page_free = !page_held[page_idx_t'(page_setup.page)];
    grant_looked_up = entry_pinned[grant_idx];
    context_alone = 1'b1;
    for (int page = 0; page < PAGES; page++) begin
      if (page_held[page] && job_idx_t'(page_owner[page]) != grant_idx &&
          entry_ctx[job_idx_t'(page_owner[page])] == entry_ctx[grant_idx]) begin
        context_alone = 1'b0;
      end
    end

    context_shared = 1'b0;
    context_waits  = 1'b0;
    for (int job = 0; job < JOBS; job++) begin
      if (entry_live[job] && entry_pinned[job] && job_idx_t'(job) != grant_idx &&
          entry_ctx[job] == entry_ctx[grant_idx]) begin
        context_shared = 1'b1;
        context_waits  = context_waits || waiting_now[job];
      end
    end
    context_handoff = entry_waited[grant_idx];
    page_reused = page_released[page_idx_t'(page_setup.page)];

    update_after_copy = 1'b1;
    record_after_copy = 1'b1;
    for (int half = 0; half < 2; half++) begin
      if (copy_open[half] && copy_job[half] == ctxu.job) begin
        update_after_copy = 1'b0;
      end
      if (copy_open[half] && copy_job[half] == rec.job) begin
        record_after_copy = 1'b0;
      end
    end

    // a job refused at admission or aborted before its start may pass older entries
    record_exempt = entry_refused[record_idx] ||
        (rec.code == MEL_ERR_ABORTED && !entry_started[record_idx]);
    record_in_order = 1'b1;
    for (int job = 0; job < JOBS; job++) begin
      if (!record_exempt && older_unrecorded[record_idx][job] &&
          fetched_ctx[job] == fetched_ctx[record_idx]) begin
        record_in_order = 1'b0;
      end
    end
    record_interleaved = !record_exempt && entry_passed[record_idx];

    alloc_entry_free = !entry_live[job_idx_t'(alloc_idx)];
    record_first = entry_live[job_idx_t'(rec.job)] && !entry_recorded[job_idx_t'(rec.job)];
  end

  // write-aheads since allocation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_seen <= '0;
    end else begin
      for (int job = 0; job < JOBS; job++) begin
        if (alloc_fire && int'(alloc_idx) == job) begin
          ahead_seen[job] <= 1'b0;
        end else if (update_fire && ctxu.op == MEL_CTXU_AHEAD && int'(ctxu.job) == job) begin
          ahead_seen[job] <= 1'b1;
        end
      end
    end
  end

  // A rollback of n positions needs every head of its range written and n positions deep in
  // the fields that the entry started on, which its update carries.
  always_comb begin
    automatic mel_ctx_fields_t fields = ctxu.fields;
    automatic logic [32:0] heads = (33'd1 << fields.head_count) - 33'd1;
    rollback_allowed = ctxu.positions != '0 && 32'(ctxu.positions) <= MEL_MAX_ROLLBACK &&
        ctxu.head_mask != '0 && (ctxu.head_mask & ~heads[31:0]) == '0;
    for (int head = 0; head < MEL_MAX_HEADS; head++) begin
      if (ctxu.head_mask[head] && (fields.fresh[head] || fields.run[head] < ctxu.positions)) begin
        rollback_allowed = 1'b0;
      end
    end
  end

endmodule

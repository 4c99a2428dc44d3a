/* verilator lint_off UNUSEDSIGNAL */  // lemmas take whole words and read some bits
module mel_sched_inv
  import mel_pkg::*;
#(
    parameter int unsigned JOBS    = 4,
    parameter int unsigned PAGES   = 4,
    parameter int unsigned NUM_CTX = 8,
    localparam int unsigned JobIndexW = (JOBS > 1) ? $clog2(JOBS) : 1
) (
    // reference model
    input logic [JOBS-1:0] entry_live,
    input logic [JOBS-1:0] entry_admitted,
    input logic [JOBS-1:0] entry_recorded,
    input logic [JOBS-1:0] entry_pinned,
    input logic [MEL_CTX_W-1:0] entry_ctx[JOBS],
    input logic [JOBS-1:0] entry_older[JOBS],
    input logic [JOBS-1:0] lookup_passed,
    input logic [JOBS-1:0] lookup_open,
    input logic [JOBS-1:0] update_open,
    input logic [JOBS-1:0] record_open,
    input logic [PAGES-1:0] page_held,
    input logic [MEL_JOB_W-1:0] page_owner[PAGES],
    input logic [PAGES-1:0] spilled_sbuf,
    input logic [PAGES-1:0] spilled_norm,
    input logic [PAGES-1:0] sbuf_spill_open,
    input logic [PAGES-1:0] norm_spill_open,
    input logic [1:0] copy_open,
    input logic [MEL_JOB_W-1:0] copy_job[2],
    input logic [JOBS-1:0] desc_open,
    input logic [JOBS-1:0] desc_beat_seen,
    input logic [15:0] fetched_ctx[JOBS],
    input logic [JOBS-1:0] entry_refused,
    input logic [JOBS-1:0] entry_started,
    input logic [JOBS-1:0] older_unrecorded[JOBS],
    input logic [JOBS-1:0] ahead_seen,
    input logic [PAGES-1:0] spill_snapshot,

    // job table
    input logic [3:0] job_state[JOBS],
    input logic [JOBS-1:0] job_cmd,
    input logic [JOBS-1:0] job_posted,
    input logic [JOBS-1:0] key_valid,
    input logic [JOBS-1:0] key_global,
    input logic [15:0] key[JOBS],
    input logic [JOBS-1:0] blockers[JOBS],
    input logic [JOBS-1:0] pinned,
    input logic [JOBS-1:0] landed,
    input logic [15:0] desc_ctx[JOBS],
    input logic [15:0] cmd_ctx[JOBS],
    input mel_err_e code[JOBS],
    input logic [JOBS-1:0] rec_blockers[JOBS],
    input mel_ctxu_op_e op[JOBS],
    input mel_ctx_fields_t fields[JOBS],
    input mel_cmd_t command[JOBS],
    input logic [JOBS-1:0] ahead_todo,
    input logic [JOBS-1:0] ahead_open,
    input logic [JOBS-1:0] ahead_wait,
    input logic [JOBS-1:0] ahead_fail,
    input logic [JOBS-1:0] abort,

    // admission
    input logic held,
    input logic [JobIndexW-1:0] held_idx,
    input logic held_cmd,
    input logic held_posted,
    input logic held_desc_err,
    input logic [JOBS-1:0] desc_err,
    input logic held_global,
    input mel_err_e held_code,
    input logic [15:0] held_ctx,
    input logic [$clog2(JOBS+1)-1:0] order_count,
    input logic [JobIndexW-1:0] order_rd_ptr,
    input logic [JobIndexW-1:0] order_wr_ptr,
    input logic [JobIndexW-1:0] order_slot[JOBS],
    input logic [1:0] lookup_count,
    input logic lookup_rd_ptr,
    input logic lookup_wr_ptr,
    input mel_ctx_lookup_t lookup_slot[2],

    // dispatch and retirement
    input logic disp_high,
    input logic disp_out_valid,
    input logic [JobIndexW-1:0] disp_out_job,
    input logic [MEL_JOB_W-1:0] disp_task_job,
    input logic ctxu_valid,
    input logic [MEL_JOB_W-1:0] ctxu_job,
    input mel_ctxu_op_e ctxu_op,
    input logic rec_valid,
    input logic [MEL_JOB_W-1:0] rec_job,
    input mel_err_e rec_code,

    // pages
    input logic [2:0] page_state[PAGES],
    input logic [MEL_JOB_W-1:0] page_job[PAGES],
    input logic [PAGES-1:0] page_sdone,
    input logic [PAGES-1:0] page_ndone,
    input logic [PAGES-1:0] page_abort_sent,
    input logic [PAGES-1:0] page_snapshot,

    // copy engine
    input logic copy_owner_valid,
    input logic copy_head_valid,
    input logic copy_todo,
    input logic [JobIndexW-1:0] copy_owner,
    input logic [2:0] half_state[2],
    input logic copy_rd_valid,
    input logic [MEL_JOB_W-1:0] copy_rd_job,
    input logic [MEL_DSTIDX_W-1:0] copy_rd_half,

    // lemmas
    output logic inv_encoding,
    output logic inv_entries,
    output logic inv_records,
    output logic inv_order,
    output logic inv_lookups,
    output logic inv_keys,
    output logic inv_dispatch,
    output logic inv_pages,
    output logic inv_copy,
    output logic inv_contexts,
    output logic inv_record_order,
    output logic inv_ahead,
    output logic inv_rollback
);

  // encodings of the unit's state types
  localparam logic [3:0] EFree = 4'd0;
  localparam logic [3:0] EDesc = 4'd1;
  localparam logic [3:0] ELookup = 4'd2;
  localparam logic [3:0] EOrder = 4'd3;
  localparam logic [3:0] ERun = 4'd4;
  localparam logic [3:0] ECopy = 4'd5;
  localparam logic [3:0] EDrain = 4'd6;
  localparam logic [3:0] EUpdate = 4'd7;
  localparam logic [3:0] EUpwait = 4'd8;
  localparam logic [3:0] ERecord = 4'd9;
  localparam logic [3:0] ERecwait = 4'd10;
  localparam logic [2:0] PFree = 3'd0;
  localparam logic [2:0] PLoad = 3'd1;
  localparam logic [2:0] PSpill = 3'd4;
  localparam logic [2:0] PSpwait = 3'd5;
  localparam logic [2:0] PAbort = 3'd7;
  localparam logic [2:0] HFree = 3'd0;
  localparam logic [2:0] HRead = 3'd1;
  localparam logic [2:0] HFailed = 3'd4;

  typedef logic [JobIndexW-1:0] job_idx_t;

  function automatic job_idx_t order_index(input int unsigned position);
    int unsigned index;
    index = int'(order_rd_ptr) + position;
    if (index >= JOBS) begin
      index -= JOBS;
    end
    return job_idx_t'(index);
  endfunction

  function automatic job_idx_t order_at(input int unsigned position);
    return order_slot[order_index(position)];
  endfunction

  function automatic logic rollback_mask_fits(input mel_ctx_fields_t f, input logic [31:0] mask,
                                              input logic [3:0] positions);
    logic [32:0] heads;
    logic        fits;
    heads = (33'd1 << f.head_count) - 33'd1;
    fits = positions != '0 && 32'(positions) <= MEL_MAX_ROLLBACK && mask != '0 &&
        (mask & ~heads[31:0]) == '0;
    for (int head = 0; head < MEL_MAX_HEADS; head++) begin
      if (mask[head] && (f.fresh[head] || f.run[head] < positions)) begin
        fits = 1'b0;
      end
    end
    return fits;
  endfunction

  function automatic logic rollback_fits(input mel_ctx_fields_t f, input mel_cmd_t c);
    logic [32:0] ones;
    ones = (33'd1 << c.head_count) - 33'd1;
    return rollback_mask_fits(f, ones[31:0] << c.head0, c.positions) &&
        7'(c.head0) + 7'(c.head_count) <= 7'(f.head_count);
  endfunction

  function automatic logic conflict(input int unsigned a, input int unsigned b);
    return key_global[a] || key_global[b] || key[a] == key[b];
  endfunction

  always_comb begin
    automatic int desc_count = 0;
    automatic int lookup_waiting = 0;

    // encodings
    inv_encoding = int'(order_count) <= JOBS && int'(order_rd_ptr) < JOBS &&
        int'(order_wr_ptr) < JOBS && lookup_count <= 2'd2;
    for (int job = 0; job < JOBS; job++) begin
      if (job_state[job] > ERecwait) begin
        inv_encoding = 1'b0;
      end
    end
    for (int half = 0; half < 2; half++) begin
      if (half_state[half] > HFailed) begin
        inv_encoding = 1'b0;
      end
    end

    // entries against the model
    inv_entries = 1'b1;
    for (int job = 0; job < JOBS; job++) begin
      if (entry_live[job] != (job_state[job] != EFree) || entry_pinned[job] != pinned[job]) begin
        inv_entries = 1'b0;
      end
      if (entry_live[job] && entry_admitted[job] != (job_state[job] != EDesc)) begin
        inv_entries = 1'b0;
      end
      if (job_state[job] == ERun && !pinned[job] ||
          job_state[job] inside {EDesc, ELookup} && pinned[job]) begin
        inv_entries = 1'b0;
      end
      if (update_open[job] && job_state[job] != EUpwait && !(ahead_open[job] && ahead_seen[job]))
      begin
        inv_entries = 1'b0;
      end
      if (job_state[job] == EDesc) begin
        desc_count++;
        if (lookup_passed[job]) begin
          inv_entries = 1'b0;
        end
      end
      if (job_state[job] == ELookup) begin
        lookup_waiting++;
      end
      for (int other = 0; other < JOBS; other++) begin
        if (entry_live[job] && entry_live[other] && other != job &&
            entry_older[job][other] == entry_older[other][job]) begin
          inv_entries = 1'b0;
        end
        if (entry_live[job] && entry_live[other] && job_state[job] != EDesc &&
            job_state[other] == EDesc && !entry_older[job][other]) begin
          inv_entries = 1'b0;
        end
        if (entry_live[job] && entry_live[other] && entry_older[job][other] &&
            (entry_older[other] & entry_live & ~entry_older[job]) != '0) begin
          inv_entries = 1'b0;
        end
      end
      if (entry_older[job][job]) begin
        inv_entries = 1'b0;
      end
    end

    // records and table updates
    inv_records = 1'b1;
    for (int job = 0; job < JOBS; job++) begin
      if (entry_recorded[job] && !(job_state[job] inside {ERecwait, EFree})) begin
        inv_records = 1'b0;
      end
      if (record_open[job] != (job_state[job] == ERecwait && entry_recorded[job])) begin
        inv_records = 1'b0;
      end
      if (job_state[job] == ERecwait && !entry_recorded[job] &&
          !(rec_valid && int'(rec_job) == job)) begin
        inv_records = 1'b0;
      end
    end
    if (rec_valid && !(int'(rec_job) < JOBS && job_state[job_idx_t'(rec_job)] == ERecwait &&
                       !entry_recorded[job_idx_t'(rec_job)])) begin
      inv_records = 1'b0;
    end
    if (ctxu_valid && ctxu_op != MEL_CTXU_AHEAD &&
        !(int'(ctxu_job) < JOBS && job_state[job_idx_t'(ctxu_job)] == EUpwait &&
          !update_open[job_idx_t'(ctxu_job)])) begin
      inv_records = 1'b0;
    end

    // fetch order queue and the held entry
    inv_order = int'(order_count) + int'(held) == desc_count &&
        order_wr_ptr == order_index(int'(order_count));
    if (held) begin
      if (job_state[held_idx] != EDesc || held_cmd != job_cmd[held_idx] ||
          held_global && !held_cmd || held_posted != job_posted[held_idx] ||
          held_desc_err != desc_err[held_idx]) begin
        inv_order = 1'b0;
      end
      if (held_code == MEL_ERR_OK && !held_global && 32'(held_ctx) >= NUM_CTX) begin
        inv_order = 1'b0;
      end
    end
    for (int position = 0; position < JOBS; position++) begin
      if (position < int'(order_count)) begin
        if (job_state[order_at(position)] != EDesc ||
            (held && order_at(position) == held_idx)) begin
          inv_order = 1'b0;
        end
        if (held && !entry_older[held_idx][order_at(position)]) begin
          inv_order = 1'b0;
        end
        for (int later = position + 1; later < JOBS; later++) begin
          if (later < int'(order_count) &&
              !entry_older[order_at(position)][order_at(later)]) begin
            inv_order = 1'b0;
          end
        end
      end
    end

    // lookup queue and open lookups
    inv_lookups = lookup_wr_ptr == (lookup_rd_ptr ^ lookup_count[0]);
    for (int position = 0; position < 2; position++) begin
      automatic mel_ctx_lookup_t slot = lookup_slot[lookup_rd_ptr ^ position[0]];
      if (position < int'(lookup_count)) begin
        lookup_waiting--;
        if (!(int'(slot.job) < JOBS && job_state[job_idx_t'(slot.job)] == ELookup &&
              !lookup_open[job_idx_t'(slot.job)] && !lookup_passed[job_idx_t'(slot.job)] &&
              slot.ctx == key[job_idx_t'(slot.job)][MEL_CTX_W-1:0])) begin
          inv_lookups = 1'b0;
        end
      end
    end
    if (lookup_count == 2'd2 && !(lookup_slot[0].job != lookup_slot[1].job &&
        entry_older[job_idx_t'(lookup_slot[lookup_rd_ptr].job)]
                   [job_idx_t'(lookup_slot[!lookup_rd_ptr].job)])) begin
      inv_lookups = 1'b0;
    end
    for (int job = 0; job < JOBS; job++) begin
      if (lookup_open[job]) begin
        lookup_waiting--;
        if (job_state[job] != ELookup || !lookup_passed[job] ||
            entry_ctx[job] != key[job][MEL_CTX_W-1:0]) begin
          inv_lookups = 1'b0;
        end
      end
    end
    if (lookup_waiting != 0) begin
      inv_lookups = 1'b0;
    end

    // context keys and the order among entries of one context
    inv_keys = 1'b1;
    for (int job = 0; job < JOBS; job++) begin
      if (key_valid[job] != (job_state[job] inside {[ELookup : EUpwait]})) begin
        inv_keys = 1'b0;
      end
      if (key_valid[job]) begin
        if (key_global[job] ? !job_cmd[job] : 32'(key[job]) >= NUM_CTX) begin
          inv_keys = 1'b0;
        end
        if (pinned[job] && entry_ctx[job] != key[job][MEL_CTX_W-1:0]) begin
          inv_keys = 1'b0;
        end
        if (job_state[job] inside {[ERun : EUpwait]} && blockers[job] != '0) begin
          inv_keys = 1'b0;
        end
        for (int other = 0; other < JOBS; other++) begin
          if (blockers[job][other] && !(key_valid[other] && conflict(job, other))) begin
            inv_keys = 1'b0;
          end
          if (other != job && key_valid[other] && conflict(job, other) &&
              blockers[job][other] == blockers[other][job]) begin
            inv_keys = 1'b0;
          end
        end
      end
    end

    // head tasks between choice and page setup
    inv_dispatch = 1'b1;
    if ((disp_high || disp_out_valid) &&
        !(job_state[disp_out_job] == ERun && disp_task_job == MEL_JOB_W'(disp_out_job))) begin
      inv_dispatch = 1'b0;
    end

    // pages against their holders
    inv_pages = 1'b1;
    for (int page = 0; page < PAGES; page++) begin
      automatic logic running = page_state[page] inside {[PLoad : PSpill]};
      if (page_sdone[page] != spilled_sbuf[page] || page_ndone[page] != spilled_norm[page]) begin
        inv_pages = 1'b0;
      end
      if (page_state[page] != PFree && !(int'(page_job[page]) < JOBS &&
                                         job_state[job_idx_t'(page_job[page])] == ERun)) begin
        inv_pages = 1'b0;
      end
      if (page_held[page] != (running || page_state[page] == PSpwait ||
                              (page_state[page] == PAbort && !page_abort_sent[page]))) begin
        inv_pages = 1'b0;
      end
      if (page_held[page] && page_owner[page] != page_job[page]) begin
        inv_pages = 1'b0;
      end
      if (running && page_abort_sent[page] ||
          (running || page_state[page] == PAbort) && (page_sdone[page] || page_ndone[page])) begin
        inv_pages = 1'b0;
      end
      if (page_state[page] == PSpwait &&
          (spill_snapshot[page] != page_snapshot[page] || page_abort_sent[page])) begin
        inv_pages = 1'b0;
      end
      if (sbuf_spill_open[page] != (page_state[page] == PSpwait && !page_sdone[page]) ||
          norm_spill_open[page] != (page_state[page] == PSpwait && !page_ndone[page])) begin
        inv_pages = 1'b0;
      end
    end

    // copy engine against its owner
    inv_copy = 1'b1;
    if ((copy_head_valid || copy_todo) && !copy_owner_valid) begin
      inv_copy = 1'b0;
    end
    if (copy_owner_valid && job_state[copy_owner] != ECopy) begin
      inv_copy = 1'b0;
    end
    if (copy_rd_valid && !(copy_owner_valid && copy_rd_job == MEL_JOB_W'(copy_owner) &&
                           int'(copy_rd_half) < 2 && half_state[copy_rd_half[0]] == HRead &&
                           !copy_open[copy_rd_half[0]])) begin
      inv_copy = 1'b0;
    end
    for (int half = 0; half < 2; half++) begin
      if (half_state[half] != HFree && !copy_owner_valid) begin
        inv_copy = 1'b0;
      end
      if (copy_open[half] && !(copy_job[half] == MEL_JOB_W'(copy_owner) &&
                               half_state[half] == HRead)) begin
        inv_copy = 1'b0;
      end
      if (half_state[half] == HRead &&
          !(copy_open[half] || (copy_rd_valid && copy_rd_half[0] == half[0]))) begin
        inv_copy = 1'b0;
      end
    end

    // context of each entry from its fetch to its key
    inv_contexts = 1'b1;
    if (held && !(landed[held_idx] && fetched_ctx[held_idx] == held_ctx &&
                  (job_posted[held_idx] || desc_beat_seen[held_idx]))) begin
      inv_contexts = 1'b0;
    end
    for (int job = 0; job < JOBS; job++) begin
      if (entry_live[job] && job_posted[job] && (desc_open[job] || desc_beat_seen[job])) begin
        inv_contexts = 1'b0;
      end
      if (desc_open[job] && !(job_state[job] == EDesc && !landed[job])) begin
        inv_contexts = 1'b0;
      end
      if (job_state[job] == EDesc) begin
        if (landed[job] && !job_posted[job] && !desc_beat_seen[job]) begin
          inv_contexts = 1'b0;
        end
        if (job_cmd[job] && !job_posted[job] &&
            !(desc_beat_seen[job] && cmd_ctx[job] == desc_ctx[job])) begin
          inv_contexts = 1'b0;
        end
        if (job_posted[job] && (!job_cmd[job] || desc_err[job])) begin
          inv_contexts = 1'b0;
        end
        if ((job_posted[job] || desc_beat_seen[job]) &&
            fetched_ctx[job] != (job_posted[job] ? cmd_ctx[job] : desc_ctx[job])) begin
          inv_contexts = 1'b0;
        end
      end
      if (entry_live[job] && entry_admitted[job] && fetched_ctx[job] != key[job]) begin
        inv_contexts = 1'b0;
      end
    end

    // records owed by older entries of one context
    inv_record_order = !rec_valid ||
        (int'(rec_job) < JOBS && rec_code == code[job_idx_t'(rec_job)]);
    for (int job = 0; job < JOBS; job++) begin
      automatic logic exempt = entry_refused[job] || (job_state[job] inside {ERecord, ERecwait} &&
                                                      code[job] == MEL_ERR_ABORTED &&
                                                      !entry_started[job]);
      if (entry_live[job] && entry_started[job] &&
          job_state[job] inside {EDesc, ELookup, EOrder}) begin
        inv_record_order = 1'b0;
      end
      if (older_unrecorded[job] != '0 &&
          !(entry_live[job] && entry_admitted[job] && !entry_recorded[job])) begin
        inv_record_order = 1'b0;
      end
      for (int older = 0; older < JOBS; older++) begin
        if (older_unrecorded[job][older]) begin
          if (older == job ||
              !(entry_live[older] && entry_admitted[older] && !entry_recorded[older])) begin
            inv_record_order = 1'b0;
          end
          if (!exempt && fetched_ctx[older] == fetched_ctx[job]) begin
            if (job_state[job] inside {[ELookup : ERecord]} && !rec_blockers[job][older] &&
                job_state[older] != ERecwait) begin
              inv_record_order = 1'b0;
            end
            if (job_state[job] == ERecwait && !entry_recorded[job]) begin
              inv_record_order = 1'b0;
            end
          end
        end
      end
    end

    // write-aheads, from the start of a job to their answer
    inv_ahead = !(ctxu_valid && ctxu_op == MEL_CTXU_AHEAD) ||
        (int'(ctxu_job) < JOBS && ahead_open[job_idx_t'(ctxu_job)] &&
         !ahead_seen[job_idx_t'(ctxu_job)] && !update_open[job_idx_t'(ctxu_job)]);
    for (int job = 0; job < JOBS; job++) begin
      automatic logic running = job_state[job] inside {ERun, EDrain};
      if (ahead_todo[job] && !(running && !job_cmd[job] && !ahead_open[job] && !ahead_seen[job] &&
                               ahead_wait[job] && op[job] == MEL_CTXU_AHEAD)) begin
        inv_ahead = 1'b0;
      end
      if (ahead_open[job] && !(running && !job_cmd[job] && ahead_wait[job])) begin
        inv_ahead = 1'b0;
      end
      if (ahead_open[job] && !ahead_seen[job] &&
          !(ctxu_valid && int'(ctxu_job) == job && ctxu_op == MEL_CTXU_AHEAD)) begin
        inv_ahead = 1'b0;
      end
      if (ahead_open[job] && ahead_seen[job] &&
          !(update_open[job] && !(ctxu_valid && int'(ctxu_job) == job))) begin
        inv_ahead = 1'b0;
      end
      if (job_state[job] inside {EUpdate, EUpwait} && op[job] == MEL_CTXU_AHEAD) begin
        inv_ahead = 1'b0;
      end
      if (ahead_wait[job] && !(job_state[job] inside {ERun, EDrain, ERecord})) begin
        inv_ahead = 1'b0;
      end
      if (ahead_wait[job] && running && !ahead_todo[job] && !ahead_open[job] &&
          !(ahead_fail[job] || abort[job])) begin
        inv_ahead = 1'b0;
      end
      if (ahead_seen[job] && (ahead_todo[job] || job_cmd[job] ||
                              !(job_state[job] inside {EFree, ERun, EDrain, EUpdate, EUpwait,
                                                       ERecord, ERecwait}))) begin
        inv_ahead = 1'b0;
      end
    end

    // rollbacks, from their start to their update
    inv_rollback = 1'b1;
    for (int job = 0; job < JOBS; job++) begin
      if (job_state[job] == EUpdate && op[job] == MEL_CTXU_ROLLBACK &&
          !(job_cmd[job] && command[job].op == MEL_CMD_ROLLBACK &&
            rollback_fits(fields[job], command[job]))) begin
        inv_rollback = 1'b0;
      end
    end
  end

endmodule

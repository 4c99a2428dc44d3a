module mel_sched_jobs
  import mel_pkg::*;
#(
    parameter mel_cfg_t CFG = MEL_CFG_DEFAULT,
    parameter type alloc_t = mel_alloc_t,
    parameter type rd_beat_t = mel_rd_beat_t,
    parameter type rd_done_t = mel_rd_done_t,
    parameter type lookup_t = mel_ctx_lookup_t,
    parameter type lookup_rsp_t = mel_ctx_lookup_rsp_t,
    parameter type ctxu_t = mel_ctxu_t,
    parameter type ctxu_rsp_t = mel_ctxu_rsp_t,
    parameter type acq_t = mel_prof_acq_t,
    parameter type task_t = mel_task_t,
    parameter type rec_req_t = mel_rec_req_t,
    parameter type rec_done_t = mel_rec_done_t,
    parameter type job_err_t = mel_job_err_t
) (
    input  logic                               clk,
    input  logic                               rst_n,
    output logic                               idle,
    // allocation
    output logic                               alloc_ready,
    output logic            [   MEL_JOB_W-1:0] alloc_idx,
    input  logic                               alloc_valid,
    input  alloc_t                             alloc,
    input  logic            [  MEL_NUM_SQ-1:0] sq_halted,
    /* verilator lint_off UNUSEDSIGNAL */  // shared buses, only the descriptor fields are used
    input  logic                               rd_beat_valid,
    input  rd_beat_t                           rd_beat,
    input  logic                               rd_done_valid,
    input  rd_done_t                           rd_done,
    /* verilator lint_on UNUSEDSIGNAL */
    // profiles
    output logic                               prof_acq_valid,
    output logic            [  MEL_SLOT_W-1:0] prof_acq_slot,
    input  acq_t                               prof_acq,
    output logic                               prof_rel_valid,
    output logic            [   MEL_BUF_W-1:0] prof_rel_buf,
    // context cache
    output logic                               ctx_lookup_valid,
    input  logic                               ctx_lookup_ready,
    output lookup_t                            ctx_lookup,
    input  logic                               ctx_lookup_rsp_valid,
    input  lookup_rsp_t                        ctx_lookup_rsp,
    output logic            [ MEL_CSLOT_W-1:0] ctx_read_cslot,
    input  mel_ctx_fields_t                    ctx_read_fields,
    input  logic                               ctx_read_valid,
    output logic                               ctxu_valid,
    input  logic                               ctxu_ready,
    output ctxu_t                              ctxu,
    input  logic                               ctxu_rsp_valid,
    input  ctxu_rsp_t                          ctxu_rsp,
    output logic                               ctx_unpin_valid,
    output logic            [ MEL_CSLOT_W-1:0] ctx_unpin_cslot,
    // head tasks towards the page pool
    output logic                               disp_valid,
    input  logic                               disp_ready,
    output task_t                              disp_task,
    output logic                               disp_dim128,
    output logic                               disp_clear,
    output logic            [  MEL_ADDR_W-1:0] disp_fill_area,
    output logic            [  MEL_ADDR_W-1:0] disp_spill_area,
    output logic            [  MEL_ADDR_W-1:0] disp_out_addr,
    output logic            [CFG.num_jobs-1:0] job_stop,
    input  logic            [CFG.num_jobs-1:0] job_holds,
    // migration copies towards the page pool
    output logic                               copy_valid,
    input  logic                               copy_ready,
    output logic            [   MEL_JOB_W-1:0] copy_job,
    output logic            [  MEL_HEAD_W-1:0] copy_head,
    output logic                               copy_dim128,
    output logic            [  MEL_ADDR_W-1:0] copy_fill_area,
    output logic            [  MEL_ADDR_W-1:0] copy_spill_area,
    // writes, errors and records
    input  logic            [            31:0] job_wr_busy,
    output logic                               job_clear_valid,
    output logic            [   MEL_JOB_W-1:0] job_clear_job,
    output logic                               job_err_valid,
    output job_err_t                           job_err,
    input  logic            [            31:0] job_failed,
    input  mel_err_e                           job_code            [32],
    output logic                               rec_valid,
    input  logic                               rec_ready,
    output rec_req_t                           rec,
    input  logic                               rec_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // a dropped or failed record frees the entry all the same
    input  rec_done_t                          rec_done
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned NumJobs = CFG.num_jobs;
  localparam int unsigned SettleCycles = 2;
  localparam int unsigned EntryW = NumJobs > 1 ? $clog2(NumJobs) : 1;

  typedef logic [EntryW-1:0] job_idx_t;
  typedef logic [NumJobs-1:0] job_vec_t;

  typedef enum logic [3:0] {
    E_FREE,
    E_DESC,
    E_LOOKUP,
    E_ORDER,
    E_RUN,
    E_COPY,
    E_DRAIN,
    E_UPDATE,
    E_UPWAIT,
    E_RECORD,
    E_RECWAIT
  } entry_state_e;

  entry_state_e                      state_q      [NumJobs];
  alloc_t                            alloc_q      [NumJobs];
  mel_desc_t                         desc_q       [NumJobs];
  logic                              landed_q     [NumJobs];
  logic                              desc_err_q   [NumJobs];
  logic                              key_valid_q  [NumJobs];
  logic                              key_global_q [NumJobs];
  logic            [           15:0] key_q        [NumJobs];
  job_vec_t                          blockers_q   [NumJobs];
  logic                              pinned_q     [NumJobs];
  logic            [MEL_CSLOT_W-1:0] cslot_q      [NumJobs];
  logic                              acquired_q   [NumJobs];
  logic            [  MEL_BUF_W-1:0] buf_q        [NumJobs];
  logic            [  MEL_VER_W-1:0] version_q    [NumJobs];
  logic                              prof_dim128_q[NumJobs];
  mel_gate_e                         gating_q     [NumJobs];
  mel_err_e                          code_q       [NumJobs];
  logic                              abort_q      [NumJobs];
  logic                              read_fail_q  [NumJobs];
  mel_err_e                          fail_code_q  [NumJobs];
  mel_ctx_fields_t                   fields_q     [NumJobs];
  mel_ctxu_op_e                      op_q         [NumJobs];
  logic            [ MEL_HCNT_W-1:0] heads_sent_q [NumJobs];
  logic            [ MEL_ADDR_W-1:0] head_offset_q[NumJobs];
  logic            [           31:0] gate_offset_q[NumJobs];
  logic            [            1:0] settle_q     [NumJobs];

  // heads of a job
  /* verilator lint_off UNUSEDSIGNAL */  // only the head range of the descriptor is read
  function automatic logic [31:0] head_mask(input mel_desc_t d);
    logic [32:0] ones;
    ones = (33'd1 << d.head_count) - 33'd1;
    return ones[31:0] << d.head0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // allocation
  job_vec_t free_vec;
  logic     alloc_fire;

  always_comb begin
    free_vec = '0;
    for (int j = 0; j < NumJobs; j++) begin
      free_vec[j] = (state_q[j] == E_FREE);
    end
  end

  always_comb begin
    alloc_idx = '0;
    for (int j = NumJobs - 1; j >= 0; j--) begin
      if (free_vec[j]) begin
        alloc_idx = MEL_JOB_W'(j);
      end
    end
  end

  logic order_push_ready;

  assign alloc_ready     = |free_vec && order_push_ready;
  assign alloc_fire      = alloc_valid && alloc_ready;
  assign job_clear_valid = alloc_fire;
  assign job_clear_job   = alloc_idx;
  assign idle            = &free_vec;

  // allocation-order queue
  logic     order_valid;
  logic     order_pop;
  job_idx_t order_head;

  mel_fifo #(
      .T    (job_idx_t),
      .DEPTH(NumJobs)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(alloc_fire),
      .push_ready(order_push_ready),
      .push_data (job_idx_t'(alloc_idx)),
      .pop_valid (order_valid),
      .pop_ready (order_pop),
      .pop_data  (order_head),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // admission
  logic             lookup_push_valid;
  logic             lookup_push_ready;
  lookup_t          lookup_push;
  logic             adm_ready;
  logic             adm_fire;
  alloc_t           adm_alloc;
  mel_desc_t        adm_desc;
  mel_err_e         adm_code;
  logic             adm_needs_lookup;
  logic             adm_acquire;
  logic             adm_global;
  logic             adm_aborts;
  logic      [15:0] adm_ctx;

  assign adm_alloc = alloc_q[order_head];
  assign adm_desc = desc_q[order_head];
  assign adm_ready = order_valid && landed_q[order_head];
  assign adm_fire = adm_ready && lookup_push_ready;
  assign order_pop = adm_fire;
  assign prof_acq_slot = adm_desc.slot;

  mel_sched_admit #(
      .CFG    (CFG),
      .alloc_t(alloc_t)
  ) u_admit (
      .alloc       (adm_alloc),
      .desc        (adm_desc),
      .desc_err    (desc_err_q[order_head]),
      .sq_halted   (sq_halted),
      .committed   (prof_acq.committed),
      .code        (adm_code),
      .needs_lookup(adm_needs_lookup),
      .acquire     (adm_acquire),
      .fence_all   (adm_global),
      .aborts      (adm_aborts),
      .ctx         (adm_ctx)
  );


  assign prof_acq_valid    = adm_fire && adm_acquire;
  assign lookup_push_valid = adm_fire && adm_needs_lookup;
  assign lookup_push.ctx   = adm_ctx[MEL_CTX_W-1:0];
  assign lookup_push.job   = MEL_JOB_W'(order_head);

  // lookups leave through a small queue so that the request is held stable
  mel_fifo #(
      .T    (lookup_t),
      .DEPTH(2)
  ) u_lookup (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(lookup_push_valid),
      .push_ready(lookup_push_ready),
      .push_data (lookup_push),
      .pop_valid (ctx_lookup_valid),
      .pop_ready (ctx_lookup_ready),
      .pop_data  (ctx_lookup),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // context order
  job_vec_t key_live;
  job_vec_t retire_now;
  job_vec_t adm_blockers;

  always_comb begin
    key_live = '0;
    adm_blockers = '0;
    for (int k = 0; k < NumJobs; k++) begin
      key_live[k] = key_valid_q[k] && !retire_now[k];
      adm_blockers[k] = key_live[k] && (adm_global || key_global_q[k] || key_q[k] == adm_ctx);
    end
  end

  // start of a runnable entry
  job_vec_t start_cand;
  logic     start_any;
  job_idx_t start_idx;
  job_idx_t start_ptr_q;

  always_comb begin
    start_cand = '0;
    for (int j = 0; j < NumJobs; j++) begin
      start_cand[j] = state_q[j] == E_ORDER && blockers_q[j] == '0 && !abort_q[j] &&
          (pinned_q[j] || key_global_q[j]);
    end
  end

  mel_sched_rr #(
      .N(NumJobs),
      .W(EntryW)
  ) u_start_rr (
      .request(start_cand),
      .pointer(start_ptr_q),
      .any    (start_any),
      .grant  (start_idx)
  );

  // the context fields arrive one cycle after their line is named
  logic                   read_named_q;
  logic [MEL_CSLOT_W-1:0] read_cslot_q;
  logic                   read_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_named_q <= 1'b0;
      read_cslot_q <= '0;
    end else begin
      read_named_q <= start_any;
      read_cslot_q <= ctx_read_cslot;
    end
  end

  assign read_held = read_named_q && (read_cslot_q == ctx_read_cslot);

  alloc_t          start_alloc;
  /* verilator lint_off UNUSEDSIGNAL */  // read in parts
  mel_desc_t       start_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            start_fire;
  mel_err_e        start_code;
  mel_ctx_fields_t start_fields;
  mel_ctxu_op_e    start_op;

  assign start_alloc    = alloc_q[start_idx];
  assign start_desc     = desc_q[start_idx];
  assign ctx_read_cslot = cslot_q[start_idx];
  assign start_fire     = start_any && ((read_held && ctx_read_valid) || key_global_q[start_idx]);

  mel_sched_start #(
      .alloc_t(alloc_t)
  ) u_start (
      .alloc      (start_alloc),
      .desc       (start_desc),
      .fields     (ctx_read_fields),
      .prof_dim128(prof_dim128_q[start_idx]),
      .code       (start_code),
      .new_fields (start_fields),
      .op         (start_op)
  );


  // head dispatch
  job_vec_t                         disp_cand;
  logic                             disp_any;
  job_idx_t                         disp_idx;
  job_idx_t                         disp_ptr_q;
  logic                             disp_fire;
  /* verilator lint_off UNUSEDSIGNAL */  // read in parts
  mel_desc_t                        disp_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // read in parts
  mel_ctx_fields_t                  disp_fields;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [MEL_HEAD_W-1:0] disp_head;
  logic            [MEL_ADDR_W-1:0] disp_offset;
  logic                             disp_select;

  always_comb begin
    disp_cand = '0;
    for (int j = 0; j < NumJobs; j++) begin
      disp_cand[j] = state_q[j] == E_RUN && !job_stop[j] && heads_sent_q[j] != desc_q[j].head_count;
    end
  end

  mel_sched_rr #(
      .N(NumJobs),
      .W(EntryW)
  ) u_disp_rr (
      .request(disp_cand),
      .pointer(disp_ptr_q),
      .any    (disp_any),
      .grant  (disp_idx)
  );

  assign disp_valid  = disp_any;
  assign disp_fire   = disp_any && disp_ready;
  assign disp_desc   = desc_q[disp_idx];
  assign disp_fields = fields_q[disp_idx];
  assign disp_head   = disp_desc.head0 + MEL_HEAD_W'(heads_sent_q[disp_idx]);
  assign disp_offset = head_offset_q[disp_idx];
  assign disp_select = disp_fields.select[disp_head];

  always_comb begin
    disp_task = '0;
    disp_task.job = MEL_JOB_W'(disp_idx);
    disp_task.buf_idx = buf_q[disp_idx];
    disp_task.head = disp_head;
    disp_task.tokens = disp_desc.tokens;
    disp_task.q_addr = disp_desc.q_addr + disp_offset;
    disp_task.k_addr = disp_desc.k_addr + disp_offset;
    disp_task.v_addr = disp_desc.v_addr + disp_offset;
    disp_task.g_addr       = gating_q[disp_idx] == MEL_GATE_SCALAR ?
        disp_desc.g_addr + MEL_ADDR_W'(gate_offset_q[disp_idx]) : disp_desc.g_addr + disp_offset;
    disp_task.token_stride = disp_desc.token_stride;
  end

  assign disp_dim128     = prof_dim128_q[disp_idx];
  assign disp_clear      = disp_fields.fresh[disp_head];
  assign disp_fill_area  = disp_select ? disp_fields.area_b : disp_fields.area_a;
  assign disp_spill_area = disp_select ? disp_fields.area_a : disp_fields.area_b;
  assign disp_out_addr   = disp_desc.o_addr + disp_offset;

  // migration copies
  job_vec_t                 copy_waiting;
  job_idx_t                 claim_job;
  logic                     release_valid;
  logic     [MEL_JOB_W-1:0] release_job;

  always_comb begin
    copy_waiting = '0;
    for (int j = 0; j < NumJobs; j++) begin
      copy_waiting[j] = state_q[j] == E_COPY;
    end
  end

  mel_sched_copy #(
      .CFG(CFG)
  ) u_copy (
      .clk            (clk),
      .rst_n          (rst_n),
      .waiting        (copy_waiting),
      .job_stop       (job_stop),
      .claim_job      (claim_job),
      .claim_fields   (fields_q[claim_job]),
      .claim_dest     (alloc_q[claim_job].cmd.area_a),
      .release_valid  (release_valid),
      .release_job    (release_job),
      .copy_valid     (copy_valid),
      .copy_ready     (copy_ready),
      .copy_job       (copy_job),
      .copy_head      (copy_head),
      .copy_dim128    (copy_dim128),
      .copy_fill_area (copy_fill_area),
      .copy_spill_area(copy_spill_area)
  );

  // failure and abort
  job_vec_t failed_vec;

  always_comb begin
    failed_vec = '0;
    job_stop   = '0;
    for (int j = 0; j < NumJobs; j++) begin
      failed_vec[j] = job_failed[j] || read_fail_q[j];
      job_stop[j]   = state_q[j] inside {E_RUN, E_COPY} && (abort_q[j] || failed_vec[j]);
    end
  end

  logic fill_error;

  assign fill_error = rd_done_valid && rd_done.err &&
      rd_done.dst inside {MEL_RD_STATE, MEL_RD_ZNORM, MEL_RD_TOKEN};

  // updates to the context cache
  job_vec_t update_cand;
  logic     update_any;
  job_idx_t update_idx;
  job_idx_t update_ptr_q;
  logic     update_load;
  ctxu_t    update_next;

  always_comb begin
    update_cand = '0;
    for (int j = 0; j < NumJobs; j++) begin
      update_cand[j] = state_q[j] == E_UPDATE;
    end
  end

  mel_sched_rr #(
      .N(NumJobs),
      .W(EntryW)
  ) u_update_rr (
      .request(update_cand),
      .pointer(update_ptr_q),
      .any    (update_any),
      .grant  (update_idx)
  );

  assign update_load = update_any && (!ctxu_valid || ctxu_ready);

  always_comb begin
    update_next            = '0;
    update_next.op         = op_q[update_idx];
    update_next.cslot      = cslot_q[update_idx];
    update_next.job        = MEL_JOB_W'(update_idx);
    update_next.fields     = fields_q[update_idx];
    update_next.fault_code = fail_code_q[update_idx];
    if (alloc_q[update_idx].is_cmd) begin
      update_next.host_tag = alloc_q[update_idx].cmd.tag;
      if (alloc_q[update_idx].cmd.op == MEL_CMD_MIGRATE) begin
        update_next.fields.area_a = alloc_q[update_idx].cmd.area_a;
        update_next.fields.area_b = alloc_q[update_idx].cmd.area_b;
        update_next.fields.select = '0;
      end
    end else begin
      update_next.head_mask = head_mask(desc_q[update_idx]);
      update_next.host_tag  = desc_q[update_idx].host_tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctxu_valid <= 1'b0;
    end else if (update_load) begin
      ctxu_valid <= 1'b1;
    end else if (ctxu_ready) begin
      ctxu_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (update_load) begin
      ctxu <= update_next;
    end
  end

  // completion records
  job_vec_t record_cand;
  logic     record_any;
  job_idx_t record_idx;
  job_idx_t record_ptr_q;
  logic     record_load;
  rec_req_t record_next;

  always_comb begin
    record_cand = '0;
    for (int j = 0; j < NumJobs; j++) begin
      record_cand[j] = state_q[j] == E_RECORD;
    end
  end

  mel_sched_rr #(
      .N(NumJobs),
      .W(EntryW)
  ) u_record_rr (
      .request(record_cand),
      .pointer(record_ptr_q),
      .any    (record_any),
      .grant  (record_idx)
  );

  assign record_load = record_any && (!rec_valid || rec_ready);

  always_comb begin
    alloc_t    a;
    /* verilator lint_off UNUSEDSIGNAL */  // read in parts
    mel_desc_t d;
    /* verilator lint_on UNUSEDSIGNAL */
    a                    = alloc_q[record_idx];
    d                    = desc_q[record_idx];
    record_next          = '0;
    record_next.job      = MEL_JOB_W'(record_idx);
    record_next.cq       = a.cq;
    record_next.code     = code_q[record_idx];
    record_next.sq       = a.sq;
    record_next.sq_index = a.sq_index;
    record_next.version  = version_q[record_idx];
    if (a.is_cmd) begin
      record_next.kind     = a.cmd.op == MEL_CMD_INVALIDATE ? MEL_REC_FENCE : MEL_REC_CMD;
      record_next.ctx      = a.cmd.ctx;
      record_next.host_tag = a.cmd.tag;
    end else begin
      record_next.kind = MEL_REC_JOB;
      if (!desc_err_q[record_idx]) begin
        record_next.ctx        = d.ctx;
        record_next.slot       = d.slot;
        record_next.head0      = d.head0;
        record_next.head_count = d.head_count;
        record_next.tokens     = d.tokens;
        record_next.host_tag   = d.host_tag;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid     <= 1'b0;
      job_err_valid <= 1'b0;
    end else begin
      if (record_load) begin
        rec_valid <= 1'b1;
      end else if (rec_ready) begin
        rec_valid <= 1'b0;
      end
      job_err_valid <= record_load && record_next.code != MEL_ERR_OK;
    end
  end

  always_ff @(posedge clk) begin
    if (record_load) begin
      rec          <= record_next;
      job_err.job  <= MEL_JOB_W'(record_idx);
      job_err.code <= record_next.code;
    end
  end

  // release on the record response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prof_rel_valid  <= 1'b0;
      ctx_unpin_valid <= 1'b0;
    end else begin
      prof_rel_valid  <= rec_done_valid && acquired_q[job_idx_t'(rec_done.job)];
      ctx_unpin_valid <= rec_done_valid && pinned_q[job_idx_t'(rec_done.job)];
    end
  end

  always_ff @(posedge clk) begin
    if (rec_done_valid) begin
      prof_rel_buf    <= buf_q[job_idx_t'(rec_done.job)];
      ctx_unpin_cslot <= cslot_q[job_idx_t'(rec_done.job)];
    end
  end

  // arbiter pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_ptr_q  <= '0;
      disp_ptr_q   <= '0;
      update_ptr_q <= '0;
      record_ptr_q <= '0;
    end else begin
      if (start_fire || (start_any && read_held)) begin
        start_ptr_q <= start_idx + 1'b1;
      end
      if (disp_fire) begin
        disp_ptr_q <= disp_idx + 1'b1;
      end
      if (update_load) begin
        update_ptr_q <= update_idx + 1'b1;
      end
      if (record_load) begin
        record_ptr_q <= record_idx + 1'b1;
      end
    end
  end

  // retirement of an entry from its context order
  always_comb begin
    retire_now = '0;
    for (int j = 0; j < NumJobs; j++) begin
      if (key_valid_q[j]) begin
        unique case (state_q[j])
          E_LOOKUP:
          retire_now[j] = ctx_lookup_rsp_valid && ctx_lookup_rsp.job == MEL_JOB_W'(j) &&
              ctx_lookup_rsp.err;
          E_ORDER:
          retire_now[j] = abort_q[j] ||
              (start_fire && start_idx == job_idx_t'(j) && start_code != MEL_ERR_OK);
          E_UPWAIT: retire_now[j] = ctxu_rsp_valid && ctxu_rsp.job == MEL_JOB_W'(j);
          E_DRAIN: retire_now[j] = settle_q[j] == 2'(SettleCycles) && !job_wr_busy[j] && abort_q[j];
          default: retire_now[j] = 1'b0;
        endcase
      end
    end
  end

  // entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < NumJobs; j++) begin
        state_q[j]       <= E_FREE;
        landed_q[j]      <= 1'b0;
        desc_err_q[j]    <= 1'b0;
        key_valid_q[j]   <= 1'b0;
        key_global_q[j]  <= 1'b0;
        key_q[j]         <= '0;
        blockers_q[j]    <= '0;
        pinned_q[j]      <= 1'b0;
        acquired_q[j]    <= 1'b0;
        abort_q[j]       <= 1'b0;
        read_fail_q[j]   <= 1'b0;
        code_q[j]        <= MEL_ERR_OK;
        fail_code_q[j]   <= MEL_ERR_OK;
        op_q[j]          <= MEL_CTXU_COMMIT;
        heads_sent_q[j]  <= '0;
        settle_q[j]      <= '0;
        cslot_q[j]       <= '0;
        fields_q[j]      <= '0;
        head_offset_q[j] <= '0;
        gate_offset_q[j] <= '0;
      end
    end else begin
      for (int j = 0; j < NumJobs; j++) begin
        blockers_q[j] <= blockers_q[j] & key_live;
        if (retire_now[j]) begin
          key_valid_q[j] <= 1'b0;
        end

        unique case (state_q[j])
          E_FREE: begin
            if (alloc_fire && alloc_idx == MEL_JOB_W'(j)) begin
              state_q[j]      <= E_DESC;
              landed_q[j]     <= alloc.is_cmd;
              desc_err_q[j]   <= 1'b0;
              pinned_q[j]     <= 1'b0;
              acquired_q[j]   <= 1'b0;
              abort_q[j]      <= 1'b0;
              read_fail_q[j]  <= 1'b0;
              code_q[j]       <= MEL_ERR_OK;
              fail_code_q[j]  <= MEL_ERR_OK;
              heads_sent_q[j] <= '0;
              settle_q[j]     <= '0;
            end
          end

          E_DESC: begin
            if (rd_done_valid && rd_done.dst == MEL_RD_DESC &&
                rd_done.dst_idx == MEL_DSTIDX_W'(j)) begin
              landed_q[j]   <= 1'b1;
              desc_err_q[j] <= rd_done.err;
            end
            if (adm_fire && order_head == job_idx_t'(j)) begin
              code_q[j]       <= adm_code;
              acquired_q[j]   <= adm_acquire;
              key_global_q[j] <= adm_global;
              key_q[j]        <= adm_ctx;
              blockers_q[j]   <= adm_blockers;
              if (adm_code != MEL_ERR_OK) begin
                state_q[j] <= E_RECORD;
              end else begin
                key_valid_q[j] <= 1'b1;
                state_q[j]     <= adm_needs_lookup ? E_LOOKUP : E_ORDER;
              end
            end
          end

          E_LOOKUP: begin
            if (ctx_lookup_rsp_valid && ctx_lookup_rsp.job == MEL_JOB_W'(j)) begin
              cslot_q[j] <= ctx_lookup_rsp.cslot;
              if (ctx_lookup_rsp.err) begin
                code_q[j]  <= MEL_ERR_CTX_READ;
                state_q[j] <= E_RECORD;
              end else begin
                pinned_q[j] <= 1'b1;
                state_q[j]  <= E_ORDER;
              end
            end
          end

          E_ORDER: begin
            if (abort_q[j]) begin
              code_q[j]  <= MEL_ERR_ABORTED;
              state_q[j] <= E_RECORD;
            end else if (start_fire && start_idx == job_idx_t'(j)) begin
              fields_q[j] <= start_fields;
              op_q[j]     <= start_op;
              code_q[j]   <= start_code;
              if (start_code != MEL_ERR_OK) begin
                state_q[j] <= E_RECORD;
              end else if (alloc_q[j].is_cmd && alloc_q[j].cmd.op == MEL_CMD_MIGRATE) begin
                state_q[j] <= E_COPY;
              end else if (alloc_q[j].is_cmd) begin
                state_q[j] <= E_UPDATE;
              end else begin
                head_offset_q[j] <= '0;
                gate_offset_q[j] <= '0;
                state_q[j]       <= E_RUN;
              end
            end
          end

          E_RUN: begin
            if (disp_fire && disp_idx == job_idx_t'(j)) begin
              heads_sent_q[j]  <= heads_sent_q[j] + 1'b1;
              head_offset_q[j] <= head_offset_q[j] + MEL_ADDR_W'(desc_q[j].head_stride);
              gate_offset_q[j] <= gate_offset_q[j] + {18'd0, desc_q[j].tokens, 1'b0};
            end
            if (!job_holds[j] && !(disp_fire && disp_idx == job_idx_t'(j)) &&
                (job_stop[j] || heads_sent_q[j] == desc_q[j].head_count)) begin
              settle_q[j] <= '0;
              state_q[j]  <= E_DRAIN;
            end
          end

          // a migration drains like a job once its last copy has a page
          E_COPY: begin
            if (release_valid && release_job == MEL_JOB_W'(j)) begin
              state_q[j] <= E_RUN;
            end
          end

          // job_failed can follow the last write response by a cycle, so it is
          // sampled only after the write count has been quiet for a while
          E_DRAIN: begin
            if (job_wr_busy[j]) begin
              settle_q[j] <= '0;
            end else if (settle_q[j] != 2'(SettleCycles)) begin
              settle_q[j] <= settle_q[j] + 1'b1;
            end else if (abort_q[j]) begin
              code_q[j]  <= MEL_ERR_ABORTED;
              state_q[j] <= E_RECORD;
            end else begin
              op_q[j] <= failed_vec[j] ? MEL_CTXU_FAULT :
                  alloc_q[j].is_cmd ? MEL_CTXU_WRITE : MEL_CTXU_COMMIT;
              state_q[j] <= E_UPDATE;
            end
          end

          E_UPDATE: begin
            if (update_load && update_idx == job_idx_t'(j)) begin
              state_q[j] <= E_UPWAIT;
            end
          end

          E_UPWAIT: begin
            if (ctxu_rsp_valid && ctxu_rsp.job == MEL_JOB_W'(j)) begin
              if (ctxu_rsp.err) begin
                code_q[j] <= MEL_ERR_TABLE_WRITE;
              end else if (op_q[j] == MEL_CTXU_FAULT) begin
                code_q[j] <= fail_code_q[j];
              end
              state_q[j] <= E_RECORD;
            end
          end

          E_RECORD: begin
            if (record_load && record_idx == job_idx_t'(j)) begin
              state_q[j] <= E_RECWAIT;
            end
          end

          E_RECWAIT: begin
            if (rec_done_valid && rec_done.job == MEL_JOB_W'(j)) begin
              state_q[j] <= E_FREE;
              landed_q[j] <= 1'b0;
              key_valid_q[j] <= 1'b0;
            end
          end

          default: state_q[j] <= E_FREE;
        endcase

        // aborts by RESET and DELETE of the same context, which reach jobs only
        if (adm_fire && adm_aborts && key_valid_q[j] && key_q[j] == adm_ctx && !alloc_q[j].is_cmd &&
            state_q[j] inside {E_LOOKUP, E_ORDER, E_RUN, E_DRAIN}) begin
          abort_q[j] <= 1'b1;
        end

        // read errors of the head tasks
        if (fill_error && rd_done.job == MEL_JOB_W'(j) && !read_fail_q[j]) begin
          read_fail_q[j] <= 1'b1;
          fail_code_q[j] <= rd_done.dst == MEL_RD_TOKEN ? MEL_ERR_INPUT_READ : MEL_ERR_STATE_READ;
        end else if (state_q[j] == E_DRAIN && job_failed[j] && fail_code_q[j] == MEL_ERR_OK) begin
          fail_code_q[j] <= job_code[j];
        end
      end
    end
  end

  // entry payload
  always_ff @(posedge clk) begin
    for (int j = 0; j < NumJobs; j++) begin
      if (alloc_fire && alloc_idx == MEL_JOB_W'(j)) begin
        alloc_q[j]   <= alloc;
        version_q[j] <= '0;
      end
      if (rd_beat_valid && rd_beat.dst == MEL_RD_DESC && rd_beat.dst_idx == MEL_DSTIDX_W'(j) &&
          state_q[j] == E_DESC) begin
        desc_q[j] <= mel_desc_t'(rd_beat.data);
      end
      if (alloc_fire && alloc_idx == MEL_JOB_W'(j) && alloc.is_cmd) begin
        desc_q[j] <= '0;
      end
      if (adm_fire && order_head == job_idx_t'(j) && adm_acquire) begin
        buf_q[j]         <= prof_acq.buf_idx;
        version_q[j]     <= prof_acq.version;
        prof_dim128_q[j] <= prof_acq.params.dim128;
        gating_q[j]      <= prof_acq.params.gating;
      end
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic

  a_ctxu_held :
  assert property (@(posedge clk) disable iff (!rst_n) ctxu_valid && !ctxu_ready |=> ctxu_valid &&
                   $stable(
      ctxu
  ))
  else $error("mel_sched: ctxu dropped or changed while stalled");

  a_rec_held :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid && !rec_ready |=> rec_valid &&
                   $stable(
      rec
  ))
  else $error("mel_sched: rec dropped or changed while stalled");

  a_acq_committed :
  assert property (@(posedge clk) disable iff (!rst_n) prof_acq_valid |-> prof_acq.committed)
  else $error("mel_sched: profile acquired on an uncommitted slot");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> state_q[job_idx_t'(alloc_idx)] == E_FREE)
  else $error("mel_sched: allocation of a busy entry");

  a_rec_done_known :
  assert property (@(posedge clk) disable iff (!rst_n) rec_done_valid |->
                   state_q[job_idx_t'(rec_done.job)] == E_RECWAIT)
  else $error("mel_sched: record response for entry %0d not waiting", rec_done.job);

  a_ctxu_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) ctxu_rsp_valid |->
                   state_q[job_idx_t'(ctxu_rsp.job)] == E_UPWAIT)
  else $error("mel_sched: ctxu response for entry %0d not waiting", ctxu_rsp.job);

  a_lookup_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_lookup_rsp_valid |->
                   state_q[job_idx_t'(ctx_lookup_rsp.job)] == E_LOOKUP)
  else $error("mel_sched: lookup response for entry %0d not waiting", ctx_lookup_rsp.job);

  // no two jobs of one context hold pages at once
  for (genvar a = 0; a < NumJobs; a++) begin : g_ctx_excl
    for (genvar b = a + 1; b < NumJobs; b++) begin : g_pair
      a_one_job_per_ctx :
      assert property (@(posedge clk) disable iff (!rst_n) job_holds[a] && job_holds[b] |->
                       key_q[a] != key_q[b])
      else $error("mel_sched: jobs %0d and %0d of one context hold pages", a, b);
    end
  end

  for (genvar j = 0; j < NumJobs; j++) begin : g_entry
    a_holds_running :
    assert property (@(posedge clk) disable iff (!rst_n) job_holds[j] |->
                     state_q[j] inside {E_RUN, E_COPY, E_DRAIN})
    else $error("mel_sched: entry %0d holds pages outside run", j);

    a_run_in_order :
    assert property (@(posedge clk) disable iff (!rst_n) state_q[j] == E_RUN |->
                     blockers_q[j] == '0)
    else $error("mel_sched: entry %0d runs before an older entry of its context retired", j);
  end

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

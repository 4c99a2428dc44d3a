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
    parameter type job_err_t = mel_job_err_t,
    parameter type ext_req_t = mel_ext_req_t,
    parameter type ext_rsp_t = mel_ext_rsp_t
) (
    input logic clk,
    input logic rst_n,
    output logic idle,
    // allocation
    output logic alloc_ready,
    output logic [MEL_JOB_W-1:0] alloc_idx,
    input logic alloc_valid,
    input alloc_t alloc,
    input logic [MEL_NUM_SQ-1:0] sq_halted,
    // extension slots, through mel_csr
    output logic ext_req_valid,
    output ext_req_t ext_req,
    input logic ext_rsp_valid,
    input ext_rsp_t ext_rsp,
    output logic drop_valid,
    output logic [MEL_JOB_W-1:0] drop_job,
    /* verilator lint_off UNUSEDSIGNAL */  // shared buses, only the descriptor fields are used
    input logic rd_beat_valid,
    input rd_beat_t rd_beat,
    input logic rd_done_valid,
    input rd_done_t rd_done,
    /* verilator lint_on UNUSEDSIGNAL */
    // profiles
    output logic prof_acq_valid,
    output logic [MEL_SLOT_W-1:0] prof_acq_slot,
    input acq_t prof_acq,
    output logic prof_rel_valid,
    output logic [MEL_BUF_W-1:0] prof_rel_buf,
    input mel_prof_params_t prof_params[MEL_NUM_BUFS],
    // context cache
    output logic ctx_lookup_valid,
    input logic ctx_lookup_ready,
    output lookup_t ctx_lookup,
    input logic ctx_lookup_rsp_valid,
    input lookup_rsp_t ctx_lookup_rsp,
    output logic [MEL_CSLOT_W-1:0] ctx_read_cslot,
    input mel_ctx_fields_t ctx_read_fields,
    input logic ctx_read_valid,
    output logic ctxu_valid,
    input logic ctxu_ready,
    output ctxu_t ctxu,
    input logic ctxu_rsp_valid,
    input ctxu_rsp_t ctxu_rsp,
    output logic ctx_unpin_valid,
    output logic [MEL_CSLOT_W-1:0] ctx_unpin_cslot,
    // head tasks towards the page pool
    output logic disp_valid,
    input logic disp_ready,
    output task_t disp_task,
    output logic disp_dim128,
    output logic disp_clear,
    output logic [MEL_ADDR_W-1:0] disp_fill_state_addr,
    output logic [MEL_ADDR_W-1:0] disp_fill_z_addr,
    output logic [MEL_ADDR_W-1:0] disp_spill_state_addr,
    output logic [MEL_ADDR_W-1:0] disp_spill_z_addr,
    output logic [MEL_ADDR_W-1:0] disp_out_addr,
    output logic [31:0] disp_out_stride,
    output logic [MEL_ADDR_W-1:0] disp_scale_addr,
    output logic [MEL_AREA_W-1:0] disp_area,
    output logic [MEL_AREA_W-1:0] disp_areas,
    output logic [MEL_AREA_W-1:0] disp_writes,
    output logic [31:0] disp_stride,
    output logic [MEL_AREA_W+31:0] disp_span,
    output logic [CFG.num_jobs-1:0] job_stop,
    input logic [CFG.num_jobs-1:0] job_holds,
    output logic [CFG.num_jobs-1:0] ahead_wait,
    // migrations towards the copy engine
    output logic [CFG.num_jobs-1:0] copy_waiting,
    input logic [$clog2(CFG.num_jobs > 1 ? CFG.num_jobs : 2)-1:0] claim_job,
    output mel_ctx_fields_t claim_fields,
    output logic [MEL_ADDR_W-1:0] claim_dest,
    output logic [MEL_AREA_W-1:0] claim_ring,
    output logic [31:0] claim_stride,
    input logic release_valid,
    input logic [MEL_JOB_W-1:0] release_job,
    // writes, errors and records
    input logic [31:0] job_wr_busy,
    output logic job_clear_valid,
    output logic [MEL_JOB_W-1:0] job_clear_job,
    output logic job_err_valid,
    output job_err_t job_err,
    input logic [31:0] job_failed,
    input mel_err_e job_code[32],
    output logic rec_valid,
    input logic rec_ready,
    output rec_req_t rec,
    input logic rec_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // a dropped or failed record frees the entry all the same
    input rec_done_t rec_done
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

  entry_state_e                      state_q       [NumJobs];
  alloc_t                            alloc_q       [NumJobs];
  mel_desc_t                         desc_q        [NumJobs];
  mel_ext_desc_t                     ext_q         [NumJobs];
  job_vec_t                          landed_q;
  job_vec_t                          desc_err_q;
  job_vec_t                          cmd_q;
  job_vec_t                          cmd_rsvd_q;
  job_vec_t                          key_valid_q;
  job_vec_t                          key_global_q;
  logic            [           15:0] key_q         [NumJobs];
  job_vec_t                          blockers_q    [NumJobs];
  job_vec_t                          rec_blockers_q[NumJobs];
  job_vec_t                          pinned_q;
  logic            [MEL_CSLOT_W-1:0] cslot_q       [NumJobs];
  job_vec_t                          acquired_q;
  logic            [  MEL_BUF_W-1:0] buf_q         [NumJobs];
  logic            [  MEL_VER_W-1:0] version_q     [NumJobs];
  job_vec_t                          prof_dim128_q;
  mel_gate_e                         gating_q      [NumJobs];
  mel_err_e                          code_q        [NumJobs];
  job_vec_t                          abort_q;
  job_vec_t                          read_fail_q;
  mel_err_e                          fail_code_q   [NumJobs];
  mel_ctx_fields_t                   fields_q      [NumJobs];
  mel_ctxu_op_e                      op_q          [NumJobs];
  logic            [            1:0] settle_q      [NumJobs];
  job_vec_t                          migrate_q;
  job_vec_t                          rollback_q;
  job_vec_t                          ahead_todo_q;
  job_vec_t                          ahead_open_q;
  job_vec_t                          ahead_wait_q;
  job_vec_t                          ahead_fail_q;
  job_vec_t                          ext_landed_q;
  job_vec_t                          ext_err_q;

  // a descriptor with a nonzero opcode lands as a context command
  mel_cmd_desc_t                     beat_cmd;
  logic                              beat_is_cmd;
  logic                              beat_rsvd;

  // the extension read of a pair lands one beat into the first slot's entry
  logic                              desc_beat;
  logic                              desc_done;
  logic                              ext_beat;
  logic                              ext_done;

  assign desc_beat = rd_beat_valid && rd_beat.dst == MEL_RD_DESC && rd_beat.dst_off == '0;
  assign desc_done = rd_done_valid && rd_done.dst == MEL_RD_DESC && rd_done.dst_off == '0;
  assign ext_beat = rd_beat_valid && rd_beat.dst == MEL_RD_DESC && rd_beat.dst_off != '0;
  assign ext_done = rd_done_valid && rd_done.dst == MEL_RD_DESC && rd_done.dst_off != '0;

  assign beat_cmd = mel_cmd_desc_t'(rd_beat.data);
  assign beat_is_cmd = beat_cmd.opcode != '0 && !rd_beat.err;
  assign beat_rsvd   = beat_cmd.rsvd4 != '0 || beat_cmd.rsvd3b != '0 || beat_cmd.rsvd3a != '0 ||
      beat_cmd.rsvd0 != '0 || beat_cmd.cmd_config.rsvd0 != '0 ||
      beat_cmd.cmd_config.rsvd1 != '0 || beat_cmd.cmd_config.rsvd2 != '0 ||
      beat_cmd.cmd_config.rsvd3 != '0 || beat_cmd.area_a[11:0] != '0 ||
      beat_cmd.area_b[11:0] != '0;

  /* verilator lint_off UNUSEDSIGNAL */  // the reserved fields are checked apart
  function automatic mel_cmd_t landed_cmd(input mel_cmd_desc_t d, input logic [1:0] cq);
    mel_cmd_t c;
    c            = '0;
    c.op         = mel_cmd_op_e'(d.opcode);
    c.all        = d.all;
    c.new_areas  = d.cmd_config.new_areas;
    c.cq         = cq;
    c.ctx        = d.ctx;
    c.area_a     = d.area_a;
    c.area_b     = d.area_b;
    c.head_count = d.cmd_config.head_count;
    c.dim128     = d.cmd_config.dim128;
    c.ring       = d.cmd_config.ring;
    c.head0      = d.cmd_config.head0;
    c.positions  = d.cmd_config.positions;
    c.tag        = d.host_tag;
    return c;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // allocation
  job_vec_t free_vec;
  logic     alloc_fire;
  logic     order_push_ready;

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

  assign alloc_ready     = |free_vec && order_push_ready;
  assign alloc_fire      = alloc_valid && alloc_ready;
  assign job_clear_valid = alloc_fire;
  assign job_clear_job   = alloc_idx;
  assign idle            = &free_vec;

  // admission in fetch order
  logic            adm_fire;
  job_idx_t        adm_idx;
  mel_err_e        adm_code;
  logic            adm_needs_lookup;
  logic            adm_acquire;
  logic            adm_global;
  logic            adm_aborts;
  logic     [15:0] adm_ctx;
  logic            ext_copy_valid;
  job_idx_t        ext_copy_from;
  job_idx_t        drop_idx;

  assign drop_job = MEL_JOB_W'(drop_idx);

  mel_sched_admit #(
      .CFG      (CFG),
      .alloc_t  (alloc_t),
      .lookup_t (lookup_t),
      .acq_t    (acq_t),
      .ext_req_t(ext_req_t),
      .ext_rsp_t(ext_rsp_t)
  ) u_admit (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_fire      (alloc_fire),
      .alloc_idx       (alloc_idx),
      .order_push_ready(order_push_ready),
      .landed          (landed_q),
      .desc_err        (desc_err_q),
      .is_cmd          (cmd_q),
      .cmd_rsvd        (cmd_rsvd_q),
      .alloc_q         (alloc_q),
      .desc_q          (desc_q),
      .prof_acq        (prof_acq),
      .sq_halted       (sq_halted),
      .ext_landed      (ext_landed_q),
      .ext_err         (ext_err_q),
      .ext_q           (ext_q),
      .ext_req_valid   (ext_req_valid),
      .ext_req         (ext_req),
      .ext_rsp_valid   (ext_rsp_valid),
      .ext_rsp         (ext_rsp),
      .ext_copy_valid  (ext_copy_valid),
      .ext_copy_from   (ext_copy_from),
      .drop_valid      (drop_valid),
      .drop_idx        (drop_idx),
      .prof_acq_valid  (prof_acq_valid),
      .prof_acq_slot   (prof_acq_slot),
      .ctx_lookup_valid(ctx_lookup_valid),
      .ctx_lookup_ready(ctx_lookup_ready),
      .ctx_lookup      (ctx_lookup),
      .adm_fire        (adm_fire),
      .adm_idx         (adm_idx),
      .adm_code        (adm_code),
      .adm_needs_lookup(adm_needs_lookup),
      .adm_acquire     (adm_acquire),
      .adm_global      (adm_global),
      .adm_aborts      (adm_aborts),
      .adm_ctx         (adm_ctx)
  );

  // context order
  job_vec_t key_live;
  job_vec_t retire_now;
  job_vec_t adm_conflict;
  job_vec_t adm_blockers;
  job_vec_t rec_live;
  job_vec_t adm_rec_blockers;
  job_vec_t recorded_now;

  always_comb begin
    key_live = '0;
    adm_conflict = '0;
    adm_blockers = '0;
    rec_live = '0;
    adm_rec_blockers = '0;
    for (int k = 0; k < NumJobs; k++) begin
      key_live[k] = key_valid_q[k] && !retire_now[k];
      rec_live[k] = state_q[k] inside {[E_LOOKUP : E_RECORD]} && !recorded_now[k];
      adm_conflict[k] = adm_global || key_global_q[k] || key_q[k] == adm_ctx;
      adm_blockers[k] = key_live[k] && adm_conflict[k];
      adm_rec_blockers[k] = rec_live[k] && adm_conflict[k];
    end
  end

  // start of a runnable entry
  job_vec_t        start_cand;
  logic            start_fire;
  job_idx_t        start_idx;
  mel_err_e        start_code;
  mel_ctx_fields_t start_fields;
  mel_ctxu_op_e    start_op;
  mel_err_e        start_fault_code;
  logic            start_ahead;

  always_comb begin
    for (int j = 0; j < NumJobs; j++) begin
      start_cand[j] = state_q[j] == E_ORDER && blockers_q[j] == '0 && !abort_q[j] &&
          (pinned_q[j] || key_global_q[j]);
    end
  end

  mel_sched_start #(
      .CFG    (CFG),
      .alloc_t(alloc_t)
  ) u_start (
      .clk             (clk),
      .rst_n           (rst_n),
      .cand            (start_cand),
      .is_cmd          (cmd_q),
      .global_key      (key_global_q),
      .prof_dim128     (prof_dim128_q),
      .cslot_q         (cslot_q),
      .alloc_q         (alloc_q),
      .desc_q          (desc_q),
      .ctx_read_fields (ctx_read_fields),
      .ctx_read_cslot  (ctx_read_cslot),
      .ctx_read_valid  (ctx_read_valid),
      .start_fire      (start_fire),
      .start_idx       (start_idx),
      .start_code      (start_code),
      .start_fields    (start_fields),
      .start_op        (start_op),
      .start_fault_code(start_fault_code),
      .start_ahead     (start_ahead)
  );

  // head dispatch
  job_vec_t run_vec;
  job_vec_t run_begin;
  job_vec_t heads_done;
  job_vec_t disp_pending;

  always_comb begin
    for (int j = 0; j < NumJobs; j++) begin
      run_vec[j]   = state_q[j] == E_RUN;
      run_begin[j] = start_fire && start_idx == job_idx_t'(j);
    end
  end

  mel_sched_disp #(
      .CFG   (CFG),
      .task_t(task_t)
  ) u_disp (
      .clk                  (clk),
      .rst_n                (rst_n),
      .run                  (run_vec),
      .run_begin            (run_begin),
      .job_stop             (job_stop),
      .prof_dim128          (prof_dim128_q),
      .gating               (gating_q),
      .buf_idx              (buf_q),
      .prof_params          (prof_params),
      .desc_q               (desc_q),
      .fields_q             (fields_q),
      .ext_q                (ext_q),
      .heads_done           (heads_done),
      .pending              (disp_pending),
      .disp_valid           (disp_valid),
      .disp_ready           (disp_ready),
      .disp_task            (disp_task),
      .disp_dim128          (disp_dim128),
      .disp_clear           (disp_clear),
      .disp_fill_state_addr (disp_fill_state_addr),
      .disp_fill_z_addr     (disp_fill_z_addr),
      .disp_spill_state_addr(disp_spill_state_addr),
      .disp_spill_z_addr    (disp_spill_z_addr),
      .disp_out_addr        (disp_out_addr),
      .disp_out_stride      (disp_out_stride),
      .disp_scale_addr      (disp_scale_addr),
      .disp_area            (disp_area),
      .disp_areas           (disp_areas),
      .disp_writes          (disp_writes),
      .disp_stride          (disp_stride),
      .disp_span            (disp_span)
  );

  // migrations
  always_comb begin
    for (int j = 0; j < NumJobs; j++) begin
      copy_waiting[j] = state_q[j] == E_COPY;
    end
  end

  assign claim_fields = fields_q[claim_job];
  assign claim_dest   = alloc_q[claim_job].cmd.area_a;
  assign claim_ring   = alloc_q[claim_job].cmd.ring;
  assign claim_stride = alloc_q[claim_job].cmd.area_b[31:0];

  // failure and abort
  job_vec_t failed_vec;
  logic     read_error;

  always_comb begin
    failed_vec = '0;
    job_stop   = '0;
    for (int j = 0; j < NumJobs; j++) begin
      failed_vec[j] = job_failed[j] || read_fail_q[j] || ahead_fail_q[j];
      job_stop[j]   = state_q[j] inside {E_RUN, E_COPY} && (abort_q[j] || failed_vec[j]);
    end
  end

  assign read_error = rd_done_valid && rd_done.err &&
      rd_done.dst inside {MEL_RD_STATE, MEL_RD_ZNORM, MEL_RD_TOKEN, MEL_RD_COPY};

  // table updates and records
  job_vec_t update_cand;
  job_vec_t record_cand;
  logic     update_load;
  job_idx_t update_idx;
  logic     record_load;
  job_idx_t record_idx;

  // An entry retires from its context order at its table response, before its record is
  // loaded, so a younger entry can fail its start check and reach the record arbiter first.
  // Records of one context are therefore loaded in admission order as well.
  always_comb begin
    for (int j = 0; j < NumJobs; j++) begin
      update_cand[j]  = (state_q[j] == E_UPDATE || ahead_todo_q[j]) && !abort_q[j];
      record_cand[j]  = state_q[j] == E_RECORD && rec_blockers_q[j] == '0;
      recorded_now[j] = record_load && record_idx == job_idx_t'(j);
    end
  end

  mel_sched_retire #(
      .CFG       (CFG),
      .alloc_t   (alloc_t),
      .ctxu_t    (ctxu_t),
      .rec_req_t (rec_req_t),
      .rec_done_t(rec_done_t),
      .job_err_t (job_err_t)
  ) u_retire (
      .clk            (clk),
      .rst_n          (rst_n),
      .update_cand    (update_cand),
      .record_cand    (record_cand),
      .desc_err       (desc_err_q),
      .is_cmd         (cmd_q),
      .acquired       (acquired_q),
      .pinned         (pinned_q),
      .alloc_q        (alloc_q),
      .desc_q         (desc_q),
      .fields_q       (fields_q),
      .op_q           (op_q),
      .code_q         (code_q),
      .fail_code_q    (fail_code_q),
      .cslot_q        (cslot_q),
      .buf_q          (buf_q),
      .version_q      (version_q),
      .update_load    (update_load),
      .update_idx     (update_idx),
      .record_load    (record_load),
      .record_idx     (record_idx),
      .ctxu_valid     (ctxu_valid),
      .ctxu_ready     (ctxu_ready),
      .ctxu           (ctxu),
      .job_err_valid  (job_err_valid),
      .job_err        (job_err),
      .rec_valid      (rec_valid),
      .rec_ready      (rec_ready),
      .rec            (rec),
      .rec_done_valid (rec_done_valid),
      .rec_done       (rec_done),
      .prof_rel_valid (prof_rel_valid),
      .prof_rel_buf   (prof_rel_buf),
      .ctx_unpin_valid(ctx_unpin_valid),
      .ctx_unpin_cslot(ctx_unpin_cslot)
  );

  // The update answer is registered on entry, because the answer pick in the context unit
  // leaves no time for the code update behind it.
  logic      answer_valid_q;
  ctxu_rsp_t answer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_valid_q <= 1'b0;
    end else begin
      answer_valid_q <= ctxu_rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ctxu_rsp_valid) begin
      answer_q <= ctxu_rsp;
    end
  end

  // the commit point of an entry is the cycle its table write is loaded
  job_vec_t committing;
  job_vec_t io_busy;
  job_vec_t drained;
  job_vec_t ahead_answer;

  always_comb begin
    for (int j = 0; j < NumJobs; j++) begin
      committing[j]   = update_load && update_idx == job_idx_t'(j) && !ahead_todo_q[j];
      io_busy[j]      = job_wr_busy[j] || ahead_todo_q[j] || ahead_open_q[j];
      drained[j]      = settle_q[j] == 2'(SettleCycles) && !io_busy[j];
      ahead_answer[j] = answer_valid_q && answer_q.job == MEL_JOB_W'(j) && ahead_open_q[j];
    end
  end

  assign ahead_wait = ahead_wait_q;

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
          E_UPDATE: retire_now[j] = abort_q[j];
          E_UPWAIT: retire_now[j] = answer_valid_q && answer_q.job == MEL_JOB_W'(j);
          E_DRAIN:
          retire_now[j] = drained[j] &&
              (abort_q[j] || ahead_fail_q[j] || (migrate_q[j] && failed_vec[j]));
          default: retire_now[j] = 1'b0;
        endcase
      end
    end
  end

  // entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed_q     <= '0;
      desc_err_q   <= '0;
      cmd_q        <= '0;
      cmd_rsvd_q   <= '0;
      rollback_q   <= '0;
      ahead_todo_q <= '0;
      ahead_open_q <= '0;
      ahead_wait_q <= '0;
      ahead_fail_q <= '0;
      ext_landed_q <= '0;
      ext_err_q    <= '0;
      key_valid_q  <= '0;
      key_global_q <= '0;
      pinned_q     <= '0;
      acquired_q   <= '0;
      abort_q      <= '0;
      read_fail_q  <= '0;
      migrate_q    <= '0;
      for (int j = 0; j < NumJobs; j++) begin
        state_q[j]        <= E_FREE;
        key_q[j]          <= '0;
        blockers_q[j]     <= '0;
        rec_blockers_q[j] <= '0;
        code_q[j]         <= MEL_ERR_OK;
        fail_code_q[j]    <= MEL_ERR_OK;
        op_q[j]           <= MEL_CTXU_COMMIT;
        settle_q[j]       <= '0;
        cslot_q[j]        <= '0;
        fields_q[j]       <= '0;
      end
    end else begin
      for (int j = 0; j < NumJobs; j++) begin
        blockers_q[j]     <= blockers_q[j] & key_live;
        rec_blockers_q[j] <= rec_blockers_q[j] & rec_live;
        if (retire_now[j]) begin
          key_valid_q[j] <= 1'b0;
        end

        unique case (state_q[j])
          E_FREE: begin
            if (alloc_fire && alloc_idx == MEL_JOB_W'(j)) begin
              state_q[j]      <= E_DESC;
              landed_q[j]     <= alloc.is_cmd;
              desc_err_q[j]   <= 1'b0;
              cmd_q[j]        <= alloc.is_cmd;
              cmd_rsvd_q[j]   <= 1'b0;
              rollback_q[j]   <= alloc.is_cmd && alloc.cmd.op == MEL_CMD_ROLLBACK;
              ahead_todo_q[j] <= 1'b0;
              ahead_open_q[j] <= 1'b0;
              ahead_wait_q[j] <= 1'b0;
              ahead_fail_q[j] <= 1'b0;
              ext_landed_q[j] <= 1'b0;
              ext_err_q[j]    <= 1'b0;
              pinned_q[j]     <= 1'b0;
              acquired_q[j]   <= 1'b0;
              abort_q[j]      <= 1'b0;
              read_fail_q[j]  <= 1'b0;
              migrate_q[j]    <= alloc.is_cmd && alloc.cmd.op == MEL_CMD_MIGRATE;
              code_q[j]       <= MEL_ERR_OK;
              fail_code_q[j]  <= MEL_ERR_OK;
              settle_q[j]     <= '0;
            end
          end

          E_DESC: begin
            if (desc_beat && rd_beat.dst_idx == MEL_DSTIDX_W'(j) && !landed_q[j] &&
                beat_is_cmd) begin
              cmd_q[j]      <= 1'b1;
              cmd_rsvd_q[j] <= beat_rsvd;
              migrate_q[j]  <= beat_cmd.opcode == MEL_CMD_MIGRATE;
              rollback_q[j] <= beat_cmd.opcode == MEL_CMD_ROLLBACK;
            end
            if (desc_done && rd_done.dst_idx == MEL_DSTIDX_W'(j)) begin
              landed_q[j]   <= 1'b1;
              desc_err_q[j] <= rd_done.err;
            end
            if (ext_done && rd_done.dst_idx == MEL_DSTIDX_W'(j)) begin
              ext_landed_q[j] <= 1'b1;
              ext_err_q[j]    <= rd_done.err;
            end
            if (drop_valid && drop_idx == job_idx_t'(j)) begin
              state_q[j]  <= E_FREE;
              landed_q[j] <= 1'b0;
            end
            if (adm_fire && adm_idx == job_idx_t'(j)) begin
              // a failed extension read gives the pair the record of a failed descriptor
              if (adm_code == MEL_ERR_DESC_READ) begin
                desc_err_q[j] <= 1'b1;
              end
              code_q[j]       <= adm_code;
              acquired_q[j]   <= adm_acquire;
              key_global_q[j] <= adm_global;
              key_q[j]        <= adm_ctx;
              blockers_q[j]   <= adm_blockers;
              if (adm_code != MEL_ERR_OK) begin
                rec_blockers_q[j] <= '0;
                state_q[j]        <= E_RECORD;
              end else begin
                key_valid_q[j]    <= 1'b1;
                rec_blockers_q[j] <= adm_rec_blockers;
                state_q[j]        <= adm_needs_lookup ? E_LOOKUP : E_ORDER;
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

          // a job aborted before its start completes at once, ahead of older jobs if need be
          E_ORDER: begin
            if (abort_q[j]) begin
              code_q[j]         <= MEL_ERR_ABORTED;
              rec_blockers_q[j] <= '0;
              state_q[j]        <= E_RECORD;
            end else if (start_fire && start_idx == job_idx_t'(j)) begin
              fields_q[j]    <= start_fields;
              op_q[j]        <= start_op;
              code_q[j]      <= start_code;
              fail_code_q[j] <= start_fault_code;
              if (start_code != MEL_ERR_OK) begin
                state_q[j] <= E_RECORD;
              end else if (migrate_q[j]) begin
                state_q[j] <= E_COPY;
              end else if (cmd_q[j]) begin
                state_q[j] <= E_UPDATE;
              end else begin
                // the write-ahead leaves as the job starts, so its round trip overlaps the fills
                op_q[j]         <= MEL_CTXU_AHEAD;
                ahead_todo_q[j] <= start_ahead;
                ahead_wait_q[j] <= start_ahead;
                state_q[j]      <= E_RUN;
              end
            end
          end

          E_RUN: begin
            if (!job_holds[j] && !disp_pending[j] && (job_stop[j] || heads_done[j])) begin
              settle_q[j] <= '0;
              state_q[j]  <= E_DRAIN;
            end
          end

          E_COPY: begin
            if (release_valid && release_job == MEL_JOB_W'(j)) begin
              settle_q[j] <= '0;
              state_q[j]  <= E_DRAIN;
            end
          end

          // job_failed can follow the last write response by a cycle, so it is
          // sampled only after the write count has been quiet for a while
          E_DRAIN: begin
            if (io_busy[j]) begin
              settle_q[j] <= '0;
            end else if (settle_q[j] != 2'(SettleCycles)) begin
              settle_q[j] <= settle_q[j] + 1'b1;
            end else if (abort_q[j]) begin
              code_q[j]  <= MEL_ERR_ABORTED;
              state_q[j] <= E_RECORD;
            end else if (ahead_fail_q[j]) begin
              // the failed entry write already faulted the context, so nothing more is written
              code_q[j]  <= MEL_ERR_TABLE_WRITE;
              state_q[j] <= E_RECORD;
            end else if (migrate_q[j] && failed_vec[j]) begin
              // a failed copy leaves the context on its old areas, without a fault
              code_q[j]  <= fail_code_q[j] != MEL_ERR_OK ? fail_code_q[j] : job_code[j];
              state_q[j] <= E_RECORD;
            end else begin
              op_q[j] <= failed_vec[j] ? MEL_CTXU_FAULT :
                  cmd_q[j] ? MEL_CTXU_WRITE : MEL_CTXU_COMMIT;
              state_q[j] <= E_UPDATE;
            end
          end

          E_UPDATE: begin
            if (committing[j]) begin
              state_q[j] <= E_UPWAIT;
            end else if (abort_q[j]) begin
              code_q[j]  <= MEL_ERR_ABORTED;
              state_q[j] <= E_RECORD;
            end
          end

          E_UPWAIT: begin
            if (answer_valid_q && answer_q.job == MEL_JOB_W'(j)) begin
              if (answer_q.err) begin
                code_q[j] <= MEL_ERR_TABLE_WRITE;
              end else if (op_q[j] == MEL_CTXU_FAULT) begin
                code_q[j] <= fail_code_q[j];
              end
              state_q[j] <= E_RECORD;
            end
          end

          E_RECORD: begin
            ahead_wait_q[j] <= 1'b0;
            if (record_load && record_idx == job_idx_t'(j)) begin
              state_q[j] <= E_RECWAIT;
            end
          end

          E_RECWAIT: begin
            if (rec_done_valid && rec_done.job == MEL_JOB_W'(j)) begin
              state_q[j]     <= E_FREE;
              landed_q[j]    <= 1'b0;
              key_valid_q[j] <= 1'b0;
            end
          end

          default: state_q[j] <= E_FREE;
        endcase

        // RESET and DELETE abort older jobs, migrations and rollbacks of their context up to
        // the commit point
        if (adm_fire && adm_aborts && key_valid_q[j] && key_q[j] == adm_ctx &&
            (!cmd_q[j] || migrate_q[j] || rollback_q[j]) && !committing[j] &&
            (state_q[j] inside {E_LOOKUP, E_ORDER, E_RUN, E_COPY, E_DRAIN} ||
             (state_q[j] == E_UPDATE && cmd_q[j]))) begin
          abort_q[j] <= 1'b1;
        end

        // write-ahead, issued once and answered before the job may drain
        if (update_load && update_idx == job_idx_t'(j) && ahead_todo_q[j]) begin
          ahead_todo_q[j] <= 1'b0;
          ahead_open_q[j] <= 1'b1;
        end else if (abort_q[j]) begin
          ahead_todo_q[j] <= 1'b0;
        end
        if (ahead_answer[j]) begin
          ahead_open_q[j] <= 1'b0;
          if (answer_q.err) begin
            ahead_fail_q[j] <= 1'b1;
          end else begin
            ahead_wait_q[j] <= 1'b0;
          end
        end

        // read errors of head tasks and copies
        if (read_error && rd_done.job == MEL_JOB_W'(j) && !read_fail_q[j]) begin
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
      if (desc_beat && rd_beat.dst_idx == MEL_DSTIDX_W'(j) && state_q[j] == E_DESC) begin
        desc_q[j] <= mel_desc_t'(rd_beat.data);
      end
      if (alloc_fire && alloc_idx == MEL_JOB_W'(j) && alloc.is_cmd) begin
        desc_q[j] <= '0;
      end
      if (ext_beat && rd_beat.dst_idx == MEL_DSTIDX_W'(j)) begin
        ext_q[j] <= mel_ext_desc_t'(rd_beat.data);
      end else if (ext_copy_valid && adm_idx == job_idx_t'(j)) begin
        ext_q[j] <= mel_ext_desc_t'(desc_q[ext_copy_from]);
      end
      if (desc_beat && rd_beat.dst_idx == MEL_DSTIDX_W'(j) && state_q[j] == E_DESC &&
          !landed_q[j] && beat_is_cmd) begin
        alloc_q[j].cmd <= landed_cmd(beat_cmd, alloc_q[j].cq);
      end
      if (adm_fire && adm_idx == job_idx_t'(j) && adm_acquire) begin
        buf_q[j]         <= prof_acq.buf_idx;
        version_q[j]     <= prof_acq.version;
        prof_dim128_q[j] <= prof_acq.params.dim128;
        gating_q[j]      <= prof_acq.params.gating;
      end
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic

  a_rec_done_known :
  assert property (@(posedge clk) disable iff (!rst_n) rec_done_valid |->
                   state_q[job_idx_t'(rec_done.job)] == E_RECWAIT)
  else $error("mel_sched: record response for entry %0d not waiting", rec_done.job);

  a_ctxu_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) answer_valid_q |->
                   state_q[job_idx_t'(answer_q.job)] == E_UPWAIT ||
                   ahead_open_q[job_idx_t'(answer_q.job)])
  else $error("mel_sched: ctxu response for entry %0d not waiting", answer_q.job);

  // write-ahead and rollback updates as they leave
  job_vec_t ahead_sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_sent_q <= '0;
    end else begin
      for (int j = 0; j < NumJobs; j++) begin
        if (alloc_fire && alloc_idx == MEL_JOB_W'(j)) begin
          ahead_sent_q[j] <= 1'b0;
        end else if (ctxu_valid && ctxu_ready && ctxu.op == MEL_CTXU_AHEAD &&
                     ctxu.job == MEL_JOB_W'(j)) begin
          ahead_sent_q[j] <= 1'b1;
        end
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // the update is read in parts
  function automatic logic rollback_in_range(input ctxu_t u);
    logic [32:0] heads_allowed;
    logic        allowed;
    heads_allowed = (33'd1 << u.fields.head_count) - 33'd1;
    allowed = u.positions != '0 && 32'(u.positions) <= MEL_MAX_ROLLBACK && u.head_mask != '0 &&
        (u.head_mask & ~heads_allowed[31:0]) == '0;
    for (int h = 0; h < MEL_MAX_HEADS; h++) begin
      if (u.head_mask[h] && (u.fields.fresh[h] || u.fields.run[h] < u.positions)) begin
        allowed = 1'b0;
      end
    end
    return allowed;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  a_one_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) ctxu_valid && ctxu_ready &&
                   ctxu.op == MEL_CTXU_AHEAD |->
                   !ahead_sent_q[job_idx_t'(ctxu.job)] && !cmd_q[job_idx_t'(ctxu.job)])
  else $error("mel_sched: second write-ahead of entry %0d", ctxu.job);

  a_rollback_range :
  assert property (@(posedge clk) disable iff (!rst_n) ctxu_valid &&
                   ctxu.op == MEL_CTXU_ROLLBACK |-> rollback_in_range(
      ctxu
  ))
  else $error("mel_sched: rollback of entry %0d outside the range its start allows", ctxu.job);

  a_lookup_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_lookup_rsp_valid |->
                   state_q[job_idx_t'(ctx_lookup_rsp.job)] == E_LOOKUP)
  else $error("mel_sched: lookup response for entry %0d not waiting", ctx_lookup_rsp.job);

  // the extension of a pair lands in its first slot's entry, and a taken entry never records
  a_ext_into_first :
  assert property (@(posedge clk) disable iff (!rst_n) ext_beat |->
                   state_q[job_idx_t'(rd_beat.dst_idx)] == E_DESC)
  else $error("mel_sched: extension beat for entry %0d outside admission", rd_beat.dst_idx);

  a_drop_unadmitted :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid |->
                   state_q[drop_idx] == E_DESC && landed_q[drop_idx])
  else $error("mel_sched: entry %0d dropped after admission", drop_idx);

  for (genvar j = 0; j < NumJobs; j++) begin : g_entry
    a_holds_running :
    assert property (@(posedge clk) disable iff (!rst_n) job_holds[j] |->
                     state_q[j] inside {E_RUN, E_DRAIN})
    else $error("mel_sched: entry %0d holds pages outside run", j);
  end

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

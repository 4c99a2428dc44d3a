module mel_sched
  import mel_pkg::*;
#(
    parameter mel_cfg_t CFG = MEL_CFG_DEFAULT,
    parameter type alloc_t = mel_alloc_t,
    parameter type rd_req_t = mel_rd_req_t,
    parameter type rd_beat_t = mel_rd_beat_t,
    parameter type rd_done_t = mel_rd_done_t,
    parameter type lookup_t = mel_ctx_lookup_t,
    parameter type lookup_rsp_t = mel_ctx_lookup_rsp_t,
    parameter type ctxu_t = mel_ctxu_t,
    parameter type ctxu_rsp_t = mel_ctxu_rsp_t,
    parameter type acq_t = mel_prof_acq_t,
    parameter type task_t = mel_task_t,
    parameter type pass_t = mel_pass_t,
    parameter type spill_t = mel_spill_t,
    parameter type page_setup_t = mel_page_setup_t,
    parameter type rec_req_t = mel_rec_req_t,
    parameter type rec_done_t = mel_rec_done_t,
    parameter type job_err_t = mel_job_err_t,
    parameter type wr_req_t = mel_wr_req_t,
    parameter type wr_data_t = mel_wr_data_t,
    parameter type ext_req_t = mel_ext_req_t,
    parameter type ext_rsp_t = mel_ext_rsp_t
) (
    input  logic                               clk,
    input  logic                               rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only quiesce stops new head tasks here
    input  mel_ctrl_t                          ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               fatal,
    output logic                               idle,
    // job-table allocation, from mel_csr
    output logic                               alloc_ready,
    output logic             [  MEL_JOB_W-1:0] alloc_idx,
    input  logic                               alloc_valid,
    input  alloc_t                             alloc,
    input  logic             [ MEL_NUM_SQ-1:0] sq_halted,
    output logic                               ext_req_valid,
    output ext_req_t                           ext_req,
    input  logic                               ext_rsp_valid,
    input  ext_rsp_t                           ext_rsp,
    output logic                               drop_valid,
    output logic             [  MEL_JOB_W-1:0] drop_job,
    // descriptors land from the read engine, read completions
    input  logic                               rd_beat_valid,
    input  rd_beat_t                           rd_beat,
    input  logic                               rd_done_valid,
    input  rd_done_t                           rd_done,
    input  logic             [           15:0] page_rd_busy,
    // profiles
    output logic                               prof_acq_valid,
    output logic             [ MEL_SLOT_W-1:0] prof_acq_slot,
    input  acq_t                               prof_acq,
    output logic                               prof_rel_valid,
    output logic             [  MEL_BUF_W-1:0] prof_rel_buf,
    /* verilator lint_off UNUSEDSIGNAL */  // only the E4M3 bits are read, by buffer index
    input  mel_prof_params_t                   prof_params          [MEL_NUM_BUFS],
    /* verilator lint_on UNUSEDSIGNAL */
    // context cache
    output logic                               ctx_lookup_valid,
    input  logic                               ctx_lookup_ready,
    output lookup_t                            ctx_lookup,
    input  logic                               ctx_lookup_rsp_valid,
    input  lookup_rsp_t                        ctx_lookup_rsp,
    output logic             [MEL_CSLOT_W-1:0] ctx_read_cslot,
    input  mel_ctx_fields_t                    ctx_read_fields,
    input  logic                               ctx_read_valid,
    output logic                               ctxu_valid,
    input  logic                               ctxu_ready,
    output ctxu_t                              ctxu,
    input  logic                               ctxu_rsp_valid,
    input  ctxu_rsp_t                          ctxu_rsp,
    output logic                               ctx_unpin_valid,
    output logic             [MEL_CSLOT_W-1:0] ctx_unpin_cslot,
    // state and normalizer fills
    output logic                               fill_req_valid,
    input  logic                               fill_req_ready,
    output rd_req_t                            fill_req,
    // copy reads and writes
    output logic                               copy_rd_req_valid,
    input  logic                               copy_rd_req_ready,
    output rd_req_t                            copy_rd_req,
    output logic                               copy_wr_req_valid,
    input  logic                               copy_wr_req_ready,
    output wr_req_t                            copy_wr_req,
    output logic                               copy_wr_data_valid,
    input  logic                               copy_wr_data_ready,
    output wr_data_t                           copy_wr_data,
    // pages and head tasks
    output logic                               page_setup_valid,
    output page_setup_t                        page_setup,
    output logic                               task_valid,
    input  logic                               task_ready,
    output task_t                              task_cmd,
    output logic             [           15:0] page_abort,
    input  logic             [           15:0] opnd_ready,
    // passes, started only when every receiver is ready
    input  logic                               array_pass_ready,
    input  logic                               norm_pass_ready,
    input  logic             [           15:0] page_hold,
    output logic                               pass_start,
    output pass_t                              pass,
    input  logic                               pass_done_valid,
    input  logic             [ MEL_PAGE_W-1:0] pass_done_page,
    input  logic                               norm_done_valid,
    input  logic             [ MEL_PAGE_W-1:0] norm_done_page,
    // spill of state and normalizer
    output logic                               spill_valid,
    input  logic                               sbuf_spill_ready,
    input  logic                               norm_spill_ready,
    output spill_t                             spill,
    input  logic                               sbuf_spill_done_valid,
    input  logic             [ MEL_PAGE_W-1:0] sbuf_spill_done_page,
    input  logic                               norm_spill_done_valid,
    input  logic             [ MEL_PAGE_W-1:0] norm_spill_done_page,
    // write tracking
    input  logic             [           31:0] job_wr_busy,
    output logic                               job_clear_valid,
    output logic             [  MEL_JOB_W-1:0] job_clear_job,
    // errors and completion records
    output logic                               job_err_valid,
    output job_err_t                           job_err,
    input  logic             [           31:0] job_failed,
    input  mel_err_e                           job_code             [          32],
    output logic                               rec_valid,
    input  logic                               rec_ready,
    output rec_req_t                           rec,
    input  logic                               rec_done_valid,
    input  rec_done_t                          rec_done
);
  logic                                                              disp_valid;
  logic                                                              disp_ready;
  task_t                                                             disp_task;
  logic                                                              disp_dim128;
  logic                                                              disp_clear;
  logic            [                                 MEL_ADDR_W-1:0] disp_fill_state_addr;
  logic            [                                 MEL_ADDR_W-1:0] disp_fill_z_addr;
  logic            [                                 MEL_ADDR_W-1:0] disp_spill_state_addr;
  logic            [                                 MEL_ADDR_W-1:0] disp_spill_z_addr;
  logic            [                                 MEL_ADDR_W-1:0] disp_out_addr;
  logic            [                                           31:0] disp_out_stride;
  logic            [                                 MEL_ADDR_W-1:0] disp_scale_addr;
  logic            [                                 MEL_AREA_W-1:0] disp_area;
  logic            [                                 MEL_AREA_W-1:0] disp_areas;
  logic            [                                 MEL_AREA_W-1:0] disp_writes;
  logic            [                                           31:0] disp_stride;
  logic            [                                MEL_AREA_W+31:0] disp_span;
  logic            [                               CFG.num_jobs-1:0] ahead_wait;
  logic            [                               CFG.num_jobs-1:0] job_stop;
  logic            [                               CFG.num_jobs-1:0] job_holds;
  logic                                                              jobs_idle;
  logic                                                              pages_idle;
  logic                                                              copy_idle;
  logic            [                               CFG.num_jobs-1:0] copy_waiting;
  logic            [$clog2(CFG.num_jobs > 1 ? CFG.num_jobs : 2)-1:0] claim_job;
  mel_ctx_fields_t                                                   claim_fields;
  logic            [                                 MEL_ADDR_W-1:0] claim_dest;
  logic            [                                 MEL_AREA_W-1:0] claim_ring;
  logic            [                                           31:0] claim_stride;
  logic                                                              release_valid;
  logic            [                                  MEL_JOB_W-1:0] release_job;

  assign idle = jobs_idle && pages_idle && copy_idle;

  mel_sched_jobs #(
      .CFG         (CFG),
      .alloc_t     (alloc_t),
      .rd_beat_t   (rd_beat_t),
      .rd_done_t   (rd_done_t),
      .lookup_t    (lookup_t),
      .lookup_rsp_t(lookup_rsp_t),
      .ctxu_t      (ctxu_t),
      .ctxu_rsp_t  (ctxu_rsp_t),
      .acq_t       (acq_t),
      .task_t      (task_t),
      .rec_req_t   (rec_req_t),
      .rec_done_t  (rec_done_t),
      .job_err_t   (job_err_t),
      .ext_req_t   (ext_req_t),
      .ext_rsp_t   (ext_rsp_t)
  ) u_jobs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .idle                 (jobs_idle),
      .alloc_ready          (alloc_ready),
      .alloc_idx            (alloc_idx),
      .alloc_valid          (alloc_valid),
      .alloc                (alloc),
      .sq_halted            (sq_halted),
      .ext_req_valid        (ext_req_valid),
      .ext_req              (ext_req),
      .ext_rsp_valid        (ext_rsp_valid),
      .ext_rsp              (ext_rsp),
      .drop_valid           (drop_valid),
      .drop_job             (drop_job),
      .rd_beat_valid        (rd_beat_valid),
      .rd_beat              (rd_beat),
      .rd_done_valid        (rd_done_valid),
      .rd_done              (rd_done),
      .prof_acq_valid       (prof_acq_valid),
      .prof_acq_slot        (prof_acq_slot),
      .prof_acq             (prof_acq),
      .prof_rel_valid       (prof_rel_valid),
      .prof_rel_buf         (prof_rel_buf),
      .prof_params          (prof_params),
      .ctx_lookup_valid     (ctx_lookup_valid),
      .ctx_lookup_ready     (ctx_lookup_ready),
      .ctx_lookup           (ctx_lookup),
      .ctx_lookup_rsp_valid (ctx_lookup_rsp_valid),
      .ctx_lookup_rsp       (ctx_lookup_rsp),
      .ctx_read_cslot       (ctx_read_cslot),
      .ctx_read_fields      (ctx_read_fields),
      .ctx_read_valid       (ctx_read_valid),
      .ctxu_valid           (ctxu_valid),
      .ctxu_ready           (ctxu_ready),
      .ctxu                 (ctxu),
      .ctxu_rsp_valid       (ctxu_rsp_valid),
      .ctxu_rsp             (ctxu_rsp),
      .ctx_unpin_valid      (ctx_unpin_valid),
      .ctx_unpin_cslot      (ctx_unpin_cslot),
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
      .disp_span            (disp_span),
      .job_stop             (job_stop),
      .job_holds            (job_holds),
      .ahead_wait           (ahead_wait),
      .copy_waiting         (copy_waiting),
      .claim_job            (claim_job),
      .claim_fields         (claim_fields),
      .claim_dest           (claim_dest),
      .claim_ring           (claim_ring),
      .claim_stride         (claim_stride),
      .release_valid        (release_valid),
      .release_job          (release_job),
      .job_wr_busy          (job_wr_busy),
      .job_clear_valid      (job_clear_valid),
      .job_clear_job        (job_clear_job),
      .job_err_valid        (job_err_valid),
      .job_err              (job_err),
      .job_failed           (job_failed),
      .job_code             (job_code),
      .rec_valid            (rec_valid),
      .rec_ready            (rec_ready),
      .rec                  (rec),
      .rec_done_valid       (rec_done_valid),
      .rec_done             (rec_done)
  );

  mel_sched_pages #(
      .CFG         (CFG),
      .rd_req_t    (rd_req_t),
      .rd_done_t   (rd_done_t),
      .task_t      (task_t),
      .pass_t      (pass_t),
      .spill_t     (spill_t),
      .page_setup_t(page_setup_t)
  ) u_pages (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fatal                (fatal),
      .quiesce              (ctrl.quiesce),
      .idle                 (pages_idle),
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
      .disp_span            (disp_span),
      .job_stop             (job_stop),
      .ahead_wait           (ahead_wait),
      .job_holds            (job_holds),
      .fill_req_valid       (fill_req_valid),
      .fill_req_ready       (fill_req_ready),
      .fill_req             (fill_req),
      .rd_done_valid        (rd_done_valid),
      .rd_done              (rd_done),
      .page_rd_busy         (page_rd_busy),
      .page_setup_valid     (page_setup_valid),
      .page_setup           (page_setup),
      .task_valid           (task_valid),
      .task_ready           (task_ready),
      .task_cmd             (task_cmd),
      .page_abort           (page_abort),
      .opnd_ready           (opnd_ready),
      .array_pass_ready     (array_pass_ready),
      .norm_pass_ready      (norm_pass_ready),
      .page_hold            (page_hold),
      .pass_start           (pass_start),
      .pass                 (pass),
      .pass_done_valid      (pass_done_valid),
      .pass_done_page       (pass_done_page),
      .norm_done_valid      (norm_done_valid),
      .norm_done_page       (norm_done_page),
      .spill_valid          (spill_valid),
      .sbuf_spill_ready     (sbuf_spill_ready),
      .norm_spill_ready     (norm_spill_ready),
      .spill                (spill),
      .sbuf_spill_done_valid(sbuf_spill_done_valid),
      .sbuf_spill_done_page (sbuf_spill_done_page),
      .norm_spill_done_valid(norm_spill_done_valid),
      .norm_spill_done_page (norm_spill_done_page)
  );

  mel_sched_copy #(
      .CFG      (CFG),
      .rd_req_t (rd_req_t),
      .rd_beat_t(rd_beat_t),
      .rd_done_t(rd_done_t),
      .wr_req_t (wr_req_t),
      .wr_data_t(wr_data_t)
  ) u_copy (
      .clk               (clk),
      .rst_n             (rst_n),
      .idle              (copy_idle),
      .waiting           (copy_waiting),
      .job_stop          (job_stop),
      .claim_job         (claim_job),
      .claim_fields      (claim_fields),
      .claim_dest        (claim_dest),
      .claim_ring        (claim_ring),
      .claim_stride      (claim_stride),
      .release_valid     (release_valid),
      .release_job       (release_job),
      .copy_rd_req_valid (copy_rd_req_valid),
      .copy_rd_req_ready (copy_rd_req_ready),
      .copy_rd_req       (copy_rd_req),
      .rd_beat_valid     (rd_beat_valid),
      .rd_beat           (rd_beat),
      .rd_done_valid     (rd_done_valid),
      .rd_done           (rd_done),
      .copy_wr_req_valid (copy_wr_req_valid),
      .copy_wr_req_ready (copy_wr_req_ready),
      .copy_wr_req       (copy_wr_req),
      .copy_wr_data_valid(copy_wr_data_valid),
      .copy_wr_data_ready(copy_wr_data_ready),
      .copy_wr_data      (copy_wr_data)
  );

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic

  // page owners, entry contexts, fetch order and open copy reads as seen at the ports
  localparam int unsigned NumPages = CFG.num_pages;
  localparam int unsigned NumJobs = CFG.num_jobs;
  localparam int unsigned EntryW = NumJobs > 1 ? $clog2(NumJobs) : 1;

  typedef logic [EntryW-1:0] entry_t;

  logic [       MEL_JOB_W-1:0] page_owner_q     [NumPages];
  logic [        NumPages-1:0] page_held_q;
  logic [        NumPages-1:0] page_sdone_q;
  logic [        NumPages-1:0] page_ndone_q;
  logic [       MEL_CTX_W-1:0] entry_ctx_q      [ NumJobs];
  logic [         NumJobs-1:0] entry_live_q;
  logic [         NumJobs-1:0] entry_recorded_q;
  logic [                31:0] entry_seq_q      [ NumJobs];
  logic [                31:0] alloc_seq_q;
  logic [                31:0] lookup_seq_q;
  logic                        lookup_seen_q;
  logic [                 7:0] copy_reads_q     [ NumJobs];
  logic [       MEL_JOB_W-1:0] grant_job;

  // areas of each page's head as the start fields name them, and its spills so far
  logic [        NumPages-1:0] page_spilling_q;
  logic [        NumPages-1:0] page_snapshot_q;
  logic [        NumPages-1:0] page_fresh_q;
  logic [      MEL_AREA_W-1:0] page_cur_q       [NumPages];
  logic [      MEL_AREA_W-1:0] page_run_q       [NumPages];
  logic [      MEL_AREA_W-1:0] page_areas_q     [NumPages];
  logic [      MEL_AREA_W-1:0] page_writes_q    [NumPages];
  logic [      MEL_AREA_W-1:0] page_spills_q    [NumPages];
  logic [      MEL_AREA_W-1:0] spill_offset;
  logic [        MEL_AREA_W:0] spill_reach;
  logic [      MEL_AREA_W-1:0] spill_area;
  logic [$clog2(NumPages)-1:0] spill_slot;
  logic                        spill_in_run;

  assign grant_job = u_jobs.disp_task.job;
  assign spill_slot = spill.page[$clog2(NumPages)-1:0];
  assign spill_offset = page_spills_q[spill_slot] + 1'b1;
  assign spill_reach = (MEL_AREA_W + 1)'(spill_offset) + (MEL_AREA_W + 1)'(page_run_q[spill_slot]);
  assign spill_in_run = !page_fresh_q[spill_slot] &&
      32'(spill_reach) >= 32'(page_areas_q[spill_slot]);
  assign spill_area = 32'(page_cur_q[spill_slot]) + 32'(spill_offset) >=
      32'(page_areas_q[spill_slot]) ?
      page_cur_q[spill_slot] + spill_offset - page_areas_q[spill_slot] :
      page_cur_q[spill_slot] + spill_offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_held_q      <= '0;
      page_sdone_q     <= '0;
      page_ndone_q     <= '0;
      page_spilling_q  <= '0;
      page_snapshot_q  <= '0;
      entry_live_q     <= '0;
      entry_recorded_q <= '0;
      alloc_seq_q      <= '0;
      lookup_seq_q     <= '0;
      lookup_seen_q    <= 1'b0;
      for (int j = 0; j < NumJobs; j++) begin
        copy_reads_q[j] <= '0;
      end
    end else begin
      for (int p = 0; p < NumPages; p++) begin
        if (page_setup_valid && page_setup.page == MEL_PAGE_W'(p)) begin
          page_held_q[p] <= 1'b1;
          page_sdone_q[p] <= 1'b0;
          page_ndone_q[p] <= 1'b0;
          page_owner_q[p] <= grant_job;
          page_spilling_q[p] <= 1'b0;
          page_snapshot_q[p] <= 1'b0;
          page_spills_q[p] <= '0;
          page_fresh_q[p] <= u_jobs.fields_q[entry_t'(grant_job)].fresh[u_jobs.disp_task.head];
          page_cur_q[p] <= u_jobs.fields_q[entry_t'(grant_job)].cur[u_jobs.disp_task.head];
          page_run_q[p] <= u_jobs.fields_q[entry_t'(grant_job)].run[u_jobs.disp_task.head];
          page_areas_q[p] <= mel_area_count(u_jobs.fields_q[entry_t'(grant_job)].ring);
          page_writes_q[p] <= mel_area_writes(
              u_jobs.fields_q[entry_t'(grant_job)].ring, u_jobs.disp_task.tokens
          );
        end else if (spill_valid && spill.page == MEL_PAGE_W'(p)) begin
          page_sdone_q[p]    <= 1'b0;
          page_ndone_q[p]    <= 1'b0;
          page_spilling_q[p] <= 1'b1;
          page_snapshot_q[p] <= spill.snapshot;
          page_spills_q[p]   <= page_spills_q[p] + 1'b1;
        end else begin
          if (sbuf_spill_done_valid && sbuf_spill_done_page == MEL_PAGE_W'(p))
            page_sdone_q[p] <= 1'b1;
          if (norm_spill_done_valid && norm_spill_done_page == MEL_PAGE_W'(p))
            page_ndone_q[p] <= 1'b1;
          if (page_sdone_q[p] && page_ndone_q[p]) page_spilling_q[p] <= 1'b0;
          if (page_abort[p] || (page_spilling_q[p] && !page_snapshot_q[p] &&
                                page_sdone_q[p] && page_ndone_q[p])) begin
            page_held_q[p] <= 1'b0;
          end
        end
      end
      if (alloc_valid && alloc_ready) begin
        alloc_seq_q <= alloc_seq_q + 1'b1;
      end
      if (ctx_lookup_valid && ctx_lookup_ready) begin
        lookup_seen_q <= 1'b1;
        lookup_seq_q  <= entry_seq_q[entry_t'(ctx_lookup.job)];
      end
      for (int j = 0; j < NumJobs; j++) begin
        logic issued;
        logic returned;
        issued   = copy_rd_req_valid && copy_rd_req_ready && copy_rd_req.job == MEL_JOB_W'(j);
        returned = rd_done_valid && rd_done.dst == MEL_RD_COPY && rd_done.job == MEL_JOB_W'(j);
        copy_reads_q[j] <= copy_reads_q[j] + 8'(issued) - 8'(returned);
        if (alloc_valid && alloc_ready && alloc_idx == MEL_JOB_W'(j)) begin
          entry_live_q[j]     <= 1'b1;
          entry_recorded_q[j] <= 1'b0;
          entry_seq_q[j]      <= alloc_seq_q;
        end else if ((rec_done_valid && rec_done.job == MEL_JOB_W'(j)) ||
                     (drop_valid && drop_job == MEL_JOB_W'(j))) begin
          entry_live_q[j] <= 1'b0;
        end
        if (rec_valid && rec_ready && rec.job == MEL_JOB_W'(j)) begin
          entry_recorded_q[j] <= 1'b1;
        end
        if (ctx_lookup_valid && ctx_lookup_ready && ctx_lookup.job == MEL_JOB_W'(j)) begin
          entry_ctx_q[j] <= ctx_lookup.ctx;
        end
      end
    end
  end

  // ownership
  a_page_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) page_setup_valid |->
                   !page_held_q[page_setup.page[$clog2(
      NumPages
  )-1:0]])
  else
    $error(
        "mel_sched: page %0d granted while entry %0d holds it",
        page_setup.page,
        page_owner_q[page_setup.page[$clog2(
            NumPages
        )-1:0]]
    );

  for (genvar p = 0; p < NumPages; p++) begin : g_page_owner
    a_one_ctx_holds :
    assert property (@(posedge clk) disable iff (!rst_n) page_setup_valid && page_held_q[p] &&
                     page_owner_q[p] != grant_job |->
                     entry_ctx_q[entry_t'(page_owner_q[p])] != entry_ctx_q[entry_t'(grant_job)])
    else
      $error(
          "mel_sched: entries %0d and %0d of one context hold pages", page_owner_q[p], grant_job
      );
  end

  a_fill_owner :
  assert property (@(posedge clk) disable iff (!rst_n) fill_req_valid |->
                   page_owner_q[fill_req.dst_idx[$clog2(
      NumPages
  )-1:0]] == fill_req.job)
  else
    $error(
        "mel_sched: fill of page %0d for entry %0d, which does not own it",
        fill_req.dst_idx,
        fill_req.job
    );

  a_task_owner :
  assert property (@(posedge clk) disable iff (!rst_n) task_valid |->
                   page_owner_q[task_cmd.page[$clog2(
      NumPages
  )-1:0]] == task_cmd.job)
  else
    $error(
        "mel_sched: task of entry %0d on page %0d, which it does not own",
        task_cmd.job,
        task_cmd.page
    );

  a_pass_owner :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> page_held_q[pass.page[$clog2(
      NumPages
  )-1:0]] && page_owner_q[pass.page[$clog2(
      NumPages
  )-1:0]] == pass.job)
  else
    $error("mel_sched: pass of entry %0d on page %0d, which it does not hold", pass.job, pass.page);

  a_spill_owner :
  assert property (@(posedge clk) disable iff (!rst_n) spill_valid |->
                   page_held_q[spill.page[$clog2(
      NumPages
  )-1:0]] && page_owner_q[spill.page[$clog2(
      NumPages
  )-1:0]] == spill.job)
  else
    $error(
        "mel_sched: spill of entry %0d from page %0d, which it does not hold", spill.job, spill.page
    );

  // areas and snapshots
  a_spill_area :
  assert property (@(posedge clk) disable iff (!rst_n) spill_valid |->
                   spill_offset <= page_writes_q[spill_slot] &&
                   spill.snapshot == (spill_offset != page_writes_q[spill_slot]) &&
                   u_pages.area_q[spill_slot] == spill_area)
  else
    $error(
        "mel_sched: spill %0d of page %0d outside areas cur+1 to cur+W", spill_offset, spill.page
    );

  a_spill_run_after_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) spill_valid && spill_in_run |->
                   !ahead_wait[entry_t'(spill.job)])
  else
    $error(
        "mel_sched: spill of entry %0d into area %0d of its run before the write-ahead",
        spill.job,
        spill_area
    );

  for (genvar p = 0; p < NumPages; p++) begin : g_snapshot
    a_snapshot_read_out :
    assert property (@(posedge clk) disable iff (!rst_n) pass_start &&
                     pass.page == MEL_PAGE_W'(p) |-> !page_spilling_q[p])
    else $error("mel_sched: pass on page %0d while its snapshot is read out", p);

    c_snapshot_beside_pass :
    cover property (@(posedge clk) disable iff (!rst_n) page_spilling_q[p] &&
                    page_snapshot_q[p] && pass_start && pass.page != MEL_PAGE_W'(p));
  end

  c_spill_into_shortened_run :
  cover property (@(posedge clk) disable iff (!rst_n) spill_valid && spill_in_run);

  // ordering
  a_lookup_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_lookup_valid && ctx_lookup_ready &&
                   lookup_seen_q |-> entry_seq_q[entry_t'(ctx_lookup.job)] > lookup_seq_q)
  else $error("mel_sched: lookup of entry %0d out of fetch order", ctx_lookup.job);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid && alloc_ready |->
                   !entry_live_q[entry_t'(alloc_idx)])
  else $error("mel_sched: entry %0d allocated before its record returned", alloc_idx);

  a_retire_once :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid && rec_ready |->
                   entry_live_q[entry_t'(rec.job)] && !entry_recorded_q[entry_t'(rec.job)])
  else $error("mel_sched: second record of entry %0d", rec.job);

  // no table write or record while a read or write of the entry is open
  a_update_after_io :
  assert property (@(posedge clk) disable iff (!rst_n) ctxu_valid && ctxu_ready &&
                   ctxu.op != MEL_CTXU_AHEAD |->
                   !job_wr_busy[ctxu.job] && copy_reads_q[entry_t'(ctxu.job)] == '0)
  else $error("mel_sched: table update of entry %0d with reads or writes open", ctxu.job);

  a_record_after_io :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid && rec_ready |->
                   !job_wr_busy[rec.job] && copy_reads_q[entry_t'(rec.job)] == '0)
  else $error("mel_sched: record of entry %0d with reads or writes open", rec.job);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

module mel_top
  import mel_pkg::*;
#(
    parameter mel_cfg_t CFG = MEL_CFG_DEFAULT
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // axi-lite subordinate
    input  logic                       s_axil_awvalid,
    output logic                       s_axil_awready,
    input  logic [MEL_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [                2:0] s_axil_awprot,
    input  logic                       s_axil_wvalid,
    output logic                       s_axil_wready,
    input  logic [MEL_AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [                3:0] s_axil_wstrb,
    output logic                       s_axil_bvalid,
    input  logic                       s_axil_bready,
    output logic [                1:0] s_axil_bresp,
    input  logic                       s_axil_arvalid,
    output logic                       s_axil_arready,
    input  logic [MEL_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [                2:0] s_axil_arprot,
    output logic                       s_axil_rvalid,
    input  logic                       s_axil_rready,
    output logic [MEL_AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [                1:0] s_axil_rresp,
    // axi manager
    output logic                       m_axi_awvalid,
    input  logic                       m_axi_awready,
    output logic [   MEL_AXI_ID_W-1:0] m_axi_awid,
    output logic [     MEL_ADDR_W-1:0] m_axi_awaddr,
    output logic [                7:0] m_axi_awlen,
    output logic [                2:0] m_axi_awsize,
    output logic [                1:0] m_axi_awburst,
    output logic [                3:0] m_axi_awcache,
    output logic [                2:0] m_axi_awprot,
    output logic                       m_axi_wvalid,
    input  logic                       m_axi_wready,
    output logic [ MEL_AXI_DATA_W-1:0] m_axi_wdata,
    output logic [ MEL_AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                       m_axi_wlast,
    input  logic                       m_axi_bvalid,
    output logic                       m_axi_bready,
    input  logic [   MEL_AXI_ID_W-1:0] m_axi_bid,
    input  logic [                1:0] m_axi_bresp,
    output logic                       m_axi_arvalid,
    input  logic                       m_axi_arready,
    output logic [   MEL_AXI_ID_W-1:0] m_axi_arid,
    output logic [     MEL_ADDR_W-1:0] m_axi_araddr,
    output logic [                7:0] m_axi_arlen,
    output logic [                2:0] m_axi_arsize,
    output logic [                1:0] m_axi_arburst,
    output logic [                3:0] m_axi_arcache,
    output logic [                2:0] m_axi_arprot,
    input  logic                       m_axi_rvalid,
    output logic                       m_axi_rready,
    input  logic [   MEL_AXI_ID_W-1:0] m_axi_rid,
    input  logic [ MEL_AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [                1:0] m_axi_rresp,
    input  logic                       m_axi_rlast,
    // completion interrupts
    output logic [     MEL_NUM_CQ-1:0] irq
);

  localparam logic [2:0] AxiSize64 = 3'd6;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCacheModifiable = 4'b0011;

  logic rst_n_sync;

  // control and status
  mel_ctrl_t ctrl;
  logic fatal;
  logic rd_idle;
  logic wr_idle;
  logic rd_progress;
  logic wr_progress;
  logic sched_idle;
  logic array_busy;
  logic perf_r_beat;
  logic perf_w_beat;
  logic [MEL_NUM_SQ-1:0] sq_halted;

  // job-table allocation
  logic alloc_ready;
  logic [MEL_JOB_W-1:0] alloc_idx;
  logic alloc_valid;
  mel_alloc_t alloc;
  logic ext_req_valid;
  mel_ext_req_t ext_req;
  logic ext_rsp_valid;
  mel_ext_rsp_t ext_rsp;
  logic drop_valid;
  logic [MEL_JOB_W-1:0] drop_job;

  // read engine
  logic [MEL_RD_CLIENTS-1:0] rd_req_valid;
  logic [MEL_RD_CLIENTS-1:0] rd_req_ready;
  mel_rd_req_t rd_req[MEL_RD_CLIENTS];
  logic rd_beat_valid;
  mel_rd_beat_t rd_beat;
  logic rd_done_valid;
  mel_rd_done_t rd_done;
  logic [15:0] page_rd_busy;

  // write engine
  logic [MEL_WR_CLIENTS-1:0] wr_req_valid;
  logic [MEL_WR_CLIENTS-1:0] wr_req_ready;
  mel_wr_req_t wr_req[MEL_WR_CLIENTS];
  logic [MEL_WR_CLIENTS-1:0] wr_data_valid;
  logic [MEL_WR_CLIENTS-1:0] wr_data_ready;
  mel_wr_data_t wr_data[MEL_WR_CLIENTS];
  logic bevt_valid;
  mel_wr_bevt_t bevt;
  logic [31:0] job_wr_busy;
  logic job_clear_valid;
  logic [MEL_JOB_W-1:0] job_clear_job;

  // axi channel structs
  logic ar_valid;
  logic ar_ready;
  mel_axi_a_t ar;
  logic r_valid;
  logic r_ready;
  mel_axi_r_t r;
  logic aw_valid;
  logic aw_ready;
  mel_axi_a_t aw;
  logic w_valid;
  logic w_ready;
  mel_axi_w_t w;
  logic b_valid;
  logic b_ready;
  mel_axi_b_t b;

  // completion rings and records
  mel_cq_slot_t cq_slot[MEL_NUM_CQ];
  logic cq_take_valid;
  logic [1:0] cq_take;
  logic rec_valid;
  logic rec_ready;
  mel_rec_req_t rec;
  logic rec_done_valid;
  mel_rec_done_t rec_done;
  logic job_err_valid;
  mel_job_err_t job_err;
  logic [31:0] job_failed;
  mel_err_e job_code[32];
  logic nonfinite_valid;
  logic [MEL_JOB_W-1:0] nonfinite_job;

  // profiles
  logic profw_valid;
  mel_profw_t profw;
  logic prof_commit_valid;
  logic [MEL_SLOT_W-1:0] prof_commit_slot;
  mel_prof_status_t prof_status[MEL_NUM_SLOTS];
  mel_prof_params_t prof_staging[MEL_NUM_SLOTS];
  logic prof_acq_valid;
  logic [MEL_SLOT_W-1:0] prof_acq_slot;
  mel_prof_acq_t prof_acq;
  logic prof_rel_valid;
  logic [MEL_BUF_W-1:0] prof_rel_buf;
  mel_prof_params_t prof_params[MEL_NUM_BUFS];
  logic tbl_rd_valid;
  logic [MEL_BUF_W-1:0] tbl_rd_buf;
  logic [5:0] tbl_rd_seg;
  logic [95:0] tbl_rd_data;

  // context cache
  logic ctx_lookup_valid;
  logic ctx_lookup_ready;
  mel_ctx_lookup_t ctx_lookup;
  logic ctx_lookup_rsp_valid;
  mel_ctx_lookup_rsp_t ctx_lookup_rsp;
  logic [MEL_CSLOT_W-1:0] ctx_read_cslot;
  mel_ctx_fields_t ctx_read_fields;
  logic ctx_read_valid;
  logic ctxu_valid;
  logic ctxu_ready;
  mel_ctxu_t ctxu;
  logic ctxu_rsp_valid;
  mel_ctxu_rsp_t ctxu_rsp;
  logic ctx_unpin_valid;
  logic [MEL_CSLOT_W-1:0] ctx_unpin_cslot;
  logic ctx_idle;

  // pages, tasks and passes
  logic page_setup_valid;
  mel_page_setup_t page_setup;
  logic task_valid;
  logic task_ready;
  mel_task_t task_cmd;
  logic [15:0] page_abort;
  logic [15:0] opnd_ready;
  logic array_pass_ready;
  logic norm_pass_ready;
  logic [15:0] page_hold;
  logic pass_start;
  mel_pass_t pass;
  logic opnd_valid;
  mel_opnd_t opnd;
  logic readout_valid;
  mel_readout_t readout;
  logic pass_done_valid;
  logic [MEL_PAGE_W-1:0] pass_done_page;
  logic norm_done_valid;
  logic [MEL_PAGE_W-1:0] norm_done_page;

  // state buffer tile ports
  logic sbuf_rd_valid;
  logic [MEL_PAGE_W-1:0] sbuf_rd_page;
  logic [MEL_TWORD_W-1:0] sbuf_rd_word;
  mel_tile_t sbuf_rd_data;
  logic sbuf_wr_valid;
  logic [MEL_PAGE_W-1:0] sbuf_wr_page;
  logic [MEL_TWORD_W-1:0] sbuf_wr_word;
  mel_tile_t sbuf_wr_data;

  // spill
  logic spill_valid;
  mel_spill_t spill;
  logic sbuf_spill_ready;
  logic norm_spill_ready;
  logic sbuf_spill_done_valid;
  logic [MEL_PAGE_W-1:0] sbuf_spill_done_page;
  logic norm_spill_done_valid;
  logic [MEL_PAGE_W-1:0] norm_spill_done_page;

  // reset
  mel_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_sync)
  );

  // registers and rings
  mel_csr #(
      .CFG(CFG)
  ) u_csr (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .ctrl             (ctrl),
      .fatal            (fatal),
      .rd_idle          (rd_idle),
      .wr_idle          (wr_idle),
      .sched_idle       (sched_idle && ctx_idle),
      .perf_array_busy  (array_busy),
      .perf_r_beat      (perf_r_beat),
      .perf_w_beat      (perf_w_beat),
      .irq              (irq),
      .alloc_ready      (alloc_ready),
      .alloc_idx        (alloc_idx),
      .alloc_valid      (alloc_valid),
      .alloc            (alloc),
      .sq_halted        (sq_halted),
      .ext_req_valid    (ext_req_valid),
      .ext_req          (ext_req),
      .ext_rsp_valid    (ext_rsp_valid),
      .ext_rsp          (ext_rsp),
      .drop_valid       (drop_valid),
      .drop_job         (drop_job),
      .rd_req_valid     (rd_req_valid[MEL_RDC_DESC]),
      .rd_req_ready     (rd_req_ready[MEL_RDC_DESC]),
      .rd_req           (rd_req[MEL_RDC_DESC]),
      .rd_done_valid    (rd_done_valid),
      .rd_done          (rd_done),
      .cq_slot          (cq_slot),
      .cq_take_valid    (cq_take_valid),
      .cq_take          (cq_take),
      .rec_done_valid   (rec_done_valid),
      .rec_done         (rec_done),
      .profw_valid      (profw_valid),
      .profw            (profw),
      .prof_commit_valid(prof_commit_valid),
      .prof_commit_slot (prof_commit_slot),
      .prof_status      (prof_status),
      .prof_staging     (prof_staging)
  );

  // profile slots
  mel_prof #(
      .CFG(CFG)
  ) u_prof (
      .clk         (clk),
      .rst_n       (rst_n_sync),
      .profw_valid (profw_valid),
      .profw       (profw),
      .commit_valid(prof_commit_valid),
      .commit_slot (prof_commit_slot),
      .status      (prof_status),
      .staging     (prof_staging),
      .acq_valid   (prof_acq_valid),
      .acq_slot    (prof_acq_slot),
      .acq         (prof_acq),
      .rel_valid   (prof_rel_valid),
      .rel_buf     (prof_rel_buf),
      .params      (prof_params),
      .tbl_rd_valid(tbl_rd_valid),
      .tbl_rd_buf  (tbl_rd_buf),
      .tbl_rd_seg  (tbl_rd_seg),
      .tbl_rd_data (tbl_rd_data)
  );

  // context cache
  mel_ctx #(
      .CFG(CFG)
  ) u_ctx (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .ctrl            (ctrl),
      .lookup_valid    (ctx_lookup_valid),
      .lookup_ready    (ctx_lookup_ready),
      .lookup          (ctx_lookup),
      .lookup_rsp_valid(ctx_lookup_rsp_valid),
      .lookup_rsp      (ctx_lookup_rsp),
      .read_cslot      (ctx_read_cslot),
      .read_fields     (ctx_read_fields),
      .read_valid      (ctx_read_valid),
      .ctxu_valid      (ctxu_valid),
      .ctxu_ready      (ctxu_ready),
      .ctxu            (ctxu),
      .ctxu_rsp_valid  (ctxu_rsp_valid),
      .ctxu_rsp        (ctxu_rsp),
      .unpin_valid     (ctx_unpin_valid),
      .unpin_cslot     (ctx_unpin_cslot),
      .rd_req_valid    (rd_req_valid[MEL_RDC_CTXE]),
      .rd_req_ready    (rd_req_ready[MEL_RDC_CTXE]),
      .rd_req          (rd_req[MEL_RDC_CTXE]),
      .rd_beat_valid   (rd_beat_valid),
      .rd_beat         (rd_beat),
      .rd_done_valid   (rd_done_valid),
      .rd_done         (rd_done),
      .wr_req_valid    (wr_req_valid[MEL_WR_TABLE]),
      .wr_req_ready    (wr_req_ready[MEL_WR_TABLE]),
      .wr_req          (wr_req[MEL_WR_TABLE]),
      .wr_data_valid   (wr_data_valid[MEL_WR_TABLE]),
      .wr_data_ready   (wr_data_ready[MEL_WR_TABLE]),
      .wr_data         (wr_data[MEL_WR_TABLE]),
      .bevt_valid      (bevt_valid),
      .bevt            (bevt),
      .idle            (ctx_idle)
  );

  // job table and scheduler
  mel_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .ctrl                 (ctrl),
      .fatal                (fatal),
      .idle                 (sched_idle),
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
      .page_rd_busy         (page_rd_busy),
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
      .fill_req_valid       (rd_req_valid[MEL_RDC_FILL]),
      .fill_req_ready       (rd_req_ready[MEL_RDC_FILL]),
      .fill_req             (rd_req[MEL_RDC_FILL]),
      .copy_rd_req_valid    (rd_req_valid[MEL_RDC_COPY]),
      .copy_rd_req_ready    (rd_req_ready[MEL_RDC_COPY]),
      .copy_rd_req          (rd_req[MEL_RDC_COPY]),
      .copy_wr_req_valid    (wr_req_valid[MEL_WR_COPY]),
      .copy_wr_req_ready    (wr_req_ready[MEL_WR_COPY]),
      .copy_wr_req          (wr_req[MEL_WR_COPY]),
      .copy_wr_data_valid   (wr_data_valid[MEL_WR_COPY]),
      .copy_wr_data_ready   (wr_data_ready[MEL_WR_COPY]),
      .copy_wr_data         (wr_data[MEL_WR_COPY]),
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
      .norm_spill_done_page (norm_spill_done_page),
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

  // axi read engine
  mel_rd #(
      .CFG(CFG)
  ) u_rd (
      .clk       (clk),
      .rst_n     (rst_n_sync),
      .ctrl      (ctrl),
      .fatal     (fatal),
      .req_valid (rd_req_valid),
      .req_ready (rd_req_ready),
      .req       (rd_req),
      .beat_valid(rd_beat_valid),
      .beat      (rd_beat),
      .done_valid(rd_done_valid),
      .done      (rd_done),
      .page_busy (page_rd_busy),
      .idle      (rd_idle),
      .progress  (rd_progress),
      .perf_beat (perf_r_beat),
      .ar_valid  (ar_valid),
      .ar_ready  (ar_ready),
      .ar        (ar),
      .r_valid   (r_valid),
      .r_ready   (r_ready),
      .r         (r)
  );

  // axi write engine
  mel_wr #(
      .CFG(CFG)
  ) u_wr (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .ctrl           (ctrl),
      .fatal          (fatal),
      .req_valid      (wr_req_valid),
      .req_ready      (wr_req_ready),
      .req            (wr_req),
      .data_valid     (wr_data_valid),
      .data_ready     (wr_data_ready),
      .data           (wr_data),
      .bevt_valid     (bevt_valid),
      .bevt           (bevt),
      .job_busy       (job_wr_busy),
      .job_clear_valid(job_clear_valid),
      .job_clear_job  (job_clear_job),
      .idle           (wr_idle),
      .progress       (wr_progress),
      .perf_beat      (perf_w_beat),
      .aw_valid       (aw_valid),
      .aw_ready       (aw_ready),
      .aw             (aw),
      .w_valid        (w_valid),
      .w_ready        (w_ready),
      .w              (w),
      .b_valid        (b_valid),
      .b_ready        (b_ready),
      .b              (b)
  );

  // state pages
  mel_sbuf #(
      .CFG(CFG)
  ) u_sbuf (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .page_setup_valid(page_setup_valid),
      .page_setup      (page_setup),
      .arr_rd_valid    (sbuf_rd_valid),
      .arr_rd_page     (sbuf_rd_page),
      .arr_rd_word     (sbuf_rd_word),
      .arr_rd_data     (sbuf_rd_data),
      .arr_wr_valid    (sbuf_wr_valid),
      .arr_wr_page     (sbuf_wr_page),
      .arr_wr_word     (sbuf_wr_word),
      .arr_wr_data     (sbuf_wr_data),
      .rd_beat_valid   (rd_beat_valid),
      .rd_beat         (rd_beat),
      .spill_valid     (spill_valid),
      .spill_ready     (sbuf_spill_ready),
      .spill           (spill),
      .wr_req_valid    (wr_req_valid[MEL_WR_SPILL]),
      .wr_req_ready    (wr_req_ready[MEL_WR_SPILL]),
      .wr_req          (wr_req[MEL_WR_SPILL]),
      .wr_data_valid   (wr_data_valid[MEL_WR_SPILL]),
      .wr_data_ready   (wr_data_ready[MEL_WR_SPILL]),
      .wr_data         (wr_data[MEL_WR_SPILL]),
      .spill_done_valid(sbuf_spill_done_valid),
      .spill_done_page (sbuf_spill_done_page)
  );

  // feature maps and operands
  mel_fmap #(
      .CFG(CFG)
  ) u_fmap (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .task_valid   (task_valid),
      .task_ready   (task_ready),
      .task_cmd     (task_cmd),
      .page_abort   (page_abort),
      .opnd_ready   (opnd_ready),
      .rd_req_valid (rd_req_valid[MEL_RDC_TOKEN]),
      .rd_req_ready (rd_req_ready[MEL_RDC_TOKEN]),
      .rd_req       (rd_req[MEL_RDC_TOKEN]),
      .rd_beat_valid(rd_beat_valid),
      .rd_beat      (rd_beat),
      .rd_done_valid(rd_done_valid),
      .rd_done      (rd_done),
      .prof_params  (prof_params),
      .tbl_rd_valid (tbl_rd_valid),
      .tbl_rd_buf   (tbl_rd_buf),
      .tbl_rd_seg   (tbl_rd_seg),
      .tbl_rd_data  (tbl_rd_data),
      .pass_start   (pass_start),
      .pass         (pass),
      .opnd_valid   (opnd_valid),
      .opnd         (opnd)
  );

  // fp32 array
  mel_array #(
      .CFG(CFG)
  ) u_array (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .pass_ready     (array_pass_ready),
      .page_hold      (page_hold),
      .pass_start     (pass_start),
      .pass           (pass),
      .opnd_valid     (opnd_valid),
      .opnd           (opnd),
      .sbuf_rd_valid  (sbuf_rd_valid),
      .sbuf_rd_page   (sbuf_rd_page),
      .sbuf_rd_word   (sbuf_rd_word),
      .sbuf_rd_data   (sbuf_rd_data),
      .sbuf_wr_valid  (sbuf_wr_valid),
      .sbuf_wr_page   (sbuf_wr_page),
      .sbuf_wr_word   (sbuf_wr_word),
      .sbuf_wr_data   (sbuf_wr_data),
      .readout_valid  (readout_valid),
      .readout        (readout),
      .pass_done_valid(pass_done_valid),
      .pass_done_page (pass_done_page),
      .busy           (array_busy)
  );

  // normalizer and outputs
  mel_norm #(
      .CFG(CFG)
  ) u_norm (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .page_setup_valid(page_setup_valid),
      .page_setup      (page_setup),
      .rd_beat_valid   (rd_beat_valid),
      .rd_beat         (rd_beat),
      .prof_params     (prof_params),
      .pass_ready      (norm_pass_ready),
      .pass_start      (pass_start),
      .pass            (pass),
      .opnd_valid      (opnd_valid),
      .opnd            (opnd),
      .readout_valid   (readout_valid),
      .readout         (readout),
      .norm_done_valid (norm_done_valid),
      .norm_done_page  (norm_done_page),
      .nonfinite_valid (nonfinite_valid),
      .nonfinite_job   (nonfinite_job),
      .out_req_valid   (wr_req_valid[MEL_WR_OUT]),
      .out_req_ready   (wr_req_ready[MEL_WR_OUT]),
      .out_req         (wr_req[MEL_WR_OUT]),
      .out_data_valid  (wr_data_valid[MEL_WR_OUT]),
      .out_data_ready  (wr_data_ready[MEL_WR_OUT]),
      .out_data        (wr_data[MEL_WR_OUT]),
      .spill_valid     (spill_valid),
      .spill_ready     (norm_spill_ready),
      .spill           (spill),
      .zs_req_valid    (wr_req_valid[MEL_WR_ZSPILL]),
      .zs_req_ready    (wr_req_ready[MEL_WR_ZSPILL]),
      .zs_req          (wr_req[MEL_WR_ZSPILL]),
      .zs_data_valid   (wr_data_valid[MEL_WR_ZSPILL]),
      .zs_data_ready   (wr_data_ready[MEL_WR_ZSPILL]),
      .zs_data         (wr_data[MEL_WR_ZSPILL]),
      .spill_done_valid(norm_spill_done_valid),
      .spill_done_page (norm_spill_done_page)
  );

  // errors, records and watchdog
  mel_err #(
      .CFG(CFG)
  ) u_err (
      .clk            (clk),
      .rst_n          (rst_n_sync),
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
      .job_code       (job_code),
      .rec_valid      (rec_valid),
      .rec_ready      (rec_ready),
      .rec            (rec),
      .cq_slot        (cq_slot),
      .cq_take_valid  (cq_take_valid),
      .cq_take        (cq_take),
      .wr_req_valid   (wr_req_valid[MEL_WR_REC]),
      .wr_req_ready   (wr_req_ready[MEL_WR_REC]),
      .wr_req         (wr_req[MEL_WR_REC]),
      .wr_data_valid  (wr_data_valid[MEL_WR_REC]),
      .wr_data_ready  (wr_data_ready[MEL_WR_REC]),
      .wr_data        (wr_data[MEL_WR_REC]),
      .rec_done_valid (rec_done_valid),
      .rec_done       (rec_done),
      .rd_idle        (rd_idle),
      .wr_idle        (wr_idle),
      .rd_progress    (rd_progress),
      .wr_progress    (wr_progress),
      .fatal          (fatal)
  );

  // axi manager port
  assign m_axi_arvalid = ar_valid;
  assign ar_ready = m_axi_arready;
  assign m_axi_arid = ar.id;
  assign m_axi_araddr = ar.addr;
  assign m_axi_arlen = ar.len;
  assign m_axi_arsize = AxiSize64;
  assign m_axi_arburst = AxiBurstIncr;
  assign m_axi_arcache = AxiCacheModifiable;
  assign m_axi_arprot = 3'b000;

  assign r_valid = m_axi_rvalid;
  assign m_axi_rready = r_ready;
  assign r = '{id: m_axi_rid, data: m_axi_rdata, resp: m_axi_rresp, last: m_axi_rlast};

  assign m_axi_awvalid = aw_valid;
  assign aw_ready = m_axi_awready;
  assign m_axi_awid = aw.id;
  assign m_axi_awaddr = aw.addr;
  assign m_axi_awlen = aw.len;
  assign m_axi_awsize = AxiSize64;
  assign m_axi_awburst = AxiBurstIncr;
  assign m_axi_awcache = AxiCacheModifiable;
  assign m_axi_awprot = 3'b000;

  assign m_axi_wvalid = w_valid;
  assign w_ready = m_axi_wready;
  assign m_axi_wdata = w.data;
  assign m_axi_wstrb = w.strb;
  assign m_axi_wlast = w.last;

  assign b_valid = m_axi_bvalid;
  assign m_axi_bready = b_ready;
  assign b = '{id: m_axi_bid, resp: m_axi_bresp};

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // assertions sample the synchronized reset
  // no request leaves the manager port during reset
  // the check starts at the second clock of a reset, because a simulation that starts with
  // the reset already low sees no falling edge and clears the flops at the first rising one
  assert property (@(posedge clk) !rst_n_sync ##1 !rst_n_sync |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid)
  else $error("axi request during reset");

  // a burst never crosses 4 KiB
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      m_axi_arvalid |-> ((12'(m_axi_araddr[11:6]) + 12'(m_axi_arlen)) <= 12'd63))
  else $error("read burst crosses 4 KiB");
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      m_axi_awvalid |-> ((12'(m_axi_awaddr[11:6]) + 12'(m_axi_awlen)) <= 12'd63))
  else $error("write burst crosses 4 KiB");

  assert property (@(posedge clk) disable iff (!rst_n_sync)
      (m_axi_arvalid |-> m_axi_araddr[5:0] == 6'd0) and (m_axi_awvalid |-> m_axi_awaddr[5:0] == 6'd0))
  else $error("unaligned burst");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

module mel_sched_pages
  import mel_pkg::*;
#(
    parameter mel_cfg_t CFG = MEL_CFG_DEFAULT,
    parameter type rd_req_t = mel_rd_req_t,
    parameter type rd_done_t = mel_rd_done_t,
    parameter type task_t = mel_task_t,
    parameter type pass_t = mel_pass_t,
    parameter type spill_t = mel_spill_t,
    parameter type page_setup_t = mel_page_setup_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           fatal,
    input  logic                           quiesce,
    output logic                           idle,
    // head tasks from the job table
    input  logic                           disp_valid,
    output logic                           disp_ready,
    input  task_t                          disp_task,
    input  logic                           disp_dim128,
    input  logic                           disp_clear,
    input  logic        [  MEL_ADDR_W-1:0] disp_fill_state_addr,
    input  logic        [  MEL_ADDR_W-1:0] disp_fill_z_addr,
    input  logic        [  MEL_ADDR_W-1:0] disp_spill_state_addr,
    input  logic        [  MEL_ADDR_W-1:0] disp_spill_z_addr,
    input  logic        [  MEL_ADDR_W-1:0] disp_out_addr,
    input  logic        [            31:0] disp_out_stride,
    input  logic        [  MEL_ADDR_W-1:0] disp_scale_addr,
    input  logic        [  MEL_AREA_W-1:0] disp_area,
    input  logic        [  MEL_AREA_W-1:0] disp_areas,
    input  logic        [  MEL_AREA_W-1:0] disp_writes,
    input  logic        [            31:0] disp_stride,
    input  logic        [ MEL_AREA_W+31:0] disp_span,
    input  logic        [CFG.num_jobs-1:0] job_stop,
    input  logic        [CFG.num_jobs-1:0] ahead_wait,
    output logic        [CFG.num_jobs-1:0] job_holds,
    // fills
    output logic                           fill_req_valid,
    input  logic                           fill_req_ready,
    output rd_req_t                        fill_req,
    input  logic                           rd_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // shared bus, only fill completions are counted here
    input  rd_done_t                       rd_done,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [            15:0] page_rd_busy,
    // page setup and head tasks
    output logic                           page_setup_valid,
    output page_setup_t                    page_setup,
    output logic                           task_valid,
    input  logic                           task_ready,
    output task_t                          task_cmd,
    output logic        [            15:0] page_abort,
    input  logic        [            15:0] opnd_ready,
    // passes
    input  logic                           array_pass_ready,
    input  logic                           norm_pass_ready,
    input  logic        [            15:0] page_hold,
    output logic                           pass_start,
    output pass_t                          pass,
    input  logic                           pass_done_valid,
    input  logic        [  MEL_PAGE_W-1:0] pass_done_page,
    input  logic                           norm_done_valid,
    input  logic        [  MEL_PAGE_W-1:0] norm_done_page,
    // spill
    output logic                           spill_valid,
    input  logic                           sbuf_spill_ready,
    input  logic                           norm_spill_ready,
    output spill_t                         spill,
    input  logic                           sbuf_spill_done_valid,
    input  logic        [  MEL_PAGE_W-1:0] sbuf_spill_done_page,
    input  logic                           norm_spill_done_valid,
    input  logic        [  MEL_PAGE_W-1:0] norm_spill_done_page
);

  localparam int unsigned NumPages = CFG.num_pages;
  localparam int unsigned NumJobs = CFG.num_jobs;
  localparam int unsigned CountW = 8;
  localparam int unsigned SettleCycles = 2;
  localparam int unsigned SlotW = NumPages > 1 ? $clog2(NumPages) : 1;
  localparam int unsigned EntryW = NumJobs > 1 ? $clog2(NumJobs) : 1;
  localparam int unsigned SpanW = MEL_AREA_W + 32;
  localparam int unsigned LowW = 32;

  typedef logic [SlotW-1:0] page_idx_t;
  typedef logic [EntryW-1:0] job_idx_t;
  typedef logic [NumPages-1:0] page_vec_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [MEL_AREA_W-1:0] area_t;

  typedef enum logic [2:0] {
    P_FREE,
    P_LOAD,
    P_RUN,
    P_FINISH,
    P_SPILL,
    P_SPWAIT,
    P_DRAIN,
    P_ABORT
  } page_state_e;

  typedef struct packed {
    page_idx_t             page;
    logic                  dim128;
    logic [MEL_JOB_W-1:0]  job;
    logic [MEL_ADDR_W-1:0] state_addr;
    logic [MEL_ADDR_W-1:0] z_addr;
  } fill_entry_t;

  page_state_e                  state_q      [NumPages];
  logic        [ MEL_JOB_W-1:0] job_q        [NumPages];
  logic                         dim128_q     [NumPages];
  logic        [ MEL_TOK_W-1:0] tokens_q     [NumPages];
  logic        [ MEL_TOK_W-1:0] issued_q     [NumPages];
  logic        [ MEL_BUF_W-1:0] buf_q        [NumPages];
  logic        [MEL_ADDR_W-1:0] out_addr_q   [NumPages];
  logic                         out_carry_q  [NumPages];
  logic        [MEL_ADDR_W-1:0] scale_addr_q [NumPages];
  logic                         scale_carry_q[NumPages];
  logic        [          31:0] stride_q     [NumPages];
  logic        [MEL_ADDR_W-1:0] spill_state_q[NumPages];
  logic        [MEL_ADDR_W-1:0] spill_z_q    [NumPages];
  count_t                       arr_out_q    [NumPages];
  count_t                       norm_out_q   [NumPages];
  logic        [           1:0] fills_q      [NumPages];
  logic                         need_fill_q  [NumPages];
  logic                         task_sent_q  [NumPages];
  logic                         sdone_q      [NumPages];
  logic                         ndone_q      [NumPages];
  logic                         abort_sent_q [NumPages];
  logic        [           1:0] settle_q     [NumPages];
  logic                         snap_q       [NumPages];
  area_t                        snap_left_q  [NumPages];
  logic        [ MEL_TOK_W-1:0] snap_at_q    [NumPages];
  area_t                        area_q       [NumPages];
  area_t                        areas_q      [NumPages];
  logic        [          31:0] ring_stride_q[NumPages];
  logic        [     SpanW-1:0] span_q       [NumPages];

  page_vec_t                    stop_vec;
  page_vec_t                    free_vec;

  always_comb begin
    stop_vec  = '0;
    free_vec  = '0;
    job_holds = '0;
    for (int p = 0; p < NumPages; p++) begin
      stop_vec[p] = job_stop[job_idx_t'(job_q[p])];
      free_vec[p] = state_q[p] == P_FREE;
      if (state_q[p] != P_FREE) begin
        job_holds[job_idx_t'(job_q[p])] = 1'b1;
      end
    end
  end

  assign idle = &free_vec;

  // page grant
  page_idx_t free_page;
  logic      disp_fire;

  always_comb begin
    free_page = '0;
    for (int p = NumPages - 1; p >= 0; p--) begin
      if (free_vec[p]) begin
        free_page = page_idx_t'(p);
      end
    end
  end

  logic fill_push_ready;
  logic task_push_ready;

  assign disp_ready = |free_vec && !fatal && !quiesce && fill_push_ready && task_push_ready;
  assign disp_fire = disp_valid && disp_ready;

  assign page_setup_valid = disp_fire;
  assign page_setup.page = MEL_PAGE_W'(free_page);
  assign page_setup.dim128 = disp_dim128;
  assign page_setup.clear = disp_clear;

  // fill requests, state first and then z
  fill_entry_t fill_push;
  fill_entry_t fill_head;
  logic        fill_head_valid;
  logic        fill_z_q;
  logic        fill_fire;

  assign fill_push.page = free_page;
  assign fill_push.dim128 = disp_dim128;
  assign fill_push.job = disp_task.job;
  assign fill_push.state_addr = disp_fill_state_addr;
  assign fill_push.z_addr = disp_fill_z_addr;

  mel_fifo #(
      .T    (fill_entry_t),
      .DEPTH(NumPages)
  ) u_fill (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(disp_fire && !disp_clear),
      .push_ready(fill_push_ready),
      .push_data (fill_push),
      .pop_valid (fill_head_valid),
      .pop_ready (fill_fire && fill_z_q),
      .pop_data  (fill_head),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign fill_req_valid = fill_head_valid;
  assign fill_fire = fill_req_valid && fill_req_ready;

  always_comb begin
    fill_req.dst_idx = MEL_DSTIDX_W'(fill_head.page);
    fill_req.dst_off = '0;
    fill_req.job     = fill_head.job;
    if (fill_z_q) begin
      fill_req.addr  = fill_head.z_addr;
      fill_req.beats = fill_head.dim128 ? MEL_BEATS_W'(8) : MEL_BEATS_W'(4);
      fill_req.dst   = MEL_RD_ZNORM;
    end else begin
      fill_req.addr  = fill_head.state_addr;
      fill_req.beats = fill_head.dim128 ? MEL_BEATS_W'(1024) : MEL_BEATS_W'(256);
      fill_req.dst   = MEL_RD_STATE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_z_q <= 1'b0;
    end else if (fill_fire) begin
      fill_z_q <= !fill_z_q;
    end
  end

  // head tasks to the feature map
  task_t task_push;

  always_comb begin
    task_push      = disp_task;
    task_push.page = MEL_PAGE_W'(free_page);
  end

  mel_fifo #(
      .T    (task_t),
      .DEPTH(NumPages)
  ) u_task (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(disp_fire),
      .push_ready(task_push_ready),
      .push_data (task_push),
      .pop_valid (task_valid),
      .pop_ready (task_ready),
      .pop_data  (task_cmd),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // pass arbiter
  page_vec_t snap_due;
  page_vec_t pass_cand;
  logic      pass_any;
  page_idx_t pass_page;
  page_idx_t pass_ptr_q;

  // A page waits a cycle after its output or scale address carries out of the low half, while
  // the high half takes the carry, so that the 64-bit step is never one add.
  always_comb begin
    pass_cand = '0;
    for (int p = 0; p < NumPages; p++) begin
      snap_due[p] = snap_left_q[p] != '0 && issued_q[p] == snap_at_q[p];
      pass_cand[p] = state_q[p] == P_RUN && !stop_vec[p] && opnd_ready[p] && !page_hold[p] &&
          issued_q[p] != tokens_q[p] && !snap_due[p] && !out_carry_q[p] && !scale_carry_q[p];
    end
  end

  mel_sched_rr #(
      .N(NumPages),
      .W(SlotW)
  ) u_pass_rr (
      .request(pass_cand),
      .pointer(pass_ptr_q),
      .any    (pass_any),
      .grant  (pass_page)
  );

  assign pass_start      = pass_any && array_pass_ready && norm_pass_ready && !fatal;
  assign pass.page       = MEL_PAGE_W'(pass_page);
  assign pass.dim128     = dim128_q[pass_page];
  assign pass.job        = job_q[pass_page];
  assign pass.buf_idx    = buf_q[pass_page];
  assign pass.out_addr   = out_addr_q[pass_page];
  assign pass.scale_addr = scale_addr_q[pass_page];
  assign pass.last       = issued_q[pass_page] + 1'b1 == tokens_q[pass_page];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_ptr_q <= '0;
    end else if (pass_start) begin
      pass_ptr_q <= pass_page + 1'b1;
    end
  end

  // spill, held while the entry waits for its write-ahead
  page_vec_t spill_cand;
  page_idx_t spill_page;
  logic      spill_fire;

  always_comb begin
    spill_page = '0;
    for (int p = NumPages - 1; p >= 0; p--) begin
      spill_cand[p] = state_q[p] == P_SPILL && !ahead_wait[job_idx_t'(job_q[p])];
      if (spill_cand[p]) begin
        spill_page = page_idx_t'(p);
      end
    end
  end

  // the stop of a job gates the strobe only, so that no input reaches the spill addresses
  assign spill_valid = |spill_cand && !stop_vec[spill_page] && sbuf_spill_ready &&
      norm_spill_ready && !fatal;
  assign spill.page = MEL_PAGE_W'(spill_page);
  assign spill.dim128 = dim128_q[spill_page];
  assign spill.job = job_q[spill_page];
  assign spill.state_addr = spill_state_q[spill_page];
  assign spill.z_addr = spill_z_q[spill_page];
  assign spill.snapshot = snap_q[spill_page];
  assign spill_fire = spill_valid;

  // Each snapshot moves the page's spill addresses on to the next area of the ring, going back
  // by R-1 strides at the wrap. The page's addresses, stride and span are registered on the
  // spill, and the sums run in halves over the two cycles after it, long before the page can
  // spill again. The upper addend of the wrap is registered with the lower sums, so that the
  // upper sums start from registers.
  logic                       step_q;
  page_idx_t                  step_page_q;
  logic                       step_wrap_q;
  logic                       step_high_q;
  page_idx_t                  step_high_page_q;
  logic                       step_state_carry_q;
  logic                       step_z_carry_q;
  logic      [      LowW-1:0] step_low;
  logic                       step_carry_in;
  logic      [        LowW:0] step_state_low;
  logic      [        LowW:0] step_z_low;
  logic      [      LowW-1:0] step_state_high;
  logic      [      LowW-1:0] step_z_high;
  logic      [MEL_ADDR_W-1:0] step_state_base_q;
  logic      [MEL_ADDR_W-1:0] step_z_base_q;
  logic      [      LowW-1:0] step_stride_q;
  logic      [     SpanW-1:0] step_span_q;
  logic      [      LowW-1:0] step_state_upper_q;
  logic      [      LowW-1:0] step_z_upper_q;
  logic      [      LowW-1:0] step_high_add_q;

  assign step_low = step_wrap_q ? ~step_span_q[LowW-1:0] : step_stride_q;
  assign step_carry_in = step_wrap_q;
  assign step_state_low = {1'b0, step_state_base_q[LowW-1:0]} + {1'b0, step_low} +
      (LowW + 1)'(step_carry_in);
  assign step_z_low = {1'b0, step_z_base_q[LowW-1:0]} + {1'b0, step_low} +
      (LowW + 1)'(step_carry_in);
  assign step_state_high = step_state_upper_q + step_high_add_q + LowW'(step_state_carry_q);
  assign step_z_high = step_z_upper_q + step_high_add_q + LowW'(step_z_carry_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q      <= 1'b0;
      step_high_q <= 1'b0;
    end else begin
      step_q      <= spill_fire && snap_q[spill_page];
      step_high_q <= step_q;
    end
  end

  always_ff @(posedge clk) begin
    if (spill_fire) begin
      step_page_q       <= spill_page;
      step_wrap_q       <= area_q[spill_page] == areas_q[spill_page] - 1'b1;
      step_state_base_q <= spill_state_q[spill_page];
      step_z_base_q     <= spill_z_q[spill_page];
      step_stride_q     <= ring_stride_q[spill_page];
      step_span_q       <= span_q[spill_page];
    end
    if (step_q) begin
      step_high_page_q   <= step_page_q;
      step_state_carry_q <= step_state_low[LowW];
      step_z_carry_q     <= step_z_low[LowW];
      step_state_upper_q <= step_state_base_q[MEL_ADDR_W-1:LowW];
      step_z_upper_q     <= step_z_base_q[MEL_ADDR_W-1:LowW];
      step_high_add_q    <= step_wrap_q ? ~LowW'(step_span_q[SpanW-1:LowW]) : '0;
    end
  end

  // an abort waits for the passes in flight, because the feature map drops its operand
  // slot counts on abort and a stream still running would take one back from zero
  always_comb begin
    page_abort = '0;
    for (int p = 0; p < NumPages; p++) begin
      page_abort[p] = state_q[p] == P_ABORT && task_sent_q[p] && !abort_sent_q[p] &&
          arr_out_q[p] == '0;
    end
  end

  // page state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPages; p++) begin
        state_q[p]       <= P_FREE;
        job_q[p]         <= '0;
        issued_q[p]      <= '0;
        tokens_q[p]      <= '0;
        arr_out_q[p]     <= '0;
        norm_out_q[p]    <= '0;
        fills_q[p]       <= '0;
        need_fill_q[p]   <= 1'b0;
        task_sent_q[p]   <= 1'b0;
        sdone_q[p]       <= 1'b0;
        ndone_q[p]       <= 1'b0;
        abort_sent_q[p]  <= 1'b0;
        settle_q[p]      <= '0;
        out_addr_q[p]    <= '0;
        out_carry_q[p]   <= 1'b0;
        scale_addr_q[p]  <= '0;
        scale_carry_q[p] <= 1'b0;
        snap_q[p]        <= 1'b0;
        snap_left_q[p]   <= '0;
        snap_at_q[p]     <= '0;
        area_q[p]        <= '0;
        areas_q[p]       <= '0;
      end
    end else begin
      for (int p = 0; p < NumPages; p++) begin
        logic started;
        logic arr_done;
        logic norm_done;
        logic fill_done;
        started = pass_start && pass_page == page_idx_t'(p);
        arr_done = pass_done_valid && pass_done_page == MEL_PAGE_W'(p);
        norm_done = norm_done_valid && norm_done_page == MEL_PAGE_W'(p);
        fill_done = rd_done_valid && rd_done.dst inside {MEL_RD_STATE, MEL_RD_ZNORM} &&
            rd_done.dst_idx == MEL_DSTIDX_W'(p);

        if (started && !arr_done) begin
          arr_out_q[p] <= arr_out_q[p] + 1'b1;
        end else if (arr_done && !started) begin
          arr_out_q[p] <= arr_out_q[p] - 1'b1;
        end
        if (started && !norm_done) begin
          norm_out_q[p] <= norm_out_q[p] + 1'b1;
        end else if (norm_done && !started) begin
          norm_out_q[p] <= norm_out_q[p] - 1'b1;
        end
        if (started) begin
          issued_q[p] <= issued_q[p] + 1'b1;
        end
        if (started) begin
          {out_carry_q[p], out_addr_q[p][31:0]} <= 33'(out_addr_q[p][31:0]) + 33'(stride_q[p]);
        end else if (out_carry_q[p]) begin
          out_carry_q[p] <= 1'b0;
          out_addr_q[p][MEL_ADDR_W-1:32] <= out_addr_q[p][MEL_ADDR_W-1:32] + 1'b1;
        end
        if (started) begin
          {scale_carry_q[p], scale_addr_q[p][31:0]} <= 33'(scale_addr_q[p][31:0]) + 33'd4;
        end else if (scale_carry_q[p]) begin
          scale_carry_q[p] <= 1'b0;
          scale_addr_q[p][MEL_ADDR_W-1:32] <= scale_addr_q[p][MEL_ADDR_W-1:32] + 1'b1;
        end
        if (fill_done) begin
          fills_q[p] <= fills_q[p] + 1'b1;
        end
        if (task_valid && task_ready && task_cmd.page == MEL_PAGE_W'(p)) begin
          task_sent_q[p] <= 1'b1;
        end
        if (spill_fire && spill_page == page_idx_t'(p) && snap_q[p]) begin
          area_q[p] <= area_q[p] == areas_q[p] - 1'b1 ? '0 : area_q[p] + 1'b1;
        end
        if (sbuf_spill_done_valid && sbuf_spill_done_page == MEL_PAGE_W'(p)) begin
          sdone_q[p] <= 1'b1;
        end
        if (norm_spill_done_valid && norm_spill_done_page == MEL_PAGE_W'(p)) begin
          ndone_q[p] <= 1'b1;
        end

        unique case (state_q[p])
          P_FREE: begin
            if (page_setup_valid && free_page == page_idx_t'(p)) begin
              state_q[p]       <= P_LOAD;
              job_q[p]         <= disp_task.job;
              tokens_q[p]      <= disp_task.tokens;
              issued_q[p]      <= '0;
              out_addr_q[p]    <= disp_out_addr;
              out_carry_q[p]   <= 1'b0;
              scale_addr_q[p]  <= disp_scale_addr;
              scale_carry_q[p] <= 1'b0;
              fills_q[p]       <= '0;
              need_fill_q[p]   <= !disp_clear;
              task_sent_q[p]   <= 1'b0;
              sdone_q[p]       <= 1'b0;
              ndone_q[p]       <= 1'b0;
              abort_sent_q[p]  <= 1'b0;
              settle_q[p]      <= '0;
              snap_q[p]        <= 1'b0;
              snap_left_q[p]   <= disp_writes - 1'b1;
              snap_at_q[p]     <= disp_task.tokens - MEL_TOK_W'(disp_writes) + 1'b1;
              area_q[p]        <= disp_area;
              areas_q[p]       <= disp_areas;
            end
          end

          P_LOAD: begin
            if (stop_vec[p]) begin
              state_q[p] <= P_ABORT;
            end else if (!need_fill_q[p] || fills_q[p] == 2'd2) begin
              state_q[p] <= P_RUN;
            end
          end

          P_RUN: begin
            if (stop_vec[p]) begin
              state_q[p] <= P_ABORT;
            end else if (issued_q[p] == tokens_q[p]) begin
              state_q[p] <= P_FINISH;
            end else if (snap_due[p]) begin
              snap_q[p]  <= 1'b1;
              state_q[p] <= P_FINISH;
            end
          end

          P_FINISH: begin
            if (stop_vec[p]) begin
              state_q[p] <= P_ABORT;
            end else if (arr_out_q[p] == '0 && norm_out_q[p] == '0) begin
              state_q[p] <= P_SPILL;
            end
          end

          P_SPILL: begin
            if (stop_vec[p]) begin
              state_q[p] <= P_ABORT;
            end else if (spill_fire && spill_page == page_idx_t'(p)) begin
              state_q[p] <= P_SPWAIT;
            end
          end

          // after a snapshot the page goes back to its passes, and a stop waits for the read-out
          P_SPWAIT: begin
            if (sdone_q[p] && ndone_q[p]) begin
              if (!snap_q[p]) begin
                state_q[p] <= P_DRAIN;
              end else begin
                snap_q[p]      <= 1'b0;
                snap_left_q[p] <= snap_left_q[p] - 1'b1;
                snap_at_q[p]   <= snap_at_q[p] + 1'b1;
                sdone_q[p]     <= 1'b0;
                ndone_q[p]     <= 1'b0;
                state_q[p]     <= stop_vec[p] ? P_ABORT : P_RUN;
              end
            end
          end

          P_DRAIN: begin
            if (!page_rd_busy[p]) begin
              state_q[p] <= P_FREE;
            end
          end

          // the read engine may show a just-accepted token read a cycle late,
          // so the busy flag is trusted only a few cycles after the abort
          P_ABORT: begin
            if (page_abort[p]) begin
              abort_sent_q[p] <= 1'b1;
            end
            if (abort_sent_q[p] && settle_q[p] != 2'(SettleCycles)) begin
              settle_q[p] <= settle_q[p] + 1'b1;
            end
            if (abort_sent_q[p] && settle_q[p] == 2'(SettleCycles) &&
                fills_q[p] == (need_fill_q[p] ? 2'd2 : 2'd0) && arr_out_q[p] == '0 &&
                norm_out_q[p] == '0 && !page_rd_busy[p]) begin
              state_q[p] <= P_FREE;
            end
          end

          default: state_q[p] <= P_FREE;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NumPages; p++) begin
      if (page_setup_valid && free_page == page_idx_t'(p)) begin
        dim128_q[p]      <= disp_dim128;
        buf_q[p]         <= disp_task.buf_idx;
        stride_q[p]      <= disp_out_stride;
        spill_state_q[p] <= disp_spill_state_addr;
        spill_z_q[p]     <= disp_spill_z_addr;
        ring_stride_q[p] <= disp_stride;
        span_q[p]        <= disp_span;
      end
      if (step_q && step_page_q == page_idx_t'(p)) begin
        spill_state_q[p][LowW-1:0] <= step_state_low[LowW-1:0];
        spill_z_q[p][LowW-1:0]     <= step_z_low[LowW-1:0];
      end
      if (step_high_q && step_high_page_q == page_idx_t'(p)) begin
        spill_state_q[p][MEL_ADDR_W-1:LowW] <= step_state_high;
        spill_z_q[p][MEL_ADDR_W-1:LowW]     <= step_z_high;
      end
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic

  a_fill_held :
  assert property (@(posedge clk) disable iff (!rst_n) fill_req_valid && !fill_req_ready |=>
                   fill_req_valid && $stable(
      fill_req
  ))
  else $error("mel_sched: fill request dropped or changed while stalled");

  a_task_held :
  assert property (@(posedge clk) disable iff (!rst_n) task_valid && !task_ready |=>
                   task_valid && $stable(
      task_cmd
  ))
  else $error("mel_sched: task dropped or changed while stalled");

  for (genvar p = 0; p < NumPages; p++) begin : g_page
    a_pass_done_known :
    assert property (@(posedge clk) disable iff (!rst_n) pass_done_valid &&
                     pass_done_page == MEL_PAGE_W'(p) |-> arr_out_q[p] != '0)
    else $error("mel_sched: pass done on page %0d with no pass in flight", p);

    a_norm_done_known :
    assert property (@(posedge clk) disable iff (!rst_n) norm_done_valid &&
                     norm_done_page == MEL_PAGE_W'(p) |-> norm_out_q[p] != '0)
    else $error("mel_sched: norm done on page %0d with no pass in flight", p);

    a_out_addr_settled :
    assert property (@(posedge clk) disable iff (!rst_n) pass_start &&
                     pass_page == page_idx_t'(p) |-> !out_carry_q[p])
    else $error("mel_sched: pass on page %0d before its output address took the carry", p);

    a_scale_addr_settled :
    assert property (@(posedge clk) disable iff (!rst_n) pass_start &&
                     pass_page == page_idx_t'(p) |-> !scale_carry_q[p])
    else $error("mel_sched: pass on page %0d before its scale address took the carry", p);

    a_step_settled :
    assert property (@(posedge clk) disable iff (!rst_n) spill_fire &&
                     spill_page == page_idx_t'(p) |->
                     !(step_q && step_page_q == page_idx_t'(p)) &&
                     !(step_high_q && step_high_page_q == page_idx_t'(p)))
    else $error("mel_sched: spill of page %0d before its address took the last step", p);

    a_spill_not_waiting :
    assert property (@(posedge clk) disable iff (!rst_n) spill_fire &&
                     spill_page == page_idx_t'(p) |-> !ahead_wait[job_idx_t'(job_q[p])])
    else $error("mel_sched: spill of page %0d while its entry waits for the write-ahead", p);

    a_snapshot_count :
    assert property (@(posedge clk) disable iff (!rst_n) state_q[p] != P_FREE |->
                     32'(snap_at_q[p]) + 32'(snap_left_q[p]) == 32'(tokens_q[p]))
    else $error("mel_sched: snapshots of page %0d do not end at its last token", p);

    a_free_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) state_q[p] != P_FREE ##1
                     state_q[p] == P_FREE |-> $past(
        !page_rd_busy[p]
    ) && arr_out_q[p] == '0 && norm_out_q[p] == '0)
    else $error("mel_sched: page %0d freed with work outstanding", p);
  end

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

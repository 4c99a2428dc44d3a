module mel_ctx
  import mel_pkg::*;
#(
    parameter mel_cfg_t CFG = MEL_CFG_DEFAULT,
    parameter type lookup_t = mel_ctx_lookup_t,
    parameter type lookup_rsp_t = mel_ctx_lookup_rsp_t,
    parameter type ctxu_t = mel_ctxu_t,
    parameter type ctxu_rsp_t = mel_ctxu_rsp_t,
    parameter type rd_req_t = mel_rd_req_t,
    parameter type rd_beat_t = mel_rd_beat_t,
    parameter type rd_done_t = mel_rd_done_t,
    parameter type wr_req_t = mel_wr_req_t,
    parameter type wr_data_t = mel_wr_data_t,
    parameter type wr_bevt_t = mel_wr_bevt_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  mel_ctrl_t                         ctrl,
    // lookup and pin
    input  logic                              lookup_valid,
    output logic                              lookup_ready,
    input  lookup_t                           lookup,
    output logic                              lookup_rsp_valid,
    output lookup_rsp_t                       lookup_rsp,
    // cached fields of one entry
    input  logic            [MEL_CSLOT_W-1:0] read_cslot,
    output mel_ctx_fields_t                   read_fields,
    output logic                              read_valid,
    // entry updates, written through
    input  logic                              ctxu_valid,
    output logic                              ctxu_ready,
    input  ctxu_t                             ctxu,
    output logic                              ctxu_rsp_valid,
    output ctxu_rsp_t                         ctxu_rsp,
    input  logic                              unpin_valid,
    input  logic            [MEL_CSLOT_W-1:0] unpin_cslot,
    // table reads
    output logic                              rd_req_valid,
    input  logic                              rd_req_ready,
    output rd_req_t                           rd_req,
    input  logic                              rd_beat_valid,
    input  rd_beat_t                          rd_beat,
    input  logic                              rd_done_valid,
    input  rd_done_t                          rd_done,
    // table writes
    output logic                              wr_req_valid,
    input  logic                              wr_req_ready,
    output wr_req_t                           wr_req,
    output logic                              wr_data_valid,
    input  logic                              wr_data_ready,
    output wr_data_t                          wr_data,
    input  logic                              bevt_valid,
    input  wr_bevt_t                          bevt,
    output logic                              idle
);

  localparam int unsigned Entries = MEL_CACHE_ENTRIES;
  localparam int unsigned Jobs = CFG.num_jobs;
  localparam int unsigned JobIndexW = (Jobs > 1) ? $clog2(Jobs) : 1;
  localparam int unsigned DataSlots = 2;
  localparam int unsigned TokenClip = 2 ** MEL_AREA_W - 1;

  typedef logic [MEL_CSLOT_W-1:0] cslot_t;
  typedef logic [MEL_CTX_W-1:0] ctx_t;
  typedef logic [MEL_JOB_W-1:0] job_t;
  typedef logic [JobIndexW-1:0] job_index_t;
  typedef logic [Entries-1:0] line_vec_t;
  typedef logic [Jobs-1:0] job_vec_t;
  typedef logic [MEL_AREA_W-1:0] area_t;
  typedef logic [MEL_AREA_W:0] area_sum_t;

  // A failed table write leaves the stored fields as they were, so the line's fault bit alone
  // shows the context as faulted and the entry keeps its old fault code.
  function automatic mel_ctx_fields_t shown(input mel_ctx_fields_t fields, input logic fault);
    mel_ctx_fields_t result;
    result = fields;
    if (fault) begin
      result.state = MEL_CTX_FAULTED;
    end
    return result;
  endfunction

  // entry changes that are written to the table
  function automatic logic writes_entry(input mel_ctxu_op_e op);
    return op inside {MEL_CTXU_COMMIT, MEL_CTXU_FAULT, MEL_CTXU_WRITE, MEL_CTXU_AHEAD,
                      MEL_CTXU_ROLLBACK};
  endfunction

  // one step around a ring of the given size, for a value below the size and a step of at most
  // the size
  function automatic area_t advance(input area_t value, input area_t step, input area_t areas);
    area_sum_t sum;
    sum = {1'b0, value} + {1'b0, step};
    return (sum >= {1'b0, areas}) ? area_t'(sum - {1'b0, areas}) : area_t'(sum);
  endfunction

  function automatic area_t clip_tokens(input logic [MEL_TOK_W-1:0] tokens);
    return (tokens > MEL_TOK_W'(TokenClip)) ? area_t'(TokenClip) : area_t'(tokens);
  endfunction

  function automatic logic [MEL_JOB_W:0] pick_job(input job_vec_t candidates, input job_t start);
    logic [MEL_JOB_W:0] result;
    job_index_t index;
    result = '0;
    for (int step = Jobs - 1; step >= 0; step--) begin
      automatic int position = int'(start) + step;
      if (position >= int'(Jobs)) begin
        position = position - int'(Jobs);
      end
      index = job_index_t'(position);
      if (candidates[index]) begin
        result = {1'b1, job_t'(index)};
      end
    end
    return result;
  endfunction

  // inbound events
  logic done_valid;
  cslot_t done_line;
  logic beat_valid;
  cslot_t beat_line;
  logic bevt_table;
  job_index_t bevt_job;

  assign done_valid = rd_done_valid && (rd_done.dst == MEL_RD_CTXE);
  assign done_line  = cslot_t'(rd_done.dst_idx);
  assign beat_valid = rd_beat_valid && (rd_beat.dst == MEL_RD_CTXE) && !rd_beat.err;
  assign beat_line  = cslot_t'(rd_beat.dst_idx);
  assign bevt_table = bevt_valid && (bevt.src == MEL_WR_TABLE) && bevt.last;
  assign bevt_job   = job_index_t'(bevt.job);

  // table writes and update answers, one per job
  job_vec_t write_valid;
  job_vec_t write_clears;
  cslot_t write_line[Jobs];
  ctx_t write_ctx[Jobs];
  logic [MEL_ADDR_W-1:0] write_addr[Jobs];

  // New entries stay in flops, not a RAM, because the table write data, the store copy and the
  // read port each take one in the same cycle.
  mel_ctx_fields_t [Jobs-1:0] write_fields;
  job_vec_t commit_pending;
  job_vec_t commit_ok;
  job_vec_t answer_pending;
  job_vec_t answer_err;
  job_t answer_ptr;

  // line state, lookups and fills
  logic ctxu_fire;
  logic ctxu_writes;
  logic ctxu_line_invalid;
  ctx_t ctxu_tag;
  logic write_push;
  logic result_valid;
  cslot_t result_line;
  logic result_clears;
  logic release_valid;
  cslot_t release_line;
  logic refill_answer_valid;
  job_t refill_answer_job;
  logic all_answer_valid;
  job_t all_answer_job;
  logic all_answer_err;
  logic fill_fault_valid;
  ctx_t fill_fault_ctx;
  logic update_fault_valid;
  ctx_t update_fault_ctx;
  ctx_t fault_read_ctx;
  logic fault_read_fault;
  line_vec_t line_valid;
  line_vec_t line_fault;
  logic lines_idle;

  assign ctxu_fire   = ctxu_valid && ctxu_ready;
  assign ctxu_writes = writes_entry(ctxu.op);

  mel_ctx_lines #(
      .CFG         (CFG),
      .lookup_t    (lookup_t),
      .lookup_rsp_t(lookup_rsp_t),
      .ctxu_t      (ctxu_t),
      .rd_req_t    (rd_req_t)
  ) u_lines (
      .clk                (clk),
      .rst_n              (rst_n),
      .table_base         (ctrl.ctx_table_base),
      .lookup_valid       (lookup_valid),
      .lookup_ready       (lookup_ready),
      .lookup             (lookup),
      .lookup_rsp_valid   (lookup_rsp_valid),
      .lookup_rsp         (lookup_rsp),
      .unpin_valid        (unpin_valid),
      .unpin_cslot        (unpin_cslot),
      .ctxu_valid         (ctxu_valid),
      .ctxu_ready         (ctxu_ready),
      .ctxu               (ctxu),
      .ctxu_line_invalid  (ctxu_line_invalid),
      .ctxu_tag           (ctxu_tag),
      .write_push         (write_push),
      .rd_req_valid       (rd_req_valid),
      .rd_req_ready       (rd_req_ready),
      .rd_req             (rd_req),
      .done_valid         (done_valid),
      .done_line          (done_line),
      .done_err           (rd_done.err),
      .beat_valid         (beat_valid),
      .beat_line          (beat_line),
      .result_valid       (result_valid),
      .result_line        (result_line),
      .result_err         (bevt.err),
      .result_clears      (result_clears),
      .release_valid      (release_valid),
      .release_line       (release_line),
      .refill_answer_valid(refill_answer_valid),
      .refill_answer_job  (refill_answer_job),
      .all_answer_valid   (all_answer_valid),
      .all_answer_job     (all_answer_job),
      .all_answer_err     (all_answer_err),
      .fill_fault_valid   (fill_fault_valid),
      .fill_fault_ctx     (fill_fault_ctx),
      .update_fault_valid (update_fault_valid),
      .update_fault_ctx   (update_fault_ctx),
      .fault_read_ctx     (fault_read_ctx),
      .fault_read_fault   (fault_read_fault),
      .line_valid         (line_valid),
      .line_fault         (line_fault),
      .idle               (lines_idle)
  );

  // cached fields, port 0 for the read port and port 1 for updates
  localparam int unsigned ReadPorts = 2;

  logic store_write;
  cslot_t store_write_line;
  mel_ctx_fields_t store_write_fields;
  cslot_t store_read_line[ReadPorts];
  mel_ctx_fields_t store_read_fields[ReadPorts];

  assign store_read_line[0] = read_cslot;
  assign store_read_line[1] = ctxu.cslot;

  mel_ctx_store #(
      .fields_t (mel_ctx_fields_t),
      .ReadPorts(ReadPorts)
  ) u_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_valid (store_write),
      .write_line  (store_write_line),
      .write_fields(store_write_fields),
      .read_line   (store_read_line),
      .read_fields (store_read_fields)
  );

  // update stage, one cycle behind acceptance while the old fields are read
  logic update_valid;
  job_index_t update_job;
  cslot_t update_line;
  ctxu_t update_request;
  ctx_t update_ctx;
  mel_ctx_fields_t update_old_fields;
  mel_ctx_fields_t update_base;
  area_t update_areas;
  area_t update_writes;
  area_t update_tokens;
  area_t update_tokens_less;
  area_t update_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid <= 1'b0;
    end else begin
      update_valid <= write_push;
    end
  end

  always_ff @(posedge clk) begin
    if (write_push) begin
      update_request <= ctxu;
      update_ctx     <= ctxu_tag;
    end
  end

  assign update_job = job_index_t'(update_request.job);
  assign update_line = update_request.cslot;
  assign update_old_fields = shown(store_read_fields[1], line_fault[update_line]);

  always_comb begin
    update_base = update_old_fields;
    case (update_request.op)
      MEL_CTXU_COMMIT, MEL_CTXU_ROLLBACK: begin
        update_base.host_tag = update_request.host_tag;
      end
      MEL_CTXU_FAULT: begin
        update_base.state = MEL_CTX_FAULTED;
        update_base.fault_code = update_request.fault_code;
      end
      MEL_CTXU_WRITE: begin
        update_base = update_request.fields;
      end
      default: begin
      end
    endcase
  end

  // Token counts are cut to 15 before any sum, which changes no result because a run is at
  // most 8 and a job writes at most 9 areas.
  assign update_areas = mel_area_count(update_old_fields.ring);
  assign update_writes = mel_area_writes(update_old_fields.ring, update_request.tokens);
  assign update_tokens = clip_tokens(update_request.tokens);
  assign update_tokens_less = clip_tokens(update_request.tokens - 1'b1);
  assign update_step = (update_request.op == MEL_CTXU_ROLLBACK) ?
      update_areas - update_request.positions : update_writes;

  // apply stage, the ring arithmetic on the registered line and its constants
  logic apply_valid;
  mel_ctxu_op_e apply_op;
  job_index_t apply_job;
  ctx_t apply_ctx;
  logic [MEL_MAX_HEADS-1:0] apply_mask;
  mel_ctx_fields_t apply_base;
  area_t apply_areas;
  area_t apply_step;
  area_t apply_run_cap;
  area_t apply_ahead_cap;
  area_t apply_tokens;
  area_t apply_tokens_less;
  mel_ctx_fields_t apply_new_fields;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_valid <= 1'b0;
    end else begin
      apply_valid <= update_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (update_valid) begin
      apply_op          <= update_request.op;
      apply_job         <= update_job;
      apply_ctx         <= update_ctx;
      apply_mask        <= update_request.head_mask;
      apply_base        <= update_base;
      apply_areas       <= update_areas;
      apply_step        <= update_step;
      apply_run_cap     <= update_areas - area_t'(2);
      apply_ahead_cap   <= update_areas - 1'b1 - update_writes;
      apply_tokens      <= update_tokens;
      apply_tokens_less <= update_tokens_less;
    end
  end

  always_comb begin
    apply_new_fields = apply_base;
    for (int head = 0; head < MEL_MAX_HEADS; head++) begin
      automatic area_t cur = apply_base.cur[head];
      automatic area_t run = apply_base.run[head];
      automatic logic fresh = apply_base.fresh[head];
      automatic area_t added = fresh ? apply_tokens_less : apply_tokens;
      automatic area_sum_t grown = (fresh ? '0 : {1'b0, run}) + {1'b0, added};

      if (apply_mask[head]) begin
        case (apply_op)
          MEL_CTXU_COMMIT: begin
            apply_new_fields.cur[head] = advance(cur, apply_step, apply_areas);
            apply_new_fields.run[head] =
                (grown > {1'b0, apply_run_cap}) ? apply_run_cap : area_t'(grown);
            apply_new_fields.fresh[head] = 1'b0;
          end
          MEL_CTXU_AHEAD: begin
            if (!fresh && run > apply_ahead_cap) begin
              apply_new_fields.run[head] = apply_ahead_cap;
            end
          end
          MEL_CTXU_ROLLBACK: begin
            apply_new_fields.cur[head] = advance(cur, apply_step, apply_areas);
            apply_new_fields.run[head] = advance(run, apply_step, apply_areas);
          end
          default: begin
          end
        endcase
      end
    end
    if (apply_op == MEL_CTXU_COMMIT) begin
      apply_new_fields.commit_count = apply_base.commit_count + 32'd1;
    end
  end

  // The entry address is summed here from registers, a cycle before the issue queue can
  // deliver the job, so that the queue output only selects it.
  always_ff @(posedge clk) begin
    if (apply_valid) begin
      write_fields[apply_job] <= apply_new_fields;
      write_addr[apply_job]   <= ctrl.ctx_table_base + MEL_ADDR_W'({apply_ctx, 6'b0});
    end
  end

  // table write requests, issued from a register
  logic issue_push_ready;
  logic issue_valid;
  job_index_t issue_job;
  logic issue_take;
  logic [$clog2(Jobs+1)-1:0] unused_issue_count;
  logic [$clog2(DataSlots+1)-1:0] data_credit;
  logic wr_req_fire;
  logic wr_data_fire;
  logic data_push_ready;
  job_index_t data_job;
  logic [$clog2(DataSlots+1)-1:0] unused_data_count;

  mel_fifo #(
      .T    (job_index_t),
      .DEPTH(Jobs)
  ) u_issue_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(apply_valid),
      .push_ready(issue_push_ready),
      .push_data (apply_job),
      .pop_valid (issue_valid),
      .pop_ready (issue_take),
      .pop_data  (issue_job),
      .count     (unused_issue_count)
  );

  // a request takes its data slot when it enters the register, so the data always has room
  assign issue_take   = issue_valid && (data_credit != '0) && (!wr_req_valid || wr_req_ready);
  assign wr_req_fire  = wr_req_valid && wr_req_ready;
  assign wr_data_fire = wr_data_valid && wr_data_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_req_valid <= 1'b0;
      wr_req       <= '0;
      data_credit  <= ($clog2(DataSlots + 1))'(DataSlots);
    end else begin
      if (issue_take) begin
        wr_req_valid <= 1'b1;
        wr_req       <= '0;
        wr_req.addr  <= write_addr[issue_job];
        wr_req.beats <= MEL_BEATS_W'(1);
        wr_req.job   <= job_t'(issue_job);
      end else if (wr_req_ready) begin
        wr_req_valid <= 1'b0;
      end
      if (issue_take && !wr_data_fire) begin
        data_credit <= data_credit - 1'b1;
      end else if (wr_data_fire && !issue_take) begin
        data_credit <= data_credit + 1'b1;
      end
    end
  end

  mel_fifo #(
      .T    (job_index_t),
      .DEPTH(DataSlots)
  ) u_data_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wr_req_fire),
      .push_ready(data_push_ready),
      .push_data (job_index_t'(wr_req.job)),
      .pop_valid (wr_data_valid),
      .pop_ready (wr_data_ready),
      .pop_data  (data_job),
      .count     (unused_data_count)
  );

  always_comb begin
    wr_data      = '0;
    wr_data.data = mel_fields_entry(write_fields[data_job]);
    wr_data.strb = '1;
  end

  // write results, shown at once through the line flags
  assign result_valid  = bevt_table;
  assign result_line   = write_line[bevt_job];
  assign result_clears = !bevt.err && write_clears[bevt_job];

  // Accepted fields enter the store one result at a time and never in a cycle that lands a
  // fill beat. Until then the read port takes them from write_fields.
  logic [MEL_JOB_W:0] commit_pick;
  job_index_t commit_job;
  logic commit_go;
  logic commit_write;
  mel_ctx_fields_t beat_fields;

  assign commit_pick = pick_job(commit_pending & (beat_valid ? ~commit_ok : '1), '0);
  assign commit_job = job_index_t'(commit_pick[MEL_JOB_W-1:0]);
  assign commit_go = commit_pick[MEL_JOB_W];
  assign commit_write = commit_go && commit_ok[commit_job];
  assign release_valid = commit_go;
  assign release_line = write_line[commit_job];

  assign beat_fields = mel_entry_fields(mel_ctx_entry_t'(rd_beat.data));
  assign store_write = beat_valid || commit_write;
  assign store_write_line = beat_valid ? beat_line : write_line[commit_job];
  assign store_write_fields = beat_valid ? beat_fields : write_fields[commit_job];

  // pending writes and update answers
  logic [MEL_JOB_W:0] answer_pick;
  job_t answer_job;

  assign answer_pick = pick_job(answer_pending, answer_ptr);
  assign answer_job = answer_pick[MEL_JOB_W-1:0];
  assign ctxu_rsp_valid = answer_pick[MEL_JOB_W];

  always_comb begin
    ctxu_rsp     = '0;
    ctxu_rsp.job = answer_job;
    ctxu_rsp.err = answer_err[job_index_t'(answer_job)];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid    <= '0;
      write_clears   <= '0;
      commit_pending <= '0;
      commit_ok      <= '0;
      answer_pending <= '0;
      answer_err     <= '0;
      answer_ptr     <= '0;
      for (int job = 0; job < Jobs; job++) begin
        write_line[job] <= '0;
        write_ctx[job]  <= '0;
      end
    end else begin
      for (int job = 0; job < Jobs; job++) begin
        automatic job_t index = job_t'(job);

        if (ctxu_rsp_valid && (answer_job == index)) begin
          answer_pending[job] <= 1'b0;
        end

        if (write_push && (ctxu.job == index)) begin
          write_valid[job] <= 1'b1;
          write_clears[job] <= (ctxu.op == MEL_CTXU_WRITE) &&
              ((ctxu.fields.state == MEL_CTX_ACTIVE) || (ctxu.fields.state == MEL_CTX_INVALID));
          write_line[job] <= ctxu.cslot;
          write_ctx[job] <= ctxu_tag;
        end
        if (bevt_table && (bevt_job == job_index_t'(job))) begin
          commit_pending[job] <= 1'b1;
          commit_ok[job]      <= !bevt.err;
        end
        if (commit_go && (commit_job == job_index_t'(job))) begin
          write_valid[job]    <= 1'b0;
          commit_pending[job] <= 1'b0;
          answer_pending[job] <= 1'b1;
          answer_err[job]     <= !commit_ok[job];
        end

        // refill answers
        if (refill_answer_valid && (refill_answer_job == index)) begin
          answer_pending[job] <= 1'b1;
          answer_err[job]     <= rd_done.err;
        end
        if (all_answer_valid && (all_answer_job == index)) begin
          answer_pending[job] <= 1'b1;
          answer_err[job]     <= all_answer_err;
        end
        if (ctxu_fire && (ctxu.job == index) && ctxu_line_invalid &&
            (ctxu_writes || (ctxu.op == MEL_CTXU_REFILL))) begin
          answer_pending[job] <= 1'b1;
          answer_err[job]     <= (ctxu.op != MEL_CTXU_REFILL);
        end
        if (ctxu_fire && (ctxu.job == index) && !ctxu_writes &&
            !(ctxu.op inside {MEL_CTXU_REFILL, MEL_CTXU_REFILL_ALL})) begin
          answer_pending[job] <= 1'b1;
          answer_err[job]     <= 1'b1;
        end
      end
      if (ctxu_rsp_valid) begin
        answer_ptr <= (answer_job == job_t'(Jobs - 1)) ? '0 : answer_job + 1'b1;
      end
    end
  end

  // context fault bits
  localparam int unsigned FaultSets = 3;

  logic [FaultSets-1:0] fault_set_valid;
  ctx_t fault_set_ctx[FaultSets];
  logic fault_clear_valid;

  assign fault_set_valid[0] = fill_fault_valid;
  assign fault_set_ctx[0]   = fill_fault_ctx;
  assign fault_set_valid[1] = update_fault_valid;
  assign fault_set_ctx[1]   = update_fault_ctx;
  assign fault_set_valid[2] = bevt_table && bevt.err;
  assign fault_set_ctx[2]   = write_ctx[bevt_job];
  assign fault_clear_valid  = bevt_table && result_clears;

  mel_ctx_fault #(
      .CFG     (CFG),
      .SetPorts(FaultSets)
  ) u_fault (
      .clk        (clk),
      .rst_n      (rst_n),
      .set_valid  (fault_set_valid),
      .set_ctx    (fault_set_ctx),
      .clear_valid(fault_clear_valid),
      .clear_ctx  (write_ctx[bevt_job]),
      .read_ctx   (fault_read_ctx),
      .read_fault (fault_read_fault)
  );

  // read port, one cycle behind its line number
  cslot_t read_line_q;
  job_vec_t read_commit_match;
  logic read_commit_hit;
  job_index_t read_commit_job;
  mel_ctx_fields_t read_stored;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_line_q <= '0;
    end else begin
      read_line_q <= read_cslot;
    end
  end

  always_comb begin
    read_commit_job = '0;
    for (int job = 0; job < Jobs; job++) begin
      read_commit_match[job] = commit_pending[job] && commit_ok[job] &&
          (write_line[job] == read_line_q);
      if (read_commit_match[job]) begin
        read_commit_job = job_index_t'(job);
      end
    end
  end

  assign read_commit_hit = |read_commit_match;
  assign read_stored = read_commit_hit ? write_fields[read_commit_job] : store_read_fields[0];
  assign read_fields = shown(read_stored, line_fault[read_line_q]);
  assign read_valid = line_valid[read_line_q];

  assign idle = lines_idle && (write_valid == '0);

  logic unused_inputs;
  assign unused_inputs = ^{
    ctrl.enable,
    ctrl.quiesce,
    ctrl.watchdog_limit,
    rd_beat.dst_off,
    rd_done.dst_off,
    rd_done.job,
    rd_done.resp,
    bevt.cq,
    bevt.resp,
    unused_issue_count,
    unused_data_count
  };

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic

  // handshakes
  a_wr_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req_valid && !wr_req_ready |=>
      wr_req_valid && $stable(
      wr_req
  ))
  else $error("mel_ctx: table write request dropped or changed while stalled");

  a_wr_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) wr_data_valid && !wr_data_ready |=>
      wr_data_valid && $stable(
      wr_data
  ))
  else $error("mel_ctx: table write data dropped or changed while stalled");

  // one request per job
  a_ctxu_job_range :
  assert property (@(posedge clk) disable iff (!rst_n) ctxu_valid |-> int'(ctxu.job) < int'(Jobs))
  else $error("mel_ctx: update job %0d out of range", ctxu.job);

  a_ctxu_once :
  assert property (@(posedge clk) disable iff (!rst_n) ctxu_fire |->
      !write_valid[job_index_t'(ctxu.job)] && !answer_pending[job_index_t'(ctxu.job)])
  else $error("mel_ctx: second update from job %0d", ctxu.job);

  // table writes
  a_bevt_matches_write :
  assert property (@(posedge clk) disable iff (!rst_n) bevt_valid && bevt.src == MEL_WR_TABLE |->
      bevt.last && int'(bevt.job) < int'(Jobs) && write_valid[bevt_job] && !commit_pending[bevt_job])
  else $error("mel_ctx: table write response for job %0d with no write", bevt.job);

  a_issue_room :
  assert property (@(posedge clk) disable iff (!rst_n) apply_valid |-> issue_push_ready)
  else $error("mel_ctx: write issue queue overflow");

  a_data_room :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req_fire |-> data_push_ready)
  else $error("mel_ctx: table write data queue overflow");

  a_data_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(data_credit) + 32'(wr_req_valid) + 32'(unused_data_count) == DataSlots)
  else $error("mel_ctx: table write data slots miscounted");

  a_one_commit_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(read_commit_match))
  else $error("mel_ctx: two pending results for line %0d", read_line_q);

  // fault bits
  localparam int unsigned FaultIndexW = (CFG.num_ctx > 1) ? $clog2(CFG.num_ctx) : 1;

  logic fault_copy_stale;

  always_comb begin
    fault_copy_stale = 1'b0;
    for (int line = 0; line < Entries; line++) begin
      if (line_valid[line] && 32'(u_lines.line_tag[line]) < CFG.num_ctx &&
          line_fault[line] != u_fault.fault_bits[FaultIndexW'(u_lines.line_tag[line])]) begin
        fault_copy_stale = 1'b1;
      end
    end
  end

  a_fault_copy :
  assert property (@(posedge clk) disable iff (!rst_n) !fault_copy_stale)
  else $error("mel_ctx: cached fault flag differs from the context fault bit");

  a_fault_shown :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && line_fault[read_line_q] |-> read_fields.state == MEL_CTX_FAULTED)
  else $error("mel_ctx: faulted line %0d shown as not faulted", read_line_q);

  a_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(commit_go && answer_pending[commit_job] && !(ctxu_rsp_valid && answer_job == job_t'(commit_job))))
  else $error("mel_ctx: second answer for job %0d", commit_job);

  // ring fields
  /* verilator lint_off UNUSEDSIGNAL */  // the checks read a few fields of whole structs
  function automatic logic ring_legal(input mel_ctx_fields_t fields);
    logic  legal;
    area_t areas;
    legal = 1'b1;
    areas = mel_area_count(fields.ring);
    if (fields.ring == '0 || (fields.ring >= 3 && 32'(fields.ring) <= CFG.ring_slots)) begin
      for (int head = 0; head < MEL_MAX_HEADS; head++) begin
        if (fields.cur[head] >= areas || fields.run[head] > areas - area_t'(2)) begin
          legal = 1'b0;
        end
      end
    end
    return legal;
  endfunction

  // the range that the scheduler checks before it sends a ROLLBACK
  function automatic logic rollback_checked(input mel_ctx_fields_t fields, input ctxu_t request);
    logic checked;
    checked = fields.ring != '0 && request.positions != '0 &&
        32'(request.positions) <= MEL_MAX_ROLLBACK;
    for (int head = 0; head < MEL_MAX_HEADS; head++) begin
      if (request.head_mask[head] &&
          (fields.fresh[head] || fields.run[head] < request.positions)) begin
        checked = 1'b0;
      end
    end
    return checked;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic update_legal;
  logic update_range_ok;
  logic apply_checked;
  logic apply_legal;
  logic read_valid_q;
  cslot_t read_shown_q;
  logic [MEL_MAX_HEADS-1:0][MEL_AREA_W-1:0] read_cur_q;
  logic [MEL_MAX_HEADS-1:0][MEL_AREA_W-1:0] read_run_q;
  logic read_ring_moved;

  assign update_legal = ring_legal(update_old_fields);
  assign update_range_ok = rollback_checked(update_old_fields, update_request);
  assign apply_legal = ring_legal(apply_new_fields);

  always_ff @(posedge clk) begin
    if (update_valid) begin
      apply_checked <= update_legal && (update_request.op != MEL_CTXU_ROLLBACK || update_range_ok);
    end
  end

  a_update_keeps_ring :
  assert property (@(posedge clk) disable iff (!rst_n) apply_valid && apply_checked |-> apply_legal)
  else
    $error("mel_ctx: update of job %0d leaves a current area or run outside its ring", apply_job);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    read_shown_q <= read_line_q;
    read_cur_q   <= read_fields.cur;
    read_run_q   <= read_fields.run;
  end

  assign read_ring_moved = read_valid && read_valid_q && (read_line_q == read_shown_q) &&
      ((read_fields.cur != read_cur_q) || (read_fields.run != read_run_q));

  a_ring_on_okay :
  assert property (@(posedge clk) disable iff (!rst_n) read_ring_moved |-> read_commit_hit)
  else
    $error("mel_ctx: current area or run of line %0d changed without an OKAY write", read_line_q);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

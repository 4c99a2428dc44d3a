module mel_sched_retire
  import mel_pkg::*;
#(
    parameter mel_cfg_t CFG = MEL_CFG_DEFAULT,
    parameter type alloc_t = mel_alloc_t,
    parameter type ctxu_t = mel_ctxu_t,
    parameter type rec_req_t = mel_rec_req_t,
    parameter type rec_done_t = mel_rec_done_t,
    parameter type job_err_t = mel_job_err_t
) (
    input logic clk,
    input logic rst_n,
    // entries ready for their table update or record
    input logic [CFG.num_jobs-1:0] update_cand,
    input logic [CFG.num_jobs-1:0] record_cand,
    input logic [CFG.num_jobs-1:0] desc_err,
    input logic [CFG.num_jobs-1:0] is_cmd,
    input logic [CFG.num_jobs-1:0] acquired,
    input logic [CFG.num_jobs-1:0] pinned,
    /* verilator lint_off UNUSEDSIGNAL */  // descriptor and command are read in parts
    input alloc_t alloc_q[CFG.num_jobs],
    input mel_desc_t desc_q[CFG.num_jobs],
    /* verilator lint_on UNUSEDSIGNAL */
    input mel_ctx_fields_t fields_q[CFG.num_jobs],
    input mel_ctxu_op_e op_q[CFG.num_jobs],
    input mel_err_e code_q[CFG.num_jobs],
    input mel_err_e fail_code_q[CFG.num_jobs],
    input logic [MEL_CSLOT_W-1:0] cslot_q[CFG.num_jobs],
    input logic [MEL_BUF_W-1:0] buf_q[CFG.num_jobs],
    input logic [MEL_VER_W-1:0] version_q[CFG.num_jobs],
    output logic update_load,
    output logic [$clog2(CFG.num_jobs > 1 ? CFG.num_jobs : 2)-1:0] update_idx,
    output logic record_load,
    output logic [$clog2(CFG.num_jobs > 1 ? CFG.num_jobs : 2)-1:0] record_idx,
    // context cache updates
    output logic ctxu_valid,
    input logic ctxu_ready,
    output ctxu_t ctxu,
    // errors and records
    output logic job_err_valid,
    output job_err_t job_err,
    output logic rec_valid,
    input logic rec_ready,
    output rec_req_t rec,
    input logic rec_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // a dropped or failed record frees the entry all the same
    input rec_done_t rec_done,
    /* verilator lint_on UNUSEDSIGNAL */
    // release on the record response
    output logic prof_rel_valid,
    output logic [MEL_BUF_W-1:0] prof_rel_buf,
    output logic ctx_unpin_valid,
    output logic [MEL_CSLOT_W-1:0] ctx_unpin_cslot
);

  localparam int unsigned NumJobs = CFG.num_jobs;
  localparam int unsigned EntryW = NumJobs > 1 ? $clog2(NumJobs) : 1;

  typedef logic [EntryW-1:0] job_idx_t;

  // heads of a job or rollback
  /* verilator lint_off UNUSEDSIGNAL */  // the carry out of the mask is dropped
  function automatic logic [31:0] head_mask(input logic [4:0] first, input logic [5:0] count);
    logic [32:0] ones;
    ones = (33'd1 << count) - 33'd1;
    return ones[31:0] << first;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // a migration keeps the current state and as much of the run as the new ring holds
  /* verilator lint_off UNUSEDSIGNAL */  // only the areas of the command are read
  function automatic mel_ctx_fields_t migrated(input mel_ctx_fields_t f, input mel_cmd_t c);
    mel_ctx_fields_t                  moved;
    logic            [MEL_AREA_W-1:0] limit;
    moved        = f;
    moved.area_a = c.area_a;
    moved.area_b = c.area_b;
    moved.ring   = c.ring;
    moved.cur    = '0;
    limit        = mel_area_count(c.ring) - MEL_AREA_W'(2);
    for (int h = 0; h < MEL_MAX_HEADS; h++) begin
      moved.run[h] = f.fresh[h] ? '0 : f.run[h] < limit ? f.run[h] : limit;
    end
    return moved;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // updates to the context cache
  logic     update_any;
  job_idx_t update_ptr_q;
  ctxu_t    update_next;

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
    /* verilator lint_off UNUSEDSIGNAL */  // read in parts
    alloc_t    a;
    mel_desc_t d;
    /* verilator lint_on UNUSEDSIGNAL */
    a                      = alloc_q[update_idx];
    d                      = desc_q[update_idx];
    update_next            = '0;
    update_next.op         = op_q[update_idx];
    update_next.cslot      = cslot_q[update_idx];
    update_next.job        = MEL_JOB_W'(update_idx);
    update_next.fields     = fields_q[update_idx];
    update_next.fault_code = fail_code_q[update_idx];
    if (is_cmd[update_idx]) begin
      update_next.host_tag = a.cmd.tag;
      if (a.cmd.op == MEL_CMD_MIGRATE) begin
        update_next.fields = migrated(fields_q[update_idx], a.cmd);
      end
      if (a.cmd.op == MEL_CMD_ROLLBACK) begin
        update_next.head_mask = head_mask(a.cmd.head0, a.cmd.head_count);
        update_next.positions = a.cmd.positions;
      end
    end else begin
      update_next.head_mask = head_mask(d.head0, d.head_count);
      update_next.tokens    = d.tokens;
      update_next.host_tag  = d.host_tag;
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
  logic     record_any;
  job_idx_t record_ptr_q;
  rec_req_t record_next;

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
    /* verilator lint_off UNUSEDSIGNAL */  // read in parts
    alloc_t    a;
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
    if (is_cmd[record_idx] && !desc_err[record_idx]) begin
      record_next.kind     = a.cmd.op == MEL_CMD_INVALIDATE ? MEL_REC_FENCE : MEL_REC_CMD;
      record_next.ctx      = a.cmd.ctx;
      record_next.host_tag = a.cmd.tag;
    end else begin
      record_next.kind = MEL_REC_JOB;
      if (!desc_err[record_idx]) begin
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
      prof_rel_valid  <= rec_done_valid && acquired[job_idx_t'(rec_done.job)];
      ctx_unpin_valid <= rec_done_valid && pinned[job_idx_t'(rec_done.job)];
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
      update_ptr_q <= '0;
      record_ptr_q <= '0;
    end else begin
      if (update_load) begin
        update_ptr_q <= update_idx + 1'b1;
      end
      if (record_load) begin
        record_ptr_q <= record_idx + 1'b1;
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

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

module mel_sched_start
  import mel_pkg::*;
#(
    parameter mel_cfg_t CFG = MEL_CFG_DEFAULT,
    parameter type alloc_t = mel_alloc_t
) (
    input logic clk,
    input logic rst_n,
    // runnable entries
    input logic [CFG.num_jobs-1:0] cand,
    input logic [CFG.num_jobs-1:0] is_cmd,
    input logic [CFG.num_jobs-1:0] global_key,
    input logic [CFG.num_jobs-1:0] prof_dim128,
    input logic [MEL_CSLOT_W-1:0] cslot_q[CFG.num_jobs],
    /* verilator lint_off UNUSEDSIGNAL */  // descriptor, command and fields are read in parts
    input alloc_t alloc_q[CFG.num_jobs],
    input mel_desc_t desc_q[CFG.num_jobs],
    input mel_ctx_fields_t ctx_read_fields,
    /* verilator lint_on UNUSEDSIGNAL */
    // context line, named a cycle before its fields are used
    output logic [MEL_CSLOT_W-1:0] ctx_read_cslot,
    input logic ctx_read_valid,
    // start of the chosen entry
    output logic start_fire,
    output logic [$clog2(CFG.num_jobs > 1 ? CFG.num_jobs : 2)-1:0] start_idx,
    output mel_err_e start_code,
    output mel_ctx_fields_t start_fields,
    output mel_ctxu_op_e start_op,
    output mel_err_e start_fault_code,
    output logic start_ahead
);

  localparam int unsigned NumJobs = CFG.num_jobs;
  localparam int unsigned EntryW = NumJobs > 1 ? $clog2(NumJobs) : 1;

  typedef logic [EntryW-1:0] job_idx_t;

  // choice, then the line is named, then its fields are used
  logic     pick_any;
  job_idx_t pick_idx;
  job_idx_t pick_ptr_q;
  logic     chosen_q;
  logic     named_q;
  job_idx_t chosen_idx_q;

  mel_sched_rr #(
      .N(NumJobs),
      .W(EntryW)
  ) u_rr (
      .request(cand),
      .pointer(pick_ptr_q),
      .any    (pick_any),
      .grant  (pick_idx)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chosen_q       <= 1'b0;
      named_q        <= 1'b0;
      chosen_idx_q   <= '0;
      pick_ptr_q     <= '0;
      ctx_read_cslot <= '0;
    end else if (!chosen_q) begin
      if (pick_any) begin
        chosen_q       <= 1'b1;
        named_q        <= 1'b0;
        chosen_idx_q   <= pick_idx;
        pick_ptr_q     <= pick_idx + 1'b1;
        ctx_read_cslot <= cslot_q[pick_idx];
      end
    end else if (!named_q) begin
      named_q <= 1'b1;
    end else begin
      chosen_q <= 1'b0;
      named_q  <= 1'b0;
    end
  end

  // an entry aborted in between is dropped, one whose line is filling is tried again later
  /* verilator lint_off UNUSEDSIGNAL */  // read in parts
  alloc_t          alloc;
  mel_desc_t       desc;
  mel_ctx_fields_t fields;
  /* verilator lint_on UNUSEDSIGNAL */

  assign start_idx = chosen_idx_q;
  assign start_fire = chosen_q && named_q && cand[chosen_idx_q] &&
      (ctx_read_valid || global_key[chosen_idx_q]);
  assign alloc = alloc_q[chosen_idx_q];
  assign desc = desc_q[chosen_idx_q];
  assign fields = ctx_read_fields;

  // ring sizes the engine does not run count as an invalid context
  function automatic logic ring_valid(input logic [MEL_AREA_W-1:0] ring);
    return !(ring inside {4'd1, 4'd2}) && 32'(ring) <= CFG.ring_slots;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the carry out of the mask is dropped
  function automatic logic [31:0] range_mask(input logic [4:0] first, input logic [5:0] count);
    logic [32:0] ones;
    ones = (33'd1 << count) - 33'd1;
    return ones[31:0] << first;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */  // descriptor and fields are read in parts
  function automatic mel_err_e check_ctx(input mel_ctx_fields_t f, input mel_desc_t d,
                                         input logic profile_dim128);
    mel_err_e code;
    if (f.state == MEL_CTX_INVALID || !ring_valid(f.ring)) begin
      code = MEL_ERR_CTX_INVALID;
    end else if (f.state == MEL_CTX_SUSPENDED) begin
      code = MEL_ERR_CTX_SUSPENDED;
    end else if (f.state == MEL_CTX_FAULTED) begin
      code = MEL_ERR_CTX_FAULTED;
    end else if (7'(d.head0) + 7'(d.head_count) > 7'(f.head_count)) begin
      code = MEL_ERR_HEAD_RANGE;
    end else if (profile_dim128 != f.dim128) begin
      code = MEL_ERR_DIM_MISMATCH;
    end else begin
      code = MEL_ERR_OK;
    end
    return code;
  endfunction

  // a head of the job whose run reaches into the areas the job writes
  function automatic logic needs_ahead(input mel_ctx_fields_t f, input mel_desc_t d);
    logic [          31:0] heads;
    logic [MEL_AREA_W-1:0] keep;
    logic                  over;
    heads = range_mask(d.head0, d.head_count) & ~f.fresh;
    keep  = mel_area_count(f.ring) - 1'b1 - mel_area_writes(f.ring, d.tokens);
    over  = 1'b0;
    for (int h = 0; h < MEL_MAX_HEADS; h++) begin
      over = over || (heads[h] && f.run[h] > keep);
    end
    return over;
  endfunction

  function automatic logic rollback_allowed(input mel_ctx_fields_t f, input mel_cmd_t c);
    logic [31:0] heads;
    logic        allowed;
    heads = range_mask(c.head0, c.head_count);
    allowed = c.positions != '0 && 32'(c.positions) <= MEL_MAX_ROLLBACK && c.head_count != '0 &&
        7'(c.head0) + 7'(c.head_count) <= 7'(f.head_count);
    for (int h = 0; h < MEL_MAX_HEADS; h++) begin
      if (heads[h] && (f.fresh[h] || f.run[h] < c.positions)) begin
        allowed = 1'b0;
      end
    end
    return allowed;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic known_ring;

  assign known_ring = ring_valid(fields.ring);

  always_comb begin
    start_code       = MEL_ERR_OK;
    start_fields     = fields;
    start_op         = MEL_CTXU_WRITE;
    start_fault_code = MEL_ERR_OK;
    start_ahead      = 1'b0;
    if (!is_cmd[chosen_idx_q]) begin
      start_code  = check_ctx(fields, desc, prof_dim128[chosen_idx_q]);
      start_ahead = needs_ahead(fields, desc);
    end else begin
      unique case (alloc.cmd.op)
        MEL_CMD_RESUME:  start_fields.state = MEL_CTX_ACTIVE;
        MEL_CMD_SUSPEND: start_fields.state = MEL_CTX_SUSPENDED;
        MEL_CMD_DELETE:  start_fields.state = MEL_CTX_INVALID;
        MEL_CMD_RESET: begin
          if (alloc.cmd.new_areas) begin
            start_fields.area_a = alloc.cmd.area_a;
            start_fields.area_b = alloc.cmd.area_b;
            start_fields.ring   = alloc.cmd.ring;
          end
          start_fields.cur          = '0;
          start_fields.run          = '0;
          start_fields.fresh        = '1;
          start_fields.state        = MEL_CTX_ACTIVE;
          start_fields.head_count   = alloc.cmd.head_count;
          start_fields.dim128       = alloc.cmd.dim128;
          start_fields.fault_code   = '0;
          start_fields.host_tag     = alloc.cmd.tag;
          start_fields.commit_count = '0;
        end
        // the new areas go in only after the copies, so the old ones are kept here
        MEL_CMD_MIGRATE: ;
        MEL_CMD_ROLLBACK: begin
          if (rollback_allowed(fields, alloc.cmd)) begin
            start_op = MEL_CTXU_ROLLBACK;
          end else begin
            start_op         = MEL_CTXU_FAULT;
            start_fault_code = MEL_ERR_ROLLBACK_RANGE;
          end
        end
        default:         start_op = alloc.cmd.all ? MEL_CTXU_REFILL_ALL : MEL_CTXU_REFILL;
      endcase
      // suspend needs an active context, resume a suspended or faulted one, rollback an active
      // one without a fault
      if (alloc.cmd.op inside {MEL_CMD_RESUME, MEL_CMD_SUSPEND, MEL_CMD_MIGRATE, MEL_CMD_ROLLBACK} &&
          fields.state == MEL_CTX_INVALID) begin
        start_code = MEL_ERR_CTX_INVALID;
      end else if (alloc.cmd.op inside {MEL_CMD_MIGRATE, MEL_CMD_ROLLBACK} && !known_ring) begin
        start_code = MEL_ERR_CTX_INVALID;
      end else if (alloc.cmd.op inside {MEL_CMD_SUSPEND, MEL_CMD_ROLLBACK} &&
                   fields.state == MEL_CTX_SUSPENDED) begin
        start_code = MEL_ERR_CTX_SUSPENDED;
      end else if (alloc.cmd.op inside {MEL_CMD_SUSPEND, MEL_CMD_ROLLBACK} &&
                   fields.state == MEL_CTX_FAULTED) begin
        start_code = MEL_ERR_CTX_FAULTED;
      end else if (alloc.cmd.op == MEL_CMD_RESUME && fields.state == MEL_CTX_ACTIVE) begin
        start_code = MEL_ERR_CTX_INVALID;
      end
    end
  end

endmodule

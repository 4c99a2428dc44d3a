module mel_sched_admit
  import mel_pkg::*;
#(
    parameter mel_cfg_t CFG = MEL_CFG_DEFAULT,
    parameter type alloc_t = mel_alloc_t,
    parameter type lookup_t = mel_ctx_lookup_t,
    parameter type acq_t = mel_prof_acq_t,
    parameter type ext_req_t = mel_ext_req_t,
    parameter type ext_rsp_t = mel_ext_rsp_t
) (
    input logic clk,
    input logic rst_n,
    // entries in fetch order
    input logic alloc_fire,
    /* verilator lint_off UNUSEDSIGNAL */  // entries past the table size are never allocated
    input logic [MEL_JOB_W-1:0] alloc_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic order_push_ready,
    input logic [CFG.num_jobs-1:0] landed,
    input logic [CFG.num_jobs-1:0] desc_err,
    input logic [CFG.num_jobs-1:0] is_cmd,
    input logic [CFG.num_jobs-1:0] cmd_rsvd,
    /* verilator lint_off UNUSEDSIGNAL */  // descriptor and command are read in parts
    input alloc_t alloc_q[CFG.num_jobs],
    input mel_desc_t desc_q[CFG.num_jobs],
    input acq_t prof_acq,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [MEL_NUM_SQ-1:0] sq_halted,
    // extension slots
    input logic [CFG.num_jobs-1:0] ext_landed,
    input logic [CFG.num_jobs-1:0] ext_err,
    input mel_ext_desc_t ext_q[CFG.num_jobs],
    output logic ext_req_valid,
    output ext_req_t ext_req,
    input logic ext_rsp_valid,
    input ext_rsp_t ext_rsp,
    output logic ext_copy_valid,
    output logic [$clog2(CFG.num_jobs > 1 ? CFG.num_jobs : 2)-1:0] ext_copy_from,
    output logic drop_valid,
    output logic [$clog2(CFG.num_jobs > 1 ? CFG.num_jobs : 2)-1:0] drop_idx,
    // profile reference and context lookup
    output logic prof_acq_valid,
    output logic [MEL_SLOT_W-1:0] prof_acq_slot,
    output logic ctx_lookup_valid,
    input logic ctx_lookup_ready,
    output lookup_t ctx_lookup,
    // admission
    output logic adm_fire,
    output logic [$clog2(CFG.num_jobs > 1 ? CFG.num_jobs : 2)-1:0] adm_idx,
    output mel_err_e adm_code,
    output logic adm_needs_lookup,
    output logic adm_acquire,
    output logic adm_global,
    output logic adm_aborts,
    output logic [15:0] adm_ctx
);

  localparam int unsigned NumJobs = CFG.num_jobs;
  localparam int unsigned EntryW = NumJobs > 1 ? $clog2(NumJobs) : 1;

  typedef logic [EntryW-1:0] job_idx_t;

  /* verilator lint_off UNUSEDSIGNAL */  // descriptor and command are read in parts
  function automatic mel_err_e check_desc(input mel_desc_t d);
    logic [5:0] align_bits;
    logic [6:0] head_end;
    mel_err_e code;
    align_bits = d.q_addr[5:0] | d.k_addr[5:0] | d.v_addr[5:0] | d.g_addr[5:0] | d.o_addr[5:0] |
        d.head_stride[5:0] | d.token_stride[5:0];
    head_end = 7'(d.head0) + 7'(d.head_count);
    if (d.rsvd0 != '0 || d.rsvd1a != '0 || d.rsvd1b != '0 || d.rsvd1c != '0 || d.rsvd3 != '0) begin
      code = MEL_ERR_BAD_DESC;
    end else if (32'(d.ctx) >= CFG.num_ctx) begin
      code = MEL_ERR_BAD_CTX;
    end else if (d.head_count == '0 || head_end > 7'(MEL_MAX_HEADS)) begin
      code = MEL_ERR_BAD_HEADS;
    end else if (d.tokens == '0 || 32'(d.tokens) > MEL_MAX_TOKENS) begin
      code = MEL_ERR_BAD_TOKENS;
    end else if (align_bits != '0) begin
      code = MEL_ERR_BAD_ALIGN;
    end else begin
      code = MEL_ERR_OK;
    end
    return code;
  endfunction

  function automatic logic ext_rsvd(input mel_ext_desc_t e);
    return e.rsvd0 != '0 || e.rsvd3 != '0 || e.rsvd7 != '0 || e.opcode != MEL_OPCODE_EXT;
  endfunction

  function automatic logic ext_misaligned(input mel_ext_desc_t e);
    return (e.q_scale[5:0] | e.k_scale[5:0] | e.v_scale[5:0] | e.o_scale[5:0] |
            e.fp8_head_stride[5:0] | e.fp8_token_stride[5:0]) != '0;
  endfunction

  function automatic mel_err_e check_cmd(input mel_cmd_t c);
    logic     known;
    logic     takes_areas;
    logic     bad_ring;
    mel_err_e code;
    known = c.op inside {MEL_CMD_RESET, MEL_CMD_DELETE, MEL_CMD_SUSPEND, MEL_CMD_RESUME,
                         MEL_CMD_MIGRATE, MEL_CMD_INVALIDATE, MEL_CMD_ROLLBACK};
    takes_areas = c.op == MEL_CMD_MIGRATE || (c.op == MEL_CMD_RESET && c.new_areas);
    bad_ring = c.ring inside {4'd1, 4'd2} || 32'(c.ring) > CFG.ring_slots ||
        (c.ring != '0 && (c.area_b[31:0] == '0 || c.area_b[63:32] != '0));
    if (!known) begin
      code = MEL_ERR_BAD_CMD;
    end else if (c.op == MEL_CMD_RESET &&
                 (c.head_count == '0 || 32'(c.head_count) > MEL_MAX_HEADS)) begin
      code = MEL_ERR_BAD_CMD;
    end else if (takes_areas && bad_ring) begin
      code = MEL_ERR_BAD_CMD;
    end else if (!(c.op == MEL_CMD_INVALIDATE && c.all) && 32'(c.ctx) >= CFG.num_ctx) begin
      code = MEL_ERR_BAD_CTX;
    end else begin
      code = MEL_ERR_OK;
    end
    return code;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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

  // checks that need no profile answer, one cycle ahead of admission
  /* verilator lint_off UNUSEDSIGNAL */  // read in parts
  alloc_t    head_alloc;
  mel_desc_t head_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      head_cmd;
  mel_err_e  head_code;

  assign head_alloc = alloc_q[order_head];
  assign head_desc  = desc_q[order_head];
  assign head_cmd   = is_cmd[order_head];

  // a command from a ring checks its reserved bits first, a posted one has none
  always_comb begin
    if (head_cmd) begin
      head_code = cmd_rsvd[order_head] || (!head_alloc.is_cmd &&
          head_alloc.cmd.op == mel_cmd_op_e'(MEL_OPCODE_EXT)) ? MEL_ERR_BAD_DESC :
          check_cmd(head_alloc.cmd);
    end else begin
      head_code = check_desc(head_desc);
    end
  end

  logic                      held_q;
  job_idx_t                  held_idx_q;
  logic                      held_cmd_q;
  logic                      held_posted_q;
  logic                      held_desc_err_q;
  mel_err_e                  held_code_q;
  logic                      held_global_q;
  logic                      held_aborts_q;
  logic     [          15:0] held_ctx_q;
  logic     [MEL_SLOT_W-1:0] held_slot_q;
  logic     [           1:0] held_sq_q;
  logic                      lookup_push_ready;
  logic                      held_load;
  logic                      held_pair_q;
  logic     [MEL_RING_W-1:0] held_index_q;

  // entries taken over as extensions leave the order without admission
  logic     [   NumJobs-1:0] absorbed_vec_q;
  logic                      order_free;

  assign order_free = order_valid && landed[order_head] && (!held_q || adm_fire);
  assign held_load  = order_free && !absorbed_vec_q[order_head];
  assign drop_valid = order_free && absorbed_vec_q[order_head];
  assign drop_idx   = order_head;
  assign order_pop  = held_load || drop_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else if (held_load) begin
      held_q <= 1'b1;
    end else if (adm_fire) begin
      held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (held_load) begin
      held_idx_q <= order_head;
      held_cmd_q <= head_cmd;
      held_posted_q <= head_alloc.is_cmd;
      held_desc_err_q <= desc_err[order_head];
      held_code_q <= head_code;
      held_global_q <= head_cmd && head_alloc.cmd.op == MEL_CMD_INVALIDATE && head_alloc.cmd.all;
      held_aborts_q <= head_cmd && head_alloc.cmd.op inside {MEL_CMD_RESET, MEL_CMD_DELETE};
      held_ctx_q <= head_alloc.is_cmd ? head_alloc.cmd.ctx : head_desc.ctx;
      held_slot_q <= head_desc.slot;
      held_sq_q <= head_alloc.sq;
      held_pair_q <= !head_cmd && !desc_err[order_head] && head_desc.ext;
      held_index_q <= head_alloc.sq_index;
    end
  end

  // A halted ring fails only the entries fetched behind its failed descriptor. Admission
  // meets them in fetch order, so the halt is taken from the failed entry's own admission
  // rather than from the ring's status, which rises when the failed read returns.
  logic [MEL_NUM_SQ-1:0] halt_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halt_seen_q <= '0;
    end else begin
      for (int n = 0; n < MEL_NUM_SQ; n++) begin
        if (adm_fire && !held_posted_q && adm_code == MEL_ERR_DESC_READ && held_sq_q == 2'(n)) begin
          halt_seen_q[n] <= 1'b1;
        end else if (!sq_halted[n]) begin
          halt_seen_q[n] <= 1'b0;
        end
      end
    end
  end

  // extension of a pair, asked once the first slot is held
  typedef enum logic [1:0] {
    P_NONE,
    P_ASK,
    P_WAIT,
    P_DONE
  } pair_state_e;

  pair_state_e   pair_q;
  logic          take_q;
  job_idx_t      take_idx_q;
  logic          ext_missing_q;
  logic          ext_err_q;
  logic          ext_rsvd_q;
  logic          ext_align_q;
  logic          halted_now;
  logic          ext_arrived;
  mel_ext_desc_t ext_seen;

  assign halted_now       = sq_halted[held_sq_q] && halt_seen_q[held_sq_q];
  assign ext_arrived      = take_q ? landed[take_idx_q] : ext_landed[held_idx_q];
  assign ext_seen         = take_q ? mel_ext_desc_t'(desc_q[take_idx_q]) : ext_q[held_idx_q];

  assign ext_req_valid    = pair_q == P_ASK && !halted_now;
  assign ext_req.job      = MEL_JOB_W'(held_idx_q);
  assign ext_req.sq       = held_sq_q;
  assign ext_req.sq_index = held_index_q;
  assign ext_copy_valid   = pair_q == P_WAIT && take_q && ext_arrived;
  assign ext_copy_from    = take_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_q         <= P_NONE;
      absorbed_vec_q <= '0;
    end else begin
      if (drop_valid) begin
        absorbed_vec_q[order_head] <= 1'b0;
      end
      if (held_load) begin
        pair_q <= (!head_cmd && !desc_err[order_head] && head_desc.ext) ? P_ASK : P_NONE;
      end else begin
        unique case (pair_q)
          P_ASK: begin
            if (halted_now) begin
              pair_q <= P_DONE;
            end else if (ext_rsp_valid) begin
              pair_q <= ext_rsp.way == MEL_EXT_MISSING ? P_DONE : P_WAIT;
              if (ext_rsp.way == MEL_EXT_TAKE) begin
                absorbed_vec_q[job_idx_t'(ext_rsp.job)] <= 1'b1;
              end
            end
          end
          P_WAIT: begin
            if (ext_arrived) begin
              pair_q <= P_DONE;
            end
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (held_load) begin
      take_q        <= 1'b0;
      ext_missing_q <= 1'b0;
      ext_err_q     <= 1'b0;
      ext_rsvd_q    <= 1'b0;
      ext_align_q   <= 1'b0;
    end else if (pair_q == P_ASK && ext_rsp_valid) begin
      take_q        <= ext_rsp.way == MEL_EXT_TAKE;
      take_idx_q    <= job_idx_t'(ext_rsp.job);
      ext_missing_q <= ext_rsp.way == MEL_EXT_MISSING;
    end else if (pair_q == P_WAIT && ext_arrived) begin
      ext_err_q   <= take_q ? desc_err[take_idx_q] : ext_err[held_idx_q];
      ext_rsvd_q  <= ext_rsvd(ext_seen);
      ext_align_q <= ext_misaligned(ext_seen);
    end
  end

  // admission on the profile answer of this cycle
  assign adm_fire      = held_q && lookup_push_ready && pair_q inside {P_NONE, P_DONE};
  assign adm_idx       = held_idx_q;
  assign adm_ctx       = held_ctx_q;
  assign prof_acq_slot = held_slot_q;

  always_comb begin
    adm_code         = held_code_q;
    adm_needs_lookup = 1'b0;
    adm_acquire      = 1'b0;
    adm_global       = 1'b0;
    adm_aborts       = 1'b0;
    if (!held_posted_q) begin
      if (held_desc_err_q) begin
        adm_code = MEL_ERR_DESC_READ;
      end else if (halted_now) begin
        adm_code = MEL_ERR_SQ_HALTED;
      end else if (held_pair_q && ext_err_q) begin
        adm_code = MEL_ERR_DESC_READ;
      end else if (held_pair_q && (ext_missing_q || ext_rsvd_q)) begin
        adm_code = MEL_ERR_BAD_DESC;
      end else if (held_pair_q && ext_align_q && held_code_q == MEL_ERR_OK) begin
        adm_code = MEL_ERR_BAD_ALIGN;
      end else if (!held_cmd_q && held_code_q == MEL_ERR_OK && !prof_acq.committed) begin
        adm_code = MEL_ERR_BAD_PROFILE;
      end else if (!held_cmd_q && held_code_q == MEL_ERR_OK &&
                   held_pair_q != (prof_acq.params.fp8_in || prof_acq.params.fp8_out)) begin
        adm_code = MEL_ERR_BAD_DESC;
      end
    end
    if (held_cmd_q && !held_desc_err_q) begin
      if (adm_code == MEL_ERR_OK) begin
        adm_global       = held_global_q;
        adm_needs_lookup = !held_global_q;
        adm_aborts       = held_aborts_q;
      end
    end else begin
      adm_needs_lookup = adm_code == MEL_ERR_OK;
      adm_acquire      = adm_code == MEL_ERR_OK;
    end
  end

  // lookups leave through a small queue so that the request is held stable
  lookup_t lookup_push;

  assign prof_acq_valid  = adm_fire && adm_acquire;
  assign lookup_push.ctx = held_ctx_q[MEL_CTX_W-1:0];
  assign lookup_push.job = MEL_JOB_W'(held_idx_q);

  mel_fifo #(
      .T    (lookup_t),
      .DEPTH(2)
  ) u_lookup (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(adm_fire && adm_needs_lookup),
      .push_ready(lookup_push_ready),
      .push_data (lookup_push),
      .pop_valid (ctx_lookup_valid),
      .pop_ready (ctx_lookup_ready),
      .pop_data  (ctx_lookup),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic

  // The taken slot is a younger entry of the same ring that leaves without a record. It is
  // checked a cycle after the answer, because an entry allocated in the cycle of the answer
  // holds its allocation only from the next edge.
  a_take_same_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      ext_req_valid && ext_rsp_valid && ext_rsp.way == MEL_EXT_TAKE |=>
      alloc_q[take_idx_q].sq == held_sq_q && !alloc_q[take_idx_q].is_cmd &&
      take_idx_q != held_idx_q)
  else
    $error(
        "mel_sched_admit: entry %0d taken as the extension of entry %0d", take_idx_q, held_idx_q
    );

  a_absorbed_not_admitted :
  assert property (@(posedge clk) disable iff (!rst_n) adm_fire |-> !absorbed_vec_q[held_idx_q])
  else $error("mel_sched_admit: entry %0d admitted after it was taken over", held_idx_q);

  a_one_ask :
  assert property (@(posedge clk) disable iff (!rst_n) ext_req_valid |=> !ext_req_valid)
  else $error("mel_sched_admit: extension of entry %0d asked twice", held_idx_q);

  c_stray_extension :
  cover property (@(posedge clk) rst_n && held_load && head_cmd && !head_alloc.is_cmd &&
                  head_alloc.cmd.op == mel_cmd_op_e'(MEL_OPCODE_EXT));

  c_profile_mismatch :
  cover property (@(posedge clk) rst_n && adm_fire && !held_cmd_q && held_pair_q &&
                  held_code_q == MEL_ERR_OK && adm_code == MEL_ERR_BAD_DESC && !ext_rsvd_q &&
                  !ext_missing_q);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

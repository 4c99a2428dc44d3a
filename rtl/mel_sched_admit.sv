module mel_sched_admit
  import mel_pkg::*;
#(
    parameter mel_cfg_t CFG = MEL_CFG_DEFAULT,
    parameter type alloc_t = mel_alloc_t
) (
    /* verilator lint_off UNUSEDSIGNAL */  // descriptor and command are read in parts
    input  alloc_t                     alloc,
    input  mel_desc_t                  desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       desc_err,
    input  logic      [MEL_NUM_SQ-1:0] sq_halted,
    input  logic                       committed,
    output mel_err_e                   code,
    output logic                       needs_lookup,
    output logic                       acquire,
    output logic                       fence_all,
    output logic                       aborts,
    output logic      [          15:0] ctx
);

  /* verilator lint_off UNUSEDSIGNAL */  // descriptor and command are read in parts
  function automatic mel_err_e check_desc(input mel_desc_t d);
    logic [5:0] align_bits;
    logic [6:0] head_end;
    align_bits = d.q_addr[5:0] | d.k_addr[5:0] | d.v_addr[5:0] | d.g_addr[5:0] | d.o_addr[5:0] |
        d.head_stride[5:0] | d.token_stride[5:0];
    head_end = 7'(d.head0) + 7'(d.head_count);
    if (d.rsvd0 != '0 || d.rsvd1a != '0 || d.rsvd1b != '0 || d.rsvd1c != '0 || d.rsvd3 != '0) begin
      return MEL_ERR_BAD_DESC;
    end else if (32'(d.ctx) >= CFG.num_ctx) begin
      return MEL_ERR_BAD_CTX;
    end else if (d.head_count == '0 || head_end > 7'(MEL_MAX_HEADS)) begin
      return MEL_ERR_BAD_HEADS;
    end else if (d.tokens == '0 || 32'(d.tokens) > MEL_MAX_TOKENS) begin
      return MEL_ERR_BAD_TOKENS;
    end else if (align_bits != '0) begin
      return MEL_ERR_BAD_ALIGN;
    end
    return MEL_ERR_OK;
  endfunction

  function automatic mel_err_e check_cmd(input mel_cmd_t c);
    logic known;
    known = c.op inside {MEL_CMD_RESET, MEL_CMD_DELETE, MEL_CMD_SUSPEND, MEL_CMD_RESUME,
                         MEL_CMD_MIGRATE, MEL_CMD_INVALIDATE};
    if (!known) begin
      return MEL_ERR_BAD_CMD;
    end else if (c.op == MEL_CMD_RESET &&
                 (c.head_count == '0 || 32'(c.head_count) > MEL_MAX_HEADS)) begin
      return MEL_ERR_BAD_CMD;
    end else if (!(c.op == MEL_CMD_INVALIDATE && c.all) && 32'(c.ctx) >= CFG.num_ctx) begin
      return MEL_ERR_BAD_CTX;
    end
    return MEL_ERR_OK;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign ctx = alloc.is_cmd ? alloc.cmd.ctx : desc.ctx;

  always_comb begin
    code         = MEL_ERR_OK;
    needs_lookup = 1'b0;
    acquire      = 1'b0;
    fence_all    = 1'b0;
    aborts       = 1'b0;
    if (alloc.is_cmd) begin
      code = check_cmd(alloc.cmd);
      if (code == MEL_ERR_OK) begin
        fence_all = alloc.cmd.op == MEL_CMD_INVALIDATE && alloc.cmd.all;
        needs_lookup = !fence_all;
        aborts = alloc.cmd.op inside {MEL_CMD_RESET, MEL_CMD_DELETE};
      end
    end else if (desc_err) begin
      code = MEL_ERR_DESC_READ;
    end else if (sq_halted[alloc.sq]) begin
      code = MEL_ERR_SQ_HALTED;
    end else begin
      code = check_desc(desc);
      if (code == MEL_ERR_OK && !committed) begin
        code = MEL_ERR_BAD_PROFILE;
      end
      needs_lookup = code == MEL_ERR_OK;
      acquire      = code == MEL_ERR_OK;
    end
  end

endmodule

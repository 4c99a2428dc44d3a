module mel_sched_start
  import mel_pkg::*;
#(
    parameter type alloc_t = mel_alloc_t
) (
    /* verilator lint_off UNUSEDSIGNAL */  // descriptor, command and fields are read in parts
    input  alloc_t          alloc,
    input  mel_desc_t       desc,
    input  mel_ctx_fields_t fields,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            prof_dim128,
    output mel_err_e        code,
    output mel_ctx_fields_t new_fields,
    output mel_ctxu_op_e    op
);

  /* verilator lint_off UNUSEDSIGNAL */  // descriptor and fields are read in parts
  function automatic mel_err_e check_ctx(input mel_ctx_fields_t f, input mel_desc_t d,
                                         input logic profile_dim128);
    if (f.state == MEL_CTX_INVALID) begin
      return MEL_ERR_CTX_INVALID;
    end else if (f.state == MEL_CTX_SUSPENDED) begin
      return MEL_ERR_CTX_SUSPENDED;
    end else if (f.state == MEL_CTX_FAULTED) begin
      return MEL_ERR_CTX_FAULTED;
    end else if (7'(d.head0) + 7'(d.head_count) > 7'(f.head_count)) begin
      return MEL_ERR_HEAD_RANGE;
    end else if (profile_dim128 != f.dim128) begin
      return MEL_ERR_DIM_MISMATCH;
    end
    return MEL_ERR_OK;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    code       = MEL_ERR_OK;
    new_fields = fields;
    op         = MEL_CTXU_WRITE;
    if (!alloc.is_cmd) begin
      code = check_ctx(fields, desc, prof_dim128);
    end else begin
      unique case (alloc.cmd.op)
        MEL_CMD_RESUME:  new_fields.state = MEL_CTX_ACTIVE;
        MEL_CMD_SUSPEND: new_fields.state = MEL_CTX_SUSPENDED;
        MEL_CMD_DELETE:  new_fields.state = MEL_CTX_INVALID;
        MEL_CMD_RESET: begin
          if (alloc.cmd.new_areas) begin
            new_fields.area_a = alloc.cmd.area_a;
            new_fields.area_b = alloc.cmd.area_b;
          end
          new_fields.select       = '0;
          new_fields.fresh        = '1;
          new_fields.state        = MEL_CTX_ACTIVE;
          new_fields.head_count   = alloc.cmd.head_count;
          new_fields.dim128       = alloc.cmd.dim128;
          new_fields.fault_code   = '0;
          new_fields.host_tag     = alloc.cmd.tag;
          new_fields.commit_count = '0;
        end
        // the new areas go in only after the copies, so the old ones are kept here
        MEL_CMD_MIGRATE: ;
        default:         op = alloc.cmd.all ? MEL_CTXU_REFILL_ALL : MEL_CTXU_REFILL;
      endcase
      // suspend needs an active context, resume a suspended or faulted one
      if (alloc.cmd.op inside {MEL_CMD_RESUME, MEL_CMD_SUSPEND, MEL_CMD_MIGRATE} &&
          fields.state == MEL_CTX_INVALID) begin
        code = MEL_ERR_CTX_INVALID;
      end else if (alloc.cmd.op == MEL_CMD_SUSPEND && fields.state == MEL_CTX_SUSPENDED) begin
        code = MEL_ERR_CTX_SUSPENDED;
      end else if (alloc.cmd.op == MEL_CMD_SUSPEND && fields.state == MEL_CTX_FAULTED) begin
        code = MEL_ERR_CTX_FAULTED;
      end else if (alloc.cmd.op == MEL_CMD_RESUME && fields.state == MEL_CTX_ACTIVE) begin
        code = MEL_ERR_CTX_INVALID;
      end
    end
  end

endmodule

/* verilator lint_off UNUSEDSIGNAL */
module mel_cover_ctx
  import mel_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic apply_valid,
    input mel_ctxu_op_e apply_op,
    input mel_ctx_fields_t apply_base,
    input mel_ctx_fields_t apply_new_fields
);

  c_ctx_ahead_shortens :
  cover property (@(posedge clk) rst_n && apply_valid && apply_op == MEL_CTXU_AHEAD &&
                  apply_new_fields.run != apply_base.run);

endmodule

bind mel_ctx mel_cover_ctx u_cover_ctx (.*);

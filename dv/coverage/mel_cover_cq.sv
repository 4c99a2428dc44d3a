/* verilator lint_off UNUSEDSIGNAL */
module mel_cover_cq
  import mel_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [MEL_NUM_CQ-1:0] publish,
    input logic [MEL_NUM_CQ-1:0] done_hit,
    input logic [MEL_NUM_CQ-1:0] restart,
    input logic [MEL_NUM_CQ-1:0] fault_flag,
    input logic [MEL_NUM_CQ-1:0] credit_ok,
    input logic [MEL_NUM_CQ-1:0] claim_hit,
    input logic [MEL_RING_W-1:0] tail[MEL_NUM_CQ],
    input logic [MEL_RING_W-1:0] mask[MEL_NUM_CQ],
    input mel_rec_done_t rec_done
);

  logic tail_wraps;
  logic ring_full;

  always_comb begin
    tail_wraps = 1'b0;
    ring_full  = 1'b0;
    for (int n = 0; n < MEL_NUM_CQ; n++) begin
      tail_wraps |= publish[n] && tail[n] == mask[n];
      ring_full |= !credit_ok[n] && !fault_flag[n] && mask[n] != '0;
    end
  end

  c_cq_tail_wraps :
  cover property (@(posedge clk) rst_n && tail_wraps);

  c_cq_no_credit :
  cover property (@(posedge clk) rst_n && ring_full);

  c_cq_halts :
  cover property (@(posedge clk) rst_n && |(done_hit & ~fault_flag) && rec_done.err);

  c_cq_drops :
  cover property (@(posedge clk) rst_n && |done_hit && rec_done.dropped);

  c_cq_restarts :
  cover property (@(posedge clk) rst_n && |(restart & fault_flag));

endmodule

bind mel_csr_cq mel_cover_cq u_cover_cq (.*);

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

// The pair covers bind to the fetch, which every build of the completion rings holds, and stay
// in this file because the coverage run takes one cover file per unit.
/* verilator lint_off DECLFILENAME */
module mel_cover_pair
  import mel_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic quiesce,
    input logic enable,
    input logic ext_req_valid,
    input mel_ext_req_t ext_req,
    input mel_ext_rsp_t ext_rsp,
    input logic ext_cancel,
    input logic [MEL_NUM_SQ-1:0] ext_read,
    input logic [MEL_NUM_SQ-1:0] credit_ready,
    input logic [MEL_RING_W-1:0] mask[MEL_NUM_SQ]
);

  logic pair_wraps;

  assign pair_wraps = ext_req_valid && ext_rsp.way != MEL_EXT_MISSING &&
      ext_req.sq_index == mask[ext_req.sq];

  c_pair_wraps :
  cover property (@(posedge clk) rst_n && pair_wraps);

  c_pair_take_over :
  cover property (@(posedge clk) rst_n && ext_req_valid && ext_rsp.way == MEL_EXT_TAKE);

  c_pair_offer_withdrawn :
  cover property (@(posedge clk) rst_n && ext_cancel);

  c_pair_read_quiesced :
  cover property (@(posedge clk) rst_n && ext_read != '0 && (quiesce || !enable));

  c_pair_read_no_credit :
  cover property (@(posedge clk) rst_n && ext_read != '0 && !credit_ready[ext_req.sq]);

  c_pair_half_published :
  cover property (@(posedge clk) rst_n && ext_req_valid && ext_rsp.way == MEL_EXT_MISSING);

endmodule

bind mel_csr_fetch mel_cover_pair u_cover_pair (.*);

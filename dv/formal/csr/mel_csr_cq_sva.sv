/* verilator lint_off UNUSEDSIGNAL */  // a monitor takes whole port structs and uses a few fields
module mel_csr_cq_sva
  import mel_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [MEL_AXIL_ADDR_W-1:0] reg_addr,
    input logic [MEL_AXIL_DATA_W-1:0] reg_rdata,
    input logic reg_wr_valid,
    input logic [MEL_AXIL_DATA_W-1:0] reg_wr_data,
    input logic claim_valid,
    input logic [1:0] claim_cq,
    input logic [1:0] credit_return[MEL_NUM_CQ],
    input logic [MEL_NUM_CQ-1:0] credit_ok,
    input logic [MEL_NUM_CQ-1:0] faulted,
    input mel_cq_slot_t cq_slot[MEL_NUM_CQ],
    input logic cq_take_valid,
    input logic [1:0] cq_take,
    input logic rec_done_valid,
    input mel_rec_done_t rec_done
);

  localparam int unsigned Rings = MEL_NUM_CQ;
  localparam int unsigned IndexW = MEL_RING_W;

  logic [IndexW-1:0] mask[Rings];
  logic [IndexW-1:0] tail[Rings];
  logic [IndexW-1:0] head[Rings];
  logic [3:0] credits[Rings];
  logic [3:0] in_flight[Rings];
  logic [Rings-1:0] halted;
  logic [Rings-1:0] clear_asked;
  logic [Rings-1:0] used;
  logic [IndexW-1:0] next_slot[Rings];
  logic [Rings-1:0] credit_free;
  logic tail_read;
  logic [1:0] read_ring;

  mel_csr_cq_track track (
      .clk(clk),
      .rst_n(rst_n),
      .reg_addr(reg_addr),
      .reg_wr_valid(reg_wr_valid),
      .reg_wr_data(reg_wr_data),
      .claim_valid(claim_valid),
      .claim_cq(claim_cq),
      .credit_return(credit_return),
      .cq_take_valid(cq_take_valid),
      .cq_take(cq_take),
      .rec_done_valid(rec_done_valid),
      .rec_done(rec_done),
      .mask(mask),
      .tail(tail),
      .head(head),
      .credits(credits),
      .in_flight(in_flight),
      .halted(halted),
      .clear_asked(clear_asked),
      .used(used),
      .next_slot(next_slot),
      .credit_free(credit_free),
      .tail_read(tail_read),
      .read_ring(read_ring)
  );

  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic
  for (genvar n = 0; n < Rings; n++) begin : g_ring
    a_take_next_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        cq_take_valid && cq_take == 2'(n) |-> cq_slot[n].index == next_slot[n])
    else $error("mel_csr_cq_sva: ring %0d record took slot %0d, expected %0d", n,
                cq_slot[n].index, next_slot[n]);

    a_credit_exact :
    assert property (@(posedge clk) disable iff (!rst_n) credit_ok[n] == credit_free[n])
    else $error("mel_csr_cq_sva: ring %0d credit %0b with %0d claims, tail %0d, head %0d", n,
                credit_ok[n], credits[n], tail[n], head[n]);

    a_halt_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        faulted[n] == halted[n] && cq_slot[n].halted == halted[n])
    else $error("mel_csr_cq_sva: ring %0d halt flag %0b, expected %0b", n, faulted[n], halted[n]);
  end

  a_tail_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      tail_read |-> reg_rdata[IndexW-1:0] == tail[read_ring])
  else $error("mel_csr_cq_sva: ring %0d tail %0d, expected %0d", read_ring,
              reg_rdata[IndexW-1:0], tail[read_ring]);
  /* verilator lint_on SYNCASYNCNET */

  c_restart :
  cover property (@(posedge clk) disable iff (!rst_n) halted[0] ##1 !halted[0]);

endmodule

bind mel_csr_cq mel_csr_cq_sva u_cq_sva (.*);

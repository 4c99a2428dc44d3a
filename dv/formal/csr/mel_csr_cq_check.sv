/* verilator lint_off UNUSEDSIGNAL */  // a checker takes whole port structs and uses a few fields
/* verilator lint_off SYNCASYNCNET */  // rst_n also gates the checks, which is no logic
module mel_csr_cq_check
  import mel_pkg::*;
#(
    parameter int unsigned JOBS = 3,
    parameter int unsigned CLAIM_W = 3
) (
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
    input logic [MEL_NUM_CQ-1:0] credit_ready,
    input logic [MEL_NUM_CQ-1:0] faulted,
    input mel_cq_slot_t cq_slot[MEL_NUM_CQ],
    input logic cq_take_valid,
    input logic [1:0] cq_take,
    input logic rec_done_valid,
    input mel_rec_done_t rec_done,
    // state, for the lemmas only
    input logic [MEL_RING_W-1:0] tail[MEL_NUM_CQ],
    input logic [MEL_RING_W-1:0] head[MEL_NUM_CQ],
    input logic [MEL_RING_W-1:0] wptr[MEL_NUM_CQ],
    input logic [MEL_RING_W-1:0] mask[MEL_NUM_CQ],
    input logic [CLAIM_W-1:0] claims[MEL_NUM_CQ],
    input logic [CLAIM_W-1:0] inflight[MEL_NUM_CQ],
    input logic [MEL_NUM_CQ-1:0] fault_flag,
    input logic clear_pending[MEL_NUM_CQ]
);

  localparam int unsigned Rings = MEL_NUM_CQ;
  localparam int unsigned IndexW = MEL_RING_W;

  logic [IndexW-1:0] model_mask[Rings];
  logic [IndexW-1:0] model_tail[Rings];
  logic [IndexW-1:0] model_head[Rings];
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
      .mask(model_mask),
      .tail(model_tail),
      .head(model_head),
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

  // The fetch claims only with a credit, the record writer takes a slot for a claimed job and
  // reports every record once and in take order, and the host moves the head over published
  // records only. A ring is sized before its first claim.
  logic [5:0] total_credits;
  logic [1:0] write_ring;
  logic [4:0] write_offset;
  logic region_write;

  assign total_credits = 6'(credits[0]) + 6'(credits[1]) + 6'(credits[2]) + 6'(credits[3]);
  assign write_ring = reg_addr[6:5];
  assign write_offset = {reg_addr[4:2], 2'b00};
  assign region_write = reg_wr_valid && reg_addr[MEL_AXIL_ADDR_W-1:7] == 9'h004;

  always_comb begin
    if (rst_n) begin
      if (claim_valid) begin
        assume (credit_ok[claim_cq] && int'(total_credits) < JOBS);
      end
      if (cq_take_valid) begin
        assume (!halted[cq_take] && credits[cq_take] > in_flight[cq_take]);
      end
      if (rec_done_valid) begin
        assume (rec_done.dropped ? (halted[rec_done.cq] && !rec_done.err &&
                                    credits[rec_done.cq] > in_flight[rec_done.cq])
                                 : in_flight[rec_done.cq] != '0);
      end
      if (region_write && write_offset == 5'h08) begin
        assume (!used[write_ring] && !(claim_valid && claim_cq == write_ring));
      end
      // a pair returns the credit of an entry that will take no slot
      for (int n = 0; n < Rings; n++) begin
        assume (32'(credit_return[n]) + 32'(in_flight[n]) +
                32'(cq_take_valid && int'(cq_take) == n) +
                32'(rec_done_valid && rec_done.dropped && int'(rec_done.cq) == n)
                <= 32'(credits[n]));
      end
      if (region_write && write_offset == 5'h10) begin
        assume ((reg_wr_data[IndexW-1:0] & ~model_mask[write_ring]) == '0 &&
                ((reg_wr_data[IndexW-1:0] - model_head[write_ring]) & model_mask[write_ring]) <=
                ((model_tail[write_ring] - model_head[write_ring]) & model_mask[write_ring]));
      end
    end
  end

  // registered credit, from the head that the written value leaves
  logic [Rings-1:0] credit_expect;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_expect <= '0;
    end else begin
      for (int n = 0; n < Rings; n++) begin
        logic ring_hit;
        logic [IndexW-1:0] head_after;
        ring_hit = region_write && int'(write_ring) == n;
        head_after = (ring_hit && write_offset == 5'h10) ? reg_wr_data[IndexW-1:0] : model_head[n];
        credit_expect[n] <= 32'((model_tail[n] - head_after) & model_mask[n]) + 32'(credits[n])
            < 32'(model_mask[n]) && !(claim_valid && int'(claim_cq) == n)
            && !(ring_hit && write_offset == 5'h08);
      end
    end
  end

  // properties at the ports
  logic slot_wrong;
  logic credit_wrong;
  logic halt_wrong;
  logic copy_wrong;
  logic range_wrong;
  logic wptr_wrong;
  logic fresh_wrong;
  logic room_wrong;

  always_comb begin
    slot_wrong   = 1'b0;
    credit_wrong = 1'b0;
    halt_wrong   = 1'b0;
    copy_wrong   = 1'b0;
    range_wrong  = 1'b0;
    wptr_wrong   = 1'b0;
    fresh_wrong  = 1'b0;
    room_wrong   = 1'b0;
    for (int n = 0; n < Rings; n++) begin
      if (cq_take_valid && int'(cq_take) == n && cq_slot[n].index != next_slot[n]) begin
        slot_wrong = 1'b1;
      end
      if (credit_ok[n] != credit_free[n]) begin
        credit_wrong = 1'b1;
      end
      if (faulted[n] != halted[n] || cq_slot[n].halted != halted[n]) begin
        halt_wrong = 1'b1;
      end

      // lemmas that make the properties inductive
      if (tail[n] != model_tail[n] || head[n] != model_head[n] || mask[n] != model_mask[n]
          || 4'(claims[n]) != credits[n] || 4'(inflight[n]) != in_flight[n]
          || fault_flag[n] != halted[n] || clear_pending[n] != clear_asked[n]) begin
        copy_wrong = 1'b1;
      end
      if (in_flight[n] > credits[n] || (tail[n] & ~mask[n]) != '0 || (head[n] & ~mask[n]) != '0
          || (wptr[n] & ~mask[n]) != '0 || (clear_asked[n] && !halted[n])) begin
        range_wrong = 1'b1;
      end
      if (!halted[n] && wptr[n] != next_slot[n]) begin
        wptr_wrong = 1'b1;
      end
      if (!used[n] && (tail[n] != '0 || head[n] != '0 || wptr[n] != '0 || credits[n] != '0)) begin
        fresh_wrong = 1'b1;
      end
      if (32'((tail[n] - head[n]) & mask[n]) + 32'(credits[n]) > 32'(mask[n])) begin
        room_wrong = 1'b1;
      end
    end
  end

  a_take_next_slot :
  assert property (@(posedge clk) !rst_n || !slot_wrong);

  a_credit_exact :
  assert property (@(posedge clk) !rst_n || !credit_wrong);

  a_credit_ready :
  assert property (@(posedge clk) !rst_n || credit_ready == credit_expect);

  a_tail_in_order :
  assert property (@(posedge clk) !rst_n || !tail_read ||
                   reg_rdata[IndexW-1:0] == model_tail[read_ring]);

  a_halt_state :
  assert property (@(posedge clk) !rst_n || !halt_wrong);

  a_state_copy :
  assert property (@(posedge clk) !rst_n || !copy_wrong);

  a_state_range :
  assert property (@(posedge clk) !rst_n || (!range_wrong && int'(total_credits) <= JOBS));

  a_state_wptr :
  assert property (@(posedge clk) !rst_n || !wptr_wrong);

  a_state_fresh :
  assert property (@(posedge clk) !rst_n || !fresh_wrong);

  a_state_room :
  assert property (@(posedge clk) !rst_n || !room_wrong);

  // covers
  logic halted_last;

  always_ff @(posedge clk) begin
    halted_last <= halted[1];
  end

  c_ring_wraps :
  cover property (@(posedge clk) rst_n && model_mask[0] == 12'd3 && model_tail[0] == 12'd3
                  && credits[0] == 4'd2 && cq_take_valid && cq_take == 2'd0);

  c_credit_returned :
  cover property (@(posedge clk) rst_n && credit_return[2] != '0 && cq_take_valid &&
                  cq_take == 2'd2);

  c_restart :
  cover property (@(posedge clk) rst_n && model_tail[1] != '0 && halted_last && !halted[1]);

endmodule

bind mel_csr_cq mel_csr_cq_check #(
    .JOBS(CFG.num_jobs),
    .CLAIM_W(ClaimW)
) u_cq_check (
    .*
);

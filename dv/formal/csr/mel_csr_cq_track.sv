/* verilator lint_off UNUSEDSIGNAL */  // a monitor takes whole port structs and uses a few fields
module mel_csr_cq_track
  import mel_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [MEL_AXIL_ADDR_W-1:0] reg_addr,
    input logic reg_wr_valid,
    input logic [MEL_AXIL_DATA_W-1:0] reg_wr_data,
    input logic claim_valid,
    input logic [1:0] claim_cq,
    input logic [1:0] credit_return[MEL_NUM_CQ],
    input logic cq_take_valid,
    input logic [1:0] cq_take,
    input logic rec_done_valid,
    input mel_rec_done_t rec_done,
    output logic [MEL_RING_W-1:0] mask[MEL_NUM_CQ],
    output logic [MEL_RING_W-1:0] tail[MEL_NUM_CQ],
    output logic [MEL_RING_W-1:0] head[MEL_NUM_CQ],
    output logic [3:0] credits[MEL_NUM_CQ],
    output logic [3:0] in_flight[MEL_NUM_CQ],
    output logic [MEL_NUM_CQ-1:0] halted,
    output logic [MEL_NUM_CQ-1:0] clear_asked,
    output logic [MEL_NUM_CQ-1:0] used,
    output logic [MEL_RING_W-1:0] next_slot[MEL_NUM_CQ],
    output logic [MEL_NUM_CQ-1:0] credit_free,
    output logic tail_read,
    output logic [1:0] read_ring
);

  localparam int unsigned Rings = MEL_NUM_CQ;
  localparam int unsigned IndexW = MEL_RING_W;

  // completion ring registers, 32 bytes per ring from 0x200
  logic in_region;
  logic [4:0] offset;
  logic [Rings-1:0] size_write;
  logic [Rings-1:0] head_write;
  logic [Rings-1:0] clear_write;

  assign in_region = reg_addr[MEL_AXIL_ADDR_W-1:7] == 9'h004;
  assign read_ring = reg_addr[6:5];
  assign offset = {reg_addr[4:2], 2'b00};
  assign tail_read = in_region && offset == 5'h0C;

  always_comb begin
    for (int n = 0; n < Rings; n++) begin
      logic hit;
      hit = reg_wr_valid && in_region && int'(reg_addr[6:5]) == n;
      size_write[n] = hit && offset == 5'h08;
      head_write[n] = hit && offset == 5'h10;
      clear_write[n] = hit && offset == 5'h1C && reg_wr_data[0];
    end
  end

  // ring model
  logic [Rings-1:0] take;
  logic [Rings-1:0] done;
  logic [Rings-1:0] written;
  logic [Rings-1:0] publish;
  logic [Rings-1:0] restart;

  always_comb begin
    for (int n = 0; n < Rings; n++) begin
      take[n] = cq_take_valid && int'(cq_take) == n;
      done[n] = rec_done_valid && int'(rec_done.cq) == n;
      written[n] = done[n] && !rec_done.dropped;
      publish[n] = written[n] && !rec_done.err && !halted[n];
      restart[n] = clear_asked[n] && in_flight[n] == '0;
      next_slot[n] = (tail[n] + IndexW'(in_flight[n])) & mask[n];
      credit_free[n] = 32'((tail[n] - head[n]) & mask[n]) + 32'(credits[n]) < 32'(mask[n]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < Rings; n++) begin
        mask[n] <= '0;
        tail[n] <= '0;
        head[n] <= '0;
        credits[n] <= '0;
        in_flight[n] <= '0;
      end
      halted <= '0;
      used <= '0;
      clear_asked <= '0;
    end else begin
      for (int n = 0; n < Rings; n++) begin
        if (size_write[n]) begin
          mask[n] <= (reg_wr_data[3:0] > 4'd12) ? '1 : IndexW'((1 << reg_wr_data[3:0]) - 1);
        end
        if (head_write[n]) begin
          head[n] <= reg_wr_data[IndexW-1:0];
        end
        if (claim_valid && int'(claim_cq) == n) begin
          used[n] <= 1'b1;
        end
        credits[n] <= credits[n] + 4'(claim_valid && int'(claim_cq) == n) - 4'(done[n]) -
            4'(credit_return[n]);
        in_flight[n] <= in_flight[n] + 4'(take[n]) - 4'(written[n]);
        if (publish[n]) begin
          tail[n] <= (tail[n] + 1'b1) & mask[n];
        end

        // a failed record write halts the ring until the host clears it with nothing in flight
        if (written[n] && rec_done.err) begin
          halted[n] <= 1'b1;
        end
        if (clear_write[n] && halted[n]) begin
          clear_asked[n] <= 1'b1;
        end
        if (restart[n]) begin
          halted[n] <= 1'b0;
          clear_asked[n] <= 1'b0;
        end
      end
    end
  end

endmodule

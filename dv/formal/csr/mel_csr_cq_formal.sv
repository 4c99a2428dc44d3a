/* verilator lint_off UNUSEDSIGNAL */  // outputs that no property reads are left open
/* verilator lint_off PROCASSINIT */  // the start flag needs a known first value, which a proof may assume
module mel_csr_cq_formal
  import mel_pkg::*;
#(
    parameter int unsigned JOBS = 3
) (
    input logic clk,
    input logic rst_n,
    input logic [MEL_AXIL_ADDR_W-1:0] reg_addr,
    input logic reg_wr_valid,
    input logic [MEL_AXIL_DATA_W-1:0] reg_wr_data,
    input logic claim_valid,
    input logic [1:0] claim_cq,
    input logic cq_take_valid,
    input logic [1:0] cq_take,
    input logic rec_done_valid,
    input mel_rec_done_t rec_done,
    input logic fatal
);

  localparam mel_cfg_t Cfg = '{num_ctx: 4096, num_pages: 8, num_jobs: JOBS};
  localparam int unsigned Rings = MEL_NUM_CQ;

  logic [MEL_AXIL_DATA_W-1:0] reg_rdata;
  logic [Rings-1:0] credit_ok;
  logic [Rings-1:0] faulted;
  mel_cq_slot_t cq_slot[Rings];
  logic [Rings-1:0] irq;

  mel_csr_cq #(
      .CFG(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_addr(reg_addr),
      .reg_rdata(reg_rdata),
      .reg_wr_valid(reg_wr_valid),
      .reg_wr_data(reg_wr_data),
      .claim_valid(claim_valid),
      .claim_cq(claim_cq),
      .credit_ok(credit_ok),
      .faulted(faulted),
      .cq_slot(cq_slot),
      .cq_take_valid(cq_take_valid),
      .cq_take(cq_take),
      .rec_done_valid(rec_done_valid),
      .rec_done(rec_done),
      .fatal(fatal),
      .irq(irq)
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

endmodule

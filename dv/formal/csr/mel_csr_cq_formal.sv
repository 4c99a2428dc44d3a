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
    input logic [MEL_AXIL_DATA_W-1:0] reg_wr_bytes,
    input logic [3:0] reg_wr_strb,
    input logic claim_valid,
    input logic [1:0] claim_cq,
    input logic [MEL_NUM_CQ-1:0][1:0] credit_back,
    input logic cq_take_valid,
    input logic [1:0] cq_take,
    input logic rec_done_valid,
    input mel_rec_done_t rec_done,
    input logic fatal
);

  localparam mel_cfg_t Cfg = '{num_ctx: 4096, num_pages: 8, num_jobs: JOBS, ring_slots: 10};
  localparam int unsigned Rings = MEL_NUM_CQ;

  logic [MEL_AXIL_DATA_W-1:0] reg_rdata;
  logic [MEL_AXIL_DATA_W-1:0] strb_mask;
  logic [MEL_AXIL_DATA_W-1:0] reg_wr_data;
  logic [Rings-1:0] credit_ok;
  logic [Rings-1:0] credit_ready;
  logic [Rings-1:0] faulted;
  mel_cq_slot_t cq_slot[Rings];
  logic [Rings-1:0] irq;
  logic [1:0] credit_return[Rings];

  always_comb begin
    for (int n = 0; n < Rings; n++) begin
      credit_return[n] = credit_back[n];
    end
  end

  // written value merged with the register read, as the register file does
  assign strb_mask = {
    {8{reg_wr_strb[3]}}, {8{reg_wr_strb[2]}}, {8{reg_wr_strb[1]}}, {8{reg_wr_strb[0]}}
  };
  assign reg_wr_data = (reg_rdata & ~strb_mask) | (reg_wr_bytes & strb_mask);

  mel_csr_cq #(
      .CFG(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_addr(reg_addr),
      .reg_rdata(reg_rdata),
      .reg_wr_valid(reg_wr_valid),
      .reg_wr_data(reg_wr_data),
      .reg_wr_head(reg_wr_bytes[MEL_RING_W-1:0]),
      .reg_wr_head_mask(strb_mask[MEL_RING_W-1:0]),
      .claim_valid(claim_valid),
      .claim_cq(claim_cq),
      .credit_return(credit_return),
      .credit_ok(credit_ok),
      .credit_ready(credit_ready),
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

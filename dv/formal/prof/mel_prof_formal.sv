/* verilator lint_off UNUSEDSIGNAL */  // outputs that no property reads are left open
/* verilator lint_off PROCASSINIT */  // the start flag needs a known first value, which a proof may assume
module mel_prof_formal
  import mel_pkg::*;
#(
    parameter int unsigned JOBS = 3
) (
    input logic clk,
    input logic rst_n,
    input logic profw_valid,
    input mel_profw_t profw,
    input logic commit_valid,
    input logic [MEL_SLOT_W-1:0] commit_slot,
    input logic acq_valid,
    input logic [MEL_SLOT_W-1:0] acq_slot,
    input logic rel_valid,
    input logic [MEL_BUF_W-1:0] rel_buf,
    input logic tbl_rd_valid,
    input logic [MEL_BUF_W-1:0] tbl_rd_buf,
    input logic [5:0] tbl_rd_seg
);

  localparam mel_cfg_t Cfg = '{num_ctx: 4096, num_pages: 8, num_jobs: JOBS, ring_slots: 10};

  mel_prof_status_t status[MEL_NUM_SLOTS];
  mel_prof_params_t staging[MEL_NUM_SLOTS];
  mel_prof_acq_t acq;
  mel_prof_params_t params[MEL_NUM_BUFS];
  logic [95:0] tbl_rd_data;

  mel_prof #(
      .CFG(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .profw_valid(profw_valid),
      .profw(profw),
      .commit_valid(commit_valid),
      .commit_slot(commit_slot),
      .status(status),
      .staging(staging),
      .acq_valid(acq_valid),
      .acq_slot(acq_slot),
      .acq(acq),
      .rel_valid(rel_valid),
      .rel_buf(rel_buf),
      .params(params),
      .tbl_rd_valid(tbl_rd_valid),
      .tbl_rd_buf(tbl_rd_buf),
      .tbl_rd_seg(tbl_rd_seg),
      .tbl_rd_data(tbl_rd_data)
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  logic commit_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_last <= 1'b0;
    end else begin
      commit_last <= commit_valid;
    end
  end

  // environment
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    // the register path takes at least two cycles per write
    if (rst_n && commit_last) begin
      assume (!commit_valid);
    end
  end

  c_two_commits_held :
  cover property (@(posedge clk) rst_n && status[0].pending && status[0].old_count != '0
                  && status[0].superseded != '0);

endmodule

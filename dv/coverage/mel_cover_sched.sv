/* verilator lint_off UNUSEDSIGNAL */
module mel_cover_sched
  import mel_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctxu_valid,
    input logic ctxu_ready,
    input mel_ctxu_t ctxu,
    input logic ctxu_rsp_valid,
    input mel_ctxu_rsp_t ctxu_rsp,
    input logic rec_valid,
    input logic rec_ready,
    input mel_rec_req_t rec,
    input logic pass_start,
    input mel_pass_t pass,
    input logic pass_done_valid,
    input logic [MEL_PAGE_W-1:0] pass_done_page,
    input logic spill_valid,
    input mel_spill_t spill,
    input logic sbuf_spill_done_valid,
    input logic [MEL_PAGE_W-1:0] sbuf_spill_done_page,
    input logic norm_spill_done_valid,
    input logic [MEL_PAGE_W-1:0] norm_spill_done_page
);

  localparam int unsigned Jobs = 2 ** MEL_JOB_W;
  localparam int unsigned Pages = 2 ** MEL_PAGE_W;

  // rollbacks of the largest depth
  logic [Jobs-1:0] rollback_max_q;
  logic rollback_max_applied;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rollback_max_q <= '0;
    end else if (ctxu_valid && ctxu_ready) begin
      rollback_max_q[ctxu.job] <= ctxu.op == MEL_CTXU_ROLLBACK &&
          32'(ctxu.positions) == MEL_MAX_ROLLBACK;
    end
  end

  assign rollback_max_applied = ctxu_rsp_valid && !ctxu_rsp.err && rollback_max_q[ctxu_rsp.job];

  // passes in the array and snapshots being read out, per page
  logic [Pages-1:0] pass_started;
  logic [Pages-1:0] pass_ended;
  logic [Pages-1:0] sbuf_ended;
  logic [Pages-1:0] norm_ended;
  logic [7:0] passes_q[Pages];
  logic [Pages-1:0] snapshot_q;
  logic [Pages-1:0] sbuf_done_q;
  logic [Pages-1:0] norm_done_q;
  logic snapshot_beside_pass;

  always_comb begin
    for (int p = 0; p < Pages; p++) begin
      pass_started[p] = pass_start && pass.page == MEL_PAGE_W'(p);
      pass_ended[p] = pass_done_valid && pass_done_page == MEL_PAGE_W'(p);
      sbuf_ended[p] = sbuf_done_q[p] ||
          (sbuf_spill_done_valid && sbuf_spill_done_page == MEL_PAGE_W'(p));
      norm_ended[p] = norm_done_q[p] ||
          (norm_spill_done_valid && norm_spill_done_page == MEL_PAGE_W'(p));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_q  <= '0;
      sbuf_done_q <= '0;
      norm_done_q <= '0;
      for (int p = 0; p < Pages; p++) begin
        passes_q[p] <= '0;
      end
    end else begin
      for (int p = 0; p < Pages; p++) begin
        passes_q[p] <= passes_q[p] + 8'(pass_started[p]) - 8'(pass_ended[p]);
        if (spill_valid && spill.page == MEL_PAGE_W'(p)) begin
          snapshot_q[p]  <= spill.snapshot;
          sbuf_done_q[p] <= 1'b0;
          norm_done_q[p] <= 1'b0;
        end else begin
          sbuf_done_q[p] <= sbuf_ended[p];
          norm_done_q[p] <= norm_ended[p];
          if (sbuf_ended[p] && norm_ended[p]) begin
            snapshot_q[p] <= 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    snapshot_beside_pass = 1'b0;
    for (int p = 0; p < Pages; p++) begin
      for (int q = 0; q < Pages; q++) begin
        snapshot_beside_pass |= snapshot_q[p] && q != p && passes_q[q] != '0;
      end
    end
  end

  c_sched_rollback_max :
  cover property (@(posedge clk) rst_n && rollback_max_applied);

  c_sched_rollback_refused :
  cover property (@(posedge clk) rst_n && rec_valid && rec_ready &&
                  rec.code == MEL_ERR_ROLLBACK_RANGE);

  c_sched_snapshot_beside_pass :
  cover property (@(posedge clk) rst_n && snapshot_beside_pass);

endmodule

bind mel_sched mel_cover_sched u_cover_sched (.*);

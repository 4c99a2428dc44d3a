module mel_pass_mon
  import mel_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       pass_start,
    input mel_pass_t                  pass,
    input logic                       pass_done_valid,
    input logic      [MEL_PAGE_W-1:0] pass_done_page
);

  /* verilator lint_off WIDTHEXPAND */  // testbench arithmetic mixes 32- and 64-bit counters

  always @(posedge clk)
    tb_top.tests_stress.board.pass_cycle(
        !rst_n, pass_start, int'(pass.page), pass.out_addr, pass_done_valid, int'(pass_done_page));

  one_job_per_context :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pass_start |=> tb_top.tests_stress.board.ctx_overlaps == $past(
      tb_top.tests_stress.board.ctx_overlaps
  ));

endmodule

bind mel_top mel_pass_mon pass_mon (
    .clk            (clk),
    .rst_n          (rst_n),
    .pass_start     (pass_start),
    .pass           (pass),
    .pass_done_valid(pass_done_valid),
    .pass_done_page (pass_done_page)
);

/* verilator lint_off UNUSEDSIGNAL */
module mel_cover_norm
  import mel_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       decide,
    input logic [7:0] current_scale,
    input logic       flush_fire,
    input logic       pre_flush
);

  c_norm_scale_clamp :
  cover property (@(posedge clk) rst_n && decide && current_scale == 8'd1);

  c_norm_scale_crossing :
  cover property (@(posedge clk) rst_n && flush_fire && pre_flush);

endmodule

bind mel_norm_fp8 mel_cover_norm u_cover_norm (.*);

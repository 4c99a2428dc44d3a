// Layout stand-in for the array cell. mel_array is laid out with these in place of its 256 cells,
// which are laid out alone, so that its sequencer, operand delays, state registers and row-tile
// sums are covered. Every input reaches an output, which keeps the logic that feeds it.
module mel_array_cell (
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [31:0] k,
    input logic [31:0] v,
    input logic [31:0] a,
    input logic [31:0] s,
    input logic [31:0] q,
    output logic [31:0] s_next,
    output logic [31:0] p
);

  assign s_next = s ^ a ^ k;
  assign p = v ^ q;

endmodule

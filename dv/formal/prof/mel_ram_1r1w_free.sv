// The table contents are left free in the proof, because no property reads them and the
// tables would multiply the state by several thousand words. Writes are checked at the port.
/* verilator lint_off UNUSEDSIGNAL */
module mel_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64
) (
    input logic clk,
    input logic wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic [WIDTH-1:0] wr_data,
    input logic rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data
);
endmodule

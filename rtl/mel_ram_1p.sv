module mel_ram_1p #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64
) (
    input logic clk,
    input logic en,
    input logic wr_en,
    input logic [$clog2(DEPTH)-1:0] addr,
    input logic [WIDTH-1:0] wr_data,
    output logic [WIDTH-1:0] rd_data
);

`ifdef MEL_ASAP7_MACROS
  localparam int unsigned MacroMinBits = 4096;
  localparam bit UseMacro = (WIDTH * DEPTH > MacroMinBits);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    $fatal(1, "mel_ram_1p: no macro mapping for %0d x %0d", DEPTH, WIDTH);
  end else begin : g_model
    logic [WIDTH-1:0] storage[DEPTH];

    // a write leaves rd_data unchanged
    always_ff @(posedge clk) begin
      if (en && wr_en) begin
        storage[addr] <= wr_data;
      end
      if (en && !wr_en) begin
        rd_data <= storage[addr];
      end
    end
  end

`ifndef SYNTHESIS
  if (DEPTH != 2 ** $clog2(DEPTH)) begin : g_addr_check
    a_addr_range :
    assert property (@(posedge clk) en |-> 32'(addr) < DEPTH)
    else $error("mel_ram_1p: address %0d past depth", addr);
  end
`endif

endmodule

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

`ifdef MEL_ASAP7_MACROS
  localparam int unsigned MacroMinBits = 4096;
  localparam bit UseMacro = (WIDTH * DEPTH > MacroMinBits);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    $fatal(1, "mel_ram_1r1w: no macro mapping for %0d x %0d", DEPTH, WIDTH);
  end else begin : g_model
    logic [WIDTH-1:0] storage[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        storage[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        rd_data <= storage[rd_addr];
      end
    end
  end

`ifndef SYNTHESIS
  // same-address read and write is left undefined because the register file macro does not forward
  a_no_collision :
  assert property (@(posedge clk) wr_en && rd_en |-> wr_addr != rd_addr)
  else $error("mel_ram_1r1w: read and write of address %0d in one cycle", wr_addr);

  if (DEPTH != 2 ** $clog2(DEPTH)) begin : g_addr_check
    a_wr_addr_range :
    assert property (@(posedge clk) wr_en |-> 32'(wr_addr) < DEPTH)
    else $error("mel_ram_1r1w: write address %0d past depth", wr_addr);

    a_rd_addr_range :
    assert property (@(posedge clk) rd_en |-> 32'(rd_addr) < DEPTH)
    else $error("mel_ram_1r1w: read address %0d past depth", rd_addr);
  end
`endif

endmodule

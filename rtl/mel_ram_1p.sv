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

  localparam int unsigned AddrW = $clog2(DEPTH);

`ifdef MEL_ASAP7_MACROS
  localparam int unsigned MacroMinBits = 4096;
  localparam bit UseMacro = (WIDTH * DEPTH > MacroMinBits);
`else
  localparam bit UseMacro = 1'b0;
`endif

  // single-port macros, 0 is 64x21, 1 is 64x25, 2 is 64x28, 3 is 64x256, 4 is 128x64, 5 is 256x32, 6 is 256x34, 7 is 256x256, 8 is 2048x39
  localparam int unsigned MacroKinds = 9;

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      0: return 64;
      1: return 64;
      2: return 64;
      3: return 64;
      4: return 128;
      5: return 256;
      6: return 256;
      7: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      0: return 21;
      1: return 25;
      2: return 28;
      3: return 256;
      4: return 64;
      5: return 32;
      6: return 34;
      7: return 256;
      default: return 39;
    endcase
  endfunction

  // area in thousandths of a square micron
  function automatic longint unsigned macro_area(int unsigned kind);
    case (kind)
      0: return 56435;
      1: return 67185;
      2: return 75247;
      3: return 1517411;
      4: return 343985;
      5: return 343985;
      6: return 365484;
      7: return 2751883;
      default: return 3353857;
    endcase
  endfunction

  // the macros have no write mask, so the tiling of least area is taken without folding
  function automatic int unsigned pick_kind(int unsigned width, int unsigned depth);
    longint unsigned best_area = '1;
    int unsigned best = 0;
    for (int unsigned kind = 0; kind < MacroKinds; kind++) begin
      int unsigned rows = (depth + macro_depth(kind) - 1) / macro_depth(kind);
      int unsigned cols = (width + macro_width(kind) - 1) / macro_width(kind);
      longint unsigned area = longint'(rows * cols) * macro_area(kind);
      if (area < best_area) begin
        best_area = area;
        best = kind;
      end
    end
    return best;
  endfunction

  if (UseMacro) begin : g_macro
    localparam int unsigned Kind = pick_kind(WIDTH, DEPTH);
    localparam int unsigned MacroDepth = macro_depth(Kind);
    localparam int unsigned MacroWidth = macro_width(Kind);
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned SelectRows = (Rows > 1) ? 2 ** RowW : 1;
    localparam int unsigned SplitW = MacroAddrW + RowW;
    localparam int unsigned SliceW = Cols * MacroWidth;

    typedef logic [SliceW-1:0] slice_t;

    logic [SplitW-1:0] split;
    logic [MacroAddrW-1:0] word;
    logic [RowW-1:0] row_sel;
    slice_t wr_slice;
    slice_t rd_slice[SelectRows];

    assign split = SplitW'(addr);
    assign word = split[MacroAddrW-1:0];
    assign row_sel = split[MacroAddrW+:RowW];
    assign wr_slice = SliceW'(wr_data);

    // read select, held with the data
    if (Rows > 1) begin : g_row_select
      logic [RowW-1:0] rd_row_q;

      always_ff @(posedge clk) begin
        if (en && !wr_en) begin
          rd_row_q <= row_sel;
        end
      end

      assign rd_data = rd_slice[rd_row_q][WIDTH-1:0];
    end else begin : g_row_direct
      assign rd_data = rd_slice[0][WIDTH-1:0];
    end

    // rows past the last read as zero so that the select never runs off the end
    for (genvar row = Rows; row < SelectRows; row++) begin : g_row_pad
      assign rd_slice[row] = '0;
    end

    // macro tiles
    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_en;

      assign row_en = en && row_sel == RowW'(row);

      for (genvar col = 0; col < Cols; col++) begin : g_col
        if (Kind == 0) begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk(clk),
              .ce_in(row_en),
              .we_in(wr_en),
              .addr_in(word),
              .wd_in(wr_slice[col*MacroWidth+:MacroWidth]),
              .rd_out(rd_slice[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Kind == 1) begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk(clk),
              .ce_in(row_en),
              .we_in(wr_en),
              .addr_in(word),
              .wd_in(wr_slice[col*MacroWidth+:MacroWidth]),
              .rd_out(rd_slice[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Kind == 2) begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk(clk),
              .ce_in(row_en),
              .we_in(wr_en),
              .addr_in(word),
              .wd_in(wr_slice[col*MacroWidth+:MacroWidth]),
              .rd_out(rd_slice[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Kind == 3) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk(clk),
              .ce_in(row_en),
              .we_in(wr_en),
              .addr_in(word),
              .wd_in(wr_slice[col*MacroWidth+:MacroWidth]),
              .rd_out(rd_slice[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Kind == 4) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk(clk),
              .ce_in(row_en),
              .we_in(wr_en),
              .addr_in(word),
              .wd_in(wr_slice[col*MacroWidth+:MacroWidth]),
              .rd_out(rd_slice[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Kind == 5) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk(clk),
              .ce_in(row_en),
              .we_in(wr_en),
              .addr_in(word),
              .wd_in(wr_slice[col*MacroWidth+:MacroWidth]),
              .rd_out(rd_slice[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Kind == 6) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk(clk),
              .ce_in(row_en),
              .we_in(wr_en),
              .addr_in(word),
              .wd_in(wr_slice[col*MacroWidth+:MacroWidth]),
              .rd_out(rd_slice[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Kind == 7) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk(clk),
              .ce_in(row_en),
              .we_in(wr_en),
              .addr_in(word),
              .wd_in(wr_slice[col*MacroWidth+:MacroWidth]),
              .rd_out(rd_slice[row][col*MacroWidth+:MacroWidth])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk(clk),
              .ce_in(row_en),
              .we_in(wr_en),
              .addr_in(word),
              .wd_in(wr_slice[col*MacroWidth+:MacroWidth]),
              .rd_out(rd_slice[row][col*MacroWidth+:MacroWidth])
          );
        end
      end
    end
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
  if (DEPTH != 2 ** AddrW) begin : g_addr_check
    a_addr_range :
    assert property (@(posedge clk) en |-> 32'(addr) < DEPTH)
    else $error("mel_ram_1p: address %0d past depth", addr);
  end
`endif

endmodule

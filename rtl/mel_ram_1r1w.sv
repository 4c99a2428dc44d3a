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

  localparam int unsigned AddrW = $clog2(DEPTH);

`ifdef MEL_ASAP7_MACROS
  localparam int unsigned MacroMinBits = 4096;
  localparam bit UseMacro = (WIDTH * DEPTH > MacroMinBits);
`else
  localparam bit UseMacro = 1'b0;
`endif

  // register file macros: 0 is 32x46, 1 is 64x64
  // fakeregfile_128x64 is never used, because its pins cannot be reached without M4 spacing faults.
  localparam int unsigned MacroKinds = 2;

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      0: return 32;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      0: return 46;
      default: return 64;
    endcase
  endfunction

  // area in thousandths of a square micron
  function automatic longint unsigned macro_area(int unsigned kind);
    case (kind)
      0: return 82413;
      default: return 229324;
    endcase
  endfunction

  // Narrow words are folded, several to a macro word, and written under the bit mask. The layout
  // of least area wins, encoded as kind * 16 + log2(fold).
  function automatic int unsigned pick_layout(int unsigned width, int unsigned depth);
    longint unsigned best_area = '1;
    int unsigned best = 0;
    for (int unsigned kind = 0; kind < MacroKinds; kind++) begin
      for (int unsigned fold_bits = 0; fold_bits < 8; fold_bits++) begin
        int unsigned fold = 1 << fold_bits;
        int unsigned words = (depth + fold - 1) >> fold_bits;
        int unsigned rows = (words + macro_depth(kind) - 1) / macro_depth(kind);
        int unsigned cols = (width * fold + macro_width(kind) - 1) / macro_width(kind);
        longint unsigned area = longint'(rows * cols) * macro_area(kind);
        if ((fold == 1 || width * fold <= macro_width(kind)) && area < best_area) begin
          best_area = area;
          best = kind * 16 + fold_bits;
        end
      end
    end
    return best;
  endfunction

  if (UseMacro) begin : g_macro
    localparam int unsigned Layout = pick_layout(WIDTH, DEPTH);
    localparam int unsigned Kind = Layout / 16;
    localparam int unsigned FoldBits = Layout % 16;
    localparam int unsigned Fold = 1 << FoldBits;
    localparam int unsigned MacroDepth = macro_depth(Kind);
    localparam int unsigned MacroWidth = macro_width(Kind);
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Words = (DEPTH + Fold - 1) / Fold;
    localparam int unsigned Rows = (Words + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (WIDTH * Fold + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned SelectRows = (Rows > 1) ? 2 ** RowW : 1;
    localparam int unsigned LaneW = (Fold > 1) ? FoldBits : 1;
    localparam int unsigned SplitW = FoldBits + MacroAddrW + RowW;
    localparam int unsigned SliceW = Cols * MacroWidth;

    typedef logic [MacroAddrW-1:0] macro_addr_t;
    typedef logic [SliceW-1:0] slice_t;

    logic [SplitW-1:0] wr_split;
    logic [SplitW-1:0] rd_split;
    logic [LaneW-1:0] wr_lane;
    logic [RowW-1:0] wr_row;
    logic [RowW-1:0] rd_row;
    macro_addr_t wr_word;
    macro_addr_t rd_word;
    slice_t wr_slice;
    slice_t wr_mask;
    slice_t rd_slice[SelectRows];
    logic [WIDTH*Fold-1:0] rd_lanes;

    // address split
    assign wr_split = SplitW'(wr_addr);
    assign rd_split = SplitW'(rd_addr);
    assign wr_word  = wr_split[FoldBits+:MacroAddrW];
    assign rd_word  = rd_split[FoldBits+:MacroAddrW];
    assign wr_row   = wr_split[FoldBits+MacroAddrW+:RowW];
    assign rd_row   = rd_split[FoldBits+MacroAddrW+:RowW];

    // write data and mask
    always_comb begin
      wr_slice = '0;
      wr_mask  = '0;
      for (int unsigned lane = 0; lane < Fold; lane++) begin
        wr_slice[lane*WIDTH+:WIDTH] = wr_data;
        wr_mask[lane*WIDTH+:WIDTH]  = {WIDTH{LaneW'(lane) == wr_lane}};
      end
    end

    // read select, held with the data
    if (Rows > 1) begin : g_row_select
      logic [RowW-1:0] rd_row_q;

      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_row_q <= rd_row;
        end
      end

      assign rd_lanes = rd_slice[rd_row_q][WIDTH*Fold-1:0];
    end else begin : g_row_direct
      assign rd_lanes = rd_slice[0][WIDTH*Fold-1:0];
    end

    if (Fold > 1) begin : g_fold
      logic [FoldBits-1:0] rd_lane_q;

      assign wr_lane = wr_split[FoldBits-1:0];

      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_lane_q <= rd_split[FoldBits-1:0];
        end
      end

      assign rd_data = rd_lanes[rd_lane_q*WIDTH+:WIDTH];
    end else begin : g_no_fold
      assign wr_lane = '0;
      assign rd_data = rd_lanes;
    end

    // rows past the last read as zero so that the select never runs off the end
    for (genvar row = Rows; row < SelectRows; row++) begin : g_row_pad
      assign rd_slice[row] = '0;
    end

    // macro tiles
    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic   row_wr_en;
      logic   row_rd_en;
      slice_t row_wr_mask;

      assign row_wr_en = wr_en && wr_row == RowW'(row);
      assign row_rd_en = rd_en && rd_row == RowW'(row);

      // A folded lane mask is gated with the row's write enable, which the macro takes it with in
      // any case, so that every row drives a mask net of its own. One lane net shared by all rows
      // reached over 1,500 mask pins in mel_prof, and layout did not buffer it.
      if (Fold > 1) begin : g_row_mask
        assign row_wr_mask = wr_mask & {SliceW{row_wr_en}};
      end else begin : g_shared_mask
        assign row_wr_mask = wr_mask;
      end

      for (genvar col = 0; col < Cols; col++) begin : g_col
        if (Kind == 0) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk(clk),
              .ren_in(row_rd_en),
              .raddr_in(rd_word),
              .rdata_out(rd_slice[row][col*MacroWidth+:MacroWidth]),
              .wclk(clk),
              .wen_in(row_wr_en),
              .waddr_in(wr_word),
              .wdata_in(wr_slice[col*MacroWidth+:MacroWidth]),
              .wmask_in(row_wr_mask[col*MacroWidth+:MacroWidth])
          );
        end else begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk(clk),
              .ren_in(row_rd_en),
              .raddr_in(rd_word),
              .rdata_out(rd_slice[row][col*MacroWidth+:MacroWidth]),
              .wclk(clk),
              .wen_in(row_wr_en),
              .waddr_in(wr_word),
              .wdata_in(wr_slice[col*MacroWidth+:MacroWidth]),
              .wmask_in(row_wr_mask[col*MacroWidth+:MacroWidth])
          );
        end
      end
    end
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
  // A random start state can leave the synchronized reset low at time zero with no falling edge,
  // so the enables sampled at the first clock edge predate any reset and are not checked.
  /* verilator lint_off PROCASSINIT */  // a simulation-only flag, never built
  logic checking = 1'b0;
  always @(posedge clk) checking <= 1'b1;
  /* verilator lint_on PROCASSINIT */

  // same-address read and write is left undefined because the register file macro does not forward
  a_no_collision :
  assert property (@(posedge clk) checking && wr_en && rd_en |-> wr_addr != rd_addr)
  else $error("mel_ram_1r1w: read and write of address %0d in one cycle", wr_addr);

  if (DEPTH != 2 ** AddrW) begin : g_addr_check
    a_wr_addr_range :
    assert property (@(posedge clk) wr_en |-> 32'(wr_addr) < DEPTH)
    else $error("mel_ram_1r1w: write address %0d past depth", wr_addr);

    a_rd_addr_range :
    assert property (@(posedge clk) rd_en |-> 32'(rd_addr) < DEPTH)
    else $error("mel_ram_1r1w: read address %0d past depth", rd_addr);
  end
`endif

endmodule

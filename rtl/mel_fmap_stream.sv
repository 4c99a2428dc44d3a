module mel_fmap_stream
  import mel_pkg::*;
#(
    parameter int unsigned PAGES = 8,
    parameter type opnd_t = mel_opnd_t,
    parameter int unsigned PAGE_W = $clog2(PAGES)
) (
    input logic clk,
    input logic rst_n,
    // slot writes, q, k or a from the lanes and v beside them
    input logic lane_wr_valid,
    input logic [1:0] lane_wr_bank,
    input logic [PAGE_W+3:0] lane_wr_addr,
    input mel_beat_t lane_wr_data,
    input logic v_wr_valid,
    input logic [PAGE_W+3:0] v_wr_addr,
    input mel_beat_t v_wr_data,
    // pass start
    input logic pass_start,
    input logic [PAGE_W-1:0] start_page,
    input logic start_oslot,
    input logic start_dim128,
    input mel_gate_e start_gating,
    input fp32_t start_scalar,
    // operand stream
    output logic [PAGES-1:0] stream_on_page,
    output logic [PAGES-1:0] stream_end,
    output logic opnd_valid,
    output opnd_t opnd
);

  localparam int unsigned Lanes = MEL_TILE;
  localparam int unsigned OpndDepth = PAGES * 2 * 8;
  localparam int unsigned OpndAddrW = $clog2(OpndDepth);
  localparam int unsigned BankQ = 0;
  localparam int unsigned BankK = 1;
  localparam int unsigned BankA = 2;
  localparam int unsigned BankV = 3;
  localparam fp32_t One = 32'h3F80_0000;

  typedef logic [PAGE_W-1:0] page_t;

  // operand slots, one RAM per operand
  logic [3:0] opnd_wr_en;
  logic [OpndAddrW-1:0] opnd_wr_addr[4];
  mel_beat_t opnd_wr_data[4];
  logic stream_rd_en;
  logic [OpndAddrW-1:0] stream_row_addr;
  logic [OpndAddrW-1:0] stream_col_addr;
  mel_beat_t opnd_rd_data[4];

  always_comb begin
    opnd_wr_en = '0;
    for (int bank = 0; bank < 4; bank++) begin
      opnd_wr_addr[bank] = lane_wr_addr;
      opnd_wr_data[bank] = lane_wr_data;
    end
    opnd_wr_en[lane_wr_bank] = lane_wr_valid;
    opnd_wr_en[BankV] = v_wr_valid;
    opnd_wr_addr[BankV] = v_wr_addr;
    opnd_wr_data[BankV] = v_wr_data;
  end

  for (genvar bank = 0; bank < 4; bank++) begin : g_opnd
    mel_ram_1r1w #(
        .WIDTH(MEL_AXI_DATA_W),
        .DEPTH(OpndDepth)
    ) u_opnd (
        .clk(clk),
        .wr_en(opnd_wr_en[bank]),
        .wr_addr(opnd_wr_addr[bank]),
        .wr_data(opnd_wr_data[bank]),
        .rd_en(stream_rd_en),
        .rd_addr((bank == BankV) ? stream_col_addr : stream_row_addr),
        .rd_data(opnd_rd_data[bank])
    );
  end

  // operand stream
  logic stream_busy;
  page_t stream_page;
  logic stream_oslot;
  logic [2:0] stream_row;
  logic [2:0] stream_col;
  logic [2:0] stream_last_tile;
  mel_gate_e stream_gating;
  fp32_t stream_scalar;
  logic stream_last;
  assign stream_last = stream_busy && stream_row == stream_last_tile &&
      stream_col == stream_last_tile;
  assign stream_rd_en = stream_busy;
  assign stream_row_addr = {stream_page, stream_oslot, stream_row};
  assign stream_col_addr = {stream_page, stream_oslot, stream_col};

  for (genvar p = 0; p < PAGES; p++) begin : g_stream_page
    assign stream_on_page[p] = stream_busy && stream_page == page_t'(p);
    assign stream_end[p] = stream_last && stream_page == page_t'(p);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_busy <= 1'b0;
      stream_page <= '0;
      stream_oslot <= 1'b0;
      stream_row <= '0;
      stream_col <= '0;
      stream_last_tile <= '0;
      stream_gating <= MEL_GATE_NONE;
      stream_scalar <= '0;
    end else begin
      if (stream_busy) begin
        if (stream_col == stream_last_tile) begin
          stream_col <= '0;
          stream_row <= stream_row + 3'd1;
          if (stream_row == stream_last_tile) stream_busy <= 1'b0;
        end else begin
          stream_col <= stream_col + 3'd1;
        end
      end
      if (pass_start) begin
        stream_busy <= 1'b1;
        stream_page <= start_page;
        stream_oslot <= start_oslot;
        stream_row <= '0;
        stream_col <= '0;
        stream_last_tile <= start_dim128 ? 3'd7 : 3'd3;
        stream_gating <= start_gating;
        stream_scalar <= start_scalar;
      end
    end
  end

  logic out_valid;
  page_t out_page;
  logic [2:0] out_row;
  logic [2:0] out_col;
  logic out_first;
  logic out_last;
  mel_gate_e out_gating;
  fp32_t out_scalar;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_page <= '0;
      out_row <= '0;
      out_col <= '0;
      out_first <= 1'b0;
      out_last <= 1'b0;
      out_gating <= MEL_GATE_NONE;
      out_scalar <= '0;
    end else begin
      out_valid <= stream_busy;
      out_page <= stream_page;
      out_row <= stream_row;
      out_col <= stream_col;
      out_first <= stream_busy && stream_row == '0 && stream_col == '0;
      out_last <= stream_last;
      out_gating <= stream_gating;
      out_scalar <= stream_scalar;
    end
  end

  always_comb begin
    opnd = '0;
    opnd.page = MEL_PAGE_W'(out_page);
    opnd.row_tile = out_row;
    opnd.col_tile = out_col;
    opnd.first = out_first;
    opnd.last = out_last;
    opnd.q = opnd_rd_data[BankQ];
    opnd.k = opnd_rd_data[BankK];
    opnd.v = opnd_rd_data[BankV];
    case (out_gating)
      MEL_GATE_VECTOR: opnd.a = opnd_rd_data[BankA];
      MEL_GATE_SCALAR: opnd.a = {Lanes{out_scalar}};
      default: opnd.a = {Lanes{One}};
    endcase
  end

  assign opnd_valid = out_valid;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic
  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> !stream_busy || stream_last)
  else $error("mel_fmap: pass start while the previous stream has more than one tile left");

  a_lane_bank :
  assert property (@(posedge clk) disable iff (!rst_n) lane_wr_valid |-> 32'(lane_wr_bank) != BankV)
  else $error("mel_fmap: lane write to the v slot");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

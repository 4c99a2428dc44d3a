module mel_fmap_map
  import mel_pkg::*;
#(
    parameter int unsigned PAGES  = 8,
    parameter int unsigned PAGE_W = $clog2(PAGES)
) (
    input logic clk,
    // step in
    input mel_beat_t step_beat,
    input logic step_half,
    input logic step_fp8,
    input logic [1:0] step_quarter,
    input fp32_t step_scale,
    input logic step_scalar,
    input logic [4:0] step_element,
    input logic step_exp,
    input mel_fmap_e step_fmap,
    // table copies
    input logic table_wr_en,
    input logic [PAGE_W-1:0] table_wr_page,
    input logic [5:0] table_wr_seg,
    input logic [95:0] table_wr_data,
    input logic table_rd_valid,
    input logic [PAGE_W-1:0] table_rd_page,
    // mapped words, one FP32 value per lane
    output mel_beat_t lane_word
);

  localparam int unsigned Lanes = MEL_TILE;

  function automatic fp32_t widen(input bf16_t h);
    if (h[14:7] == 8'hFF && h[6:0] != 7'd0) return 32'h7FC0_0000;
    return {h, 16'd0};
  endfunction

  function automatic fp32_t widen8(input logic [7:0] b);
    logic [1:0] top;
    if (b[6:0] == 7'h7F) return 32'h7FC0_0000;
    if (b[6:3] != 4'd0) return {b[7], 8'(b[6:3]) + 8'd120, b[2:0], 20'd0};
    if (b[2:0] == 3'd0) return {b[7], 31'd0};
    top = b[2] ? 2'd2 : b[1] ? 2'd1 : 2'd0;
    return {b[7], 8'd118 + 8'(top), 23'({b[1:0], 21'd0} << (2'd2 - top))};
  endfunction

  // lane inputs
  logic [255:0] step_slice;
  logic [127:0] step_bytes;
  fp32_t lane_x[Lanes];
  logic lane_fp8;
  fp32_t lane_scale;
  logic lane_exp_op;
  mel_fmap_e lane_fmap;
  fp32_t lane_y[Lanes];
  logic [Lanes-1:0] table_rd;
  logic [5:0] table_segment[Lanes];
  logic [95:0] quad_row[Lanes];

  assign step_slice = step_half ? step_beat[511:256] : step_beat[255:0];
  assign step_bytes = step_beat[128*step_quarter+:128];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_x[lane] <= step_fp8 ? widen8(step_bytes[8*lane+:8]) : widen(step_slice[16*lane+:16]);
    end
    if (step_scalar) lane_x[0] <= widen(step_beat[16*step_element+:16]);
    lane_fp8    <= step_fp8;
    lane_scale  <= step_scale;
    lane_exp_op <= step_exp;
    lane_fmap   <= step_fmap;
  end

  // Every lane keeps its own copy of the page tables, so that all sixteen can look up a segment
  // in the same cycle. The page of a step is presented as its lanes read.
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_table
    mel_ram_1r1w #(
        .WIDTH(96),
        .DEPTH(PAGES * MEL_QUAD_SEGMENTS)
    ) u_table (
        .clk(clk),
        .wr_en(table_wr_en),
        .wr_addr({table_wr_page, table_wr_seg}),
        .wr_data(table_wr_data),
        .rd_en(table_rd_valid && table_rd[lane]),
        .rd_addr({table_rd_page, table_segment[lane]}),
        .rd_data(quad_row[lane])
    );
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    mel_fmap_lane u_lane (
        .clk(clk),
        .in_x(lane_x[lane]),
        .in_scale_en(lane_fp8),
        .in_scale(lane_scale),
        .in_exp_op(lane_exp_op),
        .in_fmap(lane_fmap),
        .table_rd(table_rd[lane]),
        .table_segment(table_segment[lane]),
        .quad_row(quad_row[lane]),
        .y(lane_y[lane])
    );
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) lane_word[32*lane+:32] = lane_y[lane];
  end

endmodule

module mel_fmap_v
  import mel_pkg::*;
#(
    parameter int unsigned PAGES  = 8,
    parameter int unsigned PAGE_W = $clog2(PAGES)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // raw v row and its scale
    input  logic                   step_valid,
    input  logic      [PAGE_W+3:0] step_addr,
    input  logic                   step_fp8,
    input  mel_beat_t              step_beat,
    input  fp32_t                  step_scale,
    // v slot writes
    output logic                   wr_valid,
    output logic      [PAGE_W+3:0] wr_addr,
    output mel_beat_t              wr_data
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

  // widen
  logic [255:0] step_slice;
  logic [127:0] step_bytes;
  fp32_t x[Lanes];
  fp32_t scale;
  logic x_valid;
  logic [PAGE_W+3:0] x_addr;
  logic x_fp8;

  // the tile is the low end of the slot address
  assign step_slice = step_addr[0] ? step_beat[511:256] : step_beat[255:0];
  assign step_bytes = step_beat[128*step_addr[1:0]+:128];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      x[lane] <= step_fp8 ? widen8(step_bytes[8*lane+:8]) : widen(step_slice[16*lane+:16]);
    end
    scale  <= step_scale;
    x_addr <= step_addr;
    x_fp8  <= step_fp8;
  end

  // row scale
  fp32_t product[Lanes];

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_mul
    mel_fp_mul u_mul (
        .clk(clk),
        .a  (x[lane]),
        .b  (scale),
        .y  (product[lane])
    );
  end

  fp32_t raw[MEL_FP_MUL_LAT][Lanes];
  logic [PAGE_W+3:0] raw_addr[MEL_FP_MUL_LAT];
  logic [MEL_FP_MUL_LAT-1:0] raw_fp8;
  logic [MEL_FP_MUL_LAT-1:0] raw_valid;

  always_ff @(posedge clk) begin
    raw[0] <= x;
    raw_addr[0] <= x_addr;
    raw_fp8 <= {raw_fp8[MEL_FP_MUL_LAT-2:0], x_fp8};
    for (int stage = 1; stage < MEL_FP_MUL_LAT; stage++) begin
      raw[stage] <= raw[stage-1];
      raw_addr[stage] <= raw_addr[stage-1];
    end
  end

  // select
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      wr_data[32*lane+:32] <= raw_fp8[MEL_FP_MUL_LAT-1] ? product[lane] :
          raw[MEL_FP_MUL_LAT-1][lane];
    end
    wr_addr <= raw_addr[MEL_FP_MUL_LAT-1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_valid   <= 1'b0;
      raw_valid <= '0;
      wr_valid  <= 1'b0;
    end else begin
      x_valid   <= step_valid;
      raw_valid <= {raw_valid[MEL_FP_MUL_LAT-2:0], x_valid};
      wr_valid  <= raw_valid[MEL_FP_MUL_LAT-1];
    end
  end

endmodule

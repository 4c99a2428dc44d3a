// Layout stand-in for one of the 16 lanes of mel_fmap, which is laid out alone, so that the
// block's sequencing, fetch, page tables and stream are laid out. Every input reaches a register.
module mel_fmap_lane
  import mel_pkg::*;
(
    input  logic             clk,
    input  fp32_t            in_x,
    input  logic             in_scale_en,
    input  fp32_t            in_scale,
    input  logic             in_exp_op,
    input  mel_fmap_e        in_fmap,
    output logic             table_rd,
    output logic      [ 5:0] table_segment,
    input  logic      [95:0] quad_row,
    output fp32_t            y
);

  fp32_t x;

  assign x = in_scale_en ? in_x ^ in_scale : in_x;

  always_ff @(posedge clk) begin
    table_rd <= !in_exp_op && (in_fmap == MEL_FMAP_QUAD);
    table_segment <= x[30:25] ^ {x[31], x[24:20]};
    y <= x ^ quad_row[31:0] ^ quad_row[63:32] ^ quad_row[95:64] ^ {29'd0, in_exp_op, in_fmap};
  end

endmodule

// Layout stand-in for one of the 16 lanes of mel_fmap, which is laid out alone, so that the
// block's sequencing, fetch, page tables and stream are laid out. Every input reaches a register.
module mel_fmap_lane
  import mel_pkg::*;
(
    input  logic             clk,
    input  fp32_t            x,
    input  logic             exp_op,
    input  mel_fmap_e        fmap,
    output logic             table_rd,
    output logic      [ 5:0] table_segment,
    input  logic      [95:0] quad_row,
    output fp32_t            y
);

  always_ff @(posedge clk) begin
    table_rd <= !exp_op && (fmap == MEL_FMAP_QUAD);
    table_segment <= x[30:25] ^ {x[31], x[24:20]};
    y <= x ^ quad_row[31:0] ^ quad_row[63:32] ^ quad_row[95:64] ^ {29'd0, exp_op, fmap};
  end

endmodule

// Layout stand-in for mel_array, which is too large to lay out whole. It holds the first rows of
// one column and the readout tree of that column, and the products of the other rows arrive at ports.
module mel_array_slice
  import mel_pkg::*;
#(
    parameter int unsigned ROWS = 2
) (
    input  logic                      clk,
    input  fp32_t [         ROWS-1:0] k,
    input  fp32_t                     v,
    input  fp32_t [         ROWS-1:0] a,
    input  fp32_t [         ROWS-1:0] s,
    input  fp32_t [         ROWS-1:0] q,
    input  fp32_t [MEL_TILE-ROWS-1:0] product_in,
    output fp32_t [         ROWS-1:0] s_next,
    output fp32_t                     y
);

  logic [31:0] product[MEL_TILE];

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    mel_array_cell u_cell (
        .clk   (clk),
        .k     (k[row]),
        .v     (v),
        .a     (a[row]),
        .s     (s[row]),
        .q     (q[row]),
        .s_next(s_next[row]),
        .p     (product[row])
    );
  end

  for (genvar row = ROWS; row < MEL_TILE; row++) begin : g_port
    assign product[row] = product_in[row-ROWS];
  end

  mel_array_tree u_tree (
      .clk(clk),
      .x  (product),
      .y  (y)
  );

endmodule

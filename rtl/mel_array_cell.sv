module mel_array_cell (
    input logic clk,
    input logic [31:0] k,
    input logic [31:0] v,
    input logic [31:0] a,
    input logic [31:0] s,
    input logic [31:0] q,
    output logic [31:0] s_next,
    output logic [31:0] p
);

  // k and v enter MEL_FP_MUL_LAT cycles ahead of a and s, and q enters with s_next
  logic [31:0] kv;

  mel_fp_mul u_kv (
      .clk(clk),
      .a  (k),
      .b  (v),
      .y  (kv)
  );

  mel_fp_fma u_update (
      .clk(clk),
      .a  (a),
      .b  (s),
      .c  (kv),
      .y  (s_next)
  );

  mel_fp_mul u_readout (
      .clk(clk),
      .a  (q),
      .b  (s_next),
      .y  (p)
  );

endmodule

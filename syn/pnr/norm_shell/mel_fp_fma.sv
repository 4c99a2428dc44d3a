// Layout stand-in for the FMA, which is laid out alone. The addend is rotated, because the
// reciprocal passes one value as both a and c, which a plain sum of bits would cancel.
module mel_fp_fma (
    input logic clk,
    input logic [31:0] a,
    input logic [31:0] b,
    input logic [31:0] c,
    output logic [31:0] y
);

  always_ff @(posedge clk) begin
    y <= a ^ b ^ {c[30:0], c[31]};
  end

endmodule

// Layout stand-in for the multiplier, which is laid out alone, so that the sequencing, z store,
// denominator control and output rounding of mel_norm are laid out. Every input reaches a register.
module mel_fp_mul (
    input logic clk,
    input logic [31:0] a,
    input logic [31:0] b,
    output logic [31:0] y
);

  always_ff @(posedge clk) begin
    y <= a ^ b;
  end

endmodule

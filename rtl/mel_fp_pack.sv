module mel_fp_pack #(
    parameter int unsigned EXP_WIDTH = 10
) (
    input logic sign,
    input logic signed [EXP_WIDTH-1:0] exponent,
    input logic [22:0] fraction,
    input logic guard,
    input logic sticky,
    input logic zero,
    input logic infinity,
    input logic nan,
    output logic [31:0] result
);

  localparam logic [31:0] CanonicalNan = 32'h7FC0_0000;
  localparam logic signed [EXP_WIDTH-1:0] ExpMax = EXP_WIDTH'(255);

  logic round_up;
  logic carry;
  logic [22:0] rounded;
  logic [7:0] exponent_rounded;
  logic overflow;
  logic underflow;

  // nearest even
  assign round_up = guard & (sticky | fraction[0]);
  assign rounded = fraction + 23'(round_up);

  // the carry out of the fraction is known early, so the range checks run beside the increment
  assign carry = round_up & (&fraction);
  assign exponent_rounded = exponent[7:0] + 8'(carry);
  assign overflow = carry ? (exponent >= ExpMax - 1) : (exponent >= ExpMax);
  assign underflow = carry ? (exponent < 0) : (exponent <= 0);

  always_comb begin
    if (nan) begin
      result = CanonicalNan;
    end else if (infinity || (!zero && overflow)) begin
      result = {sign, 8'hFF, 23'd0};
    end else if (zero || underflow) begin
      result = {sign, 31'd0};
    end else begin
      result = {sign, exponent_rounded, rounded};
    end
  end

endmodule

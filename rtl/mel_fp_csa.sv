module mel_fp_csa #(
    parameter int unsigned WIDTH = 48
) (
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    input  logic [WIDTH-1:0] c,
    output logic [WIDTH-1:0] sum,
    output logic [WIDTH-1:0] carry
);

  // The outputs are kept, because operands summed with + were built as a ripple chain of full
  // adders. The carry out of the top bit is dropped, so the callers' sums must fit in WIDTH bits.
  (* keep *)logic [WIDTH-1:0] kept_sum;
  (* keep *)logic [WIDTH-1:0] kept_carry;

  assign kept_sum = a ^ b ^ c;
  assign kept_carry = ((a & b) | (a & c) | (b & c)) << 1;

  assign sum = kept_sum;
  assign carry = kept_carry;

endmodule

module mel_fp_add (
    input logic clk,
    input logic [31:0] a,
    input logic [31:0] b,
    output logic [31:0] y
);

  localparam int unsigned Stages = 3;
  localparam int unsigned ExpWidth = 10;
  localparam int unsigned ExtraBits = 3;
  localparam int unsigned OperandWidth = 24 + ExtraBits;
  localparam int unsigned SumWidth = OperandWidth + 1;
  localparam int unsigned ShiftLimit = 31;
  localparam int unsigned ShiftWidth = 24 + ShiftLimit;
  localparam int unsigned ShiftCountWidth = $clog2(ShiftLimit + 1);
  localparam int unsigned CountWidth = $clog2(SumWidth + 1);

  typedef logic signed [ExpWidth-1:0] exp_t;

  if (mel_pkg::MEL_FP_ADD_LAT != Stages) begin : g_latency_check
    $error("mel_fp_add has %0d stages, mel_pkg says %0d", Stages, mel_pkg::MEL_FP_ADD_LAT);
  end

  // operand decode
  logic a_inf;
  logic b_inf;
  logic a_nan;
  logic b_nan;
  logic [30:0] a_magnitude;
  logic [30:0] b_magnitude;

  assign a_inf = (a[30:23] == 8'hFF) && (a[22:0] == 23'd0);
  assign b_inf = (b[30:23] == 8'hFF) && (b[22:0] == 23'd0);
  assign a_nan = (a[30:23] == 8'hFF) && (a[22:0] != 23'd0);
  assign b_nan = (b[30:23] == 8'hFF) && (b[22:0] != 23'd0);

  // subnormals compare and add as zero
  assign a_magnitude = (a[30:23] == 8'd0) ? 31'd0 : a[30:0];
  assign b_magnitude = (b[30:23] == 8'd0) ? 31'd0 : b[30:0];

  // swap so the larger magnitude comes first
  logic swap;
  logic [30:0] larger;
  logic [30:0] smaller;
  logic [7:0] difference_ab;
  logic [7:0] difference_ba;
  logic [7:0] exponent_difference;

  assign swap = b_magnitude > a_magnitude;
  assign larger = swap ? b_magnitude : a_magnitude;
  assign smaller = swap ? a_magnitude : b_magnitude;
  assign difference_ab = a_magnitude[30:23] - b_magnitude[30:23];
  assign difference_ba = b_magnitude[30:23] - a_magnitude[30:23];
  assign exponent_difference = swap ? difference_ba : difference_ab;

  // stage 1: ordered operands
  logic s1_subtract;
  logic s1_sign;
  logic s1_zero_sign;
  logic [7:0] s1_exponent;
  logic [23:0] s1_larger_mantissa;
  logic [23:0] s1_smaller_mantissa;
  logic [ShiftCountWidth-1:0] s1_shift;
  logic s1_sum_zero;
  logic s1_inf;
  logic s1_inf_sign;
  logic s1_nan;

  always_ff @(posedge clk) begin
    s1_subtract <= a[31] ^ b[31];
    s1_sign <= swap ? b[31] : a[31];
    s1_zero_sign <= a[31] & b[31];
    s1_exponent <= larger[30:23];
    s1_larger_mantissa <= {larger[30:23] != 8'd0, larger[22:0]};
    s1_smaller_mantissa <= {smaller[30:23] != 8'd0, smaller[22:0]};
    s1_shift <= (exponent_difference > 8'(ShiftLimit)) ? ShiftCountWidth'(ShiftLimit) :
        exponent_difference[ShiftCountWidth-1:0];
    // only equal magnitudes cancel, so the zero sum is known here, ahead of the add
    s1_sum_zero <= (a_magnitude == b_magnitude) && ((a[31] != b[31]) || (a_magnitude == 31'd0));
    s1_inf <= a_inf || b_inf;
    s1_inf_sign <= a_inf ? a[31] : b[31];
    s1_nan <= a_nan || b_nan || (a_inf && b_inf && (a[31] != b[31]));
  end

  // stage 2: align with guard, round and sticky, then add
  logic [ShiftWidth-1:0] smaller_shifted;
  logic [OperandWidth-1:0] larger_extended;
  logic [OperandWidth-1:0] smaller_aligned;
  logic [SumWidth-1:0] sum;
  logic [CountWidth-1:0] leading_zeros;

  assign smaller_shifted = {s1_smaller_mantissa, (ShiftWidth - 24)'(0)} >> s1_shift;
  assign smaller_aligned = {
    smaller_shifted[ShiftWidth-1-:OperandWidth-1], |smaller_shifted[ShiftWidth-OperandWidth:0]
  };
  assign larger_extended = {s1_larger_mantissa, ExtraBits'(0)};
  assign sum = s1_subtract ? ({1'b0, larger_extended} - {1'b0, smaller_aligned}) :
      ({1'b0, larger_extended} + {1'b0, smaller_aligned});

  mel_fp_lzc #(
      .WIDTH(SumWidth)
  ) u_lzc (
      .value(sum),
      .count(leading_zeros)
  );

  logic s2_sign;
  exp_t s2_exponent;
  logic [SumWidth-1:0] s2_sum;
  logic [CountWidth-1:0] s2_leading_zeros;
  logic s2_zero;
  logic s2_inf;
  logic s2_nan;

  // the sum MSB sits one binade above the larger operand
  always_ff @(posedge clk) begin
    s2_sign <= s1_inf ? s1_inf_sign : (s1_sum_zero ? s1_zero_sign : s1_sign);
    s2_exponent <= exp_t'(s1_exponent) + exp_t'(1);
    s2_sum <= sum;
    s2_leading_zeros <= leading_zeros;
    s2_zero <= s1_sum_zero;
    s2_inf <= s1_inf;
    s2_nan <= s1_nan;
  end

  // stage 3: normalize, round and pack
  logic [SumWidth-1:0] normalized;
  exp_t result_exponent;

  assign normalized = s2_sum << s2_leading_zeros;
  assign result_exponent = s2_exponent - exp_t'(s2_leading_zeros);

  logic [31:0] packed_result;

  mel_fp_pack #(
      .EXP_WIDTH(ExpWidth)
  ) u_pack (
      .sign(s2_sign),
      .exponent(result_exponent),
      .fraction(normalized[SumWidth-2-:23]),
      .guard(normalized[SumWidth-25]),
      .sticky(|normalized[SumWidth-26:0]),
      .zero(s2_zero),
      .infinity(s2_inf),
      .nan(s2_nan),
      .result(packed_result)
  );

  always_ff @(posedge clk) begin
    y <= packed_result;
  end

`ifndef SYNTHESIS
  localparam int unsigned OutputLatency = mel_pkg::MEL_FP_ADD_LAT;

  // the stages hold arbitrary values until the first operands have passed through
  a_no_subnormal_output :
  assert property (@(posedge clk) 1'b1 |-> ##(OutputLatency) ($isunknown(
      y
  ) || (y[30:23] != 8'd0) || (y[22:0] == 23'd0)))
  else $error("mel_fp_add: subnormal result %08h", y);

  a_canonical_nan :
  assert property (@(posedge clk) 1'b1 |-> ##(OutputLatency) ($isunknown(
      y
  ) || (y[30:23] != 8'hFF) || (y[22:0] == 23'd0) || (y == 32'h7FC0_0000)))
  else $error("mel_fp_add: non-canonical nan %08h", y);
`endif

endmodule

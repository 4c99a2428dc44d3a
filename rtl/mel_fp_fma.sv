module mel_fp_fma (
    input logic clk,
    input logic [31:0] a,
    input logic [31:0] b,
    input logic [31:0] c,
    output logic [31:0] y
);

  localparam int unsigned Stages = 5;
  localparam int unsigned ExpWidth = 11;
  localparam int unsigned SliceWidth = 4;
  localparam int unsigned SliceCount = 24 / SliceWidth;
  localparam int unsigned PartialWidth = 24 + SliceWidth;
  localparam int unsigned MantissaWidth = 48;
  localparam int unsigned ExtraBits = 3;
  localparam int unsigned OperandWidth = MantissaWidth + ExtraBits;
  localparam int unsigned SumWidth = OperandWidth + 1;
  localparam int unsigned LowWidth = 12;
  localparam int unsigned ShiftLimit = OperandWidth;
  localparam int unsigned ShiftWidth = MantissaWidth + ShiftLimit;
  localparam int unsigned ShiftCountWidth = $clog2(ShiftLimit + 1);
  localparam int unsigned CountWidth = $clog2(SumWidth + 1);
  localparam logic signed [ExpWidth-1:0] Bias = ExpWidth'(127);

  typedef logic signed [ExpWidth-1:0] exp_t;
  typedef logic [MantissaWidth-1:0] mantissa_t;

  if (mel_pkg::MEL_FP_FMA_LAT != Stages) begin : g_latency_check
    $error("mel_fp_fma has %0d stages, mel_pkg says %0d", Stages, mel_pkg::MEL_FP_FMA_LAT);
  end

  // operand decode
  logic a_zero;
  logic b_zero;
  logic c_zero;
  logic a_inf;
  logic b_inf;
  logic c_inf;
  logic a_nan;
  logic b_nan;
  logic c_nan;
  logic product_sign;
  logic product_inf;
  logic [23:0] a_mantissa;
  logic [23:0] b_mantissa;

  assign a_zero = (a[30:23] == 8'd0);
  assign b_zero = (b[30:23] == 8'd0);
  assign c_zero = (c[30:23] == 8'd0);
  assign a_inf = (a[30:23] == 8'hFF) && (a[22:0] == 23'd0);
  assign b_inf = (b[30:23] == 8'hFF) && (b[22:0] == 23'd0);
  assign c_inf = (c[30:23] == 8'hFF) && (c[22:0] == 23'd0);
  assign a_nan = (a[30:23] == 8'hFF) && (a[22:0] != 23'd0);
  assign b_nan = (b[30:23] == 8'hFF) && (b[22:0] != 23'd0);
  assign c_nan = (c[30:23] == 8'hFF) && (c[22:0] != 23'd0);
  assign product_sign = a[31] ^ b[31];
  assign product_inf = a_inf || b_inf;
  assign a_mantissa = {1'b1, a[22:0]};
  assign b_mantissa = {1'b1, b[22:0]};

  // stage 1: partial products, one per slice of b
  logic s1_product_sign;
  exp_t s1_product_exponent;
  exp_t s1_product_exponent_next;
  logic [PartialWidth-1:0] s1_partial[SliceCount];
  logic s1_product_zero;
  logic s1_addend_sign;
  logic [7:0] s1_addend_exponent;
  logic [22:0] s1_addend_fraction;
  logic s1_addend_zero;
  logic s1_inf;
  logic s1_inf_sign;
  logic s1_nan;

  always_ff @(posedge clk) begin
    s1_product_sign <= product_sign;
    s1_product_exponent <= exp_t'(a[30:23]) + exp_t'(b[30:23]) - Bias;
    s1_product_exponent_next <= exp_t'(a[30:23]) + exp_t'(b[30:23]) - Bias + exp_t'(1);
    for (int i = 0; i < SliceCount; i++) begin
      s1_partial[i] <= a_mantissa * b_mantissa[i*SliceWidth+:SliceWidth];
    end
    s1_product_zero <= a_zero || b_zero;
    s1_addend_sign <= c[31];
    s1_addend_exponent <= c[30:23];
    s1_addend_fraction <= c[22:0];
    s1_addend_zero <= c_zero;
    s1_inf <= product_inf || c_inf;
    s1_inf_sign <= product_inf ? product_sign : c[31];
    s1_nan <= a_nan || b_nan || c_nan || (a_inf && b_zero) || (a_zero && b_inf) ||
        (product_inf && c_inf && (product_sign != c[31]));
  end

  // stage 2: product, normalized to bit 47
  logic [47:0] product;

  always_comb begin
    product = '0;
    for (int i = 0; i < SliceCount; i++) begin
      product = product + (48'(s1_partial[i]) << (i * SliceWidth));
    end
  end

  logic s2_product_sign;
  exp_t s2_product_exponent;
  mantissa_t s2_product_mantissa;
  logic s2_product_zero;
  logic s2_addend_sign;
  exp_t s2_addend_exponent;
  mantissa_t s2_addend_mantissa;
  logic s2_addend_zero;
  logic s2_inf;
  logic s2_inf_sign;
  logic s2_nan;

  // both exponents come from stage 1, so the late product[47] only selects
  always_ff @(posedge clk) begin
    s2_product_sign <= s1_product_sign;
    s2_product_exponent <= product[47] ? s1_product_exponent_next : s1_product_exponent;
    s2_product_mantissa <= product[47] ? product : {product[46:0], 1'b0};
    s2_product_zero <= s1_product_zero;
    s2_addend_sign <= s1_addend_sign;
    s2_addend_exponent <= exp_t'(s1_addend_exponent);
    s2_addend_mantissa <= {1'b1, s1_addend_fraction, 24'd0};
    s2_addend_zero <= s1_addend_zero;
    s2_inf <= s1_inf;
    s2_inf_sign <= s1_inf_sign;
    s2_nan <= s1_nan;
  end

  // a zero side never wins the compare, so its exponent is don't-care
  logic addend_larger;
  logic addend_exponent_larger;
  exp_t product_minus_addend;
  exp_t addend_minus_product;
  exp_t big_exponent;
  mantissa_t big_mantissa;
  mantissa_t small_mantissa;
  exp_t exponent_difference;
  logic [ShiftCountWidth-1:0] shift;
  logic [ShiftWidth-1:0] small_shifted;
  logic [OperandWidth-1:0] small_aligned;

  assign addend_larger = !s2_addend_zero && (s2_product_zero ||
      (s2_addend_exponent > s2_product_exponent) ||
      ((s2_addend_exponent == s2_product_exponent) &&
       (s2_addend_mantissa > s2_product_mantissa)));

  // exponents alone choose the shift, because equal exponents shift by zero either way
  assign addend_exponent_larger = !s2_addend_zero &&
      (s2_product_zero || (s2_addend_exponent > s2_product_exponent));
  assign product_minus_addend = s2_product_exponent - s2_addend_exponent;
  assign addend_minus_product = s2_addend_exponent - s2_product_exponent;
  assign big_exponent = addend_exponent_larger ? s2_addend_exponent : s2_product_exponent;
  assign exponent_difference = addend_exponent_larger ? addend_minus_product : product_minus_addend;

  assign big_mantissa = addend_larger ? s2_addend_mantissa :
      (s2_product_zero ? '0 : s2_product_mantissa);
  assign small_mantissa = addend_larger ? (s2_product_zero ? '0 : s2_product_mantissa) :
      (s2_addend_zero ? '0 : s2_addend_mantissa);

  // a negative difference only comes with a zero small side
  assign shift = ((exponent_difference < 0) || (exponent_difference > exp_t'(ShiftLimit))) ?
      ShiftCountWidth'(ShiftLimit) : exponent_difference[ShiftCountWidth-1:0];

  assign small_shifted = {small_mantissa, ShiftLimit'(0)} >> shift;
  assign small_aligned = {
    small_shifted[ShiftWidth-1-:OperandWidth-1], |small_shifted[ShiftWidth-OperandWidth:0]
  };

  // the low bits of the sum are added here to shorten the carry chain of stage 4
  logic subtract;
  logic [OperandWidth-1:0] big_extended;
  logic [OperandWidth-1:0] small_addend;
  logic [LowWidth:0] sum_low;

  assign subtract = s2_product_sign ^ s2_addend_sign;
  assign big_extended = {big_mantissa, ExtraBits'(0)};
  assign small_addend = subtract ? ~small_aligned : small_aligned;
  assign sum_low = {1'b0, big_extended[LowWidth-1:0]} + {1'b0, small_addend[LowWidth-1:0]} +
      (LowWidth + 1)'(subtract);

  // stage 3: swapped and aligned, low bits summed
  logic s3_subtract;
  logic s3_sign;
  logic s3_zero_sign;
  exp_t s3_exponent;
  logic [OperandWidth-1:LowWidth] s3_big;
  logic [OperandWidth-1:LowWidth] s3_small;
  logic [LowWidth:0] s3_sum_low;
  logic s3_inf;
  logic s3_inf_sign;
  logic s3_nan;

  always_ff @(posedge clk) begin
    s3_subtract <= subtract;
    s3_sign <= addend_larger ? s2_addend_sign : s2_product_sign;
    s3_zero_sign <= s2_product_sign & s2_addend_sign;
    s3_exponent <= big_exponent + exp_t'(1);
    s3_big <= big_extended[OperandWidth-1:LowWidth];
    s3_small <= small_addend[OperandWidth-1:LowWidth];
    s3_sum_low <= sum_low;
    s3_inf <= s2_inf;
    s3_inf_sign <= s2_inf_sign;
    s3_nan <= s2_nan;
  end

  // stage 4: upper bits of the sum
  logic [SumWidth-1:LowWidth] sum_high;
  logic [SumWidth-1:0] sum;

  assign sum_high = {1'b0, s3_big} + {s3_subtract, s3_small} + (SumWidth - LowWidth)'(s3_sum_low[LowWidth]);
  assign sum = {sum_high, s3_sum_low[LowWidth-1:0]};

  logic s4_sign;
  logic s4_zero_sign;
  exp_t s4_exponent;
  logic [SumWidth-1:0] s4_sum;
  logic s4_inf;
  logic s4_nan;

  always_ff @(posedge clk) begin
    s4_sign <= s3_inf ? s3_inf_sign : s3_sign;
    s4_zero_sign <= s3_zero_sign;
    s4_exponent <= s3_exponent;
    s4_sum <= sum;
    s4_inf <= s3_inf;
    s4_nan <= s3_nan;
  end

  // stage 5: normalize, round and pack
  logic [CountWidth-1:0] leading_zeros;
  logic sum_zero;
  logic [SumWidth-1:0] normalized;
  exp_t result_exponent;
  logic result_sign;
  logic [31:0] packed_result;

  mel_fp_lzc #(
      .WIDTH(SumWidth)
  ) u_lzc (
      .value(s4_sum),
      .count(leading_zeros)
  );

  assign sum_zero = (s4_sum == '0);
  assign normalized = s4_sum << leading_zeros;
  assign result_exponent = s4_exponent - exp_t'(leading_zeros);
  assign result_sign = (sum_zero && !s4_inf) ? s4_zero_sign : s4_sign;

  mel_fp_pack #(
      .EXP_WIDTH(ExpWidth)
  ) u_pack (
      .sign(result_sign),
      .exponent(result_exponent),
      .fraction(normalized[SumWidth-2-:23]),
      .guard(normalized[SumWidth-25]),
      .sticky(|normalized[SumWidth-26:0]),
      .zero(sum_zero),
      .infinity(s4_inf),
      .nan(s4_nan),
      .result(packed_result)
  );

  always_ff @(posedge clk) begin
    y <= packed_result;
  end

`ifndef SYNTHESIS
  localparam int unsigned OutputLatency = mel_pkg::MEL_FP_FMA_LAT;

  // the stages hold arbitrary values until the first operands have passed through
  a_no_subnormal_output :
  assert property (@(posedge clk) 1'b1 |-> ##(OutputLatency) ($isunknown(
      y
  ) || (y[30:23] != 8'd0) || (y[22:0] == 23'd0)))
  else $error("mel_fp_fma: subnormal result %08h", y);

  a_canonical_nan :
  assert property (@(posedge clk) 1'b1 |-> ##(OutputLatency) ($isunknown(
      y
  ) || (y[30:23] != 8'hFF) || (y[22:0] == 23'd0) || (y == 32'h7FC0_0000)))
  else $error("mel_fp_fma: non-canonical nan %08h", y);
`endif

endmodule

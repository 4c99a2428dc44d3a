module mel_fp_mul (
    input logic clk,
    input logic [31:0] a,
    input logic [31:0] b,
    output logic [31:0] y
);

  localparam int unsigned Stages = 3;
  localparam int unsigned ExpWidth = 10;
  localparam int unsigned SliceWidth = 4;
  localparam int unsigned SliceCount = 24 / SliceWidth;
  localparam int unsigned PartialWidth = 24 + SliceWidth;
  localparam logic signed [ExpWidth-1:0] Bias = ExpWidth'(127);

  typedef logic signed [ExpWidth-1:0] exp_t;

  if (mel_pkg::MEL_FP_MUL_LAT != Stages) begin : g_latency_check
    $error("mel_fp_mul has %0d stages, mel_pkg says %0d", Stages, mel_pkg::MEL_FP_MUL_LAT);
  end

  // operand decode
  logic a_zero;
  logic b_zero;
  logic a_inf;
  logic b_inf;
  logic a_nan;
  logic b_nan;
  logic [23:0] a_mantissa;
  logic [23:0] b_mantissa;

  assign a_zero = (a[30:23] == 8'd0);
  assign b_zero = (b[30:23] == 8'd0);
  assign a_inf = (a[30:23] == 8'hFF) && (a[22:0] == 23'd0);
  assign b_inf = (b[30:23] == 8'hFF) && (b[22:0] == 23'd0);
  assign a_nan = (a[30:23] == 8'hFF) && (a[22:0] != 23'd0);
  assign b_nan = (b[30:23] == 8'hFF) && (b[22:0] != 23'd0);
  assign a_mantissa = {1'b1, a[22:0]};
  assign b_mantissa = {1'b1, b[22:0]};

  // stage 1: partial products, one per slice of b
  logic s1_sign;
  exp_t s1_exponent;
  logic [PartialWidth-1:0] s1_partial[SliceCount];
  logic s1_zero;
  logic s1_inf;
  logic s1_nan;

  logic [PartialWidth-1:0] partial[SliceCount];

  for (genvar i = 0; i < SliceCount; i++) begin : g_slice
    mel_fp_slice_product u_slice (
        .a      (a_mantissa),
        .b      (b_mantissa[i*SliceWidth+:SliceWidth]),
        .product(partial[i])
    );
  end

  always_ff @(posedge clk) begin
    s1_sign <= a[31] ^ b[31];
    s1_exponent <= exp_t'(a[30:23]) + exp_t'(b[30:23]) - Bias;
    for (int i = 0; i < SliceCount; i++) begin
      s1_partial[i] <= partial[i];
    end
    s1_nan  <= a_nan || b_nan || (a_inf && b_zero) || (a_zero && b_inf);
    s1_inf  <= a_inf || b_inf;
    s1_zero <= a_zero || b_zero;
  end

  // stage 2: product sum
  logic [47:0] product;
  logic s2_sign;
  exp_t s2_exponent;
  exp_t s2_exponent_next;
  logic [47:22] s2_product;
  logic s2_sticky;
  logic s2_zero;
  logic s2_inf;
  logic s2_nan;

  mel_fp_product_sum #(
      .SLICE_WIDTH  (SliceWidth),
      .PARTIAL_WIDTH(PartialWidth)
  ) u_product_sum (
      .partial(s1_partial),
      .product(product)
  );

  // the normalizing shift waits for stage 3, because the product sum alone fills this cycle
  always_ff @(posedge clk) begin
    s2_sign <= s1_sign;
    s2_exponent <= s1_exponent;
    s2_exponent_next <= s1_exponent + exp_t'(1);
    s2_product <= product[47:22];
    s2_sticky <= |product[21:0];
    s2_zero <= s1_zero;
    s2_inf <= s1_inf;
    s2_nan <= s1_nan;
  end

  // stage 3: normalize, round and pack
  exp_t exponent;
  logic [22:0] fraction;
  logic guard;
  logic sticky;
  logic [31:0] packed_result;

  always_comb begin
    if (s2_product[47]) begin
      exponent = s2_exponent_next;
      fraction = s2_product[46:24];
      guard = s2_product[23];
      sticky = s2_product[22] | s2_sticky;
    end else begin
      exponent = s2_exponent;
      fraction = s2_product[45:23];
      guard = s2_product[22];
      sticky = s2_sticky;
    end
  end

  mel_fp_pack #(
      .EXP_WIDTH(ExpWidth)
  ) u_pack (
      .sign(s2_sign),
      .exponent(exponent),
      .fraction(fraction),
      .guard(guard),
      .sticky(sticky),
      .zero(s2_zero),
      .infinity(s2_inf),
      .nan(s2_nan),
      .result(packed_result)
  );

  always_ff @(posedge clk) begin
    y <= packed_result;
  end

`ifndef SYNTHESIS
  localparam int unsigned OutputLatency = mel_pkg::MEL_FP_MUL_LAT;

  // the stages hold arbitrary values until the first operands have passed through
  a_no_subnormal_output :
  assert property (@(posedge clk) 1'b1 |-> ##(OutputLatency) ($isunknown(
      y
  ) || (y[30:23] != 8'd0) || (y[22:0] == 23'd0)))
  else $error("mel_fp_mul: subnormal result %08h", y);

  a_canonical_nan :
  assert property (@(posedge clk) 1'b1 |-> ##(OutputLatency) ($isunknown(
      y
  ) || (y[30:23] != 8'hFF) || (y[22:0] == 23'd0) || (y == 32'h7FC0_0000)))
  else $error("mel_fp_mul: non-canonical nan %08h", y);
`endif

endmodule

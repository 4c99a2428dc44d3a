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
  localparam int unsigned ProductWidth = 48;
  localparam int unsigned AddendWidth = 24;
  localparam int unsigned ProductLsb = 1;
  localparam int unsigned WindowGap = 2;
  localparam int unsigned WindowWidth = AddendWidth + WindowGap + ProductWidth + ProductLsb;
  localparam int unsigned SumWidth = WindowWidth + 1;
  localparam int unsigned AlignWidth = WindowWidth + AddendWidth;
  localparam int unsigned ShiftLimit = WindowWidth;
  localparam int unsigned ShiftWidth = $clog2(ShiftLimit + 1);
  localparam int unsigned CountWidth = $clog2(WindowWidth + 1);
  localparam int unsigned SelectLoads = 25;

  // groups of at most SelectLoads bits, each driven by its own copy of a select
  function automatic int unsigned group_count(int unsigned width);
    return (width + SelectLoads - 1) / SelectLoads;
  endfunction

  function automatic int unsigned group_top(int unsigned group, int unsigned width);
    return ((group + 1) * SelectLoads > width) ? width - 1 : (group + 1) * SelectLoads - 1;
  endfunction

  localparam int unsigned AlignCopies = group_count(AlignWidth);
  localparam int unsigned WindowCopies = group_count(WindowWidth);
  localparam int unsigned SumCopies = group_count(SumWidth);
  localparam int unsigned ProductCopies = group_count(ProductWidth);
  localparam logic signed [ExpWidth-1:0] Bias = ExpWidth'(127);

  // biased exponent of the window's top bit is ea + eb - WindowBias when the product sets it
  localparam logic signed [ExpWidth-1:0] WindowBias =
      Bias + ExpWidth'(ProductWidth - 2 + ProductLsb + 1) - ExpWidth'(WindowWidth);

  typedef logic signed [ExpWidth-1:0] exp_t;
  typedef logic [ShiftWidth-1:0] shift_t;
  typedef logic [CountWidth-1:0] count_t;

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
  logic product_zero;
  logic product_sign;
  logic product_inf;
  logic [23:0] a_mantissa;
  logic [23:0] b_mantissa;
  logic [AddendWidth-1:0] addend_mantissa;

  assign a_zero = (a[30:23] == 8'd0);
  assign b_zero = (b[30:23] == 8'd0);
  assign c_zero = (c[30:23] == 8'd0);
  assign a_inf = (a[30:23] == 8'hFF) && (a[22:0] == 23'd0);
  assign b_inf = (b[30:23] == 8'hFF) && (b[22:0] == 23'd0);
  assign c_inf = (c[30:23] == 8'hFF) && (c[22:0] == 23'd0);
  assign a_nan = (a[30:23] == 8'hFF) && (a[22:0] != 23'd0);
  assign b_nan = (b[30:23] == 8'hFF) && (b[22:0] != 23'd0);
  assign c_nan = (c[30:23] == 8'hFF) && (c[22:0] != 23'd0);
  assign product_zero = a_zero || b_zero;
  assign product_sign = a[31] ^ b[31];
  assign product_inf = a_inf || b_inf;

  // a zero addend is cleared here and a zero product after its sum, so the add needs no case
  assign a_mantissa = {1'b1, a[22:0]};
  assign b_mantissa = {1'b1, b[22:0]};
  assign addend_mantissa = c_zero ? '0 : {1'b1, c[22:0]};

  // alignment from the exponents alone
  exp_t   alignment;
  exp_t   product_top_exponent;
  logic   addend_leads;
  shift_t shift;

  assign alignment = exp_t'(a[30:23]) + exp_t'(b[30:23]) - exp_t'(c[30:23]) - WindowBias;
  assign product_top_exponent = exp_t'(a[30:23]) + exp_t'(b[30:23]) - WindowBias;
  assign addend_leads = !c_zero && (product_zero || (alignment < 0));

  always_comb begin
    if (product_zero || (alignment < 0)) begin
      shift = '0;
    end else if (alignment > exp_t'(ShiftLimit)) begin
      shift = ShiftWidth'(ShiftLimit);
    end else begin
      shift = alignment[ShiftWidth-1:0];
    end
  end

  // stage 1: partial products and the alignment shift count
  logic [PartialWidth-1:0] s1_partial[SliceCount];
  // The copies of a select are kept, because synthesis would join equal registers and drive
  // every group of bits from one net again.
  (* keep *) logic s1_product_zero[ProductCopies];
  logic [AddendWidth-1:0] s1_addend;
  (* keep *) shift_t s1_shift[AlignCopies];
  (* keep *) logic s1_subtract[WindowCopies];
  exp_t s1_exponent;
  logic s1_product_sign;
  logic s1_zero_sign;
  logic s1_inf;
  logic s1_inf_sign;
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
    for (int i = 0; i < SliceCount; i++) begin
      s1_partial[i] <= partial[i];
    end
    for (int copy = 0; copy < ProductCopies; copy++) begin
      s1_product_zero[copy] <= product_zero;
    end
    s1_addend <= addend_mantissa;
    for (int copy = 0; copy < AlignCopies; copy++) begin
      s1_shift[copy] <= shift;
    end
    for (int copy = 0; copy < WindowCopies; copy++) begin
      s1_subtract[copy] <= product_sign ^ c[31];
    end
    s1_exponent <= addend_leads ? exp_t'(c[30:23]) : product_top_exponent;
    s1_product_sign <= product_sign;
    s1_zero_sign <= product_sign & c[31];
    s1_inf <= product_inf || c_inf;
    s1_inf_sign <= product_inf ? product_sign : c[31];
    s1_nan <= a_nan || b_nan || c_nan || (a_inf && b_zero) || (a_zero && b_inf) ||
        (product_inf && c_inf && (product_sign != c[31]));
  end

  // stage 2: product sum beside the addend shift
  logic [ProductWidth-1:0] product;

  mel_fp_product_sum #(
      .SLICE_WIDTH  (SliceWidth),
      .PARTIAL_WIDTH(PartialWidth)
  ) u_product_sum (
      .partial(s1_partial),
      .product(product)
  );

  logic [ProductWidth-1:0] kept_product;

  for (genvar copy = 0; copy < ProductCopies; copy++) begin : g_product_zero
    localparam int unsigned Low = copy * SelectLoads;
    localparam int unsigned High = group_top(copy, ProductWidth);

    assign kept_product[High:Low] = s1_product_zero[copy] ? '0 : product[High:Low];
  end

  // each copy of the shift count selects one group of bits in every level
  logic [AlignWidth-1:0] align_level[ShiftWidth+1];

  assign align_level[0] = {s1_addend, WindowWidth'(0)};

  for (genvar level = 0; level < ShiftWidth; level++) begin : g_align_level
    logic [AlignWidth-1:0] moved;

    assign moved = align_level[level] >> (2 ** level);

    for (genvar copy = 0; copy < AlignCopies; copy++) begin : g_group
      localparam int unsigned Low = copy * SelectLoads;
      localparam int unsigned High = group_top(copy, AlignWidth);

      assign align_level[level+1][High:Low] =
          s1_shift[copy][level] ? moved[High:Low] : align_level[level][High:Low];
    end
  end

  // bits shifted out of the window stay as one sticky bit below the product
  logic [WindowWidth-1:0] aligned;
  logic [WindowWidth-1:0] addend_term;

  assign aligned = {
    align_level[ShiftWidth][AlignWidth-1-:WindowWidth-1], |align_level[ShiftWidth][AddendWidth:0]
  };

  for (genvar copy = 0; copy < WindowCopies; copy++) begin : g_invert
    localparam int unsigned Low = copy * SelectLoads;
    localparam int unsigned High = group_top(copy, WindowWidth);

    assign addend_term[High:Low] = aligned[High:Low] ^ {(High - Low + 1) {s1_subtract[copy]}};
  end

  logic [ProductWidth-1:0] s2_product;
  logic [SumWidth-1:0] s2_addend;
  (* keep *) logic s2_subtract[SumCopies];
  exp_t s2_exponent;
  logic s2_product_sign;
  logic s2_zero_sign;
  logic s2_inf;
  logic s2_inf_sign;
  logic s2_nan;

  always_ff @(posedge clk) begin
    s2_product <= kept_product;
    s2_addend  <= {s1_subtract[0], addend_term};
    for (int copy = 0; copy < SumCopies; copy++) begin
      s2_subtract[copy] <= s1_subtract[WindowCopies-1];
    end
    s2_exponent <= s1_exponent;
    s2_product_sign <= s1_product_sign;
    s2_zero_sign <= s1_zero_sign;
    s2_inf <= s1_inf;
    s2_inf_sign <= s1_inf_sign;
    s2_nan <= s1_nan;
  end

  // stage 3: the sum and its complement, from one carry tree
  logic [SumWidth-1:0] product_term;
  logic [SumWidth-1:0] partial_sum;
  logic [SumWidth-1:0] partial_sum_plus_one;
  logic [SumWidth-1:0] sum;

  assign product_term = SumWidth'({s2_product, ProductLsb'(0)});

  mel_fp_compound_add #(
      .WIDTH(SumWidth)
  ) u_sum (
      .a(product_term),
      .b(s2_addend),
      .sum(partial_sum),
      .sum_plus_one(partial_sum_plus_one)
  );

  // the plus-one sum completes the two's complement of an inverted addend
  for (genvar copy = 0; copy < SumCopies; copy++) begin : g_carry_in
    localparam int unsigned Low = copy * SelectLoads;
    localparam int unsigned High = group_top(copy, SumWidth);

    assign sum[High:Low] =
        s2_subtract[copy] ? partial_sum_plus_one[High:Low] : partial_sum[High:Low];
  end

  // a negative sum has the complement of the sum without carry in as its magnitude
  logic [WindowWidth-1:0] s3_sum;
  logic [WindowWidth-1:0] s3_complement;
  (* keep *) logic s3_negative[WindowCopies];
  exp_t s3_exponent;
  logic s3_product_sign;
  logic s3_zero_sign;
  logic s3_inf;
  logic s3_inf_sign;
  logic s3_nan;

  always_ff @(posedge clk) begin
    s3_sum <= sum[WindowWidth-1:0];
    s3_complement <= ~partial_sum[WindowWidth-1:0];
    for (int copy = 0; copy < WindowCopies; copy++) begin
      s3_negative[copy] <= sum[SumWidth-1];
    end
    s3_exponent <= s2_exponent;
    s3_product_sign <= s2_product_sign;
    s3_zero_sign <= s2_zero_sign;
    s3_inf <= s2_inf;
    s3_inf_sign <= s2_inf_sign;
    s3_nan <= s2_nan;
  end

  // stage 4: magnitude and leading zeros
  logic [WindowWidth-1:0] magnitude;
  count_t leading_zeros;
  logic sum_zero;

  for (genvar copy = 0; copy < WindowCopies; copy++) begin : g_magnitude
    localparam int unsigned Low = copy * SelectLoads;
    localparam int unsigned High = group_top(copy, WindowWidth);

    assign magnitude[High:Low] = s3_negative[copy] ? s3_complement[High:Low] : s3_sum[High:Low];
  end

  assign sum_zero = (s3_sum == '0) && !s3_negative[0];

  mel_fp_lzc #(
      .WIDTH(WindowWidth)
  ) u_lzc (
      .value(magnitude),
      .count(leading_zeros)
  );

  logic [WindowWidth-1:0] s4_magnitude;
  (* keep *) count_t s4_count[WindowCopies];
  exp_t s4_exponent;
  logic s4_sign;
  logic s4_zero;
  logic s4_inf;
  logic s4_nan;

  always_ff @(posedge clk) begin
    s4_magnitude <= magnitude;
    for (int copy = 0; copy < WindowCopies; copy++) begin
      s4_count[copy] <= leading_zeros;
    end
    s4_exponent <= s3_exponent - exp_t'(leading_zeros);
    if (s3_inf) begin
      s4_sign <= s3_inf_sign;
    end else if (sum_zero) begin
      s4_sign <= s3_zero_sign;
    end else begin
      s4_sign <= s3_product_sign ^ s3_negative[WindowCopies-1];
    end
    s4_zero <= sum_zero;
    s4_inf  <= s3_inf;
    s4_nan  <= s3_nan;
  end

  // stage 5: normalize, round and pack
  logic [WindowWidth-1:0] normal_level[CountWidth+1];

  assign normal_level[0] = s4_magnitude;

  for (genvar level = 0; level < CountWidth; level++) begin : g_normal_level
    logic [WindowWidth-1:0] moved;

    assign moved = normal_level[level] << (2 ** level);

    for (genvar copy = 0; copy < WindowCopies; copy++) begin : g_group
      localparam int unsigned Low = copy * SelectLoads;
      localparam int unsigned High = group_top(copy, WindowWidth);

      assign normal_level[level+1][High:Low] =
          s4_count[copy][level] ? moved[High:Low] : normal_level[level][High:Low];
    end
  end

  logic [WindowWidth-1:0] normalized;
  logic [31:0] packed_result;

  assign normalized = normal_level[CountWidth];

  mel_fp_pack #(
      .EXP_WIDTH(ExpWidth)
  ) u_pack (
      .sign(s4_sign),
      .exponent(s4_exponent),
      .fraction(normalized[WindowWidth-2-:23]),
      .guard(normalized[WindowWidth-25]),
      .sticky(|normalized[WindowWidth-26:0]),
      .zero(s4_zero),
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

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
  localparam int unsigned AlignWidth = OperandWidth - 1;
  localparam int unsigned NearWidth = 25;
  localparam int unsigned ShiftLimit = 31;
  localparam int unsigned ShiftCountWidth = $clog2(ShiftLimit + 1);
  localparam int unsigned CountWidth = $clog2(SumWidth + 1);
  localparam int unsigned SelectLoads = 14;

  // groups of at most SelectLoads bits, each driven by its own copy of a select
  function automatic int unsigned group_count(int unsigned width);
    return (width + SelectLoads - 1) / SelectLoads;
  endfunction

  function automatic int unsigned group_top(int unsigned group, int unsigned width);
    return ((group + 1) * SelectLoads > width) ? width - 1 : (group + 1) * SelectLoads - 1;
  endfunction

  localparam int unsigned AlignCopies = group_count(AlignWidth);
  localparam int unsigned NearCopies = group_count(NearWidth);
  localparam int unsigned SumCopies = group_count(SumWidth);

  typedef logic signed [ExpWidth-1:0] exp_t;
  typedef logic [ShiftCountWidth-1:0] shift_t;
  typedef logic [CountWidth-1:0] count_t;

  if (mel_pkg::MEL_FP_ADD_LAT != Stages) begin : g_latency_check
    $error("mel_fp_add has %0d stages, mel_pkg says %0d", Stages, mel_pkg::MEL_FP_ADD_LAT);
  end

  // operand decode
  logic a_inf;
  logic b_inf;
  logic a_nan;
  logic b_nan;
  logic subtract;
  logic [30:0] a_magnitude;
  logic [30:0] b_magnitude;

  assign a_inf = (a[30:23] == 8'hFF) && (a[22:0] == 23'd0);
  assign b_inf = (b[30:23] == 8'hFF) && (b[22:0] == 23'd0);
  assign a_nan = (a[30:23] == 8'hFF) && (a[22:0] != 23'd0);
  assign b_nan = (b[30:23] == 8'hFF) && (b[22:0] != 23'd0);
  assign subtract = a[31] ^ b[31];

  // subnormals compare and add as zero
  assign a_magnitude = (a[30:23] == 8'd0) ? 31'd0 : a[30:0];
  assign b_magnitude = (b[30:23] == 8'd0) ? 31'd0 : b[30:0];

  // The exponent difference comes from one carry tree and not from the magnitude compare: the
  // plus-one sum is ea - eb, and when that is negative the complement of the plain sum is eb - ea.
  /* verilator lint_off UNUSEDSIGNAL */  // the sign of the plain sum is not needed
  logic [8:0] exponent_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [8:0] exponent_sum_plus_one;
  logic [7:0] exponent_difference;

  mel_fp_compound_add #(
      .WIDTH(9)
  ) u_exponent (
      .a           ({1'b0, a[30:23]}),
      .b           ({1'b1, ~b[30:23]}),
      .sum         (exponent_sum),
      .sum_plus_one(exponent_sum_plus_one)
  );

  assign exponent_difference = exponent_sum_plus_one[8] ? ~exponent_sum[7:0] :
      exponent_sum_plus_one[7:0];

  // magnitude compare as a tree, most significant bits first
  logic [31:0] a_padded;
  logic [31:0] b_padded;
  logic compare_greater[64];
  logic compare_equal[64];

  assign a_padded = {1'b0, a_magnitude};
  assign b_padded = {1'b0, b_magnitude};

  for (genvar i = 0; i < 32; i++) begin : g_compare_leaf
    assign compare_greater[32+i] = b_padded[31-i] & !a_padded[31-i];
    assign compare_equal[32+i]   = b_padded[31-i] == a_padded[31-i];
  end

  // node n joins children 2n (upper bits) and 2n+1
  for (genvar n = 31; n >= 1; n--) begin : g_compare_node
    assign compare_greater[n] =
        compare_greater[2*n] | (compare_equal[2*n] & compare_greater[2*n+1]);
    assign compare_equal[n] = compare_equal[2*n] & compare_equal[2*n+1];
  end

  assign compare_greater[0] = 1'b0;
  assign compare_equal[0]   = 1'b0;

  // swap so the larger magnitude comes first
  logic swap;
  logic [30:0] larger;
  logic [30:0] smaller;
  logic [23:0] smaller_mantissa;

  assign swap = compare_greater[1];
  assign larger = swap ? b_magnitude : a_magnitude;
  assign smaller = swap ? a_magnitude : b_magnitude;
  assign smaller_mantissa = {smaller[30:23] != 8'd0, smaller[22:0]};

  // far alignment, and the smaller mantissa bits it moves below the round bit
  shift_t shift;
  logic near;
  logic [23:0] sticky_mask;

  assign shift = (exponent_difference > 8'(ShiftLimit)) ? shift_t'(ShiftLimit) :
      exponent_difference[ShiftCountWidth-1:0];
  assign near = subtract && (exponent_difference <= 8'd1);

  for (genvar i = 0; i < 24; i++) begin : g_sticky_mask
    assign sticky_mask[i] = (shift >= shift_t'(i + ExtraBits));
  end

  // stage 1: ordered operands, the path and the shift counts
  // The copies of a select are kept, because synthesis would join equal registers and drive
  // every group of bits from one net again.
  (* keep *) logic s1_near[SumCopies+1];
  (* keep *) logic s1_near_shift[NearCopies];
  (* keep *) shift_t s1_shift[AlignCopies];
  (* keep *) logic s1_invert[SumCopies];
  (* keep *) logic s1_carry_in[SumCopies];
  logic s1_sticky;
  logic s1_sign;
  logic s1_zero_sign;
  logic [7:0] s1_exponent;
  logic [23:0] s1_larger_mantissa;
  logic [23:0] s1_smaller_mantissa;
  logic s1_sum_zero;
  logic s1_inf;
  logic s1_inf_sign;
  logic s1_nan;

  always_ff @(posedge clk) begin
    for (int copy = 0; copy <= SumCopies; copy++) begin
      s1_near[copy] <= near;
    end
    for (int copy = 0; copy < SumCopies; copy++) begin
      s1_invert[copy]   <= subtract;
      s1_carry_in[copy] <= subtract;
    end
    // the near path sees exponent differences of 0 and 1 only
    for (int copy = 0; copy < NearCopies; copy++) begin
      s1_near_shift[copy] <= exponent_difference[0];
    end
    for (int copy = 0; copy < AlignCopies; copy++) begin
      s1_shift[copy] <= shift;
    end
    s1_sticky <= |(smaller_mantissa & sticky_mask);
    s1_sign <= swap ? b[31] : a[31];
    s1_zero_sign <= a[31] & b[31];
    s1_exponent <= larger[30:23];
    s1_larger_mantissa <= {larger[30:23] != 8'd0, larger[22:0]};
    s1_smaller_mantissa <= smaller_mantissa;
    // only equal magnitudes cancel, so the zero sum is known here, ahead of the add
    s1_sum_zero <= compare_equal[1] && (subtract || (a_magnitude == 31'd0));
    s1_inf <= a_inf || b_inf;
    s1_inf_sign <= a_inf ? a[31] : b[31];
    s1_nan <= a_nan || b_nan || (a_inf && b_inf && subtract);
  end

  // stage 2, far path: align with guard, round and sticky, then add or subtract
  logic [AlignWidth-1:0] align_level[ShiftCountWidth+1];

  assign align_level[0] = {s1_smaller_mantissa, 2'b00};

  for (genvar level = 0; level < ShiftCountWidth; level++) begin : g_align_level
    logic [AlignWidth-1:0] moved;

    assign moved = align_level[level] >> (2 ** level);

    for (genvar copy = 0; copy < AlignCopies; copy++) begin : g_group
      localparam int unsigned Low = copy * SelectLoads;
      localparam int unsigned High = group_top(copy, AlignWidth);

      assign align_level[level+1][High:Low] =
          s1_shift[copy][level] ? moved[High:Low] : align_level[level][High:Low];
    end
  end

  logic [SumWidth-1:0] far_aligned;
  logic [SumWidth-1:0] far_term;
  logic [SumWidth-1:0] far_partial;
  logic [SumWidth-1:0] far_partial_plus_one;
  logic [SumWidth-1:0] far_sum;
  count_t far_count;

  assign far_aligned = {1'b0, align_level[ShiftCountWidth], s1_sticky};

  for (genvar copy = 0; copy < SumCopies; copy++) begin : g_invert
    localparam int unsigned Low = copy * SelectLoads;
    localparam int unsigned High = group_top(copy, SumWidth);

    assign far_term[High:Low] = far_aligned[High:Low] ^ {(High - Low + 1) {s1_invert[copy]}};
  end

  mel_fp_compound_add #(
      .WIDTH(SumWidth)
  ) u_far (
      .a           ({1'b0, s1_larger_mantissa, ExtraBits'(0)}),
      .b           (far_term),
      .sum         (far_partial),
      .sum_plus_one(far_partial_plus_one)
  );

  // the plus-one sum completes the two's complement of the inverted operand
  for (genvar copy = 0; copy < SumCopies; copy++) begin : g_carry_in
    localparam int unsigned Low = copy * SelectLoads;
    localparam int unsigned High = group_top(copy, SumWidth);

    assign far_sum[High:Low] =
        s1_carry_in[copy] ? far_partial_plus_one[High:Low] : far_partial[High:Low];
  end

  // a far sum has its leading one at one of the top three bits
  assign far_count = far_sum[SumWidth-1] ? count_t'(0) :
      far_sum[SumWidth-2] ? count_t'(1) : count_t'(2);

  // stage 2, near path: subtract with at most a one-bit alignment, and anticipate the leading
  // zeros from the operands beside it
  logic [NearWidth-1:0] near_minuend;
  logic [NearWidth-1:0] near_unshifted;
  logic [NearWidth-1:0] near_shifted;
  logic [NearWidth-1:0] near_subtrahend;
  logic [NearWidth-1:0] near_difference;
  logic [ SumWidth-1:0] near_sum;

  assign near_minuend   = {s1_larger_mantissa, 1'b0};
  assign near_unshifted = {s1_smaller_mantissa, 1'b0};
  assign near_shifted   = {1'b0, s1_smaller_mantissa};

  for (genvar copy = 0; copy < NearCopies; copy++) begin : g_near_shift
    localparam int unsigned Low = copy * SelectLoads;
    localparam int unsigned High = group_top(copy, NearWidth);

    assign near_subtrahend[High:Low] =
        s1_near_shift[copy] ? near_shifted[High:Low] : near_unshifted[High:Low];
  end

  assign near_difference = near_minuend - near_subtrahend;
  assign near_sum = {1'b0, near_difference, 2'b00};

  // The indicator marks each bit where the operands differ and the bit below does not borrow.
  // The difference leads at its leading one or one bit lower, so stage 3 may shift once more.
  logic [NearWidth-1:0] near_borrow;
  logic [NearWidth-1:0] near_indicator;
  count_t near_count;

  assign near_borrow = ~near_minuend & near_subtrahend;
  assign near_indicator = (near_minuend ^ near_subtrahend) & ~(near_borrow << 1);

  mel_fp_lzc #(
      .WIDTH(SumWidth)
  ) u_lzc (
      .value({1'b0, near_indicator, 2'b00}),
      .count(near_count)
  );

  // the paths join ahead of the normalizing shift
  logic [SumWidth-1:0] joined_sum;

  for (genvar copy = 0; copy < SumCopies; copy++) begin : g_join
    localparam int unsigned Low = copy * SelectLoads;
    localparam int unsigned High = group_top(copy, SumWidth);

    assign joined_sum[High:Low] = s1_near[copy] ? near_sum[High:Low] : far_sum[High:Low];
  end

  logic [SumWidth-1:0] s2_sum;
  (* keep *) count_t s2_count[SumCopies];
  logic s2_sign;
  exp_t s2_exponent;
  logic s2_zero;
  logic s2_inf;
  logic s2_nan;

  // the sum MSB sits one binade above the larger operand
  always_ff @(posedge clk) begin
    s2_sum <= joined_sum;
    for (int copy = 0; copy < SumCopies; copy++) begin
      s2_count[copy] <= s1_near[SumCopies] ? near_count : far_count;
    end
    s2_sign <= s1_inf ? s1_inf_sign : (s1_sum_zero ? s1_zero_sign : s1_sign);
    s2_exponent <= exp_t'(s1_exponent) + exp_t'(1);
    s2_zero <= s1_sum_zero;
    s2_inf <= s1_inf;
    s2_nan <= s1_nan;
  end

  // stage 3: normalize, round and pack
  logic [SumWidth-1:0] normal_level[CountWidth+1];

  assign normal_level[0] = s2_sum;

  for (genvar level = 0; level < CountWidth; level++) begin : g_normal_level
    logic [SumWidth-1:0] moved;

    assign moved = normal_level[level] << (2 ** level);

    for (genvar copy = 0; copy < SumCopies; copy++) begin : g_group
      localparam int unsigned Low = copy * SelectLoads;
      localparam int unsigned High = group_top(copy, SumWidth);

      assign normal_level[level+1][High:Low] =
          s2_count[copy][level] ? moved[High:Low] : normal_level[level][High:Low];
    end
  end

  // one more place after a short anticipated count
  logic [SumWidth-1:0] shifted;
  logic short_count;
  logic [SumWidth-1:0] normalized;
  exp_t result_exponent;
  logic [31:0] packed_result;

  assign shifted = normal_level[CountWidth];
  assign short_count = !shifted[SumWidth-1];
  assign normalized = short_count ? shifted << 1 : shifted;
  assign result_exponent = s2_exponent - exp_t'(s2_count[0]) - exp_t'(short_count);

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

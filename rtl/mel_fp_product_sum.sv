module mel_fp_product_sum #(
    parameter int unsigned SLICE_WIDTH   = 4,
    parameter int unsigned PARTIAL_WIDTH = 24 + SLICE_WIDTH
) (
    input  logic [PARTIAL_WIDTH-1:0] partial[6],
    output logic [             47:0] product
);

  localparam int unsigned Slices = 6;
  localparam int unsigned ProductWidth = 48;

  typedef logic [ProductWidth-1:0] product_t;

  product_t term[Slices];

  for (genvar i = 0; i < Slices; i++) begin : g_term
    assign term[i] = product_t'(partial[i]) << (i * SLICE_WIDTH);
  end

  // The terms are summed in kept compressors, because summed with + they were built as a ripple
  // chain of full adders, the latest path of the array cells.
  product_t level1_sum[2];
  product_t level1_carry[2];
  product_t level2_sum;
  product_t level2_carry;
  product_t level3_sum;
  product_t level3_carry;

  // three levels of 3:2 compressors
  for (genvar group = 0; group < 2; group++) begin : g_level1
    mel_fp_csa #(
        .WIDTH(ProductWidth)
    ) u_csa (
        .a    (term[3*group]),
        .b    (term[3*group+1]),
        .c    (term[3*group+2]),
        .sum  (level1_sum[group]),
        .carry(level1_carry[group])
    );
  end

  mel_fp_csa #(
      .WIDTH(ProductWidth)
  ) u_level2 (
      .a    (level1_sum[0]),
      .b    (level1_carry[0]),
      .c    (level1_sum[1]),
      .sum  (level2_sum),
      .carry(level2_carry)
  );

  mel_fp_csa #(
      .WIDTH(ProductWidth)
  ) u_level3 (
      .a    (level2_sum),
      .b    (level2_carry),
      .c    (level1_carry[1]),
      .sum  (level3_sum),
      .carry(level3_carry)
  );

  // prefix adder
  mel_fp_compound_add #(
      .WIDTH(ProductWidth)
  ) u_add (
      .a           (level3_sum),
      .b           (level3_carry),
      .sum         (product),
      /* verilator lint_off PINCONNECTEMPTY */  // no rounding increment here
      .sum_plus_one()
      /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule

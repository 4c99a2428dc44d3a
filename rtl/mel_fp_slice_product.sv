module mel_fp_slice_product (
    input  logic [23:0] a,
    input  logic [ 3:0] b,
    output logic [27:0] product
);

  localparam int unsigned Rows = 4;
  localparam int unsigned Width = 28;

  typedef logic [Width-1:0] word_t;

  function automatic word_t majority(word_t first, word_t second, word_t third);
    return ((first & second) | (first & third) | (second & third)) << 1;
  endfunction

  logic  [23:0] row_bits[Rows];
  word_t        row     [Rows];

  for (genvar i = 0; i < Rows; i++) begin : g_row
    assign row_bits[i] = a & {24{b[i]}};
    assign row[i] = word_t'(row_bits[i]) << i;
  end

  // The compressor levels are kept, because a slice written as a product was built as a ripple
  // chain of full adders that missed the clock behind a broadcast operand.
  (* keep *)logic [Width-1:0] level1_sum;
  (* keep *)logic [Width-1:0] level1_carry;
  (* keep *)logic [Width-1:0] level2_sum;
  (* keep *)logic [Width-1:0] level2_carry;

  // two levels of 3:2 compressors
  assign level1_sum   = row[0] ^ row[1] ^ row[2];
  assign level1_carry = majority(row[0], row[1], row[2]);
  assign level2_sum   = level1_sum ^ level1_carry ^ row[3];
  assign level2_carry = majority(level1_sum, level1_carry, row[3]);

  // prefix adder
  mel_fp_compound_add #(
      .WIDTH(Width)
  ) u_add (
      .a           (level2_sum),
      .b           (level2_carry),
      .sum         (product),
      /* verilator lint_off PINCONNECTEMPTY */  // no rounding increment here
      .sum_plus_one()
      /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule

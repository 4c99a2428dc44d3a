module tb_fp;

  import mel_model_dpi::*;

  typedef logic [31:0] word_t;

  typedef enum int {
    OP_MUL,
    OP_ADD,
    OP_FMA
  } op_e;

  typedef struct {
    logic  valid;
    word_t a;
    word_t b;
    word_t c;
    word_t expected;
    string source;
  } entry_t;

  typedef struct {
    op_e   op;
    word_t a;
    word_t b;
    word_t c;
    word_t expected;
  } spec_case_t;

  localparam int unsigned MulLatency = mel_pkg::MEL_FP_MUL_LAT;
  localparam int unsigned AddLatency = mel_pkg::MEL_FP_ADD_LAT;
  localparam int unsigned FmaLatency = mel_pkg::MEL_FP_FMA_LAT;
  localparam int unsigned DefaultCount = 1_000_000;
  localparam int unsigned MaxPrinted = 20;
  localparam word_t CanonicalNan = 32'h7FC0_0000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  word_t mul_a = '0;
  word_t mul_b = '0;
  word_t mul_y;
  word_t add_a = '0;
  word_t add_b = '0;
  word_t add_y;
  word_t fma_a = '0;
  word_t fma_b = '0;
  word_t fma_c = '0;
  word_t fma_y;

  mel_fp_mul u_mul (
      .clk(clk),
      .a  (mul_a),
      .b  (mul_b),
      .y  (mul_y)
  );

  mel_fp_add u_add (
      .clk(clk),
      .a  (add_a),
      .b  (add_b),
      .y  (add_y)
  );

  mel_fp_fma u_fma (
      .clk(clk),
      .a  (fma_a),
      .b  (fma_b),
      .c  (fma_c),
      .y  (fma_y)
  );

  // expected results, oldest first
  entry_t mul_queue[$];
  entry_t add_queue[$];
  entry_t fma_queue[$];

  int unsigned checked[3];
  int unsigned errors[3];
  int unsigned model_errors = 0;

  entry_t mul_directed[$];
  entry_t add_directed[$];
  entry_t fma_directed[$];

  word_t special[$];

  function automatic string op_name(op_e op);
    case (op)
      OP_MUL:  return "mul";
      OP_ADD:  return "add";
      default: return "fma";
    endcase
  endfunction

  function automatic word_t make_float(logic sign, int exponent, logic [22:0] fraction);
    return {sign, exponent[7:0], fraction};
  endfunction

  function automatic logic coin(int unsigned one_in);
    return ($urandom % one_in) == 0;
  endfunction

  function automatic int range(int low, int high);
    return low + int'($urandom % unsigned'(high - low + 1));
  endfunction

  function automatic word_t pick_special();
    return special[$urandom%special.size()];
  endfunction

  // fraction with only its top bits random, which makes exact ties common
  function automatic logic [22:0] short_fraction();
    int unsigned kept = $urandom % 24;
    logic [22:0] fraction = 23'($urandom);
    return (kept == 0) ? 23'd0 : (fraction >> (23 - kept)) << (23 - kept);
  endfunction

  function automatic logic [22:0] edge_fraction();
    case ($urandom % 6)
      0: return 23'd0;
      1: return 23'h7FFFFF;
      2: return 23'd1;
      3: return 23'h7FFFFF - 23'($urandom % 4);
      4: return short_fraction();
      default: return 23'($urandom);
    endcase
  endfunction

  function automatic logic [22:0] any_fraction();
    return coin(2) ? 23'($urandom) : edge_fraction();
  endfunction

  function automatic int clamp_exponent(int exponent);
    return (exponent < 0) ? 0 : (exponent > 255) ? 255 : exponent;
  endfunction

  // stimulus classes: 0 uniform patterns, 1 close exponents, 2 near a boundary, 3 normal values
  function automatic void next_mul(int unsigned kind, output word_t a, output word_t b);
    int exponent_a;
    int exponent_b;
    case (kind)
      0: begin
        a = $urandom;
        b = $urandom;
      end
      1: begin
        exponent_a = range(1, 254);
        exponent_b = clamp_exponent(127 - exponent_a + 127 + range(-3, 3));
        a = make_float(1'($urandom), exponent_a, short_fraction());
        b = make_float(1'($urandom), exponent_b, short_fraction());
      end
      2: begin
        // product exponent near the bottom or the top of the normal range
        exponent_a = range(1, 254);
        exponent_b = clamp_exponent((coin(2) ? 0 : 254) + 127 - exponent_a + range(-2, 2));
        a = make_float(1'($urandom), exponent_a, edge_fraction());
        b = make_float(1'($urandom), exponent_b, edge_fraction());
      end
      default: begin
        a = make_float(1'($urandom), range(64, 190), any_fraction());
        b = make_float(1'($urandom), range(64, 190), any_fraction());
      end
    endcase
    if (coin(64)) a = pick_special();
    if (coin(64)) b = pick_special();
  endfunction

  function automatic void next_add(int unsigned kind, output word_t a, output word_t b);
    int exponent_a;
    case (kind)
      0: begin
        a = $urandom;
        b = $urandom;
      end
      1: begin
        exponent_a = range(1, 254);
        a = make_float(1'($urandom), exponent_a, any_fraction());
        if (coin(3)) begin
          // nearly equal magnitudes of opposite sign
          b = a ^ 32'h8000_0000 ^ (32'($urandom) & ((32'd1 << range(0, 24)) - 1));
        end else begin
          b = make_float(1'($urandom), clamp_exponent(exponent_a + range(-3, 3)), any_fraction());
        end
      end
      2: begin
        exponent_a = coin(2) ? range(1, 6) : range(249, 254);
        if (coin(2)) exponent_a = range(1, 254);
        a = make_float(1'($urandom), exponent_a, edge_fraction());
        b = make_float(1'($urandom), clamp_exponent(exponent_a - range(-2, 28)), edge_fraction());
        if (coin(2)) {a, b} = {b, a};
      end
      default: begin
        a = make_float(1'($urandom), range(64, 190), any_fraction());
        b = make_float(1'($urandom), range(64, 190), any_fraction());
      end
    endcase
    if (coin(64)) a = pick_special();
    if (coin(64)) b = pick_special();
  endfunction

  function automatic void next_fma(int unsigned kind, output word_t a, output word_t b,
                                   output word_t c);
    int exponent_a;
    int exponent_b;
    int product_exponent;
    case (kind)
      0: begin
        a = $urandom;
        b = $urandom;
        c = $urandom;
      end
      1: begin
        // c close to minus the product, so the sum cancels
        a = make_float(1'($urandom), range(40, 214), any_fraction());
        b = make_float(1'($urandom), range(40, 214), any_fraction());
        c = mel_model_fp_mul(a, b) ^ 32'h8000_0000;
        if (coin(2)) c = c ^ (32'($urandom) & ((32'd1 << range(0, 10)) - 1));
        if (coin(4)) c = make_float(c[31], clamp_exponent(int'(c[30:23]) + range(-2, 2)), c[22:0]);
      end
      2: begin
        // far apart, with the product often outside the normal range
        exponent_a = range(1, 254);
        exponent_b = range(1, 254);
        product_exponent = exponent_a + exponent_b - 127;
        a = make_float(1'($urandom), exponent_a, any_fraction());
        b = make_float(1'($urandom), exponent_b, any_fraction());
        c = make_float(
            1'($urandom),
            clamp_exponent(
                product_exponent + (coin(2) ? 1 : -1) * range(20, 200)
            ),
            any_fraction()
        );
        if (c[30:23] == 8'hFF) c[22:0] = 23'd0;
      end
      default: begin
        exponent_a = range(1, 254);
        exponent_b = clamp_exponent((coin(2) ? 0 : 254) + 127 - exponent_a + range(-2, 2));
        product_exponent = exponent_a + exponent_b - 127;
        a = make_float(1'($urandom), exponent_a, edge_fraction());
        b = make_float(1'($urandom), exponent_b, edge_fraction());
        case ($urandom % 3)
          0: c = {1'($urandom), 31'd0};
          1:
          c = make_float(1'($urandom), clamp_exponent(product_exponent + range(-26, 26)),
                         edge_fraction());
          default: c = make_float(1'($urandom), range(1, 4), edge_fraction());
        endcase
      end
    endcase
    if (coin(64)) a = pick_special();
    if (coin(64)) b = pick_special();
    if (coin(64)) c = pick_special();
  endfunction

  // cases worked out by hand from the arithmetic rules
  function automatic void add_spec_cases(ref spec_case_t cases[$]);
    // zeros, infinities and nans
    cases.push_back('{OP_MUL, 32'h0000_0000, 32'h7F80_0000, 0, CanonicalNan});
    cases.push_back('{OP_MUL, 32'h0040_0000, 32'hFF80_0000, 0, CanonicalNan});
    cases.push_back('{OP_MUL, 32'h8000_0000, 32'h3F80_0000, 0, 32'h8000_0000});
    cases.push_back('{OP_MUL, 32'h807F_FFFF, 32'hC000_0000, 0, 32'h0000_0000});
    cases.push_back('{OP_MUL, 32'hFFC0_0001, 32'h3F80_0000, 0, CanonicalNan});
    cases.push_back('{OP_MUL, 32'hFF80_0000, 32'h3F80_0000, 0, 32'hFF80_0000});
    cases.push_back('{OP_ADD, 32'h3F80_0000, 32'hBF80_0000, 0, 32'h0000_0000});
    cases.push_back('{OP_ADD, 32'h8000_0000, 32'h8000_0000, 0, 32'h8000_0000});
    cases.push_back('{OP_ADD, 32'h0000_0000, 32'h8000_0000, 0, 32'h0000_0000});
    cases.push_back('{OP_ADD, 32'h1234_5678, 32'h8000_0000, 0, 32'h1234_5678});
    cases.push_back('{OP_ADD, 32'h8000_0001, 32'h8000_0001, 0, 32'h8000_0000});
    cases.push_back('{OP_ADD, 32'h0000_0001, 32'h8000_0001, 0, 32'h0000_0000});
    cases.push_back('{OP_ADD, 32'h7F80_0000, 32'hFF80_0000, 0, CanonicalNan});
    cases.push_back('{OP_ADD, 32'hFF80_0000, 32'h7F7F_FFFF, 0, 32'hFF80_0000});
    cases.push_back('{OP_FMA, 32'h0000_0000, 32'h7F80_0000, 32'h3F80_0000, CanonicalNan});
    cases.push_back('{OP_FMA, 32'h7F80_0000, 32'h3F80_0000, 32'hFF80_0000, CanonicalNan});
    cases.push_back('{OP_FMA, 32'h3F80_0000, 32'h3F80_0000, 32'hBF80_0000, 32'h0000_0000});
    cases.push_back('{OP_FMA, 32'h8000_0000, 32'h3F80_0000, 32'h8000_0000, 32'h8000_0000});
    cases.push_back('{OP_FMA, 32'hBF80_0000, 32'h0000_0000, 32'h0000_0000, 32'h0000_0000});
    cases.push_back('{OP_FMA, 32'h3F80_0000, 32'h3F80_0000, 32'hFF80_0000, 32'hFF80_0000});

    // results near 2^-126
    cases.push_back('{OP_MUL, 32'h3F7F_FFFF, 32'h0080_0000, 0, 32'h0000_0000});
    cases.push_back('{OP_MUL, 32'hBF7F_FFFF, 32'h0080_0000, 0, 32'h8000_0000});
    cases.push_back('{OP_MUL, 32'h3F7F_FFFE, 32'h0080_0001, 0, 32'h0080_0000});
    cases.push_back('{OP_MUL, 32'hBF7F_FFFE, 32'h0080_0001, 0, 32'h8080_0000});
    cases.push_back('{OP_MUL, 32'h0080_0000, 32'h3F00_0000, 0, 32'h0000_0000});
    cases.push_back('{OP_ADD, 32'h0080_0001, 32'h8080_0000, 0, 32'h0000_0000});
    cases.push_back('{OP_ADD, 32'h8080_0001, 32'h0080_0000, 0, 32'h8000_0000});
    cases.push_back('{OP_ADD, 32'h0100_0000, 32'h8080_0000, 0, 32'h0080_0000});
    cases.push_back('{OP_FMA, 32'h0D80_0000, 32'h0D80_0000, 32'h0000_0000, 32'h0000_0000});
    cases.push_back('{OP_FMA, 32'h8D80_0000, 32'h0D80_0000, 32'h0000_0000, 32'h8000_0000});
    cases.push_back('{OP_FMA, 32'h8D80_0000, 32'h0D80_0000, 32'h0080_0000, 32'h0080_0000});
    cases.push_back('{OP_FMA, 32'h0080_0001, 32'h3F80_0000, 32'h8080_0000, 32'h0000_0000});
    cases.push_back('{OP_FMA, 32'h8080_0000, 32'h3F7F_FFFF, 32'h0000_0000, 32'h8000_0000});

    // ties to even
    cases.push_back('{OP_ADD, 32'h3F80_0000, 32'h3380_0000, 0, 32'h3F80_0000});
    cases.push_back('{OP_ADD, 32'h3F80_0001, 32'h3380_0000, 0, 32'h3F80_0002});
    cases.push_back('{OP_MUL, 32'h3F80_0001, 32'h3FFF_FFFF, 0, 32'h4000_0000});
    cases.push_back('{OP_FMA, 32'h3F80_0000, 32'h3F80_0000, 32'h3380_0000, 32'h3F80_0000});
    cases.push_back('{OP_FMA, 32'h3F80_0000, 32'h3380_0000, 32'h3F80_0001, 32'h3F80_0002});

    // overflow
    cases.push_back('{OP_ADD, 32'h7F7F_FFFF, 32'h7300_0000, 0, 32'h7F80_0000});
    cases.push_back('{OP_ADD, 32'h7F7F_FFFF, 32'h7280_0000, 0, 32'h7F7F_FFFF});
    cases.push_back('{OP_ADD, 32'hFF7F_FFFF, 32'hFF7F_FFFF, 0, 32'hFF80_0000});
    cases.push_back('{OP_MUL, 32'h7F7F_FFFF, 32'h4000_0000, 0, 32'h7F80_0000});
    cases.push_back('{OP_MUL, 32'h7F7F_FFFF, 32'h3F80_0000, 0, 32'h7F7F_FFFF});

    // near and far paths of the adder
    cases.push_back('{OP_ADD, 32'h3F80_0000, 32'hBF7F_FFFF, 0, 32'h3380_0000});
    cases.push_back('{OP_ADD, 32'h4000_0000, 32'hBFFF_FFFF, 0, 32'h3400_0000});
    cases.push_back('{OP_ADD, 32'h3F80_0000, 32'hB380_0000, 0, 32'h3F7F_FFFF});
    cases.push_back('{OP_ADD, 32'h3F80_0000, 32'hB300_0000, 0, 32'h3F80_0000});
    cases.push_back('{OP_ADD, 32'h3F80_0000, 32'hB280_0000, 0, 32'h3F80_0000});
    cases.push_back('{OP_ADD, 32'h3FFF_FFFF, 32'h3400_0000, 0, 32'h4000_0000});
    cases.push_back('{OP_ADD, 32'h3FFF_FFFF, 32'h3380_0000, 0, 32'h4000_0000});
    cases.push_back('{OP_ADD, 32'h0100_0000, 32'h8080_0001, 0, 32'h0000_0000});
    cases.push_back('{OP_ADD, 32'h8100_0000, 32'h0080_0000, 0, 32'h8080_0000});

    // exact product inside fma
    cases.push_back('{OP_FMA, 32'h3F80_0001, 32'h3F80_0001, 32'hBF80_0002, 32'h2880_0000});
    cases.push_back('{OP_FMA, 32'h7F00_0000, 32'h4000_0000, 32'hFF7F_FFFF, 32'h7380_0000});
    cases.push_back('{OP_FMA, 32'h5D80_0000, 32'h5D80_0000, 32'h3F80_0000, 32'h7B80_0000});
    cases.push_back('{OP_FMA, 32'h5D80_0000, 32'h5D80_0000, 32'hBF80_0000, 32'h7B80_0000});
    cases.push_back('{OP_FMA, 32'h7180_0000, 32'h7180_0000, 32'hFF7F_FFFF, 32'h7F80_0000});
    cases.push_back('{OP_FMA, 32'h0D80_0000, 32'h0D80_0000, 32'h3F80_0000, 32'h3F80_0000});
  endfunction

  function automatic word_t model(op_e op, word_t a, word_t b, word_t c);
    case (op)
      OP_MUL:  return mel_model_fp_mul(a, b);
      OP_ADD:  return mel_model_fp_add(a, b);
      default: return mel_model_fp_fma(a, b, c);
    endcase
  endfunction

  function automatic entry_t make_entry(op_e op, word_t a, word_t b, word_t c, string source);
    return '{1'b1, a, b, c, model(op, a, b, c), source};
  endfunction

  function automatic void push_fma(word_t a, word_t b, word_t c, string source);
    fma_directed.push_back(make_entry(OP_FMA, a, b, c, source));
  endfunction

  // fma cases aimed at the alignment, the cancellation and the sign of the sum
  function automatic void add_fma_cases();
    word_t a;
    word_t b;
    word_t c;
    word_t product;
    int product_exponent;
    word_t tie_a[$];
    word_t tie_b[$];
    word_t zero_factors[$];
    word_t other_factors[$];
    word_t addends[$];
    int far_above[$];
    int far_below[$];

    // near-total cancellation with equal exponents
    for (int i = 0; i < 200; i++) begin
      a = make_float(1'($urandom), range(100, 150), 23'($urandom) >> 2);
      b = make_float(1'($urandom), range(100, 150), 23'($urandom) >> 2);
      product = mel_model_fp_mul(a, b);
      c = product ^ 32'h8000_0000;
      for (int delta = -2; delta <= 2; delta++) begin
        push_fma(a, b, {c[31], 31'(c[30:0] + delta)}, "cancel equal");
      end
    end

    // exponents one apart: the product just below a power of two with the addend above, and
    // just above one with the addend below
    for (int i = 0; i < 200; i++) begin
      product_exponent = range(60, 190);
      a = make_float(1'($urandom), 127, 23'h7F_FF00 | 23'($urandom % 256));
      b = make_float(1'($urandom), product_exponent, 23'($urandom % 256));
      c = make_float(!(a[31] ^ b[31]), product_exponent + 1, 23'($urandom % 4));
      push_fma(a, b, c, "cancel addend above");
      a = make_float(1'($urandom), 127, 23'($urandom % 256));
      b = make_float(1'($urandom), product_exponent, 23'($urandom % 256));
      c = make_float(!(a[31] ^ b[31]), product_exponent - 1, 23'h7F_FF00 | 23'($urandom % 256));
      push_fma(a, b, c, "cancel addend below");
    end

    // the sum changes sign: the addend just larger than the product, in both orders of sign
    push_fma(32'h3FC0_0000, 32'h3FC0_0000, 32'hC010_0001, "negative sum");
    push_fma(32'hBFC0_0000, 32'h3FC0_0000, 32'h4010_0001, "negative sum");
    push_fma(32'h3FFF_FFFF, 32'h3F80_0001, 32'hC000_0000, "negative sum");
    push_fma(32'h3FFF_FFFF, 32'h3FFF_FFFF, 32'hC080_0000, "negative sum");
    push_fma(32'h3F80_0001, 32'h3F80_0001, 32'hBF80_0003, "negative sum");
    push_fma(32'h3F80_0001, 32'h3F80_0001, 32'hBF80_0002, "positive sum");
    push_fma(32'h4040_0000, 32'hC0A0_0000, 32'h4170_0000, "exact cancellation");
    push_fma(32'hC040_0000, 32'hC0A0_0000, 32'hC170_0000, "exact cancellation");

    // products whose rounding is an exact tie (1.5 + 1.5 ulp) or just off one
    tie_a = '{32'h3F80_0001, 32'h3F80_0001, 32'h3F80_0003};
    tie_b = '{32'h3FC0_0000, 32'hBFC0_0000, 32'h3FC0_0000};
    far_above = '{24, 25, 26, 27, 30, 47, 48, 49, 50, 51, 60, 100};
    far_below = '{22, 23, 24, 25, 26, 47, 48, 49, 50, 51, 72, 73, 74, 75, 76, 77, 90, 120};

    // addend far above the product, where the product only rounds or breaks a tie
    foreach (far_above[i]) begin
      foreach (tie_a[j]) begin
        for (int sign = 0; sign < 2; sign++) begin
          c = make_float(1'(sign), 127 + far_above[i], 23'd0);
          push_fma(tie_a[j], tie_b[j], c, "addend far above");
          push_fma(tie_a[j], tie_b[j], c | 32'd1, "addend far above");
          push_fma(tie_a[j], tie_b[j], c | 23'h7F_FFFF, "addend far above");
        end
      end
    end

    // the product is exactly half an ulp of the addend, or just above or below that
    push_fma(32'h3F80_0000, 32'h3380_0000, 32'h3F80_0000, "addend far above");
    push_fma(32'h3F80_0001, 32'h3380_0000, 32'h3F80_0000, "addend far above");
    push_fma(32'h3F80_0000, 32'h3380_0000, 32'h3F80_0001, "addend far above");
    push_fma(32'hBF80_0000, 32'h3300_0000, 32'h3F80_0000, "addend far above");
    push_fma(32'hBF80_0001, 32'h3300_0000, 32'h3F80_0000, "addend far above");
    push_fma(32'hBF7F_FFFF, 32'h3300_0000, 32'h3F80_0000, "addend far above");
    push_fma(32'hBF80_0000, 32'h0D80_0000, 32'h3F80_0000, "addend far above");
    push_fma(32'h0080_0000, 32'h0080_0000, 32'hFF7F_FFFF, "addend far above");

    // addend far below the product, which it reaches only through the sticky bit
    foreach (far_below[i]) begin
      foreach (tie_a[j]) begin
        for (int sign = 0; sign < 2; sign++) begin
          c = make_float(1'(sign), 127 - far_below[i], 23'd0);
          push_fma(tie_a[j], tie_b[j], c, "addend far below");
          push_fma(tie_a[j], tie_b[j], c | 23'h7F_FFFF, "addend far below");
        end
      end
    end
    push_fma(32'h7F00_0000, 32'h4000_0000, 32'h0080_0000, "addend far below");
    push_fma(32'h7F7F_FFFF, 32'h3F80_0000, 32'h8080_0000, "addend far below");
    push_fma(32'h5F80_0000, 32'h5F80_0000, 32'h8100_0000, "addend far below");

    // a zero product returns the addend, whatever the other factor's exponent
    zero_factors = '{32'h0000_0000, 32'h8000_0000, 32'h0000_0001, 32'h807F_FFFF};
    other_factors = '{32'h3F80_0000, 32'h7F7F_FFFF, 32'h0080_0000, 32'hC040_0000, 32'h7F00_0000};
    addends = '{32'h3F80_0000, 32'hC040_0000, 32'h0080_0000, 32'h7F7F_FFFF, 32'h8080_0001};
    foreach (zero_factors[i]) begin
      foreach (other_factors[j]) begin
        foreach (addends[k]) begin
          push_fma(zero_factors[i], other_factors[j], addends[k], "zero product");
          push_fma(other_factors[j], zero_factors[i], addends[k], "zero product");
        end
      end
    end

    // signs of zeros, infinities and nans
    push_fma(32'h0000_0000, 32'h3F80_0000, 32'h8000_0000, "zero sign");
    push_fma(32'h8000_0000, 32'h3F80_0000, 32'h8000_0000, "zero sign");
    push_fma(32'h8000_0000, 32'hBF80_0000, 32'h8000_0000, "zero sign");
    push_fma(32'h8000_0000, 32'h3F80_0000, 32'h0000_0000, "zero sign");
    push_fma(32'h0000_0001, 32'hBF80_0000, 32'h8000_0001, "zero sign");
    push_fma(32'h7F80_0000, 32'hC000_0000, 32'h7F80_0000, "inf sign");
    push_fma(32'hFF80_0000, 32'hC000_0000, 32'h7F80_0000, "inf sign");
    push_fma(32'hFF80_0000, 32'h4000_0000, 32'h3F80_0000, "inf sign");
    push_fma(32'h3F80_0000, 32'h4000_0000, 32'hFF80_0000, "inf sign");
    push_fma(32'h7F7F_FFFF, 32'h7F7F_FFFF, 32'hFF80_0000, "inf sign");
    push_fma(32'h7F7F_FFFF, 32'h7F7F_FFFF, 32'hFF7F_FFFF, "inf sign");
    push_fma(32'hFF7F_FFFF, 32'h7F7F_FFFF, 32'h7F7F_FFFF, "inf sign");
    push_fma(32'h7F80_0000, 32'h8000_0000, 32'h3F80_0000, "nan");
    push_fma(32'h0000_0001, 32'hFF80_0000, 32'h3F80_0000, "nan");
    push_fma(32'hFF80_0000, 32'hBF80_0000, 32'hFF80_0000, "nan");
    push_fma(32'h3F80_0000, 32'h3F80_0000, 32'hFFC0_0001, "nan");
    push_fma(32'h7F80_0001, 32'h0000_0000, 32'h7F80_0000, "nan");
  endfunction

  function automatic void push_add(word_t a, word_t b, string source);
    add_directed.push_back(make_entry(OP_ADD, a, b, 0, source));
    add_directed.push_back(make_entry(OP_ADD, b, a, 0, source));
  endfunction

  // adder cases on both sides of the split into the near path (effective subtraction at an
  // exponent difference of 0 or 1) and the far path
  function automatic void add_adder_cases();
    word_t a;
    word_t b;
    int exponent;
    logic [22:0] fractions[$];
    logic [22:0] tie_fractions[$];
    int tie_distances[$];

    fractions = '{23'd0, 23'd1, 23'd2, 23'h40_0000, 23'h3F_FFFF, 23'h7F_FFFE, 23'h7F_FFFF};

    // exponent differences 0 to 3 in every sign combination
    for (int distance = 0; distance <= 3; distance++) begin
      foreach (fractions[i]) begin
        foreach (fractions[j]) begin
          for (int signs = 0; signs < 4; signs++) begin
            exponent = range(1 + distance, 254);
            a = make_float(1'(signs >> 1), exponent, fractions[i]);
            b = make_float(1'(signs), exponent - distance, fractions[j]);
            push_add(a, b, "distance 0 to 3");
          end
        end
      end
      for (int i = 0; i < 500; i++) begin
        exponent = range(1 + distance, 254);
        a = make_float(1'($urandom), exponent, 23'($urandom));
        b = make_float(!a[31], exponent - distance, 23'($urandom));
        push_add(a, b, "distance 0 to 3");
      end
    end

    // total and near-total cancellation, where a step below a power of two makes the distance 1
    for (int i = 0; i < 200; i++) begin
      a = make_float(1'($urandom), range(1, 254), coin(4) ? 23'd0 : 23'($urandom));
      push_add(a, a ^ 32'h8000_0000, "cancellation");
      for (int delta = 1; delta <= 3; delta++) begin
        push_add(a, {!a[31], 31'(a[30:0] - 31'(delta))}, "cancellation");
        push_add(a, {!a[31], 31'(a[30:0] + 31'(delta))}, "cancellation");
      end
      exponent = range(2, 254);
      a = make_float(1'($urandom), exponent, 23'($urandom % 4));
      b = make_float(!a[31], exponent - 1, 23'h7F_FFFF - 23'($urandom % 4));
      push_add(a, b, "cancellation");
    end

    // sums that carry into the next binade, before or after rounding
    foreach (fractions[j]) begin
      for (int distance = 0; distance <= 26; distance++) begin
        exponent = range(1 + distance, 253);
        a = make_float(1'($urandom), exponent, 23'h7F_FFFF - 23'($urandom % 3));
        b = make_float(a[31], exponent - distance, fractions[j]);
        push_add(a, b, "binade carry");
      end
    end

    // the smaller term on or near half an ulp of the larger, in sums and differences
    tie_fractions = '{23'd0, 23'd1, 23'd2, 23'd3, 23'h7F_FFFE, 23'h7F_FFFF};
    tie_distances = '{22, 23, 24, 25, 26, 27};
    foreach (tie_distances[d]) begin
      foreach (tie_fractions[i]) begin
        foreach (fractions[j]) begin
          for (int signs = 0; signs < 4; signs++) begin
            exponent = range(28, 254);
            a = make_float(1'(signs >> 1), exponent, tie_fractions[i]);
            b = make_float(1'(signs), exponent - tie_distances[d], fractions[j]);
            push_add(a, b, "rounding tie");
          end
        end
      end
    end

    // sums at the top of the range that round to infinity or stay finite
    for (int distance = 0; distance <= 26; distance++) begin
      foreach (fractions[j]) begin
        for (int sign = 0; sign < 2; sign++) begin
          a = make_float(1'(sign), 254, 23'h7F_FFFF - 23'($urandom % 2));
          b = make_float(1'(sign), 254 - distance, fractions[j]);
          push_add(a, b, "overflow");
          push_add(a, b ^ 32'h8000_0000, "overflow");
        end
      end
    end

    // differences that fall below 2^-126 and flush to zero, and subnormal terms that read as zero
    foreach (fractions[i]) begin
      foreach (fractions[j]) begin
        for (int distance = 0; distance <= 2; distance++) begin
          for (int sign = 0; sign < 2; sign++) begin
            a = make_float(1'(sign), 1 + distance, fractions[i]);
            b = make_float(!sign, 1, fractions[j]);
            push_add(a, b, "flush");
          end
        end
        a = make_float(1'($urandom), range(1, 3), fractions[i]);
        b = make_float(1'($urandom), 0, fractions[j]);
        push_add(a, b, "flush");
      end
    end
  endfunction

  function automatic void build_directed();
    spec_case_t cases[$];
    word_t result;

    special = '{
        32'h0000_0000,
        32'h8000_0000,
        32'h7F80_0000,
        32'hFF80_0000,
        32'h7FC0_0000,
        32'h7F80_0001,
        32'hFFC0_0001,
        32'h7F7F_FFFF,
        32'hFF7F_FFFF,
        32'h0080_0000,
        32'h8080_0000,
        32'h0080_0001,
        32'h0000_0001,
        32'h007F_FFFF,
        32'h8000_0001,
        32'h807F_FFFF,
        32'h3F80_0000,
        32'hBF80_0000,
        32'h3F80_0001,
        32'h3F7F_FFFF,
        32'h4000_0000,
        32'h3F00_0000,
        32'h3F00_0001,
        32'h1F00_0000,
        32'h5F00_0000,
        32'hC0A0_0000
    };

    // hand-worked cases, also held against the model
    add_spec_cases(cases);
    foreach (cases[i]) begin
      entry_t entry = make_entry(cases[i].op, cases[i].a, cases[i].b, cases[i].c, "spec");
      result = entry.expected;
      if (result !== cases[i].expected) begin
        model_errors++;
        $error("model %s(%08h, %08h, %08h) gives %08h, the arithmetic rules give %08h", op_name(
               cases[i].op), cases[i].a, cases[i].b, cases[i].c, result, cases[i].expected);
      end
      entry.expected = cases[i].expected;
      case (cases[i].op)
        OP_MUL:  mul_directed.push_back(entry);
        OP_ADD:  add_directed.push_back(entry);
        default: fma_directed.push_back(entry);
      endcase
    end

    add_fma_cases();
    add_adder_cases();

    // every pair and triple of special values
    foreach (special[i]) begin
      foreach (special[j]) begin
        mul_directed.push_back(make_entry(OP_MUL, special[i], special[j], 0, "special"));
        add_directed.push_back(make_entry(OP_ADD, special[i], special[j], 0, "special"));
        foreach (special[k]) begin
          fma_directed.push_back(make_entry(OP_FMA, special[i], special[j], special[k], "special"));
        end
      end
    end
  endfunction

  function automatic void check(op_e op, ref entry_t queue[$], input int unsigned latency,
                                input word_t y);
    entry_t entry;
    if (queue.size() < latency) return;
    entry = queue.pop_front();
    if (!entry.valid) return;
    checked[op]++;
    if (y !== entry.expected) begin
      errors[op]++;
      if (errors[op] <= MaxPrinted) begin
        $error("%s(%08h, %08h, %08h) [%s]: expected %08h, got %08h", op_name(op), entry.a, entry.b,
               entry.c, entry.source, entry.expected, y);
      end
    end
  endfunction

  // check the outputs due now, then apply the next operands
  task automatic step(entry_t mul_next, entry_t add_next, entry_t fma_next);
    @(negedge clk);
    check(OP_MUL, mul_queue, MulLatency, mul_y);
    check(OP_ADD, add_queue, AddLatency, add_y);
    check(OP_FMA, fma_queue, FmaLatency, fma_y);
    mul_a = mul_next.a;
    mul_b = mul_next.b;
    add_a = add_next.a;
    add_b = add_next.b;
    fma_a = fma_next.a;
    fma_b = fma_next.b;
    fma_c = fma_next.c;
    mul_queue.push_back(mul_next);
    add_queue.push_back(add_next);
    fma_queue.push_back(fma_next);
  endtask

  task automatic run(int unsigned count);
    entry_t idle = '{1'b0, '0, '0, '0, '0, "idle"};
    entry_t mul_next;
    entry_t add_next;
    entry_t fma_next;
    word_t a;
    word_t b;
    word_t c;
    int unsigned directed_length;

    directed_length = fma_directed.size();
    if (add_directed.size() > directed_length) directed_length = add_directed.size();
    for (int unsigned i = 0; i < directed_length; i++) begin
      mul_next = (i < mul_directed.size()) ? mul_directed[i] : idle;
      add_next = (i < add_directed.size()) ? add_directed[i] : idle;
      fma_next = (i < fma_directed.size()) ? fma_directed[i] : idle;
      step(mul_next, add_next, fma_next);
    end

    for (int unsigned i = 0; i < count; i++) begin
      next_mul(i % 4, a, b);
      mul_next = make_entry(OP_MUL, a, b, 0, "random");
      next_add(i % 4, a, b);
      add_next = make_entry(OP_ADD, a, b, 0, "random");
      next_fma(i % 4, a, b, c);
      fma_next = make_entry(OP_FMA, a, b, c, "random");
      step(mul_next, add_next, fma_next);
    end

    // drain
    repeat (FmaLatency + 1) step(idle, idle, idle);
  endtask

  initial begin
    int unsigned count;
    int unsigned watchdog_cycles;
    int unsigned failed;

    count = DefaultCount;
    void'($value$plusargs("count=%d", count));
    build_directed();
    watchdog_cycles = count + fma_directed.size() + add_directed.size() + 1000;

    fork
      run(count);
      begin
        repeat (watchdog_cycles) @(posedge clk);
        $display("TEST FAILED: watchdog after %0d cycles", watchdog_cycles);
        $fatal(1, "watchdog");
      end
    join_any
    disable fork;

    failed = model_errors;
    for (int op = OP_MUL; op <= OP_FMA; op++) begin
      $display("%s: %0d checked, %0d errors", op_name(op_e'(op)), checked[op], errors[op]);
      failed += errors[op];
      if (checked[op] < count) begin
        $error("%s: only %0d results checked", op_name(op_e'(op)), checked[op]);
        failed++;
      end
    end

    if (failed == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", failed);
      $fatal(1, "fp results differ");
    end
  end

endmodule

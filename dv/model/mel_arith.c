#include <math.h>
#include <string.h>

#include "mel_fp_ops.h"
#include "mel_model_internal.h"

#define FP_LOG2E 0x3FB8AA3Bu
#define EXP_ROWS 65
#define SEED_ROWS 128

static int tables_ready;
static uint32_t exp_e0[EXP_ROWS];
static uint32_t exp_e1[EXP_ROWS];
static uint32_t exp_e2[EXP_ROWS];
static uint32_t seed_fraction[SEED_ROWS];

static uint32_t float_bits(float value)
{
  uint32_t bits;

  memcpy(&bits, &value, sizeof bits);
  return bits;
}

static double bits_value(uint32_t bits)
{
  float value;

  memcpy(&value, &bits, sizeof value);
  return (double)value;
}

static void build_tables(void)
{
  int row;

  /* exp rows, binary64 then one rounding to fp32 */
  for (row = 0; row < EXP_ROWS; row++) {
    double power = exp2((double)(row - 32) / 64.0);
    double ln2 = 0.69314718055994530942;

    exp_e0[row] = float_bits((float)power);
    exp_e1[row] = float_bits((float)(ln2 * power));
    exp_e2[row] = float_bits((float)(ln2 * ln2 / 2.0 * power));
  }

  /* reciprocal seeds, 512 / (257 + 2k) rounded to nearest even */
  for (row = 0; row < SEED_ROWS; row++) {
    uint64_t numerator = 512ull << 23;
    uint64_t denominator = 257 + 2 * (uint64_t)row;
    uint64_t quotient = numerator / denominator;
    uint64_t remainder = numerator % denominator;

    if (2 * remainder > denominator || (2 * remainder == denominator && (quotient & 1)))
      quotient++;
    seed_fraction[row] = (uint32_t)quotient & 0x7FFFFFu;
  }
  tables_ready = 1;
}

int mel_fp_is_nan(uint32_t f)
{
  return (f & 0x7F800000u) == 0x7F800000u && (f & 0x7FFFFFu) != 0;
}

/* ordered comparison of the pattern values, -0 equal to +0 */
int mel_fp_less(uint32_t a, uint32_t b)
{
  uint32_t sign_a = a >> 31;
  uint32_t sign_b = b >> 31;

  if (mel_fp_is_nan(a) || mel_fp_is_nan(b))
    return 0;
  if (((a | b) & 0x7FFFFFFFu) == 0)
    return 0;
  if (sign_a != sign_b)
    return sign_a > sign_b;
  if (sign_a)
    return (a & 0x7FFFFFFFu) > (b & 0x7FFFFFFFu);
  return a < b;
}

uint32_t mel_model_bf16_to_fp32(uint32_t h)
{
  uint32_t f = (h & 0xFFFFu) << 16;

  return mel_fp_is_nan(f) ? MEL_FP_CANONICAL_NAN : f;
}

uint32_t mel_model_fp32_to_bf16(uint32_t f, int mode)
{
  if (mel_fp_is_nan(f))
    return 0x7FC0u;
  if (mode == 0)
    f += 0x7FFFu + ((f >> 16) & 1u);
  return f >> 16;
}

static double round_half_away(double value)
{
  return value < 0 ? -floor(-value + 0.5) : floor(value + 0.5);
}

uint32_t mel_model_exp(uint32_t g)
{
  uint32_t y_bits;
  double y;
  double n;
  double f;
  double i;
  uint32_t t;
  uint32_t p;
  int row;
  int biased;

  if (!tables_ready)
    build_tables();

  y_bits = fp_mul(g, FP_LOG2E);
  if (mel_fp_is_nan(y_bits))
    return MEL_FP_CANONICAL_NAN;
  y = bits_value(y_bits);
  if (y >= 128.0)
    return 0x7F800000u;
  if (y < -150.0)
    return 0;

  /* split y = n + i/64 + t, every step exact in binary64 */
  n = round_half_away(y);
  f = y - n;
  i = round_half_away(64.0 * f);
  t = float_bits((float)(f - i / 64.0));
  row = (int)i + 32;

  p = fp_fma(fp_fma(exp_e2[row], t, exp_e1[row]), t, exp_e0[row]);

  biased = (int)((p >> 23) & 0xFFu) + (int)n;
  if (biased <= 0)
    return 0;
  if (biased >= 255)
    return 0x7F800000u;
  return (p & 0x807FFFFFu) | ((uint32_t)biased << 23);
}

uint32_t mel_model_recip(uint32_t d)
{
  uint32_t sign = d & 0x80000000u;
  int biased = (int)((d >> 23) & 0xFFu);
  uint32_t y;
  uint32_t h;
  int step;

  if (!tables_ready)
    build_tables();

  if (mel_fp_is_nan(d))
    return MEL_FP_CANONICAL_NAN;
  if (biased == 0)
    return sign | 0x7F800000u;
  if (biased == 255)
    return sign;

  if (253 - biased <= 0)
    y = sign;
  else
    y = sign | ((uint32_t)(253 - biased) << 23) | seed_fraction[(d >> 16) & 0x7Fu];

  for (step = 0; step < 2; step++) {
    h = fp_fma(d ^ 0x80000000u, y, MEL_FP_ONE);
    y = fp_fma(y, h, y);
  }
  return y;
}

/* floor(4x + 32) on the exact value of the pattern, clamped to 0..63; kept
   in integers so that a host running with subnormals flushed agrees */
static int quad_segment(uint32_t x)
{
  int negative = (int)(x >> 31);
  int biased = (int)((x >> 23) & 0xFFu);
  uint64_t sig = (x & 0x7FFFFFu) | 0x800000u;
  int shift = 148 - biased;
  int64_t whole;

  if ((x & 0x7FFFFFFFu) == 0)
    return 32;
  if (biased == 0)
    return negative ? 31 : 32;
  if (shift <= 0)
    return negative ? 0 : 63;
  if (shift >= 40)
    whole = negative ? -1 : 0;
  else if (negative)
    whole = -(int64_t)((sig + (1ull << shift) - 1) >> shift);
  else
    whole = (int64_t)(sig >> shift);
  if (whole < -32)
    return 0;
  if (whole > 31)
    return 63;
  return (int)whole + 32;
}

uint32_t mel_fmap_with_table(uint32_t x, int kind, const uint32_t *table)
{
  int segment;
  uint32_t offset;
  uint32_t t;

  if (mel_fp_is_nan(x))
    return MEL_FP_CANONICAL_NAN;

  switch (kind) {
  case 0:
    return x;
  case 1:
    return (x >> 31) == 0 && x != 0 ? x : 0;
  case 2:
    if ((x >> 31) == 0 && x != 0)
      return fp_add(x, MEL_FP_ONE);
    return mel_model_exp(x);
  default:
    /* the offset 8 - s/4 is +0 for segment 32, so t of -0 is +0 */
    segment = quad_segment(x);
    offset = float_bits((float)(8.0 - segment / 4.0));
    t = fp_add(x, offset);
    return fp_fma(fp_fma(table[3 * segment + 2], t, table[3 * segment + 1]),
                            t, table[3 * segment]);
  }
}

uint32_t mel_model_fmap(uint32_t x, int kind, int slot, int version)
{
  static const uint32_t empty_table[MEL_QUAD_WORDS] = {0};
  const mel_profile_t *profile = mel_profile_find(slot, version);

  return mel_fmap_with_table(x, kind & 3, profile ? profile->table : empty_table);
}

uint32_t mel_tree16(const uint32_t x[16])
{
  uint32_t level[8];
  int width;
  int m;

  for (m = 0; m < 8; m++)
    level[m] = fp_add(x[2 * m], x[2 * m + 1]);
  for (width = 4; width >= 1; width /= 2)
    for (m = 0; m < width; m++)
      level[m] = fp_add(level[2 * m], level[2 * m + 1]);
  return level[0];
}

uint32_t mel_denominator(const uint32_t *q, const uint32_t *z, int dim, uint32_t eps)
{
  uint32_t products[16];
  uint32_t sum = 0;
  int group;
  int m;

  for (group = 0; group < dim / 16; group++) {
    uint32_t partial;

    for (m = 0; m < 16; m++)
      products[m] = fp_mul(q[16 * group + m], z[16 * group + m]);
    partial = mel_tree16(products);
    sum = group == 0 ? partial : fp_add(sum, partial);
  }
  sum = fp_add(sum, eps);
  if (!mel_fp_is_nan(sum) && mel_fp_less(sum, eps))
    sum = eps;
  return sum;
}

#ifndef MEL_FP_OPS_H
#define MEL_FP_OPS_H

#include <stdint.h>

#define FP_CANONICAL_NAN 0x7FC00000u
#define FP_INFINITY 0x7F800000u

typedef unsigned __int128 wide_t;

enum fp_class { CLASS_ZERO, CLASS_FINITE, CLASS_INF, CLASS_NAN };

typedef struct {
  int kind;
  uint32_t sign;
  uint64_t sig;
  int exp;
} fp_unpacked_t;

/* value = (-1)^sign * sig * 2^exp; subnormal inputs read as zero */
static inline fp_unpacked_t fp_unpack(uint32_t bits)
{
  fp_unpacked_t u;
  uint32_t biased = (bits >> 23) & 0xFFu;
  uint32_t fraction = bits & 0x7FFFFFu;

  u.sign = bits >> 31;
  u.sig = 0;
  u.exp = 0;
  if (biased == 0xFFu) {
    u.kind = fraction ? CLASS_NAN : CLASS_INF;
  } else if (biased == 0) {
    u.kind = CLASS_ZERO;
  } else {
    u.kind = CLASS_FINITE;
    u.sig = fraction | 0x800000u;
    u.exp = (int)biased - 150;
  }
  return u;
}

static inline int wide_msb(wide_t x)
{
  uint64_t high = (uint64_t)(x >> 64);

  if (high)
    return 127 - __builtin_clzll(high);
  return 63 - __builtin_clzll((uint64_t)x);
}

/* rounds a nonzero sig * 2^exp with an unbounded exponent range */
static inline uint32_t fp_round_pack(uint32_t sign, wide_t sig, int exp)
{
  int msb = wide_msb(sig);
  uint64_t kept;
  int lead;

  if (msb > 23) {
    int shift = msb - 23;
    wide_t rest = sig & (((wide_t)1 << shift) - 1);
    wide_t half = (wide_t)1 << (shift - 1);

    kept = (uint64_t)(sig >> shift);
    if (rest > half || (rest == half && (kept & 1u)))
      kept++;
    exp += shift;
    if (kept >> 24) {
      kept >>= 1;
      exp++;
    }
  } else {
    kept = (uint64_t)sig << (23 - msb);
    exp -= 23 - msb;
  }

  lead = exp + 23;
  if (lead >= 128)
    return (sign << 31) | FP_INFINITY;
  if (lead < -126)
    return sign << 31;
  return (sign << 31) | ((uint32_t)(lead + 127) << 23) | ((uint32_t)kept & 0x7FFFFFu);
}

/* exact sum of two finite nonzero terms, rounded once */
static inline uint32_t fp_sum_terms(uint32_t sign_x, uint64_t sig_x, int exp_x,
                             uint32_t sign_y, uint64_t sig_y, int exp_y)
{
  wide_t big;
  wide_t small;
  uint32_t sign_big;
  uint32_t sign_small;
  int exp_big;
  int distance;

  /* normalize both to bit 62 */
  exp_x -= 62 - (63 - __builtin_clzll(sig_x));
  sig_x <<= 62 - (63 - __builtin_clzll(sig_x));
  exp_y -= 62 - (63 - __builtin_clzll(sig_y));
  sig_y <<= 62 - (63 - __builtin_clzll(sig_y));

  if (exp_x > exp_y || (exp_x == exp_y && sig_x >= sig_y)) {
    big = (wide_t)sig_x << 64;
    small = (wide_t)sig_y << 64;
    sign_big = sign_x;
    sign_small = sign_y;
    exp_big = exp_x;
    distance = exp_x - exp_y;
  } else {
    big = (wide_t)sig_y << 64;
    small = (wide_t)sig_x << 64;
    sign_big = sign_y;
    sign_small = sign_x;
    exp_big = exp_y;
    distance = exp_y - exp_x;
  }

  /* bits shifted out lie far below the rounding position, where the
     surviving bits already decide it; a term shifted out entirely is kept
     as one sticky bit so that it still breaks a tie */
  if (distance >= 127)
    small = 1;
  else
    small >>= distance;

  if (sign_big == sign_small) {
    big += small;
  } else {
    big -= small;
    if (big == 0)
      return 0;
  }
  return fp_round_pack(sign_big, big, exp_big - 64);
}

static inline uint32_t fp_mul(uint32_t a, uint32_t b)
{
  fp_unpacked_t x = fp_unpack(a);
  fp_unpacked_t y = fp_unpack(b);
  uint32_t sign = x.sign ^ y.sign;

  if (x.kind == CLASS_NAN || y.kind == CLASS_NAN)
    return FP_CANONICAL_NAN;
  if (x.kind == CLASS_INF || y.kind == CLASS_INF) {
    if (x.kind == CLASS_ZERO || y.kind == CLASS_ZERO)
      return FP_CANONICAL_NAN;
    return (sign << 31) | FP_INFINITY;
  }
  if (x.kind == CLASS_ZERO || y.kind == CLASS_ZERO)
    return sign << 31;
  return fp_round_pack(sign, (wide_t)(x.sig * y.sig), x.exp + y.exp);
}

static inline uint32_t fp_add(uint32_t a, uint32_t b)
{
  fp_unpacked_t x = fp_unpack(a);
  fp_unpacked_t y = fp_unpack(b);

  if (x.kind == CLASS_NAN || y.kind == CLASS_NAN)
    return FP_CANONICAL_NAN;
  if (x.kind == CLASS_INF || y.kind == CLASS_INF) {
    if (x.kind == CLASS_INF && y.kind == CLASS_INF && x.sign != y.sign)
      return FP_CANONICAL_NAN;
    return ((x.kind == CLASS_INF ? x.sign : y.sign) << 31) | FP_INFINITY;
  }
  if (x.kind == CLASS_ZERO && y.kind == CLASS_ZERO)
    return (x.sign & y.sign) << 31;
  if (x.kind == CLASS_ZERO)
    return b;
  if (y.kind == CLASS_ZERO)
    return a;
  return fp_sum_terms(x.sign, x.sig, x.exp, y.sign, y.sig, y.exp);
}

static inline uint32_t fp_fma(uint32_t a, uint32_t b, uint32_t c)
{
  fp_unpacked_t x = fp_unpack(a);
  fp_unpacked_t y = fp_unpack(b);
  fp_unpacked_t z = fp_unpack(c);
  uint32_t product_sign = x.sign ^ y.sign;
  int product_inf;

  if (x.kind == CLASS_NAN || y.kind == CLASS_NAN || z.kind == CLASS_NAN)
    return FP_CANONICAL_NAN;

  /* infinities */
  product_inf = x.kind == CLASS_INF || y.kind == CLASS_INF;
  if (product_inf && (x.kind == CLASS_ZERO || y.kind == CLASS_ZERO))
    return FP_CANONICAL_NAN;
  if (product_inf) {
    if (z.kind == CLASS_INF && z.sign != product_sign)
      return FP_CANONICAL_NAN;
    return (product_sign << 31) | FP_INFINITY;
  }
  if (z.kind == CLASS_INF)
    return c;

  /* zero product or zero addend */
  if (x.kind == CLASS_ZERO || y.kind == CLASS_ZERO) {
    if (z.kind == CLASS_ZERO)
      return (product_sign & z.sign) << 31;
    return c;
  }
  if (z.kind == CLASS_ZERO)
    return fp_round_pack(product_sign, (wide_t)(x.sig * y.sig), x.exp + y.exp);

  return fp_sum_terms(product_sign, x.sig * y.sig, x.exp + y.exp, z.sign, z.sig, z.exp);
}

#endif

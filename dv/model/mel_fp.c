#include "mel_fp_ops.h"
#include "mel_model_internal.h"

uint32_t mel_model_fp_mul(uint32_t a, uint32_t b)
{
  return fp_mul(a, b);
}

uint32_t mel_model_fp_add(uint32_t a, uint32_t b)
{
  return fp_add(a, b);
}

uint32_t mel_model_fp_fma(uint32_t a, uint32_t b, uint32_t c)
{
  return fp_fma(a, b, c);
}

/* e4m3 row state of the dpi calls */
static uint32_t fp8_row_peak;

uint32_t mel_model_fp8_widen(uint32_t b)
{
  uint32_t sign = (b >> 7) & 1u;
  uint32_t biased = (b >> 3) & 0xFu;
  uint32_t fraction = b & 7u;
  int top;

  if ((b & 0x7Fu) == 0x7Fu)
    return FP_CANONICAL_NAN;
  if (biased != 0)
    return (sign << 31) | ((biased + 120u) << 23) | (fraction << 20);
  if (fraction == 0)
    return sign << 31;

  /* subnormal, fraction * 2^-9 */
  top = 31 - __builtin_clz(fraction);
  return (sign << 31) | ((uint32_t)(top - 9 + 127) << 23) |
         ((fraction & ((1u << top) - 1u)) << (23 - top));
}

uint32_t mel_model_fp8_input(uint32_t b, uint32_t scale)
{
  return fp_mul(mel_model_fp8_widen(b), scale);
}

int mel_fp8_peak_exponent(uint32_t peak)
{
  uint32_t biased = (peak >> 23) & 0xFFu;
  int exponent;

  if (peak == 0)
    return 0;
  if (biased == 0)
    return -126;
  exponent = (int)biased - 127;
  exponent -= (peak & 0x7FFFFFu) <= 0x600000u ? 8 : 7;
  return exponent < -126 ? -126 : exponent;
}

uint32_t mel_fp8_peak_add(uint32_t peak, uint32_t o)
{
  uint32_t magnitude = o & 0x7FFFFFFFu;

  if (magnitude >= FP_INFINITY)
    return peak;
  return magnitude > peak ? magnitude : peak;
}

void mel_model_fp8_row_begin(void)
{
  fp8_row_peak = 0;
}

void mel_model_fp8_row_add(uint32_t o)
{
  fp8_row_peak = mel_fp8_peak_add(fp8_row_peak, o);
}

int mel_model_fp8_row_exp(void)
{
  return mel_fp8_peak_exponent(fp8_row_peak);
}

uint32_t mel_model_fp8_narrow(uint32_t o, int s, int round_tz)
{
  uint32_t sign = (o >> 31) << 7;
  uint32_t biased = (o >> 23) & 0xFFu;
  uint32_t fraction = o & 0x7FFFFFu;
  uint64_t sig;
  uint64_t kept;
  int exp;
  int lead;
  int quantum;
  int shift;

  if (biased == 0xFFu)
    return fraction ? 0x7Fu : sign | 0x7Fu;
  if (biased == 0 && fraction == 0)
    return sign;

  /* exact value sig * 2^exp after the row scale */
  if (biased == 0) {
    sig = fraction;
    exp = -149 - s;
  } else {
    sig = fraction | 0x800000u;
    exp = (int)biased - 150 - s;
  }
  lead = 63 - __builtin_clzll(sig) + exp;

  /* out of range only for an s below the row exponent, so saturate */
  if (lead > 8)
    return sign | 0x7Eu;

  /* integer count of the quantum 2^quantum, subnormals below 2^-6 */
  quantum = (lead < -6 ? -6 : lead) - 3;
  shift = quantum - exp;
  if (shift <= 0) {
    kept = sig << -shift;
  } else if (shift > 40) {
    kept = 0;
  } else {
    uint64_t rest = sig & ((1ull << shift) - 1);
    uint64_t half = 1ull << (shift - 1);

    kept = sig >> shift;
    if (!round_tz && (rest > half || (rest == half && (kept & 1u))))
      kept++;
  }

  /* a count of 16 carries into the next exponent */
  kept += (uint64_t)(quantum + 9) << 3;
  return sign | (kept > 0x7Eu ? 0x7Eu : (uint32_t)kept);
}

uint32_t mel_model_fp8_scale_word(int s)
{
  if (s < -126)
    s = -126;
  if (s > 127)
    s = 127;
  return (uint32_t)(s + 127) << 23;
}

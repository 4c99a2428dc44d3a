#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mel_model.h"

static uint64_t rng_state;

static uint64_t next_random(void)
{
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

static float from_bits(uint32_t bits)
{
  float value;

  memcpy(&value, &bits, sizeof value);
  return value;
}

static uint32_t to_bits(float value)
{
  uint32_t bits;

  memcpy(&bits, &value, sizeof bits);
  return bits;
}

static int exponent_of(uint32_t bits)
{
  return (int)((bits >> 23) & 0xFFu) - 127;
}

/* significand of a normal pattern as a float in [1, 2) with its sign */
static float significand_of(uint32_t bits)
{
  return from_bits((bits & 0x807FFFFFu) | 0x3F800000u);
}

/* a term far below the other only acts as a sticky bit, so a tiny stand-in
   of the same sign keeps the host out of its subnormal range */
static float scaled_term(uint32_t bits, int exponent)
{
  if (exponent < -100)
    return copysignf(0x1p-100f, from_bits(bits));
  return ldexpf(significand_of(bits), exponent);
}

/* Turn a normal host result back to the true exponent and apply the
   overflow and flush rules. Returns 1 when the host result is unusable. */
static int rescale(float host, int shift, uint32_t *result)
{
  uint32_t bits = to_bits(host);
  int lead;

  if (host == 0.0f) {
    *result = bits;
    return 0;
  }
  if (!isnormal(host))
    return 1;
  lead = exponent_of(bits) + shift;
  if (lead >= 128)
    *result = (bits & 0x80000000u) | 0x7F800000u;
  else if (lead < -126)
    *result = bits & 0x80000000u;
  else
    *result = (bits & 0x807FFFFFu) | ((uint32_t)(lead + 127) << 23);
  return 0;
}

static uint32_t random_normal(void)
{
  uint64_t draw = next_random();
  uint32_t sign = (uint32_t)(draw >> 63) << 31;
  uint32_t fraction = (uint32_t)(draw >> 8) & 0x7FFFFFu;
  uint32_t biased;

  switch ((draw >> 40) & 3u) {
  case 0:
    biased = 1 + (uint32_t)((draw >> 42) % 254);
    break;
  case 1:
    biased = 1 + (uint32_t)((draw >> 42) % 40);
    break;
  case 2:
    biased = 100 + (uint32_t)((draw >> 42) % 55);
    break;
  default:
    biased = 215 + (uint32_t)((draw >> 42) % 40);
    break;
  }
  if (((draw >> 50) & 7u) == 0)
    fraction &= 0x7F0000u;
  return sign | (biased << 23) | fraction;
}

static uint32_t nearby_negation(uint32_t bits)
{
  int32_t delta = (int32_t)(next_random() % 7) - 3;
  int64_t magnitude = (int64_t)(bits & 0x7FFFFFFFu) + delta;

  if (magnitude < 0x00800000)
    magnitude = 0x00800000;
  if (magnitude > 0x7F7FFFFF)
    magnitude = 0x7F7FFFFF;
  return ((bits ^ 0x80000000u) & 0x80000000u) | (uint32_t)magnitude;
}

static int is_normal_bits(uint32_t bits)
{
  uint32_t biased = (bits >> 23) & 0xFFu;

  return biased != 0 && biased != 0xFFu;
}

int main(int argc, char **argv)
{
  long count = argc > 2 ? atol(argv[2]) : 1000000;
  long failures = 0;
  long unusable = 0;
  long i;

  rng_state = 0x9E3779B97F4A7C15ull ^ (uint64_t)(argc > 1 ? atol(argv[1]) : 1);
  for (i = 0; i < 16; i++)
    next_random();

  for (i = 0; i < count; i++) {
    uint32_t a = random_normal();
    uint32_t b = random_normal();
    uint32_t c;
    uint32_t expected;
    uint32_t got;
    int product_exp;
    int high;
    float host;

    if ((next_random() & 3u) == 0)
      b = nearby_negation(a);
    if ((next_random() & 3u) == 0) {
      int target = -128 + (int)(next_random() % 5);
      int biased_a = 64 + (int)(next_random() % 40);

      a = (a & 0x807FFFFFu) | ((uint32_t)biased_a << 23);
      b = (b & 0x807FFFFFu) | ((uint32_t)(target - (biased_a - 127) + 127) << 23);
    }
    c = random_normal();
    if ((next_random() & 1u) == 0) {
      uint32_t product = mel_model_fp_mul(a, b);

      if (is_normal_bits(product))
        c = nearby_negation(product);
    }
    if (!is_normal_bits(a) || !is_normal_bits(b) || !is_normal_bits(c))
      continue;

    /* mul */
    host = significand_of(a) * significand_of(b);
    if (rescale(host, exponent_of(a) + exponent_of(b), &expected)) {
      unusable++;
    } else if ((got = mel_model_fp_mul(a, b)) != expected) {
      if (failures++ < 20)
        printf("MISMATCH mul(%08x %08x) model %08x host %08x\n", a, b, got, expected);
    }

    /* add */
    high = exponent_of(a) > exponent_of(b) ? exponent_of(a) : exponent_of(b);
    host = scaled_term(a, exponent_of(a) - high) + scaled_term(b, exponent_of(b) - high);
    if (rescale(host, high, &expected)) {
      unusable++;
    } else if ((got = mel_model_fp_add(a, b)) != expected) {
      if (failures++ < 20)
        printf("MISMATCH add(%08x %08x) model %08x host %08x\n", a, b, got, expected);
    }

    /* fma */
    product_exp = exponent_of(a) + exponent_of(b);
    high = product_exp > exponent_of(c) ? product_exp : exponent_of(c);
    host = fmaf(scaled_term(a, product_exp - high), significand_of(b),
                scaled_term(c, exponent_of(c) - high));
    if (rescale(host, high, &expected)) {
      unusable++;
    } else if ((got = mel_model_fp_fma(a, b, c)) != expected) {
      if (failures++ < 20)
        printf("MISMATCH fma(%08x %08x %08x) model %08x host %08x\n", a, b, c, got, expected);
    }
  }

  printf("host fpu: %ld cases, %ld mismatches, %ld unusable\n", count, failures, unusable);
  return failures != 0 || unusable != 0;
}

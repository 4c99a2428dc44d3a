#include "mel_fp_ops.h"
#include "mel_model.h"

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

#ifndef MEL_MODEL_INTERNAL_H
#define MEL_MODEL_INTERNAL_H

#include "mel_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define MEL_FP_ONE 0x3F800000u
#define MEL_FP_CANONICAL_NAN 0x7FC00000u
#define MEL_QUAD_WORDS 192

/* profile parameter fields */
#define MEL_PROF_DIM128(p) ((p) & 1u)
#define MEL_PROF_FMAP(p) (((p) >> 2) & 3u)
#define MEL_PROF_GATING(p) (((p) >> 4) & 3u)
#define MEL_PROF_NORMALIZE(p) (((p) >> 6) & 1u)
#define MEL_PROF_ROUND_TZ(p) (((p) >> 7) & 1u)

typedef struct {
  int slot;
  int version;
  uint32_t param0;
  uint32_t eps;
  uint32_t table[MEL_QUAD_WORDS];
} mel_profile_t;

const mel_profile_t *mel_profile_find(int slot, int version);

int mel_fp_is_nan(uint32_t f);
int mel_fp_less(uint32_t a, uint32_t b);
uint32_t mel_fmap_with_table(uint32_t x, int kind, const uint32_t *table);
uint32_t mel_tree16(const uint32_t x[16]);
uint32_t mel_denominator(const uint32_t *q, const uint32_t *z, int dim, uint32_t eps);
uint32_t mel_fp8_peak_add(uint32_t peak, uint32_t o);
int mel_fp8_peak_exponent(uint32_t peak);

#ifdef __cplusplus
}
#endif

#endif

#ifndef MEL_MODEL_H
#define MEL_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* shadow memory */
void mel_model_reset(void);
/* an engine reset clears the fault bits and keeps memory */
void mel_model_engine_reset(void);
void mel_model_mem_write8(uint64_t addr, uint8_t data);
uint8_t mel_model_mem_read8(uint64_t addr);
void mel_model_mem_write32(uint64_t addr, uint32_t data);
uint32_t mel_model_mem_read32(uint64_t addr);

/* mirrored configuration */
void mel_model_set_ctx_table_base(uint64_t base);
void mel_model_set_num_contexts(int count);
void mel_model_profile_set(int slot, int version, uint32_t param0, uint32_t eps_bits);
void mel_model_profile_set_table(int slot, int version, int index, uint32_t value);
void mel_model_inject_read_error(uint64_t addr_lo, uint64_t addr_hi, int resp);
void mel_model_inject_write_error(uint64_t addr_lo, uint64_t addr_hi, int resp);
/* an entry write error that may land in memory and answers only count writes (0 for every) */
void mel_model_inject_entry_write_error(uint64_t addr_lo, uint64_t addr_hi, int resp, int lands,
                                        int count);
/* the same, letting the first skip writes of the range pass OKAY */
void mel_model_inject_entry_write_error_after(uint64_t addr_lo, uint64_t addr_hi, int resp,
                                              int lands, int count, int skip);
void mel_model_clear_errors(void);

/* jobs and context commands */
int mel_model_run_job(const uint32_t desc[16], int version, uint32_t record[4]);
int mel_model_run_cmd(const uint32_t cmd[8], uint32_t record[4]);
int mel_model_run_cmd_desc(const uint32_t desc[16], int ring, int index, uint32_t record[4]);
int mel_model_abort_cmd(const uint32_t cmd[8], uint32_t record[4]);
int mel_model_job_ahead(const uint32_t desc[16], int apply, uint32_t entry_words[16]);
/* the entry a job's heads ran from and its context, first head, head count and areas written W,
   or 0 when the model ran no heads under that host tag */
int mel_model_job_spills(uint32_t tag, uint32_t entry_words[16], uint32_t fields[4]);
/* the state the engine acts on, FAULTED while the fault bit is set */
int mel_model_context_state(int ctx);

/* Ring images: after each job or command that wrote an entry of a ring context OKAY, that entry
   and, for every head, hashes of the state and z in each area of its run, position p of head h
   at index h * MEL_RING_POSITIONS + p. Take returns 0 when none is left. */
#define MEL_RING_POSITIONS 9
#define MEL_RING_IMAGE_SLOTS (32 * MEL_RING_POSITIONS)
#define MEL_HASH_SEED 0xCBF29CE484222325ull
#define MEL_HASH_PRIME 0x00000100000001B3ull
void mel_model_ring_images(int on);
int mel_model_ring_image_take(int *ctx, uint32_t *tag, int *code, uint32_t words[16],
                              uint64_t state_hash[MEL_RING_IMAGE_SLOTS],
                              uint64_t z_hash[MEL_RING_IMAGE_SLOTS]);

/* fp32 operations */
uint32_t mel_model_fp_mul(uint32_t a, uint32_t b);
uint32_t mel_model_fp_add(uint32_t a, uint32_t b);
uint32_t mel_model_fp_fma(uint32_t a, uint32_t b, uint32_t c);

/* conversions and functions */
uint32_t mel_model_bf16_to_fp32(uint32_t h);
uint32_t mel_model_fp32_to_bf16(uint32_t f, int mode);
uint32_t mel_model_exp(uint32_t g);
uint32_t mel_model_fmap(uint32_t x, int kind, int slot, int version);
uint32_t mel_model_recip(uint32_t d);

/* e4m3 */
uint32_t mel_model_fp8_widen(uint32_t b);
uint32_t mel_model_fp8_input(uint32_t b, uint32_t scale);
void mel_model_fp8_row_begin(void);
void mel_model_fp8_row_add(uint32_t o);
int mel_model_fp8_row_exp(void);
uint32_t mel_model_fp8_narrow(uint32_t o, int s, int round_tz);
uint32_t mel_model_fp8_scale_word(int s);

#ifdef __cplusplus
}
#endif

#endif

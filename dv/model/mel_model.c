#include <stdlib.h>
#include <string.h>

#include "mel_fp_ops.h"
#include "mel_model_internal.h"

#define PAGE_BITS 12
#define PAGE_BYTES (1u << PAGE_BITS)
#define MAX_ERROR_RANGES 64

#define HEAD_STATE_BYTES 65536ull
#define NORM_OFFSET (32ull * 65536ull)
#define NORM_BLOCK_BYTES 512ull
#define ENTRY_BYTES 64ull
#define MAX_HEADS 32
#define MAX_DIM 128
#define MAX_TOKENS 4096
#define MAX_CONTEXTS 65536
#define MAX_RING_AREAS 10
#define MAX_ROLLBACK 8

enum {
  CODE_OK = 0x00,
  CODE_BAD_DESC = 0x01,
  CODE_BAD_CTX = 0x02,
  CODE_BAD_HEADS = 0x03,
  CODE_BAD_TOKENS = 0x04,
  CODE_BAD_ALIGN = 0x05,
  CODE_BAD_PROFILE = 0x06,
  CODE_BAD_CMD = 0x07,
  CODE_CTX_INVALID = 0x08,
  CODE_CTX_SUSPENDED = 0x09,
  CODE_CTX_FAULTED = 0x0A,
  CODE_HEAD_RANGE = 0x0B,
  CODE_DIM_MISMATCH = 0x0C,
  CODE_ROLLBACK_RANGE = 0x0D,
  CODE_STATE_READ = 0x12,
  CODE_INPUT_READ = 0x13,
  CODE_STATE_WRITE = 0x14,
  CODE_OUTPUT_WRITE = 0x15,
  CODE_TABLE_WRITE = 0x16,
  CODE_ABORTED = 0x18
};

enum { CTX_INVALID, CTX_ACTIVE, CTX_SUSPENDED, CTX_FAULTED };

enum {
  CMD_RESET = 1,
  CMD_DELETE,
  CMD_SUSPEND,
  CMD_RESUME,
  CMD_MIGRATE,
  CMD_INVALIDATE,
  CMD_ROLLBACK
};

enum { RECORD_JOB, RECORD_COMMAND, RECORD_FENCE };

typedef struct {
  uint64_t key;
  uint8_t *data;
} memory_page_t;

typedef struct {
  uint64_t lo;
  uint64_t hi;
  int resp;
  int lands;
  int count;
  int used;
  int skip;
  int passed;
} error_range_t;

/* An A/B pair is a ring of two areas whose run is always 0, and cur holds the select bit. */
typedef struct {
  uint64_t area[2];
  uint32_t ring;
  uint8_t cur[MAX_HEADS];
  uint8_t run[MAX_HEADS];
  uint32_t fresh;
  uint32_t state;
  uint32_t head_count;
  uint32_t dim128;
  uint32_t fault_code;
  uint32_t host_tag;
  uint32_t commit_count;
} ctx_entry_t;

typedef struct {
  uint32_t ctx;
  uint32_t slot;
  uint32_t head0;
  uint32_t head_count;
  uint32_t tokens;
  uint32_t host_tag;
  uint64_t q;
  uint64_t k;
  uint64_t v;
  uint64_t g;
  uint64_t o;
  uint64_t head_stride;
  uint64_t token_stride;
  int ext;
  int fp8_in;
  int fp8_out;
  uint64_t q_scale;
  uint64_t k_scale;
  uint64_t v_scale;
  uint64_t o_scale;
  uint64_t e4m3_head_stride;
  uint64_t e4m3_token_stride;
} job_t;

static memory_page_t *pages;
static size_t page_capacity;
static size_t page_count;

static mel_profile_t *profiles;
static size_t profile_count;
static size_t profile_capacity;

static error_range_t read_errors[MAX_ERROR_RANGES];
static error_range_t write_errors[MAX_ERROR_RANGES];
static int read_error_count;
static int write_error_count;

static uint64_t ctx_table_base;
static uint32_t num_contexts = 4096;

/* the engine's fault bit per context, kept apart from the entry */
static uint8_t fault_bit[MAX_CONTEXTS];

/* The engine's copy of an entry whose memory holds a failed write that landed. The engine
   acts on this copy until an INVALIDATE or an engine reset drops it. */
static ctx_entry_t held_entry[MAX_CONTEXTS];
static uint8_t held[MAX_CONTEXTS];

/* jobs that ran their heads, by host tag, the oldest overwritten */
#define SPILL_LOG_SIZE 4096

typedef struct {
  uint32_t tag;
  uint32_t ctx;
  uint32_t head0;
  uint32_t head_count;
  uint32_t writes;
  ctx_entry_t entry;
} spill_record_t;

static spill_record_t spill_log[SPILL_LOG_SIZE];
static uint32_t spill_count;

/* images of ring entries for the testbench, each the last entry a step wrote OKAY with the
   hashes of the areas it names */
typedef struct {
  uint32_t ctx;
  uint32_t tag;
  int code;
  uint32_t words[16];
  uint64_t state_hash[MEL_RING_IMAGE_SLOTS];
  uint64_t z_hash[MEL_RING_IMAGE_SLOTS];
} ring_image_t;

static int images_on;
static ring_image_t *images;
static size_t images_capacity;
static size_t images_first;
static size_t images_count;
static int step_written;
static uint32_t step_ctx;
static ctx_entry_t step_entry;

/* sparse memory */

static size_t page_slot(uint64_t key)
{
  return (size_t)((key * 0x9E3779B97F4A7C15ull) >> 20) & (page_capacity - 1);
}

static void grow_pages(void)
{
  memory_page_t *old = pages;
  size_t old_capacity = page_capacity;
  size_t i;

  page_capacity = page_capacity ? 2 * page_capacity : 1024;
  pages = (memory_page_t *)calloc(page_capacity, sizeof *pages);
  for (i = 0; i < old_capacity; i++) {
    if (old[i].data) {
      size_t slot = page_slot(old[i].key);

      while (pages[slot].data)
        slot = (slot + 1) & (page_capacity - 1);
      pages[slot] = old[i];
    }
  }
  free(old);
}

static uint8_t *find_page(uint64_t addr, int create)
{
  uint64_t key = addr >> PAGE_BITS;
  size_t slot;

  if (page_capacity == 0) {
    if (!create)
      return NULL;
    grow_pages();
  }
  slot = page_slot(key);
  while (pages[slot].data) {
    if (pages[slot].key == key)
      return pages[slot].data;
    slot = (slot + 1) & (page_capacity - 1);
  }
  if (!create)
    return NULL;
  if (2 * (page_count + 1) > page_capacity) {
    grow_pages();
    return find_page(addr, create);
  }
  pages[slot].key = key;
  pages[slot].data = (uint8_t *)calloc(PAGE_BYTES, 1);
  page_count++;
  return pages[slot].data;
}

void mel_model_mem_write8(uint64_t addr, uint8_t data)
{
  find_page(addr, 1)[addr & (PAGE_BYTES - 1)] = data;
}

uint8_t mel_model_mem_read8(uint64_t addr)
{
  uint8_t *page = find_page(addr, 0);

  return page ? page[addr & (PAGE_BYTES - 1)] : 0;
}

void mel_model_mem_write32(uint64_t addr, uint32_t data)
{
  int i;

  if ((addr & (PAGE_BYTES - 1)) <= PAGE_BYTES - 4) {
    uint8_t *page = find_page(addr, 1) + (addr & (PAGE_BYTES - 1));

    for (i = 0; i < 4; i++)
      page[i] = (uint8_t)(data >> (8 * i));
    return;
  }
  for (i = 0; i < 4; i++)
    mel_model_mem_write8(addr + (uint64_t)i, (uint8_t)(data >> (8 * i)));
}

uint32_t mel_model_mem_read32(uint64_t addr)
{
  uint32_t data = 0;
  int i;

  if ((addr & (PAGE_BYTES - 1)) <= PAGE_BYTES - 4) {
    uint8_t *page = find_page(addr, 0);

    if (!page)
      return 0;
    page += addr & (PAGE_BYTES - 1);
    for (i = 0; i < 4; i++)
      data |= (uint32_t)page[i] << (8 * i);
    return data;
  }
  for (i = 0; i < 4; i++)
    data |= (uint32_t)mel_model_mem_read8(addr + (uint64_t)i) << (8 * i);
  return data;
}

static uint32_t read16(uint64_t addr)
{
  return mel_model_mem_read8(addr) | ((uint32_t)mel_model_mem_read8(addr + 1) << 8);
}

static void write16(uint64_t addr, uint32_t data)
{
  mel_model_mem_write8(addr, (uint8_t)data);
  mel_model_mem_write8(addr + 1, (uint8_t)(data >> 8));
}

static uint64_t read64(uint64_t addr)
{
  return mel_model_mem_read32(addr) | ((uint64_t)mel_model_mem_read32(addr + 4) << 32);
}

/* configuration */

void mel_model_reset(void)
{
  size_t i;

  for (i = 0; i < page_capacity; i++)
    free(pages[i].data);
  free(pages);
  pages = NULL;
  page_capacity = 0;
  page_count = 0;

  free(profiles);
  profiles = NULL;
  profile_count = 0;
  profile_capacity = 0;

  memset(fault_bit, 0, sizeof fault_bit);
  memset(held, 0, sizeof held);
  spill_count = 0;
  mel_model_clear_errors();
  mel_model_ring_images(0);
}

void mel_model_engine_reset(void)
{
  memset(fault_bit, 0, sizeof fault_bit);
  memset(held, 0, sizeof held);
}

void mel_model_set_ctx_table_base(uint64_t base)
{
  ctx_table_base = base;
}

void mel_model_set_num_contexts(int count)
{
  num_contexts = (uint32_t)count;
}

const mel_profile_t *mel_profile_find(int slot, int version)
{
  size_t i;

  for (i = 0; i < profile_count; i++)
    if (profiles[i].slot == slot && profiles[i].version == version)
      return &profiles[i];
  return NULL;
}

static mel_profile_t *profile_entry(int slot, int version)
{
  mel_profile_t *profile = (mel_profile_t *)mel_profile_find(slot, version);

  if (profile)
    return profile;
  if (profile_count == profile_capacity) {
    profile_capacity = profile_capacity ? 2 * profile_capacity : 16;
    profiles = (mel_profile_t *)realloc(profiles, profile_capacity * sizeof *profiles);
  }
  profile = &profiles[profile_count++];
  memset(profile, 0, sizeof *profile);
  profile->slot = slot;
  profile->version = version;
  return profile;
}

void mel_model_profile_set(int slot, int version, uint32_t param0, uint32_t eps_bits)
{
  mel_profile_t *profile = profile_entry(slot, version);

  profile->param0 = param0;
  profile->eps = eps_bits;
}

void mel_model_profile_set_table(int slot, int version, int index, uint32_t value)
{
  if (index >= 0 && index < MEL_QUAD_WORDS)
    profile_entry(slot, version)->table[index] = value;
}

static void add_range(error_range_t *list, int *count, uint64_t lo, uint64_t hi, int resp,
                      int lands, int writes, int skip)
{
  if (*count < MAX_ERROR_RANGES) {
    list[*count].lo = lo;
    list[*count].hi = hi;
    list[*count].resp = resp;
    list[*count].lands = lands;
    list[*count].count = writes;
    list[*count].used = 0;
    list[*count].skip = skip;
    list[*count].passed = 0;
    (*count)++;
  }
}

void mel_model_inject_read_error(uint64_t addr_lo, uint64_t addr_hi, int resp)
{
  add_range(read_errors, &read_error_count, addr_lo, addr_hi, resp, 0, 0, 0);
}

void mel_model_inject_write_error(uint64_t addr_lo, uint64_t addr_hi, int resp)
{
  add_range(write_errors, &write_error_count, addr_lo, addr_hi, resp, 0, 0, 0);
}

/* Only entry writes take the count, one per write, because an entry write is one burst
   while the state of a head is written in many. */
void mel_model_inject_entry_write_error(uint64_t addr_lo, uint64_t addr_hi, int resp, int lands,
                                        int count)
{
  add_range(write_errors, &write_error_count, addr_lo, addr_hi, resp, lands, count, 0);
}

void mel_model_inject_entry_write_error_after(uint64_t addr_lo, uint64_t addr_hi, int resp,
                                              int lands, int count, int skip)
{
  add_range(write_errors, &write_error_count, addr_lo, addr_hi, resp, lands, count, skip);
}

void mel_model_clear_errors(void)
{
  read_error_count = 0;
  write_error_count = 0;
}

static int range_spent(const error_range_t *range)
{
  return range->count != 0 && range->used >= range->count;
}

static int touches_error(const error_range_t *list, int count, uint64_t lo, uint64_t bytes)
{
  int i;

  for (i = 0; i < count; i++)
    if (lo < list[i].hi && list[i].lo < lo + bytes && list[i].resp >= 2 && !range_spent(&list[i]))
      return 1;
  return 0;
}

/* The first live range answers the write and counts it. A range that still has writes to let
   through answers OKAY. */
static error_range_t *take_write_error(uint64_t lo, uint64_t bytes)
{
  int i;

  for (i = 0; i < write_error_count; i++) {
    error_range_t *range = &write_errors[i];

    if (lo < range->hi && range->lo < lo + bytes && range->resp >= 2 && !range_spent(range)) {
      if (range->passed < range->skip) {
        range->passed++;
        return NULL;
      }
      range->used++;
      return range;
    }
  }
  return NULL;
}

/* context table entries */

static uint64_t entry_addr(uint32_t ctx)
{
  return ctx_table_base + ENTRY_BYTES * ctx;
}

static uint32_t area_count(const ctx_entry_t *entry)
{
  return entry->ring ? entry->ring : 2;
}

static int ring_allowed(uint32_t ring)
{
  return ring == 0 || (ring >= 3 && ring <= MAX_RING_AREAS);
}

static uint64_t area_of(const ctx_entry_t *entry, uint32_t slot)
{
  if (entry->ring == 0)
    return entry->area[slot & 1u];
  return entry->area[0] + (uint64_t)slot * (entry->area[1] & 0xFFFFFFFFull);
}

static uint32_t slot_step(uint32_t slot, int step, uint32_t areas)
{
  return (uint32_t)(((int)slot + step % (int)areas + (int)areas) % (int)areas);
}

static uint32_t nibble(uint64_t addr, uint32_t index)
{
  return (mel_model_mem_read32(addr + 4 * (index / 8)) >> (4 * (index % 8))) & 0xFu;
}

static ctx_entry_t read_entry(uint32_t ctx)
{
  uint64_t addr = entry_addr(ctx);
  uint32_t word6 = mel_model_mem_read32(addr + 0x18);
  uint32_t select = mel_model_mem_read32(addr + 0x10);
  ctx_entry_t entry;
  uint32_t h;

  entry.area[0] = read64(addr);
  entry.area[1] = read64(addr + 0x08);
  entry.fresh = mel_model_mem_read32(addr + 0x14);
  entry.state = word6 & 3u;
  entry.head_count = (word6 >> 8) & 0x3Fu;
  entry.dim128 = (word6 >> 16) & 1u;
  entry.ring = (word6 >> 20) & 0xFu;
  entry.fault_code = word6 >> 24;
  entry.host_tag = mel_model_mem_read32(addr + 0x1C);
  entry.commit_count = mel_model_mem_read32(addr + 0x20);
  for (h = 0; h < MAX_HEADS; h++) {
    if (entry.ring == 0) {
      entry.cur[h] = (uint8_t)((select >> h) & 1u);
      entry.run[h] = 0;
    } else {
      entry.cur[h] = (uint8_t)(h < 8 ? (select >> (4 * h)) & 0xFu : nibble(addr + 0x24, h - 8));
      entry.run[h] = (uint8_t)nibble(addr + 0x30, h);
    }
  }
  return entry;
}

static void pack_entry(const ctx_entry_t *entry, uint32_t words[16])
{
  uint32_t h;

  memset(words, 0, 16 * sizeof *words);
  words[0] = (uint32_t)entry->area[0];
  words[1] = (uint32_t)(entry->area[0] >> 32);
  words[2] = (uint32_t)entry->area[1];
  words[3] = (uint32_t)(entry->area[1] >> 32);
  words[5] = entry->fresh;
  words[6] = (entry->state & 3u) | ((entry->head_count & 0x3Fu) << 8) | ((entry->dim128 & 1u) << 16) |
             ((entry->ring & 0xFu) << 20) | (entry->fault_code << 24);
  words[7] = entry->host_tag;
  words[8] = entry->commit_count;
  for (h = 0; h < MAX_HEADS; h++) {
    if (entry->ring == 0) {
      words[4] |= (uint32_t)(entry->cur[h] & 1u) << h;
      continue;
    }
    if (h < 8)
      words[4] |= (uint32_t)(entry->cur[h] & 0xFu) << (4 * h);
    else
      words[9 + (h - 8) / 8] |= (uint32_t)(entry->cur[h] & 0xFu) << (4 * ((h - 8) % 8));
    words[12 + h / 8] |= (uint32_t)(entry->run[h] & 0xFu) << (4 * (h % 8));
  }
}

static void store_entry(uint32_t ctx, const ctx_entry_t *entry)
{
  uint64_t addr = entry_addr(ctx);
  uint32_t words[16];
  int i;

  pack_entry(entry, words);
  for (i = 0; i < 16; i++)
    mel_model_mem_write32(addr + 4ull * (uint64_t)i, words[i]);
}

/* the entry the engine acts on, shown FAULTED while the fault bit is set, as every entry it
   writes then is */
static ctx_entry_t engine_entry(uint32_t ctx)
{
  ctx_entry_t entry = held[ctx] ? held_entry[ctx] : read_entry(ctx);

  if (fault_bit[ctx])
    entry.state = CTX_FAULTED;
  return entry;
}

/* A failed table write leaves the engine's entry as it was and sets the fault bit, which only
   a RESET, DELETE or RESUME written OKAY clears. A failed write that lands still changes
   memory, so the engine's entry is then held apart from it. */
static int commit_entry(uint32_t ctx, const ctx_entry_t *entry, int clears_fault)
{
  const error_range_t *error = take_write_error(entry_addr(ctx), ENTRY_BYTES);

  if (error) {
    if (error->lands) {
      if (!held[ctx])
        held_entry[ctx] = read_entry(ctx);
      held[ctx] = 1;
      store_entry(ctx, entry);
    }
    fault_bit[ctx] = 1;
    return CODE_TABLE_WRITE;
  }
  store_entry(ctx, entry);
  held[ctx] = 0;
  if (clears_fault)
    fault_bit[ctx] = 0;
  step_written = 1;
  step_ctx = ctx;
  step_entry = *entry;
  return CODE_OK;
}

static int fault_context(uint32_t ctx, ctx_entry_t entry, int code)
{
  fault_bit[ctx] = 1;
  entry.state = CTX_FAULTED;
  entry.fault_code = (uint32_t)code;
  return commit_entry(ctx, &entry, 0);
}

/* the state the engine acts on */
static uint32_t context_state(uint32_t ctx, const ctx_entry_t *entry)
{
  return fault_bit[ctx] ? CTX_FAULTED : entry->state;
}

int mel_model_context_state(int ctx)
{
  ctx_entry_t entry;

  if (ctx < 0 || (uint32_t)ctx >= num_contexts)
    return -1;
  entry = engine_entry((uint32_t)ctx);
  return (int)context_state((uint32_t)ctx, &entry);
}

/* ring images */

static uint64_t hash_words(uint64_t addr, uint64_t count)
{
  uint64_t hash = MEL_HASH_SEED;

  while (count) {
    const uint8_t *page = find_page(addr, 0);
    uint64_t offset = addr & (PAGE_BYTES - 1);
    uint64_t words = (PAGE_BYTES - offset) / 4;
    uint64_t i;

    if (words > count)
      words = count;
    for (i = 0; i < words; i++, offset += 4) {
      uint32_t word = 0;

      if (page)
        word = page[offset] | (uint32_t)page[offset + 1] << 8 | (uint32_t)page[offset + 2] << 16 |
               (uint32_t)page[offset + 3] << 24;
      hash = (hash ^ word) * MEL_HASH_PRIME;
    }
    addr += 4 * words;
    count -= words;
  }
  return hash;
}

static ring_image_t *new_image(void)
{
  if (images_count == images_capacity) {
    size_t capacity = images_capacity ? 2 * images_capacity : 16;
    ring_image_t *grown = (ring_image_t *)calloc(capacity, sizeof *grown);
    size_t i;

    for (i = 0; i < images_count; i++)
      grown[i] = images[(images_first + i) % images_capacity];
    free(images);
    images = grown;
    images_capacity = capacity;
    images_first = 0;
  }
  images_count++;
  return &images[(images_first + images_count - 1) % images_capacity];
}

/* the areas of the last entry the step wrote OKAY, taken before the next step can touch them */
static void take_image(uint32_t tag, int code)
{
  const ctx_entry_t *entry = &step_entry;
  uint32_t dim = entry->dim128 ? 128 : 64;
  ring_image_t *image;
  uint32_t head;
  uint32_t back;

  if (!images_on || !step_written || entry->ring == 0 || !ring_allowed(entry->ring))
    return;
  image = new_image();
  memset(image, 0, sizeof *image);
  image->ctx = step_ctx;
  image->tag = tag;
  image->code = code;
  pack_entry(entry, image->words);
  if (entry->state == CTX_INVALID)
    return;
  for (head = 0; head < entry->head_count && head < MAX_HEADS; head++) {
    if ((entry->fresh >> head) & 1u)
      continue;
    for (back = 0; back <= entry->run[head] && back < MEL_RING_POSITIONS; back++) {
      uint64_t area = area_of(entry, slot_step(entry->cur[head], -(int)back, entry->ring));
      uint32_t slot = head * MEL_RING_POSITIONS + back;

      image->state_hash[slot] = hash_words(area + HEAD_STATE_BYTES * head, dim * dim);
      image->z_hash[slot] = hash_words(area + NORM_OFFSET + NORM_BLOCK_BYTES * head, dim);
    }
  }
}

void mel_model_ring_images(int on)
{
  images_on = on;
  images_first = 0;
  images_count = 0;
}

int mel_model_ring_image_take(int *ctx, uint32_t *tag, int *code, uint32_t words[16],
                              uint64_t state_hash[MEL_RING_IMAGE_SLOTS],
                              uint64_t z_hash[MEL_RING_IMAGE_SLOTS])
{
  const ring_image_t *image;

  if (images_count == 0)
    return 0;
  image = &images[images_first];
  *ctx = (int)image->ctx;
  *tag = image->tag;
  *code = image->code;
  memcpy(words, image->words, sizeof image->words);
  memcpy(state_hash, image->state_hash, sizeof image->state_hash);
  memcpy(z_hash, image->z_hash, sizeof image->z_hash);
  images_first = (images_first + 1) % images_capacity;
  images_count--;
  return 1;
}

/* jobs */

static job_t parse_descriptor(const uint32_t desc[16])
{
  job_t job;

  memset(&job, 0, sizeof job);
  job.ctx = desc[0] & 0xFFFFu;
  job.slot = (desc[0] >> 16) & 7u;
  job.head0 = desc[1] & 0x1Fu;
  job.head_count = (desc[1] >> 8) & 0x3Fu;
  job.tokens = (desc[1] >> 16) & 0x1FFFu;
  job.host_tag = desc[2];
  job.q = desc[4] | ((uint64_t)desc[5] << 32);
  job.k = desc[6] | ((uint64_t)desc[7] << 32);
  job.v = desc[8] | ((uint64_t)desc[9] << 32);
  job.g = desc[10] | ((uint64_t)desc[11] << 32);
  job.o = desc[12] | ((uint64_t)desc[13] << 32);
  job.head_stride = desc[14];
  job.token_stride = desc[15];
  return job;
}

static void parse_extension(job_t *job, const uint32_t ext[16])
{
  job->ext = 1;
  job->q_scale = ext[4] | ((uint64_t)ext[5] << 32);
  job->k_scale = ext[6] | ((uint64_t)ext[7] << 32);
  job->v_scale = ext[8] | ((uint64_t)ext[9] << 32);
  job->o_scale = ext[10] | ((uint64_t)ext[11] << 32);
  job->e4m3_head_stride = ext[12];
  job->e4m3_token_stride = ext[13];
}

/* Without its extension a job with EXT is the first slot of a half published pair, and its
   reserved bits then fail it. */
static int admission_check(const uint32_t desc[16], const uint32_t *ext, const job_t *job)
{
  uint32_t opcode_word = ext ? desc[3] & ~0x10u : desc[3];

  if ((desc[0] & 0xFFF80000u) || (desc[1] & 0xE000C0E0u) || opcode_word)
    return CODE_BAD_DESC;
  if (ext && (ext[0] || ext[1] || ext[2] || ext[3] != 15u || ext[14] || ext[15]))
    return CODE_BAD_DESC;
  if (job->ctx >= num_contexts)
    return CODE_BAD_CTX;
  if (job->head_count == 0 || job->head0 + job->head_count > MAX_HEADS)
    return CODE_BAD_HEADS;
  if (job->tokens == 0 || job->tokens > MAX_TOKENS)
    return CODE_BAD_TOKENS;
  if (((job->q | job->k | job->v | job->g | job->o) & 63u) || (job->head_stride & 63u) ||
      (job->token_stride & 63u))
    return CODE_BAD_ALIGN;
  if (((job->q_scale | job->k_scale | job->v_scale | job->o_scale) & 63u) ||
      (job->e4m3_head_stride & 63u) || (job->e4m3_token_stride & 63u))
    return CODE_BAD_ALIGN;
  return CODE_OK;
}

static int start_check(const job_t *job, const ctx_entry_t *entry, const mel_profile_t *profile)
{
  uint32_t state = context_state(job->ctx, entry);

  if (state == CTX_INVALID || !ring_allowed(entry->ring))
    return CODE_CTX_INVALID;
  if (state == CTX_SUSPENDED)
    return CODE_CTX_SUSPENDED;
  if (state == CTX_FAULTED)
    return CODE_CTX_FAULTED;
  if (job->head0 + job->head_count > entry->head_count)
    return CODE_HEAD_RANGE;
  if (MEL_PROF_DIM128(profile->param0) != entry->dim128)
    return CODE_DIM_MISMATCH;
  return CODE_OK;
}

static uint64_t row_addr(const job_t *job, uint64_t base, uint32_t head, uint32_t token)
{
  return base + (head - job->head0) * job->head_stride + token * job->token_stride;
}

static uint64_t scalar_g_addr(const job_t *job, uint32_t head, uint32_t token)
{
  return job->g + ((uint64_t)(head - job->head0) * job->tokens + token) * 2;
}

static uint64_t e4m3_row_addr(const job_t *job, uint64_t base, uint32_t head, uint32_t token)
{
  return base + (head - job->head0) * job->e4m3_head_stride + token * job->e4m3_token_stride;
}

static uint64_t scale_addr(const job_t *job, uint64_t base, uint32_t head, uint32_t token)
{
  return base + ((uint64_t)(head - job->head0) * job->tokens + token) * 4;
}

static int input_tensor_error(const job_t *job, uint64_t base, uint64_t scale_base, uint32_t head,
                              uint32_t token, uint64_t row_bytes)
{
  if (!job->fp8_in)
    return touches_error(read_errors, read_error_count, row_addr(job, base, head, token),
                         row_bytes);
  return touches_error(read_errors, read_error_count, e4m3_row_addr(job, base, head, token),
                       row_bytes / 2) ||
         touches_error(read_errors, read_error_count,
                       scale_addr(job, scale_base, head, token) & ~63ull, 64);
}

static int input_read_error(const job_t *job, uint32_t head, uint32_t gating, uint64_t row_bytes)
{
  const error_range_t *list = read_errors;
  uint32_t t;

  for (t = 0; t < job->tokens; t++) {
    if (input_tensor_error(job, job->q, job->q_scale, head, t, row_bytes) ||
        input_tensor_error(job, job->k, job->k_scale, head, t, row_bytes) ||
        input_tensor_error(job, job->v, job->v_scale, head, t, row_bytes))
      return 1;
    if (gating == 2 && touches_error(list, read_error_count, row_addr(job, job->g, head, t), row_bytes))
      return 1;
    if (gating == 1 &&
        touches_error(list, read_error_count, scalar_g_addr(job, head, t) & ~63ull, 64))
      return 1;
  }
  return 0;
}

static int output_write_error(const job_t *job, uint32_t head, uint64_t row_bytes)
{
  uint32_t t;

  for (t = 0; t < job->tokens; t++) {
    if (!job->fp8_out &&
        touches_error(write_errors, write_error_count, row_addr(job, job->o, head, t), row_bytes))
      return 1;
    if (job->fp8_out &&
        (touches_error(write_errors, write_error_count, e4m3_row_addr(job, job->o, head, t),
                       row_bytes / 2) ||
         touches_error(write_errors, write_error_count,
                       scale_addr(job, job->o_scale, head, t) & ~63ull, 64)))
      return 1;
  }
  return 0;
}

static int head_write_error(const ctx_entry_t *entry, uint32_t head, uint32_t slot, uint32_t dim)
{
  uint64_t target = area_of(entry, slot);

  return touches_error(write_errors, write_error_count, target + HEAD_STATE_BYTES * head,
                       4ull * dim * dim) ||
         touches_error(write_errors, write_error_count, target + NORM_OFFSET + NORM_BLOCK_BYTES * head,
                       4ull * dim);
}

/* read errors rank above write errors, state above token data */
static int job_access_error(const job_t *job, const ctx_entry_t *entry, uint32_t gating, uint32_t dim,
                            uint32_t writes)
{
  uint64_t state_bytes = 4ull * dim * dim;
  uint64_t row_bytes = 2ull * dim;
  uint32_t areas = area_count(entry);
  uint32_t head;
  uint32_t i;

  for (head = job->head0; head < job->head0 + job->head_count; head++) {
    uint64_t source = area_of(entry, entry->cur[head]);

    if (((entry->fresh >> head) & 1u) == 0 &&
        (touches_error(read_errors, read_error_count, source + HEAD_STATE_BYTES * head, state_bytes) ||
         touches_error(read_errors, read_error_count, source + NORM_OFFSET + NORM_BLOCK_BYTES * head,
                       4ull * dim)))
      return CODE_STATE_READ;
  }
  for (head = job->head0; head < job->head0 + job->head_count; head++)
    if (input_read_error(job, head, gating, row_bytes))
      return CODE_INPUT_READ;
  for (head = job->head0; head < job->head0 + job->head_count; head++)
    for (i = 1; i <= writes; i++)
      if (head_write_error(entry, head, slot_step(entry->cur[head], (int)i, areas), dim))
        return CODE_STATE_WRITE;
  for (head = job->head0; head < job->head0 + job->head_count; head++)
    if (output_write_error(job, head, row_bytes))
      return CODE_OUTPUT_WRITE;
  return CODE_OK;
}

static uint32_t state[MAX_DIM * MAX_DIM];
static uint32_t norm[MAX_DIM];

static void store_head(uint64_t area, uint32_t head, uint32_t dim);

/* The states after the last writes tokens go to the areas after cur, the last one to cur + writes. */
static int run_head(const job_t *job, const mel_profile_t *profile, uint32_t head, uint32_t dim,
                    const ctx_entry_t *entry, uint32_t writes)
{
  uint32_t fmap = MEL_PROF_FMAP(profile->param0);
  uint32_t gating = MEL_PROF_GATING(profile->param0);
  int round_mode = (int)MEL_PROF_ROUND_TZ(profile->param0);
  uint32_t tiles = dim / 16;
  uint32_t q[MAX_DIM], k[MAX_DIM], v[MAX_DIM], a[MAX_DIM];
  uint32_t readout[MAX_DIM];
  uint32_t output[MAX_DIM];
  uint32_t column[16];
  int nonfinite = 0;
  uint32_t t, i, j, r;

  for (t = 0; t < job->tokens; t++) {
    uint64_t q_row = row_addr(job, job->q, head, t);
    uint64_t k_row = row_addr(job, job->k, head, t);
    uint64_t v_row = row_addr(job, job->v, head, t);
    uint64_t g_row = row_addr(job, job->g, head, t);
    uint32_t scalar_decay = MEL_FP_ONE;
    uint32_t q_scale = 0;
    uint32_t k_scale = 0;
    uint32_t v_scale = 0;
    uint32_t peak = 0;
    uint32_t reciprocal;

    /* operands */
    if (gating == 1)
      scalar_decay = mel_model_exp(mel_model_bf16_to_fp32(read16(scalar_g_addr(job, head, t))));
    if (job->fp8_in) {
      q_row = e4m3_row_addr(job, job->q, head, t);
      k_row = e4m3_row_addr(job, job->k, head, t);
      v_row = e4m3_row_addr(job, job->v, head, t);
      q_scale = mel_model_mem_read32(scale_addr(job, job->q_scale, head, t));
      k_scale = mel_model_mem_read32(scale_addr(job, job->k_scale, head, t));
      v_scale = mel_model_mem_read32(scale_addr(job, job->v_scale, head, t));
    }
    for (i = 0; i < dim; i++) {
      if (job->fp8_in) {
        q[i] = mel_model_fp8_input(mel_model_mem_read8(q_row + i), q_scale);
        k[i] = mel_model_fp8_input(mel_model_mem_read8(k_row + i), k_scale);
        v[i] = mel_model_fp8_input(mel_model_mem_read8(v_row + i), v_scale);
      } else {
        q[i] = mel_model_bf16_to_fp32(read16(q_row + 2 * i));
        k[i] = mel_model_bf16_to_fp32(read16(k_row + 2 * i));
        v[i] = mel_model_bf16_to_fp32(read16(v_row + 2 * i));
      }
      q[i] = mel_fmap_with_table(q[i], (int)fmap, profile->table);
      k[i] = mel_fmap_with_table(k[i], (int)fmap, profile->table);
      if (gating == 2)
        a[i] = mel_model_exp(mel_model_bf16_to_fp32(read16(g_row + 2 * i)));
      else
        a[i] = scalar_decay;
    }

    /* state update and readout, row tile by row tile */
    for (r = 0; r < tiles; r++) {
      for (j = 0; j < dim; j++) {
        uint32_t partial;

        for (i = 0; i < 16; i++) {
          uint32_t row = 16 * r + i;
          uint32_t *element = &state[row * dim + j];

          *element = fp_fma(a[row], *element, fp_mul(k[row], v[j]));
          column[i] = fp_mul(q[row], *element);
        }
        partial = mel_tree16(column);
        readout[j] = r == 0 ? partial : fp_add(readout[j], partial);
      }
    }

    /* normalizer and output */
    for (i = 0; i < dim; i++)
      norm[i] = fp_fma(a[i], norm[i], k[i]);
    reciprocal = mel_model_recip(mel_denominator(q, norm, (int)dim, profile->eps));
    for (j = 0; j < dim; j++) {
      uint32_t out = MEL_PROF_NORMALIZE(profile->param0) ? fp_mul(readout[j], reciprocal)
                                                          : readout[j];

      if ((out & 0x7F800000u) == 0x7F800000u)
        nonfinite = 1;
      output[j] = out;
      peak = mel_fp8_peak_add(peak, out);
    }
    if (job->fp8_out) {
      uint64_t o_row = e4m3_row_addr(job, job->o, head, t);
      int exponent = mel_fp8_peak_exponent(peak);

      for (j = 0; j < dim; j++)
        mel_model_mem_write8(o_row + j,
                             (uint8_t)mel_model_fp8_narrow(output[j], exponent, round_mode));
      mel_model_mem_write32(scale_addr(job, job->o_scale, head, t),
                            mel_model_fp8_scale_word(exponent));
    } else {
      for (j = 0; j < dim; j++)
        write16(row_addr(job, job->o, head, t) + 2 * j,
                mel_model_fp32_to_bf16(output[j], round_mode));
    }
    if (t + 1 + writes > job->tokens)
      store_head(area_of(entry, slot_step(entry->cur[head], (int)(t + 1 + writes - job->tokens),
                                          area_count(entry))),
                 head, dim);
  }
  return nonfinite;
}

static void load_head(uint64_t area, uint32_t head, uint32_t dim, int fresh)
{
  uint32_t i;

  for (i = 0; i < dim * dim; i++)
    state[i] = fresh ? 0 : mel_model_mem_read32(area + HEAD_STATE_BYTES * head + 4ull * i);
  for (i = 0; i < dim; i++)
    norm[i] = fresh ? 0 : mel_model_mem_read32(area + NORM_OFFSET + NORM_BLOCK_BYTES * head + 4ull * i);
}

static void store_head(uint64_t area, uint32_t head, uint32_t dim)
{
  uint32_t i;

  for (i = 0; i < dim * dim; i++)
    mel_model_mem_write32(area + HEAD_STATE_BYTES * head + 4ull * i, state[i]);
  for (i = 0; i < dim; i++)
    mel_model_mem_write32(area + NORM_OFFSET + NORM_BLOCK_BYTES * head + 4ull * i, norm[i]);
}

static void fill_record(uint32_t record[4], const job_t *job, int code, int nonfinite, int version)
{
  record[0] = job->host_tag;
  record[1] = ((uint32_t)code & 0xFFu) | ((uint32_t)(nonfinite != 0) << 8) | (RECORD_JOB << 12);
  record[2] = (job->ctx & 0xFFFFu) | (job->slot << 16) | (job->head0 << 19) | (job->head_count << 24);
  record[3] = ((uint32_t)version & 0xFFFFu) | ((job->tokens & 0x1FFFu) << 16);
}

static uint32_t area_writes(const ctx_entry_t *entry, uint32_t tokens)
{
  uint32_t areas = area_count(entry);

  return tokens < areas - 1 ? tokens : areas - 1;
}

/* A head that is not FRESH and whose run reaches into the areas the job writes has its run
   cut to R-1-W by an entry write of its own ahead of any state write. */
static int ahead_entry(const job_t *job, const ctx_entry_t *entry, ctx_entry_t *ahead)
{
  uint32_t writes = area_writes(entry, job->tokens);
  uint32_t limit = area_count(entry) - 1 - writes;
  uint32_t head;
  int needed = 0;

  *ahead = *entry;
  for (head = job->head0; head < job->head0 + job->head_count && head < MAX_HEADS; head++)
    if (((entry->fresh >> head) & 1u) == 0 && entry->run[head] > limit) {
      ahead->run[head] = (uint8_t)limit;
      needed = 1;
    }
  return needed;
}

static void log_spills(const job_t *job, const ctx_entry_t *entry, uint32_t writes)
{
  spill_record_t *record = &spill_log[spill_count % SPILL_LOG_SIZE];

  record->tag = job->host_tag;
  record->ctx = job->ctx;
  record->head0 = job->head0;
  record->head_count = job->head_count;
  record->writes = writes;
  record->entry = *entry;
  spill_count++;
}

int mel_model_job_spills(uint32_t tag, uint32_t entry_words[16], uint32_t fields[4])
{
  uint32_t kept = spill_count < SPILL_LOG_SIZE ? spill_count : SPILL_LOG_SIZE;
  uint32_t back;

  memset(entry_words, 0, 16 * sizeof *entry_words);
  memset(fields, 0, 4 * sizeof *fields);
  for (back = 1; back <= kept; back++) {
    const spill_record_t *record = &spill_log[(spill_count - back) % SPILL_LOG_SIZE];

    if (record->tag != tag)
      continue;
    pack_entry(&record->entry, entry_words);
    fields[0] = record->ctx;
    fields[1] = record->head0;
    fields[2] = record->head_count;
    fields[3] = record->writes;
    return 1;
  }
  return 0;
}

static uint32_t run_after(const ctx_entry_t *entry, uint32_t head, uint32_t tokens)
{
  uint32_t longest = area_count(entry) - 2;

  if ((entry->fresh >> head) & 1u)
    return tokens - 1 < longest ? tokens - 1 : longest;
  if (tokens <= longest)
    return entry->run[head] + tokens < longest ? entry->run[head] + tokens : longest;
  return longest;
}

static int run_job(const uint32_t desc[16], const uint32_t *ext, int version, uint32_t record[4])
{
  job_t job = parse_descriptor(desc);
  const mel_profile_t *profile;
  ctx_entry_t entry;
  ctx_entry_t ahead;
  ctx_entry_t updated;
  uint32_t dim;
  uint32_t writes;
  uint32_t head;
  int nonfinite = 0;
  int code;

  /* admission */
  if (ext)
    parse_extension(&job, ext);
  code = admission_check(desc, ext, &job);
  if (code != CODE_OK) {
    fill_record(record, &job, code, 0, 0);
    return code;
  }
  profile = version > 0 ? mel_profile_find((int)job.slot, version) : NULL;
  if (!profile) {
    fill_record(record, &job, CODE_BAD_PROFILE, 0, 0);
    return CODE_BAD_PROFILE;
  }
  job.fp8_in = (int)MEL_PROF_FP8_IN(profile->param0);
  job.fp8_out = (int)MEL_PROF_FP8_OUT(profile->param0);
  if (job.ext != (job.fp8_in || job.fp8_out)) {
    fill_record(record, &job, CODE_BAD_DESC, 0, 0);
    return CODE_BAD_DESC;
  }

  /* start */
  entry = engine_entry(job.ctx);
  code = start_check(&job, &entry, profile);
  if (code != CODE_OK) {
    fill_record(record, &job, code, 0, version);
    return code;
  }
  dim = MEL_PROF_DIM128(profile->param0) ? 128 : 64;
  writes = area_writes(&entry, job.tokens);

  /* write-ahead */
  if (ahead_entry(&job, &entry, &ahead)) {
    code = commit_entry(job.ctx, &ahead, 0);
    if (code != CODE_OK) {
      fill_record(record, &job, code, 0, version);
      return code;
    }
    entry = ahead;
  }

  /* injected bus errors */
  code = job_access_error(&job, &entry, MEL_PROF_GATING(profile->param0), dim, writes);
  if (code != CODE_OK) {
    (void)fault_context(job.ctx, entry, code);
    fill_record(record, &job, code, 0, version);
    return code;
  }

  /* heads */
  log_spills(&job, &entry, writes);
  updated = entry;
  for (head = job.head0; head < job.head0 + job.head_count; head++) {
    load_head(area_of(&entry, entry.cur[head]), head, dim, (entry.fresh >> head) & 1u);
    nonfinite |= run_head(&job, profile, head, dim, &entry, writes);
    updated.cur[head] = (uint8_t)slot_step(entry.cur[head], (int)writes, area_count(&entry));
    updated.run[head] = (uint8_t)run_after(&entry, head, job.tokens);
    updated.fresh &= ~(1u << head);
  }

  /* commit */
  updated.host_tag = job.host_tag;
  updated.commit_count = entry.commit_count + 1;
  code = commit_entry(job.ctx, &updated, 0);
  fill_record(record, &job, code, nonfinite, version);
  return code;
}

int mel_model_run_job(const uint32_t desc[16], int version, uint32_t record[4])
{
  int code;

  step_written = 0;
  code = run_job(desc, NULL, version, record);
  take_image(desc[2], code);
  return code;
}

/* A descriptor without EXT runs as a job of its own and the extension is not looked at. */
int mel_model_run_job_ext(const uint32_t desc[16], const uint32_t ext[16], int version,
                          uint32_t record[4])
{
  int code;

  step_written = 0;
  code = run_job(desc, (desc[3] & 0x10u) ? ext : NULL, version, record);
  take_image(desc[2], code);
  return code;
}

/* The write-ahead a job would issue now, and, with apply, its OKAY. The testbench applies it for
   a job that was aborted or cut by an engine reset after its write-ahead had returned. */
int mel_model_job_ahead(const uint32_t desc[16], int apply, uint32_t entry_words[16])
{
  job_t job = parse_descriptor(desc);
  ctx_entry_t entry;
  ctx_entry_t ahead;
  int needed;

  memset(entry_words, 0, 16 * sizeof *entry_words);
  if (job.ctx >= num_contexts || job.head0 + job.head_count > MAX_HEADS)
    return 0;
  entry = engine_entry(job.ctx);
  needed = ahead_entry(&job, &entry, &ahead);
  pack_entry(&ahead, entry_words);
  if (needed && apply) {
    store_entry(job.ctx, &ahead);
    held[job.ctx] = 0;
  }
  return needed;
}

/* context commands */

static int state_code(uint32_t state)
{
  switch (state) {
  case CTX_SUSPENDED:
    return CODE_CTX_SUSPENDED;
  case CTX_FAULTED:
    return CODE_CTX_FAULTED;
  default:
    return CODE_CTX_INVALID;
  }
}

static int copy_error(const ctx_entry_t *entry, uint64_t new_a, uint64_t new_b, uint32_t new_ring,
                      uint64_t state_bytes, uint64_t norm_bytes)
{
  ctx_entry_t target;
  uint32_t head;
  uint32_t i;
  int direction;

  target = *entry;
  target.area[0] = new_a;
  target.area[1] = new_b;
  target.ring = new_ring;
  for (direction = 0; direction < 2; direction++)
    for (head = 0; head < MAX_HEADS; head++) {
      uint32_t kept = entry->run[head] < area_count(&target) - 2 ? entry->run[head]
                                                                : area_count(&target) - 2;

      if ((entry->fresh >> head) & 1u)
        continue;
      for (i = 0; i <= kept; i++) {
        uint64_t area = direction == 0
                            ? area_of(entry, slot_step(entry->cur[head], -(int)i, area_count(entry)))
                            : area_of(&target, slot_step(0, -(int)i, area_count(&target)));
        const error_range_t *list = direction == 0 ? read_errors : write_errors;
        int count = direction == 0 ? read_error_count : write_error_count;

        if (touches_error(list, count, area + HEAD_STATE_BYTES * head, state_bytes) ||
            touches_error(list, count, area + NORM_OFFSET + NORM_BLOCK_BYTES * head, norm_bytes))
          return direction == 0 ? CODE_STATE_READ : CODE_STATE_WRITE;
      }
    }
  return CODE_OK;
}

/* Area cur-i of each head that is not FRESH goes to area -i of the new ring, for i up to the
   run the new ring can hold. A failed copy writes nothing and leaves the context as it was,
   fault bit included, because the old areas still hold its state. */
static int migrate(uint32_t ctx, ctx_entry_t entry, uint64_t new_a, uint64_t new_b, uint32_t new_ring)
{
  uint64_t state_bytes = entry.dim128 ? 65536ull : 16384ull;
  uint64_t norm_bytes = entry.dim128 ? 512ull : 256ull;
  ctx_entry_t target;
  uint32_t head;
  uint32_t i;
  uint64_t offset;
  int code;

  code = copy_error(&entry, new_a, new_b, new_ring, state_bytes, norm_bytes);
  if (code != CODE_OK)
    return code;

  target = entry;
  target.area[0] = new_a;
  target.area[1] = new_b;
  target.ring = new_ring;
  for (head = 0; head < MAX_HEADS; head++) {
    uint32_t kept = entry.run[head] < area_count(&target) - 2 ? entry.run[head]
                                                             : area_count(&target) - 2;

    target.cur[head] = 0;
    target.run[head] = 0;
    if ((entry.fresh >> head) & 1u)
      continue;
    for (i = 0; i <= kept; i++) {
      uint64_t source = area_of(&entry, slot_step(entry.cur[head], -(int)i, area_count(&entry)));
      uint64_t destination = area_of(&target, slot_step(0, -(int)i, area_count(&target)));

      for (offset = 0; offset < state_bytes; offset += 4)
        mel_model_mem_write32(destination + HEAD_STATE_BYTES * head + offset,
                              mel_model_mem_read32(source + HEAD_STATE_BYTES * head + offset));
      for (offset = 0; offset < norm_bytes; offset += 4)
        mel_model_mem_write32(destination + NORM_OFFSET + NORM_BLOCK_BYTES * head + offset,
                              mel_model_mem_read32(source + NORM_OFFSET + NORM_BLOCK_BYTES * head + offset));
    }
    target.run[head] = (uint8_t)kept;
  }
  return commit_entry(ctx, &target, 0);
}

/* Every check must hold for the entry to move. A refusal faults the context, so the jobs
   behind the ROLLBACK do not run on a state that was not rolled back. */
static int rollback(uint32_t ctx, ctx_entry_t entry, uint32_t config, uint32_t tag)
{
  uint32_t head0 = (config >> 16) & 0x1Fu;
  uint32_t heads = config & 0x3Fu;
  uint32_t positions = (config >> 24) & 0xFu;
  uint32_t head;
  int allowed = positions >= 1 && positions <= MAX_ROLLBACK && heads >= 1 &&
                head0 + heads <= entry.head_count;

  for (head = head0; allowed && head < head0 + heads; head++)
    if (((entry.fresh >> head) & 1u) || entry.run[head] < positions)
      allowed = 0;
  /* A job keeps its first error when its FAULTED write fails too, but a refused ROLLBACK is a
     command whose entry write failed, so it completes with TABLE_WRITE. */
  if (!allowed)
    return fault_context(ctx, entry, CODE_ROLLBACK_RANGE) == CODE_OK ? CODE_ROLLBACK_RANGE
                                                                      : CODE_TABLE_WRITE;
  for (head = head0; head < head0 + heads; head++) {
    entry.cur[head] = (uint8_t)slot_step(entry.cur[head], -(int)positions, area_count(&entry));
    entry.run[head] = (uint8_t)(entry.run[head] - positions);
  }
  entry.host_tag = tag;
  return commit_entry(ctx, &entry, 0);
}

/* new ring checks */
static int areas_allowed(uint32_t config, uint64_t new_b)
{
  uint32_t ring = (config >> 12) & 0xFu;

  if (ring == 0)
    return 1;
  return ring >= 3 && ring <= MAX_RING_AREAS && (new_b >> 32) == 0 && (new_b & 0xFFFFFFFFull) != 0;
}

static int command(const uint32_t cmd[8], uint32_t record[4])
{
  uint32_t ctx = cmd[0] & 0xFFFFu;
  uint64_t new_a = (cmd[1] & 0xFFFFF000u) | ((uint64_t)cmd[2] << 32);
  uint64_t new_b = (cmd[3] & 0xFFFFF000u) | ((uint64_t)cmd[4] << 32);
  uint32_t config = cmd[5];
  uint32_t opcode = cmd[7] & 0xFu;
  int all = (cmd[7] >> 8) & 1u;
  int new_areas = (config >> 9) & 1u;
  ctx_entry_t entry;
  uint32_t state;
  uint32_t head;
  int code = CODE_OK;

  record[0] = cmd[6];
  record[2] = ctx;
  record[3] = 0;

  if (opcode < CMD_RESET || opcode > CMD_ROLLBACK) {
    code = CODE_BAD_CMD;
  } else if (!(opcode == CMD_INVALIDATE && all) && ctx >= num_contexts) {
    code = CODE_BAD_CTX;
  } else if ((opcode == CMD_MIGRATE || (opcode == CMD_RESET && new_areas)) &&
             !areas_allowed(config, new_b)) {
    code = CODE_BAD_CMD;
  } else {
    entry = engine_entry(ctx);
    state = context_state(ctx, &entry);
    if (!ring_allowed(entry.ring) && (opcode == CMD_MIGRATE || opcode == CMD_ROLLBACK))
      opcode = 0;
    switch (opcode) {
    case 0:
      code = CODE_CTX_INVALID;
      break;
    case CMD_RESET:
      if ((config & 0x3Fu) == 0 || (config & 0x3Fu) > MAX_HEADS) {
        code = CODE_BAD_CMD;
        break;
      }
      if (new_areas) {
        entry.area[0] = new_a;
        entry.area[1] = new_b;
        entry.ring = (config >> 12) & 0xFu;
      }
      entry.state = CTX_ACTIVE;
      entry.head_count = config & 0x3Fu;
      entry.dim128 = (config >> 8) & 1u;
      for (head = 0; head < MAX_HEADS; head++) {
        entry.cur[head] = 0;
        entry.run[head] = 0;
      }
      entry.fresh = 0xFFFFFFFFu;
      entry.fault_code = 0;
      entry.commit_count = 0;
      entry.host_tag = cmd[6];
      code = commit_entry(ctx, &entry, 1);
      break;
    case CMD_DELETE:
      entry.state = CTX_INVALID;
      code = commit_entry(ctx, &entry, 1);
      break;
    case CMD_SUSPEND:
      if (state != CTX_ACTIVE) {
        code = state_code(state);
        break;
      }
      entry.state = CTX_SUSPENDED;
      code = commit_entry(ctx, &entry, 0);
      break;
    case CMD_RESUME:
      if (state != CTX_SUSPENDED && state != CTX_FAULTED) {
        code = CODE_CTX_INVALID;
        break;
      }
      entry.state = CTX_ACTIVE;
      code = commit_entry(ctx, &entry, 1);
      break;
    case CMD_MIGRATE:
      if (state == CTX_INVALID) {
        code = CODE_CTX_INVALID;
        break;
      }
      code = migrate(ctx, entry, new_a, new_b, (config >> 12) & 0xFu);
      break;
    case CMD_INVALIDATE:
      if (all)
        memset(held, 0, sizeof held);
      else
        held[ctx] = 0;
      break;
    case CMD_ROLLBACK:
      if (state != CTX_ACTIVE) {
        code = state_code(state);
        break;
      }
      code = rollback(ctx, entry, config, cmd[6]);
      break;
    default:
      break;
    }
  }

  record[1] = ((uint32_t)code & 0xFFu) |
              ((uint32_t)((cmd[7] & 0xFu) == CMD_INVALIDATE ? RECORD_FENCE : RECORD_COMMAND) << 12);
  return code;
}

int mel_model_run_cmd(const uint32_t cmd[8], uint32_t record[4])
{
  int code;

  step_written = 0;
  code = command(cmd, record);
  take_image(cmd[6], code);
  return code;
}

/* reserved command descriptor bits */
static const uint32_t cmd_desc_reserved[16] = {
  0xFFFF0000u, 0xF0E00CC0u, 0, 0xFFFFFEF0u, 0x00000FFFu, 0, 0x00000FFFu, 0,
  0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu
};

/* A command descriptor carries the CMD register fields, so it becomes a posted command once its
   reserved bits and opcode pass. Its record names the submission ring and the ring index. */
static int run_cmd_desc(const uint32_t desc[16], int ring, int index, uint32_t record[4])
{
  uint32_t opcode = desc[3] & 0xFu;
  uint32_t cmd[8];
  int code = CODE_OK;
  int i;

  for (i = 0; i < 16; i++)
    if (desc[i] & cmd_desc_reserved[i])
      code = CODE_BAD_DESC;
  if (opcode == 15u)
    code = CODE_BAD_DESC;
  if (code == CODE_OK && opcode > CMD_ROLLBACK)
    code = CODE_BAD_CMD;
  if (code != CODE_OK) {
    record[0] = desc[2];
    record[1] = (uint32_t)code | ((uint32_t)(opcode == CMD_INVALIDATE ? RECORD_FENCE : RECORD_COMMAND) << 12);
    record[2] = desc[0] & 0xFFFFu;
    record[3] = 0;
  } else {
    cmd[0] = desc[0] & 0xFFFFu;
    cmd[1] = desc[4];
    cmd[2] = desc[5];
    cmd[3] = desc[6];
    cmd[4] = desc[7];
    cmd[5] = desc[1];
    cmd[6] = desc[2];
    cmd[7] = desc[3] & 0x10Fu;
    code = command(cmd, record);
  }
  record[1] |= ((uint32_t)ring & 3u) << 10 | ((uint32_t)index & 0xFFFu) << 16;
  return code;
}

int mel_model_run_cmd_desc(const uint32_t desc[16], int ring, int index, uint32_t record[4])
{
  int code;

  step_written = 0;
  code = run_cmd_desc(desc, ring, index, record);
  take_image(desc[2], code);
  return code;
}

/* a command aborted by a later RESET or DELETE before its commit point changes nothing */
int mel_model_abort_cmd(const uint32_t cmd[8], uint32_t record[4])
{
  uint32_t opcode = cmd[7] & 0xFu;

  record[0] = cmd[6];
  record[1] = CODE_ABORTED |
              ((uint32_t)(opcode == CMD_INVALIDATE ? RECORD_FENCE : RECORD_COMMAND) << 12);
  record[2] = cmd[0] & 0xFFFFu;
  record[3] = 0;
  return CODE_ABORTED;
}

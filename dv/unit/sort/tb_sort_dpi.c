// =============================================================================
// tb_sort_dpi.c
// Blocks and expected sort results for the sort testbench
// =============================================================================

#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "dbs_gen.h"
#include "dbs_model.h"

// Data kinds of the testbench
enum {
  KIND_RANDOM   = 0,
  KIND_CONSTANT = 1,
  KIND_RAMP     = 2,
  KIND_PERIODIC = 3,
  KIND_TEXT     = 4,
  KIND_EXAMPLE  = 5,
  KIND_BINARY   = 6
};

static uint8_t  *block;
static uint8_t  *l_sorted;
static uint8_t  *l_passes;
static uint8_t  *pass_out[DBS_MAX_ORDER];
static uint32_t *order;
static uint32_t  block_n;
static unsigned  block_k;
static uint32_t  primary_sorted;
static uint32_t  primary_passes;
static uint32_t  block_crc;

static uint64_t rng_state;

static uint32_t rng_next(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (uint32_t)(rng_state >> 11);
}

static void release(void) {
  free(block);
  free(l_sorted);
  free(l_passes);
  free(order);
  block    = NULL;
  l_sorted = NULL;
  l_passes = NULL;
  order    = NULL;
  for (unsigned m = 0; m < DBS_MAX_ORDER; m++) {
    free(pass_out[m]);
    pass_out[m] = NULL;
  }
}

static void fill(int kind, uint32_t n) {
  static const char example[] = "ababbabaab";
  uint32_t          period    = 2 + rng_next() % 15;
  uint8_t           pattern[16];
  for (unsigned i = 0; i < sizeof pattern; i++) {
    pattern[i] = (uint8_t)rng_next();
  }
  switch (kind) {
    case KIND_CONSTANT: memset(block, (int)(rng_next() & 0xFF), n); break;
    case KIND_RAMP:
      for (uint32_t i = 0; i < n; i++) block[i] = (uint8_t)i;
      break;
    case KIND_PERIODIC:
      for (uint32_t i = 0; i < n; i++) block[i] = pattern[i % period];
      break;
    case KIND_TEXT:
      if (dbs_gen(DBS_GEN_TEXT, rng_state, block, n) != 0) {
        for (uint32_t i = 0; i < n; i++) block[i] = (uint8_t)rng_next();
      }
      break;
    case KIND_EXAMPLE:
      for (uint32_t i = 0; i < n; i++) block[i] = (uint8_t)example[i % 10];
      break;
    case KIND_BINARY:
      for (uint32_t i = 0; i < n; i++) block[i] = (uint8_t)('a' + (rng_next() & 1));
      break;
    default:
      for (uint32_t i = 0; i < n; i++) block[i] = (uint8_t)rng_next();
      break;
  }
}

// Builds a block and its expected results. Returns 0 when the comparison
// sort and the model's radix passes agree, 1 when they differ, and -1 when
// the model rejects the block.
int tb_sort_prepare(int kind, int n, int k, int seed) {
  release();
  if (n <= 0 || k < DBS_MIN_ORDER || k > DBS_MAX_ORDER) {
    return -1;
  }
  block_n   = (uint32_t)n;
  block_k   = (unsigned)k;
  rng_state = 0x9E3779B97F4A7C15ull ^ ((uint64_t)(uint32_t)seed << 17) ^ (uint64_t)kind;
  if (rng_state == 0) rng_state = 1;
  block    = malloc(block_n);
  l_sorted = malloc(block_n);
  l_passes = malloc(block_n);
  order    = malloc((size_t)block_n * sizeof(uint32_t));
  if (!block || !l_sorted || !l_passes || !order) {
    return -1;
  }
  for (unsigned m = 0; m < block_k; m++) {
    pass_out[m] = malloc((size_t)block_n * dbs_model_record_bytes(m));
    if (!pass_out[m]) return -1;
  }
  fill(kind, block_n);

  if (dbs_model_sort_reference(block, block_n, block_k, 0, order) != DBS_OK) {
    return -1;
  }
  for (uint32_t r = 0; r < block_n; r++) {
    l_sorted[r] = block[order[r]];
    if (order[r] == block_n - 1) primary_sorted = r;
  }
  if (dbs_model_transform_passes(block, block_n, block_k, l_passes, &primary_passes,
                                 pass_out) != DBS_OK) {
    return -1;
  }
  block_crc = dbs_model_crc32c(block, block_n);
  if (primary_passes != primary_sorted || memcmp(l_passes, l_sorted, block_n) != 0) {
    return 1;
  }
  return 0;
}

int tb_sort_block_byte(int i) { return block[i]; }

int tb_sort_l_byte(int i) { return l_sorted[i]; }

int tb_sort_pass_byte(int m, int i) { return pass_out[m][i]; }

int tb_sort_record_bytes(int m) { return (int)dbs_model_record_bytes((unsigned)m); }

int tb_sort_quarter_start(int n, int q) { return (int)dbs_model_quarter_start((uint32_t)n, (unsigned)q); }

long long tb_sort_primary(void) { return primary_sorted; }

long long tb_sort_crc(void) { return block_crc; }

long long tb_sort_cycles(int n, int k) {
  return (long long)dbs_model_transform_cycles((uint32_t)n, (unsigned)k);
}

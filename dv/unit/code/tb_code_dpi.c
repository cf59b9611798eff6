// =============================================================================
// tb_code_dpi.c
// Reference model access for the coding testbenches
// =============================================================================

#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "dbs_gen.h"
#include "dbs_model.h"

// -----------------------------------------------------------------------------
// Growable byte buffers
// -----------------------------------------------------------------------------
typedef struct {
  uint8_t *data;
  size_t   length;
  size_t   capacity;
} bytes_t;

static void bytes_reserve(bytes_t *b, size_t length) {
  if (length <= b->capacity) {
    return;
  }
  size_t capacity = b->capacity ? b->capacity : 4096;
  while (capacity < length) {
    capacity *= 2;
  }
  b->data = (uint8_t *)realloc(b->data, capacity);
  if (!b->data) {
    abort();
  }
  b->capacity = capacity;
}

static void bytes_put(bytes_t *b, uint8_t value) {
  bytes_reserve(b, b->length + 1);
  b->data[b->length++] = value;
}

static uint64_t mix(uint64_t *state) {
  uint64_t z = (*state += 0x9E3779B97F4A7C15ull);
  z          = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z          = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

// -----------------------------------------------------------------------------
// Raw decisions with the probabilities the testbench tracked
// -----------------------------------------------------------------------------
static bytes_t   rc_bits;
static uint16_t *rc_probs;
static size_t    rc_capacity;
static uint8_t  *rc_out;
static uint32_t  rc_length;
static uint32_t  rc_carries;
static uint32_t  rc_longest;

void tbc_rc_clear(void) {
  rc_bits.length = 0;
  free(rc_out);
  rc_out    = NULL;
  rc_length = 0;
}

void tbc_rc_push(int bit, int prob) {
  if (rc_bits.length == rc_capacity) {
    rc_capacity = rc_capacity ? 2 * rc_capacity : 4096;
    rc_probs    = (uint16_t *)realloc(rc_probs, rc_capacity * sizeof(uint16_t));
    if (!rc_probs) {
      abort();
    }
  }
  rc_probs[rc_bits.length] = (uint16_t)prob;
  bytes_put(&rc_bits, (uint8_t)(bit != 0));
}

int tbc_rc_encode(void) {
  free(rc_out);
  rc_out = NULL;
  if (dbs_model_rc_encode(rc_bits.data, rc_probs, rc_bits.length, &rc_out, &rc_length,
                          &rc_carries, &rc_longest) != DBS_OK) {
    return -1;
  }
  return (int)rc_length;
}

int tbc_rc_byte(int index) { return rc_out[index]; }

int tbc_rc_carries(void) { return (int)rc_carries; }

int tbc_rc_longest_carry(void) { return (int)rc_longest; }

int tbc_prob_update(int prob, int bit) { return dbs_model_prob_update((uint16_t)prob, bit); }

// -----------------------------------------------------------------------------
// L buffer of a test quarter
// -----------------------------------------------------------------------------
static bytes_t l_buf;
static bytes_t rank_buf;

void tbc_l_clear(void) { l_buf.length = 0; }

int tbc_l_size(void) { return (int)l_buf.length; }

int tbc_l_byte(int index) { return l_buf.data[index]; }

void tbc_l_append_random(int seed, int count, int alphabet) {
  uint64_t state = (uint64_t)(uint32_t)seed * 0x100000001ull + 17;
  for (int i = 0; i < count; i++) {
    bytes_put(&l_buf, (uint8_t)(mix(&state) % (uint64_t)alphabet));
  }
}

// L of a generated text or log block at the given order
int tbc_l_append_text(int seed, int count, int order, int kind) {
  uint8_t *block = (uint8_t *)malloc((size_t)count);
  if (!block) {
    return -1;
  }
  if (dbs_gen((unsigned)kind, (uint64_t)(uint32_t)seed, block, (size_t)count) != 0) {
    free(block);
    return -1;
  }
  bytes_reserve(&l_buf, l_buf.length + (size_t)count);
  uint32_t primary;
  int      status =
      dbs_model_transform(block, (uint32_t)count, (unsigned)order, l_buf.data + l_buf.length, &primary);
  free(block);
  if (status != DBS_OK) {
    return -1;
  }
  l_buf.length += (size_t)count;
  return 0;
}

// Ranks are turned into symbols by the inverse move-to-front
void tbc_ranks_clear(void) { rank_buf.length = 0; }

void tbc_ranks_push(int rank, int repeat) {
  for (int i = 0; i < repeat; i++) {
    bytes_put(&rank_buf, (uint8_t)rank);
  }
}

void tbc_ranks_to_l(int second_chance) {
  l_buf.length = 0;
  bytes_reserve(&l_buf, rank_buf.length);
  dbs_model_mtf_inverse(rank_buf.data, (uint32_t)rank_buf.length, second_chance, l_buf.data);
  l_buf.length = rank_buf.length;
}

// -----------------------------------------------------------------------------
// Lane substream
// -----------------------------------------------------------------------------
static uint8_t         *lane_out;
static uint32_t         lane_length;
static dbs_lane_stats_t lane_stats;

int tbc_lane_encode(int start, int count, int second_chance) {
  free(lane_out);
  free(lane_stats.reset_tokens);
  lane_out = NULL;
  memset(&lane_stats, 0, sizeof(lane_stats));
  if (dbs_model_encode_lane(l_buf.data + start, (uint32_t)count, second_chance, &lane_out,
                            &lane_length, &lane_stats) != DBS_OK) {
    return -1;
  }
  return (int)lane_length;
}

int tbc_lane_byte(int index) { return lane_out[index]; }

long long tbc_lane_decisions(void) { return (long long)lane_stats.decisions; }

int tbc_lane_tokens(void) { return (int)lane_stats.tokens; }

int tbc_lane_resets(void) { return (int)lane_stats.resets; }

int tbc_lane_reset_token(int index) { return (int)lane_stats.reset_tokens[index]; }

int tbc_lane_longest_carry(void) { return (int)lane_stats.longest_carry; }

int tbc_lane_decode_check(int start, int count, int second_chance) {
  uint8_t *back = (uint8_t *)malloc(count ? (size_t)count : 1);
  if (!back) {
    return -1;
  }
  int status = dbs_model_decode_lane(lane_out, lane_length, (uint32_t)count, second_chance, back);
  if (status == DBS_OK && count && memcmp(back, l_buf.data + start, (size_t)count) != 0) {
    status = -2;
  }
  free(back);
  return status;
}

// =============================================================================
// tb_util.c
// Testbench checks of the sort transform in scratch
// =============================================================================

#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "../bfm/dbs_axi_mem.h"

#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// Keys
// -----------------------------------------------------------------------------
static const uint8_t *sort_block;
static uint32_t       sort_n;
static unsigned       sort_k;

// Key byte j of position i is x[(i + 1 + j) mod n], byte 0 most significant
static int key_compare(uint32_t i, uint32_t j) {
  unsigned d;
  uint8_t  a;
  uint8_t  b;

  for (d = 0; d < sort_k; d++) {
    a = sort_block[(uint32_t)(((uint64_t)i + 1 + d) % sort_n)];
    b = sort_block[(uint32_t)(((uint64_t)j + 1 + d) % sort_n)];
    if (a != b) return a < b ? -1 : 1;
  }
  return 0;
}

static int order_compare(const void *left, const void *right) {
  uint32_t i = *(const uint32_t *)left;
  uint32_t j = *(const uint32_t *)right;
  int      c = key_compare(i, j);

  if (c != 0) return c;
  return (i > j) - (i < j);
}

// -----------------------------------------------------------------------------
// Transform check
// -----------------------------------------------------------------------------
// Result codes: 0 pass, 1 L is not a permutation of the block (detail is a
// byte value whose count differs), 2 a symbol sits under the wrong key at
// bad_slot, 3 symbols of one key are out of position order at bad_slot,
// 4 primary index differs (detail is the expected one), 5 no host memory.
int tb_check_transform(void *mem, unsigned long long src, unsigned int n, int k,
                       unsigned long long lbuf, unsigned int primary, unsigned int *bad_slot,
                       unsigned int *detail) {
  uint8_t  *block;
  uint8_t  *l;
  uint32_t *order;
  uint32_t  count[256];
  uint32_t  t;
  uint32_t  lo;
  uint32_t  hi;
  uint32_t  group[256];
  int       result = 0;

  *bad_slot = 0;
  *detail = 0;
  if (n == 0) return 0;

  block = (uint8_t *)malloc(n);
  l = (uint8_t *)malloc(n);
  order = (uint32_t *)malloc((size_t)n * sizeof(uint32_t));
  if (block == NULL || l == NULL || order == NULL) {
    free(block);
    free(l);
    free(order);
    return 5;
  }
  dbs_axi_mem_get(mem, src, block, n);
  dbs_axi_mem_get(mem, lbuf, l, n);

  // Permutation
  memset(count, 0, sizeof(count));
  for (t = 0; t < n; t++) {
    count[block[t]]++;
    count[l[t]]--;
  }
  for (t = 0; t < 256; t++) {
    if (count[t] != 0) {
      *detail = t;
      result = 1;
      goto done;
    }
  }

  // Expected order of (key, position)
  for (t = 0; t < n; t++) order[t] = t;
  sort_block = block;
  sort_n = n;
  sort_k = (unsigned)k;
  qsort(order, n, sizeof(uint32_t), order_compare);

  for (t = 0; t < n; t++) {
    if (l[t] == block[order[t]]) continue;

    // Symbols of the slot's key group decide which rule broke
    lo = t;
    while (lo > 0 && key_compare(order[lo - 1], order[t]) == 0) lo--;
    hi = t + 1;
    while (hi < n && key_compare(order[hi], order[t]) == 0) hi++;
    memset(group, 0, sizeof(group));
    for (uint32_t s = lo; s < hi; s++) {
      group[block[order[s]]]++;
      group[l[s]]--;
    }
    *bad_slot = t;
    *detail = l[t];
    result = 3;
    for (uint32_t b = 0; b < 256; b++) {
      if (group[b] != 0) result = 2;
    }
    goto done;
  }

  for (t = 0; t < n; t++) {
    if (order[t] == n - 1) break;
  }
  if (t != primary) {
    *detail = t;
    result = 4;
  }

done:
  free(block);
  free(l);
  free(order);
  return result;
}


// -----------------------------------------------------------------------------
// Input fill and descriptors
// -----------------------------------------------------------------------------
void dbs_axi_mem_fill_random(void *handle, unsigned long long addr, unsigned long long len,
                             unsigned int seed);
void dbs_axi_mem_fill_byte(void *handle, unsigned long long addr, unsigned long long len,
                           unsigned char value);
void dbs_axi_mem_fill_ramp(void *handle, unsigned long long addr, unsigned long long len,
                           unsigned int start, unsigned int step, unsigned int period);
int  dbs_model_dpi_generate(void *handle, int kind, unsigned long long seed,
                            unsigned long long length);
int  dbs_model_dpi_store_mem(void *handle, void *mem, unsigned long long addr);

// Kinds: 0 random, 1 constant, 2 ramp, 3 short period, 4 text, 5 log. Text
// and log come from the model's generator (its kinds 0 and 1).
int tb_fill(void *mem, void *model, unsigned long long addr, unsigned long long len, int kind,
            unsigned int seed) {
  int status;

  switch (kind) {
    case 0: dbs_axi_mem_fill_random(mem, addr, len, seed); return 0;
    case 1: dbs_axi_mem_fill_byte(mem, addr, len, (unsigned char)seed); return 0;
    case 2: dbs_axi_mem_fill_ramp(mem, addr, len, seed % 256, 1, 256); return 0;
    case 3: dbs_axi_mem_fill_ramp(mem, addr, len, 0, 1 + seed % 7, 2 + seed % 5); return 0;
    default:
      status = dbs_model_dpi_generate(model, kind == 4 ? 0 : 1, seed, len);
      if (status == 0) status = dbs_model_dpi_store_mem(model, mem, addr);
      return status;
  }
}

static void put_le(void *mem, uint64_t addr, uint64_t value, unsigned bytes) {
  uint8_t  buf[8];
  unsigned i;

  for (i = 0; i < bytes; i++) buf[i] = (uint8_t)(value >> (8 * i));
  dbs_axi_mem_put(mem, addr, buf, bytes);
}

void tb_write_descriptor(void *mem, unsigned long long entry, unsigned long long src,
                         unsigned long long dst, unsigned int length, unsigned int capacity,
                         int order, int code, int flags, unsigned int tag) {
  put_le(mem, entry + 0, src, 8);
  put_le(mem, entry + 8, dst, 8);
  put_le(mem, entry + 16, length, 4);
  put_le(mem, entry + 20, capacity, 4);
  put_le(mem, entry + 24, (uint8_t)order, 1);
  put_le(mem, entry + 25, (uint8_t)code, 1);
  put_le(mem, entry + 26, (uint8_t)flags, 1);
  put_le(mem, entry + 27, 0, 1);
  put_le(mem, entry + 28, tag, 4);
}

// -----------------------------------------------------------------------------
// Write counts against pass coverage
// -----------------------------------------------------------------------------
// Each mark m says that one pass wrote every byte of [0, m) exactly once.
#define MAX_MARKS 4096

static uint64_t marks[MAX_MARKS];
static unsigned mark_count;

void tb_marks_clear(void) { mark_count = 0; }

int tb_marks_add(unsigned long long mark) {
  if (mark_count == MAX_MARKS) return -1;
  marks[mark_count++] = mark;
  return 0;
}

// Returns the number of bytes of [base, base + size) whose write count
// differs from the number of marks covering them, and the first of them.
static int mark_compare(const void *left, const void *right) {
  uint64_t a = *(const uint64_t *)left;
  uint64_t b = *(const uint64_t *)right;

  return (a > b) - (a < b);
}

unsigned long long tb_marks_check(void *mem, unsigned long long base, unsigned long long size,
                                  unsigned long long *first_bad, unsigned int *first_count,
                                  unsigned int *first_expected) {
  unsigned long long bad = 0;
  uint64_t           offset;
  unsigned           below = 0;
  unsigned           expected;
  uint8_t            count;

  *first_bad = 0;
  *first_count = 0;
  *first_expected = 0;
  qsort(marks, mark_count, sizeof(uint64_t), mark_compare);
  for (offset = 0; offset < size; offset++) {
    while (below < mark_count && marks[below] <= offset) below++;
    expected = mark_count - below;
    if (expected > 255) expected = 255;
    count = dbs_axi_mem_get_count(mem, base + offset);
    if (count != expected) {
      if (bad == 0) {
        *first_bad = offset;
        *first_count = count;
        *first_expected = expected;
      }
      bad++;
    }
  }
  return bad;
}

// -----------------------------------------------------------------------------
// Write counts per pass
// -----------------------------------------------------------------------------
// The sort writes of one instance arrive as runs on one array at a time, and
// a run ends when a write lands on another array. Each closed run keeps the
// extent it covered and the bytes in that extent not written exactly once.
#define PASS_INSTANCES 2
#define PASS_OUTSIDE   4

typedef struct {
  int                array;
  unsigned long long extent;
  unsigned long long bad;
  unsigned long long first_bad;
  unsigned           first_count;
} pass_run_t;

typedef struct {
  uint8_t           *count;
  uint64_t           size;
  uint64_t           extent;
  uint64_t           outside_first;
  int                open;
  int                array;
  pass_run_t        *runs;
  unsigned           run_count;
  unsigned           run_capacity;
} pass_track_t;

static pass_track_t pass_tracks[PASS_INSTANCES];

static void pass_close(pass_track_t *track) {
  pass_run_t *run;
  uint64_t    i;

  if (!track->open) return;
  if (track->run_count == track->run_capacity) {
    unsigned    capacity = track->run_capacity ? 2 * track->run_capacity : 256;
    pass_run_t *grown = (pass_run_t *)realloc(track->runs, capacity * sizeof(pass_run_t));
    if (grown == NULL) abort();
    track->runs = grown;
    track->run_capacity = capacity;
  }
  run = &track->runs[track->run_count++];
  memset(run, 0, sizeof(*run));
  run->array = track->array;
  run->extent = track->extent;
  if (track->array == PASS_OUTSIDE) {
    run->first_bad = track->outside_first;
  } else {
    for (i = 0; i < track->extent; i++) {
      if (track->count[i] != 1) {
        if (run->bad == 0) {
          run->first_bad = i;
          run->first_count = track->count[i];
        }
        run->bad++;
      }
    }
    memset(track->count, 0, (size_t)track->extent);
  }
  track->extent = 0;
  track->open = 0;
}

void tb_pass_clear(int inst) {
  pass_track_t *track;

  if (inst < 0 || inst >= PASS_INSTANCES) return;
  track = &pass_tracks[inst];
  if (track->count != NULL) memset(track->count, 0, (size_t)track->size);
  track->extent = 0;
  track->open = 0;
  track->run_count = 0;
}

// One beat of a sort lane. For an array, offset is the beat's offset in it.
// Outside every array, offset is the address and only bytes are counted.
void tb_pass_write(int inst, int array, unsigned long long offset, unsigned int strb) {
  pass_track_t *track;
  unsigned      i;

  if (inst < 0 || inst >= PASS_INSTANCES) return;
  track = &pass_tracks[inst];
  if (!track->open || array != track->array) {
    pass_close(track);
    track->open = 1;
    track->array = array;
    track->outside_first = offset;
  }
  if (array == PASS_OUTSIDE) {
    for (i = 0; i < 32; i++) track->extent += (strb >> i) & 1u;
    return;
  }
  if (offset + 32 > track->size) {
    uint64_t size = track->size ? track->size : 65536;
    uint8_t *grown;
    while (size < offset + 32) size *= 2;
    grown = (uint8_t *)realloc(track->count, (size_t)size);
    if (grown == NULL) abort();
    memset(grown + track->size, 0, (size_t)(size - track->size));
    track->count = grown;
    track->size = size;
  }
  for (i = 0; i < 32; i++) {
    if (((strb >> i) & 1u) == 0) continue;
    if (track->count[offset + i] != 0xff) track->count[offset + i]++;
    if (offset + i + 1 > track->extent) track->extent = offset + i + 1;
  }
}

// Closes the open run and returns the number of runs since the last clear
int tb_pass_runs(int inst) {
  if (inst < 0 || inst >= PASS_INSTANCES) return 0;
  pass_close(&pass_tracks[inst]);
  return (int)pass_tracks[inst].run_count;
}

void tb_pass_run(int inst, int index, int *array, unsigned long long *extent,
                 unsigned long long *bad, unsigned long long *first_bad,
                 unsigned int *first_count) {
  const pass_run_t *run;

  *array = -1;
  *extent = 0;
  *bad = 0;
  *first_bad = 0;
  *first_count = 0;
  if (inst < 0 || inst >= PASS_INSTANCES || index < 0 ||
      (unsigned)index >= pass_tracks[inst].run_count)
    return;
  run = &pass_tracks[inst].runs[index];
  *array = run->array;
  *extent = run->extent;
  *bad = run->bad;
  *first_bad = run->first_bad;
  *first_count = run->first_count;
}

#ifdef __cplusplus
}
#endif

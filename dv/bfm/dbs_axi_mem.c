// =============================================================================
// dbs_axi_mem.c
// Sparse paged byte store with per-byte write counters
// =============================================================================

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "dbs_axi_mem.h"

// Verilator builds this file as C++
#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// Pages
// -----------------------------------------------------------------------------
#define PAGE_SHIFT 16
#define PAGE_BYTES (1u << PAGE_SHIFT)
#define PAGE_MASK  ((uint64_t)PAGE_BYTES - 1)
#define BUCKETS    4096u

typedef struct page {
  uint64_t     number;
  struct page *next;
  uint8_t      data[PAGE_BYTES];
  uint8_t      count[PAGE_BYTES];
} page_t;

typedef struct {
  page_t  *bucket[BUCKETS];
  page_t  *last;
  uint32_t seed;
  size_t   pages;
} mem_t;

// Bytes never written read back as a hash of their address, so a read of an
// unwritten location returns stable garbage rather than zeros.
static uint8_t unwritten_byte(const mem_t *mem, uint64_t addr) {
  uint64_t h = addr ^ ((uint64_t)mem->seed << 32) ^ 0x9e3779b97f4a7c15ull;
  h ^= h >> 33;
  h *= 0xff51afd7ed558ccdull;
  h ^= h >> 33;
  h *= 0xc4ceb9fe1a85ec53ull;
  h ^= h >> 33;
  return (uint8_t)h;
}

static page_t *find_page(mem_t *mem, uint64_t number) {
  page_t *page;

  if (mem->last != NULL && mem->last->number == number) return mem->last;
  for (page = mem->bucket[number % BUCKETS]; page != NULL; page = page->next) {
    if (page->number == number) {
      mem->last = page;
      return page;
    }
  }
  return NULL;
}

static page_t *touch_page(mem_t *mem, uint64_t number) {
  page_t  *page = find_page(mem, number);
  uint64_t base;
  uint32_t i;

  if (page != NULL) return page;
  page = (page_t *)malloc(sizeof(page_t));
  if (page == NULL) {
    fprintf(stderr, "dbs_axi_mem: out of host memory at page 0x%llx\n",
            (unsigned long long)number);
    exit(1);
  }
  base = number << PAGE_SHIFT;
  for (i = 0; i < PAGE_BYTES; i++) page->data[i] = unwritten_byte(mem, base + i);
  memset(page->count, 0, PAGE_BYTES);
  page->number = number;
  page->next = mem->bucket[number % BUCKETS];
  mem->bucket[number % BUCKETS] = page;
  mem->last = page;
  mem->pages++;
  return page;
}

static uint8_t load_byte(mem_t *mem, uint64_t addr) {
  page_t *page = find_page(mem, addr >> PAGE_SHIFT);

  if (page == NULL) return unwritten_byte(mem, addr);
  return page->data[addr & PAGE_MASK];
}

static void store_byte(mem_t *mem, uint64_t addr, uint8_t value, int counted) {
  page_t  *page = touch_page(mem, addr >> PAGE_SHIFT);
  uint32_t offset = (uint32_t)(addr & PAGE_MASK);

  page->data[offset] = value;
  if (counted && page->count[offset] != 0xff) page->count[offset]++;
}

// -----------------------------------------------------------------------------
// Instance
// -----------------------------------------------------------------------------
void *dbs_axi_mem_new(unsigned int seed) {
  mem_t *mem = (mem_t *)calloc(1, sizeof(mem_t));

  if (mem == NULL) {
    fprintf(stderr, "dbs_axi_mem: out of host memory\n");
    exit(1);
  }
  mem->seed = seed;
  return mem;
}

unsigned long long dbs_axi_mem_pages(void *handle) {
  return ((mem_t *)handle)->pages;
}

// -----------------------------------------------------------------------------
// Beat access from the bus side
// -----------------------------------------------------------------------------
void dbs_axi_mem_read_beat(void *handle, unsigned long long addr, svBitVecVal *data) {
  mem_t   *mem = (mem_t *)handle;
  uint64_t base = addr & ~(uint64_t)31;
  int      i;

  for (i = 0; i < 8; i++) data[i] = 0;
  for (i = 0; i < 32; i++) data[i / 4] |= (svBitVecVal)load_byte(mem, base + i) << (8 * (i % 4));
}

void dbs_axi_mem_write_beat(void *handle, unsigned long long addr, const svBitVecVal *data,
                            unsigned int strb) {
  mem_t   *mem = (mem_t *)handle;
  uint64_t base = addr & ~(uint64_t)31;
  int      i;

  for (i = 0; i < 32; i++) {
    if ((strb >> i) & 1u) store_byte(mem, base + i, (uint8_t)(data[i / 4] >> (8 * (i % 4))), 1);
  }
}

// -----------------------------------------------------------------------------
// Backdoor byte access
// -----------------------------------------------------------------------------
unsigned char dbs_axi_mem_peek(void *handle, unsigned long long addr) {
  return load_byte((mem_t *)handle, addr);
}

void dbs_axi_mem_poke(void *handle, unsigned long long addr, unsigned char value) {
  store_byte((mem_t *)handle, addr, value, 0);
}

void dbs_axi_mem_get(void *handle, uint64_t addr, uint8_t *buf, size_t len) {
  size_t i;

  for (i = 0; i < len; i++) buf[i] = load_byte((mem_t *)handle, addr + i);
}

void dbs_axi_mem_put(void *handle, uint64_t addr, const uint8_t *buf, size_t len) {
  size_t i;

  for (i = 0; i < len; i++) store_byte((mem_t *)handle, addr + i, buf[i], 0);
}

long long dbs_axi_mem_load_file(void *handle, unsigned long long addr, const char *path) {
  FILE     *file = fopen(path, "rb");
  uint8_t   chunk[65536];
  size_t    got;
  long long total = 0;

  if (file == NULL) return -1;
  while ((got = fread(chunk, 1, sizeof(chunk), file)) > 0) {
    dbs_axi_mem_put(handle, addr + (uint64_t)total, chunk, got);
    total += (long long)got;
  }
  fclose(file);
  return total;
}

// -----------------------------------------------------------------------------
// Fill patterns
// -----------------------------------------------------------------------------
void dbs_axi_mem_fill_random(void *handle, unsigned long long addr, unsigned long long len,
                             unsigned int seed) {
  uint64_t state = 0x2545f4914f6cdd1dull ^ ((uint64_t)seed * 0x9e3779b97f4a7c15ull);
  uint64_t i;

  if (state == 0) state = 1;
  for (i = 0; i < len; i++) {
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    store_byte((mem_t *)handle, addr + i, (uint8_t)(state >> 24), 0);
  }
}

void dbs_axi_mem_fill_byte(void *handle, unsigned long long addr, unsigned long long len,
                           unsigned char value) {
  uint64_t i;

  for (i = 0; i < len; i++) store_byte((mem_t *)handle, addr + i, value, 0);
}

// Byte i of the range is (start + i * step) mod period, taken modulo 256.
void dbs_axi_mem_fill_ramp(void *handle, unsigned long long addr, unsigned long long len,
                           unsigned int start, unsigned int step, unsigned int period) {
  uint64_t i;

  if (period == 0) period = 256;
  for (i = 0; i < len; i++) {
    store_byte((mem_t *)handle, addr + i,
               (uint8_t)(((uint64_t)start + i * step) % period), 0);
  }
}

// -----------------------------------------------------------------------------
// Write counters
// -----------------------------------------------------------------------------
void dbs_axi_mem_clear_counts(void *handle) {
  mem_t   *mem = (mem_t *)handle;
  page_t  *page;
  uint32_t b;

  for (b = 0; b < BUCKETS; b++) {
    for (page = mem->bucket[b]; page != NULL; page = page->next) memset(page->count, 0, PAGE_BYTES);
  }
}

uint8_t dbs_axi_mem_get_count(void *handle, uint64_t addr) {
  page_t *page = find_page((mem_t *)handle, addr >> PAGE_SHIFT);

  if (page == NULL) return 0;
  return page->count[addr & PAGE_MASK];
}

unsigned char dbs_axi_mem_count(void *handle, unsigned long long addr) {
  return dbs_axi_mem_get_count(handle, addr);
}

// Returns the number of bytes in the range whose counter differs from
// expected, and the first such address.
unsigned long long dbs_axi_mem_check_counts(void *handle, unsigned long long addr,
                                            unsigned long long len, unsigned char expected,
                                            unsigned long long *first_bad,
                                            unsigned char *first_count) {
  unsigned long long bad = 0;
  uint64_t           i;
  uint8_t            count;

  *first_bad = 0;
  *first_count = 0;
  for (i = 0; i < len; i++) {
    count = dbs_axi_mem_get_count(handle, addr + i);
    if (count != expected) {
      if (bad == 0) {
        *first_bad = addr + i;
        *first_count = count;
      }
      bad++;
    }
  }
  return bad;
}

// Counts written bytes inside a range, to find stray writes.
unsigned long long dbs_axi_mem_count_written(void *handle, unsigned long long addr,
                                             unsigned long long len) {
  unsigned long long written = 0;
  uint64_t           i;

  for (i = 0; i < len; i++) {
    if (dbs_axi_mem_get_count(handle, addr + i) != 0) written++;
  }
  return written;
}

#ifdef __cplusplus
}
#endif

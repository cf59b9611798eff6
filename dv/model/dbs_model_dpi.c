// =============================================================================
// dbs_model_dpi.c
// DPI-C wrappers of the reference model
// =============================================================================

#include <stdlib.h>
#include <string.h>

#include "../bfm/dbs_axi_mem.h"
#include "dbs_gen.h"
#include "dbs_model.h"

#ifdef __cplusplus
extern "C" {
#endif

// The memory model is optional at link time. A testbench without it still
// links, and the functions below that need it then return an error.
#pragma weak dbs_axi_mem_get
#pragma weak dbs_axi_mem_put

// -----------------------------------------------------------------------------
// Handle
// -----------------------------------------------------------------------------
#define FILL_TEXT     0
#define FILL_LOG      1
#define FILL_RANDOM   2
#define FILL_CONSTANT 3
#define FILL_PERIODIC 4
#define MEM_CHUNK     65536

typedef struct {
  uint8_t          *input;
  uint64_t          input_length;
  uint64_t          input_capacity;

  dbs_stream_t      stream;
  dbs_block_stats_t lane_block;
  int               lane_valid;

  uint8_t          *decoded;
  uint64_t          decoded_length;
  uint32_t          bad_block;

  uint8_t          *pass[DBS_MAX_ORDER];
  uint64_t          pass_length[DBS_MAX_ORDER];
  uint32_t          primary;
  uint32_t          crc;
} dpi_model_t;

static int input_resize(dpi_model_t *m, uint64_t length) {
  if (length > m->input_capacity) {
    uint64_t capacity = m->input_capacity ? m->input_capacity : 4096;
    while (capacity < length) {
      capacity *= 2;
    }
    uint8_t *data = (uint8_t *)realloc(m->input, (size_t)capacity);
    if (!data) {
      return DBS_ERR_MEMORY;
    }
    m->input          = data;
    m->input_capacity = capacity;
  }
  if (length > m->input_length) {
    memset(m->input + m->input_length, 0, (size_t)(length - m->input_length));
  }
  m->input_length = length;
  return DBS_OK;
}

static void clear_results(dpi_model_t *m) {
  dbs_model_stream_free(&m->stream);
  if (m->lane_valid) {
    dbs_model_block_stats_free(&m->lane_block);
    m->lane_valid = 0;
  }
  for (unsigned p = 0; p < DBS_MAX_ORDER; p++) {
    free(m->pass[p]);
    m->pass[p]        = NULL;
    m->pass_length[p] = 0;
  }
}

static const dbs_block_stats_t *block_at(const dpi_model_t *m, unsigned block) {
  if (m->lane_valid) {
    return block == 0 ? &m->lane_block : NULL;
  }
  if (!m->stream.block || block >= m->stream.blocks) {
    return NULL;
  }
  return &m->stream.block[block];
}

static const dbs_lane_stats_t *lane_at(const dpi_model_t *m, unsigned block, int lane) {
  const dbs_block_stats_t *b = block_at(m, block);
  if (!b || lane < 0 || lane >= DBS_LANES) {
    return NULL;
  }
  return &b->lane[lane];
}

static long long first_difference(const uint8_t *want, uint64_t want_length, const uint8_t *got,
                                  uint64_t got_length) {
  uint64_t common = want_length < got_length ? want_length : got_length;
  for (uint64_t i = 0; i < common; i++) {
    if (want[i] != got[i]) {
      return (long long)i;
    }
  }
  return want_length == got_length ? -1 : (long long)common;
}

// Compares length bytes of the memory model at addr with want
static long long compare_mem(void *mem, unsigned long long addr, const uint8_t *want,
                             uint64_t length) {
  uint8_t chunk[MEM_CHUNK];
  for (uint64_t done = 0; done < length; done += MEM_CHUNK) {
    uint64_t size = length - done < MEM_CHUNK ? length - done : MEM_CHUNK;
    dbs_axi_mem_get(mem, addr + done, chunk, (size_t)size);
    for (uint64_t i = 0; i < size; i++) {
      if (chunk[i] != want[done + i]) {
        return (long long)(done + i);
      }
    }
  }
  return -1;
}

void *dbs_model_dpi_new(void) {
  return calloc(1, sizeof(dpi_model_t));
}

void dbs_model_dpi_delete(void *handle) {
  dpi_model_t *m = (dpi_model_t *)handle;
  if (!m) {
    return;
  }
  clear_results(m);
  free(m->input);
  free(m->decoded);
  free(m);
}

// -----------------------------------------------------------------------------
// Input buffer
// -----------------------------------------------------------------------------
int dbs_model_dpi_set_length(void *handle, unsigned long long length) {
  return input_resize((dpi_model_t *)handle, length);
}

unsigned long long dbs_model_dpi_length(void *handle) {
  return ((dpi_model_t *)handle)->input_length;
}

void dbs_model_dpi_put(void *handle, unsigned long long offset, unsigned char value) {
  dpi_model_t *m = (dpi_model_t *)handle;
  if (offset >= m->input_length && input_resize(m, offset + 1) != DBS_OK) {
    return;
  }
  m->input[offset] = value;
}

unsigned char dbs_model_dpi_get(void *handle, unsigned long long offset) {
  dpi_model_t *m = (dpi_model_t *)handle;
  return offset < m->input_length ? m->input[offset] : 0;
}

int dbs_model_dpi_generate(void *handle, int kind, unsigned long long seed,
                           unsigned long long length) {
  dpi_model_t *m = (dpi_model_t *)handle;
  if (input_resize(m, length) != DBS_OK) {
    return DBS_ERR_MEMORY;
  }
  uint64_t state  = seed * 0x9E3779B97F4A7C15ull + 0x632BE59BD9B4E019ull;
  uint32_t period = 1 + (uint32_t)(seed % 251);
  switch (kind) {
    case FILL_TEXT:
    case FILL_LOG:
      return dbs_gen(kind == FILL_TEXT ? DBS_GEN_TEXT : DBS_GEN_LOG, seed, m->input,
                     (size_t)length) == 0 ? DBS_OK : DBS_ERR_MEMORY;
    case FILL_RANDOM:
    case FILL_PERIODIC:
      for (uint64_t i = 0; i < length; i++) {
        if (kind == FILL_PERIODIC && i >= period) {
          m->input[i] = m->input[i - period];
          continue;
        }
        state ^= state << 13;
        state ^= state >> 7;
        state ^= state << 17;
        m->input[i] = (uint8_t)(state >> 24);
      }
      return DBS_OK;
    case FILL_CONSTANT:
      memset(m->input, (int)(seed & 0xFF), (size_t)length);
      return DBS_OK;
    default:
      return DBS_ERR_ARGUMENT;
  }
}

int dbs_model_dpi_load_mem(void *handle, void *mem, unsigned long long addr,
                           unsigned long long length) {
  dpi_model_t *m = (dpi_model_t *)handle;
  if (!dbs_axi_mem_get || !mem) {
    return DBS_ERR_ARGUMENT;
  }
  if (input_resize(m, length) != DBS_OK) {
    return DBS_ERR_MEMORY;
  }
  dbs_axi_mem_get(mem, addr, m->input, (size_t)length);
  return DBS_OK;
}

int dbs_model_dpi_store_mem(void *handle, void *mem, unsigned long long addr) {
  dpi_model_t *m = (dpi_model_t *)handle;
  if (!dbs_axi_mem_put || !mem) {
    return DBS_ERR_ARGUMENT;
  }
  dbs_axi_mem_put(mem, addr, m->input, (size_t)m->input_length);
  return DBS_OK;
}

// -----------------------------------------------------------------------------
// Jobs
// -----------------------------------------------------------------------------
int dbs_model_dpi_compress(void *handle, int order, int block_code, int second_chance) {
  dpi_model_t *m = (dpi_model_t *)handle;
  clear_results(m);
  if (order < 0 || block_code < 0) {
    return DBS_ERR_ARGUMENT;
  }
  return dbs_model_compress_job(m->input, m->input_length, (unsigned)order,
                                (unsigned)block_code, second_chance, 1, &m->stream);
}

unsigned long long dbs_model_dpi_stream_length(void *handle) {
  return ((dpi_model_t *)handle)->stream.length;
}

unsigned char dbs_model_dpi_stream_byte(void *handle, unsigned long long offset) {
  dpi_model_t *m = (dpi_model_t *)handle;
  return offset < m->stream.length ? m->stream.data[offset] : 0;
}

long long dbs_model_dpi_compare_mem(void *handle, void *mem, unsigned long long addr) {
  dpi_model_t *m = (dpi_model_t *)handle;
  if (!dbs_axi_mem_get || !mem) {
    return -2;
  }
  return compare_mem(mem, addr, m->stream.data, m->stream.length);
}

unsigned int dbs_model_dpi_block_count(void *handle) {
  dpi_model_t *m = (dpi_model_t *)handle;
  return m->lane_valid ? 1 : m->stream.blocks;
}

unsigned int dbs_model_dpi_block_length(void *handle, unsigned int block) {
  const dbs_block_stats_t *b = block_at((dpi_model_t *)handle, block);
  return b ? b->length : 0;
}

unsigned int dbs_model_dpi_block_primary(void *handle, unsigned int block) {
  const dbs_block_stats_t *b = block_at((dpi_model_t *)handle, block);
  return b ? b->primary : 0;
}

unsigned int dbs_model_dpi_block_crc(void *handle, unsigned int block) {
  const dbs_block_stats_t *b = block_at((dpi_model_t *)handle, block);
  return b ? b->crc : 0;
}

unsigned long long dbs_model_dpi_block_offset(void *handle, unsigned int block) {
  const dbs_block_stats_t *b = block_at((dpi_model_t *)handle, block);
  return b ? b->offset : 0;
}

unsigned int dbs_model_dpi_lane_bytes(void *handle, unsigned int block, int lane) {
  const dbs_lane_stats_t *s = lane_at((dpi_model_t *)handle, block, lane);
  return s ? s->bytes : 0;
}

unsigned int dbs_model_dpi_lane_tokens(void *handle, unsigned int block, int lane) {
  const dbs_lane_stats_t *s = lane_at((dpi_model_t *)handle, block, lane);
  return s ? s->tokens : 0;
}

unsigned long long dbs_model_dpi_lane_decisions(void *handle, unsigned int block, int lane) {
  const dbs_lane_stats_t *s = lane_at((dpi_model_t *)handle, block, lane);
  return s ? s->decisions : 0;
}

unsigned int dbs_model_dpi_lane_resets(void *handle, unsigned int block, int lane) {
  const dbs_lane_stats_t *s = lane_at((dpi_model_t *)handle, block, lane);
  return s ? s->resets : 0;
}

unsigned int dbs_model_dpi_lane_reset_token(void *handle, unsigned int block, int lane,
                                            unsigned int index) {
  const dbs_lane_stats_t *s = lane_at((dpi_model_t *)handle, block, lane);
  return s && index < s->resets ? s->reset_tokens[index] : 0xFFFFFFFFu;
}

unsigned int dbs_model_dpi_lane_carries(void *handle, unsigned int block, int lane) {
  const dbs_lane_stats_t *s = lane_at((dpi_model_t *)handle, block, lane);
  return s ? s->carries : 0;
}

// -----------------------------------------------------------------------------
// Decoding a stream written by the engine
// -----------------------------------------------------------------------------
int dbs_model_dpi_decode_mem(void *handle, void *mem, unsigned long long addr,
                             unsigned long long length) {
  dpi_model_t *m = (dpi_model_t *)handle;
  free(m->decoded);
  m->decoded        = NULL;
  m->decoded_length = 0;
  m->bad_block      = 0;
  if (!dbs_axi_mem_get || !mem) {
    return DBS_ERR_ARGUMENT;
  }
  uint8_t *copy = (uint8_t *)malloc(length ? (size_t)length : 1);
  if (!copy) {
    return DBS_ERR_MEMORY;
  }
  dbs_axi_mem_get(mem, addr, copy, (size_t)length);
  int status = dbs_model_decode_stream(copy, length, &m->decoded, &m->decoded_length,
                                       &m->bad_block);
  free(copy);
  return status;
}

unsigned long long dbs_model_dpi_decoded_length(void *handle) {
  return ((dpi_model_t *)handle)->decoded_length;
}

unsigned int dbs_model_dpi_bad_block(void *handle) {
  return ((dpi_model_t *)handle)->bad_block;
}

long long dbs_model_dpi_decoded_mismatch(void *handle) {
  dpi_model_t *m = (dpi_model_t *)handle;
  return first_difference(m->input, m->input_length, m->decoded, m->decoded_length);
}

const char *dbs_model_dpi_status_name(int status) {
  return dbs_model_status_name(status);
}

// -----------------------------------------------------------------------------
// Transform and lane coder of one block
// -----------------------------------------------------------------------------
int dbs_model_dpi_transform(void *handle, int order) {
  dpi_model_t *m = (dpi_model_t *)handle;
  clear_results(m);
  if (order < DBS_MIN_ORDER || order > DBS_MAX_ORDER || m->input_length == 0 ||
      m->input_length > DBS_MAX_BLOCK) {
    return DBS_ERR_ARGUMENT;
  }
  uint32_t n = (uint32_t)m->input_length;
  for (int p = 0; p < order; p++) {
    m->pass_length[p] = (uint64_t)n * dbs_model_record_bytes((unsigned)p);
    m->pass[p]        = (uint8_t *)malloc((size_t)m->pass_length[p]);
    if (!m->pass[p]) {
      clear_results(m);
      return DBS_ERR_MEMORY;
    }
  }
  uint8_t *l = (uint8_t *)malloc(n);
  if (!l) {
    clear_results(m);
    return DBS_ERR_MEMORY;
  }
  int status = dbs_model_transform_passes(m->input, n, (unsigned)order, l, &m->primary, m->pass);
  free(l);
  m->crc = dbs_model_crc32c(m->input, n);
  return status;
}

unsigned int dbs_model_dpi_primary(void *handle) {
  return ((dpi_model_t *)handle)->primary;
}

unsigned int dbs_model_dpi_crc(void *handle) {
  return ((dpi_model_t *)handle)->crc;
}

unsigned char dbs_model_dpi_pass_byte(void *handle, int pass, unsigned long long offset) {
  dpi_model_t *m = (dpi_model_t *)handle;
  if (pass < 0 || pass >= DBS_MAX_ORDER || offset >= m->pass_length[pass]) {
    return 0;
  }
  return m->pass[pass][offset];
}

long long dbs_model_dpi_compare_pass_mem(void *handle, void *mem, int pass,
                                         unsigned long long addr) {
  dpi_model_t *m = (dpi_model_t *)handle;
  if (!dbs_axi_mem_get || !mem || pass < 0 || pass >= DBS_MAX_ORDER || !m->pass[pass]) {
    return -2;
  }
  return compare_mem(mem, addr, m->pass[pass], m->pass_length[pass]);
}

// The input buffer is taken as the L symbols of one quarter. The substream is
// read back with the stream functions and the statistics as block 0, lane 0.
int dbs_model_dpi_encode_lane(void *handle, int second_chance) {
  dpi_model_t *m = (dpi_model_t *)handle;
  clear_results(m);
  if (m->input_length > DBS_MAX_BLOCK / DBS_LANES) {
    return DBS_ERR_ARGUMENT;
  }
  uint8_t *out    = NULL;
  uint32_t length = 0;
  memset(&m->lane_block, 0, sizeof(m->lane_block));
  int status = dbs_model_encode_lane(m->input, (uint32_t)m->input_length, second_chance, &out,
                                     &length, &m->lane_block.lane[0]);
  if (status != DBS_OK) {
    return status;
  }
  m->lane_valid        = 1;
  m->lane_block.length = (uint32_t)m->input_length;
  m->stream.data       = out;
  m->stream.length     = length;
  return DBS_OK;
}

// -----------------------------------------------------------------------------
// Formulas
// -----------------------------------------------------------------------------
unsigned long long dbs_model_dpi_sort_cycles(unsigned int n, int order) {
  return order < DBS_MIN_ORDER || order > DBS_MAX_ORDER
             ? 0
             : dbs_model_transform_cycles(n, (unsigned)order);
}

unsigned int dbs_model_dpi_quarter_start(unsigned int n, int q) {
  return q < 0 ? 0 : dbs_model_quarter_start(n, (unsigned)q);
}

unsigned int dbs_model_dpi_crc32c(void *handle, unsigned long long offset,
                                  unsigned long long length) {
  dpi_model_t *m = (dpi_model_t *)handle;
  if (offset > m->input_length || length > m->input_length - offset) {
    return 0;
  }
  return dbs_model_crc32c(m->input + offset, (size_t)length);
}

#ifdef __cplusplus
}
#endif

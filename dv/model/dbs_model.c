// =============================================================================
// dbs_model.c
// Transform, coder and container of the reference model
// =============================================================================

#include "dbs_model.h"

#include <stdlib.h>
#include <string.h>

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
#define PROB_BITS      12
#define PROB_SHIFT     5
#define TOP_VALUE      (1u << 24)
#define FLUSH_SHIFTS   5
#define RESET_FAST     5
#define RESET_SLOW     10
#define RESET_START    131072
#define RESET_UNIT     65536
#define RESET_WINDOW   1024
#define RESET_LIMIT    163840
#define RANK_EXP_LAST  6
#define RUN_EXP_LAST   22

#define CTX_FLAG       0
#define CTX_RANK_EXP   4
#define CTX_RANK_MANT  25
#define CTX_RUN_EXP    53
#define CTX_RUN_HEAD   76
#define CTX_RUN_TAIL   98

#define T_PRE_PAD      512
#define T_HIST         1024
#define T_PASS_SETUP   320
#define T_TAIL_BASE    512
#define T_TAIL_LINES   512
#define T_TAIL_LINE    16

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
static void put32(uint8_t *p, uint32_t v) {
  p[0] = (uint8_t)v;
  p[1] = (uint8_t)(v >> 8);
  p[2] = (uint8_t)(v >> 16);
  p[3] = (uint8_t)(v >> 24);
}

static uint32_t get32(const uint8_t *p) {
  return (uint32_t)p[0] | ((uint32_t)p[1] << 8) | ((uint32_t)p[2] << 16) |
         ((uint32_t)p[3] << 24);
}

static unsigned exponent(uint32_t v) {
  unsigned e = 0;
  while (v >>= 1) {
    e++;
  }
  return e;
}

int64_t dbs_model_shift_floor(int64_t value, unsigned shift) {
  if (value >= 0) {
    return value >> shift;
  }
  uint64_t magnitude = (uint64_t)0 - (uint64_t)value;
  return -(int64_t)((magnitude + ((1ull << shift) - 1)) >> shift);
}

void dbs_model_free(void *p) {
  free(p);
}

const char *dbs_model_status_name(int status) {
  switch (status) {
    case DBS_OK:               return "ok";
    case DBS_ERR_ARGUMENT:     return "bad argument";
    case DBS_ERR_MEMORY:       return "out of memory";
    case DBS_ERR_TRUNCATED:    return "stream truncated";
    case DBS_ERR_MAGIC:        return "bad magic";
    case DBS_ERR_HEADER:       return "bad stream header";
    case DBS_ERR_BLOCK_HEADER: return "bad block header";
    case DBS_ERR_SUBSTREAM:    return "bad substream";
    case DBS_ERR_TOKEN:        return "bad token";
    case DBS_ERR_PRIMARY:      return "bad primary index";
    case DBS_ERR_TRANSFORM:    return "inconsistent transform";
    case DBS_ERR_CRC:          return "CRC mismatch";
    case DBS_ERR_END_MARKER:   return "bad end marker";
    case DBS_ERR_TRAILING:     return "bytes after end marker";
    default:                   return "unknown";
  }
}

// -----------------------------------------------------------------------------
// Growable byte buffer
// -----------------------------------------------------------------------------
typedef struct {
  uint8_t *data;
  size_t   length;
  size_t   capacity;
  int      failed;
} buffer_t;

static void buffer_reserve(buffer_t *b, size_t extra) {
  if (b->failed || b->length + extra <= b->capacity) {
    return;
  }
  size_t capacity = b->capacity ? b->capacity : 4096;
  while (capacity < b->length + extra) {
    capacity *= 2;
  }
  uint8_t *data = (uint8_t *)realloc(b->data, capacity);
  if (!data) {
    b->failed = 1;
    return;
  }
  b->data     = data;
  b->capacity = capacity;
}

static void buffer_put(buffer_t *b, uint8_t v) {
  if (b->length == b->capacity) {
    buffer_reserve(b, 1);
    if (b->failed) {
      return;
    }
  }
  b->data[b->length++] = v;
}

static void buffer_append(buffer_t *b, const uint8_t *src, size_t len) {
  buffer_reserve(b, len);
  if (b->failed) {
    return;
  }
  if (len) {
    memcpy(b->data + b->length, src, len);
  }
  b->length += len;
}

// -----------------------------------------------------------------------------
// CRC-32C
// -----------------------------------------------------------------------------
static uint32_t crc_table[256];
static int      crc_ready;

static void crc_init(void) {
  for (uint32_t i = 0; i < 256; i++) {
    uint32_t c = i;
    for (int j = 0; j < 8; j++) {
      c = (c & 1) ? (c >> 1) ^ 0x82F63B78u : c >> 1;
    }
    crc_table[i] = c;
  }
  crc_ready = 1;
}

uint32_t dbs_model_crc32c(const uint8_t *buf, size_t len) {
  if (!crc_ready) {
    crc_init();
  }
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t i = 0; i < len; i++) {
    crc = crc_table[(crc ^ buf[i]) & 0xFF] ^ (crc >> 8);
  }
  return crc ^ 0xFFFFFFFFu;
}

// -----------------------------------------------------------------------------
// Sort transform
// -----------------------------------------------------------------------------
uint32_t dbs_model_quarter_start(uint32_t n, unsigned q) {
  uint64_t part  = ((uint64_t)n + 3) / 4;
  uint64_t start = part * q;
  return start > n ? n : (uint32_t)start;
}

unsigned dbs_model_record_bytes(unsigned m) {
  if (m >= 4) {
    return 8;
  }
  if (m >= 2) {
    return 4;
  }
  return m == 1 ? 2 : 1;
}

static uint64_t record_mask(unsigned m) {
  return m >= 7 ? ~0ull : (1ull << (8 * (m + 1))) - 1;
}

static void store_records(const uint64_t *rec, uint32_t n, unsigned m, uint8_t *dst) {
  unsigned size = dbs_model_record_bytes(m);
  for (uint32_t t = 0; t < n; t++) {
    for (unsigned j = 0; j < size; j++) {
      dst[(size_t)t * size + j] = (uint8_t)(rec[t] >> (8 * j));
    }
  }
}

int dbs_model_transform_passes(const uint8_t *block, uint32_t n, unsigned k, uint8_t *l,
                               uint32_t *primary, uint8_t *const pass_out[DBS_MAX_ORDER]) {
  if (!block || !l || !primary || n == 0 || n > DBS_MAX_BLOCK || k < DBS_MIN_ORDER ||
      k > DBS_MAX_ORDER) {
    return DBS_ERR_ARGUMENT;
  }

  uint64_t *array_in  = (uint64_t *)malloc((size_t)n * sizeof(uint64_t));
  uint64_t *array_out = (uint64_t *)malloc((size_t)n * sizeof(uint64_t));
  uint8_t  *wrapped   = (uint8_t *)malloc((size_t)n + DBS_MAX_ORDER + 1);
  if (!array_in || !array_out || !wrapped) {
    free(array_in);
    free(array_out);
    free(wrapped);
    return DBS_ERR_MEMORY;
  }

  // Block followed by its first bytes, repeated when n is below the order
  memcpy(wrapped, block, n);
  for (uint32_t i = n; i < n + DBS_MAX_ORDER + 1; i++) {
    wrapped[i] = wrapped[i - n];
  }

  uint32_t quarter[DBS_LANES + 1];
  for (unsigned q = 0; q <= DBS_LANES; q++) {
    quarter[q] = dbs_model_quarter_start(n, q);
  }

  // Histogram and bucket starts
  uint32_t hist[256]  = {0};
  uint32_t bucket[257];
  for (uint32_t i = 0; i < n; i++) {
    hist[block[i]]++;
  }
  bucket[0] = 0;
  for (unsigned b = 0; b < 256; b++) {
    bucket[b + 1] = bucket[b] + hist[b];
  }

  // Pre-read counts of the key former's digit
  uint32_t count[DBS_LANES][256];
  uint32_t count_next[DBS_LANES][256];
  memset(count, 0, sizeof(count));
  for (unsigned q = 0; q < DBS_LANES; q++) {
    for (uint32_t i = quarter[q]; i < quarter[q + 1]; i++) {
      count[q][wrapped[i + k]]++;
    }
  }

  uint32_t slot_primary = 0;
  int      status       = DBS_OK;

  for (int m = (int)k - 1; m >= 0; m--) {
    int key_former = (m == (int)k - 1);

    // Lane write pointers
    uint32_t pointer[DBS_LANES][256];
    for (unsigned b = 0; b < 256; b++) {
      uint32_t p = bucket[b];
      for (unsigned q = 0; q < DBS_LANES; q++) {
        pointer[q][b] = p;
        p += count[q][b];
      }
      if (p != bucket[b + 1]) {
        status = DBS_ERR_TRANSFORM;
      }
    }
    memset(count_next, 0, sizeof(count_next));

    // Scatter
    uint32_t primary_next = slot_primary;
    for (unsigned q = 0; q < DBS_LANES; q++) {
      for (uint32_t t = quarter[q]; t < quarter[q + 1]; t++) {
        uint64_t rec;
        unsigned digit;
        if (key_former) {
          rec = wrapped[t];
          for (int j = 0; j < m; j++) {
            rec |= (uint64_t)wrapped[t + 1 + j] << (8 * (j + 1));
          }
          digit = wrapped[t + k];
        } else {
          digit = (unsigned)(array_in[t] >> (8 * (m + 1))) & 0xFF;
          rec   = array_in[t] & record_mask((unsigned)m);
        }
        uint32_t slot = pointer[q][digit]++;
        array_out[slot] = rec;
        if ((key_former && t == n - 1) || (!key_former && t == slot_primary)) {
          primary_next = slot;
        }
        if (m > 0) {
          unsigned lane = (slot >= quarter[1]) + (slot >= quarter[2]) + (slot >= quarter[3]);
          count_next[lane][(rec >> (8 * m)) & 0xFF]++;
        }
      }
    }
    slot_primary = primary_next;
    memcpy(count, count_next, sizeof(count));

    if (pass_out && pass_out[m]) {
      store_records(array_out, n, (unsigned)m, pass_out[m]);
    }

    uint64_t *swap = array_in;
    array_in  = array_out;
    array_out = swap;
  }

  for (uint32_t t = 0; t < n; t++) {
    l[t] = (uint8_t)array_in[t];
  }
  *primary = slot_primary;

  free(array_in);
  free(array_out);
  free(wrapped);
  return status;
}

int dbs_model_transform(const uint8_t *block, uint32_t n, unsigned k, uint8_t *l,
                        uint32_t *primary) {
  return dbs_model_transform_passes(block, n, k, l, primary, NULL);
}

// Comparison sort for cross-checks
static const uint8_t *reference_block;
static unsigned       reference_first;
static unsigned       reference_last;

static int reference_compare(const void *a, const void *b) {
  uint32_t i = *(const uint32_t *)a;
  uint32_t j = *(const uint32_t *)b;
  for (unsigned m = reference_first; m < reference_last; m++) {
    uint8_t x = reference_block[i + 1 + m];
    uint8_t y = reference_block[j + 1 + m];
    if (x != y) {
      return x < y ? -1 : 1;
    }
  }
  return i < j ? -1 : (i > j ? 1 : 0);
}

int dbs_model_sort_reference(const uint8_t *block, uint32_t n, unsigned k, unsigned m,
                             uint32_t *order) {
  if (!block || !order || n == 0 || k < DBS_MIN_ORDER || k > DBS_MAX_ORDER || m > k) {
    return DBS_ERR_ARGUMENT;
  }
  uint8_t *wrapped = (uint8_t *)malloc((size_t)n + DBS_MAX_ORDER + 1);
  if (!wrapped) {
    return DBS_ERR_MEMORY;
  }
  for (uint32_t i = 0; i < n + DBS_MAX_ORDER + 1; i++) {
    wrapped[i] = block[i % n];
  }
  for (uint32_t i = 0; i < n; i++) {
    order[i] = i;
  }
  reference_block = wrapped;
  reference_first = m;
  reference_last  = k;
  qsort(order, n, sizeof(uint32_t), reference_compare);
  free(wrapped);
  return DBS_OK;
}

// -----------------------------------------------------------------------------
// Inverse transform
// -----------------------------------------------------------------------------
int dbs_model_inverse_transform(const uint8_t *l, uint32_t n, unsigned k, uint32_t primary,
                                uint8_t *block) {
  if (!l || !block || n == 0 || n > DBS_MAX_BLOCK || k < DBS_MIN_ORDER || k > DBS_MAX_ORDER) {
    return DBS_ERR_ARGUMENT;
  }
  if (primary >= n) {
    return DBS_ERR_PRIMARY;
  }

  // A link holds the symbol of a slot in bits 31:24 and its successor in T
  // below, so each step of a walk touches one word
  const uint32_t slot_mask = DBS_MAX_BLOCK - 1;
  uint32_t *link    = (uint32_t *)malloc((size_t)n * sizeof(uint32_t));
  uint64_t *context = (uint64_t *)malloc((size_t)n * sizeof(uint64_t));
  uint32_t *head    = (uint32_t *)malloc((size_t)n * sizeof(uint32_t));
  uint32_t *left    = (uint32_t *)malloc((size_t)n * sizeof(uint32_t));
  uint8_t  *used    = (uint8_t *)calloc(n / 8 + 1, 1);
  int       status  = DBS_OK;
  if (!link || !context || !head || !left || !used) {
    status = DBS_ERR_MEMORY;
    goto done;
  }

  // Permutation vector T of the inverse BWT
  {
    uint32_t start[256] = {0};
    for (uint32_t t = 0; t < n; t++) {
      start[l[t]]++;
    }
    uint32_t sum = 0;
    for (unsigned b = 0; b < 256; b++) {
      uint32_t h = start[b];
      start[b]   = sum;
      sum += h;
    }
    for (uint32_t t = 0; t < n; t++) {
      link[t] = ((uint32_t)l[t] << 24) | start[l[t]]++;
    }
  }

  // Walk the cycles of T and note the order-k context of every slot. The walk
  // may land on the wrong slot inside a context, but always in the right
  // context, so k filling steps give the true context of each later slot.
  {
    unsigned top  = 8 * (k - 1);
    uint32_t scan = 0;
    for (;;) {
      while (scan < n && (used[scan >> 3] >> (scan & 7) & 1)) {
        scan++;
      }
      if (scan == n) {
        break;
      }
      uint32_t t   = scan;
      uint64_t key = 0;
      for (unsigned j = 0; j < k; j++) {
        key = ((uint64_t)(link[t] >> 24) << top) | (key >> 8);
        t   = link[t] & slot_mask;
      }
      while (!(used[t >> 3] >> (t & 7) & 1)) {
        used[t >> 3] |= (uint8_t)(1u << (t & 7));
        context[t] = key;
        key        = ((uint64_t)(link[t] >> 24) << top) | (key >> 8);
        t          = link[t] & slot_mask;
      }
    }
  }

  // Context buckets, which are runs of equal contexts in slot order
  {
    uint32_t first = 0;
    for (uint32_t t = 0; t <= n; t++) {
      if (t == n || context[t] != context[first]) {
        if (t < n && context[t] < context[first]) {
          status = DBS_ERR_TRANSFORM;
          goto done;
        }
        left[first] = t - first;
        first       = t;
      }
      if (t < n) {
        head[t] = first;
      }
    }
  }

  // Rebuild backward from the primary index, taking the last unused slot of
  // each context because positions ascend among equal keys
  {
    uint32_t t = primary;
    uint32_t b = head[t];
    if (b + left[b] - 1 != t) {
      status = DBS_ERR_PRIMARY;
      goto done;
    }
    left[b]--;
    for (uint32_t i = n - 1;; i--) {
      uint32_t entry = link[t];
      block[i]       = (uint8_t)(entry >> 24);
      if (i == 0) {
        break;
      }
      b = head[entry & slot_mask];
      if (left[b] == 0) {
        status = DBS_ERR_TRANSFORM;
        goto done;
      }
      left[b]--;
      t = b + left[b];
    }
  }

done:
  free(link);
  free(context);
  free(head);
  free(left);
  free(used);
  return status;
}

// -----------------------------------------------------------------------------
// Transform time
// -----------------------------------------------------------------------------
uint64_t dbs_model_transform_cycles(uint32_t n, unsigned k) {
  uint64_t c     = ((uint64_t)n + 3) / 4;
  uint64_t lines = c < T_TAIL_LINES ? c : T_TAIL_LINES;
  uint64_t tail  = T_TAIL_BASE + T_TAIL_LINE * lines;
  uint64_t total = (c + k + 3) / 4 + T_PRE_PAD + T_HIST;
  for (unsigned m = 0; m < k; m++) {
    int      wide = (m == k - 1) ? (m >= 4) : (m >= 3);
    uint64_t w    = wide ? (c + 7) / 8 : 0;
    total += T_PASS_SETUP + c + w + tail;
  }
  return total;
}

// -----------------------------------------------------------------------------
// Move-to-front and tokens
// -----------------------------------------------------------------------------
typedef struct {
  uint8_t list[256];
  int     flag;
  int     second_chance;
} mtf_t;

static void mtf_start(mtf_t *mtf, int second_chance) {
  for (unsigned i = 0; i < 256; i++) {
    mtf->list[i] = (uint8_t)i;
  }
  mtf->flag          = 1;
  mtf->second_chance = second_chance;
}

static unsigned mtf_rank(const mtf_t *mtf, uint8_t symbol) {
  unsigned r = 0;
  while (mtf->list[r] != symbol) {
    r++;
  }
  return r;
}

static void mtf_move(mtf_t *mtf, unsigned from, unsigned to) {
  uint8_t symbol = mtf->list[from];
  memmove(mtf->list + to + 1, mtf->list + to, from - to);
  mtf->list[to] = symbol;
}

static void mtf_update(mtf_t *mtf, unsigned rank) {
  if (!mtf->second_chance) {
    if (rank > 0) {
      mtf_move(mtf, rank, 0);
    }
    return;
  }
  if (rank == 0) {
    mtf->flag = 0;
    return;
  }
  if (rank == 1) {
    if (mtf->flag) {
      mtf_move(mtf, 1, 0);
    }
  } else {
    mtf_move(mtf, rank, mtf->flag ? 0 : 1);
  }
  mtf->flag = 1;
}

void dbs_model_mtf(const uint8_t *l, uint32_t count, int second_chance, uint8_t *ranks) {
  mtf_t mtf;
  mtf_start(&mtf, second_chance);
  for (uint32_t i = 0; i < count; i++) {
    unsigned r = mtf_rank(&mtf, l[i]);
    ranks[i]   = (uint8_t)r;
    mtf_update(&mtf, r);
  }
}

void dbs_model_mtf_inverse(const uint8_t *ranks, uint32_t count, int second_chance,
                           uint8_t *l) {
  mtf_t mtf;
  mtf_start(&mtf, second_chance);
  for (uint32_t i = 0; i < count; i++) {
    l[i] = mtf.list[ranks[i]];
    mtf_update(&mtf, ranks[i]);
  }
}

uint32_t dbs_model_tokens(const uint8_t *ranks, uint32_t count, int32_t *tokens) {
  uint32_t tokens_out = 0;
  uint32_t run        = 0;
  for (uint32_t i = 0; i < count; i++) {
    if (ranks[i] == 0) {
      run++;
      continue;
    }
    if (run) {
      tokens[tokens_out++] = -(int32_t)run;
      run                  = 0;
    }
    tokens[tokens_out++] = ranks[i];
  }
  if (run) {
    tokens[tokens_out++] = -(int32_t)run;
  }
  return tokens_out;
}

// -----------------------------------------------------------------------------
// Binarization and probabilities
// -----------------------------------------------------------------------------
static unsigned flag_context(int32_t previous) {
  if (previous == 0) {
    return CTX_FLAG + 0;
  }
  if (previous == 1) {
    return CTX_FLAG + 1;
  }
  return CTX_FLAG + (previous <= 3 ? 2 : 3);
}

static unsigned rank_class(int32_t previous) {
  if (previous <= 0) {
    return 0;
  }
  return previous == 1 ? 1 : 2;
}

unsigned dbs_model_binarize(int32_t token, int32_t previous, dbs_decision_t *out) {
  unsigned count = 0;

  // Kind flag
  if (previous >= 0) {
    out[count].bit     = token < 0;
    out[count].context = (uint8_t)flag_context(previous);
    count++;
  }

  if (token > 0) {
    unsigned h = rank_class(previous);
    unsigned e = exponent((uint32_t)token);

    // Rank exponent
    for (unsigned j = 0;; j++) {
      unsigned bit       = j < e;
      out[count].bit     = (uint8_t)bit;
      out[count].context = (uint8_t)(CTX_RANK_EXP + 3 * j + h);
      count++;
      if (!bit || j == RANK_EXP_LAST) {
        break;
      }
    }

    // Rank mantissa
    for (int i = (int)e - 1; i >= 0; i--) {
      out[count].bit     = (uint8_t)(((uint32_t)token >> i) & 1);
      out[count].context = (uint8_t)(CTX_RANK_MANT + e * (e - 1) / 2 + (unsigned)i);
      count++;
    }
  } else {
    uint32_t m = (uint32_t)(-token);
    unsigned e = exponent(m);

    // Run exponent
    for (unsigned j = 0;; j++) {
      unsigned bit       = j < e;
      out[count].bit     = (uint8_t)bit;
      out[count].context = (uint8_t)(CTX_RUN_EXP + j);
      count++;
      if (!bit) {
        break;
      }
    }

    // Run mantissa
    for (int i = (int)e - 1; i >= 0; i--) {
      out[count].bit     = (uint8_t)((m >> i) & 1);
      out[count].context = (uint8_t)(i == (int)e - 1 ? CTX_RUN_HEAD + e - 1 : CTX_RUN_TAIL);
      count++;
    }
  }
  return count;
}

uint16_t dbs_model_prob_update(uint16_t p, int bit) {
  if (bit) {
    return (uint16_t)(p - (p >> PROB_SHIFT));
  }
  return (uint16_t)(p + ((4096 - p) >> PROB_SHIFT));
}

// -----------------------------------------------------------------------------
// Lane statistics and reset rule
// -----------------------------------------------------------------------------
typedef struct {
  uint16_t prob[DBS_CONTEXTS];
  int64_t  fast;
  int64_t  slow;
  uint32_t count;
  int32_t  previous;
} lane_state_t;

static void lane_start(lane_state_t *s) {
  for (unsigned i = 0; i < DBS_CONTEXTS; i++) {
    s->prob[i] = DBS_PROB_INIT;
  }
  s->fast     = RESET_START;
  s->slow     = RESET_START;
  s->count    = 0;
  s->previous = 0;
}

// Returns 1 when the reset fires after this token
static int lane_after_token(lane_state_t *s, int32_t token) {
  int64_t cost   = token < 0 ? 0 : 1 + (int64_t)exponent((uint32_t)token);
  int64_t target = cost * RESET_UNIT;
  int     fired  = 0;

  s->fast += dbs_model_shift_floor(target - s->fast, RESET_FAST);
  s->slow += dbs_model_shift_floor(target - s->slow, RESET_SLOW);
  if (s->count < RESET_WINDOW) {
    s->count++;
  }
  int64_t gap = s->fast - s->slow;
  if (gap < 0) {
    gap = -gap;
  }
  if (s->count == RESET_WINDOW && gap >= RESET_LIMIT) {
    for (unsigned i = 0; i < DBS_CONTEXTS; i++) {
      s->prob[i] = DBS_PROB_INIT;
    }
    s->slow  = s->fast;
    s->count = 0;
    fired    = 1;
  }
  s->previous = token;
  return fired;
}

static int stats_add_reset(dbs_lane_stats_t *st, uint32_t token_index) {
  if ((st->resets & (st->resets - 1)) == 0) {
    uint32_t  capacity = st->resets ? 2 * st->resets : 1;
    uint32_t *list = (uint32_t *)realloc(st->reset_tokens, capacity * sizeof(uint32_t));
    if (!list) {
      return DBS_ERR_MEMORY;
    }
    st->reset_tokens = list;
  }
  st->reset_tokens[st->resets++] = token_index;
  return DBS_OK;
}

// -----------------------------------------------------------------------------
// Range encoder
// -----------------------------------------------------------------------------
typedef struct {
  uint64_t  low;
  uint32_t  range;
  uint8_t   cache;
  uint64_t  pending;
  buffer_t *out;
  uint64_t  decisions;
  uint32_t  carries;
  uint32_t  longest_carry;
} encoder_t;

static void encoder_start(encoder_t *e, buffer_t *out) {
  e->low           = 0;
  e->range         = 0xFFFFFFFFu;
  e->cache         = 0;
  e->pending       = 1;
  e->out           = out;
  e->decisions     = 0;
  e->carries       = 0;
  e->longest_carry = 0;
}

static void encoder_shift(encoder_t *e) {
  if (e->low < 0xFF000000ull || e->low >= (1ull << 32)) {
    unsigned carry = (unsigned)(e->low >> 32);
    buffer_put(e->out, (uint8_t)(e->cache + carry));
    for (uint64_t i = 1; i < e->pending; i++) {
      buffer_put(e->out, (uint8_t)(0xFF + carry));
    }
    if (carry) {
      e->carries++;
      if (e->pending - 1 > e->longest_carry) {
        e->longest_carry = (uint32_t)(e->pending - 1);
      }
    }
    e->pending = 0;
    e->cache   = (uint8_t)(e->low >> 24);
  }
  e->pending++;
  e->low = (e->low & 0xFFFFFFull) << 8;
}

static void encoder_bit(encoder_t *e, uint16_t *p, int bit) {
  uint32_t bound = (e->range >> PROB_BITS) * *p;
  if (!bit) {
    e->range = bound;
  } else {
    e->low += bound;
    e->range -= bound;
  }
  *p = dbs_model_prob_update(*p, bit);
  while (e->range < TOP_VALUE) {
    e->range <<= 8;
    encoder_shift(e);
  }
  e->decisions++;
}

static void encoder_fixed_bit(encoder_t *e, uint16_t p, int bit) {
  uint16_t copy = p;
  encoder_bit(e, &copy, bit);
}

static void encoder_flush(encoder_t *e) {
  for (int i = 0; i < FLUSH_SHIFTS; i++) {
    encoder_shift(e);
  }
}

// -----------------------------------------------------------------------------
// Range decoder
// -----------------------------------------------------------------------------
typedef struct {
  const uint8_t *in;
  uint32_t       length;
  uint64_t       next;
  uint32_t       code;
  uint32_t       range;
  int            overrun;
} decoder_t;

static uint8_t decoder_byte(decoder_t *d) {
  if (d->next < d->length) {
    return d->in[d->next++];
  }
  d->next++;
  d->overrun = 1;
  return 0;
}

static uint8_t decoder_start(decoder_t *d, const uint8_t *in, uint32_t length) {
  d->in      = in;
  d->length  = length;
  d->next    = 0;
  d->code    = 0;
  d->range   = 0xFFFFFFFFu;
  d->overrun = 0;
  uint8_t first = decoder_byte(d);
  for (int i = 0; i < 4; i++) {
    d->code = (d->code << 8) | decoder_byte(d);
  }
  return first;
}

static int decoder_bit(decoder_t *d, uint16_t *p) {
  uint32_t bound = (d->range >> PROB_BITS) * *p;
  int      bit;
  if (d->code < bound) {
    d->range = bound;
    bit      = 0;
  } else {
    d->code -= bound;
    d->range -= bound;
    bit = 1;
  }
  *p = dbs_model_prob_update(*p, bit);
  while (d->range < TOP_VALUE) {
    d->range <<= 8;
    d->code = (d->code << 8) | decoder_byte(d);
  }
  return bit;
}

// -----------------------------------------------------------------------------
// Raw decisions with fixed probabilities
// -----------------------------------------------------------------------------
int dbs_model_rc_encode(const uint8_t *bits, const uint16_t *probs, size_t count,
                        uint8_t **out, uint32_t *length, uint32_t *carries,
                        uint32_t *longest_carry) {
  if (!out || !length || (count && (!bits || !probs))) {
    return DBS_ERR_ARGUMENT;
  }
  buffer_t  buf = {NULL, 0, 0, 0};
  encoder_t enc;
  encoder_start(&enc, &buf);
  for (size_t i = 0; i < count; i++) {
    encoder_fixed_bit(&enc, probs[i], bits[i] != 0);
  }
  encoder_flush(&enc);
  if (buf.failed) {
    free(buf.data);
    return DBS_ERR_MEMORY;
  }
  *out    = buf.data;
  *length = (uint32_t)buf.length;
  if (carries) {
    *carries = enc.carries;
  }
  if (longest_carry) {
    *longest_carry = enc.longest_carry;
  }
  return DBS_OK;
}

long dbs_model_rc_decode(const uint8_t *in, uint32_t length, const uint16_t *probs,
                         size_t count, uint8_t *bits) {
  decoder_t dec;
  decoder_start(&dec, in, length);
  for (size_t i = 0; i < count; i++) {
    uint16_t p = probs[i];
    bits[i]    = (uint8_t)decoder_bit(&dec, &p);
  }
  return dec.overrun ? -1 : (long)dec.next;
}

// -----------------------------------------------------------------------------
// Lane coder
// -----------------------------------------------------------------------------
static int encode_lane_into(buffer_t *out, const uint8_t *l, uint32_t count,
                            int second_chance, dbs_lane_stats_t *st) {
  dbs_lane_stats_t local;
  memset(&local, 0, sizeof(local));
  if (!st) {
    st = &local;
  }
  st->symbols = count;
  if (count == 0) {
    return DBS_OK;
  }

  size_t       start = out->length;
  encoder_t    enc;
  lane_state_t lane;
  mtf_t        mtf;
  int          status = DBS_OK;
  encoder_start(&enc, out);
  lane_start(&lane);
  mtf_start(&mtf, second_chance);

  uint32_t run = 0;
  for (uint32_t i = 0; i <= count && status == DBS_OK; i++) {
    int32_t  token[2];
    unsigned tokens = 0;
    if (i < count) {
      unsigned r = mtf_rank(&mtf, l[i]);
      mtf_update(&mtf, r);
      if (r == 0) {
        run++;
        continue;
      }
      if (run) {
        token[tokens++] = -(int32_t)run;
      }
      token[tokens++] = (int32_t)r;
    } else if (run) {
      token[tokens++] = -(int32_t)run;
    }
    run = 0;

    for (unsigned t = 0; t < tokens; t++) {
      dbs_decision_t decision[DBS_MAX_DECISIONS];
      unsigned       decisions = dbs_model_binarize(token[t], lane.previous, decision);
      for (unsigned j = 0; j < decisions; j++) {
        encoder_bit(&enc, &lane.prob[decision[j].context], decision[j].bit);
      }
      if (token[t] < 0) {
        st->runs++;
      }
      if (lane_after_token(&lane, token[t])) {
        status = stats_add_reset(st, st->tokens);
      }
      st->tokens++;
    }
  }
  encoder_flush(&enc);

  st->decisions     = enc.decisions;
  st->carries       = enc.carries;
  st->longest_carry = enc.longest_carry;
  st->bytes         = (uint32_t)(out->length - start);
  if (st == &local) {
    free(local.reset_tokens);
  }
  if (out->failed) {
    return DBS_ERR_MEMORY;
  }
  return status;
}

int dbs_model_encode_lane(const uint8_t *l, uint32_t count, int second_chance,
                          uint8_t **out, uint32_t *length, dbs_lane_stats_t *stats) {
  if (!out || !length || (count && !l)) {
    return DBS_ERR_ARGUMENT;
  }
  buffer_t buf = {NULL, 0, 0, 0};
  if (stats) {
    memset(stats, 0, sizeof(*stats));
  }
  int status = encode_lane_into(&buf, l, count, second_chance, stats);
  if (status != DBS_OK) {
    free(buf.data);
    return status;
  }
  *out    = buf.data;
  *length = (uint32_t)buf.length;
  return DBS_OK;
}

static int decode_token(decoder_t *d, lane_state_t *lane, uint32_t remaining, int32_t *token) {
  int run = 0;
  if (lane->previous >= 0) {
    run = decoder_bit(d, &lane->prob[flag_context(lane->previous)]);
  }

  if (!run) {
    unsigned h = rank_class(lane->previous);
    unsigned e = 0;
    for (unsigned j = 0;; j++) {
      if (!decoder_bit(d, &lane->prob[CTX_RANK_EXP + 3 * j + h])) {
        e = j;
        break;
      }
      if (j == RANK_EXP_LAST) {
        e = RANK_EXP_LAST + 1;
        break;
      }
    }
    uint32_t v = 1;
    for (int i = (int)e - 1; i >= 0; i--) {
      v = (v << 1) |
          (uint32_t)decoder_bit(d, &lane->prob[CTX_RANK_MANT + e * (e - 1) / 2 + (unsigned)i]);
    }
    *token = (int32_t)v;
    return DBS_OK;
  }

  unsigned e = 0;
  for (unsigned j = 0;; j++) {
    if (!decoder_bit(d, &lane->prob[CTX_RUN_EXP + j])) {
      e = j;
      break;
    }
    if (j == RUN_EXP_LAST) {
      return DBS_ERR_TOKEN;
    }
  }
  uint32_t v = 1;
  for (int i = (int)e - 1; i >= 0; i--) {
    unsigned context = i == (int)e - 1 ? CTX_RUN_HEAD + e - 1 : CTX_RUN_TAIL;
    v                = (v << 1) | (uint32_t)decoder_bit(d, &lane->prob[context]);
  }
  if (v > remaining) {
    return DBS_ERR_TOKEN;
  }
  *token = -(int32_t)v;
  return DBS_OK;
}

int dbs_model_decode_lane(const uint8_t *in, uint32_t length, uint32_t count,
                          int second_chance, uint8_t *l) {
  if (count == 0) {
    return length == 0 ? DBS_OK : DBS_ERR_SUBSTREAM;
  }
  if (!in || !l || length < FLUSH_SHIFTS) {
    return DBS_ERR_SUBSTREAM;
  }

  decoder_t    dec;
  lane_state_t lane;
  mtf_t        mtf;
  lane_start(&lane);
  mtf_start(&mtf, second_chance);
  if (decoder_start(&dec, in, length) != 0) {
    return DBS_ERR_SUBSTREAM;
  }

  uint32_t done = 0;
  while (done < count) {
    int32_t token;
    int     status = decode_token(&dec, &lane, count - done, &token);
    if (status != DBS_OK) {
      return status;
    }
    if (dec.overrun) {
      return DBS_ERR_SUBSTREAM;
    }
    if (token < 0) {
      for (int32_t i = 0; i < -token; i++) {
        l[done++] = mtf.list[0];
        mtf_update(&mtf, 0);
      }
    } else {
      l[done++] = mtf.list[token];
      mtf_update(&mtf, (unsigned)token);
    }
    lane_after_token(&lane, token);
  }

  // The flush writes low exactly, so a clean substream leaves a zero code
  if (dec.overrun || dec.next != length || dec.code != 0) {
    return DBS_ERR_SUBSTREAM;
  }
  return DBS_OK;
}

// -----------------------------------------------------------------------------
// Blocks
// -----------------------------------------------------------------------------
static void stats_release(dbs_block_stats_t *st) {
  for (unsigned q = 0; q < DBS_LANES; q++) {
    free(st->lane[q].reset_tokens);
    st->lane[q].reset_tokens = NULL;
  }
}

void dbs_model_block_stats_free(dbs_block_stats_t *stats) {
  if (stats) {
    stats_release(stats);
  }
}

static int compress_block(buffer_t *out, const uint8_t *block, uint32_t n, unsigned k,
                          int second_chance, dbs_block_stats_t *st) {
  uint8_t *l = (uint8_t *)malloc(n);
  if (!l) {
    return DBS_ERR_MEMORY;
  }
  uint32_t primary = 0;
  int      status  = dbs_model_transform(block, n, k, l, &primary);
  if (status != DBS_OK) {
    free(l);
    return status;
  }
  uint32_t crc = dbs_model_crc32c(block, n);

  size_t header = out->length;
  buffer_reserve(out, DBS_BLOCK_HDR_BYTES);
  if (out->failed) {
    free(l);
    return DBS_ERR_MEMORY;
  }
  memset(out->data + header, 0, DBS_BLOCK_HDR_BYTES);
  out->length += DBS_BLOCK_HDR_BYTES;

  uint32_t length[DBS_LANES];
  for (unsigned q = 0; q < DBS_LANES && status == DBS_OK; q++) {
    uint32_t first = dbs_model_quarter_start(n, q);
    uint32_t last  = dbs_model_quarter_start(n, q + 1);
    size_t   start = out->length;
    status         = encode_lane_into(out, l + first, last - first, second_chance,
                                      st ? &st->lane[q] : NULL);
    length[q]      = (uint32_t)(out->length - start);
  }
  free(l);
  if (status != DBS_OK) {
    return status;
  }

  uint8_t *h = out->data + header;
  put32(h + 0, n);
  put32(h + 4, primary);
  put32(h + 8, crc);
  h[12] = (uint8_t)k;
  h[13] = second_chance ? DBS_OPT_MTF_SC : 0;
  h[14] = DBS_LANES;
  h[15] = 0;
  for (unsigned q = 0; q < DBS_LANES; q++) {
    put32(h + 16 + 4 * q, length[q]);
  }

  if (st) {
    st->length  = n;
    st->primary = primary;
    st->crc     = crc;
    st->offset  = header;
  }
  return DBS_OK;
}

int dbs_model_block_stats(const uint8_t *block, uint32_t n, unsigned k, int second_chance,
                          dbs_block_stats_t *stats) {
  if (!block || !stats || n == 0 || n > DBS_MAX_BLOCK || k < DBS_MIN_ORDER ||
      k > DBS_MAX_ORDER) {
    return DBS_ERR_ARGUMENT;
  }
  memset(stats, 0, sizeof(*stats));
  buffer_t buf    = {NULL, 0, 0, 0};
  int      status = compress_block(&buf, block, n, k, second_chance, stats);
  free(buf.data);
  if (status != DBS_OK) {
    stats_release(stats);
  }
  return status;
}

// -----------------------------------------------------------------------------
// Jobs
// -----------------------------------------------------------------------------
void dbs_model_stream_free(dbs_stream_t *stream) {
  if (!stream) {
    return;
  }
  if (stream->block) {
    for (uint32_t b = 0; b < stream->blocks; b++) {
      stats_release(&stream->block[b]);
    }
  }
  free(stream->block);
  free(stream->data);
  memset(stream, 0, sizeof(*stream));
}

int dbs_model_compress_job(const uint8_t *src, uint64_t length, unsigned k,
                           unsigned block_code, int second_chance, int want_stats,
                           dbs_stream_t *stream) {
  if (!stream) {
    return DBS_ERR_ARGUMENT;
  }
  memset(stream, 0, sizeof(*stream));
  if ((length && !src) || length > 0xFFFFFFFFull || k < DBS_MIN_ORDER ||
      k > DBS_MAX_ORDER || block_code > DBS_MAX_BLOCK_CODE) {
    return DBS_ERR_ARGUMENT;
  }

  uint64_t block_size = 1024ull << block_code;
  uint32_t blocks     = (uint32_t)((length + block_size - 1) / block_size);
  buffer_t out        = {NULL, 0, 0, 0};
  int      status     = DBS_OK;

  if (want_stats && blocks) {
    stream->block = (dbs_block_stats_t *)calloc(blocks, sizeof(dbs_block_stats_t));
    if (!stream->block) {
      return DBS_ERR_MEMORY;
    }
  }
  stream->blocks = blocks;

  // Stream header
  uint8_t header[DBS_STREAM_HDR_BYTES];
  put32(header + 0, DBS_STREAM_MAGIC);
  header[4] = DBS_STREAM_VERSION;
  header[5] = (uint8_t)k;
  header[6] = (uint8_t)block_code;
  header[7] = second_chance ? DBS_OPT_MTF_SC : 0;
  put32(header + 8, (uint32_t)length);
  put32(header + 12, 0);
  buffer_reserve(&out, (size_t)length + (size_t)(length / 8) + 1024);
  buffer_append(&out, header, sizeof(header));

  // Blocks
  for (uint32_t b = 0; b < blocks && status == DBS_OK; b++) {
    uint64_t first = b * block_size;
    uint64_t n     = length - first < block_size ? length - first : block_size;
    status         = compress_block(&out, src + first, (uint32_t)n, k, second_chance,
                                    stream->block ? &stream->block[b] : NULL);
  }

  // End marker
  uint8_t end[DBS_END_MARK_BYTES];
  put32(end + 0, 0);
  put32(end + 4, blocks);
  buffer_append(&out, end, sizeof(end));

  if (status == DBS_OK && out.failed) {
    status = DBS_ERR_MEMORY;
  }
  stream->data   = out.data;
  stream->length = out.length;
  if (status != DBS_OK) {
    dbs_model_stream_free(stream);
  }
  return status;
}

// -----------------------------------------------------------------------------
// Stream decoder
// -----------------------------------------------------------------------------
static int decode_block(const uint8_t *h, const uint8_t *payload, uint8_t *dst) {
  uint32_t n             = get32(h + 0);
  uint32_t primary       = get32(h + 4);
  uint32_t crc           = get32(h + 8);
  unsigned k             = h[12];
  int      second_chance = (h[13] & DBS_OPT_MTF_SC) != 0;

  uint8_t *l = (uint8_t *)malloc(n);
  if (!l) {
    return DBS_ERR_MEMORY;
  }

  int      status = DBS_OK;
  uint32_t offset = 0;
  for (unsigned q = 0; q < DBS_LANES && status == DBS_OK; q++) {
    uint32_t first  = dbs_model_quarter_start(n, q);
    uint32_t last   = dbs_model_quarter_start(n, q + 1);
    uint32_t length = get32(h + 16 + 4 * q);
    status          = dbs_model_decode_lane(payload + offset, length, last - first,
                                            second_chance, l + first);
    offset += length;
  }
  if (status == DBS_OK) {
    status = dbs_model_inverse_transform(l, n, k, primary, dst);
  }
  if (status == DBS_OK && dbs_model_crc32c(dst, n) != crc) {
    status = DBS_ERR_CRC;
  }
  free(l);
  return status;
}

int dbs_model_decode_stream(const uint8_t *in, uint64_t length, uint8_t **out,
                            uint64_t *out_length, uint32_t *bad_block) {
  if (!in || !out || !out_length) {
    return DBS_ERR_ARGUMENT;
  }
  *out        = NULL;
  *out_length = 0;
  if (bad_block) {
    *bad_block = 0;
  }

  // Stream header
  if (length < DBS_STREAM_HDR_BYTES) {
    return DBS_ERR_TRUNCATED;
  }
  if (get32(in) != DBS_STREAM_MAGIC) {
    return DBS_ERR_MAGIC;
  }
  unsigned k       = in[5];
  unsigned code    = in[6];
  unsigned options = in[7];
  uint32_t job     = get32(in + 8);
  if (in[4] != DBS_STREAM_VERSION || k < DBS_MIN_ORDER || k > DBS_MAX_ORDER ||
      code > DBS_MAX_BLOCK_CODE || (options & ~DBS_OPT_MTF_SC) != 0 || get32(in + 12) != 0) {
    return DBS_ERR_HEADER;
  }

  uint8_t *dst = (uint8_t *)malloc(job ? job : 1);
  if (!dst) {
    return DBS_ERR_MEMORY;
  }
  uint64_t block_size = 1024ull << code;
  uint64_t pos        = DBS_STREAM_HDR_BYTES;
  uint64_t done       = 0;
  uint32_t blocks     = 0;
  int      status     = DBS_OK;

  // Block sections
  while (done < job && status == DBS_OK) {
    if (bad_block) {
      *bad_block = blocks;
    }
    if (pos + DBS_BLOCK_HDR_BYTES > length) {
      status = DBS_ERR_TRUNCATED;
      break;
    }
    const uint8_t *h        = in + pos;
    uint64_t       expected = job - done < block_size ? job - done : block_size;
    if (get32(h) != expected || get32(h + 4) >= expected || h[12] != k || h[13] != options ||
        h[14] != DBS_LANES || h[15] != 0) {
      status = DBS_ERR_BLOCK_HEADER;
      break;
    }
    uint64_t payload = 0;
    for (unsigned q = 0; q < DBS_LANES; q++) {
      payload += get32(h + 16 + 4 * q);
    }
    if (pos + DBS_BLOCK_HDR_BYTES + payload > length) {
      status = DBS_ERR_TRUNCATED;
      break;
    }
    status = decode_block(h, h + DBS_BLOCK_HDR_BYTES, dst + done);
    if (status == DBS_OK || status == DBS_ERR_CRC) {
      done += expected;
    }
    pos += DBS_BLOCK_HDR_BYTES + payload;
    blocks++;
  }

  // End marker
  if (status == DBS_OK) {
    if (bad_block) {
      *bad_block = blocks;
    }
    if (pos + DBS_END_MARK_BYTES > length) {
      status = DBS_ERR_TRUNCATED;
    } else if (get32(in + pos) != 0 || get32(in + pos + 4) != blocks) {
      status = DBS_ERR_END_MARKER;
    } else if (pos + DBS_END_MARK_BYTES != length) {
      status = DBS_ERR_TRAILING;
    }
  }

  *out        = dst;
  *out_length = done;
  return status;
}

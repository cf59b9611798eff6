// =============================================================================
// dbs_cli.c
// Command-line front end and self-test of the model
// =============================================================================

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dbs_gen.h"
#include "dbs_model.h"

// -----------------------------------------------------------------------------
// Files
// -----------------------------------------------------------------------------
static uint8_t *read_file(const char *path, uint64_t *length) {
  FILE *f = fopen(path, "rb");
  if (!f) {
    fprintf(stderr, "dbs_cli: cannot open %s\n", path);
    return NULL;
  }
  size_t   capacity = 1 << 20;
  size_t   used     = 0;
  uint8_t *data     = (uint8_t *)malloc(capacity);
  while (data) {
    size_t got = fread(data + used, 1, capacity - used, f);
    used += got;
    if (used < capacity) {
      break;
    }
    capacity *= 2;
    uint8_t *grown = (uint8_t *)realloc(data, capacity);
    if (!grown) {
      free(data);
    }
    data = grown;
  }
  if (!data || ferror(f)) {
    fprintf(stderr, "dbs_cli: cannot read %s\n", path);
    free(data);
    data = NULL;
  }
  fclose(f);
  *length = used;
  return data;
}

static int write_file(const char *path, const uint8_t *data, uint64_t length) {
  FILE *f = fopen(path, "wb");
  if (!f) {
    fprintf(stderr, "dbs_cli: cannot create %s\n", path);
    return 1;
  }
  int bad = length && fwrite(data, 1, (size_t)length, f) != length;
  bad |= fclose(f) != 0;
  if (bad) {
    fprintf(stderr, "dbs_cli: cannot write %s\n", path);
  }
  return bad;
}

// -----------------------------------------------------------------------------
// Options
// -----------------------------------------------------------------------------
typedef struct {
  unsigned    order;
  unsigned    block_code;
  int         second_chance;
  int         verbose;
  const char *path[2];
  unsigned    paths;
} options_t;

static int usage(void) {
  fprintf(stderr,
          "usage: dbs_cli compress -k ORDER -b CODE [-s] IN OUT\n"
          "       dbs_cli decompress IN OUT\n"
          "       dbs_cli stats -k ORDER -b CODE [-s] [-v] IN\n"
          "       dbs_cli gen text|log SEED SIZE OUT\n"
          "       dbs_cli selftest\n");
  return 2;
}

static int parse_options(int argc, char **argv, options_t *opt) {
  memset(opt, 0, sizeof(*opt));
  opt->order      = 4;
  opt->block_code = 10;
  for (int i = 2; i < argc; i++) {
    if (strcmp(argv[i], "-k") == 0 && i + 1 < argc) {
      opt->order = (unsigned)strtoul(argv[++i], NULL, 0);
    } else if (strcmp(argv[i], "-b") == 0 && i + 1 < argc) {
      opt->block_code = (unsigned)strtoul(argv[++i], NULL, 0);
    } else if (strcmp(argv[i], "-s") == 0) {
      opt->second_chance = 1;
    } else if (strcmp(argv[i], "-v") == 0) {
      opt->verbose = 1;
    } else if (argv[i][0] == '-' && argv[i][1]) {
      return -1;
    } else if (opt->paths < 2) {
      opt->path[opt->paths++] = argv[i];
    } else {
      return -1;
    }
  }
  if (opt->order < DBS_MIN_ORDER || opt->order > DBS_MAX_ORDER ||
      opt->block_code > DBS_MAX_BLOCK_CODE) {
    return -1;
  }
  return 0;
}

// -----------------------------------------------------------------------------
// Commands
// -----------------------------------------------------------------------------
static int command_compress(int argc, char **argv) {
  options_t opt;
  if (parse_options(argc, argv, &opt) != 0 || opt.paths != 2) {
    return usage();
  }
  uint64_t length;
  uint8_t *data = read_file(opt.path[0], &length);
  if (!data) {
    return 1;
  }
  dbs_stream_t stream;
  int status = dbs_model_compress_job(data, length, opt.order, opt.block_code,
                                      opt.second_chance, 0, &stream);
  free(data);
  if (status != DBS_OK) {
    fprintf(stderr, "dbs_cli: compress failed: %s\n", dbs_model_status_name(status));
    return 1;
  }
  int bad = write_file(opt.path[1], stream.data, stream.length);
  dbs_model_stream_free(&stream);
  return bad;
}

static int command_decompress(int argc, char **argv) {
  options_t opt;
  if (parse_options(argc, argv, &opt) != 0 || opt.paths != 2) {
    return usage();
  }
  uint64_t length;
  uint8_t *data = read_file(opt.path[0], &length);
  if (!data) {
    return 1;
  }
  uint8_t *out;
  uint64_t out_length;
  uint32_t block;
  int      status = dbs_model_decode_stream(data, length, &out, &out_length, &block);
  free(data);
  if (status != DBS_OK) {
    fprintf(stderr, "dbs_cli: decompress failed in block %u: %s\n", block,
            dbs_model_status_name(status));
    dbs_model_free(out);
    return 1;
  }
  int bad = write_file(opt.path[1], out, out_length);
  dbs_model_free(out);
  return bad;
}

static int command_stats(int argc, char **argv) {
  options_t opt;
  if (parse_options(argc, argv, &opt) != 0 || opt.paths != 1) {
    return usage();
  }
  uint64_t length;
  uint8_t *data = read_file(opt.path[0], &length);
  if (!data) {
    return 1;
  }
  dbs_stream_t stream;
  int status = dbs_model_compress_job(data, length, opt.order, opt.block_code,
                                      opt.second_chance, 1, &stream);
  free(data);
  if (status != DBS_OK) {
    fprintf(stderr, "dbs_cli: compress failed: %s\n", dbs_model_status_name(status));
    return 1;
  }

  uint64_t tokens    = 0;
  uint64_t decisions = 0;
  uint64_t resets    = 0;
  uint64_t carries   = 0;
  for (uint32_t b = 0; b < stream.blocks; b++) {
    for (unsigned q = 0; q < DBS_LANES; q++) {
      const dbs_lane_stats_t *lane = &stream.block[b].lane[q];
      tokens += lane->tokens;
      decisions += lane->decisions;
      resets += lane->resets;
      carries += lane->carries;
      if (opt.verbose) {
        printf("block %u lane %u  symbols %u  tokens %u  decisions %llu  bytes %u  resets %u",
               b, q, lane->symbols, lane->tokens, (unsigned long long)lane->decisions,
               lane->bytes, lane->resets);
        for (uint32_t r = 0; r < lane->resets && r < 8; r++) {
          printf(" %u", lane->reset_tokens[r]);
        }
        printf("\n");
      }
    }
  }
  double per_byte = length ? (double)decisions / (double)length : 0.0;
  printf("order               %u\n", opt.order);
  printf("block size          %u\n", 1024u << opt.block_code);
  printf("move-to-front       %s\n", opt.second_chance ? "second-chance" : "plain");
  printf("input bytes         %llu\n", (unsigned long long)length);
  printf("stream bytes        %llu\n", (unsigned long long)stream.length);
  printf("bits per byte       %.4f\n",
         length ? 8.0 * (double)stream.length / (double)length : 0.0);
  printf("blocks              %u\n", stream.blocks);
  printf("tokens              %llu\n", (unsigned long long)tokens);
  printf("decisions           %llu\n", (unsigned long long)decisions);
  printf("decisions per byte  %.4f\n", per_byte);
  printf("resets              %llu\n", (unsigned long long)resets);
  printf("carries             %llu\n", (unsigned long long)carries);
  dbs_model_stream_free(&stream);
  return 0;
}

static int command_gen(int argc, char **argv) {
  if (argc != 6) {
    return usage();
  }
  unsigned kind;
  if (strcmp(argv[2], "text") == 0) {
    kind = DBS_GEN_TEXT;
  } else if (strcmp(argv[2], "log") == 0) {
    kind = DBS_GEN_LOG;
  } else {
    return usage();
  }
  uint64_t seed = strtoull(argv[3], NULL, 0);
  uint64_t size = strtoull(argv[4], NULL, 0);
  uint8_t *data = (uint8_t *)malloc(size ? (size_t)size : 1);
  if (!data || dbs_gen(kind, seed, data, (size_t)size) != 0) {
    fprintf(stderr, "dbs_cli: generator failed\n");
    free(data);
    return 1;
  }
  int bad = write_file(argv[5], data, size);
  free(data);
  return bad;
}

// -----------------------------------------------------------------------------
// Self-test bookkeeping
// -----------------------------------------------------------------------------
static unsigned tests_passed;
static unsigned tests_failed;

static int check(int ok, const char *format, ...) {
  if (ok) {
    tests_passed++;
    return 1;
  }
  tests_failed++;
  va_list args;
  va_start(args, format);
  printf("FAIL ");
  vprintf(format, args);
  printf("\n");
  va_end(args);
  return 0;
}

static uint64_t test_rng = 0x0DDB1A5Eull;

static uint32_t random_u32(void) {
  uint64_t z = (test_rng += 0x9E3779B97F4A7C15ull);
  z          = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z          = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return (uint32_t)((z ^ (z >> 31)) >> 16);
}

typedef enum {
  FILL_RANDOM,
  FILL_CONSTANT,
  FILL_PERIODIC,
  FILL_BINARY,
  FILL_KINDS
} fill_t;

static const char *const fill_names[FILL_KINDS] = {"random", "constant", "periodic", "binary"};

static void fill(uint8_t *buf, uint32_t n, fill_t kind) {
  uint8_t  value  = (uint8_t)random_u32();
  uint32_t period = 1 + random_u32() % 5;
  for (uint32_t i = 0; i < n; i++) {
    switch (kind) {
      case FILL_RANDOM:   buf[i] = (uint8_t)random_u32(); break;
      case FILL_CONSTANT: buf[i] = value; break;
      case FILL_PERIODIC: buf[i] = (uint8_t)('a' + i % period); break;
      default:            buf[i] = (uint8_t)('0' + (random_u32() & 1)); break;
    }
  }
}

// -----------------------------------------------------------------------------
// Transform checks
// -----------------------------------------------------------------------------

// Radix passes against the comparison sort, pass by pass, then the inverse
static int check_transform(const uint8_t *block, uint32_t n, unsigned k, const char *what) {
  uint8_t  *l        = (uint8_t *)malloc(n);
  uint8_t  *back     = (uint8_t *)malloc(n);
  uint32_t *order    = (uint32_t *)malloc((size_t)n * sizeof(uint32_t));
  uint8_t  *pass_out[DBS_MAX_ORDER] = {NULL};
  uint32_t  primary  = 0;
  int       ok       = l && back && order;

  for (unsigned m = 0; m < k && ok; m++) {
    pass_out[m] = (uint8_t *)malloc((size_t)n * dbs_model_record_bytes(m));
    ok          = pass_out[m] != NULL;
  }
  ok = ok && dbs_model_transform_passes(block, n, k, l, &primary, pass_out) == DBS_OK;

  // Every pass array against the order on key bytes m to k-1
  for (unsigned m = 0; m < k && ok; m++) {
    unsigned size = dbs_model_record_bytes(m);
    ok            = dbs_model_sort_reference(block, n, k, m, order) == DBS_OK;
    for (uint32_t t = 0; t < n && ok; t++) {
      const uint8_t *rec = pass_out[m] + (size_t)t * size;
      uint32_t       i   = order[t];
      ok                 = rec[0] == block[i];
      for (unsigned j = 1; j < size && ok; j++) {
        uint8_t want = j <= m ? block[(i + j) % n] : 0;
        ok           = rec[j] == want;
      }
    }
  }

  // L and primary index against the comparison sort
  if (ok) {
    dbs_model_sort_reference(block, n, k, 0, order);
    for (uint32_t t = 0; t < n && ok; t++) {
      ok = l[t] == block[order[t]];
      if (order[t] == n - 1) {
        ok = ok && primary == t;
      }
    }
  }

  // Inverse
  ok = ok && dbs_model_inverse_transform(l, n, k, primary, back) == DBS_OK &&
       memcmp(back, block, n) == 0;

  check(ok, "transform %s n=%u k=%u", what, n, k);
  for (unsigned m = 0; m < DBS_MAX_ORDER; m++) {
    free(pass_out[m]);
  }
  free(l);
  free(back);
  free(order);
  return ok;
}

static int roundtrip(const uint8_t *src, uint64_t length, unsigned k, unsigned code, int sc,
                     const char *what) {
  dbs_stream_t stream;
  uint8_t     *out        = NULL;
  uint64_t     out_length = 0;
  int          ok         = dbs_model_compress_job(src, length, k, code, sc, 0, &stream) == DBS_OK;
  int          status     = -1;
  if (ok) {
    status = dbs_model_decode_stream(stream.data, stream.length, &out, &out_length, NULL);
    ok     = status == DBS_OK && out_length == length && (!length || memcmp(out, src, length) == 0);
  }
  check(ok, "roundtrip %s length=%llu k=%u code=%u sc=%d status=%s", what,
        (unsigned long long)length, k, code, sc, dbs_model_status_name(status));
  dbs_model_free(out);
  dbs_model_stream_free(&stream);
  return ok;
}

static void test_spec_example(void) {
  const char *text = "ababbabaab";
  uint8_t     l[16];
  uint32_t    primary = 0;
  int         status  = dbs_model_transform((const uint8_t *)text, 10, 2, l, &primary);
  check(status == DBS_OK && memcmp(l, "bbbababaaa", 10) == 0 && primary == 4,
        "ababbabaab at k=2 gives L=%.10s primary=%u", l, primary);
  check_transform((const uint8_t *)text, 10, 2, "example");
}

static void test_constants(void) {
  static const uint32_t n_list[] = {1, 2, 4, 5, 9, 13, 1024};
  static const uint32_t q_list[][5] = {
    {0, 1, 1, 1, 1}, {0, 1, 2, 2, 2}, {0, 1, 2, 3, 4}, {0, 2, 4, 5, 5},
    {0, 3, 6, 9, 9}, {0, 4, 8, 12, 13}, {0, 256, 512, 768, 1024}};
  for (unsigned i = 0; i < sizeof(n_list) / sizeof(n_list[0]); i++) {
    int ok = 1;
    for (unsigned q = 0; q <= DBS_LANES; q++) {
      ok = ok && dbs_model_quarter_start(n_list[i], q) == q_list[i][q];
    }
    check(ok, "quarter starts n=%u", n_list[i]);
  }

  static const unsigned sizes[DBS_MAX_ORDER] = {1, 2, 4, 4, 8, 8, 8, 8};
  int ok = 1;
  for (unsigned m = 0; m < DBS_MAX_ORDER; m++) {
    ok = ok && dbs_model_record_bytes(m) == sizes[m];
  }
  check(ok, "record sizes");

  check(dbs_model_transform_cycles(1u << 20, 4) == 1151745ull, "transform time at 1 MiB k=4 %llu",
        (unsigned long long)dbs_model_transform_cycles(1u << 20, 4));
  check(dbs_model_crc32c((const uint8_t *)"123456789", 9) == 0xE3069283u, "CRC-32C check value");
}

static void test_small_blocks(void) {
  uint8_t block[64];
  char    what[64];
  for (uint32_t n = 1; n <= 40; n++) {
    for (unsigned k = DBS_MIN_ORDER; k <= DBS_MAX_ORDER; k++) {
      for (unsigned kind = 0; kind < FILL_KINDS; kind++) {
        fill(block, n, (fill_t)kind);
        snprintf(what, sizeof(what), "%s", fill_names[kind]);
        check_transform(block, n, k, what);
        roundtrip(block, n, k, 0, 0, what);
        roundtrip(block, n, k, 0, 1, what);
      }
    }
  }
}

static void test_medium_blocks(void) {
  static const uint32_t sizes[] = {1000, 1023, 1025, 4099, 65536};
  for (unsigned i = 0; i < sizeof(sizes) / sizeof(sizes[0]); i++) {
    uint8_t *block = (uint8_t *)malloc(sizes[i]);
    if (!check(block != NULL, "allocation")) {
      return;
    }
    for (unsigned kind = 0; kind < FILL_KINDS; kind++) {
      fill(block, sizes[i], (fill_t)kind);
      for (unsigned k = DBS_MIN_ORDER; k <= DBS_MAX_ORDER; k++) {
        check_transform(block, sizes[i], k, fill_names[kind]);
      }
      roundtrip(block, sizes[i], 1 + kind, 0, (int)(kind & 1), fill_names[kind]);
    }
    free(block);
  }
}

static void test_text_blocks(void) {
  uint32_t n    = 1u << 17;
  uint8_t *text = (uint8_t *)malloc(1u << 20);
  uint8_t *log  = (uint8_t *)malloc(n);
  if (!check(text && log && dbs_gen(DBS_GEN_TEXT, 1, text, 1u << 20) == 0 &&
                 dbs_gen(DBS_GEN_LOG, 2, log, n) == 0,
             "generator")) {
    free(text);
    free(log);
    return;
  }
  for (unsigned k = DBS_MIN_ORDER; k <= DBS_MAX_ORDER; k++) {
    check_transform(text, n, k, "text");
    check_transform(log, n, k, "log");
  }
  roundtrip(text, 1u << 20, 4, 10, 0, "text");
  roundtrip(text, 1u << 20, 6, 8, 1, "text");
  roundtrip(log, n, 8, 3, 1, "log");

  // Determinism and prefix property of the generator
  uint8_t *again = (uint8_t *)malloc(4096);
  check(again && dbs_gen(DBS_GEN_TEXT, 1, again, 4096) == 0 && memcmp(again, text, 4096) == 0,
        "generator prefix");
  free(again);
  free(text);
  free(log);
}

static void test_largest_block(void) {
  uint32_t n     = DBS_MAX_BLOCK;
  uint8_t *block = (uint8_t *)malloc(n);
  if (!check(block != NULL, "allocation")) {
    return;
  }
  memset(block, 'z', n);
  roundtrip(block, n, 8, DBS_MAX_BLOCK_CODE, 1, "constant 16 MiB");

  // One run of the longest length, 2^22
  dbs_lane_stats_t stats;
  uint8_t         *out    = NULL;
  uint32_t         length = 0;
  memset(block, 0, n / 4);
  int ok = dbs_model_encode_lane(block, n / 4, 0, &out, &length, &stats) == DBS_OK &&
           stats.tokens == 1 && stats.runs == 1;
  memset(block, 1, n / 4);
  ok = ok && dbs_model_decode_lane(out, length, n / 4, 0, block) == DBS_OK;
  for (uint32_t i = 0; i < n / 4 && ok; i++) {
    ok = block[i] == 0;
  }
  check(ok, "longest run");
  free(stats.reset_tokens);
  free(out);
  free(block);
}

// -----------------------------------------------------------------------------
// Coder checks
// -----------------------------------------------------------------------------
static void test_mtf(void) {
  static const uint8_t symbols[8]       = {1, 1, 0, 0, 2, 2, 1, 0};
  static const uint8_t plain_ranks[8]   = {1, 0, 1, 0, 2, 0, 2, 2};
  static const uint8_t second_ranks[8]  = {1, 0, 1, 1, 2, 0, 2, 2};
  uint8_t              ranks[8];
  dbs_model_mtf(symbols, 8, 0, ranks);
  check(memcmp(ranks, plain_ranks, 8) == 0, "plain move-to-front example");
  dbs_model_mtf(symbols, 8, 1, ranks);
  check(memcmp(ranks, second_ranks, 8) == 0, "second-chance move-to-front example");

  uint8_t l[3000];
  uint8_t r[3000];
  uint8_t back[3000];
  for (int sc = 0; sc < 2; sc++) {
    for (unsigned i = 0; i < sizeof(l); i++) {
      l[i] = (uint8_t)(random_u32() % (1 + i / 12));
    }
    dbs_model_mtf(l, sizeof(l), sc, r);
    dbs_model_mtf_inverse(r, sizeof(r), sc, back);
    check(memcmp(l, back, sizeof(l)) == 0, "move-to-front inverse sc=%d", sc);
  }

  static const uint8_t token_ranks[9] = {0, 0, 0, 5, 0, 1, 3, 0, 0};
  static const int32_t want[6]        = {-3, 5, -1, 1, 3, -2};
  int32_t              tokens[9];
  uint32_t             count          = dbs_model_tokens(token_ranks, 9, tokens);
  check(count == 6 && memcmp(tokens, want, sizeof(want)) == 0, "tokens example");
}

typedef struct {
  int32_t        token;
  int32_t        previous;
  unsigned       count;
  dbs_decision_t want[16];
} binarize_case_t;

static void test_binarize(void) {
  static const binarize_case_t cases[] = {
    {5, 1, 6, {{0, 1}, {1, 5}, {1, 8}, {0, 11}, {0, 27}, {1, 26}}},
    {-1, 0, 2, {{1, 0}, {0, 53}}},
    {-6, 2, 6, {{1, 2}, {1, 53}, {1, 54}, {0, 55}, {1, 77}, {0, 98}}},
    {1, -4, 1, {{0, 4}}},
    {200, 7, 15,
     {{0, 3}, {1, 6}, {1, 9}, {1, 12}, {1, 15}, {1, 18}, {1, 21}, {1, 24},
      {1, 52}, {0, 51}, {0, 50}, {1, 49}, {0, 48}, {0, 47}, {0, 46}}},
    {3, 0, 4, {{0, 0}, {1, 4}, {0, 7}, {1, 25}}}};
  for (unsigned c = 0; c < sizeof(cases) / sizeof(cases[0]); c++) {
    dbs_decision_t got[DBS_MAX_DECISIONS];
    unsigned       count = dbs_model_binarize(cases[c].token, cases[c].previous, got);
    unsigned       want  = cases[c].count;
    int            ok    = count == want;
    for (unsigned i = 0; i < want && ok; i++) {
      ok = got[i].bit == cases[c].want[i].bit && got[i].context == cases[c].want[i].context;
    }
    check(ok, "binarization of token %d after %d", cases[c].token, cases[c].previous);
  }

  // Context numbers stay inside the table for every token
  int ok = 1;
  for (int32_t token = -(1 << 22); token <= 255 && ok; token += token < -300 ? 997 : 1) {
    if (token == 0) {
      continue;
    }
    for (int32_t previous = -1; previous <= 255 && ok; previous += 64) {
      if (token < 0 && previous < 0) {
        continue;
      }
      dbs_decision_t got[DBS_MAX_DECISIONS];
      unsigned       count = dbs_model_binarize(token, previous, got);
      ok                   = count <= DBS_MAX_DECISIONS;
      for (unsigned i = 0; i < count && ok; i++) {
        ok = got[i].context < DBS_CONTEXTS;
      }
    }
  }
  check(ok, "context numbers below %d", DBS_CONTEXTS);
}

static void test_probabilities(void) {
  check(dbs_model_prob_update(2048, 0) == 2112 && dbs_model_prob_update(2048, 1) == 1984,
        "probability step from 2048");
  uint16_t low  = 2048;
  uint16_t high = 2048;
  for (int i = 0; i < 2000; i++) {
    low  = dbs_model_prob_update(low, 1);
    high = dbs_model_prob_update(high, 0);
  }
  check(low == 31 && high == 4065, "probability limits %u %u", low, high);

  static const int64_t value[] = {0, 31, 32, -1, -31, -32, -33, -65536, -163841};
  static const int64_t want5[] = {0, 0, 1, -1, -1, -1, -2, -2048, -5121};
  int                  ok      = 1;
  for (unsigned i = 0; i < sizeof(value) / sizeof(value[0]); i++) {
    ok = ok && dbs_model_shift_floor(value[i], 5) == want5[i];
  }
  check(ok, "arithmetic shift rounds toward minus infinity");
}

// Independent reading of the reset rule, token by token
static uint32_t expected_resets(const int32_t *tokens, uint32_t count, uint32_t *where,
                                uint32_t limit) {
  int64_t  fast   = 131072;
  int64_t  slow   = 131072;
  int64_t  number = 0;
  uint32_t resets = 0;
  for (uint32_t t = 0; t < count; t++) {
    int64_t cost = 0;
    if (tokens[t] > 0) {
      cost = 1;
      for (int32_t v = tokens[t]; v > 1; v /= 2) {
        cost++;
      }
    }
    int64_t d1 = cost * 65536 - fast;
    int64_t d2 = cost * 65536 - slow;
    fast += d1 >= 0 ? d1 / 32 : -((-d1 + 31) / 32);
    slow += d2 >= 0 ? d2 / 1024 : -((-d2 + 1023) / 1024);
    number = number + 1 < 1024 ? number + 1 : 1024;
    if (number == 1024 && (fast - slow >= 163840 || slow - fast >= 163840)) {
      if (resets < limit) {
        where[resets] = t;
      }
      resets++;
      slow   = fast;
      number = 0;
    }
  }
  return resets;
}

static int check_lane(const uint8_t *l, uint32_t count, int sc, const char *what,
                      dbs_lane_stats_t *keep) {
  uint8_t         *out    = NULL;
  uint32_t         length = 0;
  dbs_lane_stats_t stats;
  uint8_t         *ranks  = (uint8_t *)malloc(count + 1);
  int32_t         *tokens = (int32_t *)malloc((count + 1) * sizeof(int32_t));
  uint8_t         *back   = (uint8_t *)malloc(count + 1);
  uint32_t         where[256];
  int              ok = ranks && tokens && back &&
           dbs_model_encode_lane(l, count, sc, &out, &length, &stats) == DBS_OK;

  if (ok) {
    // Tokens, decisions and resets against an independent count
    dbs_model_mtf(l, count, sc, ranks);
    uint32_t token_count = dbs_model_tokens(ranks, count, tokens);
    uint64_t decisions   = 0;
    for (uint32_t t = 0; t < token_count; t++) {
      dbs_decision_t d[DBS_MAX_DECISIONS];
      decisions += dbs_model_binarize(tokens[t], t ? tokens[t - 1] : 0, d);
    }
    uint32_t resets = expected_resets(tokens, token_count, where, 256);
    ok = stats.tokens == token_count && stats.decisions == decisions && stats.resets == resets &&
         stats.bytes == length && (count == 0 ? length == 0 : out[0] == 0);
    for (uint32_t r = 0; r < resets && r < 256 && ok; r++) {
      ok = stats.reset_tokens[r] == where[r];
    }
    for (uint32_t r = 1; r < stats.resets && ok; r++) {
      ok = stats.reset_tokens[r] - stats.reset_tokens[r - 1] >= 1024;
    }
    ok = ok && (stats.resets == 0 || stats.reset_tokens[0] >= 1023);

    // Decode
    ok = ok && dbs_model_decode_lane(out, length, count, sc, back) == DBS_OK &&
         memcmp(back, l, count) == 0;
  }
  check(ok, "lane %s count=%u sc=%d", what, count, sc);
  if (keep && ok) {
    *keep = stats;
  } else if (ok) {
    free(stats.reset_tokens);
  }
  free(out);
  free(ranks);
  free(tokens);
  free(back);
  return ok;
}

static void test_lanes(void) {
  uint8_t *l = (uint8_t *)malloc(20000);
  if (!check(l != NULL, "allocation")) {
    return;
  }
  for (unsigned round = 0; round < 200; round++) {
    uint32_t count  = round < 20 ? round : 1 + random_u32() % 20000;
    unsigned spread = 1 + random_u32() % 8;
    for (uint32_t i = 0; i < count; i++) {
      uint32_t r = random_u32();
      l[i]       = (uint8_t)((r & 0xFF) >> (8 - spread));
      if ((r >> 8) % 100 < 40 && i) {
        l[i] = l[i - 1];
      }
    }
    check_lane(l, count, (int)(round & 1), "random", NULL);
  }
  free(l);
}

// Text, then random bytes, in one quarter
static void test_reset_on_change(void) {
  uint32_t text_length = 1u << 16;
  uint32_t tail        = 8192;
  uint8_t *text        = (uint8_t *)malloc(text_length);
  uint8_t *l           = (uint8_t *)malloc(text_length + tail);
  uint8_t *ranks       = (uint8_t *)malloc(text_length + tail);
  int32_t *tokens      = (int32_t *)malloc((text_length + tail) * sizeof(int32_t));
  uint32_t primary;
  if (!check(text && l && ranks && tokens && dbs_gen(DBS_GEN_TEXT, 3, text, text_length) == 0 &&
                 dbs_model_transform(text, text_length, 4, l, &primary) == DBS_OK,
             "reset setup")) {
    goto done;
  }
  for (uint32_t i = 0; i < tail; i++) {
    l[text_length + i] = (uint8_t)random_u32();
  }

  for (int sc = 0; sc < 2; sc++) {
    dbs_lane_stats_t stats;
    if (!check_lane(l, text_length + tail, sc, "text then random", &stats)) {
      continue;
    }

    // Token holding the first random symbol
    dbs_model_mtf(l, text_length + tail, sc, ranks);
    uint32_t count  = dbs_model_tokens(ranks, text_length + tail, tokens);
    uint32_t change = 0;
    uint32_t symbol = 0;
    for (uint32_t t = 0; t < count; t++) {
      symbol += tokens[t] < 0 ? (uint32_t)(-tokens[t]) : 1;
      if (symbol > text_length) {
        change = t;
        break;
      }
    }
    uint32_t fired = 0xFFFFFFFFu;
    for (uint32_t r = 0; r < stats.resets; r++) {
      if (stats.reset_tokens[r] >= change) {
        fired = stats.reset_tokens[r];
        break;
      }
    }
    printf("reset after change: sc=%d change at token %u, reset at token %u (%u tokens later)\n",
           sc, change, fired, fired - change);
    check(fired - change <= 32, "reset within 32 tokens of the change sc=%d", sc);
    free(stats.reset_tokens);
  }

  // Same content as one block of the job
  memcpy(l, text, text_length);
  for (uint32_t i = 0; i < tail; i++) {
    l[text_length + i] = (uint8_t)random_u32();
  }
  roundtrip(l, text_length + tail, 4, 7, 0, "text then random");

done:
  free(text);
  free(l);
  free(ranks);
  free(tokens);
}

// Drives the decoder over a chosen byte pattern, so that the encoder meets a
// long run of pending 0xFF bytes that a carry then turns into zeros
static void test_carry_chain(void) {
  const size_t decisions = 6000;
  uint8_t      target[4096];
  uint16_t    *probs = (uint16_t *)malloc(decisions * sizeof(uint16_t));
  uint8_t     *bits  = (uint8_t *)malloc(decisions);
  uint8_t     *again = (uint8_t *)malloc(decisions);
  if (!check(probs && bits && again, "allocation")) {
    free(probs);
    free(bits);
    free(again);
    return;
  }
  for (size_t i = 0; i < decisions; i++) {
    probs[i] = (uint16_t)(31 + random_u32() % (4065 - 31 + 1));
  }

  for (int carry = 0; carry < 2; carry++) {
    for (size_t i = 0; i < sizeof(target); i++) {
      target[i] = (uint8_t)random_u32();
    }
    target[0] = 0x00;
    target[1] = carry ? 0x5B : 0x5A;
    for (int i = 2; i < 66; i++) {
      target[i] = carry ? 0x00 : 0xFF;
    }
    long used = dbs_model_rc_decode(target, sizeof(target), probs, decisions, bits);

    uint8_t *out     = NULL;
    uint32_t length  = 0;
    uint32_t carries = 0;
    uint32_t longest = 0;
    int      ok      = used > 0 && dbs_model_rc_encode(bits, probs, decisions, &out, &length,
                                                        &carries, &longest) == DBS_OK;
    ok = ok && dbs_model_rc_decode(out, length, probs, decisions, again) == (long)length &&
         memcmp(bits, again, decisions) == 0 && out[0] == 0;
    if (carry) {
      ok = ok && longest >= 48;
    } else {
      uint32_t run = 0;
      uint32_t best = 0;
      for (uint32_t i = 0; i < length && ok; i++) {
        run  = out[i] == 0xFF ? run + 1 : 0;
        best = run > best ? run : best;
      }
      ok = ok && best >= 48;
    }
    printf("carry chain: carry=%d substream %u bytes, carries %u, longest carried run %u\n",
           carry, length, carries, longest);
    check(ok, "long pending run %s", carry ? "with carry" : "without carry");
    free(out);
  }
  free(probs);
  free(bits);
  free(again);
}

// -----------------------------------------------------------------------------
// Container checks
// -----------------------------------------------------------------------------
static uint32_t le32(const uint8_t *p) {
  return (uint32_t)p[0] | ((uint32_t)p[1] << 8) | ((uint32_t)p[2] << 16) | ((uint32_t)p[3] << 24);
}

static int decode_status(const uint8_t *data, uint64_t length) {
  uint8_t *out = NULL;
  uint64_t out_length;
  int      status = dbs_model_decode_stream(data, length, &out, &out_length, NULL);
  dbs_model_free(out);
  return status;
}

static void test_container(void) {
  dbs_stream_t stream;

  // Empty job
  static const uint8_t empty[24] = {'D', 'B', 'S', 'C', 1, 5, 3, 1, 0, 0, 0, 0,
                                    0,   0,   0,   0,   0, 0, 0, 0, 0, 0, 0, 0};
  int ok = dbs_model_compress_job(NULL, 0, 5, 3, 1, 0, &stream) == DBS_OK &&
           stream.length == 24 && memcmp(stream.data, empty, 24) == 0 &&
           decode_status(stream.data, stream.length) == DBS_OK;
  check(ok, "empty job");
  dbs_model_stream_free(&stream);

  // Short blocks leave lanes empty
  uint8_t small[3] = {7, 8, 9};
  for (uint32_t n = 1; n <= 3; n++) {
    ok = dbs_model_compress_job(small, n, 8, 0, 0, 0, &stream) == DBS_OK;
    for (unsigned q = 0; q < DBS_LANES && ok; q++) {
      uint32_t length = le32(stream.data + 16 + 16 + 4 * q);
      ok              = (q < n) ? length >= 5 : length == 0;
    }
    check(ok, "empty substreams for n=%u", n);
    dbs_model_stream_free(&stream);
  }

  // Five blocks of a 1 KiB job
  uint8_t job[5000];
  fill(job, sizeof(job), FILL_BINARY);
  ok = dbs_model_compress_job(job, sizeof(job), 3, 0, 1, 1, &stream) == DBS_OK &&
       stream.blocks == 5;
  uint64_t pos = 16;
  for (uint32_t b = 0; b < 5 && ok; b++) {
    const uint8_t *h = stream.data + pos;
    uint32_t       n = b < 4 ? 1024 : 904;
    ok = le32(h) == n && le32(h + 8) == dbs_model_crc32c(job + 1024 * b, n) && h[12] == 3 &&
         h[13] == 1 && h[14] == 4 && h[15] == 0 && le32(h + 4) == stream.block[b].primary &&
         stream.block[b].offset == pos;
    uint64_t sub = pos + 32;
    for (unsigned q = 0; q < DBS_LANES && ok; q++) {
      ok = stream.data[sub] == 0 && le32(h + 16 + 4 * q) == stream.block[b].lane[q].bytes;
      sub += le32(h + 16 + 4 * q);
    }
    pos = sub;
  }
  ok = ok && pos + 8 == stream.length && le32(stream.data + pos) == 0 &&
       le32(stream.data + pos + 4) == 5;
  check(ok, "container fields of a five-block job");

  // Decoder rejects damaged streams
  if (ok) {
    uint8_t *copy = (uint8_t *)malloc(stream.length + 1);
    struct {
      uint64_t    offset;
      uint8_t     flip;
      int         want;
      const char *what;
    } damage[] = {
      {0,                 0x01, DBS_ERR_MAGIC,        "magic"},
      {7,                 0x02, DBS_ERR_HEADER,       "options"},
      {12,                0x01, DBS_ERR_HEADER,       "reserved field"},
      {16 + 7,            0xFF, DBS_ERR_BLOCK_HEADER, "primary index"},
      {16 + 8,            0x5A, DBS_ERR_CRC,          "CRC"},
      {16 + 14,           0x07, DBS_ERR_BLOCK_HEADER, "substream count"},
      {stream.length - 4, 0x04, DBS_ERR_END_MARKER,   "block count"}};
    for (unsigned d = 0; d < sizeof(damage) / sizeof(damage[0]); d++) {
      memcpy(copy, stream.data, stream.length);
      copy[damage[d].offset] ^= damage[d].flip;
      int status = decode_status(copy, stream.length);
      check(status == damage[d].want, "damaged %s gives %s", damage[d].what,
            dbs_model_status_name(status));
    }
    memcpy(copy, stream.data, stream.length);
    check(decode_status(copy, stream.length - 1) == DBS_ERR_TRUNCATED, "truncated stream");
    copy[stream.length] = 0;
    check(decode_status(copy, stream.length + 1) == DBS_ERR_TRAILING, "trailing byte");

    // A flipped bit inside any substream is never accepted
    unsigned caught = 0;
    for (unsigned trial = 0; trial < 200; trial++) {
      memcpy(copy, stream.data, stream.length);
      uint64_t at = 16 + 32 + random_u32() % (stream.length - 16 - 32 - 8);
      copy[at] ^= (uint8_t)(1u << (random_u32() % 8));
      caught += decode_status(copy, stream.length) != DBS_OK;
    }
    check(caught == 200, "flipped bits caught %u of 200", caught);
    free(copy);
  }
  dbs_model_stream_free(&stream);
}

static int command_selftest(void) {
  test_spec_example();
  test_constants();
  test_mtf();
  test_binarize();
  test_probabilities();
  test_carry_chain();
  test_lanes();
  test_reset_on_change();
  test_container();
  test_small_blocks();
  test_medium_blocks();
  test_text_blocks();
  test_largest_block();
  printf("model: %u passed, %u failed\n", tests_passed, tests_failed);
  return tests_failed ? 1 : 0;
}

// -----------------------------------------------------------------------------
// Entry
// -----------------------------------------------------------------------------
int main(int argc, char **argv) {
  if (argc < 2) {
    return usage();
  }
  if (strcmp(argv[1], "compress") == 0) {
    return command_compress(argc, argv);
  }
  if (strcmp(argv[1], "decompress") == 0) {
    return command_decompress(argc, argv);
  }
  if (strcmp(argv[1], "stats") == 0) {
    return command_stats(argc, argv);
  }
  if (strcmp(argv[1], "gen") == 0) {
    return command_gen(argc, argv);
  }
  if (strcmp(argv[1], "selftest") == 0 && argc == 2) {
    return command_selftest();
  }
  return usage();
}

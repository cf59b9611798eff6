// =============================================================================
// dbs_model.h
// Reference model of the block-sorting compressor
// =============================================================================

#ifndef DBS_MODEL_H
#define DBS_MODEL_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// Limits and container layout
// -----------------------------------------------------------------------------
#define DBS_LANES            4
#define DBS_MIN_ORDER        1
#define DBS_MAX_ORDER        8
#define DBS_MAX_BLOCK_CODE   14
#define DBS_MAX_BLOCK        (1024u << DBS_MAX_BLOCK_CODE)
#define DBS_CONTEXTS         99
#define DBS_PROB_INIT        2048
#define DBS_MAX_DECISIONS    48
#define DBS_STREAM_MAGIC     0x43534244u
#define DBS_STREAM_VERSION   1
#define DBS_STREAM_HDR_BYTES 16
#define DBS_BLOCK_HDR_BYTES  32
#define DBS_END_MARK_BYTES   8
#define DBS_OPT_MTF_SC       0x01u

// Result codes
typedef enum {
  DBS_OK               = 0,
  DBS_ERR_ARGUMENT     = 1,
  DBS_ERR_MEMORY       = 2,
  DBS_ERR_TRUNCATED    = 3,
  DBS_ERR_MAGIC        = 4,
  DBS_ERR_HEADER       = 5,
  DBS_ERR_BLOCK_HEADER = 6,
  DBS_ERR_SUBSTREAM    = 7,
  DBS_ERR_TOKEN        = 8,
  DBS_ERR_PRIMARY      = 9,
  DBS_ERR_TRANSFORM    = 10,
  DBS_ERR_CRC          = 11,
  DBS_ERR_END_MARKER   = 12,
  DBS_ERR_TRAILING     = 13
} dbs_status_t;

// -----------------------------------------------------------------------------
// Statistics
// -----------------------------------------------------------------------------
typedef struct {
  uint32_t  symbols;
  uint32_t  tokens;
  uint32_t  runs;
  uint64_t  decisions;
  uint32_t  bytes;
  uint32_t  carries;
  uint32_t  longest_carry;
  uint32_t  resets;
  uint32_t *reset_tokens;
} dbs_lane_stats_t;

typedef struct {
  uint32_t         length;
  uint32_t         primary;
  uint32_t         crc;
  uint64_t         offset;
  dbs_lane_stats_t lane[DBS_LANES];
} dbs_block_stats_t;

typedef struct {
  uint8_t           *data;
  uint64_t           length;
  uint32_t           blocks;
  dbs_block_stats_t *block;
} dbs_stream_t;

// One binary decision of the binarization
typedef struct {
  uint8_t bit;
  uint8_t context;
} dbs_decision_t;

// -----------------------------------------------------------------------------
// Sort transform
// -----------------------------------------------------------------------------

// First slot of lane quarter q (0 to 4): min(q * ceil(n/4), n).
uint32_t dbs_model_quarter_start(uint32_t n, unsigned q);

// Record size s(m) in bytes written by pass m.
unsigned dbs_model_record_bytes(unsigned m);

// Sort transform of order k by the four-lane radix passes. Writes the n bytes
// of L and the primary index.
int dbs_model_transform(const uint8_t *block, uint32_t n, unsigned k, uint8_t *l,
                        uint32_t *primary);

// As dbs_model_transform, and also copies the n * s(m) bytes written by pass m
// into pass_out[m] for every m < k whose pointer is not NULL.
int dbs_model_transform_passes(const uint8_t *block, uint32_t n, unsigned k, uint8_t *l,
                               uint32_t *primary, uint8_t *const pass_out[DBS_MAX_ORDER]);

// Positions of the block in ascending order of (key bytes m to k-1, position),
// by a comparison sort. With m = 0 this is the transform order.
int dbs_model_sort_reference(const uint8_t *block, uint32_t n, unsigned k, unsigned m,
                             uint32_t *order);

// Inverse transform from L and the primary index by the method of
// "A Fast Block Sorting Algorithm for Lossless Data Compression", section 3.
int dbs_model_inverse_transform(const uint8_t *l, uint32_t n, unsigned k, uint32_t primary,
                                uint8_t *block);

// Padded transform time T(n, k) in cycles, as reported in SORT_CYCLES.
uint64_t dbs_model_transform_cycles(uint32_t n, unsigned k);

// CRC-32C (Castagnoli) of a buffer.
uint32_t dbs_model_crc32c(const uint8_t *buf, size_t len);

// -----------------------------------------------------------------------------
// Move-to-front, tokens and binarization
// -----------------------------------------------------------------------------

// Ranks of count symbols of one quarter, plain or second-chance variant.
void dbs_model_mtf(const uint8_t *l, uint32_t count, int second_chance, uint8_t *ranks);

// Symbols back from ranks.
void dbs_model_mtf_inverse(const uint8_t *ranks, uint32_t count, int second_chance,
                           uint8_t *l);

// Tokens of a rank sequence, RANK(r) as r and RUN(m) as -m. Returns the count.
uint32_t dbs_model_tokens(const uint8_t *ranks, uint32_t count, int32_t *tokens);

// Decisions of one token given the previous token of the quarter (0 for none).
// Writes at most DBS_MAX_DECISIONS entries and returns their count.
unsigned dbs_model_binarize(int32_t token, int32_t previous, dbs_decision_t *out);

// Probability after one decision.
uint16_t dbs_model_prob_update(uint16_t p, int bit);

// Arithmetic shift right rounding toward minus infinity.
int64_t dbs_model_shift_floor(int64_t value, unsigned shift);

// -----------------------------------------------------------------------------
// Range coder
// -----------------------------------------------------------------------------

// Encodes count decisions with the given fixed probabilities, flush included.
// The substream is malloc'd. carries and longest_carry may be NULL.
int dbs_model_rc_encode(const uint8_t *bits, const uint16_t *probs, size_t count,
                        uint8_t **out, uint32_t *length, uint32_t *carries,
                        uint32_t *longest_carry);

// Decodes count decisions with fixed probabilities. Returns the number of
// bytes consumed, or -1 when the decoder would read past length.
long dbs_model_rc_decode(const uint8_t *in, uint32_t length, const uint16_t *probs,
                         size_t count, uint8_t *bits);

// Substream of one lane quarter of count symbols of L. Zero bytes when count
// is zero. stats may be NULL, else its reset list must be freed by the caller.
int dbs_model_encode_lane(const uint8_t *l, uint32_t count, int second_chance,
                          uint8_t **out, uint32_t *length, dbs_lane_stats_t *stats);

// Decodes a substream of exactly length bytes into count symbols of L.
int dbs_model_decode_lane(const uint8_t *in, uint32_t length, uint32_t count,
                          int second_chance, uint8_t *l);

// -----------------------------------------------------------------------------
// Blocks, jobs and streams
// -----------------------------------------------------------------------------

// Primary index, CRC and per-lane statistics of one block.
int dbs_model_block_stats(const uint8_t *block, uint32_t n, unsigned k, int second_chance,
                          dbs_block_stats_t *stats);

// Releases the reset lists held by a block's statistics.
void dbs_model_block_stats_free(dbs_block_stats_t *stats);

// Stream of a whole job. With want_stats set, stream->block holds one entry
// per block. Release with dbs_model_stream_free.
int dbs_model_compress_job(const uint8_t *src, uint64_t length, unsigned k,
                           unsigned block_code, int second_chance, int want_stats,
                           dbs_stream_t *stream);

void dbs_model_stream_free(dbs_stream_t *stream);

// Decodes and checks a stream. The output is malloc'd (free with
// dbs_model_free). On an error it holds the blocks decoded so far, including a
// block that failed its CRC, and bad_block (if not NULL) gets the block index.
int dbs_model_decode_stream(const uint8_t *in, uint64_t length, uint8_t **out,
                            uint64_t *out_length, uint32_t *bad_block);

const char *dbs_model_status_name(int status);

void dbs_model_free(void *p);

#ifdef __cplusplus
}
#endif

#endif

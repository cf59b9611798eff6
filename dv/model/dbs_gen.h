// =============================================================================
// dbs_gen.h
// Generator of the team's text and log set
// =============================================================================

#ifndef DBS_GEN_H
#define DBS_GEN_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define DBS_GEN_TEXT 0
#define DBS_GEN_LOG  1

// Fills size bytes with English-like prose (DBS_GEN_TEXT) or machine log
// lines (DBS_GEN_LOG). The output depends only on kind, seed and size, and a
// shorter size gives a prefix of a longer one. Returns 0, or -1 for a bad
// kind or a failed allocation.
int dbs_gen(unsigned kind, uint64_t seed, uint8_t *out, size_t size);

#ifdef __cplusplus
}
#endif

#endif

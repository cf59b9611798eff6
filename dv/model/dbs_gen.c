// =============================================================================
// dbs_gen.c
// Generator of the team's text and log set
// =============================================================================

#include "dbs_gen.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

// -----------------------------------------------------------------------------
// Random numbers
// -----------------------------------------------------------------------------
typedef struct {
  uint64_t state;
} rng_t;

static uint64_t rng_next(rng_t *r) {
  uint64_t z = (r->state += 0x9E3779B97F4A7C15ull);
  z          = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z          = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static uint32_t rng_below(rng_t *r, uint32_t limit) {
  return (uint32_t)((rng_next(r) >> 32) % limit);
}

static int rng_percent(rng_t *r, unsigned percent) {
  return rng_below(r, 100) < percent;
}

static uint32_t rng_between(rng_t *r, uint32_t low, uint32_t high) {
  return low + rng_below(r, high - low + 1);
}

// Integer Zipf weights 2^32 / (rank + 2), so the draw is exact on every host
typedef struct {
  uint64_t *sum;
  uint32_t  count;
} zipf_t;

static int zipf_init(zipf_t *z, uint32_t count) {
  z->sum   = (uint64_t *)malloc(count * sizeof(uint64_t));
  z->count = count;
  if (!z->sum) {
    return -1;
  }
  uint64_t total = 0;
  for (uint32_t i = 0; i < count; i++) {
    total += (1ull << 32) / (i + 2);
    z->sum[i] = total;
  }
  return 0;
}

static uint32_t zipf_draw(const zipf_t *z, rng_t *r) {
  uint64_t target = rng_next(r) % z->sum[z->count - 1];
  uint32_t low    = 0;
  uint32_t high   = z->count - 1;
  while (low < high) {
    uint32_t mid = (low + high) / 2;
    if (z->sum[mid] > target) {
      high = mid;
    } else {
      low = mid + 1;
    }
  }
  return low;
}

// -----------------------------------------------------------------------------
// Output sink
// -----------------------------------------------------------------------------
typedef struct {
  uint8_t *out;
  size_t   size;
  size_t   length;
} sink_t;

static void emit(sink_t *s, const char *text) {
  size_t len = strlen(text);
  if (len > s->size - s->length) {
    len = s->size - s->length;
  }
  memcpy(s->out + s->length, text, len);
  s->length += len;
}

static int sink_full(const sink_t *s) {
  return s->length >= s->size;
}

// -----------------------------------------------------------------------------
// Vocabulary
// -----------------------------------------------------------------------------
#define WORD_MAX   32
#define NOUNS      1600
#define VERBS      700
#define ADJECTIVES 600
#define ADVERBS    200
#define NAMES      120
#define SEEN_SLOTS 16384

static const char *const determiners[] = {
  "the", "a", "this", "its", "their", "an", "that", "each", "some", "every", "these", "our",
  "many", "his", "her", "no", "any", "those", "several", "another", "such", "most"};
static const char *const prepositions[] = {
  "of", "in", "to", "for", "with", "on", "by", "from", "at", "into", "over", "through",
  "after", "between", "under", "without", "before", "during", "about", "against", "among",
  "across", "toward", "within", "along", "beyond", "upon"};
static const char *const pronouns[] = {
  "it", "they", "he", "we", "she", "one", "nobody", "everyone", "someone"};
static const char *const conjunctions[] = {
  "and", "but", "or", "so", "while", "because", "although", "when", "where", "since",
  "unless", "if", "as", "though", "until", "whereas"};
static const char *const modals[] = {
  "would", "will", "could", "can", "may", "might", "should", "must", "did", "does",
  "seemed to", "began to", "used to", "had to", "cannot"};
static const char *const perfects[] = {"had", "has", "have", "had not", "had already"};
static const char *const progressives[] = {"was", "were", "is", "are", "had been"};
static const char *const common_adverbs[] = {
  "not", "also", "only", "then", "now", "still", "even", "often", "never", "always",
  "already", "just", "perhaps", "quite", "rather", "very", "again", "soon", "once", "almost"};

static const char *const roots[] = {
  "act",    "bind",   "bound",  "build",  "call",   "care",   "cast",   "claim",  "clear",
  "close",  "count",  "cover",  "craft",  "cross",  "cut",    "deal",   "draw",   "drive",
  "dwell",  "fall",   "feel",   "fill",   "find",   "fix",    "flow",   "fold",   "form",
  "frame",  "gain",   "gate",   "give",   "grant",  "grasp",  "ground", "grow",   "guard",
  "hand",   "hold",   "hunt",   "join",   "keep",   "kind",   "land",   "last",   "lead",
  "learn",  "lend",   "light",  "line",   "link",   "load",   "lock",   "mark",   "mend",
  "mind",   "mount",  "move",   "name",   "note",   "open",   "part",   "pass",   "path",
  "place",  "plan",   "plant",  "play",   "point",  "port",   "pose",   "press",  "print",
  "quest",  "reach",  "read",   "rest",   "rise",   "road",   "root",   "round",  "rule",
  "run",    "sail",   "seal",   "search", "sense",  "serve",  "set",    "shape",  "share",
  "shift",  "sign",   "sound",  "spend",  "spring", "stand",  "start",  "state",  "stone",
  "store",  "strain", "stream", "strike", "struct", "sure",   "sway",   "take",   "tend",
  "test",   "tract",  "trade",  "trust",  "turn",   "vent",   "view",   "voice",  "walk",
  "ward",   "watch",  "water",  "weigh",  "wind",   "work",   "world",  "write",  "yield",
  "spect",  "duct",   "mit",    "scribe", "vert",   "cept",   "dict",   "fer",    "ject",
  "pend",   "plic",   "tain",   "ven",    "vid",    "voc",    "grad",   "cede",   "cline",
  "fect",   "flect",  "gress",  "lect",   "log",    "mod",    "pel",    "sist",   "solv",
  "tort",   "tribe",  "vis",    "volv",   "harb",   "moor",   "field",  "mill",   "bridge",
  "tower",  "river",  "market", "letter", "number", "order",  "paper",  "record", "signal",
  "system", "measure", "matter", "value", "season", "harvest", "winter", "summer", "garden"};
static const char *const prefixes[] = {
  "re", "un", "in", "con", "de", "dis", "pre", "pro", "ex", "com",
  "sub", "inter", "trans", "over", "under", "out", "mis", "en", "per", "ad"};
static const char *const noun_suffixes[] = {
  "", "", "", "tion", "ment", "ness", "er", "ity", "ance", "ure", "age", "ism", "ship",
  "hood", "ist", "ery", "or", "ing"};
static const char *const verb_suffixes[] = {"", "", "", "", "ate", "ize", "en", "ify"};
static const char *const adjective_suffixes[] = {
  "al", "ive", "ous", "able", "ic", "ful", "less", "ent", "ary", "y", "ish", "ed", "ing"};
static const char *const name_starts[] = {
  "Al", "Bar", "Cal", "Dor", "El", "Fen", "Gar", "Hal", "Is", "Jor", "Kel", "Lor",
  "Mar", "Nor", "Os", "Per", "Quin", "Ros", "Sel", "Tor", "Ul", "Val", "Wen", "Yor"};
static const char *const name_ends[] = {
  "an", "ena", "ick", "ford", "ton", "ia", "wick", "ley", "mund", "eth", "ric", "wyn"};

#define COUNT(a) (sizeof(a) / sizeof((a)[0]))

typedef struct {
  char   (*word)[WORD_MAX];
  uint32_t count;
  zipf_t   zipf;
} lexicon_t;

typedef struct {
  lexicon_t noun;
  lexicon_t verb;
  lexicon_t adjective;
  lexicon_t adverb;
  lexicon_t name;
  zipf_t    small;
  uint32_t  seen[SEEN_SLOTS];
} vocabulary_t;

static int is_vowel(char c) {
  return c == 'a' || c == 'e' || c == 'i' || c == 'o' || c == 'u';
}

static uint32_t word_hash(const char *w) {
  uint32_t h = 2166136261u;
  while (*w) {
    h = (h ^ (uint8_t)*w++) * 16777619u;
  }
  return h ? h : 1;
}

// Returns 1 when the word was new
static int remember(vocabulary_t *v, const char *w) {
  uint32_t h = word_hash(w);
  for (uint32_t i = h % SEEN_SLOTS;; i = (i + 1) % SEEN_SLOTS) {
    if (v->seen[i] == h) {
      return 0;
    }
    if (v->seen[i] == 0) {
      v->seen[i] = h;
      return 1;
    }
  }
}

static void join(char *dst, const char *stem, const char *suffix) {
  size_t len = strlen(stem);
  strcpy(dst, stem);
  if (!*suffix) {
    return;
  }
  if (strcmp(suffix, "tion") == 0) {
    if (dst[len - 1] == 't') {
      suffix = "ion";
    } else if (dst[len - 1] == 'e') {
      dst[--len] = 0;
      suffix     = "ation";
    } else {
      suffix = "ation";
    }
  } else if (dst[len - 1] == 'e' && is_vowel(suffix[0])) {
    dst[--len] = 0;
  } else if (dst[len - 1] == 'y' && suffix[0] != 'i' && len > 1 && !is_vowel(dst[len - 2])) {
    dst[len - 1] = 'i';
  }
  strcat(dst, suffix);
}

// Frequent words get fewer prefixes and suffixes, as in real prose
static void make_word(rng_t *r, uint32_t rank, const char *const *suffix, size_t suffixes,
                      char *out) {
  char     stem[WORD_MAX];
  unsigned affix = 10 + rank / 25;
  if (affix > 60) {
    affix = 60;
  }
  stem[0] = 0;
  if (rng_percent(r, affix)) {
    strcpy(stem, prefixes[rng_below(r, COUNT(prefixes))]);
  }
  strcat(stem, roots[rng_below(r, COUNT(roots))]);
  const char *tail = suffix[rng_below(r, (uint32_t)suffixes)];
  if (rank < 60 && rng_percent(r, 50)) {
    tail = suffix[0];
  }
  join(out, stem, tail);
}

static int lexicon_build(vocabulary_t *v, lexicon_t *lex, uint32_t count, rng_t *r,
                         const char *const *suffix, size_t suffixes, int adverb) {
  lex->word  = (char (*)[WORD_MAX])malloc(count * WORD_MAX);
  lex->count = count;
  if (!lex->word || zipf_init(&lex->zipf, count) != 0) {
    return -1;
  }
  for (uint32_t i = 0; i < count; i++) {
    char word[WORD_MAX];
    do {
      if (adverb) {
        char base[WORD_MAX];
        make_word(r, i + 100, adjective_suffixes, COUNT(adjective_suffixes), base);
        join(word, base, "ly");
      } else if (suffix == NULL) {
        strcpy(word, name_starts[rng_below(r, COUNT(name_starts))]);
        strcat(word, name_ends[rng_below(r, COUNT(name_ends))]);
      } else {
        make_word(r, i, suffix, suffixes, word);
      }
    } while (!remember(v, word));
    strcpy(lex->word[i], word);
  }
  return 0;
}

static void lexicon_free(lexicon_t *lex) {
  free(lex->word);
  free(lex->zipf.sum);
}

static void vocabulary_free(vocabulary_t *v) {
  lexicon_free(&v->noun);
  lexicon_free(&v->verb);
  lexicon_free(&v->adjective);
  lexicon_free(&v->adverb);
  lexicon_free(&v->name);
  free(v->small.sum);
}

// The vocabulary has a fixed seed of its own, so every text seed shares it
static int vocabulary_build(vocabulary_t *v) {
  rng_t r = {0x5EED0F7E47ull};
  memset(v, 0, sizeof(*v));
  if (lexicon_build(v, &v->noun, NOUNS, &r, noun_suffixes, COUNT(noun_suffixes), 0) ||
      lexicon_build(v, &v->verb, VERBS, &r, verb_suffixes, COUNT(verb_suffixes), 0) ||
      lexicon_build(v, &v->adjective, ADJECTIVES, &r, adjective_suffixes,
                    COUNT(adjective_suffixes), 0) ||
      lexicon_build(v, &v->adverb, ADVERBS, &r, adjective_suffixes, 0, 1) ||
      lexicon_build(v, &v->name, NAMES, &r, NULL, 0, 0) || zipf_init(&v->small, 32)) {
    vocabulary_free(v);
    return -1;
  }
  return 0;
}

// -----------------------------------------------------------------------------
// Prose
// -----------------------------------------------------------------------------
#define LINE_WIDTH 72

typedef struct {
  sink_t        sink;
  rng_t         rng;
  vocabulary_t *vocabulary;
  char          sentence[2048];
  size_t        column;
  int           article;
} prose_t;

static const char *pick_small(prose_t *p, const char *const *list, size_t count) {
  uint32_t i;
  do {
    i = zipf_draw(&p->vocabulary->small, &p->rng);
  } while (i >= count);
  return list[i];
}

static void add_word(prose_t *p, const char *w) {
  if (p->sentence[0] && strlen(p->sentence) + strlen(w) + 2 < sizeof(p->sentence)) {
    strcat(p->sentence, " ");
  }
  if (strlen(p->sentence) + strlen(w) + 1 < sizeof(p->sentence)) {
    strcat(p->sentence, w);
  }
}

// The indefinite article waits for the word it stands before
static void add(prose_t *p, const char *w) {
  if (strcmp(w, "a") == 0 || strcmp(w, "an") == 0) {
    p->article = 1;
    return;
  }
  if (p->article) {
    p->article = 0;
    add_word(p, is_vowel((char)(w[0] | 0x20)) ? "an" : "a");
  }
  add_word(p, w);
}

static void add_tight(prose_t *p, const char *w) {
  if (strlen(p->sentence) + strlen(w) + 1 < sizeof(p->sentence)) {
    strcat(p->sentence, w);
  }
}

static void inflect(char *out, const char *base, const char *ending) {
  size_t len = strlen(base);
  char   last = base[len - 1];
  strcpy(out, base);
  if (strcmp(ending, "s") == 0) {
    if (last == 's' || last == 'x' || last == 'h') {
      strcat(out, "es");
    } else if (last == 'y' && !is_vowel(base[len - 2])) {
      out[len - 1] = 0;
      strcat(out, "ies");
    } else {
      strcat(out, "s");
    }
    return;
  }
  if (last == 'e') {
    out[len - 1] = 0;
  } else if (last == 'y' && ending[0] == 'e' && !is_vowel(base[len - 2])) {
    out[len - 1] = 'i';
  }
  strcat(out, ending);
}

static void noun_phrase(prose_t *p, int subject, int depth) {
  vocabulary_t *v = p->vocabulary;
  unsigned      choice = rng_below(&p->rng, 100);
  char          word[WORD_MAX + 4];

  if (subject && choice < 16) {
    add(p, pick_small(p, pronouns, COUNT(pronouns)));
    return;
  }
  if (choice < 24) {
    add(p, v->name.word[zipf_draw(&v->name.zipf, &p->rng)]);
    return;
  }
  if (rng_percent(&p->rng, 85)) {
    add(p, pick_small(p, determiners, COUNT(determiners)));
  }
  if (rng_percent(&p->rng, 4)) {
    snprintf(word, sizeof(word), "%u", rng_between(&p->rng, 2, 90));
    add(p, word);
  }
  if (rng_percent(&p->rng, 35)) {
    add(p, v->adjective.word[zipf_draw(&v->adjective.zipf, &p->rng)]);
    if (rng_percent(&p->rng, 10)) {
      add(p, v->adjective.word[zipf_draw(&v->adjective.zipf, &p->rng)]);
    }
  }
  const char *noun = v->noun.word[zipf_draw(&v->noun.zipf, &p->rng)];
  if (rng_percent(&p->rng, 25)) {
    inflect(word, noun, "s");
    add(p, word);
  } else {
    add(p, noun);
  }
  if (depth == 0 && rng_percent(&p->rng, 18)) {
    add(p, "of");
    noun_phrase(p, 0, 1);
  }
}

static void verb_phrase(prose_t *p) {
  vocabulary_t *v = p->vocabulary;
  const char   *verb = v->verb.word[zipf_draw(&v->verb.zipf, &p->rng)];
  char          word[WORD_MAX + 4];
  unsigned      form = rng_below(&p->rng, 100);

  if (rng_percent(&p->rng, 15)) {
    add(p, pick_small(p, common_adverbs, COUNT(common_adverbs)));
  }
  if (form < 18) {
    add(p, pick_small(p, modals, COUNT(modals)));
    add(p, verb);
  } else if (form < 28) {
    add(p, pick_small(p, perfects, COUNT(perfects)));
    inflect(word, verb, "ed");
    add(p, word);
  } else if (form < 66) {
    inflect(word, verb, "ed");
    add(p, word);
  } else if (form < 84) {
    inflect(word, verb, "s");
    add(p, word);
  } else {
    add(p, pick_small(p, progressives, COUNT(progressives)));
    inflect(word, verb, "ing");
    add(p, word);
  }
  if (rng_percent(&p->rng, 12)) {
    add(p, v->adverb.word[zipf_draw(&v->adverb.zipf, &p->rng)]);
  }
  if (rng_percent(&p->rng, 70)) {
    noun_phrase(p, 0, 0);
  }
  if (rng_percent(&p->rng, 50)) {
    add(p, pick_small(p, prepositions, COUNT(prepositions)));
    noun_phrase(p, 0, 1);
  }
  if (rng_percent(&p->rng, 8)) {
    char number[32];
    if (rng_percent(&p->rng, 50)) {
      snprintf(number, sizeof(number), "in %u", rng_between(&p->rng, 1600, 1999));
    } else {
      snprintf(number, sizeof(number), "by %u percent", rng_between(&p->rng, 2, 95));
    }
    add(p, number);
  }
}

static void clause(prose_t *p) {
  noun_phrase(p, 1, 0);
  verb_phrase(p);
}

static void build_sentence(prose_t *p) {
  p->sentence[0] = 0;

  // Opening phrase
  unsigned open = rng_below(&p->rng, 100);
  if (open < 10) {
    add(p, pick_small(p, prepositions, COUNT(prepositions)));
    noun_phrase(p, 0, 1);
    add_tight(p, ",");
  } else if (open < 15) {
    add(p, p->vocabulary->adverb.word[zipf_draw(&p->vocabulary->adverb.zipf, &p->rng)]);
    add_tight(p, ",");
  }

  // Clauses
  clause(p);
  while (rng_percent(&p->rng, 35) && strlen(p->sentence) < 400) {
    unsigned join_kind = rng_below(&p->rng, 100);
    if (join_kind < 45) {
      add_tight(p, ",");
      add(p, pick_small(p, conjunctions, COUNT(conjunctions)));
      clause(p);
    } else if (join_kind < 70) {
      add_tight(p, ", which");
      verb_phrase(p);
      add_tight(p, ",");
      verb_phrase(p);
    } else if (join_kind < 85) {
      add(p, "that");
      clause(p);
    } else {
      add_tight(p, ";");
      clause(p);
    }
  }

  // Parenthesis and end mark
  if (rng_percent(&p->rng, 3)) {
    add(p, "(");
    noun_phrase(p, 0, 1);
    add_tight(p, ")");
  }
  unsigned end = rng_below(&p->rng, 100);
  add_tight(p, end < 93 ? "." : (end < 98 ? "?" : "!"));
  for (char *c = p->sentence; *c; c++) {
    if (*c >= 'a' && *c <= 'z') {
      *c = (char)(*c - 'a' + 'A');
      break;
    }
    if (*c != '(') {
      break;
    }
  }
  // Parentheses glued to their words
  char *open_paren;
  while ((open_paren = strstr(p->sentence, "( ")) != NULL) {
    memmove(open_paren + 1, open_paren + 2, strlen(open_paren + 2) + 1);
  }
}

static void write_wrapped(prose_t *p, const char *text) {
  const char *c = text;
  while (*c && !sink_full(&p->sink)) {
    const char *end = strchr(c, ' ');
    size_t      len = end ? (size_t)(end - c) : strlen(c);
    char        word[512];
    if (len >= sizeof(word)) {
      len = sizeof(word) - 1;
    }
    memcpy(word, c, len);
    word[len] = 0;
    if (p->column && p->column + 1 + len > LINE_WIDTH) {
      emit(&p->sink, "\n");
      p->column = 0;
    } else if (p->column) {
      emit(&p->sink, " ");
      p->column++;
    }
    emit(&p->sink, word);
    p->column += len;
    c += len;
    while (*c == ' ') {
      c++;
    }
  }
}

static int generate_text(sink_t sink, uint64_t seed) {
  vocabulary_t *v = (vocabulary_t *)malloc(sizeof(vocabulary_t));
  if (!v || vocabulary_build(v) != 0) {
    free(v);
    return -1;
  }
  prose_t p;
  p.sink       = sink;
  p.rng.state  = seed * 0x2545F4914F6CDD1Dull + 1;
  p.vocabulary = v;
  p.column     = 0;
  p.article    = 0;

  unsigned chapter   = 1;
  unsigned paragraph = 0;
  while (!sink_full(&p.sink)) {
    // Chapter heading
    if (paragraph == 0) {
      char heading[64];
      snprintf(heading, sizeof(heading), "Chapter %u\n\n", chapter++);
      emit(&p.sink, heading);
      paragraph = rng_between(&p.rng, 20, 60);
    }

    // Paragraph
    unsigned sentences = rng_between(&p.rng, 2, 8);
    for (unsigned s = 0; s < sentences && !sink_full(&p.sink); s++) {
      build_sentence(&p);
      write_wrapped(&p, p.sentence);
    }
    emit(&p.sink, "\n\n");
    p.column = 0;
    paragraph--;
  }
  vocabulary_free(v);
  free(v);
  return 0;
}

// -----------------------------------------------------------------------------
// Machine logs
// -----------------------------------------------------------------------------
#define HOSTS     30
#define VOLUMES   400
#define CLIENTS   200
#define LOG_START 1678752000ull

static const char *const users[] = {
  "backup", "root", "deploy", "monitor", "alice", "bob", "carol", "dave",
  "erin", "frank", "grace", "heidi", "ivan", "judy", "mallory", "oscar"};
static const char *const services[] = {
  "storaged", "apigw", "telemetryd", "sshd", "kernel", "sched", "raftd", "CRON"};
static const char *const api_paths[] = {
  "/api/v1/volumes", "/api/v1/volumes/%s/stats", "/api/v1/objects/%s", "/api/v1/health",
  "/api/v1/jobs", "/api/v1/jobs/%s", "/metrics", "/api/v1/snapshots/%s"};
static const char *const methods[] = {"GET", "GET", "GET", "PUT", "POST", "DELETE", "HEAD"};
static const char *const metrics[] = {
  "cpu.util", "mem.used", "disk.temp", "fan.rpm", "net.rx_bytes", "net.tx_bytes",
  "disk.queue", "psu.watts"};
static const char *const units[] = {"percent", "MiB", "C", "rpm", "B", "B", "ops", "W"};
static const char *const functions[] = {
  "vol_write_commit", "journal_append", "nvme_submit_io", "blk_mq_dispatch",
  "raft_apply_entry", "sched_run_queue", "http_handle_request", "crc32c_update"};

typedef struct {
  sink_t   sink;
  rng_t    rng;
  uint64_t millis;
  zipf_t   host_zipf;
  zipf_t   volume_zipf;
  zipf_t   client_zipf;
  zipf_t   template_zipf;
  uint32_t pid[HOSTS][COUNT(services)];
  char     line[1024];
} logger_t;

static void host_name(unsigned h, char *out, size_t size) {
  if (h < 24) {
    snprintf(out, size, "node-%02u", h + 1);
  } else if (h < 27) {
    snprintf(out, size, "gw-%02u", h - 23);
  } else {
    snprintf(out, size, "db-%02u", h - 26);
  }
}

static void client_ip(unsigned c, char *out, size_t size) {
  snprintf(out, size, "10.%u.%u.%u", 16 + c % 4, (c * 37) % 250 + 1, (c * 101) % 254 + 1);
}

// Days since 1970-01-01 to a civil date
static void civil_date(uint64_t days, unsigned *year, unsigned *month, unsigned *day) {
  int64_t  z   = (int64_t)days + 719468;
  int64_t  era = z / 146097;
  unsigned doe = (unsigned)(z - era * 146097);
  unsigned yoe = (doe - doe / 1460 + doe / 36524 - doe / 146096) / 365;
  unsigned doy = doe - (365 * yoe + yoe / 4 - yoe / 100);
  unsigned mp  = (5 * doy + 2) / 153;
  *day         = doy - (153 * mp + 2) / 5 + 1;
  *month       = mp < 10 ? mp + 3 : mp - 9;
  *year        = (unsigned)(yoe + era * 400) + (*month <= 2);
}

static void timestamp(logger_t *g, char *out, size_t size) {
  uint64_t seconds = LOG_START + g->millis / 1000;
  unsigned year;
  unsigned month;
  unsigned day;
  civil_date(seconds / 86400, &year, &month, &day);
  unsigned s = (unsigned)(seconds % 86400);
  snprintf(out, size, "%04u-%02u-%02uT%02u:%02u:%02u.%03uZ", year, month, day, s / 3600,
           s / 60 % 60, s % 60, (unsigned)(g->millis % 1000));
}

static uint32_t latency(logger_t *g, uint32_t base) {
  uint32_t v = base + rng_below(&g->rng, base);
  while (rng_percent(&g->rng, 12)) {
    v *= 2 + rng_below(&g->rng, 3);
  }
  return v;
}

static void log_line(logger_t *g) {
  char     stamp[40];
  char     host[16];
  char     ip[24];
  char     volume[16];
  char     body[768];
  char     path[96];
  unsigned h        = zipf_draw(&g->host_zipf, &g->rng);
  unsigned vol      = zipf_draw(&g->volume_zipf, &g->rng);
  unsigned client   = zipf_draw(&g->client_zipf, &g->rng);
  unsigned kind     = zipf_draw(&g->template_zipf, &g->rng);
  unsigned service  = 0;
  const char *level = "INFO";
  int      trace    = 0;

  g->millis += rng_percent(&g->rng, 20) ? 0 : latency(g, 40);
  timestamp(g, stamp, sizeof(stamp));
  host_name(h, host, sizeof(host));
  client_ip(client, ip, sizeof(ip));
  snprintf(volume, sizeof(volume), "vol-%04u", vol + 1);

  switch (kind) {
    case 0:
    case 1:
      service = 0;
      snprintf(body, sizeof(body),
               "%s completed volume=%s offset=%llu bytes=%u latency_us=%u queue=%u",
               kind ? "read" : "write", volume,
               (unsigned long long)rng_below(&g->rng, 1u << 28) * 4096ull,
               4096u << rng_below(&g->rng, 6), latency(g, 180), rng_below(&g->rng, 32));
      break;
    case 2: {
      service = 1;
      const char *method = methods[rng_below(&g->rng, COUNT(methods))];
      char        id[24];
      snprintf(id, sizeof(id), "%08x", (unsigned)rng_next(&g->rng));
      snprintf(path, sizeof(path), api_paths[rng_below(&g->rng, COUNT(api_paths))],
               rng_percent(&g->rng, 50) ? volume : id);
      unsigned status = rng_percent(&g->rng, 93) ? 200 : (rng_percent(&g->rng, 60) ? 404 : 503);
      if (status == 503) {
        level = "WARN";
      }
      snprintf(body, sizeof(body),
               "%s \"%s %s HTTP/1.1\" %u %u rt=%u.%03u request_id=%016llx ua=\"dbsctl/2.%u\"",
               ip, method, path, status, rng_between(&g->rng, 40, 9000),
               latency(g, 8) / 1000, latency(g, 8) % 1000,
               (unsigned long long)rng_next(&g->rng), rng_below(&g->rng, 4));
      break;
    }
    case 3: {
      service     = 2;
      unsigned m  = rng_below(&g->rng, COUNT(metrics));
      unsigned whole    = rng_below(&g->rng, m == 3 ? 9000 : 100);
      snprintf(body, sizeof(body), "metric=%s host=%s value=%u.%u unit=%s interval=10s",
               metrics[m], host, whole, rng_below(&g->rng, 10), units[m]);
      break;
    }
    case 4:
      service = 0;
      snprintf(body, sizeof(body), "flush volume=%s dirty_pages=%u duration_ms=%u journal_seq=%llu",
               volume, rng_below(&g->rng, 65536), latency(g, 3),
               (unsigned long long)(g->millis / 7 + vol * 1000003ull));
      break;
    case 5: {
      service        = 5;
      const char *st = rng_percent(&g->rng, 45) ? "running" : (rng_percent(&g->rng, 90) ? "done" : "failed");
      if (st[0] == 'f') {
        level = "ERROR";
      }
      snprintf(body, sizeof(body), "job=%u state=%s queue=%s wait_ms=%u run_ms=%u",
               100000 + rng_below(&g->rng, 5000), st,
               rng_percent(&g->rng, 70) ? "compact" : "scrub", latency(g, 20), latency(g, 900));
      trace = st[0] == 'f';
      break;
    }
    case 6:
      service = 3;
      if (rng_percent(&g->rng, 80)) {
        snprintf(body, sizeof(body), "Accepted publickey for %s from %s port %u ssh2",
                 users[zipf_draw(&g->template_zipf, &g->rng) % COUNT(users)], ip,
                 rng_between(&g->rng, 32768, 60999));
      } else {
        level = "WARN";
        snprintf(body, sizeof(body), "Failed password for invalid user %s from %s port %u ssh2",
                 users[rng_below(&g->rng, COUNT(users))], ip, rng_between(&g->rng, 32768, 60999));
      }
      break;
    case 7:
      service = 6;
      snprintf(body, sizeof(body), "term=%u index=%llu commit=%llu leader=node-%02u peers=5",
               17 + (unsigned)(g->millis / 3600000), (unsigned long long)(g->millis / 3),
               (unsigned long long)(g->millis / 3 - rng_below(&g->rng, 4)),
               1 + (unsigned)(g->millis / 3600000) % 5);
      break;
    case 8:
      service = 0;
      level   = "WARN";
      snprintf(body, sizeof(body), "slow write volume=%s latency_us=%u threshold_us=5000 device=nvme%un1",
               volume, 5000 + latency(g, 2000), rng_below(&g->rng, 4));
      break;
    case 9:
      service = 4;
      snprintf(body, sizeof(body), "[%u.%06u] nvme%un1: I/O %u QID %u timeout, aborting",
               (unsigned)(g->millis / 1000), rng_below(&g->rng, 1000000), rng_below(&g->rng, 4),
               rng_below(&g->rng, 1024), rng_below(&g->rng, 32));
      level = "ERROR";
      trace = 1;
      break;
    case 10:
      service = 7;
      snprintf(body, sizeof(body), "(root) CMD (/usr/local/bin/compact --volume %s --max-age %uh)",
               volume, 24u << rng_below(&g->rng, 3));
      break;
    default:
      service = 0;
      level   = "DEBUG";
      snprintf(body, sizeof(body), "cache %s volume=%s key=%016llx lru_depth=%u",
               rng_percent(&g->rng, 70) ? "hit" : "miss", volume,
               (unsigned long long)rng_next(&g->rng) & 0xFFFFFFFFFFull, rng_below(&g->rng, 8192));
      break;
  }

  // Process ids change when a service restarts
  if (rng_percent(&g->rng, 1) && rng_percent(&g->rng, 5)) {
    g->pid[h][service] = 1000 + rng_below(&g->rng, 60000);
  }
  snprintf(g->line, sizeof(g->line), "%s %s %s[%u]: %-5s %s\n", stamp, host, services[service],
           g->pid[h][service], level, body);
  emit(&g->sink, g->line);

  // Backtrace after some errors
  if (trace) {
    unsigned frames = rng_between(&g->rng, 2, 5);
    for (unsigned f = 0; f < frames; f++) {
      snprintf(g->line, sizeof(g->line), "    #%u 0x%012llx in %s+0x%x\n", f,
               0x7f0000000000ull + ((unsigned long long)rng_below(&g->rng, 1u << 20) << 4),
               functions[rng_below(&g->rng, COUNT(functions))], rng_below(&g->rng, 4096));
      emit(&g->sink, g->line);
    }
  }
}

static int generate_log(sink_t sink, uint64_t seed) {
  logger_t *g      = (logger_t *)calloc(1, sizeof(logger_t));
  int       status = -1;
  if (g && zipf_init(&g->host_zipf, HOSTS) == 0 && zipf_init(&g->volume_zipf, VOLUMES) == 0 &&
      zipf_init(&g->client_zipf, CLIENTS) == 0 && zipf_init(&g->template_zipf, 12) == 0) {
    g->sink      = sink;
    g->rng.state = seed * 0x2545F4914F6CDD1Dull + 7;
    g->millis    = (seed % 365) * 86400000ull;
    for (unsigned h = 0; h < HOSTS; h++) {
      for (unsigned s = 0; s < COUNT(services); s++) {
        g->pid[h][s] = s == 4 ? 0 : 1000 + rng_below(&g->rng, 60000);
      }
    }
    while (!sink_full(&g->sink)) {
      log_line(g);
    }
    status = 0;
  }
  if (g) {
    free(g->host_zipf.sum);
    free(g->volume_zipf.sum);
    free(g->client_zipf.sum);
    free(g->template_zipf.sum);
  }
  free(g);
  return status;
}

// -----------------------------------------------------------------------------
// Entry
// -----------------------------------------------------------------------------
int dbs_gen(unsigned kind, uint64_t seed, uint8_t *out, size_t size) {
  sink_t sink;
  sink.out    = out;
  sink.size   = size;
  sink.length = 0;
  if (size == 0) {
    return kind <= DBS_GEN_LOG ? 0 : -1;
  }
  switch (kind) {
    case DBS_GEN_TEXT: return generate_text(sink, seed);
    case DBS_GEN_LOG:  return generate_log(sink, seed);
    default:           return -1;
  }
}

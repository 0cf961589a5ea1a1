/* Engine testbench cases */

#include <stdint.h>
#include <string.h>

#include "../model/dnd_codec.h"

#ifdef __cplusplus
#define DPI_EXPORT extern "C"
#else
#define DPI_EXPORT
#endif

/* Case shapes, numbered as in the testbench */
enum { SHAPE_ANYWHERE = 0, SHAPE_PARITY = 1, SHAPE_SHORTENED = 2, SHAPE_CLEAN = 3 };

/* Expected fields, numbered as in the testbench */
enum {
  FIELD_ACCEPT = 0,
  FIELD_ERRORS = 1,
  FIELD_ERASURES = 2,
  FIELD_FIXES = 3,
  FIELD_REG_LENGTH = 4,
  FIELD_MODEL_OK = 5,
  FIELD_DEPTH = 6
};

static uint64_t random_state = 1;
static int next_depth;

static struct {
  int n;
  int parity;
  int erasure_count;
  int depth;
  int model_ok;
  uint8_t erasure_pos[DND_CODEC_MAX_PARITY];
  uint8_t syndromes[DND_CODEC_MAX_PARITY];
  dnd_codec_result_t expected;
} current;

static uint32_t next_random(void) {
  random_state ^= random_state >> 12;
  random_state ^= random_state << 25;
  random_state ^= random_state >> 27;
  return (uint32_t)((random_state * 0x2545f4914f6cdd1dULL) >> 32);
}

static int pick(int bound) { return bound <= 1 ? 0 : (int)(next_random() % (uint32_t)bound); }

static void sort_bytes(uint8_t *values, int count) {
  int i;
  int j;

  for (i = 1; i < count; i++) {
    uint8_t value = values[i];
    for (j = i; j > 0 && values[j - 1] > value; j--) values[j] = values[j - 1];
    values[j] = value;
  }
}

DPI_EXPORT void dnd_engine_seed(int seed) {
  int i;

  random_state = 0x9e3779b97f4a7c15ULL ^ (uint64_t)(uint32_t)seed;
  for (i = 0; i < 8; i++) next_random();
}

DPI_EXPORT int dnd_engine_random(int bound) { return pick(bound); }

/* Depth of the next shortened root, 0 draws one */
DPI_EXPORT void dnd_engine_depth(int depth) { next_depth = depth; }

/* Build one word with the given damage and decode its syndromes with the codec */
DPI_EXPORT int dnd_engine_case(int n, int parity, int errors, int erasures, int shape) {
  uint8_t codeword[DND_CODEC_MAX_N];
  uint8_t word[DND_CODEC_MAX_N];
  uint8_t data[DND_CODEC_MAX_N];
  uint8_t order[DND_CODEC_MAX_N];
  uint8_t wrong[DND_CODEC_MAX_N];
  int first = 0;
  int span = n;
  int real_errors = errors;
  int i;
  int j;

  memset(&current, 0, sizeof current);
  if (n > DND_CODEC_MAX_N || parity > DND_CODEC_MAX_PARITY || erasures > parity) return -1;
  if (next_depth > DND_CODEC_MAX_N - n) return -1;
  current.n = n;
  current.parity = parity;
  current.erasure_count = erasures;

  for (i = 0; i < n - parity; i++) data[i] = (uint8_t)pick(256);
  if (dnd_codec_encode(n, n - parity, data, codeword) != 0) return -1;
  memcpy(word, codeword, (size_t)n);

  if (shape == SHAPE_PARITY) {
    first = n - parity;
    span = parity;
  }
  if (shape == SHAPE_SHORTENED) real_errors = errors - 1;
  if (shape == SHAPE_CLEAN) real_errors = 0;
  if (real_errors < 0 || real_errors + erasures > span) return -1;

  /* Draw distinct positions, erasures first */
  for (i = 0; i < span; i++) order[i] = (uint8_t)(first + i);
  for (i = 0; i < real_errors + erasures; i++) {
    j = i + pick(span - i);
    uint8_t swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  }
  memcpy(current.erasure_pos, order, (size_t)erasures);
  sort_bytes(current.erasure_pos, erasures);

  /* Damage the word, erased bytes only by chance */
  memset(wrong, 0, sizeof wrong);
  if (shape != SHAPE_CLEAN)
    for (i = 0; i < erasures; i++) word[order[i]] ^= (uint8_t)pick(256);
  for (i = erasures; i < erasures + real_errors; i++) {
    word[order[i]] ^= (uint8_t)(1 + pick(255));
    wrong[order[i]] = 1;
  }
  dnd_codec_syndromes(n, parity, word, current.syndromes);

  /* Add an error at position -depth of the unshortened code */
  if (shape == SHAPE_SHORTENED) {
    uint8_t value = (uint8_t)(1 + pick(255));
    current.depth = next_depth > 0 ? next_depth : 1 + pick(DND_CODEC_MAX_N - n);
    next_depth = 0;
    for (j = 0; j < parity; j++)
      current.syndromes[j] ^=
          dnd_codec_gf_mul(value, dnd_codec_gf_alpha(j * (n - 1 + current.depth)));
  }

  dnd_codec_decode(n, parity, current.syndromes, erasures, current.erasure_pos, &current.expected);

  /* Check the codec inside the radius against the injected damage */
  current.model_ok = 1;
  if (2 * errors + erasures <= parity) {
    if (shape == SHAPE_SHORTENED) {
      current.model_ok = !current.expected.accept;
    } else {
      current.model_ok = current.expected.accept && current.expected.error_count == real_errors;
      for (i = 0; i < current.expected.fix_count; i++) {
        int position = current.expected.fix_pos[i];
        uint8_t fixed = (uint8_t)(word[position] ^ current.expected.fix_value[i]);
        if (fixed != codeword[position]) current.model_ok = 0;
        wrong[position] = 0;
      }
      for (i = 0; i < n; i++)
        if (wrong[i]) current.model_ok = 0;
    }
  }
  return 0;
}

/* Refuse the current word as a cut word when 2e + f leaves fewer than two parity symbols free */
DPI_EXPORT void dnd_engine_cut(int cut) {
  const int used = 2 * current.expected.error_count + current.expected.erasure_count;
  if (cut && current.expected.accept && used > current.parity - 2) {
    current.expected.accept = 0;
    current.expected.fix_count = 0;
  }
}

DPI_EXPORT int dnd_engine_syndrome(int lane) {
  return lane < current.parity ? current.syndromes[lane] : 0;
}

DPI_EXPORT int dnd_engine_erasure(int lane) {
  return lane < current.erasure_count ? current.erasure_pos[lane] : 0;
}

DPI_EXPORT int dnd_engine_expected(int field) {
  switch (field) {
    case FIELD_ACCEPT:
      return current.expected.accept;
    case FIELD_ERRORS:
      return current.expected.error_count;
    case FIELD_ERASURES:
      return current.expected.erasure_count;
    case FIELD_FIXES:
      return current.expected.fix_count;
    case FIELD_REG_LENGTH:
      return current.expected.reg_length;
    case FIELD_MODEL_OK:
      return current.model_ok;
    case FIELD_DEPTH:
      return current.depth;
    default:
      return -1;
  }
}

DPI_EXPORT int dnd_engine_fix_pos(int lane) {
  return lane < current.expected.fix_count ? current.expected.fix_pos[lane] : 0;
}

DPI_EXPORT int dnd_engine_fix_value(int lane) {
  return lane < current.expected.fix_count ? current.expected.fix_value[lane] : 0;
}

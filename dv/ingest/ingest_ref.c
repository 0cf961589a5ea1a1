/* Ingest reference: test blocks, framing rules and expected store contents */

#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "../model/dnd_codec.h"

#ifdef __cplusplus
#define DPI_EXPORT extern "C"
#else
#define DPI_EXPORT
#endif

#define ROWS 208
#define COLS 182
#define ROW_PARITY 10
#define COL_PARITY 16
#define SLOTS 4
#define MAX_BEATS (ROWS * COLS * 2)
#define LIST 16
#define WORD_BYTES 16
#define WORDS ((ROWS * COLS + WORD_BYTES - 1) / WORD_BYTES)
#define DATA_BITS 128
#define CHECK_BITS 9
#define CODE_BITS (DATA_BITS + CHECK_BITS)
#define MAX_RANK 8
#define FAIL_LIST COL_PARITY

/* Pass-1 policies, in the POLICY register's codes */
enum { POLICY_NONE = 0, POLICY_FLAGS = 1, POLICY_FAILED = 2, POLICY_WEIGHTED = 3 };

/* Block kinds, kept in step with tb_ingest.sv */
enum {
  KIND_CLEAN = 0,
  KIND_ERRORS = 1,
  KIND_INSERTED = 2,
  KIND_DROPPED = 3,
  KIND_MISSING_MARK = 4,
  KIND_FALSE_MARK = 5,
  KIND_CUT_50 = 6,
  KIND_CUT_100 = 7,
  KIND_ONE_BYTE_ROWS = 8,
  KIND_TRUNCATED = 9,
  KIND_OVER_LENGTH = 10,
  KIND_FLAGS = 11,
  KIND_PAUSE = 12,
  KIND_SHORT = 13,
  KIND_MIXED = 14,
  KIND_TINY = 15,
  KIND_FALSE_1 = 16,
  KIND_FALSE_2 = 17,
  KIND_FALSE_45 = 18,
  KIND_FALSE_46 = 19,
  KIND_DOUBLE_MARK = 20,
  KIND_CUT_91 = 21,
  KIND_CUT_120 = 22,
  KIND_CUT_136 = 23,
  KIND_TLAST_MARK = 24,
  KIND_FALSE_137 = 25,
  KIND_FALSE_150 = 26,
  KIND_FALSE_170 = 27,
  KIND_FALSE_180 = 28,
  KIND_FALSE_181 = 29,
  KIND_EARLY_DOUBLE = 30,
  KIND_STRAY_1 = 31,
  KIND_STRAY_50 = 32,
  KIND_STRAY_90 = 33,
  KIND_STRAY_91 = 34,
  KIND_STRAY_136 = 35,
  KIND_STRAY_150 = 36,
  KIND_STRAY_181 = 37,
  KIND_CUT_THEN_FALSE = 38,
  KIND_FULL_TLAST_MARK = 39,
  KIND_LAST_ROW_FALSE_150 = 40,
  KIND_ONE_BEAT_OVER = 41,
  KIND_TIE_REANCHOR = 42,
  KIND_JUMP_PAST_LAST = 43,
  KIND_RANKED_ROWS = 44,
  KIND_MANY_FAILED = 45,
  KIND_LAST_ROW_FAILS = 46
};

/* Row states after framing */
enum { ROW_UNSEEN = 0, ROW_INTACT = 1, ROW_LOST = 2, ROW_SKIPPED = 3, ROW_MISSING = 4 };

/* Hand-off fields, kept in step with tb_ingest.sv */
enum {
  HANDOFF_ROWS_RECEIVED = 0,
  HANDOFF_OVER_LENGTH = 1,
  HANDOFF_LOST_ROWS = 2,
  HANDOFF_FIRST_ERRORS = 3,
  HANDOFF_SYMBOLS = 4,
  HANDOFF_ERASURES = 5,
  HANDOFF_FAIL_COUNT = 6,
  HANDOFF_FAIL_ROW = 7
};

typedef struct {
  uint8_t data;
  uint8_t erasure;
  uint8_t reliability;
  uint8_t mark;
  uint8_t last;
  int pause;
} beat_t;

typedef struct {
  int beats;
  beat_t beat[MAX_BEATS];
  uint8_t stored[ROWS][COLS];
  uint8_t received[ROWS][COLS];
  uint8_t corrected[ROWS][COLS];
  int state[ROWS];
  int flag_count[ROWS];
  int overflow[ROWS];
  uint8_t flag_pos[ROWS][ROW_PARITY];
  int score[ROWS];
  int candidates[ROWS];
  int legacy_count[ROWS];
  int legacy_overflow[ROWS];
  uint8_t legacy_pos[ROWS][ROW_PARITY];
  int policy;
  int cutoff;
  int row_limit;
  int col_limit;
  uint8_t row_syndrome[ROWS][ROW_PARITY];
  uint8_t store_syndrome[ROWS][ROW_PARITY];
  uint8_t col_syndrome[COLS][COL_PARITY];
  int job_erasures[ROWS];
  int job_cut[ROWS];
  dnd_codec_result_t result[ROWS];
  int rows_received;
  int rows_lost;
  int rows_misplaced;
  int over_length;
  int raw_mode;
  int handoff[HANDOFF_FAIL_ROW];
  int fail_row[FAIL_LIST];
  int inject_enable;
  int inject_word;
  int inject_bit_a;
  int inject_bit_b;
} slot_t;

static slot_t slot_table[SLOTS];
static uint8_t clean[ROWS][COLS];
static uint64_t random_state = 1;
static uint16_t code_column[CODE_BITS];

/* Settings of the next block built: cutoff, row limit, column limit, and the bytes kept of the last
   row for the kinds that cut the block short */
static int next_cutoff = 0;
static int next_row_limit = ROW_PARITY;
static int next_col_limit = COL_PARITY;
static int next_cut = 60;
static int many_failed_rows = 200;

/* Decoder stand-in state */
static uint8_t decode_syndrome[DND_CODEC_MAX_PARITY];
static uint8_t decode_erasure[DND_CODEC_MAX_PARITY];
static dnd_codec_result_t decode_result;

static uint32_t next_random(void) {
  random_state ^= random_state >> 12;
  random_state ^= random_state << 25;
  random_state ^= random_state >> 27;
  return (uint32_t)((random_state * 0x2545f4914f6cdd1dULL) >> 32);
}

static int pick(int bound) { return bound <= 1 ? 0 : (int)(next_random() % (uint32_t)bound); }

static int ones(int value) {
  int count = 0;
  for (; value != 0; value >>= 1) count += value & 1;
  return count;
}

/* Columns of the buffer word code, as the interface specification lists them: the 84 values of nine
   bits with three bits set, then the first 44 with five, both in ascending order, then the unit
   columns of the check bits */
static void make_code_columns(void) {
  int bit = 0, weight, value;
  for (weight = 3; weight <= 5; weight += 2) {
    for (value = 0; value < 1 << CHECK_BITS && bit < DATA_BITS; value++) {
      if (ones(value) == weight) code_column[bit++] = (uint16_t)value;
    }
  }
  for (bit = 0; bit < CHECK_BITS; bit++) code_column[DATA_BITS + bit] = (uint16_t)(1 << bit);
}

DPI_EXPORT void ingest_ref_seed(int seed) {
  random_state = 0x9e3779b97f4a7c15ULL ^ (uint64_t)(uint32_t)seed;
  if (random_state == 0) random_state = 1;
  make_code_columns();
}

DPI_EXPORT int ingest_ref_code_column(int bit) {
  return bit >= 0 && bit < CODE_BITS ? code_column[bit] : 0;
}

DPI_EXPORT int ingest_ref_random(int bound) { return pick(bound); }

/* Encode a full product-code block */
static void make_clean_block(void) {
  uint8_t data[ROWS];
  uint8_t word[ROWS];
  int row, col;

  for (row = 0; row < ROWS - COL_PARITY; row++) {
    for (col = 0; col < COLS - ROW_PARITY; col++) data[col] = (uint8_t)pick(256);
    dnd_codec_encode(COLS, COLS - ROW_PARITY, data, clean[row]);
  }
  for (col = 0; col < COLS; col++) {
    for (row = 0; row < ROWS - COL_PARITY; row++) data[row] = clean[row][col];
    dnd_codec_encode(ROWS, ROWS - COL_PARITY, data, word);
    for (row = 0; row < ROWS; row++) clean[row][col] = word[row];
  }
}

/* Reliability of a byte received well, and of an errored one, which is biased low */
static uint8_t good_reliability(void) { return (uint8_t)(pick(8) == 0 ? pick(8) : 4 + pick(4)); }

static uint8_t bad_reliability(void) { return (uint8_t)(pick(5) == 0 ? pick(8) : pick(3)); }

/* Stream building */
static beat_t build_beat[MAX_BEATS];
static int build_count;

static void emit_with(uint8_t data, int erasure, int mark, uint8_t reliability) {
  beat_t *beat = &build_beat[build_count++];
  beat->data = data;
  beat->erasure = (uint8_t)erasure;
  beat->reliability = reliability;
  beat->mark = (uint8_t)mark;
  beat->last = 0;
  beat->pause = 0;
}

static void emit(uint8_t data, int erasure, int mark) {
  emit_with(data, erasure, mark, good_reliability());
}

static void emit_row(const uint8_t *row, int count, const uint8_t *flags,
                     const uint8_t *reliability) {
  int col;
  for (col = 0; col < count; col++) {
    emit_with(row[col], flags ? flags[col] : 0, col == 0, reliability[col]);
  }
}

/* Corrupt a row in place: errors at distinct positions, flags on some */
static void corrupt_row(uint8_t *row, uint8_t *flags, uint8_t *reliability, int errors, int flagged,
                        int extra_flags) {
  int used[COLS];
  int count = 0;
  memset(used, 0, sizeof(used));
  while (count < errors + extra_flags) {
    int col = pick(COLS);
    if (used[col]) continue;
    used[col] = 1;
    if (count < errors) {
      row[col] ^= (uint8_t)(1 + pick(255));
      reliability[col] = bad_reliability();
      if (count < flagged) flags[col] = 1;
    } else {
      flags[col] = 1;
    }
    count++;
  }
}

/* Give a row exactly n candidates under cutoff 3 (ranks 0 to 3, many tied), every other byte a rank
   of 5 or more, and errors on some of the candidates */
static void rank_row(uint8_t *row, uint8_t *flags, uint8_t *reliability, int candidates,
                     int errors) {
  int used[COLS];
  int count = 0, col;
  memset(used, 0, sizeof(used));
  for (col = 0; col < COLS; col++) reliability[col] = (uint8_t)(4 + pick(4));
  while (count < candidates) {
    int rank = pick(4);
    col = pick(COLS);
    if (used[col]) continue;
    used[col] = 1;
    flags[col] = rank == 0;
    reliability[col] = (uint8_t)(rank == 0 ? pick(8) : rank - 1);
    if (count < errors) row[col] ^= (uint8_t)(1 + pick(255));
    count++;
  }
}

/* Candidate counts of the ranked rows, from row 10 on: none, one, around the row limit k and the
   list depth, and far more than the list holds */
static int ranked_candidates(int index, int limit) {
  static const int fixed[] = {0, 1, 2, ROW_PARITY - 1, ROW_PARITY, ROW_PARITY + 1, 14, 30, 60};
  const int count = (int)(sizeof(fixed) / sizeof(fixed[0]));
  if (index < count) return fixed[index];
  switch (index - count) {
    case 0: return limit > 0 ? limit - 1 : 0;
    case 1: return limit;
    case 2: return limit + 1;
    default: return -1;
  }
}

/* Column of the extra mark in row 70, and the length of the cut row 80 */
static int false_mark_col(int kind) {
  switch (kind) {
    case KIND_FALSE_1: return 1;
    case KIND_FALSE_2: return 2;
    case KIND_FALSE_45: return 45;
    case KIND_FALSE_46: return 46;
    case KIND_FALSE_137: return 137;
    case KIND_FALSE_150: return 150;
    case KIND_FALSE_170: return 170;
    case KIND_FALSE_180: return 180;
    case KIND_FALSE_181: return 181;
    default: return 0;
  }
}

static int cut_length(int kind) {
  switch (kind) {
    case KIND_CUT_91: return 91;
    case KIND_CUT_120: return 120;
    case KIND_CUT_136: return 136;
    default: return 0;
  }
}

/* Unmarked bytes ahead of the row 0 mark */
static int stray_bytes(int kind) {
  switch (kind) {
    case KIND_STRAY_1: return 1;
    case KIND_STRAY_50: return 50;
    case KIND_STRAY_90: return 90;
    case KIND_STRAY_91: return 91;
    case KIND_STRAY_136: return 136;
    case KIND_STRAY_150: return 150;
    case KIND_STRAY_181: return 181;
    default: return 0;
  }
}

static void build_stream(int kind) {
  uint8_t row_bytes[COLS];
  uint8_t flags[COLS];
  uint8_t reliability[COLS];
  int row, col, k;

  build_count = 0;
  for (k = 0; k < stray_bytes(kind); k++) emit((uint8_t)(0x3c + k), 0, 0);
  for (row = 0; row < ROWS; row++) {
    memcpy(row_bytes, clean[row], COLS);
    memset(flags, 0, COLS);
    for (col = 0; col < COLS; col++) reliability[col] = good_reliability();

    /* Errors and flags */
    if (kind == KIND_ERRORS || kind == KIND_MIXED) {
      int roll = pick(100);
      if (roll < 25) corrupt_row(row_bytes, flags, reliability, 1 + pick(5), 0, 0);
      else if (roll < 40) corrupt_row(row_bytes, flags, reliability, 2 + pick(4), 2, pick(3));
      else if (roll < 44) corrupt_row(row_bytes, flags, reliability, 6 + pick(3), 0, 0);
    }
    if (kind == KIND_FLAGS && row == 5) corrupt_row(row_bytes, flags, reliability, 4, 4, 6);
    if (kind == KIND_FLAGS && row == 6) corrupt_row(row_bytes, flags, reliability, 3, 3, 8);
    if (kind == KIND_FLAGS && row == 7) corrupt_row(row_bytes, flags, reliability, 2, 2, 8);
    if (kind == KIND_PAUSE && (row == 3 || row == 4)) row_bytes[0] ^= 0x5a;
    if (kind == KIND_RANKED_ROWS && row >= 10 && ranked_candidates(row - 10, next_row_limit) >= 0) {
      int candidates = ranked_candidates(row - 10, next_row_limit);
      int errors = candidates < 5 ? candidates : 3 + pick(3);
      rank_row(row_bytes, flags, reliability, candidates, errors);
    }
    if (kind == KIND_RANKED_ROWS && row >= 40 && row < 60) {
      rank_row(row_bytes, flags, reliability, pick(20), pick(6));
    }
    /* Rows that fail pass 1 beside lost rows, and the row before a short last row */
    if (kind == KIND_MANY_FAILED && row % 6 == 3) {
      corrupt_row(row_bytes, flags, reliability, 6 + pick(3), 0, 0);
    }
    if (kind == KIND_LAST_ROW_FAILS && row >= 15 && row < 20) {
      corrupt_row(row_bytes, flags, reliability, 7, 0, 0);
    }

    /* Framing faults */
    if (kind == KIND_MANY_FAILED && (row == 8 || row == 100)) {
      for (col = 0; col < COLS; col++) {
        emit_with(row_bytes[col], flags[col], col == 0 || col == 100, reliability[col]);
      }
      continue;
    }
    if ((kind == KIND_INSERTED || kind == KIND_MIXED) && row == 50) {
      emit_row(row_bytes, 120, flags, reliability);
      emit(0xa5, 0, 0);
      for (col = 120; col < COLS; col++) emit_with(row_bytes[col], flags[col], 0, reliability[col]);
      continue;
    }
    if ((kind == KIND_DROPPED || kind == KIND_MIXED) && row == 55) {
      emit_row(row_bytes, 77, flags, reliability);
      for (col = 78; col < COLS; col++) emit_with(row_bytes[col], flags[col], 0, reliability[col]);
      continue;
    }
    if (kind == KIND_MISSING_MARK && row == 60) {
      for (col = 0; col < COLS; col++) emit_with(row_bytes[col], flags[col], 0, reliability[col]);
      continue;
    }
    if ((kind == KIND_FALSE_MARK || kind == KIND_MIXED) && row == 70) {
      for (col = 0; col < COLS; col++) {
        emit_with(row_bytes[col], flags[col], col == 0 || col == 100, reliability[col]);
      }
      continue;
    }
    if (false_mark_col(kind) > 0 && row == 70) {
      for (col = 0; col < COLS; col++) {
        emit_with(row_bytes[col], flags[col], col == 0 || col == false_mark_col(kind),
                  reliability[col]);
      }
      continue;
    }
    if (kind == KIND_DOUBLE_MARK && (row == 0 || row == 150)) {
      for (col = 0; col < COLS; col++) {
        emit_with(row_bytes[col], flags[col], col <= 1, reliability[col]);
      }
      continue;
    }
    if (kind == KIND_EARLY_DOUBLE && (row == 0 || row == 149)) {
      for (col = 0; col < COLS; col++) {
        emit_with(row_bytes[col], flags[col], col == 0 || col == COLS - 1, reliability[col]);
      }
      continue;
    }
    if (kind == KIND_TIE_REANCHOR && row == 70) {
      for (col = 0; col < COLS; col++) {
        if (col == 100) emit(0xa5, 0, 0);
        emit_with(row_bytes[col], flags[col], col == 0 || col == 180, reliability[col]);
      }
      continue;
    }
    if (kind == KIND_LAST_ROW_FALSE_150 && row == ROWS - 1) {
      for (col = 0; col < COLS; col++) {
        emit_with(row_bytes[col], flags[col], col == 0 || col == 150, reliability[col]);
      }
      continue;
    }
    if (kind == KIND_JUMP_PAST_LAST && row >= ROWS - 2) {
      for (col = 0; col < COLS; col++) {
        emit_with(row_bytes[col], flags[col], row == ROWS - 1 && col == 455 - 2 * COLS,
                  reliability[col]);
      }
      continue;
    }
    if (kind == KIND_CUT_THEN_FALSE && row == 4) {
      emit_row(row_bytes, 150, flags, reliability);
      continue;
    }
    if (kind == KIND_CUT_THEN_FALSE && row == 5) {
      for (col = 0; col < COLS; col++) {
        emit_with(row_bytes[col], flags[col], col == 0 || col == 60, reliability[col]);
      }
      continue;
    }
    if (cut_length(kind) > 0 && row == 80) {
      emit_row(row_bytes, cut_length(kind), flags, reliability);
      continue;
    }
    if ((kind == KIND_CUT_50 || kind == KIND_MIXED) && row == 80) {
      emit_row(row_bytes, 50, flags, reliability);
      continue;
    }
    if ((kind == KIND_CUT_100 || kind == KIND_MIXED) && row == 81) {
      emit_row(row_bytes, 100, flags, reliability);
      continue;
    }
    if (kind == KIND_ONE_BYTE_ROWS && row == 31) {
      emit_row(row_bytes, 60, flags, reliability);
      for (k = 0; k < 12; k++) emit((uint8_t)pick(256), 0, 1);
      for (col = 60; col < COLS; col++) emit_with(row_bytes[col], flags[col], 0, reliability[col]);
      continue;
    }
    if (kind == KIND_PAUSE && (row == 3 || row == 4)) {
      emit_row(row_bytes, COLS, flags, reliability);
      build_beat[build_count - COLS + 90].pause = 200;
      continue;
    }
    emit_row(row_bytes, COLS, flags, reliability);
  }

  if (kind == KIND_OVER_LENGTH) {
    for (k = 0; k < 3; k++) {
      for (col = 0; col < COLS; col++) reliability[col] = good_reliability();
      emit_row(clean[k], COLS, NULL, reliability);
    }
  }
  if (kind == KIND_TRUNCATED) build_count = 150 * COLS + 40;
  if (kind == KIND_MANY_FAILED && next_cut > 0) build_count = many_failed_rows * COLS + next_cut;
  if (kind == KIND_LAST_ROW_FAILS) build_count = 20 * COLS + next_cut;
  if (kind == KIND_SHORT) build_count = 2 * COLS + 10;
  if (kind == KIND_TINY) build_count = 1;
  if (kind == KIND_TLAST_MARK) build_count = 150 * COLS + 1;
  if (kind == KIND_ONE_BEAT_OVER) emit(0x77, 0, 0);
  build_beat[build_count - 1].last = 1;
  if (kind == KIND_FULL_TLAST_MARK) build_beat[build_count - 1].mark = 1;
}

/* Framing by the distance rules: marks from three quarters of a row, rounding half up */
static int rounded_rows(int distance) { return (2 * distance + COLS) / (2 * COLS); }

static int rows_for(int distance) {
  int rounded = rounded_rows(distance);
  return rounded < 1 ? 1 : rounded;
}

/* Row-start mark, disregarded on the tlast beat */
static int row_mark(const beat_t *beat) { return beat->mark && !beat->last; }

/* Distance of x from the nearest multiple of a row */
static int edge_gap(int x) {
  int rest = x % COLS;
  return rest < COLS - rest ? rest : COLS - rest;
}

/* Candidates of each row in column order, before ranking */
static int candidate_count[ROWS];
static uint8_t candidate_rank[ROWS][COLS];
static uint8_t candidate_col[ROWS][COLS];

static int byte_rank(const beat_t *beat) { return beat->erasure ? 0 : 1 + beat->reliability; }

/* Rank each row's candidates by a stable sort on rank, so ties keep the lower column first, and
   keep the first ROW_PARITY of them */
static void rank_candidates(slot_t *slot) {
  int row, index, entry;
  for (row = 0; row < ROWS; row++) {
    int n = candidate_count[row];
    uint8_t rank[COLS], col[COLS];
    memcpy(rank, candidate_rank[row], (size_t)n);
    memcpy(col, candidate_col[row], (size_t)n);
    for (index = 1; index < n; index++) {
      uint8_t moving_rank = rank[index], moving_col = col[index];
      for (entry = index; entry > 0 && rank[entry - 1] > moving_rank; entry--) {
        rank[entry] = rank[entry - 1];
        col[entry] = col[entry - 1];
      }
      rank[entry] = moving_rank;
      col[entry] = moving_col;
    }
    slot->candidates[row] = n;
    slot->flag_count[row] = n < ROW_PARITY ? n : ROW_PARITY;
    slot->overflow[row] = n > ROW_PARITY;
    for (entry = 0; entry < slot->flag_count[row]; entry++) slot->flag_pos[row][entry] = col[entry];
  }
}

static void frame(slot_t *slot) {
  const int accept_distance = (3 * COLS + 3) / 4;
  int row = 0, count = 0, intact, open = 1, accepted_at = 0, accepted_row = 0, held_at = -1;
  int previous_at = -1, previous_row = 0;
  int unanchored;
  int index;

  memset(slot->stored, 0, sizeof(slot->stored));
  memset(slot->received, 0, sizeof(slot->received));
  memset(slot->state, 0, sizeof(slot->state));
  memset(slot->flag_count, 0, sizeof(slot->flag_count));
  memset(slot->overflow, 0, sizeof(slot->overflow));
  memset(slot->flag_pos, 0, sizeof(slot->flag_pos));
  memset(slot->score, 0, sizeof(slot->score));
  memset(slot->legacy_count, 0, sizeof(slot->legacy_count));
  memset(slot->legacy_overflow, 0, sizeof(slot->legacy_overflow));
  memset(slot->legacy_pos, 0, sizeof(slot->legacy_pos));
  memset(candidate_count, 0, sizeof(candidate_count));
  slot->over_length = slot->beats > ROWS * COLS;

  intact = row_mark(&slot->beat[0]);
  unanchored = !intact;
  for (index = 0; index < slot->beats; index++) {
    const beat_t *beat = &slot->beat[index];
    if (!open) continue;
    if (index > 0 && row_mark(beat)) {
      int next = -1;
      int from_accepted = index - accepted_at;
      int from_held = index - held_at;
      int from_previous = index - previous_at;
      int anchor_gap = previous_at >= 0 ? edge_gap(accepted_at - previous_at) : 0;
      int by_held = 0;
      int first_in_row0 = unanchored && rounded_rows(from_accepted) == 0;
      int first_mark = unanchored;
      unanchored = 0;
      if (first_mark) {
        if (!first_in_row0) next = row + rounded_rows(from_accepted);
      } else if (held_at >= 0 && from_held >= accept_distance &&
          edge_gap(from_held) < edge_gap(from_accepted)) {
        next = row + 1 + rows_for(from_held);
        by_held = 1;
      } else if (from_accepted >= accept_distance) {
        next = row + rows_for(from_accepted);
      }
      if (next >= 0) {
        int skipped;
        previous_at = by_held ? held_at : accepted_at;
        previous_row = by_held ? row + 1 : row;
        slot->state[row] = intact && count == COLS ? ROW_INTACT : ROW_LOST;
        for (skipped = row + 1; skipped < next && skipped < ROWS; skipped++) {
          slot->state[skipped] = ROW_SKIPPED;
        }
        accepted_at = index;
        accepted_row = next;
        held_at = -1;
        if (next >= ROWS) {
          open = 0;
          continue;
        }
        row = next;
        count = 0;
        intact = 1;
      } else if (first_in_row0 ||
                 (anchor_gap > 0 && edge_gap(from_previous) <= anchor_gap &&
                  edge_gap(from_previous) <= 2 &&
                  rounded_rows(from_previous) == row - previous_row)) {
        /* Re-anchor row 0 at the first mark, or the row at a mark near the grid before */
        intact = 0;
        accepted_at = index;
        held_at = -1;
      } else {
        intact = 0;
        held_at = index;
      }
    }
    if (count < COLS) {
      slot->stored[row][count] = beat->data;
      slot->received[row][count] = 1;
      slot->score[row] += MAX_RANK - byte_rank(beat);
      if (byte_rank(beat) <= slot->cutoff) {
        candidate_rank[row][candidate_count[row]] = (uint8_t)byte_rank(beat);
        candidate_col[row][candidate_count[row]++] = (uint8_t)count;
      }
      /* The first ten flags in column order, as release 1.2 listed them */
      if (beat->erasure) {
        if (slot->legacy_count[row] < ROW_PARITY) {
          slot->legacy_pos[row][slot->legacy_count[row]++] = (uint8_t)count;
        } else {
          slot->legacy_overflow[row] = 1;
        }
      }
    }
    if (count <= COLS) count++;
  }
  if (open) slot->state[row] = intact && count == COLS ? ROW_INTACT : ROW_LOST;
  rank_candidates(slot);

  /* Rows up to the last accepted mark count as received, and rows never reached are missing */
  slot->rows_received = accepted_row + 1 < ROWS ? accepted_row + 1 : ROWS;
  for (index = 0; index < ROWS; index++) {
    if (slot->state[index] == ROW_UNSEEN) slot->state[index] = ROW_MISSING;
  }

  /* Cost of the framing: rows lost, and intact rows that hold another row's bytes */
  slot->rows_lost = 0;
  slot->rows_misplaced = 0;
  for (index = 0; index < ROWS; index++) {
    if (slot->state[index] != ROW_INTACT) {
      slot->rows_lost++;
    } else if (memcmp(slot->stored[index], clean[index], COLS) != 0) {
      slot->rows_misplaced++;
    }
  }
}

/* Pass 1, the corrected block and the store contents */
/* Erasures of a pass-1 job under the block's policy */
static int job_erasures(const slot_t *slot, int row) {
  int n = slot->flag_count[row];
  int partial = slot->row_limit < ROW_PARITY - 2 ? slot->row_limit : ROW_PARITY - 2;
  switch (slot->policy) {
    case POLICY_FLAGS: return slot->overflow[row] ? 0 : n;
    case POLICY_WEIGHTED: return !slot->overflow[row] && n <= slot->row_limit ? n : partial;
    default: return 0;
  }
}

/* A weighted pass-1 list is cut when the row holds more candidates than the limit */
static int job_cut(const slot_t *slot, int row) {
  return slot->policy == POLICY_WEIGHTED && (slot->overflow[row] || slot->flag_count[row] > slot->row_limit);
}

/* Refuse a cut word whose correction leaves fewer than two parity symbols free */
static void apply_cut(dnd_codec_result_t *result, int cut) {
  if (cut && result->accept && 2 * result->error_count + result->erasure_count > ROW_PARITY - 2) {
    result->accept = 0;
    result->fix_count = 0;
  }
}

/* Failed-row order: lost and missing rows first by row, then intact rows by higher score, ties to
   the lower row */
static int fail_before(const slot_t *slot, int a, int b) {
  int lost_a = slot->state[a] != ROW_INTACT, lost_b = slot->state[b] != ROW_INTACT;
  if (lost_a != lost_b) return lost_a;
  if (!lost_a && slot->score[a] != slot->score[b]) return slot->score[a] > slot->score[b];
  return a < b;
}

static void expect(slot_t *slot) {
  uint8_t column[ROWS];
  int row, col, fix;
  int fail_count = 0;
  int failed_rows[ROWS];

  memset(slot->handoff, 0, sizeof(slot->handoff));
  memset(slot->fail_row, 0, sizeof(slot->fail_row));
  memset(slot->store_syndrome, 0, sizeof(slot->store_syndrome));
  memcpy(slot->corrected, slot->stored, sizeof(slot->stored));

  for (row = 0; row < ROWS; row++) {
    int state = slot->state[row];
    int failed = state != ROW_INTACT;
    dnd_codec_syndromes(COLS, ROW_PARITY, slot->stored[row], slot->row_syndrome[row]);
    memset(&slot->result[row], 0, sizeof(slot->result[row]));
    slot->job_erasures[row] = 0;
    slot->job_cut[row] = 0;
    if (state == ROW_INTACT) {
      int nonzero = 0;
      for (fix = 0; fix < ROW_PARITY; fix++) nonzero |= slot->row_syndrome[row][fix];
      slot->job_erasures[row] = job_erasures(slot, row);
      slot->job_cut[row] = job_cut(slot, row);
      dnd_codec_decode(COLS, ROW_PARITY, slot->row_syndrome[row], slot->job_erasures[row],
                       slot->flag_pos[row], &slot->result[row]);
      apply_cut(&slot->result[row], slot->job_cut[row]);
      failed = !slot->result[row].accept;
      if (failed) memcpy(slot->store_syndrome[row], slot->row_syndrome[row], ROW_PARITY);
      if (nonzero) slot->handoff[HANDOFF_FIRST_ERRORS]++;
      slot->handoff[HANDOFF_ERASURES] += slot->job_erasures[row];
      if (slot->result[row].accept) {
        for (fix = 0; fix < slot->result[row].fix_count; fix++) {
          slot->corrected[row][slot->result[row].fix_pos[fix]] ^= slot->result[row].fix_value[fix];
          if (slot->result[row].fix_value[fix]) slot->handoff[HANDOFF_SYMBOLS]++;
        }
      }
    } else {
      slot->handoff[HANDOFF_FIRST_ERRORS]++;
      slot->handoff[HANDOFF_LOST_ROWS] = 1;
      if (state == ROW_LOST) memcpy(slot->store_syndrome[row], slot->row_syndrome[row], ROW_PARITY);
    }
    if (failed) failed_rows[fail_count++] = row;
  }

  /* Rank the failed rows by selection, keeping the first FAIL_LIST */
  for (fix = 0; fix < fail_count && fix < FAIL_LIST; fix++) {
    int best = fix, swap;
    for (row = fix + 1; row < fail_count; row++) {
      if (fail_before(slot, failed_rows[row], failed_rows[best])) best = row;
    }
    swap = failed_rows[fix];
    failed_rows[fix] = failed_rows[best];
    failed_rows[best] = swap;
    slot->fail_row[fix] = failed_rows[fix];
  }

  for (col = 0; col < COLS; col++) {
    for (row = 0; row < ROWS; row++) column[row] = slot->corrected[row][col];
    dnd_codec_syndromes(ROWS, COL_PARITY, column, slot->col_syndrome[col]);
  }

  slot->handoff[HANDOFF_ROWS_RECEIVED] = slot->rows_received;
  slot->handoff[HANDOFF_OVER_LENGTH] = slot->over_length;
  slot->handoff[HANDOFF_FAIL_COUNT] = fail_count;
}

/* Build a block into a slot and return its beat count */
/* Cutoff, row limit and column limit of the blocks built from now on, and the bytes of the short
   last row of the kinds cut short (0 keeps the many-failed block whole) */
DPI_EXPORT void ingest_ref_settings(int cutoff, int row_limit, int col_limit, int cut) {
  next_cutoff = cutoff;
  next_row_limit = row_limit;
  next_col_limit = col_limit;
  next_cut = cut;
}

/* Whole rows of a many-failed block that is cut short, ahead of its short last row */
DPI_EXPORT void ingest_ref_many_failed_rows(int rows) {
  many_failed_rows = rows;
}

/* Build a block into a slot under a pass-1 policy and return its beat count */
DPI_EXPORT int ingest_ref_block(int slot_index, int kind, int policy, int raw_mode) {
  slot_t *slot = &slot_table[slot_index % SLOTS];

  make_clean_block();
  build_stream(kind);
  slot->beats = build_count;
  memcpy(slot->beat, build_beat, sizeof(beat_t) * (size_t)build_count);
  slot->raw_mode = raw_mode;
  slot->inject_enable = 0;
  slot->policy = policy;
  slot->cutoff = next_cutoff;
  slot->row_limit = next_row_limit;
  slot->col_limit = next_col_limit;
  frame(slot);
  expect(slot);
  return slot->beats;
}

/* Beat: data, erasure flag at bit 8, row mark at bit 9, tlast at bit 10, reliability from bit 11 */
DPI_EXPORT int ingest_ref_beat(int slot_index, int index) {
  const beat_t *beat = &slot_table[slot_index % SLOTS].beat[index];
  return beat->data | beat->erasure << 8 | beat->mark << 9 | beat->last << 10 |
         beat->reliability << 11;
}

/* Captured CONFIDENCE value of a block, in the register layout */
DPI_EXPORT int ingest_ref_confidence(int slot_index) {
  const slot_t *slot = &slot_table[slot_index % SLOTS];
  return slot->cutoff | slot->row_limit << 8 | slot->col_limit << 16;
}

/* Row score, for rows that end in the store */
DPI_EXPORT int ingest_ref_row_score(int slot_index, int row) {
  const slot_t *slot = &slot_table[slot_index % SLOTS];
  if (slot->state[row] != ROW_INTACT && slot->state[row] != ROW_LOST) return 0;
  return slot->score[row];
}

/* Rows whose candidates differ from the first ten flags of release 1.2 */
DPI_EXPORT int ingest_ref_legacy_differences(int slot_index) {
  const slot_t *slot = &slot_table[slot_index % SLOTS];
  int row, entry, differences = 0;
  for (row = 0; row < ROWS; row++) {
    int differ = slot->flag_count[row] != slot->legacy_count[row] ||
                 slot->overflow[row] != slot->legacy_overflow[row];
    for (entry = 0; entry < slot->legacy_count[row] && !differ; entry++) {
      differ = slot->flag_pos[row][entry] != slot->legacy_pos[row][entry];
    }
    differences += differ;
  }
  return differences;
}

/* Candidate count of a row before the list is cut to ROW_PARITY */
DPI_EXPORT int ingest_ref_candidates(int slot_index, int row) {
  return slot_table[slot_index % SLOTS].candidates[row];
}

DPI_EXPORT int ingest_ref_pause(int slot_index, int index) {
  return slot_table[slot_index % SLOTS].beat[index].pause;
}

/* Test flip of the block, set after the block is built */
DPI_EXPORT void ingest_ref_inject(int slot_index, int enable, int word, int bit_a, int bit_b) {
  slot_t *slot = &slot_table[slot_index % SLOTS];
  slot->inject_enable = enable;
  slot->inject_word = word;
  slot->inject_bit_a = bit_a;
  slot->inject_bit_b = bit_b;
}

/* Expected contents */
static int buffer_byte(const slot_t *slot, int address) {
  int row = address / COLS;
  int col = address % COLS;
  if (row >= ROWS) return 0;
  return slot->raw_mode ? slot->stored[row][col] : slot->corrected[row][col];
}

/* A word is written once if at least one of its bytes was received */
static int word_written(const slot_t *slot, int word) {
  int lane;
  for (lane = 0; lane < WORD_BYTES; lane++) {
    int address = word * WORD_BYTES + lane;
    if (address < ROWS * COLS && slot->received[address / COLS][address % COLS]) return 1;
  }
  return 0;
}

DPI_EXPORT int ingest_ref_word_written(int slot_index, int word) {
  return word >= 0 && word < WORDS && word_written(&slot_table[slot_index % SLOTS], word);
}

/* Stored word of a block: the data, its check bits, then the test flips if asked for. An unwritten
   word keeps the zero word of the clear. */
static void stored_word(const slot_t *slot, int word, int flipped, uint8_t *bits) {
  int bit;
  unsigned check = 0;
  memset(bits, 0, CODE_BITS);
  if (!word_written(slot, word)) return;

  /* Encode the data */
  for (bit = 0; bit < DATA_BITS; bit++) {
    bits[bit] = (uint8_t)(buffer_byte(slot, word * WORD_BYTES + bit / 8) >> (bit % 8) & 1);
    if (bits[bit]) check ^= code_column[bit];
  }
  for (bit = 0; bit < CHECK_BITS; bit++) bits[DATA_BITS + bit] = (uint8_t)(check >> bit & 1);

  /* Apply the flips, one for equal positions and none for a position past the word */
  if (flipped && slot->inject_enable && slot->inject_word == word) {
    if (slot->inject_bit_a < CODE_BITS) bits[slot->inject_bit_a] ^= 1;
    if (slot->inject_bit_b < CODE_BITS && slot->inject_bit_b != slot->inject_bit_a) {
      bits[slot->inject_bit_b] ^= 1;
    }
  }
}

/* Bits 32 c to 32 c + 31 of the stored word */
DPI_EXPORT int ingest_ref_stored_word(int slot_index, int word, int flipped, int chunk) {
  uint8_t bits[CODE_BITS];
  uint32_t value = 0;
  int bit;
  stored_word(&slot_table[slot_index % SLOTS], word, flipped, bits);
  for (bit = 0; bit < 32 && 32 * chunk + bit < CODE_BITS; bit++) {
    value |= (uint32_t)bits[32 * chunk + bit] << bit;
  }
  return (int)value;
}

DPI_EXPORT int ingest_ref_col_syndrome(int slot_index, int col, int lane) {
  return lane < COL_PARITY ? slot_table[slot_index % SLOTS].col_syndrome[col][lane] : 0;
}

DPI_EXPORT int ingest_ref_row_state(int slot_index, int row) {
  return slot_table[slot_index % SLOTS].state[row];
}

DPI_EXPORT int ingest_ref_row_syndrome(int slot_index, int row, int lane) {
  return lane < ROW_PARITY ? slot_table[slot_index % SLOTS].store_syndrome[row][lane] : 0;
}

DPI_EXPORT int ingest_ref_raw_syndrome(int slot_index, int row, int lane) {
  return lane < ROW_PARITY ? slot_table[slot_index % SLOTS].row_syndrome[row][lane] : 0;
}

/* Row info: flag count, overflow, then the positions from field 2 */
DPI_EXPORT int ingest_ref_row_info(int slot_index, int row, int field) {
  const slot_t *slot = &slot_table[slot_index % SLOTS];
  if (slot->state[row] != ROW_INTACT && slot->state[row] != ROW_LOST) return 0;
  if (field == 0) return slot->flag_count[row];
  if (field == 1) return slot->overflow[row];
  return field - 2 < slot->flag_count[row] ? slot->flag_pos[row][field - 2] : 0;
}

/* Over-length by the beat count alone, whether or not the block is stored */
DPI_EXPORT int ingest_ref_over_length(int slot_index) {
  return slot_table[slot_index % SLOTS].over_length;
}

DPI_EXPORT int ingest_ref_rows_lost(int slot_index) {
  return slot_table[slot_index % SLOTS].rows_lost;
}

DPI_EXPORT int ingest_ref_rows_misplaced(int slot_index) {
  return slot_table[slot_index % SLOTS].rows_misplaced;
}

DPI_EXPORT int ingest_ref_job_erasures(int slot_index, int row) {
  return slot_table[slot_index % SLOTS].job_erasures[row];
}

DPI_EXPORT int ingest_ref_job_cut(int slot_index, int row) {
  return slot_table[slot_index % SLOTS].job_cut[row];
}

DPI_EXPORT int ingest_ref_handoff(int slot_index, int field) {
  const slot_t *slot = &slot_table[slot_index % SLOTS];
  if (field >= HANDOFF_FAIL_ROW) return slot->fail_row[(field - HANDOFF_FAIL_ROW) % FAIL_LIST];
  return slot->handoff[field];
}

/* Decoder stand-in for the engine: load syndromes and erasures, then decode */
DPI_EXPORT void ingest_ref_decode_load(int lane, int syndrome, int erasure) {
  decode_syndrome[lane] = (uint8_t)syndrome;
  decode_erasure[lane] = (uint8_t)erasure;
}

DPI_EXPORT int ingest_ref_decode(int erasure_count, int cut) {
  memset(&decode_result, 0, sizeof(decode_result));
  dnd_codec_decode(COLS, ROW_PARITY, decode_syndrome, erasure_count, decode_erasure,
                   &decode_result);
  apply_cut(&decode_result, cut);
  return decode_result.accept;
}

/* Result fields: error count, erasure count, fix count, then 16 positions and 16 values */
DPI_EXPORT int ingest_ref_decode_field(int field) {
  if (field == 0) return decode_result.accept ? decode_result.error_count : 0;
  if (field == 1) return decode_result.erasure_count;
  if (field == 2) return decode_result.accept ? decode_result.fix_count : 0;
  if (field < 3 + LIST) {
    int lane = field - 3;
    return decode_result.accept && lane < decode_result.fix_count ? decode_result.fix_pos[lane] : 0;
  }
  {
    int lane = field - 3 - LIST;
    return decode_result.accept && lane < decode_result.fix_count ? decode_result.fix_value[lane]
                                                                  : 0;
  }
}

/* Engine choice at tlast T, from the decode-complete cycle of each engine's last block (-1 when the
   engine has none). An engine is free if its block completes by T + 1. The block takes the engine that
   the last kept block did not take, else the other one, and only while the engine it leaves completes
   by T + ROWS * COLS + 1. Returns the engine, or -1 for a drop. */
static int choice_engines = 2;
static int choice_last = 1;

DPI_EXPORT void ingest_ref_engines(int engines) {
  choice_engines = engines;
  choice_last = 1;
}

static int engine_free(int64_t tlast, int64_t done) { return done < 0 || done <= tlast + 1; }

static int engine_soon(int64_t tlast, int64_t done) {
  return done < 0 || done <= tlast + (int64_t)ROWS * COLS + 1;
}

DPI_EXPORT int ingest_ref_choose(int handoff_waiting, int64_t tlast, int64_t done_0, int64_t done_1) {
  const int64_t done[2] = {done_0, done_1};
  int preferred;
  int chosen = -1;

  if (handoff_waiting) return -1;
  if (choice_engines == 1) {
    chosen = engine_free(tlast, done[0]) ? 0 : -1;
  } else {
    preferred = 1 - choice_last;
    if (engine_free(tlast, done[preferred]) && engine_soon(tlast, done[1 - preferred])) {
      chosen = preferred;
    } else if (engine_free(tlast, done[1 - preferred]) && engine_soon(tlast, done[preferred])) {
      chosen = 1 - preferred;
    }
  }
  if (chosen >= 0) choice_last = chosen;
  return chosen;
}

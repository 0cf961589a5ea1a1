/* Dandenong-ECC block reference model */

#include "dnd_model.h"

#include "dnd_codec.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

const dnd_geometry_t dnd_geometry_default = {208, 182, 10, 16, 8};

int dnd_data_rows(const dnd_geometry_t *geometry) {
  return geometry->rows - geometry->col_parity;
}

int dnd_data_cols(const dnd_geometry_t *geometry) {
  return geometry->cols - geometry->row_parity;
}

int dnd_mark_accept_distance(const dnd_geometry_t *geometry) {
  return (3 * geometry->cols + 3) / 4;
}

uint64_t dnd_record_offset(const dnd_geometry_t *geometry) {
  uint64_t block = (uint64_t)geometry->rows * (uint64_t)geometry->cols;
  return (block + DND_RECORD_ALIGN - 1) / DND_RECORD_ALIGN * DND_RECORD_ALIGN;
}

uint64_t dnd_min_slot_stride(const dnd_geometry_t *geometry) {
  return dnd_record_offset(geometry) + DND_RECORD_BYTES;
}

/* Latency */

static uint32_t ceil_div(uint32_t value, uint32_t divisor) {
  return (value + divisor - 1) / divisor;
}

uint32_t dnd_handoff_delay(const dnd_geometry_t *geometry, int lanes) {
  const uint32_t rows = (uint32_t)geometry->rows;
  const uint32_t cols = (uint32_t)geometry->cols;
  const uint32_t row_word = (uint32_t)geometry->col_parity + ceil_div(rows, (uint32_t)lanes) + 1 +
                            (uint32_t)geometry->row_parity + ceil_div(cols, (uint32_t)lanes) + 1 + 10;
  const uint32_t by_rows = rows + 8;
  const uint32_t by_word = row_word + cols + 32;
  return by_rows > by_word ? by_rows : by_word;
}

/* Iterate W = start + (floor(W / C) + 2) * cost until it settles */
static uint32_t settle(uint32_t start, uint32_t cols, uint32_t cost) {
  uint32_t value = start;
  for (;;) {
    uint32_t next = start + (value / cols + 2) * cost;
    if (next == value) return value;
    value = next;
  }
}

/* Cycles of a later pass, the largest of the corrector, solver and Chien bounds */
uint32_t dnd_pass_time(const dnd_geometry_t *geometry, int lanes, int pass) {
  const int column_pass = pass % 2 == 0;
  const uint32_t cols = (uint32_t)geometry->cols;
  const uint32_t words = column_pass ? cols : (uint32_t)geometry->rows;
  const uint32_t length = column_pass ? (uint32_t)geometry->rows : cols;
  const uint32_t parity = (uint32_t)(column_pass ? geometry->col_parity : geometry->row_parity);

  const uint32_t solver = parity;
  const uint32_t chien = ceil_div(length, (uint32_t)lanes);
  const uint32_t corrector = 2 * parity;
  const uint32_t single = solver + chien + corrector + 17;
  const uint32_t solver_cost = (uint32_t)geometry->row_parity;
  const uint32_t chien_cost = ceil_div(cols, (uint32_t)lanes);

  uint32_t time = single + (words - 1) * corrector + 2 * (solver_cost + chien_cost);
  uint32_t bound = settle(single + (words - 1) * solver, cols, solver_cost);
  if (bound > time) time = bound;
  bound = settle(single + (words - 1) * chien, cols, chien_cost);
  if (bound > time) time = bound;
  return time;
}

uint32_t dnd_decode_latency(const dnd_geometry_t *geometry, int lanes, int passes) {
  uint32_t latency = dnd_handoff_delay(geometry, lanes) + 4;
  for (int pass = 2; pass <= passes; pass++) latency += dnd_pass_time(geometry, lanes, pass);
  return latency;
}

int dnd_max_passes(int engines) {
  return engines > 1 ? DND_MAX_PASSES : DND_MAX_PASSES_ONE_ENGINE;
}

void dnd_config_default(dnd_config_t *config) {
  memset(config, 0, sizeof(*config));
  config->passes = 4;
  config->policy[0] = DND_ERASE_FLAGS;
  for (int pass = 1; pass < DND_MAX_PASSES; pass++) config->policy[pass] = DND_ERASE_FAILED;
  for (int count = 0; count < DND_MODEL_STAT_COUNT; count++) config->threshold[count] = 0xfffffu;
  config->confidence.cutoff = 0;
  config->confidence.row_limit = DND_LIMIT_BUILD;
  config->confidence.col_limit = DND_LIMIT_BUILD;
}

void dnd_confidence_resolve(const dnd_geometry_t *geometry, dnd_confidence_t *confidence) {
  if (confidence->row_limit == DND_LIMIT_BUILD) confidence->row_limit = geometry->row_parity;
  if (confidence->col_limit == DND_LIMIT_BUILD) confidence->col_limit = geometry->col_parity;
}

void dnd_config_reset(dnd_config_t *config, const dnd_geometry_t *geometry) {
  dnd_config_default(config);
  dnd_confidence_resolve(geometry, &config->confidence);
}

uint32_t dnd_policy_word(const dnd_config_t *config) {
  uint32_t word = 0;
  for (int pass = 0; pass < DND_MAX_PASSES; pass++) word |= (uint32_t)(config->policy[pass] & 3) << (2 * pass);
  return word;
}

void dnd_policy_from_word(uint32_t word, dnd_config_t *config) {
  for (int pass = 0; pass < DND_MAX_PASSES; pass++) config->policy[pass] = (int)((word >> (2 * pass)) & 3);
}

/* CONFIDENCE fields, kept apart from the register header's names */
enum { CUTOFF_SHIFT = 0, ROW_LIMIT_SHIFT = 8, COL_LIMIT_SHIFT = 16 };
static const uint32_t cutoff_mask = 0x0000000fu;
static const uint32_t row_limit_mask = 0x00001f00u;
static const uint32_t col_limit_mask = 0x001f0000u;

uint32_t dnd_confidence_word(const dnd_geometry_t *geometry, const dnd_confidence_t *value) {
  dnd_confidence_t resolved = *value;
  dnd_confidence_resolve(geometry, &resolved);
  const dnd_confidence_t *confidence = &resolved;
  return (((uint32_t)confidence->cutoff << CUTOFF_SHIFT) & cutoff_mask) |
         (((uint32_t)confidence->row_limit << ROW_LIMIT_SHIFT) & row_limit_mask) |
         (((uint32_t)confidence->col_limit << COL_LIMIT_SHIFT) & col_limit_mask);
}

void dnd_confidence_from_word(uint32_t word, dnd_confidence_t *confidence) {
  confidence->cutoff = (int)((word & cutoff_mask) >> CUTOFF_SHIFT);
  confidence->row_limit = (int)((word & row_limit_mask) >> ROW_LIMIT_SHIFT);
  confidence->col_limit = (int)((word & col_limit_mask) >> COL_LIMIT_SHIFT);
}

/* Field and codeword work, through the reference codec */

uint8_t dnd_gf_mul(uint8_t a, uint8_t b) {
  return dnd_codec_gf_mul(a, b);
}

uint8_t dnd_gf_inv(uint8_t a) {
  return dnd_codec_gf_inv(a);
}

uint8_t dnd_gf_pow_alpha(int power) {
  power %= 255;
  if (power < 0) power += 255;
  return dnd_codec_gf_alpha(power);
}

static void codec_failed(const char *call) {
  fprintf(stderr, "dnd_model: codec refused %s\n", call);
  exit(2);
}

void dnd_word_encode(int n, int k, const uint8_t *data, uint8_t *codeword) {
  uint8_t copy[DND_MAX_DIM];
  memcpy(copy, data, (size_t)k);
  if (dnd_codec_encode(n, k, copy, codeword) != 0) codec_failed("encode");
}

void dnd_word_syndromes(int n, int parity, const uint8_t *word, uint8_t *syndromes) {
  memset(syndromes, 0, DND_MAX_PARITY);
  if (dnd_codec_syndromes(n, parity, word, syndromes) != 0) codec_failed("syndromes");
}

static int syndromes_zero(const uint8_t *syndromes, int parity) {
  for (int j = 0; j < parity; j++) {
    if (syndromes[j]) return 0;
  }
  return 1;
}

void dnd_word_decode(int n, int parity, const uint8_t *word, const uint8_t *erasure_pos,
                     int erasure_count, dnd_word_result_t *result) {
  dnd_word_decode_cut(n, parity, 0, word, erasure_pos, erasure_count, result);
}

void dnd_word_decode_cut(int n, int parity, int cut, const uint8_t *word, const uint8_t *erasure_pos,
                         int erasure_count, dnd_word_result_t *result) {
  uint8_t syndromes[DND_CODEC_MAX_PARITY];
  dnd_codec_result_t codec;

  memset(result, 0, sizeof(*result));
  if (dnd_codec_syndromes(n, parity, word, syndromes) != 0) codec_failed("syndromes");
  if (dnd_codec_decode(n, parity, syndromes, erasure_count, erasure_pos, &codec) != 0) codec_failed("decode");
  result->accept = codec.accept;
  result->errors = codec.error_count;
  result->erasures = codec.erasure_count;
  result->reg_length = codec.reg_length;
  result->fix_count = codec.accept ? codec.fix_count : 0;

  // Check the capacity of an accepted word
  if (codec.accept && 2 * codec.error_count + codec.erasure_count > parity) {
    fprintf(stderr, "dnd_model: accepted word with %d errors and %d erasures exceeds %d parity symbols\n",
            codec.error_count, codec.erasure_count, parity);
    exit(2);
  }

  // Refuse a cut word that uses the two parity symbols kept for detection
  if (cut && codec.accept && 2 * codec.error_count + codec.erasure_count > parity - 2) {
    result->accept = 0;
    result->fix_count = 0;
  }
  for (int index = 0; index < result->fix_count; index++) {
    result->fix_pos[index] = codec.fix_pos[index];
    result->fix_value[index] = codec.fix_value[index];
  }
}

/* Random data and product encoding */

uint32_t dnd_random(uint64_t *state) {
  *state = *state * 6364136223846793005ull + 1442695040888963407ull;
  return (uint32_t)(*state >> 33);
}

void dnd_block_random(const dnd_geometry_t *geometry, uint64_t *seed, dnd_matrix_t *block) {
  memset(block, 0, sizeof(*block));
  for (int row = 0; row < dnd_data_rows(geometry); row++) {
    for (int col = 0; col < dnd_data_cols(geometry); col++) {
      block->byte[row][col] = (uint8_t)dnd_random(seed);
    }
  }
  dnd_block_encode(geometry, block);
}

void dnd_block_encode(const dnd_geometry_t *geometry, dnd_matrix_t *block) {
  uint8_t column[DND_MAX_DIM];

  // Encode columns, then every row including the parity rows
  for (int col = 0; col < dnd_data_cols(geometry); col++) {
    for (int row = 0; row < dnd_data_rows(geometry); row++) column[row] = block->byte[row][col];
    dnd_word_encode(geometry->rows, dnd_data_rows(geometry), column, column);
    for (int row = 0; row < geometry->rows; row++) block->byte[row][col] = column[row];
  }
  for (int row = 0; row < geometry->rows; row++) {
    dnd_word_encode(geometry->cols, dnd_data_cols(geometry), block->byte[row], block->byte[row]);
  }
}

/* Beat streams */

void dnd_stream_init(dnd_stream_t *stream) {
  stream->count = 0;
  stream->capacity = 0;
  stream->beat = NULL;
}

void dnd_stream_free(dnd_stream_t *stream) {
  free(stream->beat);
  dnd_stream_init(stream);
}

static void stream_reserve(dnd_stream_t *stream, int count) {
  if (count <= stream->capacity) return;
  int capacity = stream->capacity ? stream->capacity : 1024;
  while (capacity < count) capacity *= 2;
  dnd_beat_t *beat = (dnd_beat_t *)realloc(stream->beat, (size_t)capacity * sizeof(*beat));
  if (!beat) {
    fprintf(stderr, "dnd_model: out of memory\n");
    exit(2);
  }
  stream->beat = beat;
  stream->capacity = capacity;
}

void dnd_stream_append(dnd_stream_t *stream, uint8_t data, uint8_t user) {
  stream_reserve(stream, stream->count + 1);
  stream->beat[stream->count].data = data;
  stream->beat[stream->count].user = user;
  stream->beat[stream->count].last = 0;
  stream->beat[stream->count].position = -1;
  stream->count++;
}

void dnd_stream_from_block(const dnd_geometry_t *geometry, const dnd_matrix_t *block,
                           dnd_stream_t *stream) {
  stream->count = 0;
  for (int row = 0; row < geometry->rows; row++) {
    for (int col = 0; col < geometry->cols; col++) {
      dnd_stream_append(stream, block->byte[row][col], col == 0 ? DND_TUSER_ROW_START : 0);
      stream->beat[stream->count - 1].position = dnd_stream_index(geometry, row, col);
    }
  }
  dnd_stream_close(stream);
}

int dnd_stream_index(const dnd_geometry_t *geometry, int row, int col) {
  return row * geometry->cols + col;
}

void dnd_stream_xor(dnd_stream_t *stream, int index, uint8_t value) {
  if (index >= 0 && index < stream->count) stream->beat[index].data ^= value;
}

void dnd_stream_flag(dnd_stream_t *stream, int index) {
  if (index >= 0 && index < stream->count) stream->beat[index].user |= DND_TUSER_ERASURE;
}

void dnd_stream_mark(dnd_stream_t *stream, int index, int on) {
  if (index < 0 || index >= stream->count) return;
  if (on) {
    stream->beat[index].user |= DND_TUSER_ROW_START;
  } else {
    stream->beat[index].user &= (uint8_t)~DND_TUSER_ROW_START;
  }
}

void dnd_stream_delete(dnd_stream_t *stream, int index, int count) {
  if (index < 0 || index >= stream->count) return;
  if (index + count > stream->count) count = stream->count - index;
  memmove(&stream->beat[index], &stream->beat[index + count],
          (size_t)(stream->count - index - count) * sizeof(dnd_beat_t));
  stream->count -= count;
  dnd_stream_close(stream);
}

void dnd_stream_insert(dnd_stream_t *stream, int index, uint8_t data, uint8_t user) {
  if (index < 0 || index > stream->count) return;
  stream_reserve(stream, stream->count + 1);
  memmove(&stream->beat[index + 1], &stream->beat[index],
          (size_t)(stream->count - index) * sizeof(dnd_beat_t));
  stream->beat[index].data = data;
  stream->beat[index].user = user;
  stream->beat[index].last = 0;
  stream->beat[index].position = -1;
  stream->count++;
  dnd_stream_close(stream);
}

void dnd_stream_truncate(dnd_stream_t *stream, int count) {
  if (count < stream->count) stream->count = count;
  dnd_stream_close(stream);
}

void dnd_stream_close(dnd_stream_t *stream) {
  for (int index = 0; index < stream->count; index++) stream->beat[index].last = 0;
  if (stream->count) stream->beat[stream->count - 1].last = 1;
}

/* Byte reliability and rank */

int dnd_user_reliability(uint8_t user) {
  return (user & DND_TUSER_RELIABILITY) >> DND_TUSER_RELIABILITY_SHIFT;
}

int dnd_user_rank(uint8_t user) {
  if (user & DND_TUSER_ERASURE) return 0;
  return 1 + dnd_user_reliability(user);
}

uint8_t dnd_user_with_reliability(uint8_t user, int reliability) {
  const uint8_t field = (uint8_t)(((unsigned)reliability << DND_TUSER_RELIABILITY_SHIFT) & DND_TUSER_RELIABILITY);
  return (uint8_t)((user & (uint8_t)~DND_TUSER_RELIABILITY) | field);
}

void dnd_stream_reliability(dnd_stream_t *stream, int index, int reliability) {
  if (index < 0 || index >= stream->count) return;
  stream->beat[index].user = dnd_user_with_reliability(stream->beat[index].user, reliability);
}

/* Channel model */

/* Reliability weights in thousandths, 0 to 7 */
static const int channel_errored[DND_RELIABILITY_MAX + 1] = {450, 250, 150, 70, 40, 20, 10, 10};
static const int channel_good[DND_RELIABILITY_MAX + 1] = {1, 2, 7, 30, 60, 100, 200, 600};

int dnd_channel_draw(int errored, uint64_t *state) {
  const int *weight = errored ? channel_errored : channel_good;
  int draw = (int)(dnd_random(state) % 1000u);
  for (int reliability = 0; reliability < DND_RELIABILITY_MAX; reliability++) {
    if (draw < weight[reliability]) return reliability;
    draw -= weight[reliability];
  }
  return DND_RELIABILITY_MAX;
}

void dnd_stream_channel(const dnd_geometry_t *geometry, const dnd_matrix_t *sent, dnd_stream_t *stream,
                        uint64_t seed) {
  const int positions = geometry->rows * geometry->cols;

  // Scramble the seed so that neighbouring seeds give unrelated draws
  uint64_t state = seed ^ 0x9e3779b97f4a7c15ull;
  dnd_random(&state);

  for (int index = 0; index < stream->count; index++) {
    const dnd_beat_t *beat = &stream->beat[index];
    int errored = 1;
    if (beat->position >= 0 && beat->position < positions) {
      errored = beat->data != sent->byte[beat->position / geometry->cols][beat->position % geometry->cols];
    }
    dnd_stream_reliability(stream, index, dnd_channel_draw(errored, &state));
  }
}

/* Framing into the buffer */

static int round_rows(const dnd_geometry_t *geometry, int distance) {
  int rows = (2 * distance + geometry->cols) / (2 * geometry->cols);
  return rows < 1 ? 1 : rows;
}

/* Distance to the nearest whole number of rows */
static int row_error(const dnd_geometry_t *geometry, int distance) {
  int rest = distance % geometry->cols;
  return rest < geometry->cols - rest ? rest : geometry->cols - rest;
}

static int round_half_up(const dnd_geometry_t *geometry, int distance) {
  return (2 * distance + geometry->cols) / (2 * geometry->cols);
}

void dnd_frame(const dnd_geometry_t *geometry, const dnd_stream_t *stream, dnd_framed_t *framed) {
  const int accept_distance = dnd_mark_accept_distance(geometry);
  int accepted_beat = 0;
  int accepted_row = 0;
  int held = 0;
  int held_beat = 0;
  int have_before = 0;
  int before_beat = 0;
  int before_row = 0;
  int row = 0;
  int col = 0;
  int row_bytes = 0;
  int row_marked = 0;
  int row_ignored = 0;
  int discarding = 0;
  int seeking_first = 0;
  uint8_t intact[DND_MAX_DIM];

  memset(framed, 0, sizeof(*framed));
  memset(framed->rank, DND_RANK_NONE, sizeof(framed->rank));
  memset(intact, 0, sizeof(intact));
  framed->beats = stream->count;
  if (stream->count == 0) return;

  for (int beat = 0; beat < stream->count; beat++) {
    const dnd_beat_t *in = &stream->beat[beat];

    // Disregard a mark on the tlast beat, which then counts as an unmarked byte of the current row
    const int mark = (in->user & DND_TUSER_ROW_START) != 0 && !in->last;

    if (beat == 0) {
      row_marked = mark;
      seeking_first = !mark;
      framed->opened[0] = 1;
    } else if (mark && !discarding) {
      int next_row = -1;
      int from_held = 0;

      const int distance = beat - accepted_beat;
      const int held_distance = beat - held_beat;

      // Place the first mark after an unmarked first beat by rounding alone
      const int first_mark = seeking_first;
      seeking_first = 0;
      if (first_mark) {
        next_row = round_half_up(geometry, distance);
      } else if (held && held_distance >= accept_distance &&
          row_error(geometry, held_distance) < row_error(geometry, distance)) {
        next_row = accepted_row + 1 + round_rows(geometry, held_distance);
        from_held = 1;
      } else if (distance >= accept_distance) {
        next_row = accepted_row + round_rows(geometry, distance);
      }

      // Re-anchor an accepted mark that was off the grid of the mark before it
      int reanchor = 0;
      if (next_row < 0 && have_before) {
        const int accepted_error = row_error(geometry, accepted_beat - before_beat);
        const int mark_error = row_error(geometry, beat - before_beat);
        reanchor = accepted_error > 0 && mark_error <= accepted_error && mark_error <= 2 &&
                   round_half_up(geometry, beat - before_beat) == accepted_row - before_row;
      }

      // Re-anchor row 0 on a first mark that rounds to it, with no mark before
      if (first_mark && next_row == 0) {
        next_row = -1;
        reanchor = 1;
      }

      if (reanchor) {
        row_ignored = 1;
        held = 0;
        accepted_beat = beat;
      } else if (next_row < 0) {
        row_ignored = 1;
        held = 1;
        held_beat = beat;
      } else {
        intact[row] = row_marked && !row_ignored && row_bytes == geometry->cols;
        held = 0;
        have_before = 1;
        before_beat = from_held ? held_beat : accepted_beat;
        before_row = from_held ? accepted_row + 1 : accepted_row;
        accepted_beat = beat;
        accepted_row = next_row;
        row = next_row;
        col = 0;
        row_bytes = 0;
        row_marked = 1;
        row_ignored = 0;
        if (row >= geometry->rows) {
          discarding = 1;
        } else {
          framed->opened[row] = 1;
        }
      }
    }

    if (discarding) continue;

    // Store the byte and its flag
    row_bytes++;
    if (col < geometry->cols) {
      framed->stored.byte[row][col] = in->data;
      framed->word_written[dnd_stream_index(geometry, row, col) / DND_WORD_BYTES] = 1;
      framed->rank[row][col] = (uint8_t)dnd_user_rank(in->user);
      framed->score[row] += (uint16_t)(DND_MAX_RANK - framed->rank[row][col]);
      if (in->user & DND_TUSER_ERASURE) {
        if (framed->flag_count[row] < geometry->row_parity) {
          framed->flag_pos[row][framed->flag_count[row]++] = (uint8_t)col;
        } else {
          framed->flag_overflow[row] = 1;
        }
      }
    }
    col++;
  }

  if (!discarding) intact[row] = row_marked && !row_ignored && row_bytes == geometry->cols;

  // Count rows up to the last accepted mark, even one past the last row
  framed->rows_received = accepted_row + 1 < geometry->rows ? accepted_row + 1 : geometry->rows;
  framed->over_length = stream->count > geometry->rows * geometry->cols;

  for (int index = 0; index < geometry->rows; index++) {
    framed->lost[index] = !intact[index];
    if (framed->lost[index]) framed->any_lost = 1;
  }
  for (int word = 0; word < DND_MAX_WORDS; word++) framed->words_written += framed->word_written[word];
}

/* Erasure selection */

void dnd_rank_list(const uint8_t *rank, int length, int cutoff, int parity, dnd_row_list_t *list) {
  memset(list, 0, sizeof(*list));
  for (int level = 0; level <= cutoff && level <= DND_MAX_RANK; level++) {
    for (int col = 0; col < length; col++) {
      if (rank[col] != level) continue;
      if (list->count < parity) {
        list->pos[list->count] = (uint8_t)col;
        list->rank[list->count] = (uint8_t)level;
        list->count++;
      }
      list->candidates++;
    }
  }
  list->overflow = list->candidates > parity;
}

void dnd_row_list(const dnd_geometry_t *geometry, const dnd_framed_t *framed, int row, int cutoff,
                  dnd_row_list_t *list) {
  dnd_rank_list(framed->rank[row], geometry->cols, cutoff, geometry->row_parity, list);
}

/* Erasures of a list of n suspects held up to the parity count: all n within the limit, else at
   most limit and parity - 2 of the first, so two parity symbols stay free beside a suspect left out */
static int weighted_count(int suspects, int limit, int parity) {
  if (suspects <= limit) return suspects;
  return limit < parity - 2 ? limit : parity - 2;
}

int dnd_row_erasures(const dnd_geometry_t *geometry, const dnd_confidence_t *confidence, int policy,
                     const dnd_row_list_t *list, uint8_t *positions) {
  int count = 0;
  if (policy == DND_ERASE_FLAGS && !list->overflow) {
    count = list->count;
  } else if (policy == DND_ERASE_WEIGHTED) {
    const int limit = confidence->row_limit == DND_LIMIT_BUILD ? geometry->row_parity : confidence->row_limit;
    count = weighted_count(list->candidates, limit, geometry->row_parity);
  }
  if (count > list->count) count = list->count;
  if (count < 0) count = 0;
  memcpy(positions, list->pos, (size_t)count);
  return count;
}

int dnd_row_cut(const dnd_geometry_t *geometry, const dnd_confidence_t *confidence, int policy,
                const dnd_row_list_t *list) {
  if (policy != DND_ERASE_WEIGHTED) return 0;
  const int limit = confidence->row_limit == DND_LIMIT_BUILD ? geometry->row_parity : confidence->row_limit;
  return list->overflow || list->candidates > limit;
}

uint32_t dnd_fail_key(int lost, int score) {
  return lost ? 1u << DND_SCORE_BITS : (uint32_t)score & ((1u << DND_SCORE_BITS) - 1);
}

void dnd_failed_list(const dnd_geometry_t *geometry, const uint8_t *failed, const uint8_t *lost,
                     const uint16_t *score, dnd_failed_list_t *list) {
  memset(list, 0, sizeof(*list));
  for (int row = 0; row < geometry->rows; row++) {
    if (!failed[row]) continue;
    list->count++;

    // Insert behind every entry of an equal or higher key, so ties go to the lower row
    const uint32_t key = dnd_fail_key(lost[row] != 0, score[row]);
    int slot = list->held;
    while (slot > 0 && list->key[slot - 1] < key) slot--;
    if (slot >= geometry->col_parity) continue;
    const int last = list->held < geometry->col_parity ? list->held : geometry->col_parity - 1;
    for (int index = last; index > slot; index--) {
      list->row[index] = list->row[index - 1];
      list->key[index] = list->key[index - 1];
    }
    list->row[slot] = (uint8_t)row;
    list->key[slot] = key;
    if (list->held < geometry->col_parity) list->held++;
  }
}

int dnd_col_erasures(const dnd_geometry_t *geometry, const dnd_confidence_t *confidence, int policy,
                     const dnd_failed_list_t *list, const uint8_t *failed_rows, uint8_t *positions) {
  int count = 0;
  if (policy == DND_ERASE_FAILED && list->count <= geometry->col_parity) {
    memcpy(positions, failed_rows, (size_t)list->count);
    return list->count;
  }
  if (policy == DND_ERASE_WEIGHTED) {
    const int limit = confidence->col_limit == DND_LIMIT_BUILD ? geometry->col_parity : confidence->col_limit;
    count = weighted_count(list->count, limit, geometry->col_parity);
    if (count > list->held) count = list->held;
    if (count < 0) count = 0;
    memcpy(positions, list->row, (size_t)count);
  }
  return count;
}

int dnd_col_cut(const dnd_geometry_t *geometry, const dnd_confidence_t *confidence, int policy,
                const dnd_failed_list_t *list) {
  if (policy != DND_ERASE_WEIGHTED) return 0;
  const int limit = confidence->col_limit == DND_LIMIT_BUILD ? geometry->col_parity : confidence->col_limit;
  return list->count > limit;
}

/* Pass schedule */

static void column_of(const dnd_geometry_t *geometry, const dnd_matrix_t *matrix, int col,
                      uint8_t *word) {
  for (int row = 0; row < geometry->rows; row++) word[row] = matrix->byte[row][col];
}

static int count_nonzero_fixes(const dnd_word_result_t *result) {
  int count = 0;
  for (int index = 0; index < result->fix_count; index++) {
    if (result->fix_value[index]) count++;
  }
  return count;
}

static void trace_word(dnd_decoded_t *decoded, int pass, int index, const uint8_t *erasures, int erasure_count,
                       const dnd_word_result_t *result) {
  decoded->word_state[pass][index] = result->accept ? DND_WORD_ACCEPTED : DND_WORD_FAILED;
  decoded->word_erasures[pass][index] = (uint8_t)erasure_count;
  decoded->word_errors[pass][index] = (uint8_t)result->errors;
  decoded->word_reg_length[pass][index] = (uint8_t)result->reg_length;
  if (!result->accept) return;

  // Merge the fixes and the erasures into one ascending list of errata
  uint8_t marked[DND_MAX_DIM];
  uint8_t *errata = decoded->errata_pos[pass][index];
  int count = 0;
  memset(marked, 0, sizeof(marked));
  for (int fix = 0; fix < result->fix_count; fix++) marked[result->fix_pos[fix]] = 1;
  for (int erasure = 0; erasure < erasure_count; erasure++) marked[erasures[erasure]] = 1;
  for (int position = 0; position < DND_MAX_DIM; position++) {
    if (!marked[position]) continue;
    if (count == DND_MAX_PARITY) {
      fprintf(stderr, "dnd_model: accepted word with more than %d errata\n", DND_MAX_PARITY);
      exit(2);
    }
    errata[count++] = (uint8_t)position;
  }
  decoded->errata_count[pass][index] = (uint8_t)count;
}

void dnd_decode_block(const dnd_geometry_t *geometry, const dnd_config_t *config,
                      const dnd_framed_t *framed, dnd_decoded_t *decoded) {
  const int rows = geometry->rows;
  const int cols = geometry->cols;
  uint8_t lost[DND_MAX_DIM];
  uint8_t failed_rows[DND_MAX_DIM];
  uint8_t failed_cols[DND_MAX_DIM];
  int failed_row_count = 0;
  int failed_col_count = 0;
  uint8_t word[DND_MAX_DIM];
  uint8_t syndromes[DND_MAX_PARITY];
  uint8_t erasures[DND_MAX_DIM];
  dnd_word_result_t result;
  uint8_t handoff_rows[DND_MAX_DIM];
  uint8_t handoff_cols[DND_MAX_DIM];

  memset(decoded, 0, sizeof(*decoded));
  memset(handoff_rows, 0, sizeof(handoff_rows));
  memset(handoff_cols, 0, sizeof(handoff_cols));
  memcpy(&decoded->corrected, &framed->stored, sizeof(dnd_matrix_t));
  memcpy(lost, framed->lost, sizeof(lost));

  // Build the row lists at the block's cutoff
  dnd_confidence_t confidence = config->confidence;
  dnd_confidence_resolve(geometry, &confidence);
  for (int row = 0; row < rows; row++) {
    dnd_row_list(geometry, framed, row, confidence.cutoff, &decoded->row_list[row]);
  }
  const dnd_failed_list_t *previous_list = NULL;

  // Keep every lost mark once more rows are lost than the column code can restore
  int handoff_lost = 0;
  for (int row = 0; row < rows; row++) handoff_lost += lost[row] != 0;
  const int marks_kept = handoff_lost > geometry->col_parity;

  for (int pass = 1; pass <= config->passes; pass++) {
    const int policy = config->policy[pass - 1];
    const int row_pass = (pass % 2) == 1;

    for (int row = 0; row < rows; row++) decoded->pass_lost_rows[pass] += lost[row] != 0;

    if (row_pass) {
      int list_count = 0;
      int use_failed = 0;

      // Fix the erasure list of a later row pass
      if (pass > 1 && policy == DND_ERASE_FAILED && failed_col_count <= geometry->row_parity) {
        use_failed = 1;
        list_count = failed_col_count;
      }
      decoded->pass_erasure_lists[pass] = use_failed ? list_count : -1;

      int new_failed = 0;
      uint8_t new_failed_rows[DND_MAX_DIM];
      uint8_t row_failed_now[DND_MAX_DIM];
      memset(row_failed_now, 0, sizeof(row_failed_now));
      for (int row = 0; row < rows; row++) {
        uint8_t *bytes = decoded->corrected.byte[row];

        if (pass == 1) {
          dnd_word_syndromes(cols, geometry->row_parity, bytes, syndromes);
          if (lost[row] || !syndromes_zero(syndromes, geometry->row_parity)) {
            decoded->stats.rows_first_pass_errors++;
          }
        }

        // Lost rows fail without a decode
        if (lost[row]) {
          decoded->word_state[pass][row] = DND_WORD_LOST;
          new_failed_rows[new_failed++] = (uint8_t)row;
          continue;
        }

        int erasure_count = 0;
        int cut = 0;
        if (use_failed) {
          memcpy(erasures, failed_cols, (size_t)list_count);
          erasure_count = list_count;
        } else if (policy == DND_ERASE_FLAGS || policy == DND_ERASE_WEIGHTED) {
          erasure_count = dnd_row_erasures(geometry, &confidence, policy, &decoded->row_list[row], erasures);
          cut = dnd_row_cut(geometry, &confidence, policy, &decoded->row_list[row]);
        }
        memcpy(decoded->erasure_pos[pass][row], erasures, (size_t)erasure_count);

        dnd_word_decode_cut(cols, geometry->row_parity, cut, bytes, erasures, erasure_count, &result);
        trace_word(decoded, pass, row, erasures, erasure_count, &result);
        decoded->stats.erasures_used += erasure_count;
        if (result.accept) {
          for (int fix = 0; fix < result.fix_count; fix++) bytes[result.fix_pos[fix]] ^= result.fix_value[fix];
          decoded->stats.symbols_corrected += count_nonzero_fixes(&result);
        } else {
          new_failed_rows[new_failed++] = (uint8_t)row;
        }
      }
      memcpy(failed_rows, new_failed_rows, (size_t)new_failed);
      failed_row_count = new_failed;
      decoded->pass_failures[pass] = new_failed;

      // Rank the failures for the next column pass
      for (int index = 0; index < new_failed; index++) row_failed_now[new_failed_rows[index]] = 1;
      dnd_failed_list(geometry, row_failed_now, lost, framed->score, &decoded->failed_list[pass]);
      previous_list = &decoded->failed_list[pass];

      // Keep what failed at the hand-off for the bitmaps of a raw block
      if (pass == 1 && config->raw_mode) {
        for (int index = 0; index < new_failed; index++) handoff_rows[new_failed_rows[index]] = 1;
        for (int col = 0; col < cols; col++) {
          column_of(geometry, &decoded->corrected, col, word);
          dnd_word_syndromes(rows, geometry->col_parity, word, syndromes);
          handoff_cols[col] = !syndromes_zero(syndromes, geometry->col_parity);
        }
      }
    } else {
      int new_failed = 0;
      uint8_t new_failed_cols[DND_MAX_DIM];
      uint8_t chosen[DND_MAX_DIM];

      // Every column word of the pass takes the same erasures
      const int chosen_count = dnd_col_erasures(geometry, &confidence, policy, previous_list, failed_rows, chosen);
      const int cut = dnd_col_cut(geometry, &confidence, policy, previous_list);
      const int use_list = (policy == DND_ERASE_FAILED && failed_row_count <= geometry->col_parity) ||
                           policy == DND_ERASE_WEIGHTED;
      decoded->pass_erasure_lists[pass] = use_list ? chosen_count : -1;
      for (int col = 0; col < cols; col++) {
        int erasure_count = chosen_count;
        memcpy(erasures, chosen, (size_t)erasure_count);
        memcpy(decoded->erasure_pos[pass][col], erasures, (size_t)erasure_count);

        column_of(geometry, &decoded->corrected, col, word);
        dnd_word_decode_cut(rows, geometry->col_parity, cut, word, erasures, erasure_count, &result);
        trace_word(decoded, pass, col, erasures, erasure_count, &result);
        decoded->stats.erasures_used += erasure_count;
        if (result.accept) {
          for (int fix = 0; fix < result.fix_count; fix++) {
            decoded->corrected.byte[result.fix_pos[fix]][col] ^= result.fix_value[fix];
          }
          decoded->stats.symbols_corrected += count_nonzero_fixes(&result);
        } else {
          new_failed_cols[new_failed++] = (uint8_t)col;
        }
      }
      memcpy(failed_cols, new_failed_cols, (size_t)new_failed);
      failed_col_count = new_failed;
      decoded->pass_failures[pass] = new_failed;

      // Recovered enough columns to clear the lost marks
      if (!marks_kept && failed_col_count <= geometry->row_parity) memset(lost, 0, sizeof(lost));
    }
  }

  // Bitmaps of the delivered block, and in raw mode also what failed at the hand-off
  int lost_at_end = 0;
  for (int row = 0; row < rows; row++) {
    dnd_word_syndromes(cols, geometry->row_parity, decoded->corrected.byte[row], syndromes);
    const int failed = lost[row] || !syndromes_zero(syndromes, geometry->row_parity);
    decoded->row_failed[row] = (uint8_t)(failed || handoff_rows[row]);
    decoded->stats.rows_uncorrectable += failed;
    lost_at_end |= lost[row] != 0;
  }
  for (int col = 0; col < cols; col++) {
    column_of(geometry, &decoded->corrected, col, word);
    dnd_word_syndromes(rows, geometry->col_parity, word, syndromes);
    const int failed = lost_at_end || !syndromes_zero(syndromes, geometry->col_parity);
    decoded->col_failed[col] = (uint8_t)(failed || handoff_cols[col]);
    decoded->stats.cols_uncorrectable += failed;
  }
}

size_t dnd_delivered_bytes(const dnd_geometry_t *geometry, int raw_mode) {
  if (raw_mode) return (size_t)geometry->rows * (size_t)geometry->cols;
  return (size_t)dnd_data_rows(geometry) * (size_t)dnd_data_cols(geometry);
}

void dnd_delivered(const dnd_geometry_t *geometry, int raw_mode, const dnd_framed_t *framed,
                   const dnd_decoded_t *decoded, uint8_t *out) {
  size_t index = 0;
  if (raw_mode) {
    for (int row = 0; row < geometry->rows; row++) {
      for (int col = 0; col < geometry->cols; col++) out[index++] = framed->stored.byte[row][col];
    }
    return;
  }
  for (int row = 0; row < dnd_data_rows(geometry); row++) {
    for (int col = 0; col < dnd_data_cols(geometry); col++) out[index++] = decoded->corrected.byte[row][col];
  }
}

/* Positions that a byte reached, as received, for the raw comparison */
static uint8_t received_byte[DND_MAX_DIM * DND_MAX_DIM];
static uint8_t received_any[DND_MAX_DIM * DND_MAX_DIM];

int dnd_check_delivered(const dnd_geometry_t *geometry, int raw_mode, const uint8_t *sent,
                        const dnd_stream_t *stream, const uint8_t *written, const uint8_t *row_failed,
                        const uint8_t *col_failed, dnd_delivered_check_t *check) {
  const int rows = raw_mode ? geometry->rows : dnd_data_rows(geometry);
  const int cols = raw_mode ? geometry->cols : dnd_data_cols(geometry);
  const size_t positions = (size_t)geometry->rows * (size_t)geometry->cols;

  memset(check, 0, sizeof(*check));
  check->first_row = -1;
  check->first_col = -1;

  // Collect the byte received at each position
  if (raw_mode) {
    memset(received_any, 0, positions);
    for (int index = 0; index < stream->count; index++) {
      const int position = stream->beat[index].position;
      if (position < 0 || (size_t)position >= positions) continue;
      received_byte[position] = stream->beat[index].data;
      received_any[position] = 1;
    }
  }

  // Compare every written byte, and let a difference pass only in a failed row or column
  for (int row = 0; row < rows; row++) {
    for (int col = 0; col < cols; col++) {
      const int position = dnd_stream_index(geometry, row, col);
      const int got = written[row * cols + col];
      int expected = sent[position];
      if (raw_mode) expected = received_any[position] ? received_byte[position] : -1;
      if (got == expected) continue;
      check->bytes_differ++;
      if (row_failed[row] || col_failed[col]) continue;
      if (!check->unreported) {
        check->first_row = row;
        check->first_col = col;
        check->first_written = got;
        check->first_expected = expected;
      }
      check->unreported++;
    }
  }
  return check->unreported;
}

/* Summary line of the check, which the test runner looks for in the log of a known failure */
void dnd_delivered_summary(int blocks, int blocks_failed, long bytes_differ, long unreported) {
  if (blocks_failed || unreported) {
    printf("[delivered] %d blocks checked, %ld bytes differ, %d blocks FAILED with %ld bytes in rows and columns not "
           "marked failed\n",
           blocks, bytes_differ, blocks_failed, unreported);
  } else {
    printf("[delivered] %d blocks checked, %ld bytes differ, all in failed rows or columns\n", blocks, bytes_differ);
  }
  fflush(stdout);
}

/* Buffer words and their check bits */

int dnd_buffer_words(const dnd_geometry_t *geometry) {
  return (geometry->rows * geometry->cols + DND_WORD_BYTES - 1) / DND_WORD_BYTES;
}

static int bit_weight(unsigned value) {
  int weight = 0;
  for (; value; value >>= 1) weight += (int)(value & 1u);
  return weight;
}

static uint16_t code_column[DND_CODE_BITS];
static int16_t column_bit[1 << DND_CHECK_BITS];

/* Fill the columns: weight three values ascending, then weight five, then one per check bit */
static void columns_ready(void) {
  if (code_column[0]) return;
  int bit = 0;
  for (int weight = 3; weight <= 5; weight += 2) {
    for (unsigned value = 1; value < (1u << DND_CHECK_BITS) && bit < DND_DATA_BITS; value++) {
      if (bit_weight(value) == weight) code_column[bit++] = (uint16_t)value;
    }
  }
  for (int check = 0; check < DND_CHECK_BITS; check++) code_column[DND_DATA_BITS + check] = (uint16_t)(1u << check);
  for (int value = 0; value < (1 << DND_CHECK_BITS); value++) column_bit[value] = -1;
  for (int index = 0; index < DND_CODE_BITS; index++) column_bit[code_column[index]] = (int16_t)index;
}

uint16_t dnd_secded_column(int bit) {
  columns_ready();
  return bit >= 0 && bit < DND_CODE_BITS ? code_column[bit] : 0;
}

uint16_t dnd_secded_encode(const uint8_t *data) {
  uint16_t check = 0;
  columns_ready();
  for (int bit = 0; bit < DND_DATA_BITS; bit++) {
    if (data[bit / 8] >> (bit % 8) & 1) check ^= code_column[bit];
  }
  return check;
}

/* Memory of one block */

void dnd_memory_init(dnd_memory_t *memory, const dnd_framed_t *framed, const dnd_inject_t *inject) {
  memset(memory, 0, sizeof(*memory));
  if (!inject || !inject->enable) return;
  if (inject->word < 0 || inject->word >= DND_MAX_WORDS || !framed->word_written[inject->word]) return;

  // Flip one bit when both positions are equal
  dnd_memory_flip(memory, inject->word, inject->bit_a);
  if (inject->bit_b != inject->bit_a) dnd_memory_flip(memory, inject->word, inject->bit_b);
}

void dnd_memory_flip(dnd_memory_t *memory, int word, int bit) {
  if (word < 0 || word >= DND_MAX_WORDS || bit < 0 || bit >= DND_CODE_BITS) return;
  if (bit < DND_DATA_BITS) {
    memory->data_flip[word][bit / 8] ^= (uint8_t)(1u << (bit % 8));
  } else {
    memory->check_flip[word] ^= (uint16_t)(1u << (bit - DND_DATA_BITS));
  }
  memory->syndrome[word] ^= dnd_secded_column(bit);
}

int dnd_memory_read(const dnd_memory_t *memory, int word, uint8_t *data) {
  const uint16_t syndrome = memory->syndrome[word];
  int outcome = DND_READ_UNCORRECTABLE;
  int corrected_bit = -1;

  columns_ready();
  if (syndrome == 0) {
    outcome = DND_READ_INTACT;
  } else if (column_bit[syndrome] >= 0) {
    outcome = DND_READ_CORRECTED;
    corrected_bit = column_bit[syndrome];
  }
  if (!data) return outcome;
  memcpy(data, memory->data_flip[word], DND_WORD_BYTES);
  if (corrected_bit >= 0 && corrected_bit < DND_DATA_BITS) {
    data[corrected_bit / 8] ^= (uint8_t)(1u << (corrected_bit % 8));
  }
  return outcome;
}

static int any_set(const uint8_t *bytes) {
  for (int lane = 0; lane < DND_WORD_BYTES; lane++) {
    if (bytes[lane]) return 1;
  }
  return 0;
}

/* Read a word for the corrector or the drain, counting it and leaving its data flips in data */
static int count_read(dnd_memory_t *memory, int word, int corrector, dnd_memory_counts_t *counts, uint8_t *data) {
  const int outcome = dnd_memory_read(memory, word, data);
  if (outcome == DND_READ_CORRECTED) {
    counts->corrected++;
    if (corrector) counts->corrector_corrected++;
  } else if (outcome == DND_READ_UNCORRECTABLE) {
    counts->uncorrectable++;
    if (corrector) counts->corrector_uncorrectable++;
  }
  if (corrector) {
    counts->corrector_reads++;
  } else {
    counts->drain_reads++;
  }

  // Data that differs from the code's bytes breaks the syndrome invariants
  if (any_set(data)) counts->invariants_off = 1;
  return outcome;
}

/* Write back the word as read plus the fixes, which the model already holds, with fresh check bits */
static void write_back(dnd_memory_t *memory, int word, int outcome, const uint8_t *data) {
  memcpy(memory->data_flip[word], data, DND_WORD_BYTES);
  memory->check_flip[word] = 0;
  if (outcome == DND_READ_UNCORRECTABLE) {
    memory->syndrome[word] = DND_POISON;
    memory->poisoned[word] = 1;
  } else {
    memory->syndrome[word] = 0;
  }
}

/* Corrector reads of every accepted codeword with errata in passes 2 on */
static void corrector_reads(const dnd_geometry_t *geometry, const dnd_config_t *config, const dnd_decoded_t *decoded,
                            dnd_memory_t *memory, dnd_memory_counts_t *counts) {
  uint8_t data[DND_WORD_BYTES];
  int words[DND_MAX_PARITY];

  for (int pass = 2; pass <= config->passes; pass++) {
    const int row_pass = pass % 2 == 1;
    const int codewords = row_pass ? geometry->rows : geometry->cols;

    for (int index = 0; index < codewords; index++) {
      const int errata = decoded->errata_count[pass][index];
      int word_count = 0;
      if (decoded->word_state[pass][index] != DND_WORD_ACCEPTED) continue;

      // Read a word that holds two errata once
      for (int entry = 0; entry < errata; entry++) {
        const int position = decoded->errata_pos[pass][index][entry];
        const int address = row_pass ? dnd_stream_index(geometry, index, position)
                                     : dnd_stream_index(geometry, position, index);
        const int word = address / DND_WORD_BYTES;
        int seen = 0;
        for (int other = 0; other < word_count; other++) seen |= words[other] == word;
        if (!seen) words[word_count++] = word;
      }

      for (int entry = 0; entry < word_count; entry++) {
        const int outcome = count_read(memory, words[entry], 1, counts, data);
        if (!config->raw_mode) write_back(memory, words[entry], outcome, data);
      }
    }
  }
}

/* Output reads, flipping the delivered bytes of an uncorrectable read */
static void drain_reads(const dnd_geometry_t *geometry, const dnd_config_t *config, dnd_memory_t *memory,
                        dnd_memory_counts_t *counts, uint8_t *delivered) {
  const int cols = geometry->cols;
  const int data_cols = dnd_data_cols(geometry);
  const int bytes = geometry->rows * cols;
  uint8_t data[DND_WORD_BYTES];

  if (config->raw_mode) {
    for (int word = 0; word < dnd_buffer_words(geometry); word++) {
      count_read(memory, word, 0, counts, data);
      for (int lane = 0; lane < DND_WORD_BYTES && delivered; lane++) {
        const int address = word * DND_WORD_BYTES + lane;
        if (address < bytes) delivered[address] ^= data[lane];
      }
    }
    return;
  }

  // Read each data row's words, so a word shared by two rows is read twice
  for (int row = 0; row < dnd_data_rows(geometry); row++) {
    const int first = row * cols;
    const int last = row * cols + data_cols - 1;
    for (int word = first / DND_WORD_BYTES; word <= last / DND_WORD_BYTES; word++) {
      count_read(memory, word, 0, counts, data);
      for (int lane = 0; lane < DND_WORD_BYTES && delivered; lane++) {
        const int address = word * DND_WORD_BYTES + lane;
        if (address < first || address > last) continue;
        delivered[row * data_cols + address - first] ^= data[lane];
      }
    }
  }
}

void dnd_memory_block(const dnd_geometry_t *geometry, const dnd_config_t *config, const dnd_framed_t *framed,
                      const dnd_decoded_t *decoded, const dnd_upset_t *upset, int upset_count,
                      dnd_memory_t *memory, dnd_memory_counts_t *counts, uint8_t *delivered) {
  memset(counts, 0, sizeof(*counts));
  dnd_memory_init(memory, framed, &config->inject);
  for (int index = 0; index < upset_count; index++) dnd_memory_flip(memory, upset[index].word, upset[index].bit);

  // A stored word whose data flips the code cannot undo breaks the invariants, read or not
  for (int word = 0; word < dnd_buffer_words(geometry); word++) {
    if (any_set(memory->data_flip[word]) && dnd_memory_read(memory, word, NULL) == DND_READ_UNCORRECTABLE) {
      counts->invariants_off = 1;
    }
  }

  corrector_reads(geometry, config, decoded, memory, counts);
  drain_reads(geometry, config, memory, counts, delivered);
  counts->memory_error = counts->uncorrectable != 0;
}

/* Status record, byte k holds bits 8k+7..8k of the packed struct */

static void put_le(uint8_t *bytes, int offset, uint64_t value, int count) {
  for (int index = 0; index < count; index++) bytes[offset + index] = (uint8_t)(value >> (8 * index));
}

static uint64_t get_le(const uint8_t *bytes, int offset, int count) {
  uint64_t value = 0;
  for (int index = count - 1; index >= 0; index--) value = (value << 8) | bytes[offset + index];
  return value;
}

void dnd_record_pack(const dnd_record_t *record, uint8_t *bytes) {
  memset(bytes, 0, DND_RECORD_BYTES);
  put_le(bytes, 0, record->header, 8);
  put_le(bytes, 8, record->arrival_time, 8);
  put_le(bytes, 16, record->decode_time, 8);
  put_le(bytes, 24, record->drain_time, 8);
  memcpy(bytes + 32, record->row_failed, 32);
  memcpy(bytes + 64, record->col_failed, 32);
  put_le(bytes, 96, (uint64_t)record->stats.rows_first_pass_errors, 2);
  put_le(bytes, 98, (uint64_t)record->stats.rows_uncorrectable, 2);
  put_le(bytes, 100, (uint64_t)record->stats.cols_uncorrectable, 2);
  put_le(bytes, 102, (uint64_t)record->stats.symbols_corrected, 2);
  put_le(bytes, 104, (uint64_t)record->stats.erasures_used, 2);
  bytes[106] = record->passes;
  bytes[107] = record->mode;
  put_le(bytes, 108, record->flags, 2);
  bytes[110] = record->stream;
  bytes[111] = record->rows_received;
  put_le(bytes, 112, record->memory_corrected, 2);
  put_le(bytes, 114, record->memory_uncorrectable, 2);
  put_le(bytes, 116, record->policy, 4);
  put_le(bytes, 120, record->confidence, 4);
}

void dnd_record_unpack(const uint8_t *bytes, dnd_record_t *record) {
  memset(record, 0, sizeof(*record));
  record->header = get_le(bytes, 0, 8);
  record->arrival_time = get_le(bytes, 8, 8);
  record->decode_time = get_le(bytes, 16, 8);
  record->drain_time = get_le(bytes, 24, 8);
  memcpy(record->row_failed, bytes + 32, 32);
  memcpy(record->col_failed, bytes + 64, 32);
  record->stats.rows_first_pass_errors = (int)get_le(bytes, 96, 2);
  record->stats.rows_uncorrectable = (int)get_le(bytes, 98, 2);
  record->stats.cols_uncorrectable = (int)get_le(bytes, 100, 2);
  record->stats.symbols_corrected = (int)get_le(bytes, 102, 2);
  record->stats.erasures_used = (int)get_le(bytes, 104, 2);
  record->passes = bytes[106];
  record->mode = bytes[107];
  record->flags = (uint16_t)get_le(bytes, 108, 2);
  record->stream = bytes[110];
  record->rows_received = bytes[111];
  record->memory_corrected = (uint16_t)get_le(bytes, 112, 2);
  record->memory_uncorrectable = (uint16_t)get_le(bytes, 114, 2);
  record->policy = (uint32_t)get_le(bytes, 116, 4);
  record->confidence = (uint32_t)get_le(bytes, 120, 4);
}

/* Whole-block behaviour */

void dnd_system_init(dnd_system_t *system, const dnd_geometry_t *geometry,
                     const uint32_t *latency, uint32_t handoff_delay) {
  memset(system, 0, sizeof(*system));
  system->geometry = *geometry;
  for (int passes = 0; passes <= DND_MAX_PASSES; passes++) system->latency[passes] = latency[passes];
  system->handoff_delay = handoff_delay;
  system->drop_return_cycle = UINT64_MAX;
  dnd_system_engines(system, DND_MAX_ENGINES);
  dnd_config_reset(&system->active, geometry);
}

void dnd_system_engines(dnd_system_t *system, int engines) {
  if (engines < 1 || engines > DND_MAX_ENGINES) {
    fprintf(stderr, "dnd_model: %d engines, the build has 1 or 2\n", engines);
    exit(2);
  }
  system->engines = engines;
  system->banks = engines + 1;
}

/* Engines */

int dnd_system_preferred_engine(const dnd_system_t *system) {
  if (system->engines == 1 || !system->have_kept) return 0;
  return 1 - system->kept_engine;
}

uint64_t dnd_system_engine_complete(const dnd_system_t *system, int engine) {
  if (engine < 0 || engine >= system->engines || !system->engine_used[engine]) return 0;
  return system->engine_complete[engine];
}

/* A missing second engine is always free soon and never free */
static int engine_done_by(const dnd_system_t *system, int engine, uint64_t cycle) {
  if (engine >= system->engines) return 0;
  return dnd_system_engine_complete(system, engine) <= cycle;
}

static int engine_done_soon(const dnd_system_t *system, int engine, uint64_t tlast) {
  const uint64_t reserve = (uint64_t)system->geometry.rows * (uint64_t)system->geometry.cols + 1;
  if (engine >= system->engines) return 1;
  return dnd_system_engine_complete(system, engine) <= tlast + reserve;
}

int dnd_system_engine_choice(const dnd_system_t *system, uint64_t tlast, int *busy) {
  const int preferred = dnd_system_preferred_engine(system);
  const int other = 1 - preferred;
  int engine = -1;
  int cause = DND_BUSY_NONE;

  // Hand-off of the last kept block at T + D0, then the preferred engine, then the other one
  if (system->have_kept && system->kept_handoff > tlast) {
    cause = DND_BUSY_HANDOFF;
  } else if (engine_done_by(system, preferred, tlast + 1) && engine_done_soon(system, other, tlast)) {
    engine = preferred;
  } else if (engine_done_by(system, other, tlast + 1) && engine_done_soon(system, preferred, tlast)) {
    engine = other;
  } else if (engine_done_by(system, preferred, tlast + 1) || engine_done_by(system, other, tlast + 1)) {
    cause = DND_BUSY_RESERVE;
  } else {
    cause = DND_BUSY_ENGINES;
  }
  if (busy) *busy = cause;
  return engine;
}

int dnd_system_bank_choice(const dnd_system_t *system, uint64_t arrival) {
  for (int bank = 0; bank < system->banks; bank++) {
    if (system->bank_free_at[bank] <= arrival) return bank;
  }
  return -1;
}

/* Make a configuration active, with every changed ring pending until the output reaches it */
void dnd_system_config(dnd_system_t *system, const dnd_config_t *config) {
  for (int stream = 0; stream < system->geometry.streams; stream++) {
    const dnd_ring_t *now = &system->active.ring[stream];
    const dnd_ring_t *next = &config->ring[stream];
    dnd_ring_state_t *ring = &system->ring[stream];
    if (now->base == next->base && now->slots == next->slots && now->stride == next->stride) continue;

    // Replace an uncaptured change, or end it with a ring that has no slots
    ring->change_pending = next->slots != 0;
    ring->change_captured = 0;
    ring->change_id++;
  }
  system->active = *config;
  dnd_confidence_resolve(&system->geometry, &system->active.confidence);
}

void dnd_system_header(dnd_system_t *system, uint64_t cycle, uint64_t value) {
  if (system->header_count == DND_MAX_HEADERS) {
    memmove(&system->header[0], &system->header[1], (DND_MAX_HEADERS - 1) * sizeof(dnd_header_event_t));
    system->header_count--;
  }
  system->header[system->header_count].cycle = cycle;
  system->header[system->header_count].value = value;
  system->header_count++;
}

void dnd_system_consumer(dnd_system_t *system, int stream, uint32_t consumer) {
  dnd_ring_state_t *ring = &system->ring[stream];
  if (ring->ring_switch) return;
  if (ring->ring_valid && consumer >= ring->ring.slots) return;
  ring->consumer = consumer;
}

/* Queue a consumer write, which the output takes in the cycle after its access phase */
int dnd_system_consumer_at(dnd_system_t *system, int stream, uint32_t consumer, uint64_t access_cycle) {
  if (system->consumer_writes == DND_MAX_CONSUMER_WRITES) return 0;
  dnd_consumer_write_t *write = &system->consumer_write[system->consumer_writes++];
  write->cycle = access_cycle + 1;
  write->stream = stream;
  write->value = consumer;
  return 1;
}

/* Apply the queued consumer writes that the output has taken before the given cycle */
void dnd_system_consumer_before(dnd_system_t *system, uint64_t cycle) {
  int kept = 0;
  for (int index = 0; index < system->consumer_writes; index++) {
    const dnd_consumer_write_t write = system->consumer_write[index];
    if (write.cycle < cycle) {
      dnd_system_consumer(system, write.stream, write.value);
    } else {
      system->consumer_write[kept++] = write;
    }
  }
  system->consumer_writes = kept;
}

/* A clear before the output has made the switch does nothing */
void dnd_system_switch_clear(dnd_system_t *system, int stream) {
  dnd_ring_state_t *ring = &system->ring[stream];
  if (!ring->switch_status) return;
  ring->ring_switch = 0;
  ring->switch_status = 0;
}

/* A buffer returns to the pool once its record has landed and it has been cleared */
void dnd_system_buffer_free(dnd_system_t *system, int buffer, uint64_t cycle) {
  if (buffer >= 0 && buffer < DND_BUFFERS) system->buffer_free_at[buffer] = cycle;
}

/* A drop record without a buffer leaves the output queue when its response returns */
void dnd_system_drop_returned(dnd_system_t *system, uint64_t cycle) {
  if (system->drops_waiting > 0) system->drops_waiting--;
  system->drop_return_cycle = cycle;
}

static int ring_equal(const dnd_ring_t *a, const dnd_ring_t *b) {
  return a->base == b->base && a->slots == b->slots && a->stride == b->stride;
}

static int policy_legal(int pass, int policy) {
  if (policy == DND_ERASE_NONE || policy == DND_ERASE_WEIGHTED) return 1;
  if (pass == 1) return policy == DND_ERASE_FLAGS;
  if (pass % 2 == 0) return policy == DND_ERASE_FAILED;
  return policy == DND_ERASE_FLAGS || policy == DND_ERASE_FAILED;
}

/* COMMIT_STATUS that a commit of this shadow copy would leave, zero if it takes effect */
uint32_t dnd_commit_check(const dnd_system_t *system, const dnd_config_t *config) {
  const uint64_t min_stride = dnd_min_slot_stride(&system->geometry);
  uint32_t status = 0;

  if (config->passes < 1 || config->passes > dnd_max_passes(system->engines)) status |= DND_COMMIT_PASSES;
  for (int pass = 1; pass <= DND_MAX_PASSES; pass++) {
    if (!policy_legal(pass, config->policy[pass - 1])) status |= DND_COMMIT_POLICY;
  }
  dnd_confidence_t confidence_value = config->confidence;
  dnd_confidence_resolve(&system->geometry, &confidence_value);
  const dnd_confidence_t *confidence = &confidence_value;
  if (confidence->cutoff < 0 || confidence->cutoff > DND_MAX_RANK || confidence->row_limit < 0 ||
      confidence->row_limit > system->geometry.row_parity || confidence->col_limit < 0 ||
      confidence->col_limit > system->geometry.col_parity) {
    status |= DND_COMMIT_CONFIDENCE;
  }
  for (int stream = 0; stream < system->geometry.streams; stream++) {
    const dnd_ring_t *ring = &config->ring[stream];
    const dnd_ring_state_t *state = &system->ring[stream];
    if (ring->slots != 0 && (ring->base % DND_RECORD_ALIGN != 0 || ring->stride % DND_RECORD_ALIGN != 0 ||
                             ring->stride < min_stride)) {
      status |= 1u << (DND_COMMIT_LAYOUT_SHIFT + stream);
    }
    if (!ring_equal(ring, &system->active.ring[stream]) &&
        ((state->change_pending && state->change_captured) || state->switch_status)) {
      status |= 1u << (DND_COMMIT_SWITCH_SHIFT + stream);
    }
  }
  return status;
}

/* Check a commit, and make it active with every changed ring pending */
uint32_t dnd_system_commit(dnd_system_t *system, const dnd_config_t *config) {
  const uint32_t status = dnd_commit_check(system, config);
  if (status == 0) dnd_system_config(system, config);
  return status;
}

static uint32_t add_saturated(uint32_t count, uint32_t value) {
  return value > UINT32_MAX - count ? UINT32_MAX : count + value;
}

/* The output is done with this block, so its ring change and memory counts are visible in the registers */
void dnd_system_output(dnd_system_t *system, dnd_expected_t *expected) {
  dnd_ring_state_t *ring = &system->ring[expected->stream];
  if (expected->carries_change && ring->change_pending && expected->change_id == ring->change_id) {
    ring->change_pending = 0;
    ring->change_captured = 0;
  }
  if (expected->ring_change == DND_RING_SWITCHED) {
    ring->switch_status = 1;
    ring->switch_rises++;
  }

  // Add the memory counts once, only the corrector's for a block that the output never read
  if (expected->memory_added) return;
  expected->memory_added = 1;
  const uint32_t corrected = expected->ring_full ? expected->memory.corrector_corrected : expected->memory.corrected;
  const uint32_t uncorrectable =
      expected->ring_full ? expected->memory.corrector_uncorrectable : expected->memory.uncorrectable;
  system->count_memory_corrected = add_saturated(system->count_memory_corrected, corrected);
  system->count_memory_uncorrectable = add_saturated(system->count_memory_uncorrectable, uncorrectable);
  if (corrected) system->memory_corrected_raises++;
  if (uncorrectable) system->memory_uncorrectable_raises++;
}

static void stats_add(dnd_system_t *system, int stream, const dnd_block_stats_t *block) {
  dnd_stream_stats_t *stats = &system->stats[stream];
  uint32_t value[DND_MODEL_STAT_COUNT] = {
      (uint32_t)block->rows_first_pass_errors, (uint32_t)block->rows_uncorrectable,
      (uint32_t)block->cols_uncorrectable, (uint32_t)block->symbols_corrected,
      (uint32_t)block->erasures_used};

  for (int count = 0; count < DND_MODEL_STAT_COUNT; count++) {
    uint32_t before = stats->window[count];
    uint32_t evicted = stats->fill == DND_WINDOW_BLOCKS ? stats->history[stats->next][count] : 0;

    stats->total[count] += value[count];
    stats->window[count] = before - evicted + value[count];
    stats->history[stats->next][count] = value[count];
    if (before <= system->active.threshold[count] && stats->window[count] > system->active.threshold[count]) {
      stats->crossings[count]++;
    }
  }
  stats->next = (stats->next + 1) % DND_WINDOW_BLOCKS;
  if (stats->fill < DND_WINDOW_BLOCKS) stats->fill++;
}

static void bitmap_pack(const uint8_t *flags, int count, uint8_t *bitmap) {
  memset(bitmap, 0, DND_MAX_DIM / 8);
  for (int index = 0; index < count; index++) {
    if (flags[index]) bitmap[index / 8] |= (uint8_t)(1u << (index % 8));
  }
}

static dnd_framed_t model_framed;
static dnd_decoded_t model_decoded;
static dnd_memory_t model_memory;

/* Pair the header, admit the block and take its ring slot */
void dnd_system_start(dnd_system_t *system, uint64_t arrival, dnd_expected_t *expected) {
  const dnd_geometry_t *geometry = &system->geometry;
  const dnd_config_t *config = &system->active;
  dnd_record_t *record = &expected->record;
  int candidates = 0;
  uint64_t header = 0;

  memset(expected, 0, sizeof(*expected));
  expected->id = (int)system->blocks++;
  expected->bank = -1;
  expected->engine = -1;
  expected->config = *config;

  // Take the newest header up to and including the first beat
  int kept = 0;
  for (int index = 0; index < system->header_count; index++) {
    if (system->header[index].cycle <= arrival) {
      header = system->header[index].value;
      candidates++;
    } else {
      system->header[kept++] = system->header[index];
    }
  }
  system->header_count = kept;
  if (candidates > 1) {
    expected->stale_headers = candidates - 1;
    system->count_stale_header += (uint32_t)(candidates - 1);
  }

  int stream_tag = (int)(header >> 56);
  expected->stream = stream_tag;
  if (!config->enable) {
    expected->outcome = DND_OUTCOME_DISCARDED_DISABLED;
    system->count_disabled++;
    return;
  }
  if (candidates == 0) {
    expected->outcome = DND_OUTCOME_DROPPED_NO_HEADER;
    system->count_no_header++;
    return;
  }
  if (stream_tag >= geometry->streams || config->ring[stream_tag].slots == 0) {
    expected->outcome = DND_OUTCOME_DROPPED_BAD_STREAM;
    system->count_bad_stream++;
    return;
  }

  record->header = header;
  record->arrival_time = arrival;
  record->stream = (uint8_t)stream_tag;
  record->passes = (uint8_t)config->passes;
  record->mode = (uint8_t)(config->raw_mode ? 1 : 0);
  record->policy = dnd_policy_word(config);
  record->confidence = dnd_confidence_word(geometry, &config->confidence);
  if (candidates > 1) record->flags |= DND_FLAG_MULTI_HEADER;

  // Take a buffer, then bind a syndrome bank, each held until its release time is known
  expected->buffer = -1;
  for (int index = 0; index < DND_BUFFERS && expected->buffer < 0; index++) {
    uint64_t free_at = system->buffer_free_at[index];
    if (free_at != UINT64_MAX && free_at + 16 > arrival && free_at < arrival + 16) system->near_calls++;
    if (free_at <= arrival) expected->buffer = index;
  }
  expected->bank = dnd_system_bank_choice(system, arrival);
  if (expected->buffer < 0) {
    system->count_no_buffer++;
    record->flags |= (uint16_t)(DND_FLAG_DROPPED | (DND_DROP_NO_BUFFER << DND_FLAG_DROP_REASON_SHIFT));
    expected->outcome = DND_OUTCOME_DROP_RECORD;
    expected->bank = -1;
  } else if (expected->bank < 0) {
    expected->buffer = -1;
    system->count_no_bank++;
    record->flags |= (uint16_t)(DND_FLAG_DROPPED | (DND_DROP_NO_BANK << DND_FLAG_DROP_REASON_SHIFT));
    expected->outcome = DND_OUTCOME_DROP_RECORD;
  } else {
    system->bank_free_at[expected->bank] = UINT64_MAX;
    system->buffer_free_at[expected->buffer] = UINT64_MAX;
    expected->outcome = DND_OUTCOME_DECODED;
    expected->open = 1;
  }

  // Refuse a drop record when twelve are waiting, counting one that leaves in this cycle
  if (expected->outcome == DND_OUTCOME_DROP_RECORD) {
    const int waiting = system->drops_waiting + (system->drop_return_cycle == arrival ? 1 : 0);
    if (waiting >= DND_DROP_QUEUE) {
      expected->outcome = DND_OUTCOME_DROPPED_QUEUE_FULL;
      system->count_queue_full++;
      return;
    }
    system->drops_waiting++;
    expected->ready = arrival + 1;
  }

  // Carry a pending ring change to the output
  dnd_ring_state_t *ring = &system->ring[stream_tag];
  if (ring->change_pending) {
    expected->carries_change = 1;
    expected->change_id = ring->change_id;
    ring->change_captured = 1;
  }
}

/* Frame the block, choose its engine or drop it, and decode */
void dnd_system_end(dnd_system_t *system, const dnd_stream_t *stream, uint64_t tlast,
                    dnd_expected_t *expected) {
  const dnd_geometry_t *geometry = &system->geometry;
  const dnd_config_t *config = &expected->config;
  dnd_record_t *record = &expected->record;

  dnd_frame(geometry, stream, &model_framed);
  if (model_framed.over_length) system->count_over_length++;
  if (!expected->open) return;
  expected->open = 0;

  // Drop for ENGINE_BUSY, holding the bank through T + D0
  const int engine = dnd_system_engine_choice(system, tlast, &expected->busy);
  if (engine < 0) {
    system->count_engine_busy++;
    system->bank_free_at[expected->bank] = tlast + system->handoff_delay + 1;
    record->flags |= (uint16_t)(DND_FLAG_DROPPED | (DND_DROP_ENGINE_BUSY << DND_FLAG_DROP_REASON_SHIFT));
    expected->outcome = DND_OUTCOME_DROP_RECORD;
    expected->ready = tlast + system->handoff_delay;
    return;
  }
  const uint64_t decode_complete = tlast + system->latency[config->passes];
  expected->engine = engine;
  system->have_kept = 1;
  system->kept_engine = engine;
  system->kept_handoff = tlast + system->handoff_delay;
  system->engine_used[engine] = 1;
  system->engine_complete[engine] = decode_complete;
  system->bank_free_at[expected->bank] = decode_complete + 1;
  expected->ready = decode_complete;

  // Predict the record and the delivered bytes
  dnd_decode_block(geometry, config, &model_framed, &model_decoded);
  record->decode_time = decode_complete;
  bitmap_pack(model_decoded.row_failed, geometry->rows, record->row_failed);
  bitmap_pack(model_decoded.col_failed, geometry->cols, record->col_failed);
  record->stats = model_decoded.stats;
  record->rows_received = (uint8_t)model_framed.rows_received;
  if (model_framed.any_lost) record->flags |= DND_FLAG_LOST_ROWS;
  if (model_framed.over_length) record->flags |= DND_FLAG_OVER_LENGTH;
  expected->data_bytes = dnd_delivered_bytes(geometry, config->raw_mode);
  expected->data = (uint8_t *)malloc(expected->data_bytes);
  if (!expected->data) {
    fprintf(stderr, "dnd_model: out of memory\n");
    exit(2);
  }
  dnd_delivered(geometry, config->raw_mode, &model_framed, &model_decoded, expected->data);

  // Replay the buffer reads with the block's injection and upsets
  if (expected->upset_count < 0 || expected->upset_count > DND_MAX_UPSETS) {
    fprintf(stderr, "dnd_model: %d upsets for one block, at most %d\n", expected->upset_count, DND_MAX_UPSETS);
    exit(2);
  }
  dnd_memory_block(geometry, config, &model_framed, &model_decoded, expected->upset, expected->upset_count,
                   &model_memory, &expected->memory, expected->data);
  record->memory_corrected = (uint16_t)expected->memory.corrected;
  record->memory_uncorrectable = (uint16_t)expected->memory.uncorrectable;
  if (expected->memory.memory_error) record->flags |= DND_FLAG_MEMORY_ERROR;
}

static int ring_full(const dnd_ring_state_t *ring, uint32_t consumer) {
  return (ring->producer + 1) % ring->ring.slots == consumer;
}

/* The output has finished a block when the response to its record is accepted */
void dnd_system_output_finished(dnd_system_t *system, uint64_t cycle) {
  system->output_finished = cycle;
  system->output_finished_valid = 1;
}

/* Cycle of the ring-full check, from the block's ready cycle and the finish of the block before it */
uint64_t dnd_system_reach_cycle(const dnd_system_t *system, const dnd_expected_t *expected) {
  uint64_t start = expected->ready;
  if (system->output_finished_valid && system->output_finished > start) start = system->output_finished;
  return start + DND_OUTPUT_DELAY;
}

/* Give the block the next slot of its ring */
static void take_slot(dnd_system_t *system, dnd_expected_t *expected) {
  dnd_ring_state_t *ring = &system->ring[expected->stream];
  expected->slot = ring->producer;
  expected->slot_address = ring->ring.base + (uint64_t)ring->producer * ring->ring.stride;
  ring->producer = (ring->producer + 1) % ring->ring.slots;
  if (expected->outcome == DND_OUTCOME_DECODED) stats_add(system, expected->stream, &expected->record.stats);
}

/* The block reaches the output in the given cycle: apply its ring change and make the ring-full check */
int dnd_system_reach(dnd_system_t *system, dnd_expected_t *expected, uint64_t cycle) {
  const int stream = expected->stream;
  const dnd_config_t *config = &expected->config;
  dnd_ring_state_t *ring = &system->ring[stream];

  expected->check_cycle = cycle;

  // Count the writes of the stream that reach the output in the cycle before the check
  for (int index = 0; index < system->consumer_writes; index++) {
    const dnd_consumer_write_t *write = &system->consumer_write[index];
    if (write->stream == stream && write->cycle + 1 == cycle) expected->writes_last_seen++;
  }

  // Apply the writes that reach the output before the check
  dnd_system_consumer_before(system, cycle);

  // Adopt or switch to the carried ring
  if (!ring->ring_valid || (expected->carries_change && !ring_equal(&ring->ring, &config->ring[stream]))) {
    expected->ring_change = ring->ring_valid ? DND_RING_SWITCHED : DND_RING_ADOPTED;
    if (ring->ring_valid) {
      ring->old_producer = ring->producer;
      ring->ring_switch = 1;
      expected->record.flags |= DND_FLAG_RING_SWITCH;
    }
    ring->ring = config->ring[stream];
    ring->ring_valid = 1;
    ring->producer = 0;
    ring->consumer = 0;
  }

  // A discarded block is finished in the cycle of its check
  if (ring_full(ring, ring->consumer)) {
    expected->ring_full = 1;
    system->count_ring_full++;
    dnd_system_output_finished(system, cycle);
    return DND_REACH_DISCARD;
  }
  take_slot(system, expected);
  return DND_REACH_RECORD;
}

/* A block on its own, which reaches an idle output as soon as it is ready */
void dnd_system_block(dnd_system_t *system, const dnd_stream_t *stream, uint64_t arrival,
                      uint64_t tlast, dnd_expected_t *expected) {
  dnd_system_start(system, arrival, expected);
  dnd_system_end(system, stream, tlast, expected);
  if (expected->outcome == DND_OUTCOME_DECODED || expected->outcome == DND_OUTCOME_DROP_RECORD) {
    dnd_system_reach(system, expected, expected->ready + DND_OUTPUT_DELAY);
  }
}

void dnd_expected_free(dnd_expected_t *expected) {
  free(expected->data);
  expected->data = NULL;
}

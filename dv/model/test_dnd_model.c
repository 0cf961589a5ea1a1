/* Block reference model self-test */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dnd_model.h"

static int passed;
static int failed;

static void check(int condition, const char *name) {
  if (condition) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s\n", name);
  }
}

static const dnd_geometry_t *geo = &dnd_geometry_default;
static dnd_matrix_t block;
static dnd_framed_t framed;
static dnd_decoded_t decoded;

/* Independent errors-and-erasures decoder for the cross-check */

static uint8_t slow_mul(uint8_t a, uint8_t b) {
  unsigned product = 0;
  for (int bit = 0; bit < 8; bit++) {
    if (b & (1u << bit)) product ^= (unsigned)a << bit;
  }
  for (int bit = 14; bit >= 8; bit--) {
    if (product & (1u << bit)) product ^= 0x11du << (bit - 8);
  }
  return (uint8_t)product;
}

static uint8_t slow_pow(int power) {
  static uint8_t table[255];
  if (table[0] == 0) {
    uint8_t value = 1;
    for (int index = 0; index < 255; index++) {
      table[index] = value;
      value = slow_mul(value, 2);
    }
  }
  power %= 255;
  if (power < 0) power += 255;
  return table[power];
}

static uint8_t slow_inv(uint8_t a) {
  for (int candidate = 1; candidate < 256; candidate++) {
    if (slow_mul(a, (uint8_t)candidate) == 1) return (uint8_t)candidate;
  }
  return 0;
}

static uint8_t slow_eval(const uint8_t *poly, int degree, uint8_t x) {
  uint8_t sum = 0;
  for (int index = degree; index >= 0; index--) sum = slow_mul(sum, x) ^ poly[index];
  return sum;
}

// Syndromes at alpha^0 upward
static void slow_syndromes(int n, int parity, const uint8_t *word, uint8_t *syndromes) {
  for (int j = 0; j < parity; j++) {
    uint8_t sum = 0;
    for (int position = 0; position < n; position++) sum = slow_mul(sum, slow_pow(j)) ^ word[position];
    syndromes[j] = sum;
  }
}

static int independent_decode(int n, int parity, const uint8_t *word, const uint8_t *erasure_pos,
                              int erasure_count, uint8_t *fixed) {
  enum { SIZE = 2 * DND_MAX_PARITY + 2 };
  uint8_t syndromes[DND_MAX_PARITY];
  uint8_t lambda[SIZE];
  uint8_t previous[SIZE];
  uint8_t scratch[SIZE];
  int length = erasure_count;

  slow_syndromes(n, parity, word, syndromes);

  // Erasure locator, then Berlekamp-Massey
  memset(lambda, 0, sizeof(lambda));
  lambda[0] = 1;
  for (int index = 0; index < erasure_count; index++) {
    uint8_t locator = slow_pow(n - 1 - erasure_pos[index]);
    for (int degree = index + 1; degree > 0; degree--) lambda[degree] ^= slow_mul(lambda[degree - 1], locator);
  }
  memcpy(previous, lambda, sizeof(lambda));
  for (int step = erasure_count + 1; step <= parity; step++) {
    uint8_t discrepancy = 0;
    for (int index = 0; index < step; index++) discrepancy ^= slow_mul(lambda[index], syndromes[step - 1 - index]);
    if (discrepancy != 0) {
      memcpy(scratch, lambda, sizeof(lambda));
      for (int index = 1; index < SIZE; index++) lambda[index] ^= slow_mul(discrepancy, previous[index - 1]);
      if (2 * length <= step - 1 + erasure_count) {
        uint8_t inverse = slow_inv(discrepancy);
        for (int index = 0; index < SIZE; index++) previous[index] = slow_mul(scratch[index], inverse);
        length = step - length + erasure_count;
        continue;
      }
    }
    memmove(previous + 1, previous, SIZE - 1);
    previous[0] = 0;
  }

  // Register-length acceptance
  int degree = 0;
  for (int index = 0; index < SIZE; index++) {
    if (lambda[index]) degree = index;
  }
  if (degree != length || 2 * length - erasure_count > parity) return 0;
  int roots = 0;
  int root_pos[SIZE];
  for (int position = 0; position < n; position++) {
    if (slow_eval(lambda, degree, slow_pow(-(n - 1 - position))) == 0) {
      if (roots < SIZE) root_pos[roots] = position;
      roots++;
    }
  }
  if (roots != length) return 0;

  // Forney, first root alpha^0
  uint8_t omega[SIZE];
  uint8_t derivative[SIZE];
  memset(omega, 0, sizeof(omega));
  memset(derivative, 0, sizeof(derivative));
  for (int index = 0; index < parity; index++) {
    for (int term = 0; term <= index && term <= degree; term++) omega[index] ^= slow_mul(syndromes[index - term], lambda[term]);
  }
  for (int index = 1; index <= degree; index += 2) derivative[index - 1] = lambda[index];
  memcpy(fixed, word, (size_t)n);
  for (int root = 0; root < roots; root++) {
    uint8_t locator = slow_pow(n - 1 - root_pos[root]);
    uint8_t inverse_locator = slow_inv(locator);
    uint8_t denominator = slow_eval(derivative, degree, inverse_locator);
    if (denominator == 0) return 0;
    uint8_t value = slow_mul(slow_mul(locator, slow_eval(omega, parity - 1, inverse_locator)), slow_inv(denominator));
    fixed[root_pos[root]] ^= value;
  }
  return 1;
}

/* Single codewords */

static void test_words(void) {
  uint64_t seed = 11;
  const int sizes[2][2] = {{182, 10}, {208, 16}};
  int round_trips = 0;
  int beyond = 0;
  int mismatches = 0;

  printf("codeword round trips\n");
  for (int kind = 0; kind < 2; kind++) {
    const int n = sizes[kind][0];
    const int parity = sizes[kind][1];
    for (int trial = 0; trial < 1500; trial++) {
      uint8_t data[DND_MAX_DIM];
      uint8_t word[DND_MAX_DIM];
      uint8_t received[DND_MAX_DIM];
      uint8_t syndromes[DND_MAX_PARITY];
      uint8_t erasures[DND_MAX_PARITY];
      uint8_t used[DND_MAX_DIM];
      dnd_word_result_t result;

      for (int index = 0; index < n - parity; index++) data[index] = (uint8_t)dnd_random(&seed);
      dnd_word_encode(n, n - parity, data, word);
      dnd_word_syndromes(n, parity, word, syndromes);
      if (trial == 0) {
        int zero = 1;
        for (int j = 0; j < parity; j++) zero &= syndromes[j] == 0;
        check(zero, "encoded word has zero syndromes");
      }

      // Pick errors and erasures, sometimes past capacity
      int erasure_count = (int)(dnd_random(&seed) % (parity + 1));
      int error_limit = parity + 3 - erasure_count;
      int error_count = (int)(dnd_random(&seed) % (error_limit / 2 + 1));
      memcpy(received, word, (size_t)n);
      memset(used, 0, sizeof(used));
      for (int index = 0; index < erasure_count; index++) {
        int position;
        do position = (int)(dnd_random(&seed) % n); while (used[position]);
        used[position] = 1;
        erasures[index] = (uint8_t)position;
        if (dnd_random(&seed) & 1) received[position] ^= (uint8_t)(1 + dnd_random(&seed) % 255);
      }
      for (int index = 0; index < error_count; index++) {
        int position;
        do position = (int)(dnd_random(&seed) % n); while (used[position]);
        used[position] = 1;
        received[position] ^= (uint8_t)(1 + dnd_random(&seed) % 255);
      }

      dnd_word_decode(n, parity, received, erasures, erasure_count, &result);
      {
        uint8_t other[DND_MAX_DIM];
        uint8_t mine[DND_MAX_DIM];
        int other_accept = independent_decode(n, parity, received, erasures, erasure_count, other);
        memcpy(mine, received, (size_t)n);
        for (int fix = 0; fix < result.fix_count; fix++) mine[result.fix_pos[fix]] ^= result.fix_value[fix];
        if (other_accept != result.accept || (other_accept && memcmp(other, mine, (size_t)n) != 0)) {
          mismatches++;
          if (mismatches <= 5) {
            printf("  codec and independent decoder differ: n=%d e=%d f=%d codec %d independent %d\n", n,
                   error_count, erasure_count, result.accept, other_accept);
          }
        }
      }
      if (result.accept) {
        for (int fix = 0; fix < result.fix_count; fix++) received[result.fix_pos[fix]] ^= result.fix_value[fix];
      }
      if (2 * error_count + erasure_count <= parity) {
        round_trips++;
        if (!result.accept || memcmp(received, word, (size_t)n) != 0 || result.errors > error_count) {
          check(0, "word within capacity decodes to the sent word");
          printf("  n=%d e=%d f=%d accept=%d Lr=%d\n", n, error_count, erasure_count, result.accept,
                 result.reg_length);
        }
      } else {
        beyond++;
        if (result.accept) {
          int zero = 1;
          dnd_word_syndromes(n, parity, received, syndromes);
          for (int j = 0; j < parity; j++) zero &= syndromes[j] == 0;
          if (!zero || 2 * result.errors + result.erasures > parity) {
            check(0, "accepted word beyond capacity has zero syndromes");
          }
        }
      }
    }
  }
  check(round_trips > 1500, "enough round trips within capacity");
  check(mismatches == 0, "codec agrees with the independent decoder");
  printf("  %d within capacity, %d beyond\n", round_trips, beyond);
}

/* A root in the shortened region must be refused */

static void test_shortened_root(void) {
  uint8_t word[DND_MAX_DIM];
  uint8_t syndromes[DND_MAX_PARITY];
  dnd_word_result_t result;
  int refused = 0;

  printf("shortened-region root\n");
  for (int outside = 1; outside <= 73; outside++) {
    // Syndromes of one error at x^(181 + outside), which no valid position has
    uint8_t locator = dnd_gf_pow_alpha(181 + outside);
    uint8_t target[DND_MAX_PARITY];
    uint8_t power = 1;
    for (int j = 0; j < 10; j++) {
      target[j] = power;
      power = dnd_gf_mul(power, locator);
    }

    // Solve for the parity bytes that carry these syndromes
    uint8_t probe[DND_MAX_DIM];
    uint8_t basis[10][DND_MAX_PARITY];
    for (int index = 0; index < 10; index++) {
      memset(probe, 0, sizeof(probe));
      probe[172 + index] = 1;
      dnd_word_syndromes(182, 10, probe, basis[index]);
    }
    // Gaussian elimination over GF(2^8)
    uint8_t matrix[10][11];
    for (int j = 0; j < 10; j++) {
      for (int index = 0; index < 10; index++) matrix[j][index] = basis[index][j];
      matrix[j][10] = target[j];
    }
    for (int pivot = 0; pivot < 10; pivot++) {
      int row = pivot;
      while (row < 10 && matrix[row][pivot] == 0) row++;
      if (row == 10) break;
      for (int index = 0; index <= 10; index++) {
        uint8_t swap = matrix[pivot][index];
        matrix[pivot][index] = matrix[row][index];
        matrix[row][index] = swap;
      }
      uint8_t inverse = dnd_gf_inv(matrix[pivot][pivot]);
      for (int index = 0; index <= 10; index++) matrix[pivot][index] = dnd_gf_mul(matrix[pivot][index], inverse);
      for (int other = 0; other < 10; other++) {
        if (other == pivot || matrix[other][pivot] == 0) continue;
        uint8_t factor = matrix[other][pivot];
        for (int index = 0; index <= 10; index++) matrix[other][index] ^= dnd_gf_mul(factor, matrix[pivot][index]);
      }
    }
    memset(word, 0, sizeof(word));
    for (int index = 0; index < 10; index++) word[172 + index] = matrix[index][10];
    dnd_word_syndromes(182, 10, word, syndromes);
    if (memcmp(syndromes, target, 10) != 0) {
      check(0, "shortened-region syndromes built");
      continue;
    }
    dnd_word_decode(182, 10, word, NULL, 0, &result);
    if (!result.accept) refused++;
  }
  check(refused == 73, "every single shortened-region root refused");
}

/* Delivered bytes */

static uint8_t sent_bytes[DND_MAX_DIM * DND_MAX_DIM];
static uint8_t delivered_out[DND_MAX_DIM * DND_MAX_DIM];
static int delivered_blocks;
static int delivered_failed;
static long delivered_differ;
static long delivered_unreported;

static void keep_sent_block(void) {
  for (int row = 0; row < geo->rows; row++) memcpy(&sent_bytes[row * geo->cols], block.byte[row], (size_t)geo->cols);
}

/* Bytes that bytes_from delivers, checked against the failed rows and columns of marks */
static int unreported_bytes(const dnd_config_t *config, const dnd_stream_t *stream, const dnd_decoded_t *bytes_from,
                            const dnd_decoded_t *marks, dnd_delivered_check_t *result) {
  dnd_delivered(geo, config->raw_mode, &framed, bytes_from, delivered_out);
  return dnd_check_delivered(geo, config->raw_mode, sent_bytes, stream, delivered_out, marks->row_failed,
                             marks->col_failed, result);
}

/* Decode the framed block in corrected and raw mode and add both to the delivered-bytes tally */
static void tally_delivered(const char *name, const dnd_config_t *config, const dnd_stream_t *stream) {
  for (int raw = 0; raw <= 1; raw++) {
    dnd_config_t mode = *config;
    dnd_delivered_check_t result;
    mode.raw_mode = raw;
    dnd_decode_block(geo, &mode, &framed, &decoded);
    unreported_bytes(&mode, stream, &decoded, &decoded, &result);
    delivered_blocks++;
    delivered_differ += result.bytes_differ;
    delivered_unreported += result.unreported;
    if (result.unreported) {
      delivered_failed++;
      printf("[delivered] FAIL %s, %s: row %d column %d wrote 0x%02x, expected 0x%02x, %d bytes not marked\n", name,
             raw ? "raw" : "corrected", result.first_row, result.first_col, result.first_written,
             result.first_expected & 0xff, result.unreported);
    }
  }
}

static void report_delivered(void) {
  dnd_delivered_summary(delivered_blocks, delivered_failed, delivered_differ, delivered_unreported);
  check(delivered_blocks > 0 && delivered_failed == 0, "every delivered byte equals the sent byte or is marked failed");
}

/* Framing cases */

static int lost_list(char *text, size_t size) {
  int count = 0;
  size_t used = 0;
  text[0] = 0;
  for (int row = 0; row < geo->rows; row++) {
    if (!framed.lost[row]) continue;
    count++;
    if (used + 8 < size) used += (size_t)snprintf(text + used, size - used, " %d", row);
  }
  return count;
}

static int only_lost(const int *rows, int count) {
  uint8_t expect[DND_MAX_DIM];
  memset(expect, 0, sizeof(expect));
  for (int index = 0; index < count; index++) expect[rows[index]] = 1;
  for (int row = 0; row < geo->rows; row++) {
    if (framed.lost[row] != expect[row]) return 0;
  }
  return 1;
}

static int rows_stored_equal(int first, int last) {
  for (int row = first; row <= last; row++) {
    if (memcmp(framed.stored.byte[row], block.byte[row], (size_t)geo->cols) != 0) return 0;
  }
  return 1;
}

static int row_zero(int row) {
  for (int col = 0; col < geo->cols; col++) {
    if (framed.stored.byte[row][col]) return 0;
  }
  return 1;
}

static int decodes_clean(const dnd_config_t *config) {
  dnd_decode_block(geo, config, &framed, &decoded);
  for (int row = 0; row < dnd_data_rows(geo); row++) {
    if (memcmp(decoded.corrected.byte[row], block.byte[row], (size_t)dnd_data_cols(geo)) != 0) return 0;
  }
  return decoded.stats.rows_uncorrectable == 0 && decoded.stats.cols_uncorrectable == 0;
}

/* Every row that is not lost holds its own bytes, at most two rows are lost, and four passes correct the block */
static void check_slip(const char *name, const dnd_config_t *config) {
  char text[256];
  char label[160];
  int lost = lost_list(text, sizeof(text));
  int kept_in_place = 1;

  for (int row = 0; row < geo->rows; row++) {
    if (framed.lost[row]) continue;
    if (memcmp(framed.stored.byte[row], block.byte[row], (size_t)geo->cols) != 0) kept_in_place = 0;
  }
  printf("  lost:%s\n", text);
  snprintf(label, sizeof(label), "%s costs one or two rows", name);
  check(lost >= 1 && lost <= 2, label);
  snprintf(label, sizeof(label), "%s keeps every other row in place", name);
  check(kept_in_place && framed.rows_received == geo->rows, label);
  snprintf(label, sizeof(label), "%s block corrects in four passes", name);
  check(decodes_clean(config), label);
}

static void test_false_marks(void) {
  static const int false_marks[] = {1, 2, 45, 46, 100};
  static const int short_rows[] = {50, 91, 100, 120, 136};
  dnd_stream_t stream;
  dnd_config_t config;
  uint64_t seed = 11;
  char name[96];

  dnd_config_default(&config);
  dnd_stream_init(&stream);
  dnd_block_random(geo, &seed, &block);

  // False marks early and late in row 70
  for (size_t index = 0; index < sizeof(false_marks) / sizeof(false_marks[0]); index++) {
    snprintf(name, sizeof(name), "false mark %d bytes into row 70", false_marks[index]);
    printf("framing: %s\n", name);
    dnd_stream_from_block(geo, &block, &stream);
    dnd_stream_mark(&stream, dnd_stream_index(geo, 70, false_marks[index]), 1);
    dnd_frame(geo, &stream, &framed);
    check_slip(name, &config);
    check(framed.lost[70], "the row of the false mark is lost");
  }

  // Mark held high for two bytes, at a row start and in mid-row
  printf("framing: mark on the first two bytes of row 70\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_mark(&stream, dnd_stream_index(geo, 70, 1), 1);
  dnd_frame(geo, &stream, &framed);
  check_slip("mark on two bytes at a row start", &config);

  printf("framing: false mark on bytes 60 and 61 of row 70\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_mark(&stream, dnd_stream_index(geo, 70, 60), 1);
  dnd_stream_mark(&stream, dnd_stream_index(geo, 70, 61), 1);
  dnd_frame(geo, &stream, &framed);
  check_slip("mark on two bytes in mid-row", &config);

  // One short row followed by full rows
  for (size_t index = 0; index < sizeof(short_rows) / sizeof(short_rows[0]); index++) {
    const int length = short_rows[index];
    snprintf(name, sizeof(name), "row 70 cut to %d bytes", length);
    printf("framing: %s\n", name);
    dnd_stream_from_block(geo, &block, &stream);
    dnd_stream_delete(&stream, dnd_stream_index(geo, 70, length), geo->cols - length);
    dnd_frame(geo, &stream, &framed);
    {
      int lost_rows = 0;
      for (int row = 0; row < geo->rows; row++) lost_rows += framed.lost[row];
      check(framed.lost[70] && framed.lost[71] && lost_rows == 2, "the cut row and the next are lost");
    }
    for (int row = 0; row < geo->rows; row++) {
      if (framed.lost[row]) memcpy(framed.stored.byte[row], block.byte[row], (size_t)geo->cols);
    }
    check(rows_stored_equal(72, geo->rows - 1), "rows after the cut row keep their positions");
    dnd_frame(geo, &stream, &framed);
    check_slip(name, &config);
  }

  // Slipped bytes and a missing mark
  printf("framing: inserted, dropped and unmarked rows with the new rule\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_insert(&stream, dnd_stream_index(geo, 70, 10), 0x5a, 0);
  dnd_frame(geo, &stream, &framed);
  check_slip("inserted byte", &config);
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_delete(&stream, dnd_stream_index(geo, 70, 10), 1);
  dnd_frame(geo, &stream, &framed);
  check_slip("dropped byte", &config);
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_mark(&stream, dnd_stream_index(geo, 71, 0), 0);
  dnd_frame(geo, &stream, &framed);
  check_slip("missing mark", &config);

  // Cut row 100, then full rows up to row 207
  printf("framing: row 100 cut to 130 bytes, held mark confirmed a row later\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_delete(&stream, dnd_stream_index(geo, 100, 130), geo->cols - 130);
  dnd_frame(geo, &stream, &framed);
  check(framed.lost[100] && framed.lost[101] && !framed.lost[102] && !framed.lost[207], "rows 100 and 101 lost");
  check(memcmp(framed.stored.byte[207], block.byte[207], (size_t)geo->cols) == 0, "row 207 stored in place");

  // Held mark left unconfirmed, as the mark of row 207 is on the tlast beat
  printf("framing: row 205 cut to 100 bytes, mark of row 207 on the tlast beat\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_delete(&stream, dnd_stream_index(geo, 205, 100), geo->cols - 100);
  dnd_stream_truncate(&stream, dnd_stream_index(geo, 207, 0) - (geo->cols - 100) + 1);
  dnd_frame(geo, &stream, &framed);
  {
    int rows[] = {205, 206, 207};
    check(only_lost(rows, 3) && framed.rows_received == 206 && !framed.over_length && rows_stored_equal(0, 204),
          "rows 205 to 207 lost, the tlast mark opens no row");
    check(memcmp(framed.stored.byte[205], block.byte[205], 100) == 0 &&
              memcmp(framed.stored.byte[205] + 100, block.byte[206], (size_t)geo->cols - 100) == 0 &&
              row_zero(206) && row_zero(207),
          "row 205 holds its 100 bytes and the start of row 206, rows 206 and 207 stay zero");
  }
  check(decodes_clean(&config), "block with three lost rows at the end corrects");

  dnd_stream_free(&stream);
}

/* Lost rows, and whether every row that is not lost holds its own bytes */
static int slip_cost(int *in_place) {
  int lost = 0;
  *in_place = framed.rows_received == geo->rows;
  for (int row = 0; row < geo->rows; row++) {
    if (framed.lost[row]) {
      lost++;
    } else if (memcmp(framed.stored.byte[row], block.byte[row], (size_t)geo->cols) != 0) {
      *in_place = 0;
    }
  }
  return lost;
}

static void test_mark_sweep(void) {
  dnd_stream_t stream;
  dnd_config_t config;
  uint64_t seed = 23;
  int moved[2] = {0, 0};
  int costly[2] = {0, 0};
  int unclean[2] = {0, 0};
  char name[96];

  dnd_config_default(&config);
  dnd_stream_init(&stream);
  dnd_block_random(geo, &seed, &block);

  // Sweep a false mark and a short row over row 70
  for (int kind = 0; kind < 2; kind++) {
    printf("framing sweep: %s, 1 to %d bytes\n", kind ? "row 70 cut short" : "false mark in row 70", geo->cols - 1);
    for (int offset = 1; offset < geo->cols; offset++) {
      int in_place;
      dnd_stream_from_block(geo, &block, &stream);
      if (kind) {
        dnd_stream_delete(&stream, dnd_stream_index(geo, 70, offset), geo->cols - offset);
      } else {
        dnd_stream_mark(&stream, dnd_stream_index(geo, 70, offset), 1);
      }
      dnd_frame(geo, &stream, &framed);
      const int lost = slip_cost(&in_place);
      if (!in_place) moved[kind]++;
      if (lost < 1 || lost > 2) costly[kind]++;
      if (!decodes_clean(&config)) unclean[kind]++;
      if (!in_place || lost < 1 || lost > 2) printf("  offset %d: %d rows lost, rows %s\n", offset, lost, in_place ? "in place" : "moved");
    }
    printf("  %d moved, %d costing more than two rows, %d not corrected\n", moved[kind], costly[kind], unclean[kind]);
    snprintf(name, sizeof(name), "%s: no later row moves", kind ? "every short row" : "every false mark");
    check(moved[kind] == 0, name);
    snprintf(name, sizeof(name), "%s: one or two rows lost", kind ? "every short row" : "every false mark");
    check(costly[kind] == 0, name);
    snprintf(name, sizeof(name), "%s: corrected in four passes", kind ? "every short row" : "every false mark");
    check(unclean[kind] == 0, name);
  }

  // Start mark on the byte before a row start as well
  printf("framing: marks on the last byte of row 70 and the first of row 71\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_mark(&stream, dnd_stream_index(geo, 70, geo->cols - 1), 1);
  dnd_frame(geo, &stream, &framed);
  {
    int rows[] = {70, 71};
    check(only_lost(rows, 2) && rows_stored_equal(72, geo->rows - 1), "rows 70 and 71 lost, row 72 in place");
  }

  // Re-anchored row takes its bytes at the next columns
  printf("framing: false mark 150 bytes into row 70, true mark of row 71 re-anchors\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_mark(&stream, dnd_stream_index(geo, 70, 150), 1);
  dnd_frame(geo, &stream, &framed);
  check(framed.lost[70] && framed.lost[71] && framed.stored.byte[71][0] == block.byte[70][150] &&
            framed.stored.byte[71][32] == block.byte[71][0] && framed.stored.byte[71][181] == block.byte[71][149],
        "row 71 holds the tail of row 70, then its own bytes from column 32");

  dnd_stream_free(&stream);
}

/* Marks and bytes at the end of a block */
static void test_block_end(void) {
  dnd_stream_t stream;
  dnd_config_t config;
  uint64_t seed = 41;
  const int full = geo->rows * geo->cols;
  const int last = geo->rows - 1;
  char text[256];

  dnd_config_default(&config);
  dnd_stream_init(&stream);
  dnd_block_random(geo, &seed, &block);

  printf("framing: mark on the tlast beat of a full block\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_mark(&stream, full - 1, 1);
  dnd_frame(geo, &stream, &framed);
  check(lost_list(text, sizeof(text)) == 0 && rows_stored_equal(0, last), "row 207 intact, block stored whole");
  check(framed.rows_received == geo->rows && !framed.over_length, "208 rows received, not over-length");

  // The disregarded mark is the 183rd byte of row 149, so that row is lost too
  printf("framing: block ends on the mark of row 150\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_truncate(&stream, dnd_stream_index(geo, 150, 0) + 1);
  dnd_frame(geo, &stream, &framed);
  {
    int rows[DND_MAX_DIM];
    int count = 0;
    for (int row = 149; row < geo->rows; row++) rows[count++] = row;
    check(only_lost(rows, count) && rows_stored_equal(0, 149) && row_zero(150), "rows 149 to 207 lost, row 149 stored whole");
    check(framed.rows_received == 150 && !framed.over_length, "150 rows received, not over-length");
  }

  // Sweep a false mark over the end of row 207, short of the tlast beat
  printf("framing sweep: false mark %d to %d bytes into row 207\n", dnd_mark_accept_distance(geo), geo->cols - 2);
  {
    int wrong = 0;
    for (int offset = dnd_mark_accept_distance(geo); offset < geo->cols - 1; offset++) {
      int rows[] = {207};
      dnd_stream_from_block(geo, &block, &stream);
      dnd_stream_mark(&stream, dnd_stream_index(geo, last, offset), 1);
      dnd_frame(geo, &stream, &framed);
      if (!only_lost(rows, 1) || !rows_stored_equal(0, last - 1) || framed.rows_received != geo->rows ||
          framed.over_length || memcmp(framed.stored.byte[last], block.byte[last], (size_t)offset) != 0 ||
          framed.stored.byte[last][offset] != 0) {
        wrong++;
        printf("  mark %d bytes in: %d rows lost, %d rows received%s\n", offset, lost_list(text, sizeof(text)),
               framed.rows_received, framed.over_length ? ", over-length" : "");
      }
    }
    check(wrong == 0, "late false mark in row 207: row 207 lost and cut at the mark, 208 rows received, not over-length");
  }

  printf("framing: false mark 150 bytes into row 207\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_mark(&stream, dnd_stream_index(geo, last, 150), 1);
  dnd_frame(geo, &stream, &framed);
  check(framed.lost[last] && !framed.over_length && framed.rows_received == geo->rows, "row 207 lost, not over-length");
  check(decodes_clean(&config), "block with row 207 lost corrects");

  printf("framing: one unmarked beat after a full block\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_append(&stream, 0x77, 0);
  dnd_stream_close(&stream);
  dnd_frame(geo, &stream, &framed);
  {
    int rows[] = {207};
    check(framed.over_length && framed.rows_received == geo->rows, "one beat past a full block is over-length");
    check(only_lost(rows, 1) && rows_stored_equal(0, last), "row 207 lost by its 183rd byte and stored whole");
  }

  printf("framing: one marked beat after a full block\n");
  dnd_stream_mark(&stream, full, 1);
  dnd_frame(geo, &stream, &framed);
  {
    int rows[] = {207};
    check(framed.over_length && only_lost(rows, 1) && framed.rows_received == geo->rows,
          "the marked extra beat is disregarded, the block is over-length");
  }

  // Rows 205 + round(455 / 182) = 208, past the last row, within a full block's beats
  printf("framing: marks of rows 206 and 207 missing, mark 455 bytes after row 205\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_mark(&stream, dnd_stream_index(geo, 206, 0), 0);
  dnd_stream_mark(&stream, dnd_stream_index(geo, 207, 0), 0);
  dnd_stream_mark(&stream, dnd_stream_index(geo, 205, 455), 1);
  dnd_frame(geo, &stream, &framed);
  {
    int rows[] = {205, 206, 207};
    check(only_lost(rows, 3) && rows_stored_equal(0, 205) && row_zero(206) && row_zero(207),
          "rows 205 to 207 lost, bytes past the jump discarded");
    check(framed.rows_received == geo->rows && !framed.over_length, "the jump counts 208 rows, not over-length");
  }

  dnd_stream_free(&stream);
}

/* A false or repeated mark in the same row as an inserted byte */
static void test_mark_and_insert(void) {
  dnd_stream_t stream;
  dnd_config_t config;
  uint64_t seed = 23;
  const int anchor = dnd_stream_index(geo, 70, 0);

  dnd_config_default(&config);
  dnd_stream_init(&stream);
  dnd_block_random(geo, &seed, &block);

  // The true mark of row 71 at A + 183 ties with the false mark at A + 181 and re-anchors
  printf("framing: inserted byte and false mark 181 bytes into row 70\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_insert(&stream, dnd_stream_index(geo, 70, 100), 0x5a, 0);
  dnd_stream_mark(&stream, anchor + 181, 1);
  dnd_frame(geo, &stream, &framed);
  {
    int rows[] = {70, 71};
    check(only_lost(rows, 2) && rows_stored_equal(0, 69) && rows_stored_equal(72, geo->rows - 1) &&
              framed.rows_received == geo->rows,
          "rows 70 and 71 lost, row 72 in place");
    check(framed.stored.byte[71][0] == block.byte[70][180] && framed.stored.byte[71][1] == block.byte[70][181] &&
              memcmp(framed.stored.byte[71] + 2, block.byte[71], (size_t)geo->cols - 2) == 0,
          "row 71 holds the tail of row 70, then its own bytes from column 2");
    check(framed.over_length, "the inserted byte makes the block over-length");
  }
  check(decodes_clean(&config), "block corrects in four passes");

  // Marks at A, A + 1 and A + 183 read as row 70 cut to one byte, so the held mark opens row 71
  printf("framing: inserted byte and start mark repeated on the byte after row 70 opens\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_insert(&stream, dnd_stream_index(geo, 70, 100), 0x5a, 0);
  dnd_stream_mark(&stream, anchor + 1, 1);
  dnd_frame(geo, &stream, &framed);
  {
    int rows[] = {70, 71};
    int late = 1;
    for (int row = 72; row < geo->rows; row++) {
      if (memcmp(framed.stored.byte[row], block.byte[row - 1], (size_t)geo->cols) != 0) late = 0;
    }
    check(only_lost(rows, 2) && !framed.opened[71] && row_zero(71) && rows_stored_equal(0, 69),
          "rows 70 and 71 lost, row 71 never opened");
    check(late && framed.rows_received == geo->rows && framed.over_length,
          "rows 72 to 207 hold rows 71 to 206, 208 rows received");
  }

  dnd_stream_free(&stream);
}

/* Block with stray bytes ahead of its row 0 mark, so the first beat is unmarked */
static uint8_t stray_byte(int index) {
  return (uint8_t)(0x3c + 7 * index);
}

static void stray_block(dnd_stream_t *stream, int stray) {
  dnd_stream_from_block(geo, &block, stream);
  for (int index = stray - 1; index >= 0; index--) dnd_stream_insert(stream, 0, stray_byte(index), 0);
  dnd_frame(geo, stream, &framed);
}

/* Cases where the framing rules still move later rows */
static void test_framing_gaps(void) {
  dnd_stream_t stream;
  dnd_config_t config;
  uint64_t seed = 23;
  int moved = 0;
  int costly = 0;
  int unclean = 0;

  dnd_config_default(&config);
  dnd_stream_init(&stream);
  dnd_block_random(geo, &seed, &block);
  keep_sent_block();

  // Replace the mark of row 71 by one 30 bytes in, after a false mark 150 bytes into row 70
  printf("framing: false mark 150 bytes into row 70, mark of row 71 moved 30 bytes in\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_mark(&stream, dnd_stream_index(geo, 70, 150), 1);
  dnd_stream_mark(&stream, dnd_stream_index(geo, 71, 0), 0);
  dnd_stream_mark(&stream, dnd_stream_index(geo, 71, 30), 1);
  dnd_frame(geo, &stream, &framed);
  {
    int lost = 0;
    for (int row = 0; row < geo->rows; row++) lost += framed.lost[row];
    check(framed.lost[70] && framed.lost[71] && rows_stored_equal(72, geo->rows - 1) && lost == 2,
          "mark 212 bytes after row 70 leaves row 72 in place");
  }
  tally_delivered("false mark 150 bytes into row 70, mark of row 71 moved", &config, &stream);

  // Start mark repeated on the byte after row 70 opens, with an inserted byte in row 70
  printf("framing: inserted byte and start mark repeated on the byte after row 70 opens\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_insert(&stream, dnd_stream_index(geo, 70, 100), 0x5a, 0);
  dnd_stream_mark(&stream, dnd_stream_index(geo, 70, 1), 1);
  dnd_frame(geo, &stream, &framed);
  {
    int rows[] = {70, 71};
    check(only_lost(rows, 2) && rows_stored_equal(72, geo->rows - 1),
          "repeated mark and inserted byte leave row 72 in place");
  }
  tally_delivered("repeated mark and inserted byte in row 70", &config, &stream);

  // Sweep stray bytes that round the row 0 mark to row 1
  seed = 31;
  dnd_block_random(geo, &seed, &block);
  keep_sent_block();

  printf("framing sweep: %d to %d stray bytes before the row 0 mark\n", (geo->cols + 1) / 2, geo->cols - 1);
  for (int stray = (geo->cols + 1) / 2; stray < geo->cols; stray++) {
    int in_place;
    stray_block(&stream, stray);
    const int lost = slip_cost(&in_place);
    const int extra = lost - framed.lost[0] - framed.lost[1];
    if (!in_place) moved++;
    if (extra > 0) costly++;
    if (!decodes_clean(&config)) unclean++;
    tally_delivered("stray bytes", &config, &stream);
    if (!in_place || extra > 0) {
      printf("  %d stray bytes: %d rows lost, rows %s%s\n", stray, lost, in_place ? "in place" : "moved",
             framed.over_length ? ", over-length" : "");
    }
  }
  printf("  %d moved, %d losing rows other than 0 and 1, %d not corrected\n", moved, costly, unclean);
  check(moved == 0, "stray bytes past half a row: no later row moves");
  check(costly == 0, "stray bytes past half a row: at most rows 0 and 1 lost");
  check(unclean == 0, "stray bytes past half a row: corrected in four passes");
  report_delivered();
  dnd_stream_free(&stream);
}

static void test_stray_bytes(void) {
  dnd_stream_t stream;
  dnd_config_t config;
  uint64_t seed = 31;

  dnd_config_default(&config);
  dnd_stream_init(&stream);
  dnd_block_random(geo, &seed, &block);

  // Sweep stray bytes while the row 0 mark still rounds to row 0
  printf("framing sweep: 1 to %d stray bytes before the row 0 mark\n", (geo->cols - 1) / 2);
  {
    int moved = 0;
    int costly = 0;
    int unclean = 0;
    for (int stray = 1; stray <= (geo->cols - 1) / 2; stray++) {
      int in_place;
      stray_block(&stream, stray);
      const int lost = slip_cost(&in_place);
      if (!in_place) moved++;
      if (!framed.lost[0] || lost != 1) costly++;
      if (!decodes_clean(&config)) unclean++;
      if (!in_place || !framed.lost[0] || lost != 1) {
        printf("  %d stray bytes: %d rows lost, rows %s\n", stray, lost, in_place ? "in place" : "moved");
      }
    }
    printf("  %d moved, %d losing other rows than row 0, %d not corrected\n", moved, costly, unclean);
    check(moved == 0, "stray bytes up to half a row: no later row moves");
    check(costly == 0, "stray bytes up to half a row: only row 0 lost");
    check(unclean == 0, "stray bytes up to half a row: corrected in four passes");
  }

  // Beyond half a row the mark rounds to row 1 and opens it
  printf("framing sweep: %d to %d stray bytes, the row 0 mark opens row 1\n", (geo->cols + 1) / 2, geo->cols - 1);
  {
    int wrong = 0;
    for (int stray = (geo->cols + 1) / 2; stray < geo->cols; stray++) {
      stray_block(&stream, stray);
      int rows[] = {0};
      if (!only_lost(rows, 1) || !framed.opened[1] || framed.stored.byte[1][0] != block.byte[0][0] ||
          framed.stored.byte[0][stray - 1] != stray_byte(stray - 1)) {
        wrong++;
        printf("  %d stray bytes: not framed as row 0 cut short\n", stray);
      }
    }
    check(wrong == 0, "stray bytes past half a row: row 0 lost, the row 0 mark opens row 1");
  }

  // Row 0 re-anchored by a mark one byte late keeps its bytes at the next columns
  printf("framing: one stray byte, row 0 re-anchored\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_insert(&stream, 0, 0xa5, 0);
  dnd_frame(geo, &stream, &framed);
  {
    int rows[] = {0};
    check(only_lost(rows, 1) && rows_stored_equal(1, geo->rows - 1) && framed.rows_received == geo->rows,
          "only row 0 lost, rows 1 to 207 in place");
    check(framed.over_length, "one beat more than a full block is over-length");
    check(framed.stored.byte[0][0] == 0xa5 && framed.stored.byte[0][1] == block.byte[0][0],
          "row 0 holds the stray byte, then its own bytes from column 1");
  }

  // False mark in a re-anchored row 0 is held, as no mark precedes the anchor
  printf("framing: 40 stray bytes and a false mark 100 bytes into row 0\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_mark(&stream, dnd_stream_index(geo, 0, 100), 1);
  for (int count = 0; count < 40; count++) dnd_stream_insert(&stream, 0, 0x11, 0);
  dnd_frame(geo, &stream, &framed);
  {
    int rows[] = {0};
    check(only_lost(rows, 1) && rows_stored_equal(1, geo->rows - 1), "only row 0 lost, rows 1 to 207 in place");
  }

  // First mark 300 bytes in opens row 2 and skips row 1
  printf("framing: unmarked first beat, first mark at beat 300\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_mark(&stream, 0, 0);
  dnd_stream_mark(&stream, dnd_stream_index(geo, 1, 0), 0);
  dnd_stream_mark(&stream, dnd_stream_index(geo, 2, 0), 0);
  dnd_stream_mark(&stream, dnd_stream_index(geo, 1, 118), 1);
  dnd_frame(geo, &stream, &framed);
  {
    int rows[] = {0, 1, 2};
    check(only_lost(rows, 3) && framed.stored.byte[2][0] == block.byte[1][118] && !framed.opened[1] &&
              rows_stored_equal(3, geo->rows - 1),
          "rows 0 to 2 lost, row 2 opened at beat 300, row 3 in place");
  }

  // Row 4 cut to 150 bytes, then a false mark 60 bytes into row 5
  printf("framing: row 4 cut to 150 bytes, false mark 60 bytes into row 5\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_mark(&stream, dnd_stream_index(geo, 5, 60), 1);
  dnd_stream_delete(&stream, dnd_stream_index(geo, 4, 150), geo->cols - 150);
  dnd_frame(geo, &stream, &framed);
  {
    int rows[] = {4, 5};
    char text[256];
    lost_list(text, sizeof(text));
    printf("  lost:%s\n", text);
    check(only_lost(rows, 2) && rows_stored_equal(6, geo->rows - 1), "rows 4 and 5 lost, row 6 intact and in place");
    check(decodes_clean(&config), "block corrects in four passes");
  }

  // Sweep the cut length and the false mark over the range where a third row was lost
  printf("framing sweep: row 4 cut to 137 to 181 bytes, false mark 1 to 136 bytes into row 5\n");
  {
    int third = 0;
    int unexpected = 0;
    int moved = 0;
    for (int length = 137; length < geo->cols; length++) {
      for (int offset = 1; offset < dnd_mark_accept_distance(geo); offset++) {
        int in_place;
        dnd_stream_from_block(geo, &block, &stream);
        dnd_stream_mark(&stream, dnd_stream_index(geo, 5, offset), 1);
        dnd_stream_delete(&stream, dnd_stream_index(geo, 4, length), geo->cols - length);
        dnd_frame(geo, &stream, &framed);
        const int lost = slip_cost(&in_place);
        if (!in_place) moved++;
        if (lost > 2) {
          third++;
          if (!((length == 137 && (offset == 46 || offset == 47)) || (length == 138 && offset == 46))) {
            unexpected++;
            printf("  cut to %d, mark %d bytes in: %d rows lost\n", length, offset, lost);
          }
        }
      }
    }
    printf("  %d cases losing a third row, %d with rows moved\n", third, moved);
    check(moved == 0, "cut row then false mark: no later row moves");
    check(unexpected == 0, "cut row then false mark: a third row lost only for 137 or 138 bytes and a mark 46 or 47 in");
  }

  dnd_stream_free(&stream);
}

static void test_framing(void) {
  dnd_stream_t stream;
  dnd_config_t config;
  uint64_t seed = 5;
  char text[256];

  dnd_config_default(&config);
  dnd_stream_init(&stream);
  dnd_block_random(geo, &seed, &block);

  printf("framing: clean block\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_frame(geo, &stream, &framed);
  check(lost_list(text, sizeof(text)) == 0 && rows_stored_equal(0, geo->rows - 1), "clean block stored whole");
  check(framed.rows_received == geo->rows && !framed.over_length, "clean block rows received");
  check(decodes_clean(&config) && decoded.stats.rows_first_pass_errors == 0 &&
            decoded.stats.symbols_corrected == 0 && decoded.stats.erasures_used == 0,
        "clean block decodes with zero counts");

  printf("framing: inserted byte in row 50\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_insert(&stream, dnd_stream_index(geo, 50, 10), 0x5a, 0);
  dnd_frame(geo, &stream, &framed);
  {
    int rows[] = {50};
    check(only_lost(rows, 1) && rows_stored_equal(51, geo->rows - 1), "inserted byte costs row 50 only");
  }
  check(decodes_clean(&config), "inserted byte block corrects");

  printf("framing: dropped byte in row 50\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_delete(&stream, dnd_stream_index(geo, 50, 10), 1);
  dnd_frame(geo, &stream, &framed);
  {
    int rows[] = {50};
    check(only_lost(rows, 1) && rows_stored_equal(51, geo->rows - 1), "dropped byte costs row 50 only");
  }
  check(decodes_clean(&config), "dropped byte block corrects");

  printf("framing: missing mark of row 51\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_mark(&stream, dnd_stream_index(geo, 51, 0), 0);
  dnd_frame(geo, &stream, &framed);
  {
    int rows[] = {50, 51};
    check(only_lost(rows, 2) && rows_stored_equal(52, geo->rows - 1), "missing mark costs rows 50 and 51");
  }
  check(decodes_clean(&config), "missing mark block corrects");

  printf("framing: false mark at byte 100 of row 50\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_mark(&stream, dnd_stream_index(geo, 50, 100), 1);
  dnd_frame(geo, &stream, &framed);
  {
    int rows[] = {50};
    check(only_lost(rows, 1) && rows_stored_equal(0, 49) && rows_stored_equal(50, geo->rows - 1),
          "false mark costs row 50 and stores it whole");
  }

  printf("framing: row 50 cut to 100 bytes\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_delete(&stream, dnd_stream_index(geo, 50, 100), 82);
  dnd_frame(geo, &stream, &framed);
  {
    int rows[] = {50, 51};
    lost_list(text, sizeof(text));
    check(only_lost(rows, 2) && rows_stored_equal(52, geo->rows - 1), "cut row costs rows 50 and 51");
    if (!only_lost(rows, 2)) printf("  lost:%s\n", text);
  }
  check(decodes_clean(&config), "cut row block corrects");

  printf("framing: row 50 cut to 50 bytes\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_delete(&stream, dnd_stream_index(geo, 50, 50), 132);
  dnd_frame(geo, &stream, &framed);
  {
    int rows[] = {50, 51};
    check(only_lost(rows, 2) && rows_stored_equal(52, geo->rows - 1), "50-byte row costs rows 50 and 51");
  }

  printf("framing: row 80 absent from the stream\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_delete(&stream, dnd_stream_index(geo, 80, 0), geo->cols);
  dnd_frame(geo, &stream, &framed);
  {
    int rows[] = {207};
    int shifted = memcmp(framed.stored.byte[80], block.byte[81], (size_t)geo->cols) == 0 &&
                  memcmp(framed.stored.byte[206], block.byte[207], (size_t)geo->cols) == 0;
    check(only_lost(rows, 1) && shifted, "absent row shifts later rows by distance");
  }

  printf("framing: first beat without a mark\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_mark(&stream, 0, 0);
  dnd_frame(geo, &stream, &framed);
  {
    int rows[] = {0};
    check(only_lost(rows, 1) && rows_stored_equal(0, geo->rows - 1), "unmarked first row is lost");
  }

  printf("framing: truncated after row 203 with 10 failed rows\n");
  dnd_stream_from_block(geo, &block, &stream);
  for (int index = 0; index < 10; index++) {
    int row = 7 + 19 * index;
    for (int col = 0; col < 12; col++) dnd_stream_xor(&stream, dnd_stream_index(geo, row, col * 13), 0x33);
  }
  dnd_stream_truncate(&stream, dnd_stream_index(geo, 204, 0));
  dnd_frame(geo, &stream, &framed);
  {
    int rows[] = {204, 205, 206, 207};
    check(only_lost(rows, 4) && framed.rows_received == 204, "rows 204 to 207 missing");
  }
  check(decodes_clean(&config), "truncated block with 10 failed rows corrects");
  check(decoded.pass_erasure_lists[2] == 14 && decoded.stats.rows_first_pass_errors == 14,
        "pass 2 erases 14 rows");

  printf("framing: one pass, truncated after row 150\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_truncate(&stream, dnd_stream_index(geo, 150, 0) + 40);
  dnd_frame(geo, &stream, &framed);
  config.passes = 1;
  dnd_decode_block(geo, &config, &framed, &decoded);
  check(decoded.stats.rows_uncorrectable == geo->rows - 150 && decoded.stats.rows_first_pass_errors == geo->rows - 150,
        "one pass leaves rows 150 to 207 failed");
  config.passes = 4;

  printf("framing: over-length block\n");
  dnd_stream_from_block(geo, &block, &stream);
  for (int col = 0; col < geo->cols; col++) {
    dnd_stream_append(&stream, (uint8_t)col, col == 0 ? DND_TUSER_ROW_START : 0);
  }
  dnd_stream_close(&stream);
  dnd_frame(geo, &stream, &framed);
  check(framed.over_length && lost_list(text, sizeof(text)) == 0 && rows_stored_equal(0, geo->rows - 1),
        "over-length block flagged and stored whole");

  printf("framing: eleven flags overflow\n");
  dnd_stream_from_block(geo, &block, &stream);
  for (int index = 0; index < 11; index++) dnd_stream_flag(&stream, dnd_stream_index(geo, 9, index * 3));
  for (int index = 0; index < 10; index++) dnd_stream_flag(&stream, dnd_stream_index(geo, 10, index * 3));
  for (int index = 0; index < 10; index++) dnd_stream_xor(&stream, dnd_stream_index(geo, 10, index * 3), 0x81);
  dnd_frame(geo, &stream, &framed);
  check(framed.flag_overflow[9] && framed.flag_count[9] == 10 && !framed.flag_overflow[10] &&
            framed.flag_count[10] == 10,
        "flag overflow on the eleventh");
  config.passes = 1;
  dnd_decode_block(geo, &config, &framed, &decoded);
  check(!decoded.row_failed[10] && !decoded.row_failed[9] && decoded.stats.erasures_used == 10 &&
            decoded.stats.symbols_corrected == 10,
        "row with exactly 10 erasures corrects in pass 1, eleven run errors-only");
  config.passes = 4;

  dnd_stream_free(&stream);
}

/* Pass schedule scenarios */

static void test_schedule(void) {
  dnd_stream_t stream;
  dnd_config_t config;
  uint64_t seed = 77;

  dnd_config_default(&config);
  dnd_stream_init(&stream);
  dnd_block_random(geo, &seed, &block);

  printf("schedule: seventeen failed rows force an errors-only pass 2\n");
  dnd_stream_from_block(geo, &block, &stream);
  for (int index = 0; index < 17; index++) {
    int row = 3 + 11 * index;
    for (int hit = 0; hit < 6; hit++) {
      int col = (index * 7 + hit * 29) % geo->cols;
      dnd_stream_xor(&stream, dnd_stream_index(geo, row, col), (uint8_t)(0x11 + hit));
    }
  }
  dnd_frame(geo, &stream, &framed);
  check(decodes_clean(&config), "seventeen failed rows still correct in four passes");
  check(decoded.pass_failures[1] == 17 && decoded.pass_erasure_lists[2] == -1, "pass 2 runs errors-only");

  printf("schedule: lost row plus scattered errors for the second row pass\n");
  dnd_stream_from_block(geo, &block, &stream);
  for (int row = 20; row < 29; row++) {
    for (int hit = 0; hit < 3; hit++) dnd_stream_xor(&stream, dnd_stream_index(geo, row, 5 + hit), 0x42);
    for (int hit = 0; hit < 3; hit++) dnd_stream_xor(&stream, dnd_stream_index(geo, row, 40 + 3 * (row - 20) + hit), 0x42);
  }
  for (int index = 0; index < 17; index++) {
    int row = 120 + 4 * index;
    for (int hit = 0; hit < 6; hit++) dnd_stream_xor(&stream, dnd_stream_index(geo, row, 3 + 31 * hit), 0x24);
  }
  dnd_stream_mark(&stream, dnd_stream_index(geo, 100, 0), 0);
  dnd_frame(geo, &stream, &framed);
  check(decodes_clean(&config), "lost row block corrects");
  check(decoded.pass_erasure_lists[2] == -1 && decoded.pass_failures[2] > 0 && decoded.pass_failures[3] == 0,
        "second row pass finishes the block");
  printf("  failures per pass: %d %d %d %d\n", decoded.pass_failures[1], decoded.pass_failures[2],
         decoded.pass_failures[3], decoded.pass_failures[4]);

  printf("schedule: random errors at several densities\n");
  for (int trial = 0; trial < 6; trial++) {
    dnd_block_random(geo, &seed, &block);
    dnd_stream_from_block(geo, &block, &stream);
    int errors = 200 + 400 * trial;
    for (int index = 0; index < errors; index++) {
      dnd_stream_xor(&stream, (int)(dnd_random(&seed) % (uint32_t)stream.count), (uint8_t)(1 + dnd_random(&seed) % 255));
    }
    dnd_frame(geo, &stream, &framed);
    int clean = decodes_clean(&config);
    printf("  %d errors: rows failed %d, columns failed %d, corrected %d, erasures %d\n", errors,
           decoded.stats.rows_uncorrectable, decoded.stats.cols_uncorrectable, decoded.stats.symbols_corrected,
           decoded.stats.erasures_used);
    if (trial < 3) check(clean, "moderate random errors correct");
    // A reported clean row must match the sent data, and the bitmaps must agree with the bytes
    int consistent = 1;
    for (int row = 0; row < dnd_data_rows(geo); row++) {
      int differs = memcmp(decoded.corrected.byte[row], block.byte[row], (size_t)geo->cols) != 0;
      if (differs && !decoded.row_failed[row]) {
        int any_column = 0;
        for (int col = 0; col < geo->cols; col++) any_column |= decoded.col_failed[col];
        if (!any_column) consistent = 0;
      }
    }
    check(consistent, "clean bitmaps imply the sent data");
  }

  printf("schedule: raw mode delivers the stored bytes\n");
  {
    uint8_t *out = malloc(dnd_delivered_bytes(geo, 1));
    dnd_stream_from_block(geo, &block, &stream);
    dnd_stream_xor(&stream, 5, 0x10);
    dnd_frame(geo, &stream, &framed);
    dnd_decode_block(geo, &config, &framed, &decoded);
    dnd_delivered(geo, 1, &framed, &decoded, out);
    check(out[5] == (block.byte[0][5] ^ 0x10) && out[dnd_stream_index(geo, 207, 181)] == block.byte[207][181] &&
              decoded.stats.symbols_corrected == 1,
          "raw mode keeps the error and counts the fix");
    free(out);
  }

  dnd_stream_free(&stream);
}

/* Builds with more row than column parity */

static const dnd_geometry_t wide_rows = {24, 20, 8, 4, 2};

static int slow_codeword(int n, int parity, const uint8_t *word) {
  uint8_t syndromes[DND_MAX_PARITY];
  slow_syndromes(n, parity, word, syndromes);
  for (int j = 0; j < parity; j++) {
    if (syndromes[j]) return 0;
  }
  return 1;
}

/* Reset policies on a block without flags or lost rows. Pass 1 decodes errors only, and each later pass
   erases the failures of the pass before while they fit its parity. */
typedef struct {
  dnd_matrix_t corrected;
  uint8_t row_failed[DND_MAX_DIM];
  uint8_t col_failed[DND_MAX_DIM];
  dnd_block_stats_t stats;
  int pass_failures[DND_MAX_PASSES + 1];
  int erasure_lists[DND_MAX_PASSES + 1];
} failed_schedule_t;

static void failed_schedule(const dnd_geometry_t *geometry, const dnd_matrix_t *received, int passes,
                            failed_schedule_t *out) {
  uint8_t failed[DND_MAX_DIM];
  int failed_count = 0;

  memset(out, 0, sizeof(*out));
  memcpy(&out->corrected, received, sizeof(out->corrected));
  for (int pass = 1; pass <= passes; pass++) {
    const int row_pass = pass % 2;
    const int words = row_pass ? geometry->rows : geometry->cols;
    const int n = row_pass ? geometry->cols : geometry->rows;
    const int parity = row_pass ? geometry->row_parity : geometry->col_parity;
    const int erase = pass > 1 && failed_count <= parity;
    const int erasure_count = erase ? failed_count : 0;
    uint8_t now_failed[DND_MAX_DIM];
    int now_count = 0;

    out->erasure_lists[pass] = erase ? erasure_count : -1;
    for (int index = 0; index < words; index++) {
      uint8_t word[DND_MAX_DIM];
      uint8_t fixed[DND_MAX_DIM];
      for (int position = 0; position < n; position++) {
        word[position] = row_pass ? out->corrected.byte[index][position] : out->corrected.byte[position][index];
      }

      const int accept = independent_decode(n, parity, word, failed, erasure_count, fixed);
      out->stats.erasures_used += erasure_count;
      if (pass == 1) out->stats.rows_first_pass_errors += !slow_codeword(n, parity, word);
      if (!accept) {
        now_failed[now_count++] = (uint8_t)index;
        continue;
      }
      for (int position = 0; position < n; position++) {
        out->stats.symbols_corrected += fixed[position] != word[position];
        if (row_pass) out->corrected.byte[index][position] = fixed[position];
        else out->corrected.byte[position][index] = fixed[position];
      }
    }
    memcpy(failed, now_failed, (size_t)now_count);
    failed_count = now_count;
    out->pass_failures[pass] = now_count;
  }

  // Fail what is not a codeword after the last pass
  for (int row = 0; row < geometry->rows; row++) {
    out->row_failed[row] = (uint8_t)!slow_codeword(geometry->cols, geometry->row_parity, out->corrected.byte[row]);
    out->stats.rows_uncorrectable += out->row_failed[row];
  }
  for (int col = 0; col < geometry->cols; col++) {
    uint8_t word[DND_MAX_DIM];
    for (int row = 0; row < geometry->rows; row++) word[row] = out->corrected.byte[row][col];
    out->col_failed[col] = (uint8_t)!slow_codeword(geometry->rows, geometry->col_parity, word);
    out->stats.cols_uncorrectable += out->col_failed[col];
  }
}

static int same_as_schedule(const dnd_geometry_t *geometry, int passes, const failed_schedule_t *want) {
  int same = decoded.stats.rows_first_pass_errors == want->stats.rows_first_pass_errors &&
             decoded.stats.rows_uncorrectable == want->stats.rows_uncorrectable &&
             decoded.stats.cols_uncorrectable == want->stats.cols_uncorrectable &&
             decoded.stats.symbols_corrected == want->stats.symbols_corrected &&
             decoded.stats.erasures_used == want->stats.erasures_used;
  for (int pass = 1; pass <= passes; pass++) {
    same &= decoded.pass_failures[pass] == want->pass_failures[pass];
    if (pass > 1) same &= decoded.pass_erasure_lists[pass] == want->erasure_lists[pass];
  }
  for (int row = 0; row < geometry->rows; row++) {
    same &= decoded.row_failed[row] == want->row_failed[row];
    same &= memcmp(decoded.corrected.byte[row], want->corrected.byte[row], (size_t)geometry->cols) == 0;
  }
  for (int col = 0; col < geometry->cols; col++) same &= decoded.col_failed[col] == want->col_failed[col];
  return same;
}

// Mark count distinct lines below limit
static void choose_distinct(uint64_t *seed, int count, int limit, uint8_t *chosen) {
  memset(chosen, 0, DND_MAX_DIM);
  for (int marked = 0; marked < count;) {
    const int line = (int)(dnd_random(seed) % (uint32_t)limit);
    if (chosen[line]) continue;
    chosen[line] = 1;
    marked++;
  }
}

static void test_row_parity_above_column_parity(void) {
  static const int error_rows[] = {0, 1, 2, 7, 19};
  static const int error_cols[] = {5, 7, 8, 15, 16, 18};
  static failed_schedule_t want;
  static dnd_matrix_t received;
  dnd_system_t *system = malloc(sizeof(*system));
  const dnd_geometry_t *geometry = &wide_rows;
  uint32_t latency[DND_MAX_PASSES + 1];
  dnd_stream_t stream;
  dnd_config_t config;
  dnd_expected_t expected;
  uint64_t seed = 2024;

  printf("schedule: ROW_PARITY 8, COL_PARITY 4, a FAILED row pass after six failed columns\n");
  dnd_stream_init(&stream);
  dnd_block_random(geometry, &seed, &block);
  dnd_stream_from_block(geometry, &block, &stream);
  for (int row = 0; row < 5; row++) {
    for (int col = 0; col < 6; col++) {
      dnd_stream_xor(&stream, dnd_stream_index(geometry, error_rows[row], error_cols[col]),
                     (uint8_t)(1 + 7 * error_rows[row] + error_cols[col]));
    }
  }
  dnd_frame(geometry, &stream, &framed);
  dnd_config_reset(&config, geometry);
  dnd_decode_block(geometry, &config, &framed, &decoded);
  printf("  failures per pass: %d %d %d %d, erasure lists of passes 2 to 4: %d %d %d\n", decoded.pass_failures[1],
         decoded.pass_failures[2], decoded.pass_failures[3], decoded.pass_failures[4], decoded.pass_erasure_lists[2],
         decoded.pass_erasure_lists[3], decoded.pass_erasure_lists[4]);
  check(decoded.pass_failures[1] == 5 && decoded.pass_failures[2] == 6 && decoded.pass_failures[3] == 0 &&
            decoded.pass_failures[4] == 0,
        "six failed columns at COL_PARITY 4: passes fail 5 rows, 6 columns, then nothing");
  check(decoded.pass_erasure_lists[2] == -1 && decoded.pass_erasure_lists[3] == 6 &&
            decoded.pass_erasure_lists[4] == 0,
        "six failed columns at COL_PARITY 4: pass 2 errors only, pass 3 erases the six columns");
  int erased_right = 1;
  for (int row = 0; row < geometry->rows; row++) {
    erased_right &= decoded.word_erasures[3][row] == 6;
    for (int slot = 0; slot < 6; slot++) erased_right &= decoded.erasure_pos[3][row][slot] == error_cols[slot];
  }
  check(erased_right, "six failed columns at COL_PARITY 4: every row of pass 3 erases columns 5, 7, 8, 15, 16, 18");

  // Send it as the only block of stream 0
  for (int passes = 1; passes <= DND_MAX_PASSES; passes++) latency[passes] = dnd_decode_latency(geometry, 4, passes);
  latency[0] = 0;
  dnd_system_init(system, geometry, latency, dnd_handoff_delay(geometry, 4));
  config.enable = 1;
  config.ring[0].base = 0x100000;
  config.ring[0].slots = 4;
  config.ring[0].stride = 0x400;
  dnd_system_config(system, &config);
  dnd_system_header(system, 10, 0x0000000000000001ull);
  dnd_system_block(system, &stream, 20, 20 + 479, &expected);

  // Check the record worked out by hand. Pass 3 gives all 24 rows the six failed columns as erasures,
  // and each of the five rows takes six nonzero fixes.
  const dnd_record_t *record = &expected.record;
  int bitmaps_clear = 1;
  for (int index = 0; index < DND_MAX_DIM / 8; index++) {
    bitmaps_clear &= !record->row_failed[index] && !record->col_failed[index];
  }
  printf("  record: rows failed %d, columns failed %d, corrected %d, erasures %d\n", record->stats.rows_uncorrectable,
         record->stats.cols_uncorrectable, record->stats.symbols_corrected, record->stats.erasures_used);
  check(expected.outcome == DND_OUTCOME_DECODED && record->passes == 4 && bitmaps_clear,
        "six failed columns at COL_PARITY 4: record marks no row or column failed");
  check(record->stats.rows_first_pass_errors == 5 && record->stats.rows_uncorrectable == 0 &&
            record->stats.cols_uncorrectable == 0 && record->stats.symbols_corrected == 30 &&
            record->stats.erasures_used == 144,
        "six failed columns at COL_PARITY 4: 30 symbols corrected with 144 erasures");
  int delivered_right = expected.data_bytes == dnd_delivered_bytes(geometry, 0);
  for (int row = 0; delivered_right && row < dnd_data_rows(geometry); row++) {
    delivered_right &= memcmp(&expected.data[row * dnd_data_cols(geometry)], block.byte[row],
                              (size_t)dnd_data_cols(geometry)) == 0;
  }
  check(delivered_right, "six failed columns at COL_PARITY 4: block delivered as encoded");
  dnd_expected_free(&expected);

  printf("schedule: ROW_PARITY 8, COL_PARITY 4, random blocks with 5 to 8 failed columns before a FAILED row pass\n");
  int in_range = 0;
  int agree = 0;
  const int trials = 8;
  for (int trial = 0; trial < trials; trial++) {
    uint8_t chosen_row[DND_MAX_DIM];
    uint8_t chosen_col[DND_MAX_DIM];
    const int col_count = 5 + trial % 4;
    const int row_count = 5 + (int)(dnd_random(&seed) % 4u);

    // Draw the rows and columns whose crossings hold the errors
    dnd_block_random(geometry, &seed, &block);
    memcpy(&received, &block, sizeof(received));
    choose_distinct(&seed, row_count, geometry->rows, chosen_row);
    choose_distinct(&seed, col_count, geometry->cols, chosen_col);
    for (int row = 0; row < geometry->rows; row++) {
      for (int col = 0; col < geometry->cols; col++) {
        if (chosen_row[row] && chosen_col[col]) received.byte[row][col] ^= (uint8_t)(1 + dnd_random(&seed) % 255u);
      }
    }

    // Add one error to some other rows, and in odd trials one to a chosen row outside the columns
    for (int row = 0; row < geometry->rows; row++) {
      if (chosen_row[row] || dnd_random(&seed) % 3u) continue;
      received.byte[row][dnd_random(&seed) % (uint32_t)geometry->cols] ^= (uint8_t)(1 + dnd_random(&seed) % 255u);
    }
    if (trial % 2) {
      int row = 0;
      int col = 0;
      while (!chosen_row[row]) row++;
      while (chosen_col[col]) col++;
      received.byte[row][col] ^= 0x5a;
    }

    dnd_stream_from_block(geometry, &received, &stream);
    dnd_frame(geometry, &stream, &framed);
    dnd_config_reset(&config, geometry);
    dnd_decode_block(geometry, &config, &framed, &decoded);
    failed_schedule(geometry, &received, config.passes, &want);
    const int shown = want.pass_failures[2] > geometry->col_parity && want.pass_failures[2] <= geometry->row_parity &&
                      want.erasure_lists[3] == want.pass_failures[2];
    const int same = same_as_schedule(geometry, config.passes, &want);
    printf("  block %d: %d rows by %d columns, failures per pass %d %d %d %d, rows failed %d, %s\n", trial, row_count,
           col_count, want.pass_failures[1], want.pass_failures[2], want.pass_failures[3], want.pass_failures[4],
           want.stats.rows_uncorrectable, same ? "model agrees" : "model DIFFERS");
    in_range += shown;
    agree += same;
  }
  check(in_range == trials, "random blocks: every pass 2 fails 5 to 8 columns and pass 3 erases them");
  check(agree == trials, "random blocks: FAILED passes agree with the test's own decoder and schedule");

  dnd_stream_free(&stream);
  free(system);
}

/* Raw blocks whose failed rows a column pass clears */

static void check_raw_marks(const char *name, const dnd_config_t *config, const dnd_stream_t *stream,
                            const uint8_t *rows_expected) {
  static dnd_decoded_t corrected_mode;
  dnd_config_t raw = *config;
  dnd_delivered_check_t result;
  char label[160];
  int rows_wrong = 0;
  int cols_wrong = 0;
  int cols_marked = 0;

  raw.raw_mode = 1;
  dnd_decode_block(geo, config, &framed, &corrected_mode);
  dnd_decode_block(geo, &raw, &framed, &decoded);

  // A column fails at the hand-off where the stored column differs from the sent one, as pass 1 fixed nothing
  for (int row = 0; row < geo->rows; row++) rows_wrong += decoded.row_failed[row] != rows_expected[row];
  for (int col = 0; col < geo->cols; col++) {
    int differs = 0;
    for (int row = 0; row < geo->rows; row++) differs |= framed.stored.byte[row][col] != block.byte[row][col];
    cols_wrong += decoded.col_failed[col] != differs;
    cols_marked += decoded.col_failed[col];
  }
  printf("  raw bitmaps: %d columns marked, corrected mode: %d rows and %d columns failed\n", cols_marked,
         corrected_mode.stats.rows_uncorrectable, corrected_mode.stats.cols_uncorrectable);

  snprintf(label, sizeof(label), "%s: corrected mode delivers the block as sent", name);
  check(unreported_bytes(config, stream, &corrected_mode, &corrected_mode, &result) == 0 && result.bytes_differ == 0 &&
            corrected_mode.stats.rows_uncorrectable == 0 && corrected_mode.stats.cols_uncorrectable == 0,
        label);
  snprintf(label, sizeof(label), "%s: raw bitmaps mark the rows failed at the hand-off", name);
  check(rows_wrong == 0, label);
  snprintf(label, sizeof(label), "%s: raw bitmaps mark the columns failed at the hand-off", name);
  check(cols_wrong == 0 && cols_marked > 0, label);
  snprintf(label, sizeof(label), "%s: raw counts equal those of corrected mode", name);
  check(memcmp(&decoded.stats, &corrected_mode.stats, sizeof(decoded.stats)) == 0, label);
  snprintf(label, sizeof(label), "%s: every raw byte that differs lies in a marked row or column", name);
  check(unreported_bytes(&raw, stream, &decoded, &decoded, &result) == 0 && result.bytes_differ > 0, label);
  printf("  raw block: %d bytes differ from those received\n", result.bytes_differ);

  // The bitmaps of corrected mode would leave those bytes unreported, which the check must catch
  snprintf(label, sizeof(label), "%s: the check fails on the bitmaps of corrected mode", name);
  check(unreported_bytes(&raw, stream, &decoded, &corrected_mode, &result) > 0, label);
}

static void test_raw_bitmaps(void) {
  dnd_stream_t stream;
  dnd_config_t config;
  uint64_t seed = 53;
  uint8_t rows_expected[DND_MAX_DIM];
  char name[96];
  const int late_row = 199;

  dnd_config_default(&config);
  dnd_stream_init(&stream);
  dnd_block_random(geo, &seed, &block);
  keep_sent_block();

  for (int passes = 2; passes <= 4; passes += 2) {
    config.passes = passes;

    snprintf(name, sizeof(name), "raw, byte inserted in row 70, %d passes", passes);
    printf("%s\n", name);
    dnd_stream_from_block(geo, &block, &stream);
    dnd_stream_insert(&stream, dnd_stream_index(geo, 70, 10), 0x5a, 0);
    dnd_frame(geo, &stream, &framed);
    {
      int rows[] = {70};
      check(only_lost(rows, 1), "only row 70 lost");
    }
    memset(rows_expected, 0, sizeof(rows_expected));
    rows_expected[70] = 1;
    check_raw_marks(name, &config, &stream, rows_expected);

    // Marks at A, A + 1 and A + 183 in row 199, so rows 201 to 207 hold rows 200 to 206
    snprintf(name, sizeof(name), "raw, rows from 200 stored one row late, %d passes", passes);
    printf("%s\n", name);
    dnd_stream_from_block(geo, &block, &stream);
    dnd_stream_insert(&stream, dnd_stream_index(geo, late_row, 100), 0x5a, 0);
    dnd_stream_mark(&stream, dnd_stream_index(geo, late_row, 1), 1);
    dnd_frame(geo, &stream, &framed);
    {
      int rows[] = {late_row, late_row + 1};
      int late = 1;
      for (int row = late_row + 2; row < geo->rows; row++) {
        if (memcmp(framed.stored.byte[row], block.byte[row - 1], (size_t)geo->cols) != 0) late = 0;
      }
      check(only_lost(rows, 2) && late, "rows 199 and 200 lost, rows 201 to 207 hold rows 200 to 206");
    }
    memset(rows_expected, 0, sizeof(rows_expected));
    rows_expected[late_row] = 1;
    rows_expected[late_row + 1] = 1;
    check_raw_marks(name, &config, &stream, rows_expected);
  }

  dnd_stream_free(&stream);
}

/* Lost marks kept to the end of the block */

static int lost_count(void) {
  int count = 0;
  for (int row = 0; row < geo->rows; row++) count += framed.lost[row] != 0;
  return count;
}

/* A lost mark left after the last pass fails every column, in both modes */
static void check_marks_kept(const char *name, const dnd_config_t *config, const dnd_stream_t *stream,
                             int rows_failed) {
  static dnd_decoded_t corrected_mode;
  dnd_config_t raw = *config;
  char label[160];
  int lost_unmarked = 0;
  int cols_marked = 0;

  raw.raw_mode = 1;
  dnd_decode_block(geo, config, &framed, &corrected_mode);
  dnd_decode_block(geo, &raw, &framed, &decoded);
  for (int row = 0; row < geo->rows; row++) {
    lost_unmarked += framed.lost[row] && !(corrected_mode.row_failed[row] && decoded.row_failed[row]);
  }
  for (int col = 0; col < geo->cols; col++) cols_marked += corrected_mode.col_failed[col] && decoded.col_failed[col];
  printf("  %d lost rows, rows failed %d, columns failed %d\n", lost_count(), corrected_mode.stats.rows_uncorrectable,
         corrected_mode.stats.cols_uncorrectable);

  snprintf(label, sizeof(label), "%s: every lost row failed", name);
  check(lost_unmarked == 0, label);
  snprintf(label, sizeof(label), "%s: every column failed and counted", name);
  check(cols_marked == geo->cols && corrected_mode.stats.cols_uncorrectable == geo->cols, label);
  snprintf(label, sizeof(label), "%s: %d rows failed", name, rows_failed);
  check(rows_failed < 0 || corrected_mode.stats.rows_uncorrectable == rows_failed, label);
  snprintf(label, sizeof(label), "%s: raw counts equal those of corrected mode", name);
  check(memcmp(&decoded.stats, &corrected_mode.stats, sizeof(decoded.stats)) == 0, label);
  tally_delivered(name, config, stream);
}

static void test_lost_marks(void) {
  dnd_stream_t stream;
  dnd_config_t config;
  uint64_t seed = 61;
  char name[96];
  const int spread_rows[] = {3, 15, 27, 39, 51, 63, 75, 87, 99, 111, 123, 135, 147, 159, 171, 183, 195};

  dnd_config_default(&config);
  dnd_stream_init(&stream);
  dnd_block_random(geo, &seed, &block);
  keep_sent_block();

  for (int passes = 2; passes <= 4; passes++) {
    config.passes = passes;

    // Take the one beat at row 0 column 0, marked
    snprintf(name, sizeof(name), "one-beat block, %d passes", passes);
    printf("%s\n", name);
    dnd_stream_truncate(&stream, 0);
    dnd_stream_append(&stream, block.byte[0][0], DND_TUSER_ROW_START);
    stream.beat[0].position = 0;
    dnd_stream_close(&stream);
    dnd_frame(geo, &stream, &framed);
    check(lost_count() == geo->rows, "one-beat block: every row lost");
    check_marks_kept(name, &config, &stream, geo->rows);

    // Cut the block at a row boundary
    const int received_rows[] = {8, 16, 17};
    for (size_t entry = 0; entry < sizeof(received_rows) / sizeof(received_rows[0]); entry++) {
      const int received = received_rows[entry];
      snprintf(name, sizeof(name), "block of %d received rows, %d passes", received, passes);
      printf("%s\n", name);
      dnd_stream_from_block(geo, &block, &stream);
      dnd_stream_truncate(&stream, dnd_stream_index(geo, received, 0));
      dnd_frame(geo, &stream, &framed);
      check(framed.rows_received == received && lost_count() == geo->rows - received && rows_stored_equal(0, received - 1),
            "rows received in place, the rest missing");
      check_marks_kept(name, &config, &stream, -1);
      check(decoded.stats.rows_first_pass_errors == geo->rows - received, "every missing row counts in pass 1");
    }

    // Drop the last byte of 16 or 17 rows, which leaves a single error in column 181
    for (int lost = geo->col_parity; lost <= geo->col_parity + 1; lost++) {
      snprintf(name, sizeof(name), "%d rows lost inside the block, %d passes", lost, passes);
      printf("%s\n", name);
      dnd_stream_from_block(geo, &block, &stream);
      for (int index = lost - 1; index >= 0; index--) {
        dnd_stream_delete(&stream, dnd_stream_index(geo, spread_rows[index], geo->cols - 1), 1);
      }
      dnd_frame(geo, &stream, &framed);
      check(only_lost(spread_rows, lost) && framed.rows_received == geo->rows, "only the rows cut short are lost");
      if (lost <= geo->col_parity) {
        check(decodes_clean(&config) && decoded.pass_erasure_lists[2] == lost, "pass 2 erases every lost row and corrects");
        tally_delivered(name, &config, &stream);
      } else {
        check_marks_kept(name, &config, &stream, lost);
      }
    }
  }

  // Cut the block inside row 207
  printf("block cut inside row 207, one pass\n");
  config.passes = 1;
  dnd_stream_from_block(geo, &block, &stream);
  dnd_stream_truncate(&stream, dnd_stream_index(geo, geo->rows - 1, 90));
  dnd_frame(geo, &stream, &framed);
  {
    int rows[] = {207};
    check(only_lost(rows, 1), "only row 207 lost");
  }
  check_marks_kept("block cut inside row 207, one pass", &config, &stream, 1);
  config.passes = 2;
  check(decodes_clean(&config), "block cut inside row 207 corrects in two passes");

  // Leave 12 columns with 9 errors each for an errors-only column pass, so the lost row keeps its mark
  printf("lost row and 12 failed columns, two passes, errors-only pass 2\n");
  config.passes = 2;
  config.policy[1] = DND_ERASE_NONE;
  dnd_stream_from_block(geo, &block, &stream);
  for (int row = 30; row < 39; row++) {
    for (int col = 0; col < 12; col++) dnd_stream_xor(&stream, dnd_stream_index(geo, row, col), (uint8_t)(0x21 + col));
  }
  dnd_stream_delete(&stream, dnd_stream_index(geo, 100, geo->cols - 1), 1);
  dnd_frame(geo, &stream, &framed);
  {
    int rows[] = {100};
    check(only_lost(rows, 1), "only row 100 lost");
  }
  check_marks_kept("lost row and 12 failed columns, two passes", &config, &stream, 10);

  report_delivered();
  dnd_stream_free(&stream);
}

/* Record layout and whole-block behaviour */

static void test_system(void) {
  dnd_system_t *system = malloc(sizeof(*system));
  dnd_stream_t stream;
  dnd_config_t config;
  dnd_expected_t expected;
  uint32_t latency[DND_MAX_PASSES + 1] = {0, 20000, 20000, 20000, 20000, 20000, 20000};
  uint64_t seed = 3;
  uint8_t bytes[DND_RECORD_BYTES];
  dnd_record_t unpacked;

  printf("system: header pairing and drops, one engine\n");
  dnd_stream_init(&stream);
  dnd_system_init(system, geo, latency, 340);
  dnd_system_engines(system, 1);
  dnd_config_default(&config);
  config.enable = 1;
  config.ring[2].base = 0x100000;
  config.ring[2].slots = 8;
  config.ring[2].stride = 0x9500;
  dnd_system_config(system, &config);
  dnd_block_random(geo, &seed, &block);
  dnd_stream_from_block(geo, &block, &stream);

  dnd_system_header(system, 10, 0x0200000000000001ull);
  dnd_system_header(system, 20, 0x0200000000000002ull);
  dnd_system_block(system, &stream, 20, 20 + 37855, &expected);
  check(expected.outcome == DND_OUTCOME_DECODED && expected.record.header == 0x0200000000000002ull &&
            (expected.record.flags & DND_FLAG_MULTI_HEADER) && expected.stale_headers == 1,
        "newest header taken, stale one counted");
  check(expected.slot == 0 && expected.slot_address == 0x100000, "first slot of the ring");
  dnd_record_pack(&expected.record, bytes);
  dnd_record_unpack(bytes, &unpacked);
  check(memcmp(&unpacked, &expected.record, sizeof(unpacked)) == 0, "record pack round trip");
  dnd_expected_free(&expected);

  dnd_system_header(system, 37900, 0x0200000000000003ull);
  dnd_system_block(system, &stream, 37876, 37876 + 499, &expected);
  check(expected.outcome == DND_OUTCOME_DROPPED_NO_HEADER, "header after the first beat belongs to the next block");
  dnd_system_block(system, &stream, 38500, 38500 + 499, &expected);
  check(expected.outcome == DND_OUTCOME_DROP_RECORD &&
            (expected.record.flags >> DND_FLAG_DROP_REASON_SHIFT & 7) == DND_DROP_ENGINE_BUSY,
        "truncated block dropped while the engine is busy");
  check(expected.record.header == 0x0200000000000003ull, "late header pairs with the following block");

  dnd_system_header(system, 39000, 0x0700000000000004ull);
  dnd_system_block(system, &stream, 39001, 39001 + 37855, &expected);
  check(expected.outcome == DND_OUTCOME_DROPPED_BAD_STREAM, "stream without a ring dropped");

  dnd_system_header(system, 80000, 0x0200000000000005ull);
  dnd_system_block(system, &stream, 80001, 80001 + 37855, &expected);
  check(expected.outcome == DND_OUTCOME_DECODED && expected.slot == 2, "slot after a drop record");
  dnd_expected_free(&expected);

  printf("system: ring change pending until the output reaches a block that carries it\n");
  dnd_system_init(system, geo, latency, 340);
  dnd_config_default(&config);
  config.enable = 1;
  config.ring[0].base = 0x100000;
  config.ring[0].slots = 8;
  config.ring[0].stride = 0x9500;
  check(dnd_system_commit(system, &config) == 0 && system->ring[0].change_pending, "first ring taken and pending");
  config.ring[0].slots = 4;
  check(dnd_system_commit(system, &config) == 0 && system->ring[0].change_pending,
        "second change before any block replaces the first");
  config.ring[0].slots = 8;
  check(dnd_system_commit(system, &config) == 0, "third change before any block taken");
  dnd_system_header(system, 100, 0x0000000000000001ull);
  dnd_system_block(system, &stream, 100, 100 + 37855, &expected);
  check(expected.ring_change == DND_RING_ADOPTED && expected.carries_change && expected.slot_address == 0x100000,
        "first block carries the change and adopts the last ring");
  config.ring[0].base = 0x180000;
  check(dnd_system_commit(system, &config) == 1u << DND_COMMIT_SWITCH_SHIFT, "change refused once captured");
  config.ring[0].base = 0x100000;
  dnd_system_output(system, &expected);
  dnd_expected_free(&expected);
  check(!system->ring[0].change_pending && !system->ring[0].switch_status, "adoption ends the pending change");

  config.ring[0].base = 0x200000;
  check(dnd_system_commit(system, &config) == 0 && system->ring[0].change_pending, "change to ring Y taken");
  dnd_system_header(system, 40000, 0x0000000000000002ull);
  dnd_system_block(system, &stream, 40000, 40000 + 37855, &expected);
  check(expected.ring_change == DND_RING_SWITCHED && (expected.record.flags & DND_FLAG_RING_SWITCH),
        "block on ring Y switches");
  config.ring[0].base = 0x300000;
  check(dnd_system_commit(system, &config) == 1u << DND_COMMIT_SWITCH_SHIFT,
        "change to ring Z refused once ring Y is captured");
  dnd_system_switch_clear(system, 0);
  check(dnd_system_commit(system, &config) == 1u << DND_COMMIT_SWITCH_SHIFT, "clear before the switch changes nothing");
  dnd_system_output(system, &expected);
  dnd_expected_free(&expected);
  check(system->ring[0].switch_status && !system->ring[0].change_pending && system->ring[0].old_producer == 1,
        "switch visible, change ended, old producer kept");
  check(dnd_system_commit(system, &config) == 1u << DND_COMMIT_SWITCH_SHIFT, "change refused while RING_SWITCH is set");
  dnd_system_switch_clear(system, 0);
  check(!system->ring[0].switch_status && !system->ring[0].change_pending, "clear after the switch");
  config.ring[0].stride = 0x9480;
  check(dnd_system_commit(system, &config) == 1u << DND_COMMIT_LAYOUT_SHIFT, "stride off the grid refused");
  config.ring[0].stride = 0x9500;
  config.passes = 13;
  config.policy[1] = DND_ERASE_FLAGS;
  check(dnd_system_commit(system, &config) == (DND_COMMIT_PASSES | DND_COMMIT_POLICY), "passes and policy refused");
  config.passes = 4;
  config.policy[1] = DND_ERASE_FAILED;
  check(dnd_system_commit(system, &config) == 0 && system->active.ring[0].base == 0x300000, "change to ring Z taken");

  printf("system: a ring without slots ends an uncaptured change\n");
  config.ring[0].slots = 0;
  check(dnd_system_commit(system, &config) == 0 && !system->ring[0].change_pending, "change to no slots not pending");
  config.ring[0].slots = 8;
  check(dnd_system_commit(system, &config) == 0 && system->ring[0].change_pending, "change back to ring Z pending");
  dnd_system_header(system, 80000, 0x0000000000000003ull);
  dnd_system_block(system, &stream, 80000, 80000 + 37855, &expected);
  check(expected.carries_change && expected.ring_change == DND_RING_SWITCHED && expected.slot_address == 0x300000,
        "block switches to ring Z");
  dnd_system_output(system, &expected);
  dnd_expected_free(&expected);
  dnd_system_switch_clear(system, 0);

  printf("system: a change back to the output ring before any block\n");
  config.ring[0].base = 0x400000;
  check(dnd_system_commit(system, &config) == 0, "change to ring W taken");
  config.ring[0].base = 0x300000;
  check(dnd_system_commit(system, &config) == 0 && system->ring[0].change_pending, "change back to ring Z pending");
  dnd_system_header(system, 120000, 0x0000000000000004ull);
  dnd_system_block(system, &stream, 120000, 120000 + 37855, &expected);
  check(expected.carries_change && expected.ring_change == DND_RING_KEPT && expected.slot == 1 &&
            !(expected.record.flags & DND_FLAG_RING_SWITCH),
        "block carries the change and stays in ring Z");
  dnd_system_output(system, &expected);
  dnd_expected_free(&expected);
  check(!system->ring[0].change_pending && !system->ring[0].switch_status && system->ring[0].switch_rises == 2,
        "change ends without a switch");

  dnd_stream_free(&stream);
  free(system);
}

/* A ring change left uncaptured by a refused drop record */
static void test_refused_drop(void) {
  dnd_system_t *system = malloc(sizeof(*system));
  dnd_stream_t stream;
  dnd_config_t config;
  dnd_expected_t expected;
  uint32_t latency[DND_MAX_PASSES + 1] = {0, 20000, 20000, 20000, 20000, 20000, 20000};
  int drop_records = 0;

  printf("system: a refused drop record captures no ring change\n");
  dnd_stream_init(&stream);
  dnd_stream_append(&stream, 0x42, DND_TUSER_ROW_START);
  dnd_stream_close(&stream);
  dnd_system_init(system, geo, latency, 340);
  dnd_config_default(&config);
  config.enable = 1;
  config.ring[0].base = 0x100000;
  config.ring[0].slots = 8;
  config.ring[0].stride = 0x9500;
  config.ring[1].base = 0x200000;
  config.ring[1].slots = 16;
  config.ring[1].stride = 0x9500;
  check(dnd_system_commit(system, &config) == 0, "rings of streams 0 and 1 taken");

  // Hold the three banks, one decoding and two until their engine-busy drops return them
  dnd_system_header(system, 100, 0x0100000000000001ull);
  dnd_system_block(system, &stream, 100, 100, &expected);
  check(expected.outcome == DND_OUTCOME_DECODED, "first block of stream 1 decodes");
  dnd_expected_free(&expected);
  dnd_system_header(system, 110, 0x0100000000000002ull);
  dnd_system_block(system, &stream, 110, 110, &expected);
  check(expected.outcome == DND_OUTCOME_DROP_RECORD, "second block dropped before the first one's hand-off");
  dnd_system_header(system, 115, 0x0100000000000003ull);
  dnd_system_block(system, &stream, 115, 115, &expected);
  check(expected.outcome == DND_OUTCOME_DROP_RECORD && expected.bank == 2,
        "third block takes the third bank and is dropped");

  // Fill the queue with twelve drop records of stream 1
  for (int index = 0; index < DND_DROP_QUEUE; index++) {
    const uint64_t arrival = 120 + (uint64_t)index;
    dnd_system_header(system, arrival, 0x0100000000000010ull + (uint64_t)index);
    dnd_system_block(system, &stream, arrival, arrival, &expected);
    drop_records += expected.outcome == DND_OUTCOME_DROP_RECORD;
  }
  check(drop_records == DND_DROP_QUEUE && system->drops_waiting == DND_DROP_QUEUE, "twelve drop records waiting");

  dnd_system_header(system, 200, 0x0000000000000020ull);
  dnd_system_block(system, &stream, 200, 200, &expected);
  check(expected.outcome == DND_OUTCOME_DROPPED_QUEUE_FULL && !expected.carries_change && system->count_queue_full == 1,
        "drop record of stream 0 refused, no change carried");
  check(system->ring[0].change_pending && !system->ring[0].change_captured, "RING_PENDING stays one, uncaptured");

  config.ring[0].base = 0x180000;
  check(dnd_system_commit(system, &config) == 0 && system->ring[0].change_pending &&
            system->active.ring[0].base == 0x180000,
        "later commit replaces the uncaptured change");

  // Free one queue entry, so the next drop record of stream 0 carries the new ring
  dnd_system_drop_returned(system, 300);
  dnd_system_header(system, 310, 0x0000000000000021ull);
  dnd_system_block(system, &stream, 310, 310, &expected);
  check(expected.outcome == DND_OUTCOME_DROP_RECORD && expected.carries_change &&
            expected.change_id == system->ring[0].change_id && expected.ring_change == DND_RING_ADOPTED &&
            expected.slot_address == 0x180000,
        "next drop record of stream 0 captures the replaced ring");
  config.ring[0].base = 0x1c0000;
  check(dnd_system_commit(system, &config) == 1u << DND_COMMIT_SWITCH_SHIFT, "change refused once captured");
  dnd_system_output(system, &expected);
  check(!system->ring[0].change_pending, "change ends when the output takes the capturing block");

  dnd_stream_free(&stream);
  free(system);
}

/* A commit at a block boundary with no idle cycle */
static void test_commit_boundary(void) {
  dnd_system_t *system = malloc(sizeof(*system));
  dnd_stream_t stream;
  dnd_config_t config;
  dnd_expected_t first;
  dnd_expected_t second;
  uint32_t latency[DND_MAX_PASSES + 1] = {0, 1000, 2000, 3000, 4000, 5000, 6000};
  uint64_t seed = 9;
  const uint64_t arrival = 50;
  const uint64_t tlast = arrival + (uint64_t)(geo->rows * geo->cols) - 1;

  printf("system: commit in the tlast cycle applies to the next block only\n");
  dnd_stream_init(&stream);
  dnd_block_random(geo, &seed, &block);
  dnd_stream_from_block(geo, &block, &stream);
  dnd_system_init(system, geo, latency, 340);
  dnd_config_default(&config);
  config.enable = 1;
  config.ring[0].base = 0x100000;
  config.ring[0].slots = 8;
  config.ring[0].stride = 0x9500;
  check(dnd_system_commit(system, &config) == 0, "four passes committed");

  dnd_system_header(system, arrival, 0x0000000000000001ull);
  dnd_system_header(system, tlast, 0x0000000000000002ull);
  dnd_system_start(system, arrival, &first);
  dnd_system_end(system, &stream, tlast, &first);
  config.passes = 2;
  config.raw_mode = 1;
  check(dnd_system_commit(system, &config) == 0, "two passes and raw mode committed at the tlast");
  dnd_system_start(system, tlast + 1, &second);
  dnd_system_end(system, &stream, tlast + (uint64_t)(geo->rows * geo->cols), &second);

  check(first.outcome == DND_OUTCOME_DECODED && first.record.passes == 4 && first.record.mode == 0 &&
            first.record.decode_time == tlast + 4000 && first.data_bytes == dnd_delivered_bytes(geo, 0),
        "block ending in the commit cycle keeps four passes");
  check(second.outcome == DND_OUTCOME_DECODED && second.record.passes == 2 && second.record.mode == 1 &&
            second.record.arrival_time == tlast + 1 &&
            second.record.decode_time == tlast + (uint64_t)(geo->rows * geo->cols) + 2000 &&
            second.data_bytes == dnd_delivered_bytes(geo, 1),
        "block starting the next cycle runs two passes in raw mode");

  dnd_expected_free(&first);
  dnd_expected_free(&second);
  dnd_stream_free(&stream);
  free(system);
}

/* Memory protection */

static uint8_t plain_out[DND_MAX_DIM * DND_MAX_DIM];
static uint8_t flipped_out[DND_MAX_DIM * DND_MAX_DIM];
static dnd_memory_t memory;
static dnd_memory_counts_t counts;

/* Decode the framed block and replay its reads, keeping the delivered bytes with and without flips */
static void run_memory(const dnd_config_t *config, const dnd_upset_t *upset, int upset_count) {
  const size_t size = dnd_delivered_bytes(geo, config->raw_mode);
  dnd_decode_block(geo, config, &framed, &decoded);
  dnd_delivered(geo, config->raw_mode, &framed, &decoded, plain_out);
  memcpy(flipped_out, plain_out, size);
  dnd_memory_block(geo, config, &framed, &decoded, upset, upset_count, &memory, &counts, flipped_out);
}

/* Delivered bytes changed by the flips */
static int bytes_changed(const dnd_config_t *config) {
  const size_t size = dnd_delivered_bytes(geo, config->raw_mode);
  int changed = 0;
  for (size_t index = 0; index < size; index++) changed += plain_out[index] != flipped_out[index];
  return changed;
}

static int counts_are(uint32_t corrected, uint32_t uncorrectable, uint32_t corrector_corrected,
                      uint32_t corrector_uncorrectable) {
  return counts.corrected == corrected && counts.uncorrectable == uncorrectable &&
         counts.corrector_corrected == corrector_corrected &&
         counts.corrector_uncorrectable == corrector_uncorrectable && counts.memory_error == (uncorrectable != 0);
}

static void print_counts(const char *mode) {
  printf("  %s: corrected %u, uncorrectable %u, corrector reads %u, drain reads %u, invariants %s\n", mode,
         counts.corrected, counts.uncorrectable, counts.corrector_reads, counts.drain_reads,
         counts.invariants_off ? "off" : "kept");
}

/* Drain reads of corrected mode, counted from the distinct words of each data row's bytes */
static uint32_t drain_reads_by_bytes(void) {
  uint32_t reads = 0;
  for (int row = 0; row < dnd_data_rows(geo); row++) {
    int previous = -1;
    for (int col = 0; col < dnd_data_cols(geo); col++) {
      const int word = dnd_stream_index(geo, row, col) / DND_WORD_BYTES;
      if (word != previous) reads++;
      previous = word;
    }
  }
  return reads;
}

static void test_memory_code(void) {
  static const struct {
    int bit;
    uint16_t column;
  } table[] = {{0, 7}, {1, 11}, {2, 13}, {3, 14}, {4, 19}, {83, 448}, {84, 31}, {85, 47}, {86, 55},
               {127, 217}, {128, 1}, {129, 2}, {136, 256}};
  uint8_t data[DND_WORD_BYTES];
  int distinct = 1;
  int odd = 1;

  printf("memory: columns of the word code\n");
  for (size_t entry = 0; entry < sizeof(table) / sizeof(table[0]); entry++) {
    char name[64];
    snprintf(name, sizeof(name), "column of bit %d is %u", table[entry].bit, table[entry].column);
    check(dnd_secded_column(table[entry].bit) == table[entry].column, name);
  }
  for (int bit = 0; bit < DND_CODE_BITS; bit++) {
    int weight = 0;
    for (int k = 0; k < DND_CHECK_BITS; k++) weight += dnd_secded_column(bit) >> k & 1;
    odd &= weight % 2 == 1;
    for (int other = 0; other < bit; other++) distinct &= dnd_secded_column(other) != dnd_secded_column(bit);
  }
  check(distinct && odd, "137 distinct columns of odd weight");

  memset(data, 0, sizeof(data));
  check(dnd_secded_encode(data) == 0, "zero data has zero check bits");
  data[0] = 0x01;
  data[15] = 0x80;
  check(dnd_secded_encode(data) == (7 ^ 217), "check bits of data bits 0 and 127");

  printf("memory: words written by the ingest\n");
  dnd_stream_t stream;
  uint64_t seed = 5;
  dnd_stream_init(&stream);
  dnd_block_random(geo, &seed, &block);
  dnd_stream_from_block(geo, &block, &stream);
  dnd_frame(geo, &stream, &framed);
  check(dnd_buffer_words(geo) == 2366 && framed.words_written == 2366, "full block writes 2366 words");
  dnd_stream_truncate(&stream, 183);
  dnd_frame(geo, &stream, &framed);
  check(framed.words_written == 12 && framed.word_written[11] && !framed.word_written[12],
        "row 0 and one byte of row 1 write words 0 to 11");
  dnd_stream_free(&stream);
}

/* Row 5 with six errors that pass 1 cannot fix and an errors-only pass 2 fixes one per column */
static void row_five_block(dnd_stream_t *stream, dnd_config_t *config) {
  dnd_stream_from_block(geo, &block, stream);
  for (int hit = 0; hit < 6; hit++) dnd_stream_xor(stream, dnd_stream_index(geo, 5, 32 * hit), (uint8_t)(0x21 + hit));
  dnd_frame(geo, stream, &framed);
  dnd_config_default(config);
  config->policy[1] = DND_ERASE_NONE;
}

static void test_memory_reads(void) {
  dnd_stream_t stream;
  dnd_config_t config;
  dnd_upset_t upset[2];
  uint64_t seed = 91;

  dnd_stream_init(&stream);
  dnd_block_random(geo, &seed, &block);

  printf("memory: single flip in word 58, read by the codeword of column 32 only\n");
  row_five_block(&stream, &config);
  upset[0] = (dnd_upset_t){58, 112};
  run_memory(&config, upset, 1);
  print_counts("corrected");
  check(decoded.pass_failures[1] == 1 && decoded.pass_failures[2] == 0, "row 5 fails pass 1 and pass 2 fixes it");
  check(decoded.errata_count[2][32] == 1 && decoded.errata_pos[2][32][0] == 5 && decoded.errata_count[2][33] == 0,
        "errata of column 32 are row 5");
  check(counts_are(1, 0, 1, 0) && counts.corrector_reads == 6 && !counts.invariants_off,
        "corrected mode counts the flip once and scrubs it");
  check(counts.drain_reads == drain_reads_by_bytes(), "drain reads every word of each data row");
  check(bytes_changed(&config) == 0, "corrected word delivers the true bytes");
  config.raw_mode = 1;
  run_memory(&config, upset, 1);
  print_counts("raw");
  check(counts_are(2, 0, 1, 0) && counts.drain_reads == 2366, "raw mode counts the corrector read and the drain read");
  check(bytes_changed(&config) == 0, "raw mode delivers the received bytes");

  printf("memory: double flip in word 58, poisoned by the corrector\n");
  row_five_block(&stream, &config);
  upset[1] = (dnd_upset_t){58, 113};
  run_memory(&config, upset, 2);
  print_counts("corrected");
  check(counts_are(0, 2, 0, 1) && counts.invariants_off && memory.poisoned[58],
        "poisoned word counts at the drain too");
  check(bytes_changed(&config) == 1 && flipped_out[5 * 172 + 32] == (plain_out[5 * 172 + 32] ^ 0x03),
        "byte of row 5 column 32 delivered with both flips");
  config.raw_mode = 1;
  run_memory(&config, upset, 2);
  check(counts_are(0, 2, 0, 1) && !memory.poisoned[58], "raw mode counts both reads without poisoning");
  check(bytes_changed(&config) == 1 && flipped_out[942] == (plain_out[942] ^ 0x03), "raw byte 942 delivered flipped");

  printf("memory: flips in word 100 of a clean block\n");
  dnd_stream_from_block(geo, &block, &stream);
  dnd_frame(geo, &stream, &framed);
  dnd_config_default(&config);
  upset[0] = (dnd_upset_t){100, 3};
  upset[1] = (dnd_upset_t){100, 17};
  run_memory(&config, upset, 2);
  print_counts("data bits 3 and 17");
  check(counts_are(0, 1, 0, 0) && counts.corrector_reads == 0 && counts.invariants_off,
        "double data flip found by the drain");
  check(bytes_changed(&config) == 2 && flipped_out[8 * 172 + 144] == (plain_out[8 * 172 + 144] ^ 0x08) &&
            flipped_out[8 * 172 + 146] == (plain_out[8 * 172 + 146] ^ 0x02),
        "row 8 columns 144 and 146 delivered wrong");
  config.raw_mode = 1;
  run_memory(&config, upset, 2);
  check(counts_are(0, 1, 0, 0) && flipped_out[1600] == (plain_out[1600] ^ 0x08) &&
            flipped_out[1602] == (plain_out[1602] ^ 0x02) && bytes_changed(&config) == 2,
        "raw bytes 1600 and 1602 delivered wrong");
  config.raw_mode = 0;
  upset[0] = (dnd_upset_t){100, 128};
  upset[1] = (dnd_upset_t){100, 130};
  run_memory(&config, upset, 2);
  print_counts("check bits 0 and 2");
  check(counts_are(0, 1, 0, 0) && !counts.invariants_off && bytes_changed(&config) == 0,
        "double check-bit flip flags the block and delivers the true bytes");
  upset[0] = (dnd_upset_t){100, 3};
  upset[1] = (dnd_upset_t){100, 129};
  run_memory(&config, upset, 2);
  check(counts_are(0, 1, 0, 0) && counts.invariants_off && bytes_changed(&config) == 1 &&
            flipped_out[8 * 172 + 144] == (plain_out[8 * 172 + 144] ^ 0x08),
        "data and check flip changes the data bit alone");
  upset[1] = (dnd_upset_t){100, 3};
  run_memory(&config, upset, 2);
  check(counts_are(0, 0, 0, 0) && bytes_changed(&config) == 0, "two upsets of one bit cancel");

  printf("memory: word 22 holds data of rows 1 and 2\n");
  upset[0] = (dnd_upset_t){22, 7};
  run_memory(&config, upset, 1);
  check(counts_are(2, 0, 0, 0) && bytes_changed(&config) == 0, "drain reads word 22 twice and corrects it each time");
  config.raw_mode = 1;
  run_memory(&config, upset, 1);
  check(counts_are(1, 0, 0, 0), "raw drain reads word 22 once");
  config.raw_mode = 0;
  upset[1] = (dnd_upset_t){22, 14 * 8};
  run_memory(&config, upset, 2);
  check(counts_are(0, 2, 0, 0) && bytes_changed(&config) == 2 &&
            flipped_out[1 * 172 + 170] == (plain_out[1 * 172 + 170] ^ 0x80) &&
            flipped_out[2 * 172 + 2] == (plain_out[2 * 172 + 2] ^ 0x01),
        "each row read of word 22 delivers its own flipped byte");

  printf("memory: flip in word 2275 of parity row 200\n");
  upset[0] = (dnd_upset_t){2275, 9};
  run_memory(&config, upset, 1);
  check(counts_are(0, 0, 0, 0) && counts.drain_reads == drain_reads_by_bytes(), "corrected drain skips parity rows");
  config.raw_mode = 1;
  run_memory(&config, upset, 1);
  check(counts_are(1, 0, 0, 0), "raw drain reads the parity row");
  config.raw_mode = 0;
  upset[1] = (dnd_upset_t){2275, 12};
  run_memory(&config, upset, 2);
  check(counts_are(0, 0, 0, 0) && counts.invariants_off, "unread double data flip still turns the invariants off");

  printf("memory: injection into rows lost or missing after a cut in row 200\n");
  dnd_stream_truncate(&stream, 200 * 182 + 2);
  dnd_frame(geo, &stream, &framed);
  dnd_config_default(&config);
  check(framed.words_written == 2276 && framed.lost[200] && framed.lost[207], "cut block writes words 0 to 2275");
  config.inject = (dnd_inject_t){1, 2276, 5, 6};
  run_memory(&config, NULL, 0);
  check(counts_are(0, 0, 0, 0) && memory.data_flip[2276][0] == 0, "word of a missing row is not flipped");
  check(decoded.pass_erasure_lists[2] == 8 && decoded.errata_count[2][0] == 8 && decoded.errata_pos[2][0][0] == 200 &&
            decoded.errata_pos[2][0][7] == 207,
        "column 0 lists rows 200 to 207, a received byte among them");
  config.inject = (dnd_inject_t){1, 2275, 9, 9};
  run_memory(&config, NULL, 0);
  print_counts("corrected");
  check(counts_are(1, 0, 1, 0) && counts.corrector_reads == 8 * 182, "equal bits flip one, scrubbed at the first read");
  config.raw_mode = 1;
  run_memory(&config, NULL, 0);
  print_counts("raw");
  check(counts_are(17, 0, 16, 0), "raw mode counts 16 column reads and the drain read");
  config.inject = (dnd_inject_t){0, 2275, 9, 9};
  run_memory(&config, NULL, 0);
  check(counts_are(0, 0, 0, 0), "disabled injection flips nothing");
  config.inject = (dnd_inject_t){1, 2275, 137, 255};
  run_memory(&config, NULL, 0);
  check(counts_are(0, 0, 0, 0), "positions of 137 and above flip nothing");
  config.inject = (dnd_inject_t){1, 2275, 136, 255};
  run_memory(&config, NULL, 0);
  check(counts_are(17, 0, 16, 0) && memory.check_flip[2275] == 0x100, "position 136 flips check bit 8");

  dnd_stream_free(&stream);
}

/* Word by word replay of the buffer with real check bits, for the cross-check */

typedef struct {
  uint8_t data[DND_MAX_WORDS][DND_WORD_BYTES];
  uint16_t check[DND_MAX_WORDS];
} concrete_buffer_t;

static concrete_buffer_t concrete;
static dnd_decoded_t pass_snapshot[DND_MAX_PASSES + 1];
static uint8_t concrete_out[DND_MAX_DIM * DND_MAX_DIM];
static uint16_t spec_column[DND_CODE_BITS];

/* Columns as the interface specification lists them, weight counted by clearing the lowest bit */
static void spec_columns(void) {
  int bit = 0;
  for (int weight = 3; weight <= 5; weight += 2) {
    for (int value = 0; value < 512 && bit < DND_DATA_BITS; value++) {
      int ones = 0;
      for (int rest = value; rest; rest &= rest - 1) ones++;
      if (ones == weight) spec_column[bit++] = (uint16_t)value;
    }
  }
  for (int k = 0; k < DND_CHECK_BITS; k++) spec_column[DND_DATA_BITS + k] = (uint16_t)(1u << k);
}

static uint16_t spec_encode(const uint8_t *data) {
  uint16_t check = 0;
  for (int bit = 0; bit < DND_DATA_BITS; bit++) {
    if (data[bit / 8] & (1u << (bit % 8))) check ^= spec_column[bit];
  }
  return check;
}

static void concrete_flip(int word, int bit) {
  if (bit < DND_DATA_BITS) {
    concrete.data[word][bit / 8] ^= (uint8_t)(1u << (bit % 8));
  } else {
    concrete.check[word] ^= (uint16_t)(1u << (bit - DND_DATA_BITS));
  }
}

/* Read a word into data, correcting one flipped bit, and tell how the read came out */
static int concrete_read(int word, uint8_t *data) {
  const uint16_t syndrome = spec_encode(concrete.data[word]) ^ concrete.check[word];
  memcpy(data, concrete.data[word], DND_WORD_BYTES);
  if (syndrome == 0) return DND_READ_INTACT;
  for (int bit = 0; bit < DND_CODE_BITS; bit++) {
    if (spec_column[bit] != syndrome) continue;
    if (bit < DND_DATA_BITS) data[bit / 8] ^= (uint8_t)(1u << (bit % 8));
    return DND_READ_CORRECTED;
  }
  return DND_READ_UNCORRECTABLE;
}

static void concrete_count(int outcome, int corrector, dnd_memory_counts_t *tally) {
  if (outcome == DND_READ_CORRECTED) {
    tally->corrected++;
    if (corrector) tally->corrector_corrected++;
  } else if (outcome == DND_READ_UNCORRECTABLE) {
    tally->uncorrectable++;
    if (corrector) tally->corrector_uncorrectable++;
  }
}

/* Store the framed block, flip, run the corrector with the fixes of each pass, and drain */
static void concrete_block(const dnd_config_t *config, const dnd_upset_t *upset, int upset_count,
                           dnd_memory_counts_t *tally) {
  const int cols = geo->cols;
  uint8_t data[DND_WORD_BYTES];

  memset(&concrete, 0, sizeof(concrete));
  memset(tally, 0, sizeof(*tally));

  // Take each pass's fixes from the bytes before and after it
  for (int pass = 1; pass <= config->passes; pass++) {
    dnd_config_t partial = *config;
    partial.passes = pass;
    dnd_decode_block(geo, &partial, &framed, &pass_snapshot[pass]);
  }

  // Write the words that received a byte, with the fixes of pass 1 unless raw, then flip
  const dnd_matrix_t *written = config->raw_mode ? &framed.stored : &pass_snapshot[1].corrected;
  for (int word = 0; word < DND_MAX_WORDS; word++) {
    if (!framed.word_written[word]) continue;
    for (int lane = 0; lane < DND_WORD_BYTES; lane++) {
      const int address = word * DND_WORD_BYTES + lane;
      if (address < geo->rows * cols) concrete.data[word][lane] = written->byte[address / cols][address % cols];
    }
    concrete.check[word] = spec_encode(concrete.data[word]);
  }
  const dnd_inject_t *inject = &config->inject;
  if (inject->enable && framed.word_written[inject->word]) {
    if (inject->bit_a < DND_CODE_BITS) concrete_flip(inject->word, inject->bit_a);
    if (inject->bit_b < DND_CODE_BITS && inject->bit_b != inject->bit_a) concrete_flip(inject->word, inject->bit_b);
  }
  for (int index = 0; index < upset_count; index++) concrete_flip(upset[index].word, upset[index].bit);

  for (int pass = 2; pass <= config->passes; pass++) {
    const int row_pass = pass % 2 == 1;
    const dnd_matrix_t *before = &pass_snapshot[pass - 1].corrected;
    const dnd_matrix_t *after = &pass_snapshot[pass].corrected;
    for (int index = 0; index < (row_pass ? geo->rows : cols); index++) {
      const int errata = decoded.errata_count[pass][index];
      int done[DND_MAX_PARITY];
      for (int entry = 0; entry < errata; entry++) {
        const int position = decoded.errata_pos[pass][index][entry];
        const int address = row_pass ? index * cols + position : position * cols + index;
        const int word = address / DND_WORD_BYTES;
        done[entry] = word;
        int seen = 0;
        for (int other = 0; other < entry; other++) seen |= done[other] == word;
        if (seen) continue;

        const int outcome = concrete_read(word, data);
        concrete_count(outcome, 1, tally);
        if (config->raw_mode) continue;

        // Add every fix of the codeword that falls in this word
        for (int lane = 0; lane < DND_WORD_BYTES; lane++) {
          const int byte = word * DND_WORD_BYTES + lane;
          const int row = byte / cols;
          const int col = byte % cols;
          if (row >= geo->rows || (row_pass ? row != index : col != index)) continue;
          data[lane] ^= before->byte[row][col] ^ after->byte[row][col];
        }
        memcpy(concrete.data[word], data, DND_WORD_BYTES);
        concrete.check[word] = spec_encode(data) ^ (outcome == DND_READ_UNCORRECTABLE ? DND_POISON : 0);
      }
    }
  }

  // Drain row by row, or every word once in raw mode
  if (config->raw_mode) {
    for (int word = 0; word < dnd_buffer_words(geo); word++) {
      concrete_count(concrete_read(word, data), 0, tally);
      for (int lane = 0; lane < DND_WORD_BYTES; lane++) {
        if (word * DND_WORD_BYTES + lane < geo->rows * cols) concrete_out[word * DND_WORD_BYTES + lane] = data[lane];
      }
    }
    return;
  }
  for (int row = 0; row < dnd_data_rows(geo); row++) {
    for (int col = 0; col < dnd_data_cols(geo); col++) {
      const int address = row * cols + col;
      if (col == 0 || address % DND_WORD_BYTES == 0) {
        concrete_count(concrete_read(address / DND_WORD_BYTES, data), 0, tally);
      }
      concrete_out[row * dnd_data_cols(geo) + col] = data[address % DND_WORD_BYTES];
    }
  }
}

/* Random blocks with errors, lost rows and upsets on words that the corrector reads */
static void test_memory_replay(void) {
  dnd_stream_t stream;
  dnd_config_t config;
  dnd_upset_t upset[DND_MAX_UPSETS];
  dnd_memory_counts_t tally;
  uint64_t seed = 2024;
  int trials = 0;
  int agree = 0;
  long reads = 0;
  long flagged = 0;

  printf("memory: replay of random blocks word by word with real check bits\n");
  spec_columns();
  dnd_stream_init(&stream);
  for (int trial = 0; trial < 12; trial++) {
    dnd_block_random(geo, &seed, &block);
    dnd_stream_from_block(geo, &block, &stream);
    const int errors = 100 + (int)(dnd_random(&seed) % 600);
    for (int index = 0; index < errors; index++) {
      const int beat = (int)(dnd_random(&seed) % (uint32_t)stream.count);
      dnd_stream_xor(&stream, beat, (uint8_t)(1 + dnd_random(&seed) % 255));
    }
    for (int lost = 0; lost < trial % 4; lost++) {
      dnd_stream_mark(&stream, dnd_stream_index(geo, (int)(dnd_random(&seed) % 200) + 1, 0), 0);
    }
    dnd_frame(geo, &stream, &framed);
    dnd_config_default(&config);
    config.raw_mode = trial % 2;
    config.passes = 2 + trial % 5;

    // Flip one or two bits in words that the corrector reads, one bit only in every third block
    const int double_flips = trial % 3 != 0;
    dnd_decode_block(geo, &config, &framed, &decoded);
    int count = 0;
    for (int attempt = 0; attempt < 200 && count < DND_MAX_UPSETS - 1; attempt++) {
      const int pass = 2 + (int)(dnd_random(&seed) % (uint32_t)(config.passes - 1));
      const int index = (int)(dnd_random(&seed) % (uint32_t)(pass % 2 ? geo->rows : geo->cols));
      if (!decoded.errata_count[pass][index]) continue;
      const int position = decoded.errata_pos[pass][index][0];
      const int address = pass % 2 ? index * geo->cols + position : position * geo->cols + index;
      const int word = address / DND_WORD_BYTES;
      int used = 0;
      for (int other = 0; other < count; other++) used |= upset[other].word == word;
      if (used) continue;
      const int bit = (int)(dnd_random(&seed) % DND_CODE_BITS);
      upset[count++] = (dnd_upset_t){word, bit};
      if (double_flips && dnd_random(&seed) % 2) upset[count++] = (dnd_upset_t){word, (bit + 1) % DND_CODE_BITS};
    }
    config.inject = (dnd_inject_t){1, (int)(dnd_random(&seed) % 2400), (int)(dnd_random(&seed) % 140),
                                   (int)(dnd_random(&seed) % 140)};
    if (!double_flips) config.inject.bit_b = config.inject.bit_a;
    for (int other = 0; other < count; other++) {
      if (upset[other].word == config.inject.word) config.inject.enable = 0;
    }

    run_memory(&config, upset, count);
    concrete_block(&config, upset, count, &tally);
    const size_t size = dnd_delivered_bytes(geo, config.raw_mode);
    const int same = tally.corrected == counts.corrected && tally.uncorrectable == counts.uncorrectable &&
                     tally.corrector_corrected == counts.corrector_corrected &&
                     tally.corrector_uncorrectable == counts.corrector_uncorrectable &&
                     memcmp(concrete_out, flipped_out, size) == 0;
    if (!same) {
      printf("  trial %d, %s, %d passes, %d upsets: model %u corrected %u uncorrectable, replay %u and %u\n", trial,
             config.raw_mode ? "raw" : "corrected", config.passes, count, counts.corrected, counts.uncorrectable,
             tally.corrected, tally.uncorrectable);
    }
    trials++;
    agree += same;
    reads += counts.corrector_reads + counts.drain_reads;
    flagged += counts.memory_error;
  }
  printf("  %d blocks, %ld reads, %ld with memory_error, %d agree\n", trials, reads, flagged, agree);
  check(agree == trials, "model agrees with the word by word replay");
  check(flagged > 0 && flagged < trials, "replay covers blocks with and without memory_error");
  dnd_stream_free(&stream);
}

/* Small geometry, where data rows 1 and 2 share word 2 */
static void test_memory_small(void) {
  const dnd_geometry_t small = {24, 20, 4, 6, 2};
  static uint8_t out[DND_MAX_DIM * DND_MAX_DIM];
  dnd_stream_t stream;
  dnd_config_t config;
  dnd_upset_t upset = {2, 20};
  uint64_t seed = 12;

  printf("memory: small geometry\n");
  dnd_stream_init(&stream);
  dnd_block_random(&small, &seed, &block);
  dnd_stream_from_block(&small, &block, &stream);
  dnd_frame(&small, &stream, &framed);
  dnd_config_default(&config);
  dnd_decode_block(&small, &config, &framed, &decoded);
  dnd_delivered(&small, 0, &framed, &decoded, out);
  dnd_memory_block(&small, &config, &framed, &decoded, &upset, 1, &memory, &counts, out);
  check(dnd_buffer_words(&small) == 30 && framed.words_written == 30, "small block writes 30 words");
  check(counts.drain_reads == 31 && counts_are(2, 0, 0, 0), "corrected drain reads 31 words, word 2 twice");
  config.raw_mode = 1;
  dnd_memory_block(&small, &config, &framed, &decoded, &upset, 1, &memory, &counts, NULL);
  check(counts.drain_reads == 30 && counts_are(1, 0, 0, 0), "raw drain reads 30 words");
  dnd_stream_free(&stream);
}

/* Memory fields of the record and the two counters */
static void test_memory_system(void) {
  dnd_system_t *system = malloc(sizeof(*system));
  uint32_t latency[DND_MAX_PASSES + 1] = {0, 20000, 20000, 20000, 20000, 20000, 20000};
  dnd_stream_t stream;
  dnd_config_t config;
  dnd_expected_t expected;
  dnd_record_t record;
  dnd_record_t unpacked;
  uint8_t bytes[DND_RECORD_BYTES];
  uint64_t seed = 91;

  printf("memory: record fields\n");
  memset(&record, 0, sizeof(record));
  record.memory_corrected = 0x1234;
  record.memory_uncorrectable = 0xbeef;
  record.flags = DND_FLAG_MEMORY_ERROR;
  dnd_record_pack(&record, bytes);
  int reserved_zero = 1;
  for (int index = 116; index < DND_RECORD_BYTES; index++) reserved_zero &= bytes[index] == 0;
  check(bytes[112] == 0x34 && bytes[113] == 0x12 && bytes[114] == 0xef && bytes[115] == 0xbe && bytes[108] == 0x00 &&
            bytes[109] == 0x02 && reserved_zero,
        "memory counts in bytes 112 to 115, flag bit 9");
  dnd_record_unpack(bytes, &unpacked);
  check(memcmp(&unpacked, &record, sizeof(record)) == 0, "memory fields round trip");

  printf("memory: counters add at the output, a discarded block its corrector reads alone\n");
  dnd_stream_init(&stream);
  dnd_block_random(geo, &seed, &block);
  row_five_block(&stream, &config);
  dnd_system_init(system, geo, latency, 340);
  config.enable = 1;
  config.ring[0].base = 0x100000;
  config.ring[0].slots = 2;
  config.ring[0].stride = 0x9500;
  dnd_system_config(system, &config);

  // Poison word 58 by upsets, so the block counts the corrector read and the drain read
  dnd_system_header(system, 100, 0);
  dnd_system_start(system, 100, &expected);
  expected.upset[0] = (dnd_upset_t){58, 112};
  expected.upset[1] = (dnd_upset_t){58, 113};
  expected.upset_count = 2;
  dnd_system_end(system, &stream, 100 + 37855, &expected);
  check(expected.record.memory_corrected == 0 && expected.record.memory_uncorrectable == 2 &&
            (expected.record.flags & DND_FLAG_MEMORY_ERROR),
        "record counts both reads and sets the flag");
  check(dnd_system_reach(system, &expected, expected.ready + DND_OUTPUT_DELAY) == DND_REACH_RECORD &&
            system->count_memory_uncorrectable == 0,
        "nothing added before the output is done");
  dnd_system_output(system, &expected);
  dnd_system_output(system, &expected);
  check(system->count_memory_corrected == 0 && system->count_memory_uncorrectable == 2 &&
            system->memory_uncorrectable_raises == 1 && system->memory_corrected_raises == 0,
        "counter adds the block once");
  dnd_system_output_finished(system, expected.ready + 5000);
  dnd_expected_free(&expected);

  // Inject the same double flip, and discard the block at the full ring
  config.inject = (dnd_inject_t){1, 58, 112, 113};
  dnd_system_config(system, &config);
  dnd_system_header(system, 60000, 0);
  dnd_system_start(system, 60000, &expected);
  dnd_system_end(system, &stream, 60000 + 37855, &expected);
  check(expected.memory.uncorrectable == 2 && expected.memory.corrector_uncorrectable == 1,
        "injected block counts two reads, one of the corrector");
  check(dnd_system_reach(system, &expected, dnd_system_reach_cycle(system, &expected)) == DND_REACH_DISCARD,
        "ring of two slots is full");
  dnd_system_output(system, &expected);
  check(system->count_memory_uncorrectable == 3 && system->memory_uncorrectable_raises == 2,
        "discarded block adds its corrector read alone");
  dnd_expected_free(&expected);

  // Flip one bit, which the corrector scrubs
  config.inject = (dnd_inject_t){1, 58, 112, 112};
  dnd_system_config(system, &config);
  dnd_system_consumer(system, 0, 1);
  dnd_system_header(system, 120000, 0);
  dnd_system_start(system, 120000, &expected);
  dnd_system_end(system, &stream, 120000 + 37855, &expected);
  check(dnd_system_reach(system, &expected, dnd_system_reach_cycle(system, &expected)) == DND_REACH_RECORD &&
            expected.record.memory_corrected == 1 && !(expected.record.flags & DND_FLAG_MEMORY_ERROR),
        "single flip counted once in the record");
  dnd_system_output(system, &expected);
  check(system->count_memory_corrected == 1 && system->count_memory_uncorrectable == 3 &&
            system->memory_corrected_raises == 1 && system->memory_uncorrectable_raises == 2,
        "corrected counter and its cause");
  dnd_expected_free(&expected);

  dnd_stream_free(&stream);
  free(system);
}

/* Latency table of the interface specification, section Latency */

static const dnd_geometry_t small_geometry = {24, 20, 4, 6, 2};

static const struct {
  const char *build;
  const dnd_geometry_t *geometry;
  int lanes;
  uint32_t handoff;
  uint32_t latency[DND_MAX_PASSES];
  int sustained_two;
  int sustained_one;
} latency_table[] = {
    {"P = 4", &dnd_geometry_default, 4, 350,
     {354, 13195, 26168, 39009, 51982, 64823, 77796, 90637, 103610, 116451, 129424, 142265}, 6, 3},
    {"P = 8", &dnd_geometry_default, 8, 301,
     {305, 6254, 11821, 17770, 23337, 29286, 34853, 40802, 46369, 52318, 57885, 63834}, 12, 6},
    {"P = 16", &dnd_geometry_default, 16, 277,
     {281, 6195, 10438, 16352, 20595, 26509, 30752, 36666, 40909, 46823, 51066, 56980}, 12, 6},
    {"small geometry", &small_geometry, 4, 85, {89, 376, 612, 899, 1135, 1422, 1658, 1945, 2181, 2468, 2704, 2991}, 4,
     2},
};

#define LATENCY_BUILDS (sizeof(latency_table) / sizeof(latency_table[0]))

static uint64_t block_beats(const dnd_geometry_t *geometry) {
  return (uint64_t)geometry->rows * (uint64_t)geometry->cols;
}

/* Largest pass count whose L meets the rule of the specification for back-to-back blocks */
static int sustained_by_rule(const dnd_geometry_t *geometry, const uint32_t *latency, int engines) {
  const uint64_t beats = block_beats(geometry);
  const uint64_t period = beats + 64;
  uint64_t bound = period + 1;
  int sustained = 0;

  if (engines > 1) {
    bound = 2 * period + 1;
    if (period + beats + 1 < bound) bound = period + beats + 1;
    if (2 * period + 64 < bound) bound = 2 * period + 64;
  }
  for (int passes = 1; passes <= dnd_max_passes(engines); passes++) {
    if (latency[passes] <= bound) sustained = passes;
  }
  return sustained;
}

/* Admission reads only the cycles, so one beat stands in for every block of the runs below */
static dnd_stream_t beat_stream;

static void beat_stream_ready(void) {
  if (beat_stream.count) return;
  dnd_stream_init(&beat_stream);
  dnd_stream_append(&beat_stream, 0, DND_TUSER_ROW_START);
  dnd_stream_close(&beat_stream);
}

static void run_system(dnd_system_t *system, const dnd_geometry_t *geometry, const uint32_t *latency,
                       uint32_t handoff, int engines, int passes) {
  dnd_config_t config;

  beat_stream_ready();
  dnd_system_init(system, geometry, latency, handoff);
  dnd_system_engines(system, engines);
  dnd_config_default(&config);
  config.enable = 1;
  config.passes = passes;
  config.ring[0].base = 0x100000;
  config.ring[0].slots = 64;
  config.ring[0].stride = (uint32_t)((dnd_min_slot_stride(geometry) + 255) / 256 * 256);
  check(dnd_system_commit(system, &config) == 0, "run configuration committed");
}

static void run_passes(dnd_system_t *system, int passes) {
  dnd_config_t config = system->active;
  config.passes = passes;
  check(dnd_system_commit(system, &config) == 0, "pass count committed");
}

/* One block with its header. The output is taken to return the buffer in the cycle after the block is
   ready, so only the engine and bank rules can drop a block. */
static int run_block(dnd_system_t *system, uint64_t arrival, uint64_t tlast, dnd_expected_t *expected) {
  dnd_system_header(system, arrival, 0);
  dnd_system_start(system, arrival, expected);
  dnd_system_end(system, &beat_stream, tlast, expected);
  if (expected->buffer >= 0) dnd_system_buffer_free(system, expected->buffer, expected->ready + 1);
  dnd_expected_free(expected);
  return expected->outcome;
}

static int drop_reason(const dnd_expected_t *expected) {
  if (!(expected->record.flags & DND_FLAG_DROPPED)) return DND_DROP_NONE;
  return expected->record.flags >> DND_FLAG_DROP_REASON_SHIFT & 7;
}

/* Whether a run of full-length blocks at 64-cycle gaps keeps every block */
static int run_keeps_all(const dnd_geometry_t *geometry, const uint32_t *latency, uint32_t handoff, int engines,
                         int passes, int blocks) {
  dnd_system_t *system = malloc(sizeof(*system));
  const uint64_t period = block_beats(geometry) + 64;
  dnd_expected_t expected;
  int kept = 1;

  run_system(system, geometry, latency, handoff, engines, passes);
  for (int index = 0; index < blocks && kept; index++) {
    const uint64_t arrival = 1000 + (uint64_t)index * period;
    kept = run_block(system, arrival, arrival + block_beats(geometry) - 1, &expected) == DND_OUTCOME_DECODED &&
           expected.engine == (engines > 1 ? index % 2 : 0);
  }
  free(system);
  return kept;
}

static void test_latency(void) {
  char name[128];

  printf("latency: table of the interface specification, one to twelve passes\n");
  for (size_t entry = 0; entry < LATENCY_BUILDS; entry++) {
    const dnd_geometry_t *geometry = latency_table[entry].geometry;
    const int lanes = latency_table[entry].lanes;
    uint32_t latency[DND_MAX_PASSES + 1] = {0};

    snprintf(name, sizeof(name), "D0 of %s", latency_table[entry].build);
    check(dnd_handoff_delay(geometry, lanes) == latency_table[entry].handoff, name);
    for (int passes = 1; passes <= DND_MAX_PASSES; passes++) {
      latency[passes] = dnd_decode_latency(geometry, lanes, passes);
      snprintf(name, sizeof(name), "L of %s at %d passes (%u)", latency_table[entry].build, passes, latency[passes]);
      check(latency[passes] == latency_table[entry].latency[passes - 1], name);
    }

    // Sustained counts by the rule, then by runs through the admission of the model
    for (int engines = 1; engines <= DND_MAX_ENGINES; engines++) {
      const int table = engines > 1 ? latency_table[entry].sustained_two : latency_table[entry].sustained_one;
      const uint32_t handoff = dnd_handoff_delay(geometry, lanes);

      snprintf(name, sizeof(name), "passes sustained by the rule, %s, %d engines", latency_table[entry].build, engines);
      check(sustained_by_rule(geometry, latency, engines) == table, name);

      // L rises with the count, so a run at the sustained count and one at the next count settle the table
      const int kept = run_keeps_all(geometry, latency, handoff, engines, table, 6);
      const int more = table < dnd_max_passes(engines);
      const int next_kept = more && run_keeps_all(geometry, latency, handoff, engines, table + 1, 6);
      printf("  %s, %d engine%s: a run at %d passes %s", latency_table[entry].build, engines, engines > 1 ? "s" : "",
             table, kept ? "keeps every block" : "drops a block");
      if (more) printf(", at %d passes %s", table + 1, next_kept ? "keeps every block" : "drops one");
      printf("\n");
      snprintf(name, sizeof(name), "passes sustained by a back-to-back run, %s, %d engines",
               latency_table[entry].build, engines);
      check(kept && !next_kept, name);
    }
  }

  // The free-soon bound of two engines is the one that limits a back-to-back run
  const uint64_t period = block_beats(geo) + 64;
  const uint32_t limit = (uint32_t)(period + block_beats(geo) + 1);
  uint32_t flat[DND_MAX_PASSES + 1];
  for (int passes = 0; passes <= DND_MAX_PASSES; passes++) flat[passes] = limit;
  check(run_keeps_all(geo, flat, 301, 2, 4, 6), "L of B + R * C + 1 keeps every block");
  for (int passes = 0; passes <= DND_MAX_PASSES; passes++) flat[passes] = limit + 1;
  check(!run_keeps_all(geo, flat, 301, 2, 4, 6), "L one cycle more drops a block");

  // Every lane count and pass count gives a latency that grows with the passes
  for (int lanes = 4; lanes <= 16; lanes++) {
    int ordered = dnd_decode_latency(geo, lanes, 1) == dnd_handoff_delay(geo, lanes) + 4;
    for (int passes = 2; passes <= DND_MAX_PASSES; passes++) {
      ordered &= dnd_decode_latency(geo, lanes, passes) > dnd_decode_latency(geo, lanes, passes - 1);
    }
    snprintf(name, sizeof(name), "latency rises with the pass count at P = %d", lanes);
    check(ordered, name);
  }
}

/* Engine choice, hand-off and banks, in the default build at P = 8 */

static uint32_t engine_latency[DND_MAX_PASSES + 1];
static uint32_t engine_handoff;

static dnd_system_t *engine_system(int engines, int passes) {
  dnd_system_t *system = malloc(sizeof(*system));
  engine_handoff = dnd_handoff_delay(geo, 8);
  for (int count = 1; count <= DND_MAX_PASSES; count++) engine_latency[count] = dnd_decode_latency(geo, 8, count);
  run_system(system, geo, engine_latency, engine_handoff, engines, passes);
  return system;
}

/* Full block A, a block B cut to 1,000 beats, then full blocks C and D, all at 64-cycle gaps */
static void truncated_block_sequence(int passes) {
  dnd_system_t *system = engine_system(2, passes);
  const uint64_t beats = block_beats(geo);
  const uint64_t a_tlast = 100 + beats - 1;
  const uint64_t b_tlast = a_tlast + 65 + 999;
  const uint64_t c_tlast = b_tlast + 65 + beats - 1;
  const uint64_t d_tlast = c_tlast + 65 + beats - 1;
  dnd_expected_t a;
  dnd_expected_t b;
  dnd_expected_t c;
  dnd_expected_t d;
  char name[128];

  printf("engines: truncated block between full blocks at %d passes\n", passes);
  run_block(system, 100, a_tlast, &a);
  run_block(system, a_tlast + 65, b_tlast, &b);
  run_block(system, b_tlast + 65, c_tlast, &c);
  run_block(system, c_tlast + 65, d_tlast, &d);

  snprintf(name, sizeof(name), "%d passes: A on engine 0, decode-complete at T + L", passes);
  check(a.outcome == DND_OUTCOME_DECODED && a.engine == 0 && a.bank == 0 &&
            a.record.decode_time == a_tlast + engine_latency[passes] && a.record.passes == passes,
        name);
  if (passes > 7) {
    snprintf(name, sizeof(name), "%d passes: B dropped, engine 0 not free by T + R * C + 1", passes);
    check(b.outcome == DND_OUTCOME_DROP_RECORD && drop_reason(&b) == DND_DROP_ENGINE_BUSY &&
              b.busy == DND_BUSY_RESERVE && b.engine < 0 && b.bank == 1 && b.ready == b_tlast + engine_handoff,
          name);
    snprintf(name, sizeof(name), "%d passes: C on engine 1 in the third bank", passes);
    check(c.outcome == DND_OUTCOME_DECODED && c.engine == 1 && c.bank == 2, name);
    snprintf(name, sizeof(name), "%d passes: D on engine 0 in the bank B left", passes);
    check(d.outcome == DND_OUTCOME_DECODED && d.engine == 0 && d.bank == 1, name);
  } else {
    snprintf(name, sizeof(name), "%d passes: B kept on engine 1", passes);
    check(b.outcome == DND_OUTCOME_DECODED && b.engine == 1 && b.bank == 1, name);
    snprintf(name, sizeof(name), "%d passes: C and D alternate on engines 0 and 1", passes);
    check(c.outcome == DND_OUTCOME_DECODED && c.engine == 0 && d.outcome == DND_OUTCOME_DECODED && d.engine == 1,
          name);
  }
  snprintf(name, sizeof(name), "%d passes: no block dropped for want of a bank", passes);
  check(system->count_no_bank == 0 && system->count_engine_busy == (passes > 7 ? 1u : 0u), name);
  free(system);
}

/* Two decode-completes and an ENGINE_BUSY drop reaching T + D0 in one cycle, served in arrival order */
static void test_three_ready(void) {
  dnd_system_t *system = engine_system(2, 12);
  const uint64_t beats = block_beats(geo);
  const uint64_t a_tlast = 100 + beats - 1;
  const uint64_t b_tlast = a_tlast + 46064;
  const uint64_t c_tlast = a_tlast + 63533;
  const uint64_t complete = a_tlast + 63834;
  dnd_expected_t block[5];
  const uint64_t finish_delay[5] = {5000, 5000, 200, 200, 5000};

  printf("engines: three blocks ready in one cycle\n");
  run_block(system, 100, a_tlast, &block[0]);
  run_passes(system, 4);
  run_block(system, b_tlast - beats + 1, b_tlast, &block[1]);
  run_block(system, b_tlast + 65, c_tlast, &block[2]);
  check(block[0].engine == 0 && block[1].engine == 1 && block[2].outcome == DND_OUTCOME_DROP_RECORD &&
            block[2].busy == DND_BUSY_ENGINES && block[2].bank == 2,
        "A on engine 0, B on engine 1, C dropped with both engines busy");
  check(block[0].ready == complete && block[1].ready == complete && block[2].ready == complete &&
            block[1].record.decode_time == complete,
        "A and B complete and C reaches T + D0 in one cycle");
  check(system->bank_free_at[0] == complete + 1 && system->bank_free_at[1] == complete + 1 &&
            system->bank_free_at[2] == complete + 1,
        "three banks free from the next cycle");
  check(dnd_system_bank_choice(system, complete) < 0 && dnd_system_bank_choice(system, complete + 1) == 0,
        "no bank in the cycle of the completions, bank 0 from the next");

  run_block(system, complete, complete, &block[3]);
  check(drop_reason(&block[3]) == DND_DROP_NO_BANK, "block starting at the completions dropped for NO_BANK");
  run_block(system, complete + 1, complete + 1, &block[4]);
  check(block[4].outcome == DND_OUTCOME_DECODED && block[4].bank == 0 && block[4].engine == 0,
        "block starting in the next cycle takes bank 0 and engine 0");

  // Serve in arrival order, each block after the one before it has finished
  uint64_t finished = 0;
  int ordered = 1;
  for (int index = 0; index < 5; index++) {
    const uint64_t reach = dnd_system_reach_cycle(system, &block[index]);
    const uint64_t expect = (block[index].ready > finished ? block[index].ready : finished) + DND_OUTPUT_DELAY;
    ordered &= reach == expect && dnd_system_reach(system, &block[index], reach) == DND_REACH_RECORD &&
               block[index].slot == (uint32_t)index;
    finished = reach + finish_delay[index];
    dnd_system_output_finished(system, finished);
    dnd_system_output(system, &block[index]);
    printf("  block %d ready in cycle %llu, reaches the output in cycle %llu\n", index,
           (unsigned long long)block[index].ready, (unsigned long long)reach);
  }
  check(ordered, "records in arrival order, each after the one before it");
  free(system);
}

/* A later block with fewer passes completes first and waits for the older one */
static void test_completion_order(void) {
  dnd_system_t *system = engine_system(2, 12);
  const uint64_t beats = block_beats(geo);
  const uint64_t a_tlast = 100 + beats - 1;
  const uint64_t b_tlast = a_tlast + 65 + beats - 1;
  dnd_expected_t a;
  dnd_expected_t b;

  printf("engines: a four-pass block completes before the twelve-pass block ahead of it\n");
  run_block(system, 100, a_tlast, &a);
  run_passes(system, 4);
  run_block(system, a_tlast + 65, b_tlast, &b);
  check(a.engine == 0 && b.engine == 1 && b.ready < a.ready && b.ready == b_tlast + engine_latency[4],
        "B completes first on engine 1");
  const uint64_t a_reach = dnd_system_reach_cycle(system, &a);
  dnd_system_reach(system, &a, a_reach);
  dnd_system_output_finished(system, a_reach + 5000);
  dnd_system_output(system, &a);
  const uint64_t b_reach = dnd_system_reach_cycle(system, &b);
  dnd_system_reach(system, &b, b_reach);
  check(a_reach == a.ready + DND_OUTPUT_DELAY && b_reach == a_reach + 5000 + DND_OUTPUT_DELAY && a.slot == 0 &&
            b.slot == 1 && b.record.decode_time == b.ready,
        "B reaches the output after A has finished, with its own decode time");
  free(system);
}

/* NO_BANK with every bank held, and a bank taken in its first free cycle */
static void test_banks_held(void) {
  dnd_system_t *system = engine_system(2, 12);
  const uint64_t beats = block_beats(geo);
  const uint64_t a_tlast = 100 + beats - 1;
  const uint64_t b_tlast = a_tlast + 65 + beats - 1;
  const uint64_t c_tlast = b_tlast + 65 + 999;
  dnd_expected_t expected;

  printf("engines: three banks held\n");
  run_block(system, 100, a_tlast, &expected);
  run_block(system, a_tlast + 65, b_tlast, &expected);
  check(expected.engine == 1 && expected.bank == 1, "back-to-back block on engine 1 in bank 1");
  run_block(system, b_tlast + 65, c_tlast, &expected);
  check(expected.outcome == DND_OUTCOME_DROP_RECORD && expected.busy == DND_BUSY_ENGINES && expected.bank == 2,
        "truncated block dropped with both engines busy, holding bank 2");
  run_block(system, c_tlast + 65, c_tlast + 65, &expected);
  check(drop_reason(&expected) == DND_DROP_NO_BANK && expected.bank < 0, "next block dropped for NO_BANK");
  run_block(system, c_tlast + engine_handoff, c_tlast + engine_handoff, &expected);
  check(drop_reason(&expected) == DND_DROP_NO_BANK, "block at T + D0 of the dropped block finds no bank");
  run_block(system, c_tlast + engine_handoff + 1, c_tlast + engine_handoff + 1, &expected);
  check(expected.bank == 2 && expected.outcome == DND_OUTCOME_DROP_RECORD && expected.busy == DND_BUSY_ENGINES,
        "block at T + D0 + 1 takes bank 2");
  check(system->count_no_bank == 2 && system->count_engine_busy == 2, "two NO_BANK and two ENGINE_BUSY drops");
  free(system);
}

/* The hand-off rule, the preferred engine and the free-soon bound, cycle by cycle */
static void test_engine_rules(void) {
  const uint64_t beats = block_beats(geo);
  const uint64_t reserve = beats + 1;
  const uint64_t a_tlast = 100 + beats - 1;
  dnd_system_t *system;
  dnd_expected_t expected;
  int busy = 0;

  printf("engines: a block ending inside the previous block's hand-off\n");
  system = engine_system(2, 4);
  run_block(system, 100, a_tlast, &expected);
  check(dnd_system_engine_choice(system, a_tlast + engine_handoff - 1, &busy) < 0 && busy == DND_BUSY_HANDOFF,
        "tlast before T + D0 of the last kept block fails the hand-off check");
  check(dnd_system_engine_choice(system, a_tlast + engine_handoff, &busy) == 1 && busy == DND_BUSY_NONE,
        "tlast at T + D0 of the last kept block takes engine 1");
  run_block(system, a_tlast + 65, a_tlast + engine_handoff - 1, &expected);
  check(drop_reason(&expected) == DND_DROP_ENGINE_BUSY && expected.busy == DND_BUSY_HANDOFF && expected.bank == 1,
        "short block dropped for ENGINE_BUSY by the hand-off rule");
  run_block(system, a_tlast + engine_handoff, a_tlast + engine_handoff, &expected);
  check(expected.outcome == DND_OUTCOME_DECODED && expected.engine == 1 && expected.bank == 2,
        "one-beat block in the hand-off cycle kept on engine 1");
  free(system);

  printf("engines: the free-soon bound and a block in the hand-off cycle of one on the other engine\n");
  system = engine_system(2, 12);
  run_block(system, 100, a_tlast, &expected);
  const uint64_t a_complete = expected.ready;
  const uint64_t soon = a_complete - reserve;
  check(dnd_system_preferred_engine(system) == 1 && dnd_system_engine_complete(system, 0) == a_complete &&
            dnd_system_engine_complete(system, 1) == 0,
        "engine 1 preferred after a block on engine 0");
  check(dnd_system_engine_choice(system, soon - 1, &busy) < 0 && busy == DND_BUSY_RESERVE,
        "engine 0 completing at T + R * C + 2 refuses engine 1");
  check(dnd_system_engine_choice(system, soon, &busy) == 1, "engine 0 completing at T + R * C + 1 lets engine 1 go");
  run_block(system, soon - 999, soon, &expected);
  check(expected.engine == 1, "block at the bound kept on engine 1");
  const uint64_t y_handoff = soon + engine_handoff;
  check(dnd_system_engine_choice(system, y_handoff - 1, &busy) < 0 && busy == DND_BUSY_HANDOFF,
        "tlast before its hand-off fails the hand-off check");
  check(dnd_system_engine_choice(system, y_handoff, &busy) < 0 && busy == DND_BUSY_ENGINES,
        "tlast in its hand-off cycle finds engine 1 busy");
  run_block(system, y_handoff, y_handoff, &expected);
  check(expected.outcome == DND_OUTCOME_DROP_RECORD && expected.busy == DND_BUSY_ENGINES,
        "block in the hand-off cycle dropped with both engines busy");
  free(system);

  printf("engines: a decode-complete of the other engine at T or T + 1\n");
  system = engine_system(2, 12);
  run_block(system, 100, a_tlast, &expected);
  run_passes(system, 4);
  const uint64_t y_tlast = a_tlast + 30000;
  run_block(system, y_tlast - 999, y_tlast, &expected);
  const uint64_t y_complete = expected.ready;
  check(expected.engine == 1 && y_complete == y_tlast + engine_latency[4], "four-pass block on engine 1");
  check(dnd_system_preferred_engine(system) == 0, "engine 0 preferred next");
  check(dnd_system_engine_choice(system, y_complete - 2, &busy) < 0 && busy == DND_BUSY_ENGINES,
        "other engine completing at T + 2 is busy");
  check(dnd_system_engine_choice(system, y_complete - 1, NULL) == 1, "other engine completing at T + 1 is free");
  check(dnd_system_engine_choice(system, y_complete, NULL) == 1, "other engine completing at T is free");
  check(dnd_system_engine_choice(system, a_tlast + engine_latency[12] - 1, NULL) == 0,
        "preferred engine completing at T + 1 is taken");
  check(dnd_system_engine_choice(system, a_tlast + engine_latency[12] - 2, NULL) == 1,
        "preferred engine completing at T + 2 leaves the block to the other engine");
  run_block(system, y_complete - 100, y_complete - 1, &expected);
  check(expected.outcome == DND_OUTCOME_DECODED && expected.engine == 1, "block kept on the other engine");
  check(dnd_system_preferred_engine(system) == 0, "engine 0 still preferred after a block on engine 1");
  free(system);

  printf("engines: one engine and two banks\n");
  system = engine_system(1, 4);
  run_block(system, 100, a_tlast, &expected);
  const uint64_t b_tlast = a_tlast + 65 + 999;
  run_block(system, a_tlast + 65, b_tlast, &expected);
  check(expected.outcome == DND_OUTCOME_DROP_RECORD && expected.busy == DND_BUSY_ENGINES && expected.bank == 1,
        "truncated block dropped while engine 0 decodes");
  run_block(system, b_tlast + 65, b_tlast + 65, &expected);
  check(drop_reason(&expected) == DND_DROP_NO_BANK, "both banks held, next block dropped for NO_BANK");
  run_block(system, b_tlast + engine_handoff + 1, b_tlast + engine_handoff + 1, &expected);
  check(expected.bank == 1 && expected.busy == DND_BUSY_ENGINES, "bank 1 free at T + D0 + 1");
  check(dnd_system_preferred_engine(system) == 0 &&
            dnd_system_engine_choice(system, a_tlast + engine_latency[4] - 2, NULL) < 0 &&
            dnd_system_engine_choice(system, a_tlast + engine_latency[4] - 1, NULL) == 0,
        "engine 0 free once its block completes by T + 1");
  free(system);
}

/* Pass counts 0 to 15 at commit, the policy of every pass and the record's pass count */
static void test_pass_commits(void) {
  dnd_system_t *system;
  dnd_config_t config;
  dnd_expected_t expected;
  char name[96];

  printf("engines: commits of every pass count\n");
  dnd_config_default(&config);
  uint32_t policy = 0;
  for (int pass = 0; pass < DND_MAX_PASSES; pass++) policy |= (uint32_t)config.policy[pass] << (2 * pass);
  check(policy == 0xaaaaa9u && config.passes == 4, "reset POLICY and pass count");

  for (int engines = 1; engines <= DND_MAX_ENGINES; engines++) {
    int right = 1;
    system = engine_system(engines, 4);
    config = system->active;
    for (int passes = 0; passes <= 15; passes++) {
      const int legal = passes >= 1 && passes <= (engines > 1 ? 12 : 6);
      config.passes = passes;
      right &= dnd_commit_check(system, &config) == (legal ? 0u : DND_COMMIT_PASSES);
    }
    snprintf(name, sizeof(name), "%d engines: counts 1 to %d taken, the rest refused", engines, engines > 1 ? 12 : 6);
    check(right, name);

    // Every one of the twelve policies is checked, whatever the count
    config.passes = 2;
    config.policy[11] = DND_ERASE_FLAGS;
    snprintf(name, sizeof(name), "%d engines: FLAGS refused for pass 12", engines);
    check(dnd_commit_check(system, &config) == DND_COMMIT_POLICY, name);
    config.policy[11] = DND_ERASE_FAILED;
    config.policy[10] = DND_ERASE_FLAGS;
    snprintf(name, sizeof(name), "%d engines: FLAGS taken for pass 11", engines);
    check(dnd_commit_check(system, &config) == 0, name);
    config.policy[6] = DND_ERASE_WEIGHTED;
    snprintf(name, sizeof(name), "%d engines: WEIGHTED taken for pass 7", engines);
    check(dnd_commit_check(system, &config) == 0, name);
    config.policy[0] = DND_ERASE_FAILED;
    snprintf(name, sizeof(name), "%d engines: FAILED refused for pass 1", engines);
    check(dnd_commit_check(system, &config) == DND_COMMIT_POLICY, name);
    free(system);
  }

  // Twelve passes in the record and its packed byte
  system = engine_system(2, 12);
  run_block(system, 100, 100 + block_beats(geo) - 1, &expected);
  uint8_t bytes[DND_RECORD_BYTES];
  dnd_record_pack(&expected.record, bytes);
  check(expected.record.passes == 12 && bytes[106] == 12 &&
            expected.record.decode_time == 100 + block_beats(geo) - 1 + 63834,
        "record holds twelve passes and decode-complete at T + 63,834");
  free(system);
}

static void test_engines(void) {
  truncated_block_sequence(12);
  truncated_block_sequence(8);
  truncated_block_sequence(6);
  test_three_ready();
  test_completion_order();
  test_banks_held();
  test_engine_rules();
  test_pass_commits();
}

/* Confidence-weighted erasures */

static void stream_all_reliable(dnd_stream_t *stream, int reliability) {
  for (int index = 0; index < stream->count; index++) dnd_stream_reliability(stream, index, reliability);
}

/* Error and reliability 0 on a byte, so it ranks 1 */
static void stream_suspect(dnd_stream_t *stream, int row, int col, uint8_t error) {
  const int index = dnd_stream_index(geo, row, col);
  dnd_stream_xor(stream, index, error);
  dnd_stream_reliability(stream, index, 0);
}

static int delivered_equal_sent(void) {
  for (int row = 0; row < dnd_data_rows(geo); row++) {
    if (memcmp(decoded.corrected.byte[row], block.byte[row], (size_t)dnd_data_cols(geo)) != 0) return 0;
  }
  return 1;
}

static void test_weighted_ranks(void) {
  dnd_stream_t stream;
  uint64_t seed = 301;

  printf("weighted: byte ranks from the user bits\n");
  int right = 1;
  for (int reliability = 0; reliability <= DND_RELIABILITY_MAX; reliability++) {
    const uint8_t plain = dnd_user_with_reliability(DND_TUSER_ROW_START, reliability);
    const uint8_t flagged = dnd_user_with_reliability(DND_TUSER_ERASURE, reliability);
    right &= dnd_user_rank(plain) == 1 + reliability && dnd_user_rank(flagged) == 0;
    right &= (plain & DND_TUSER_ROW_START) && dnd_user_reliability(plain) == reliability;
    right &= plain >> DND_TUSER_BITS == 0;
  }
  check(right, "rank is 0 for a flag, else 1 + reliability, and the other user bits are kept");

  printf("weighted: row scores count stored bytes only\n");
  dnd_stream_init(&stream);
  dnd_block_random(geo, &seed, &block);
  dnd_stream_from_block(geo, &block, &stream);
  stream_all_reliable(&stream, DND_RELIABILITY_MAX);
  dnd_stream_reliability(&stream, dnd_stream_index(geo, 5, 0), 0);
  dnd_stream_reliability(&stream, dnd_stream_index(geo, 5, 181), 3);
  dnd_stream_flag(&stream, dnd_stream_index(geo, 5, 90));
  dnd_stream_reliability(&stream, dnd_stream_index(geo, 30, 181), 0);
  dnd_stream_insert(&stream, dnd_stream_index(geo, 30, 1), 0x55, dnd_user_with_reliability(0, 2));
  for (int col = 0; col < geo->cols; col++) dnd_stream_append(&stream, 0, col == 0 ? DND_TUSER_ROW_START : 0);
  dnd_stream_close(&stream);
  dnd_frame(geo, &stream, &framed);
  check(framed.score[5] == 7 + 4 + 8 && framed.rank[5][0] == 1 && framed.rank[5][181] == 4 && framed.rank[5][90] == 0,
        "row 5 scores 19 from ranks 1, 4 and 0");
  check(framed.lost[30] && framed.score[30] == 5 && framed.rank[30][1] == 3,
        "byte pushed past column 181 adds nothing to its row score");
  check(framed.over_length && framed.score[207] == 0 && framed.score[100] == 0,
        "bytes of an over-length block past the last row add nothing");

  printf("weighted: row list order and overflow\n");
  dnd_stream_from_block(geo, &block, &stream);
  stream_all_reliable(&stream, DND_RELIABILITY_MAX);
  static const int list_col[] = {5, 7, 50, 3, 100, 140, 12};
  static const int list_rel[] = {2, 2, 1, 0, -1, 3, 4};
  for (int index = 0; index < 7; index++) {
    const int position = dnd_stream_index(geo, 12, list_col[index]);
    if (list_rel[index] < 0) {
      dnd_stream_flag(&stream, position);
      dnd_stream_reliability(&stream, position, 6);
    } else {
      dnd_stream_reliability(&stream, position, list_rel[index]);
    }
  }
  dnd_frame(geo, &stream, &framed);
  dnd_row_list_t list;
  dnd_row_list(geo, &framed, 12, 3, &list);
  static const int want_pos[] = {100, 3, 50, 5, 7};
  static const int want_rank[] = {0, 1, 2, 3, 3};
  right = list.candidates == 5 && list.count == 5 && !list.overflow;
  for (int index = 0; index < 5; index++) right &= list.pos[index] == want_pos[index] && list.rank[index] == want_rank[index];
  check(right, "cutoff 3 lists columns 100, 3, 50, 5, 7 in rank order, ties to the lower column");
  dnd_row_list(geo, &framed, 12, 0, &list);
  check(list.candidates == 1 && list.pos[0] == 100, "cutoff 0 lists the flagged byte alone");
  dnd_row_list(geo, &framed, 12, 5, &list);
  check(list.candidates == 7 && list.pos[5] == 140 && list.pos[6] == 12, "cutoff 5 adds ranks 4 and 5");

  for (int col = 0; col < 12; col++) dnd_stream_reliability(&stream, dnd_stream_index(geo, 40, 170 - 10 * col), col % 3);
  dnd_frame(geo, &stream, &framed);
  dnd_row_list(geo, &framed, 40, 3, &list);
  right = list.candidates == 12 && list.count == geo->row_parity && list.overflow;
  for (int index = 1; index < list.count; index++) {
    right &= list.rank[index - 1] < list.rank[index] ||
             (list.rank[index - 1] == list.rank[index] && list.pos[index - 1] < list.pos[index]);
  }
  right &= list.rank[9] == 3 && list.pos[7] == 160 && list.pos[8] == 60 && list.pos[9] == 90;
  check(right, "twelve candidates keep the ten lowest ranked and set the overflow");
  dnd_stream_free(&stream);
}

static void test_weighted_selection(void) {
  dnd_confidence_t confidence = {0, 10, 16};
  dnd_row_list_t list;
  dnd_failed_list_t failed_list;
  uint8_t positions[DND_MAX_DIM];
  uint8_t failed_rows[DND_MAX_DIM];
  char name[128];

  printf("weighted: row erasures by policy and limit\n");
  memset(&list, 0, sizeof(list));
  for (int index = 0; index < DND_MAX_PARITY; index++) list.pos[index] = (uint8_t)(20 + index);
  static const int cases[][4] = {
      /* candidates, row limit, FLAGS, WEIGHTED */
      {0, 10, 0, 0},   {3, 10, 3, 3},   {10, 10, 10, 10}, {11, 10, 0, 8}, {11, 9, 0, 8}, {9, 8, 9, 8},
      {9, 5, 9, 5},    {3, 0, 3, 0},    {0, 0, 0, 0},     {40, 10, 0, 8}, {10, 9, 10, 8}, {8, 8, 8, 8},
  };
  int right = 1;
  for (size_t index = 0; index < sizeof(cases) / sizeof(cases[0]); index++) {
    list.candidates = cases[index][0];
    list.count = list.candidates < geo->row_parity ? list.candidates : geo->row_parity;
    list.overflow = list.candidates > geo->row_parity;
    confidence.row_limit = cases[index][1];
    const int flags = dnd_row_erasures(geo, &confidence, DND_ERASE_FLAGS, &list, positions);
    const int weighted = dnd_row_erasures(geo, &confidence, DND_ERASE_WEIGHTED, &list, positions);
    const int none = dnd_row_erasures(geo, &confidence, DND_ERASE_NONE, &list, positions);
    const int ok = flags == cases[index][2] && weighted == cases[index][3] && none == 0 &&
                   (weighted == 0 || (positions[0] == 20 && positions[weighted - 1] == 20 + weighted - 1));
    if (!ok) {
      snprintf(name, sizeof(name), "%d candidates, k = %d: FLAGS %d, WEIGHTED %d", cases[index][0], cases[index][1],
               flags, weighted);
      check(0, name);
    }
    right &= ok;
  }
  check(right, "row rule: all n within k, else min(k, 8) of the list, FLAGS errors-only on overflow");

  printf("weighted: failed-row ranking\n");
  uint8_t failed[DND_MAX_DIM];
  uint8_t lost[DND_MAX_DIM];
  uint16_t score[DND_MAX_DIM];
  memset(failed, 0, sizeof(failed));
  memset(lost, 0, sizeof(lost));
  memset(score, 0, sizeof(score));
  static const int fail_row[] = {3, 9, 15, 22, 40, 41, 60, 77, 101, 130, 150, 160, 170, 180, 190, 199, 200, 201, 205, 207};
  static const int fail_score[] = {50, 300, 50, 1456, 80, 80, 0, 300, 12, 700, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14};
  for (int index = 0; index < 20; index++) {
    failed[fail_row[index]] = 1;
    score[fail_row[index]] = (uint16_t)fail_score[index];
  }
  lost[77] = 1;
  lost[201] = 1;
  lost[207] = 1;
  score[2] = 2000;
  dnd_failed_list(geo, failed, lost, score, &failed_list);
  static const int want[] = {77, 201, 207, 22, 130, 9, 40, 41, 3, 15, 205, 101, 200, 199, 190, 180};
  right = failed_list.count == 20 && failed_list.held == 16;
  for (int index = 0; index < 16; index++) right &= failed_list.row[index] == want[index];
  check(right, "lost rows first by row, then higher score, ties to the lower row, sixteen held of twenty");
  check(failed_list.key[0] == dnd_fail_key(1, 0) && failed_list.key[3] == 1456 && dnd_fail_key(1, 2000) > dnd_fail_key(0, 2047),
        "failed-row keys put a lost row above every score");

  printf("weighted: column erasures by policy and limit\n");
  for (int count = 0; count < 20; count++) failed_rows[count] = (uint8_t)fail_row[count];
  static const int col_cases[][4] = {
      /* failed rows, column limit, FAILED, WEIGHTED */
      {20, 16, 0, 14}, {17, 16, 0, 14}, {16, 16, 16, 16}, {16, 15, 16, 14}, {15, 15, 15, 15},
      {17, 0, 0, 0},   {5, 0, 5, 0},    {5, 4, 5, 4},     {17, 12, 0, 12}, {0, 16, 0, 0},
  };
  right = 1;
  for (size_t index = 0; index < sizeof(col_cases) / sizeof(col_cases[0]); index++) {
    memset(failed, 0, sizeof(failed));
    for (int count = 0; count < col_cases[index][0]; count++) failed[fail_row[count]] = 1;
    dnd_failed_list(geo, failed, lost, score, &failed_list);
    confidence.col_limit = col_cases[index][1];
    const int by_failed = dnd_col_erasures(geo, &confidence, DND_ERASE_FAILED, &failed_list, failed_rows, positions);
    const int weighted = dnd_col_erasures(geo, &confidence, DND_ERASE_WEIGHTED, &failed_list, failed_rows, positions);
    int ok = by_failed == col_cases[index][2] && weighted == col_cases[index][3];
    for (int count = 0; count < weighted; count++) ok &= positions[count] == failed_list.row[count];
    if (!ok) {
      snprintf(name, sizeof(name), "%d failed rows, F = %d: FAILED %d, WEIGHTED %d", col_cases[index][0],
               col_cases[index][1], by_failed, weighted);
      check(0, name);
    }
    right &= ok;
  }
  check(right, "column rule: all n within F, else the first min(F, 14) of the ranked list");
}

/* Decoded results that release 1.2 defines, with the scores and lists left out */
static int same_release_results(const dnd_decoded_t *a, const dnd_decoded_t *b) {
  return memcmp(&a->corrected, &b->corrected, sizeof(a->corrected)) == 0 &&
         memcmp(a->row_failed, b->row_failed, sizeof(a->row_failed)) == 0 &&
         memcmp(a->col_failed, b->col_failed, sizeof(a->col_failed)) == 0 &&
         memcmp(&a->stats, &b->stats, sizeof(a->stats)) == 0 &&
         memcmp(a->pass_failures, b->pass_failures, sizeof(a->pass_failures)) == 0 &&
         memcmp(a->pass_erasure_lists, b->pass_erasure_lists, sizeof(a->pass_erasure_lists)) == 0 &&
         memcmp(a->word_state, b->word_state, sizeof(a->word_state)) == 0 &&
         memcmp(a->word_erasures, b->word_erasures, sizeof(a->word_erasures)) == 0 &&
         memcmp(a->errata_count, b->errata_count, sizeof(a->errata_count)) == 0 &&
         memcmp(a->errata_pos, b->errata_pos, sizeof(a->errata_pos)) == 0;
}

static void test_weighted_cutoff_zero(void) {
  static dnd_framed_t plain_framed;
  static dnd_decoded_t plain_decoded;
  dnd_stream_t stream;
  dnd_config_t config;
  uint64_t seed = 4242;
  int lists_equal = 1;
  int results_equal = 1;
  int blocks = 0;
  int failed_blocks = 0;

  printf("weighted: cutoff 0 with channel reliabilities equals release 1.2 on random blocks\n");
  dnd_stream_init(&stream);
  for (int trial = 0; trial < 24; trial++) {
    dnd_block_random(geo, &seed, &block);
    dnd_stream_from_block(geo, &block, &stream);
    const int errors = 300 + 150 * (trial % 12);
    for (int hit = 0; hit < errors; hit++) {
      const int index = (int)(dnd_random(&seed) % (uint32_t)stream.count);
      dnd_stream_xor(&stream, index, (uint8_t)(1 + dnd_random(&seed) % 255));
      if (dnd_random(&seed) % 3 == 0) dnd_stream_flag(&stream, index);
    }
    if (trial % 4 == 3) dnd_stream_mark(&stream, dnd_stream_index(geo, 50 + trial, 0), 0);

    // Decode once without reliabilities and once with the channel's
    dnd_config_default(&config);
    config.passes = 2 + trial % 5;
    if (trial % 2) config.policy[2] = DND_ERASE_FLAGS;
    dnd_frame(geo, &stream, &plain_framed);
    dnd_decode_block(geo, &config, &plain_framed, &plain_decoded);
    dnd_stream_channel(geo, &block, &stream, (uint64_t)trial);
    dnd_frame(geo, &stream, &framed);
    dnd_decode_block(geo, &config, &framed, &decoded);

    for (int row = 0; row < geo->rows; row++) {
      const dnd_row_list_t *list = &decoded.row_list[row];
      lists_equal &= list->count == framed.flag_count[row] && list->overflow == framed.flag_overflow[row] &&
                     memcmp(list->pos, framed.flag_pos[row], (size_t)list->count) == 0;
    }
    results_equal &= same_release_results(&plain_decoded, &decoded);
    blocks++;
    failed_blocks += decoded.stats.rows_uncorrectable > 0;
  }
  printf("  %d blocks, %d left with failed rows\n", blocks, failed_blocks);
  check(lists_equal, "row lists at cutoff 0 are the flag lists");
  check(results_equal, "decodes at cutoff 0 match the decodes without reliabilities");
  check(failed_blocks > 0 && failed_blocks < blocks, "the sweep covers clean and failed blocks");
  dnd_stream_free(&stream);
}

static void test_weighted_limits(void) {
  dnd_stream_t stream;
  dnd_config_t config;
  uint64_t seed = 909;
  char name[128];

  dnd_stream_init(&stream);
  dnd_block_random(geo, &seed, &block);

  printf("weighted: row with 11 candidates and k = 10 erases 8\n");
  dnd_stream_from_block(geo, &block, &stream);
  stream_all_reliable(&stream, DND_RELIABILITY_MAX);
  for (int index = 0; index < 11; index++) {
    const int col = 4 + 15 * index;
    const int position = dnd_stream_index(geo, 60, col);
    dnd_stream_reliability(&stream, position, index < 8 ? index / 4 : 2);
    if (index < 8 || index == 9) dnd_stream_xor(&stream, position, (uint8_t)(0x21 + index));
  }
  dnd_frame(geo, &stream, &framed);
  for (int limit = 10; limit >= 8; limit--) {
    dnd_config_default(&config);
    config.passes = 1;
    config.policy[0] = DND_ERASE_WEIGHTED;
    config.confidence.cutoff = 3;
    config.confidence.row_limit = limit;
    dnd_decode_block(geo, &config, &framed, &decoded);
    int right = decoded.row_list[60].candidates == 11 && decoded.word_erasures[1][60] == 8;
    for (int index = 0; index < 8; index++) right &= decoded.erasure_pos[1][60][index] == 4 + 15 * index;
    snprintf(name, sizeof(name), "k = %d: the eight lowest ranked erased, cut row with 8 + 2 x 1 past 8 fails untouched",
             limit);
    check(right && decoded.word_state[1][60] == DND_WORD_FAILED &&
              memcmp(decoded.corrected.byte[60], framed.stored.byte[60], (size_t)geo->cols) == 0,
          name);
  }
  config.policy[0] = DND_ERASE_FLAGS;
  dnd_decode_block(geo, &config, &framed, &decoded);
  check(decoded.word_erasures[1][60] == 0 && decoded.word_state[1][60] == DND_WORD_FAILED,
        "FLAGS at cutoff 3: the overflowing row runs errors-only and fails with 9 errors");

  printf("weighted: row with 10 candidates and k = 10 erases all\n");
  dnd_stream_reliability(&stream, dnd_stream_index(geo, 60, 4 + 15 * 10), 5);
  dnd_frame(geo, &stream, &framed);
  config.policy[0] = DND_ERASE_WEIGHTED;
  config.confidence.row_limit = 10;
  dnd_decode_block(geo, &config, &framed, &decoded);
  check(decoded.word_erasures[1][60] == 10 && decoded.word_state[1][60] == DND_WORD_ACCEPTED &&
            memcmp(decoded.corrected.byte[60], block.byte[60], (size_t)geo->cols) == 0,
        "ten candidates within k = 10 are all erased and the row corrects");
  config.confidence.row_limit = 9;
  dnd_decode_block(geo, &config, &framed, &decoded);
  check(decoded.word_erasures[1][60] == 8, "the same row with k = 9 erases 8");

  // Rows 10 to 26 with eight errors each, every error in a column of its own
  for (int failed_rows = 16; failed_rows <= 17; failed_rows++) {
    printf("weighted: %d failed rows at F = 16 and F = 15\n", failed_rows);
    dnd_stream_from_block(geo, &block, &stream);
    stream_all_reliable(&stream, DND_RELIABILITY_MAX);
    for (int index = 0; index < failed_rows; index++) {
      for (int hit = 0; hit < 8; hit++) stream_suspect(&stream, 10 + index, index * 8 + hit, (uint8_t)(0x5a + hit));
    }
    dnd_frame(geo, &stream, &framed);
    for (int limit = 16; limit >= 15; limit--) {
      dnd_config_default(&config);
      config.passes = 4;
      config.policy[1] = DND_ERASE_WEIGHTED;
      config.confidence.col_limit = limit;
      const int expected = failed_rows <= limit ? failed_rows : 14;
      const int left_out = failed_rows - expected;
      const int clean = decodes_clean(&config);
      int right = decoded.pass_failures[1] == failed_rows && decoded.failed_list[1].count == failed_rows &&
                  decoded.pass_erasure_lists[2] == expected && decoded.pass_failures[2] == 8 * left_out;
      for (int index = 0; index < expected; index++) right &= decoded.erasure_pos[2][0][index] == 10 + index;

      // Columns holding an error of a row left out have e = 1 and f = 14, past the cut margin
      for (int col = 0; col < 8 * left_out; col++) {
        right &= decoded.word_state[2][8 * expected + col] == DND_WORD_FAILED;
      }
      snprintf(name, sizeof(name),
               "%d failed rows, F = %d: rows 10 to %d erased, %d columns of the rows left out fail pass 2, "
               "the block corrects by pass 4",
               failed_rows, limit, 10 + expected - 1, 8 * left_out);
      check(right && clean && decoded.stats.cols_uncorrectable == 0, name);
    }
    config.policy[1] = DND_ERASE_FAILED;
    const int clean = decodes_clean(&config);
    snprintf(name, sizeof(name), "%d failed rows under FAILED: %s", failed_rows,
             failed_rows > 16 ? "errors-only pass 2 corrects" : "every failed row erased");
    check(clean && decoded.pass_erasure_lists[2] == (failed_rows > 16 ? -1 : 16), name);
  }

  printf("weighted: higher scores chosen over lower rows\n");
  dnd_stream_from_block(geo, &block, &stream);
  stream_all_reliable(&stream, DND_RELIABILITY_MAX);
  for (int index = 0; index < 17; index++) {
    for (int hit = 0; hit < 8; hit++) stream_suspect(&stream, 10 + index, index * 8 + hit, (uint8_t)(0x5a + hit));
  }
  for (int index = 0; index < 5; index++) {
    for (int col = 150; col < 150 + 2 * index + 1; col++) dnd_stream_reliability(&stream, dnd_stream_index(geo, 22 + index, col), 3);
  }
  dnd_frame(geo, &stream, &framed);
  dnd_config_default(&config);
  config.passes = 4;
  config.policy[1] = DND_ERASE_WEIGHTED;
  const int clean = decodes_clean(&config);
  static const int want[] = {26, 25, 24, 23, 22, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20};
  int right = decoded.pass_erasure_lists[2] == 14 && decoded.pass_failures[2] == 24;
  for (int index = 0; index < 14; index++) right &= decoded.erasure_pos[2][0][index] == want[index];
  for (int index = 0; index < 16; index++) right &= decoded.failed_list[1].row[index] == want[index];
  check(right && clean,
        "rows 22 to 26 with the highest scores go first, then rows 10 to 18, the columns of rows 19 to 21 fail pass 2");

  printf("weighted: a lost row beside failed rows ranks first\n");
  dnd_stream_from_block(geo, &block, &stream);
  stream_all_reliable(&stream, DND_RELIABILITY_MAX);
  for (int index = 0; index < 4; index++) {
    for (int hit = 0; hit < 7; hit++) stream_suspect(&stream, 101 + index, 10 * index + hit, 0x77);
  }
  for (int col = 100; col < 140; col++) dnd_stream_reliability(&stream, dnd_stream_index(geo, 105, col), 0);
  for (int hit = 0; hit < 7; hit++) stream_suspect(&stream, 105, 60 + hit, 0x19);
  dnd_stream_mark(&stream, dnd_stream_index(geo, 104, 0), 0);
  dnd_frame(geo, &stream, &framed);
  config.policy[1] = DND_ERASE_WEIGHTED;
  check(decodes_clean(&config), "block with a lost row and four failed rows corrects");
  const dnd_failed_list_t *list = &decoded.failed_list[1];
  check(framed.lost[103] && framed.lost[104] && framed.score[103] < framed.score[105] && list->count == 5 &&
            list->row[0] == 103 && list->row[1] == 104 && list->row[2] == 105 && list->row[3] == 101 && list->row[4] == 102,
        "lost rows 103 and 104 first by row, then row 105 by score, then rows 101 and 102");

  // Truncation leaves rows 204 to 207 missing beside the failed rows
  dnd_stream_truncate(&stream, dnd_stream_index(geo, 204, 0));
  dnd_frame(geo, &stream, &framed);
  config.confidence.col_limit = 8;
  decodes_clean(&config);
  list = &decoded.failed_list[1];
  check(list->count == 9 && list->row[1] == 104 && list->row[2] == 204 && list->row[5] == 207 && list->row[6] == 105 &&
            decoded.pass_erasure_lists[2] == 8 && decoded.erasure_pos[2][0][7] == 101,
        "missing rows follow the lost row by index, and F = 8 of nine erases eight");
  dnd_stream_free(&stream);
}

static void test_weighted_later_passes(void) {
  dnd_stream_t stream;
  dnd_config_t config;
  uint64_t seed = 5150;
  int right = 1;
  int weighted_used = 0;
  int blocks_better = 0;

  printf("weighted: later passes take the row's own candidates and the ranked list\n");
  dnd_stream_init(&stream);
  for (int trial = 0; trial < 6; trial++) {
    dnd_block_random(geo, &seed, &block);
    dnd_stream_from_block(geo, &block, &stream);
    for (int hit = 0; hit < 2600 + 100 * trial; hit++) {
      dnd_stream_xor(&stream, (int)(dnd_random(&seed) % (uint32_t)stream.count), (uint8_t)(1 + dnd_random(&seed) % 255));
    }
    dnd_stream_channel(geo, &block, &stream, 1000 + (uint64_t)trial);
    dnd_frame(geo, &stream, &framed);

    dnd_config_default(&config);
    config.passes = 6;
    for (int pass = 0; pass < 6; pass++) config.policy[pass] = DND_ERASE_WEIGHTED;
    config.confidence.cutoff = 3;
    dnd_decode_block(geo, &config, &framed, &decoded);

    // Every word took what the rules give from the lists
    for (int pass = 1; pass <= config.passes; pass++) {
      for (int word = 0; word < (pass % 2 ? geo->rows : geo->cols); word++) {
        if (decoded.word_state[pass][word] == DND_WORD_LOST) continue;
        uint8_t want[DND_MAX_DIM];
        int count;
        if (pass % 2) {
          count = dnd_row_erasures(geo, &config.confidence, DND_ERASE_WEIGHTED, &decoded.row_list[word], want);
        } else {
          const dnd_failed_list_t *list = &decoded.failed_list[pass - 1];
          count = list->count <= geo->col_parity ? list->count : 14;
          memcpy(want, list->row, (size_t)count);
        }
        right &= decoded.word_erasures[pass][word] == count && memcmp(decoded.erasure_pos[pass][word], want, (size_t)count) == 0;
        weighted_used += pass % 2 == 0 && count > 0;
      }
    }
    const int weighted_rows = decoded.stats.rows_uncorrectable;
    dnd_config_default(&config);
    config.passes = 6;
    dnd_decode_block(geo, &config, &framed, &decoded);
    blocks_better += weighted_rows < decoded.stats.rows_uncorrectable;
  }
  printf("  %d column words erased, %d of 6 blocks left fewer failed rows than flags alone\n", weighted_used, blocks_better);
  check(right, "every word of six WEIGHTED passes takes the erasures of its list");
  check(weighted_used > 0, "column passes erased failed rows");
  dnd_stream_free(&stream);
}

static void test_weighted_config(void) {
  dnd_config_t config;
  dnd_expected_t expected;
  uint8_t bytes[DND_RECORD_BYTES];

  printf("weighted: CONFIDENCE commits and the record words\n");
  dnd_system_t *system = engine_system(2, 4);
  config = system->active;
  check(config.confidence.cutoff == 0 && config.confidence.row_limit == 10 && config.confidence.col_limit == 16,
        "reset CONFIDENCE is cutoff 0, ROW_LIMIT 10, COL_LIMIT 16");
  check(dnd_confidence_word(geo, &config.confidence) == 0x00100a00u, "reset CONFIDENCE word is 0x00100a00");
  static const int refused[][3] = {{9, 10, 16}, {15, 0, 0}, {0, 11, 16}, {0, 10, 17}, {0, 31, 31}};
  static const int taken[][3] = {{8, 10, 16}, {0, 0, 0}, {3, 7, 12}};
  int right = 1;
  for (int index = 0; index < 5; index++) {
    config.confidence.cutoff = refused[index][0];
    config.confidence.row_limit = refused[index][1];
    config.confidence.col_limit = refused[index][2];
    right &= dnd_commit_check(system, &config) == DND_COMMIT_CONFIDENCE;
  }
  for (int index = 0; index < 3; index++) {
    config.confidence.cutoff = taken[index][0];
    config.confidence.row_limit = taken[index][1];
    config.confidence.col_limit = taken[index][2];
    right &= dnd_commit_check(system, &config) == 0;
  }
  check(right, "cutoff above 8 or a limit above the parity count refused, the rest taken");

  for (int pass = 0; pass < DND_MAX_PASSES; pass++) config.policy[pass] = DND_ERASE_WEIGHTED;
  check(dnd_commit_check(system, &config) == 0 && dnd_policy_word(&config) == 0x00ffffffu, "WEIGHTED taken in every pass");
  config.policy[1] = DND_ERASE_FLAGS;
  check(dnd_commit_check(system, &config) == DND_COMMIT_POLICY, "FLAGS still refused in a column pass");
  config.policy[1] = DND_ERASE_FAILED;
  config.policy[2] = DND_ERASE_NONE;
  config.confidence.cutoff = 3;
  config.confidence.row_limit = 7;
  config.confidence.col_limit = 12;
  check(dnd_system_commit(system, &config) == 0, "weighted settings committed");
  run_block(system, 100, 100 + block_beats(geo) - 1, &expected);
  dnd_record_pack(&expected.record, bytes);
  const uint32_t policy = 0x00ffffcbu;
  check(expected.record.policy == policy && expected.record.confidence == 0x000c0703u,
        "record holds the captured policy word and CONFIDENCE value");
  check(bytes[116] == 0xcb && bytes[117] == 0xff && bytes[118] == 0xff && bytes[119] == 0 && bytes[120] == 0x03 &&
            bytes[121] == 0x07 && bytes[122] == 0x0c && bytes[123] == 0 && bytes[124] == 0 && bytes[127] == 0,
        "record bytes 116 to 123 little-endian, 124 to 127 zero");
  dnd_record_t unpacked;
  dnd_record_unpack(bytes, &unpacked);
  check(unpacked.policy == policy && unpacked.confidence == 0x000c0703u, "record words unpack");
  dnd_confidence_t back;
  dnd_confidence_from_word(0x000c0703u, &back);
  dnd_config_t words;
  dnd_policy_from_word(policy, &words);
  check(back.cutoff == 3 && back.row_limit == 7 && back.col_limit == 12 && dnd_policy_word(&words) == policy,
        "register words convert both ways");
  free(system);

  printf("weighted: reset limits of the small geometry\n");
  dnd_geometry_t small = dnd_geometry_default;
  small.rows = 40;
  small.cols = 30;
  small.row_parity = 4;
  small.col_parity = 6;
  dnd_system_t *small_system = malloc(sizeof(*small_system));
  uint32_t latency[DND_MAX_PASSES + 1];
  for (int count = 0; count <= DND_MAX_PASSES; count++) latency[count] = count ? dnd_decode_latency(&small, 8, count) : 0;
  dnd_system_init(small_system, &small, latency, dnd_handoff_delay(&small, 8));
  dnd_config_default(&config);
  check(dnd_commit_check(small_system, &config) == 0 && config.confidence.row_limit == DND_LIMIT_BUILD,
        "default limits stand for the build's parity counts");
  check(dnd_confidence_word(&small, &config.confidence) == 0x00060400u &&
            dnd_confidence_word(&small, &small_system->active.confidence) == 0x00060400u,
        "small reset CONFIDENCE word is 0x00060400");
  config.confidence.row_limit = 5;
  check(dnd_commit_check(small_system, &config) == DND_COMMIT_CONFIDENCE, "ROW_LIMIT 5 refused at row parity 4");
  dnd_config_reset(&config, &small);
  config.confidence.col_limit = 7;
  check(dnd_commit_check(small_system, &config) == DND_COMMIT_CONFIDENCE, "COL_LIMIT 7 refused at column parity 6");
  free(small_system);
}

static void test_channel(void) {
  dnd_stream_t stream;
  dnd_stream_t again;
  uint64_t seed = 61;
  long errored_low = 0;
  long errored = 0;
  long good_high = 0;
  long good = 0;
  long errored_high = 0;
  long good_low = 0;

  printf("channel: reliabilities biased low on errored bytes\n");
  dnd_stream_init(&stream);
  dnd_stream_init(&again);
  dnd_block_random(geo, &seed, &block);
  dnd_stream_from_block(geo, &block, &stream);
  for (int hit = 0; hit < 3000; hit++) {
    dnd_stream_xor(&stream, (int)(dnd_random(&seed) % (uint32_t)stream.count), (uint8_t)(1 + dnd_random(&seed) % 255));
  }
  dnd_stream_flag(&stream, 17);
  dnd_stream_insert(&stream, 5000, 0x12, 0);
  dnd_stream_from_block(geo, &block, &again);
  again.count = 0;
  for (int index = 0; index < stream.count; index++) {
    dnd_stream_append(&again, stream.beat[index].data, stream.beat[index].user);
    again.beat[index].position = stream.beat[index].position;
  }
  dnd_stream_close(&again);

  dnd_stream_channel(geo, &block, &stream, 7);
  int kept = stream.count == again.count;
  for (int index = 0; kept && index < stream.count; index++) {
    const dnd_beat_t *beat = &stream.beat[index];
    kept &= beat->data == again.beat[index].data && beat->last == again.beat[index].last &&
            (beat->user & ~DND_TUSER_RELIABILITY) == again.beat[index].user;
    const int wrong = beat->position < 0 ||
                      beat->data != block.byte[beat->position / geo->cols][beat->position % geo->cols];
    const int reliability = dnd_user_reliability(beat->user);
    if (wrong) {
      errored++;
      errored_low += reliability <= 2;
      errored_high += reliability >= 4;
    } else {
      good++;
      good_high += reliability >= 4;
      good_low += reliability <= 2;
    }
  }
  printf("  %ld errored bytes, %ld at 0..2; %ld good bytes, %ld at 4..7\n", errored, errored_low, good, good_high);
  check(kept, "data, flags, marks and tlast unchanged");
  check(errored > 2500 && errored_low * 10 > errored * 7 && good_high * 100 > good * 95,
        "errored bytes mostly 0..2, good bytes mostly 4..7");
  check(errored_high > 0 && good_low > 0, "the two populations overlap");
  check(dnd_user_reliability(stream.beat[5000].user) <= DND_RELIABILITY_MAX && stream.beat[5000].position < 0,
        "an inserted byte draws as errored");

  dnd_stream_channel(geo, &block, &again, 7);
  int same = 1;
  for (int index = 0; index < stream.count; index++) same &= stream.beat[index].user == again.beat[index].user;
  check(same, "the same seed gives the same reliabilities");
  dnd_stream_channel(geo, &block, &again, 8);
  int differ = 0;
  for (int index = 0; index < stream.count; index++) differ += stream.beat[index].user != again.beat[index].user;
  check(differ > stream.count / 4, "another seed gives other reliabilities");
  dnd_stream_free(&stream);
  dnd_stream_free(&again);
}

/* Codeword with errors and erasures at distinct random positions */
static void damaged_word(int n, int parity, int errors, int erasures, uint64_t *seed, uint8_t *sent,
                         uint8_t *received, uint8_t *erasure_pos) {
  uint8_t data[DND_MAX_DIM];
  uint8_t used[DND_MAX_DIM];

  for (int index = 0; index < n - parity; index++) data[index] = (uint8_t)dnd_random(seed);
  dnd_word_encode(n, n - parity, data, sent);
  memcpy(received, sent, (size_t)n);
  memset(used, 0, sizeof(used));
  for (int index = 0; index < errors + erasures; index++) {
    int position;
    do position = (int)(dnd_random(seed) % n); while (used[position]);
    used[position] = 1;
    received[position] ^= (uint8_t)(1 + dnd_random(seed) % 255);
    if (index >= errors) erasure_pos[index - errors] = (uint8_t)position;
  }
}

/* Count the trials whose decode is accepted and gives the sent word */
static int cut_decodes(int n, int parity, int cut, int errors, int erasures, int trials, uint64_t *seed) {
  int right = 0;
  for (int trial = 0; trial < trials; trial++) {
    uint8_t sent[DND_MAX_DIM];
    uint8_t received[DND_MAX_DIM];
    uint8_t erasure_pos[DND_MAX_PARITY];
    dnd_word_result_t result;

    damaged_word(n, parity, errors, erasures, seed, sent, received, erasure_pos);
    dnd_word_decode_cut(n, parity, cut, received, erasure_pos, erasures, &result);
    if (!result.accept) continue;
    for (int fix = 0; fix < result.fix_count; fix++) received[result.fix_pos[fix]] ^= result.fix_value[fix];
    right += memcmp(received, sent, (size_t)n) == 0;
  }
  return right;
}

static void test_weighted_cut_margin(void) {
  const int trials = 40;
  uint64_t seed = 23;
  const int rows = geo->rows;
  const int cols = geo->cols;
  const int row_parity = geo->row_parity;
  const int col_parity = geo->col_parity;

  printf("weighted: a cut word keeps two parity symbols out of the correction\n");
  check(cut_decodes(rows, col_parity, 1, 1, 14, trials, &seed) == 0, "cut column word with e = 1, f = 14 fails");
  check(cut_decodes(rows, col_parity, 0, 1, 14, trials, &seed) == trials,
        "the same column word without a cut is corrected");
  check(cut_decodes(rows, col_parity, 1, 1, 12, trials, &seed) == trials, "cut column word with e = 1, f = 12 is corrected");
  check(cut_decodes(rows, col_parity, 0, 0, 16, trials, &seed) == trials, "uncut column word with f = 16 is corrected");
  check(cut_decodes(rows, col_parity, 1, 7, 0, trials, &seed) == trials, "cut column word with e = 7, f = 0 is corrected");
  check(cut_decodes(rows, col_parity, 1, 0, 15, trials, &seed) == 0, "cut column word with f = 15 fails");
  check(cut_decodes(cols, row_parity, 1, 4, 0, trials, &seed) == trials, "cut row word with k = 0 and e = 4 is corrected");
  check(cut_decodes(cols, row_parity, 1, 5, 0, trials, &seed) == 0, "cut row word with k = 0 and e = 5 fails");
  check(cut_decodes(cols, row_parity, 0, 5, 0, trials, &seed) == trials, "the same row word without a cut is corrected");
  check(cut_decodes(cols, row_parity, 1, 1, 6, trials, &seed) == trials, "cut row word with e = 1, f = 6 is corrected");
  check(cut_decodes(cols, row_parity, 1, 1, 7, trials, &seed) == 0, "cut row word with e = 1, f = 7 fails");
  check(cut_decodes(small_geometry.cols, small_geometry.row_parity, 1, 1, 0, trials, &seed) == trials &&
            cut_decodes(small_geometry.cols, small_geometry.row_parity, 1, 1, 1, trials, &seed) == 0 &&
            cut_decodes(small_geometry.rows, small_geometry.col_parity, 1, 1, 2, trials, &seed) == trials &&
            cut_decodes(small_geometry.rows, small_geometry.col_parity, 1, 2, 1, trials, &seed) == 0,
        "small geometry: cut words accept 2e + f up to 2 in rows and 4 in columns");

  // Decide the cut from the list and the limit
  dnd_confidence_t confidence = {0, 0, 0};
  dnd_row_list_t list;
  dnd_failed_list_t failed;
  uint8_t positions[DND_MAX_DIM];

  printf("weighted: a list is cut exactly when a weighted pass leaves a suspect out\n");
  memset(&list, 0, sizeof(list));
  list.candidates = 1;
  list.count = 1;
  list.pos[0] = 40;
  check(dnd_row_cut(geo, &confidence, DND_ERASE_WEIGHTED, &list) &&
            dnd_row_erasures(geo, &confidence, DND_ERASE_WEIGHTED, &list, positions) == 0,
        "k = 0 with one suspect is cut to no erasures");
  confidence.row_limit = 1;
  check(!dnd_row_cut(geo, &confidence, DND_ERASE_WEIGHTED, &list), "k = 1 with one suspect is not cut");
  list.candidates = row_parity;
  list.count = row_parity;
  confidence.row_limit = row_parity;
  check(!dnd_row_cut(geo, &confidence, DND_ERASE_WEIGHTED, &list), "ten suspects at k = 10 are not cut");
  list.overflow = 1;
  check(dnd_row_cut(geo, &confidence, DND_ERASE_WEIGHTED, &list), "an overflowing row is cut at k = 10");
  check(!dnd_row_cut(geo, &confidence, DND_ERASE_FLAGS, &list) && !dnd_row_cut(geo, &confidence, DND_ERASE_NONE, &list),
        "FLAGS and NONE never cut");

  memset(&failed, 0, sizeof(failed));
  failed.count = 17;
  failed.held = col_parity;
  confidence.col_limit = col_parity;
  check(dnd_col_cut(geo, &confidence, DND_ERASE_WEIGHTED, &failed), "17 failed rows are cut at F = 16");
  check(!dnd_col_cut(geo, &confidence, DND_ERASE_FAILED, &failed), "FAILED never cuts");
  failed.count = col_parity;
  check(!dnd_col_cut(geo, &confidence, DND_ERASE_WEIGHTED, &failed), "16 failed rows at F = 16 are not cut");
  confidence.col_limit = DND_LIMIT_BUILD;
  failed.count = 17;
  check(dnd_col_cut(geo, &confidence, DND_ERASE_WEIGHTED, &failed), "the build limit stands for 16 columns");
}

static void test_weighted(void) {
  test_weighted_ranks();
  test_weighted_selection();
  test_weighted_cutoff_zero();
  test_weighted_limits();
  test_weighted_later_passes();
  test_weighted_config();
  test_weighted_cut_margin();
  test_channel();
}

int main(int argc, char **argv) {
  if (argc > 1 && strcmp(argv[1], "framing-gaps") == 0) {
    test_framing_gaps();
    printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
  }
  test_words();
  test_shortened_root();
  test_framing();
  test_false_marks();
  test_mark_sweep();
  test_mark_and_insert();
  test_block_end();
  test_stray_bytes();
  test_schedule();
  test_row_parity_above_column_parity();
  test_raw_bitmaps();
  test_lost_marks();
  test_system();
  test_refused_drop();
  test_commit_boundary();
  test_latency();
  test_engines();
  test_memory_code();
  test_memory_reads();
  test_memory_replay();
  test_memory_small();
  test_memory_system();
  test_weighted();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

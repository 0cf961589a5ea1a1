/* Syndrome invariants at the pass barriers */

#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "svdpi.h"

#define INV_MAX_DIM 256
#define INV_MAX_PARITY 16
#define INV_WORD_BYTES 16
#define INV_BANKS 3
#define INV_SLOTS 2
#define INV_MAX_REPORTS 8
#define INV_MAX_WORDS ((INV_MAX_DIM * INV_MAX_DIM + INV_WORD_BYTES - 1) / INV_WORD_BYTES)
#define INV_DATA_BITS 128
#define INV_CHECK_BITS 9

enum { KIND_ROW = 0, KIND_COL = 1 };
enum { ENTRY_BUFFER = 0, ENTRY_ROW = 1, ENTRY_COL = 2, ENTRY_CHECK = 3 };

typedef struct {
  uint8_t accepted[INV_MAX_DIM];
  uint8_t pass_accepted[2][INV_MAX_DIM];
  uint8_t fix[INV_MAX_DIM][INV_MAX_DIM];
  uint8_t raw_image[INV_MAX_DIM][INV_MAX_DIM];
} bank_state_t;

/* Buffer and store as read at one engine's boundary */
typedef struct {
  uint8_t buffer_bytes[INV_MAX_DIM * INV_MAX_DIM + INV_WORD_BYTES];
  uint16_t check_bits[INV_MAX_WORDS];
  uint8_t row_entry[INV_MAX_DIM][INV_MAX_PARITY];
  uint8_t col_entry[INV_MAX_DIM][INV_MAX_PARITY];
  uint8_t row_valid[INV_MAX_DIM];
  uint8_t row_nonzero[INV_MAX_DIM];
  uint8_t row_lost[INV_MAX_DIM];
  uint8_t col_valid[INV_MAX_DIM];
  uint8_t col_nonzero[INV_MAX_DIM];
} snapshot_t;

static int rows;
static int cols;
static int row_parity;
static int col_parity;

static uint8_t gf_exp[512];
static int gf_log[256];

static bank_state_t banks[INV_BANKS];
static snapshot_t snapshots[INV_SLOTS];
static uint8_t decoded_bytes[INV_MAX_DIM * INV_MAX_DIM + INV_WORD_BYTES];

static uint8_t image[INV_MAX_DIM][INV_MAX_DIM];

static long barriers;
static long words_checked;
static long accepted_checked;
static long lost_marks_seen;
static long raw_barriers;
static long failures;
static long buffer_words_checked;
static long words_corrected;
static long words_uncorrectable;
static long barriers_off;
static long blocks_off;

/* Column of every stored bit: data bits, then the check bits */
static uint16_t code_column[INV_DATA_BITS + INV_CHECK_BITS];

/* Check bits of each value of each data byte, the XOR of its bits' columns */
static uint16_t byte_check[INV_WORD_BYTES][256];

/* Supplied by the model glue: what the test flipped in the block a buffer holds */
#ifdef __cplusplus
extern "C" {
#endif
int tb_buffer_word_flipped(int buffer, int word);
int tb_buffer_invariants_off(int buffer);
#ifdef __cplusplus
}
#endif

static void build_field(void) {
  int value = 1;
  for (int power = 0; power < 255; power++) {
    gf_exp[power] = (uint8_t)value;
    gf_exp[power + 255] = (uint8_t)value;
    gf_log[value] = power;
    value <<= 1;
    if (value & 0x100) value ^= 0x11D;
  }
}

/* Add byte * alpha^(j * (n - 1 - position)) into S_j */
static void syndromes_of(const uint8_t *word, int stride, int length, int parity, uint8_t *syndromes) {
  memset(syndromes, 0, INV_MAX_PARITY);
  for (int position = 0; position < length; position++) {
    uint8_t value = word[position * stride];
    if (value == 0) continue;
    int log_value = gf_log[value];
    int step = (length - 1 - position) % 255;
    int power = 0;
    for (int j = 0; j < parity; j++) {
      syndromes[j] ^= gf_exp[log_value + power];
      power += step;
      if (power >= 255) power -= 255;
    }
  }
}

static int bit_count(int value) {
  int count = 0;
  for (; value; value >>= 1) count += value & 1;
  return count;
}

/* Data bits 0 to 83 take the weight-3 columns in ascending order, data bits 84 to 127 the first
   weight-5 columns */
static void build_code(void) {
  int next = 0;
  for (int weight = 3; weight <= 5; weight += 2) {
    for (int value = 0; value < (1 << INV_CHECK_BITS) && next < INV_DATA_BITS; value++) {
      if (bit_count(value) == weight) code_column[next++] = (uint16_t)value;
    }
  }
  for (int bit = 0; bit < INV_CHECK_BITS; bit++) code_column[INV_DATA_BITS + bit] = (uint16_t)(1u << bit);

  // Tabulate by byte, because every buffer word of every boundary is encoded
  for (int byte = 0; byte < INV_WORD_BYTES; byte++) {
    for (int value = 0; value < 256; value++) {
      uint16_t check = 0;
      for (int bit = 0; bit < 8; bit++) {
        if ((value >> bit) & 1) check ^= code_column[byte * 8 + bit];
      }
      byte_check[byte][value] = check;
    }
  }
}

static uint16_t encode_word(const uint8_t *data) {
  uint16_t check = 0;
  for (int byte = 0; byte < INV_WORD_BYTES; byte++) check ^= byte_check[byte][data[byte]];
  return check;
}

/* Stored bit whose column is the syndrome, or -1 */
static int flipped_bit(uint16_t syndrome) {
  for (int bit = 0; bit < INV_DATA_BITS + INV_CHECK_BITS; bit++) {
    if (code_column[bit] == syndrome) return bit;
  }
  return -1;
}

static int any_nonzero(const uint8_t *syndromes, int parity) {
  for (int j = 0; j < parity; j++) {
    if (syndromes[j]) return 1;
  }
  return 0;
}

static void report(int *reported, const char *format, ...) {
  if (*reported < INV_MAX_REPORTS) {
    va_list args;
    va_start(args, format);
    printf("ERROR [invariants] ");
    vprintf(format, args);
    printf("\n");
    va_end(args);
  }
  (*reported)++;
}

static void print_count(const char *label, long value) {
  if (value >= 1000) {
    printf("%ld,%03ld %s", value / 1000, value % 1000, label);
  } else {
    printf("%ld %s", value, label);
  }
}

#ifdef __cplusplus
extern "C" {
#endif

void tb_inv_init(int geometry_rows, int geometry_cols, int geometry_row_parity, int geometry_col_parity) {
  rows = geometry_rows;
  cols = geometry_cols;
  row_parity = geometry_row_parity;
  col_parity = geometry_col_parity;
  build_field();
  build_code();
  memset(banks, 0, sizeof(banks));
  barriers = words_checked = accepted_checked = lost_marks_seen = raw_barriers = failures = 0;
  buffer_words_checked = words_corrected = words_uncorrectable = barriers_off = blocks_off = 0;
}

/* Drop the lists of a block cut short by reset */
void tb_inv_reset(void) {
  memset(banks, 0, sizeof(banks));
}

/* Clear a bank taken by a new block */
void tb_inv_bind(int bank) {
  memset(&banks[bank % INV_BANKS], 0, sizeof(banks[0]));
}

/* Record a pass-1 row result */
void tb_inv_first_pass(int bank, int row, int accept, int count, const svBitVecVal *positions,
                       const svBitVecVal *values) {
  bank_state_t *state = &banks[bank % INV_BANKS];
  if (!accept || row >= rows) return;
  state->accepted[row] = 1;
  for (int fix = 0; fix < count && fix < INV_MAX_PARITY; fix++) {
    int col = (int)((positions[fix / 4] >> (8 * (fix % 4))) & 0xFF);
    uint8_t value = (uint8_t)((values[fix / 4] >> (8 * (fix % 4))) & 0xFF);
    if (col < cols) state->fix[row][col] ^= value;
  }
}

/* Record the fixes of a later-pass word */
void tb_inv_fixes(int bank, int kind, int index, int count, const svBitVecVal *positions,
                  const svBitVecVal *values) {
  bank_state_t *state = &banks[bank % INV_BANKS];
  for (int fix = 0; fix < count && fix < INV_MAX_PARITY; fix++) {
    int position = (int)((positions[fix / 4] >> (8 * (fix % 4))) & 0xFF);
    uint8_t value = (uint8_t)((values[fix / 4] >> (8 * (fix % 4))) & 0xFF);
    int row = kind == KIND_ROW ? index : position;
    int col = kind == KIND_ROW ? position : index;
    if (row < rows && col < cols) state->fix[row][col] ^= value;
  }
}

/* Record a finished codeword of the block in a bank */
void tb_inv_done(int bank, int kind, int index, int accept) {
  if (accept && index < INV_MAX_DIM) banks[bank % INV_BANKS].pass_accepted[kind & 1][index] = 1;
}

/* Up to eight bits of a vector from the given bit on */
static unsigned vector_bits(const svBitVecVal *bits, int first, int count) {
  unsigned value = bits[first / 32] >> (first % 32);
  if (first % 32 + count > 32) value |= bits[first / 32 + 1] << (32 - first % 32);
  return value & ((1u << count) - 1u);
}

/* Copy a memory word or tile slice */
void tb_inv_entry(int slot, int which, int index, int lsb, int width, const svBitVecVal *bits) {
  snapshot_t *snap = &snapshots[slot % INV_SLOTS];
  if (which == ENTRY_CHECK) {
    for (int bit = 0; bit < width; bit++) {
      int target = lsb + bit;
      int value = (int)((bits[bit / 32] >> (bit % 32)) & 1u);
      if (target >= INV_CHECK_BITS || index >= INV_MAX_WORDS) continue;
      if (value) snap->check_bits[index] = (uint16_t)(snap->check_bits[index] | (1u << target));
      else snap->check_bits[index] = (uint16_t)(snap->check_bits[index] & ~(1u << target));
    }
    return;
  }

  // Copy a byte's share of the slice at a time
  for (int bit = 0; bit < width;) {
    int target = lsb + bit;
    int shift = target % 8;
    int count = 8 - shift < width - bit ? 8 - shift : width - bit;
    unsigned mask = ((1u << count) - 1u) << shift;
    uint8_t *byte;
    if (which == ENTRY_BUFFER) {
      byte = &snap->buffer_bytes[index * INV_WORD_BYTES + target / 8];
    } else if (target / 8 >= INV_MAX_PARITY) {
      bit += count;
      continue;
    } else if (which == ENTRY_ROW) {
      byte = &snap->row_entry[index][target / 8];
    } else {
      byte = &snap->col_entry[index][target / 8];
    }
    *byte = (uint8_t)((*byte & ~mask) | (vector_bits(bits, bit, count) << shift));
    bit += count;
  }
}

/* Copy the store flags of one entry */
void tb_inv_flags(int slot, int which, int index, int valid, int nonzero, int lost) {
  snapshot_t *snap = &snapshots[slot % INV_SLOTS];
  if (which == ENTRY_ROW) {
    snap->row_valid[index] = (uint8_t)valid;
    snap->row_nonzero[index] = (uint8_t)nonzero;
    snap->row_lost[index] = (uint8_t)lost;
  } else {
    snap->col_valid[index] = (uint8_t)valid;
    snap->col_nonzero[index] = (uint8_t)nonzero;
  }
}

/* Compare the store with the buffer, returning the mismatch count */
int tb_inv_check(int slot, int pass, int bank, int buffer, int raw) {
  bank_state_t *state = &banks[bank % INV_BANKS];
  snapshot_t *snap = &snapshots[slot % INV_SLOTS];
  int reported = 0;
  int checked = 0;
  int lost_count = 0;
  uint8_t syndromes[INV_MAX_PARITY];
  const int words = (rows * cols + INV_WORD_BYTES - 1) / INV_WORD_BYTES;
  const int off = tb_buffer_invariants_off(buffer);

  // Decode every word, correcting one flip, and find the words whose check bits are wrong
  memcpy(decoded_bytes, snap->buffer_bytes, (size_t)words * INV_WORD_BYTES);
  for (int word = 0; word < words; word++) {
    uint8_t *data = &decoded_bytes[word * INV_WORD_BYTES];
    const uint16_t syndrome = (uint16_t)(encode_word(data) ^ snap->check_bits[word]);
    int bit;
    if (syndrome == 0) continue;

    // Only a word that the test flipped may hold a flip or a poisoned word
    if (!tb_buffer_word_flipped(buffer, word)) {
      report(&reported, "pass %d buffer %d: word %d has check bits 0x%03x, the data gives 0x%03x, and the test flipped "
             "no bit of it", pass, buffer, word, snap->check_bits[word], encode_word(data));
    }
    bit = flipped_bit(syndrome);
    if (bit < 0) {
      words_uncorrectable++;
    } else {
      words_corrected++;
      if (bit < INV_DATA_BITS) data[bit / 8] = (uint8_t)(data[bit / 8] ^ (1u << (bit % 8)));
    }
  }
  buffer_words_checked += words;

  // Rebuild the decoded block
  for (int row = 0; row < rows; row++) {
    for (int col = 0; col < cols; col++) {
      uint8_t stored = decoded_bytes[row * cols + col];
      image[row][col] = raw ? (uint8_t)(stored ^ state->fix[row][col]) : stored;
    }
  }
  if (off) {
    barriers_off++;
    if (pass == 1) blocks_off++;
  }

  // Check the raw-mode buffer against the hand-off
  if (raw) {
    raw_barriers++;
    for (int row = 0; row < rows; row++) {
      for (int col = 0; col < cols; col++) {
        uint8_t stored = snap->buffer_bytes[row * cols + col];
        if (pass == 1) {
          state->raw_image[row][col] = stored;
        } else if (stored != state->raw_image[row][col]) {
          report(&reported, "pass %d bank %d buffer %d: raw-mode byte (%d, %d) is 0x%02x, was 0x%02x at the hand-off",
                 pass, bank, buffer, row, col, stored, state->raw_image[row][col]);
        }
      }
    }
  }

  // Compare the rows
  for (int row = 0; row < rows; row++) {
    const uint8_t *stored = snap->row_entry[row];
    int valid = snap->row_valid[row];
    syndromes_of(image[row], 1, cols, row_parity, syndromes);

    // Hold the flag to the stored syndromes where the buffer no longer matches them
    if (off) {
      for (int j = 0; j < row_parity; j++) syndromes[j] = valid ? stored[j] : 0;
    }
    for (int j = 0; j < row_parity; j++) {
      uint8_t held = valid ? stored[j] : 0;
      if (held != syndromes[j]) {
        report(&reported, "pass %d bank %d: row %d syndrome %d is 0x%02x, recomputed 0x%02x%s", pass, bank, row, j,
               held, syndromes[j], snap->row_lost[row] ? " (lost row)" : "");
        break;
      }
    }
    if (snap->row_nonzero[row] != any_nonzero(syndromes, row_parity)) {
      report(&reported, "pass %d bank %d: row %d nonzero flag is %d, recomputed syndromes give %d", pass, bank, row,
             snap->row_nonzero[row], any_nonzero(syndromes, row_parity));
    }
    if (snap->row_lost[row]) lost_count++;
    checked++;
  }

  // Compare the columns
  for (int col = 0; col < cols; col++) {
    const uint8_t *stored = snap->col_entry[col];
    int valid = snap->col_valid[col];
    syndromes_of(&image[0][col], INV_MAX_DIM, rows, col_parity, syndromes);
    if (off) {
      for (int j = 0; j < col_parity; j++) syndromes[j] = valid ? stored[j] : 0;
    }
    for (int j = 0; j < col_parity; j++) {
      uint8_t held = valid ? stored[j] : 0;
      if (held != syndromes[j]) {
        report(&reported, "pass %d bank %d: column %d syndrome %d is 0x%02x, recomputed 0x%02x", pass, bank, col, j,
               held, syndromes[j]);
        break;
      }
    }
    if (snap->col_nonzero[col] != any_nonzero(syndromes, col_parity)) {
      report(&reported, "pass %d bank %d: column %d nonzero flag is %d, recomputed syndromes give %d", pass, bank,
             col, snap->col_nonzero[col], any_nonzero(syndromes, col_parity));
    }
    checked++;
  }

  // Check the words accepted in the pass
  int row_pass = pass % 2 == 1;
  const uint8_t *accepted = pass == 1 ? state->accepted : state->pass_accepted[row_pass ? KIND_ROW : KIND_COL];
  int limit = row_pass ? rows : cols;
  for (int index = 0; index < limit; index++) {
    if (!accepted[index]) continue;
    if (off) {
      if (row_pass && snap->row_lost[index]) {
        report(&reported, "pass %d bank %d: row %d carries a lost mark but was accepted", pass, bank, index);
      }
      continue;
    }
    if (row_pass) {
      syndromes_of(image[index], 1, cols, row_parity, syndromes);
    } else {
      syndromes_of(&image[0][index], INV_MAX_DIM, rows, col_parity, syndromes);
    }
    if (any_nonzero(syndromes, row_pass ? row_parity : col_parity)) {
      report(&reported, "pass %d bank %d: %s %d was accepted but its recomputed syndromes are not zero", pass, bank,
             row_pass ? "row" : "column", index);
    }
    // A lost row fails every row pass without being decoded
    if (row_pass && snap->row_lost[index]) {
      report(&reported, "pass %d bank %d: row %d carries a lost mark but was accepted", pass, bank, index);
    }
    accepted_checked++;
  }
  memset(state->pass_accepted, 0, sizeof(state->pass_accepted));

  if (checked == 0) report(&reported, "pass %d bank %d: barrier reached but no word was checked", pass, bank);
  if (reported > INV_MAX_REPORTS) {
    printf("ERROR [invariants] pass %d bank %d: %d more mismatches not shown\n", pass, bank,
           reported - INV_MAX_REPORTS);
  }

  barriers++;
  words_checked += checked;
  lost_marks_seen += lost_count;
  failures += reported;
  return reported;
}

int tb_inv_barriers(void) {
  return (int)barriers;
}

/* Print the totals */
void tb_inv_summary(void) {
  printf("[invariants] ");
  print_count("barriers, ", barriers);
  print_count("words checked, ", words_checked);
  print_count("accepted words checked, ", accepted_checked);
  print_count("raw-mode barriers, ", raw_barriers);
  print_count("lost marks seen, ", lost_marks_seen);
  print_count("mismatches\n", failures);
  printf("[invariants] ");
  print_count("buffer words decoded, ", buffer_words_checked);
  print_count("with one flip, ", words_corrected);
  print_count("uncorrectable\n", words_uncorrectable);
  printf("[invariants] syndrome invariants off for %ld %s (%ld pass boundaries), whose buffer holds a word with "
         "two flips, one of them in data\n", blocks_off, blocks_off == 1 ? "block" : "blocks", barriers_off);
  fflush(stdout);
}

#ifdef __cplusplus
}
#endif

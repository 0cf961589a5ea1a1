/* Top-level testbench model glue */

#include <inttypes.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#include "dnd_codec.h"
#include "dnd_model.h"
#include "dnd_regs.h"

#define MAX_BLOCKS 4096
#define MAX_RINGS_SEEN 16
#define PAGE_BITS 12
#define PAGE_BYTES (1u << PAGE_BITS)
#define PAGE_SLOTS 65536

/* Sparse memory behind the AXI model */

typedef struct {
  uint64_t number;
  uint8_t *bytes;
} page_t;

static page_t pages[PAGE_SLOTS];

static uint8_t *page_of(uint64_t address, int create) {
  uint64_t number = address >> PAGE_BITS;
  uint32_t slot = (uint32_t)((number * 0x9e3779b97f4a7c15ull) >> 48) % PAGE_SLOTS;
  for (uint32_t probe = 0; probe < PAGE_SLOTS; probe++) {
    page_t *page = &pages[(slot + probe) % PAGE_SLOTS];
    if (page->bytes && page->number == number) return page->bytes;
    if (!page->bytes) {
      if (!create) return NULL;
      page->number = number;
      page->bytes = (uint8_t *)calloc(PAGE_BYTES, 1);
      return page->bytes;
    }
  }
  fprintf(stderr, "top_dpi: memory model full\n");
  exit(2);
}

static uint8_t memory_read(uint64_t address) {
  uint8_t *page = page_of(address, 0);
  return page ? page[address & (PAGE_BYTES - 1)] : 0;
}

static void memory_clear(void) {
  for (uint32_t slot = 0; slot < PAGE_SLOTS; slot++) {
    free(pages[slot].bytes);
    pages[slot].bytes = NULL;
  }
}

/* Testbench state */

static dnd_geometry_t build_geometry;
static const dnd_geometry_t *geometry = &build_geometry;
static dnd_system_t system_model;
static dnd_config_t config;
static uint32_t latency[DND_MAX_PASSES + 1];
static uint32_t handoff;
static int build_engines = DND_MAX_ENGINES;
static uint64_t seed_state = 1;

static dnd_stream_t blocks[MAX_BLOCKS];
static uint64_t block_seed[MAX_BLOCKS];
static int block_count;

/* Reliabilities from the channel model, redrawn after every change to a block, and the ones a test set */
typedef struct {
  int index;
  int value;
} reliability_set_t;

static uint8_t channel_current[MAX_BLOCKS];
static reliability_set_t *reliability_set[MAX_BLOCKS];
static int reliability_sets[MAX_BLOCKS];
static int reliability_capacity[MAX_BLOCKS];
static uint8_t *exact_data[MAX_BLOCKS];
static uint8_t *sent_bytes[MAX_BLOCKS];
static dnd_framed_t lost_framed;

typedef struct {
  dnd_expected_t *item[DND_MAX_EXPECTED];
  int head;
  int count;
} expect_queue_t;

static dnd_expected_t *open_block;
static int block_open;

static expect_queue_t expected[DND_MODEL_STREAMS];
static dnd_ring_t rings_seen[DND_MODEL_STREAMS][MAX_RINGS_SEEN];
static int rings_seen_count[DND_MODEL_STREAMS];

typedef struct {
  uint64_t address;
  uint64_t last_data_response;
  int record_bytes;
  int data_responses;
  int data_errors;
  uint64_t data_bytes;
} slot_track_t;

#define TRACK_SLOTS 256
static slot_track_t track[TRACK_SLOTS];

static int checks_passed;
static int checks_failed;
static int delivered_blocks;
static int delivered_failed;
static long delivered_differ;
static long delivered_unreported;
static int records_checked;
static int drops_seen;
static int blocks_in;
static int write_errors_seen;
static int verbose = 1;

static dnd_config_t timed_config;
static long long timed_cycle;
static int timed_due;
static int timed_status;

/* Memory upsets that the testbench makes in the buffer of a block at its hand-off */
#define MAX_UPSETS 8

typedef struct {
  int count;
  int word[MAX_UPSETS];
  int bit[MAX_UPSETS];
} upset_list_t;

static upset_list_t upsets[MAX_BLOCKS];
static int inject_written;
static int confidence_written;
static long upsets_planned;
static long upsets_applied;
static int memory_counts[MAX_BLOCKS][2];
static uint8_t memory_marked[MAX_BLOCKS];
static int memory_error_blocks;
static int memory_error_failed;

/* Each block as the model placed it and as the design's record showed it */
typedef struct {
  int known;
  int outcome;
  int bank;
  int engine;
  int busy;
  int drop_reason;
  long long arrival;
  long long tlast;
  long long ready;
  int record_order;
  dnd_record_t record;
  int record_matches;
  int bytes_not_as_sent;
} block_view_t;

static block_view_t block_view[MAX_BLOCKS];

static int pending_consumer_stream = -1;
static uint32_t pending_consumer_value;
static int consumer_follow = 1;

/* Output queue in arrival order, up to the block whose record the output writes */

#define OUTPUT_QUEUE 64

static dnd_expected_t *output_queue[OUTPUT_QUEUE];
static int output_head;
static int output_count;
static dnd_expected_t *output_item;
static uint64_t current_cycle;
static uint8_t discarded_block[MAX_BLOCKS];
static long long block_check_cycle[MAX_BLOCKS];
static int stream_checked[DND_MODEL_STREAMS];
static uint64_t stream_check_cycle[DND_MODEL_STREAMS];

static int checks_made;
static int discards_seen;
static int writes_before_check;
static int writes_in_check;
static int writes_after_check;

typedef struct {
  int stream;
  uint32_t value;
} consumer_seen_t;

#define CONSUMER_SEEN 16
static consumer_seen_t consumer_seen[CONSUMER_SEEN];
static int consumer_seen_count;
static int consumer_claimed = -1;
static uint32_t consumer_claimed_value;
static uint64_t consumer_claimed_cycle;

static void fail(const char *format, ...) {
  va_list args;
  va_start(args, format);
  printf("ERROR ");
  vprintf(format, args);
  printf("\n");
  va_end(args);
  checks_failed++;
}

#ifdef __cplusplus
extern "C" {
#endif

/* Set-up */

void tb_init(int rows, int cols, int row_parity, int col_parity, int lanes, int streams, int engines, int seed) {
  build_geometry.rows = rows;
  build_geometry.cols = cols;
  build_geometry.row_parity = row_parity;
  build_geometry.col_parity = col_parity;
  build_geometry.streams = streams;
  handoff = dnd_handoff_delay(geometry, lanes);
  for (int passes = 1; passes <= DND_MAX_PASSES; passes++) latency[passes] = dnd_decode_latency(geometry, lanes, passes);
  seed_state = 0x5eedull + (uint64_t)seed * 0x9e3779b97f4a7c15ull;
  dnd_config_default(&config);
  build_engines = engines;
  dnd_system_init(&system_model, geometry, latency, handoff);
  dnd_system_engines(&system_model, build_engines);
}

/* Decode latency L and hand-off delay D0 as the model computes them */
int tb_model_latency(int passes) {
  return passes >= 1 && passes <= DND_MAX_PASSES ? (int)latency[passes] : -1;
}

int tb_model_handoff(void) {
  return (int)handoff;
}

long long tb_record_offset(void) {
  return (long long)dnd_record_offset(geometry);
}

void tb_set_verbose(int on) {
  verbose = on;
}

void tb_consumer_follow(int on) {
  consumer_follow = on;
}

static int queued(const dnd_expected_t *item) {
  return item->outcome == DND_OUTCOME_DECODED || item->outcome == DND_OUTCOME_DROP_RECORD;
}

/* Forget everything in flight after a reset */
void tb_model_reset(void) {
  while (output_count) {
    dnd_expected_free(output_queue[output_head]);
    free(output_queue[output_head]);
    output_head = (output_head + 1) % OUTPUT_QUEUE;
    output_count--;
  }
  output_head = 0;
  output_item = NULL;
  memset(stream_checked, 0, sizeof(stream_checked));
  consumer_seen_count = 0;
  consumer_claimed = -1;
  open_block = NULL;
  block_open = 0;
  for (int stream = 0; stream < DND_MODEL_STREAMS; stream++) {
    while (expected[stream].count) {
      dnd_expected_free(expected[stream].item[expected[stream].head]);
      free(expected[stream].item[expected[stream].head]);
      expected[stream].head = (expected[stream].head + 1) % DND_MAX_EXPECTED;
      expected[stream].count--;
    }
    expected[stream].head = 0;
  }
  memset(track, 0, sizeof(track));
  dnd_config_default(&config);
  dnd_system_init(&system_model, geometry, latency, handoff);
  dnd_system_engines(&system_model, build_engines);
  pending_consumer_stream = -1;
  timed_due = 0;
  write_errors_seen = 0;
}

/* Blocks */

static dnd_stream_t *block_at(int id) {
  if (id < 0 || id >= block_count) {
    fprintf(stderr, "top_dpi: no block %d\n", id);
    exit(2);
  }
  return &blocks[id];
}

/* A block about to change, whose reliabilities must be drawn again */
static dnd_stream_t *block_changed(int id) {
  dnd_stream_t *stream = block_at(id);
  channel_current[id] = 0;
  return stream;
}

/* A block as the demodulator sends it, with a reliability on every beat */
static dnd_stream_t *block_sent(int id) {
  static dnd_matrix_t sent;
  dnd_stream_t *stream = block_at(id);
  if (channel_current[id]) return stream;
  for (int row = 0; row < geometry->rows; row++) {
    memcpy(sent.byte[row], &sent_bytes[id][row * geometry->cols], (size_t)geometry->cols);
  }
  dnd_stream_channel(geometry, &sent, stream, block_seed[id]);
  for (int index = 0; index < reliability_sets[id]; index++) {
    dnd_stream_reliability(stream, reliability_set[id][index].index, reliability_set[id][index].value);
  }
  channel_current[id] = 1;
  return stream;
}

int tb_block_new(void) {
  dnd_matrix_t *matrix = (dnd_matrix_t *)malloc(sizeof(*matrix));
  if (block_count == MAX_BLOCKS) {
    fprintf(stderr, "top_dpi: too many blocks\n");
    exit(2);
  }
  block_seed[block_count] = seed_state;
  dnd_block_random(geometry, &seed_state, matrix);
  dnd_stream_init(&blocks[block_count]);
  dnd_stream_from_block(geometry, matrix, &blocks[block_count]);

  // Keep the block as sent, before any fault or error
  sent_bytes[block_count] = (uint8_t *)malloc((size_t)geometry->rows * (size_t)geometry->cols);
  if (!sent_bytes[block_count]) {
    fprintf(stderr, "top_dpi: out of memory\n");
    exit(2);
  }
  for (int row = 0; row < geometry->rows; row++) {
    memcpy(&sent_bytes[block_count][row * geometry->cols], matrix->byte[row], (size_t)geometry->cols);
  }
  free(matrix);
  return block_count++;
}

/* Keep the data bytes of a fresh block, which must come out exact */
void tb_block_exact(int id) {
  const dnd_stream_t *stream = block_at(id);
  const int rows = dnd_data_rows(geometry);
  const int cols = dnd_data_cols(geometry);
  uint8_t *data = (uint8_t *)malloc((size_t)rows * (size_t)cols);
  if (!data) {
    fprintf(stderr, "top_dpi: out of memory\n");
    exit(2);
  }
  for (int row = 0; row < rows; row++) {
    for (int col = 0; col < cols; col++) {
      data[row * cols + col] = stream->beat[dnd_stream_index(geometry, row, col)].data;
    }
  }
  free(exact_data[id]);
  exact_data[id] = data;
}

/* Rows that framing loses in a block as it stands */
int tb_block_lost_rows(int id) {
  int count = 0;
  dnd_frame(geometry, block_sent(id), &lost_framed);
  for (int row = 0; row < geometry->rows; row++) count += lost_framed.lost[row];
  return count;
}

/* Whether the model corrects the block as it stands in the given passes, to the data kept as exact if any */
int tb_block_corrects(int id, int passes) {
  static dnd_decoded_t decoded;
  dnd_config_t trial = config;
  const int rows = dnd_data_rows(geometry);
  const int cols = dnd_data_cols(geometry);

  trial.passes = passes;
  dnd_frame(geometry, block_sent(id), &lost_framed);
  dnd_decode_block(geometry, &trial, &lost_framed, &decoded);
  if (decoded.stats.rows_uncorrectable || decoded.stats.cols_uncorrectable) return 0;
  if (!exact_data[id]) return 1;
  for (int row = 0; row < rows; row++) {
    if (memcmp(decoded.corrected.byte[row], &exact_data[id][row * cols], (size_t)cols) != 0) return 0;
  }
  return 1;
}

/* Drop the exact data of a block, so only the model prediction is checked */
void tb_block_not_exact(int id) {
  free(exact_data[id]);
  exact_data[id] = NULL;
}

int tb_block_beats(int id) {
  return block_sent(id)->count;
}

/* Data in bits 7:0, tuser in bits 12:8 and tlast in bit 13 */
int tb_block_beat(int id, int index) {
  const dnd_beat_t *beat = &block_sent(id)->beat[index];
  return beat->data | ((beat->user & ((1 << DND_TUSER_BITS) - 1)) << 8) | (beat->last << (8 + DND_TUSER_BITS));
}

int tb_index(int row, int col) {
  return dnd_stream_index(geometry, row, col);
}

/* Add random byte errors, some of them flagged as erasures */
void tb_block_errors(int id, int count, int flagged_percent) {
  dnd_stream_t *stream = block_changed(id);
  for (int index = 0; index < count; index++) {
    int position = (int)(dnd_random(&seed_state) % (uint32_t)stream->count);
    dnd_stream_xor(stream, position, (uint8_t)(1 + dnd_random(&seed_state) % 255));
    if ((int)(dnd_random(&seed_state) % 100) < flagged_percent) dnd_stream_flag(stream, position);
  }
}

/* Corrupt count bytes of one row, spaced by step columns */
void tb_block_row_errors(int id, int row, int first_col, int count, int step, int flagged) {
  dnd_stream_t *stream = block_changed(id);
  for (int index = 0; index < count; index++) {
    int position = tb_index(row, (first_col + index * step) % geometry->cols);
    dnd_stream_xor(stream, position, (uint8_t)(1 + dnd_random(&seed_state) % 255));
    if (flagged) dnd_stream_flag(stream, position);
  }
}

/* Give one beat a reliability of the test's choosing, kept over every later draw of the channel */
void tb_block_reliability(int id, int index, int value) {
  block_at(id);
  if (reliability_sets[id] == reliability_capacity[id]) {
    reliability_capacity[id] = reliability_capacity[id] ? 2 * reliability_capacity[id] : 256;
    reliability_set[id] = (reliability_set_t *)realloc(reliability_set[id],
                                                       (size_t)reliability_capacity[id] * sizeof(reliability_set_t));
    if (!reliability_set[id]) {
      fprintf(stderr, "top_dpi: out of memory\n");
      exit(2);
    }
  }
  reliability_set[id][reliability_sets[id]].index = index;
  reliability_set[id][reliability_sets[id]].value = value;
  reliability_sets[id]++;
  channel_current[id] = 0;
}

/* The same reliability on count bytes of a row, spaced by step columns */
void tb_block_row_reliability(int id, int row, int first_col, int count, int step, int value) {
  for (int index = 0; index < count; index++) {
    tb_block_reliability(id, tb_index(row, (first_col + index * step) % geometry->cols), value);
  }
}

/* Reliability that the demodulator sends with a beat */
int tb_block_reliability_of(int id, int index) {
  const dnd_stream_t *stream = block_sent(id);
  return index >= 0 && index < stream->count ? dnd_user_reliability(stream->beat[index].user) : -1;
}

void tb_block_flag(int id, int index) {
  dnd_stream_flag(block_changed(id), index);
}

void tb_block_insert(int id, int index) {
  dnd_stream_insert(block_changed(id), index, (uint8_t)dnd_random(&seed_state), 0);
}

void tb_block_delete(int id, int index, int count) {
  dnd_stream_delete(block_changed(id), index, count);
}

void tb_block_mark(int id, int index, int on) {
  dnd_stream_mark(block_changed(id), index, on);
}

void tb_block_truncate(int id, int count) {
  dnd_stream_truncate(block_changed(id), count);
}

void tb_block_extend(int id, int count) {
  dnd_stream_t *stream = block_changed(id);
  for (int index = 0; index < count; index++) {
    dnd_stream_append(stream, (uint8_t)dnd_random(&seed_state),
                      index % geometry->cols == 0 ? DND_TUSER_ROW_START : 0);
  }
  dnd_stream_close(stream);
}

/* Join two blocks as if the first tlast was lost. The joined block is the first block as sent, and the
   bytes of the second belong to no position of it. */
int tb_block_join(int first, int second) {
  int id = tb_block_new();
  dnd_stream_t *joined = block_changed(id);
  joined->count = 0;
  for (int index = 0; index < block_at(first)->count; index++) {
    dnd_stream_append(joined, block_at(first)->beat[index].data, block_at(first)->beat[index].user);
    joined->beat[index].position = block_at(first)->beat[index].position;
  }
  for (int index = 0; index < block_at(second)->count; index++) {
    dnd_stream_append(joined, block_at(second)->beat[index].data, block_at(second)->beat[index].user);
  }
  dnd_stream_close(joined);
  memcpy(sent_bytes[id], sent_bytes[first], (size_t)geometry->rows * (size_t)geometry->cols);
  return id;
}

int tb_last_block(void) {
  return block_count - 1;
}

/* Row code generator, lowest degree first, with roots alpha^first up to alpha^(parity - 1) */
static void row_generator(int first, uint8_t *poly) {
  memset(poly, 0, DND_MAX_PARITY + 1);
  poly[0] = 1;
  for (int root = first; root < geometry->row_parity; root++) {
    uint8_t value = dnd_gf_pow_alpha(root);
    for (int term = DND_MAX_PARITY; term > 0; term--) poly[term] = (uint8_t)(poly[term - 1] ^ dnd_gf_mul(value, poly[term]));
    poly[0] = dnd_gf_mul(value, poly[0]);
  }
}

/* Add value times x^degree to a row, degree counted from the last byte */
static void row_xor_term(int id, int row, int degree, uint8_t value) {
  if (value) dnd_stream_xor(block_changed(id), tb_index(row, geometry->cols - 1 - degree), value);
}

/* Add value times the generator with its top term at first_col, a row codeword that pass 1 cannot see */
void tb_block_row_codeword(int id, int row, int first_col, int value) {
  uint8_t poly[DND_MAX_PARITY + 1];
  const int shift = geometry->cols - 1 - geometry->row_parity - first_col;
  row_generator(0, poly);
  for (int term = 0; term <= geometry->row_parity; term++) {
    row_xor_term(id, row, shift + term, dnd_gf_mul((uint8_t)value, poly[term]));
  }
}

/* Add value times (x^power mod generator) to the parity bytes, which looks like one error at x^power */
void tb_block_row_parity_image(int id, int row, int power, int value) {
  uint8_t poly[DND_MAX_PARITY + 1];
  uint8_t rest[DND_MAX_PARITY + 1];
  const int parity = geometry->row_parity;
  row_generator(0, poly);
  memset(rest, 0, sizeof(rest));
  rest[0] = 1;
  for (int step = 0; step < power; step++) {
    uint8_t top = rest[parity - 1];
    for (int term = parity - 1; term > 0; term--) rest[term] = (uint8_t)(rest[term - 1] ^ dnd_gf_mul(top, poly[term]));
    rest[0] = dnd_gf_mul(top, poly[0]);
  }
  for (int term = 0; term < parity; term++) row_xor_term(id, row, term, dnd_gf_mul((uint8_t)value, rest[term]));
}

/* Add value times the generator without its root alpha^0 to the parity bytes, so only the first
   syndrome is nonzero */
void tb_block_row_first_syndrome(int id, int row, int value) {
  uint8_t poly[DND_MAX_PARITY + 1];
  row_generator(1, poly);
  for (int term = 0; term < geometry->row_parity; term++) {
    row_xor_term(id, row, term, dnd_gf_mul((uint8_t)value, poly[term]));
  }
}

/* Decode trace of one block under the active configuration */

static dnd_framed_t trace_framed;
static dnd_decoded_t trace_decoded;
static dnd_decoded_t trace_before;
static dnd_matrix_t trace_clean;
static dnd_config_t trace_config;
static int trace_id;

int tb_trace_block(int id) {
  uint64_t seed = block_seed[id];
  block_at(id);
  trace_id = id;
  trace_config = system_model.active;
  dnd_frame(geometry, block_sent(id), &trace_framed);
  dnd_decode_block(geometry, &trace_config, &trace_framed, &trace_decoded);
  dnd_block_random(geometry, &seed, &trace_clean);
  return trace_config.passes;
}

int tb_trace_word(int pass, int index, int *erasures, int *errors, int *reg_length) {
  *erasures = trace_decoded.word_erasures[pass][index];
  *errors = trace_decoded.word_errors[pass][index];
  *reg_length = trace_decoded.word_reg_length[pass][index];
  return trace_decoded.word_state[pass][index];
}

int tb_trace_pass_failures(int pass) {
  return trace_decoded.pass_failures[pass];
}

/* Length of the erasure list of a pass after pass 1, or -1 where it decoded errors only */
int tb_trace_erasure_list(int pass) {
  return trace_decoded.pass_erasure_lists[pass];
}

int tb_trace_lost_rows(int pass) {
  return trace_decoded.pass_lost_rows[pass];
}

int tb_trace_row_lost(int row) {
  return trace_framed.lost[row];
}

/* Flagged positions of a row, or -1 where there were more than the row parity */
int tb_trace_row_flags(int row) {
  return trace_framed.flag_overflow[row] ? -1 : trace_framed.flag_count[row];
}

/* Stored rows from first on that hold the sent row before them instead of their own */
int tb_trace_rows_one_late(int first) {
  const int cols = geometry->cols;
  int count = 0;
  for (int row = first > 1 ? first : 1; row < geometry->rows; row++) {
    const uint8_t *before = &sent_bytes[trace_id][(row - 1) * cols];
    count += memcmp(trace_framed.stored.byte[row], before, (size_t)cols) == 0 &&
             memcmp(trace_framed.stored.byte[row], &sent_bytes[trace_id][row * cols], (size_t)cols) != 0;
  }
  return count;
}

/* Bytes that differ from those sent or received, over every block the delivered-bytes check has seen */
int tb_delivered_differ(void) {
  return (int)delivered_differ;
}

int tb_trace_rows_received(void) {
  return trace_framed.rows_received;
}

int tb_trace_over_length(void) {
  return trace_framed.over_length;
}

int tb_trace_rows_failed(void) {
  return trace_decoded.stats.rows_uncorrectable;
}

int tb_trace_cols_failed(void) {
  return trace_decoded.stats.cols_uncorrectable;
}

/* Wrong bytes of a column at the rows that a column pass does not erase, against the clean block */
int tb_trace_column_errors(int pass, int col) {
  dnd_config_t before = trace_config;
  const int erased = trace_decoded.pass_erasure_lists[pass] >= 0;
  int count = 0;
  if (pass < 2 || pass % 2 != 0) return -1;
  before.passes = pass - 1;
  dnd_decode_block(geometry, &before, &trace_framed, &trace_before);
  for (int row = 0; row < geometry->rows; row++) {
    if (erased && trace_decoded.word_state[pass - 1][row] != DND_WORD_ACCEPTED) continue;
    count += trace_before.corrected.byte[row][col] != trace_clean.byte[row][col];
  }
  return count;
}

/* Solve a stored row without erasures, counting the roots among the valid positions and over the
   whole unshortened code */
int tb_trace_row_roots(int row, int *reg_length, int *degree, int *roots_valid) {
  uint8_t syndromes[DND_CODEC_MAX_PARITY];
  dnd_codec_solver_t solver;
  dnd_codec_syndromes(geometry->cols, geometry->row_parity, trace_framed.stored.byte[row], syndromes);
  dnd_codec_solve(geometry->cols, geometry->row_parity, syndromes, 0, NULL, &solver);
  *reg_length = solver.reg_length;
  *degree = solver.degree;
  *roots_valid = solver.root_count;
  dnd_codec_solve(DND_CODEC_MAX_N, geometry->row_parity, syndromes, 0, NULL, &solver);
  return solver.root_count;
}

/* Erasure selection in the trace: rank of a stored byte, row scores and candidate lists at the block's
   cutoff, the ranked failed-row list of a row pass and the erasures given to each word */
int tb_trace_rank(int row, int col) {
  return trace_framed.rank[row][col] == DND_RANK_NONE ? -1 : trace_framed.rank[row][col];
}

int tb_trace_row_score(int row) {
  return trace_framed.score[row];
}

int tb_trace_row_candidates(int row) {
  return trace_decoded.row_list[row].candidates;
}

/* Column of an entry of the row list, or -1 past the entries held */
int tb_trace_row_list(int row, int index) {
  const dnd_row_list_t *list = &trace_decoded.row_list[row];
  return index < list->count ? list->pos[index] : -1;
}

int tb_trace_failed_count(int pass) {
  return trace_decoded.failed_list[pass].count;
}

/* Row of an entry of the ranked failed-row list of a row pass, or -1 past the entries held */
int tb_trace_failed_row(int pass, int index) {
  const dnd_failed_list_t *list = &trace_decoded.failed_list[pass];
  return index < list->held ? list->row[index] : -1;
}

/* Position of an erasure given to a word, or -1 past its erasures */
int tb_trace_erasure(int pass, int index, int slot) {
  return slot < trace_decoded.word_erasures[pass][index] ? trace_decoded.erasure_pos[pass][index][slot] : -1;
}

/* Row placement by framing, against the block as sent */

static dnd_matrix_t *sent_rows[MAX_BLOCKS];
static dnd_framed_t placed_framed;
static dnd_decoded_t placed_decoded;
static dnd_decoded_t placed_handoff;
static dnd_config_t placed_config;
static uint8_t placed_data[DND_MAX_DIM * DND_MAX_DIM];
static int placed_raw;

/* Keep the bytes of a block before its framing faults are applied */
void tb_place_keep(int id) {
  const dnd_stream_t *stream = block_at(id);
  if (!sent_rows[id]) sent_rows[id] = (dnd_matrix_t *)malloc(sizeof(dnd_matrix_t));
  if (!sent_rows[id]) {
    fprintf(stderr, "top_dpi: out of memory\n");
    exit(2);
  }
  for (int row = 0; row < geometry->rows; row++) {
    for (int col = 0; col < geometry->cols; col++) {
      sent_rows[id]->byte[row][col] = stream->beat[dnd_stream_index(geometry, row, col)].data;
    }
  }
}

/* Sent row that a row of bytes holds, or -1 when no sent row fills half of it */
static int sent_source(int id, const uint8_t *bytes, int cols, int guess) {
  int best = -1;
  int best_count = 0;
  for (int pass = 0; pass < 2 && best < 0; pass++) {
    for (int row = 0; row < geometry->rows; row++) {
      int count = 0;
      if (pass == 0 && row != guess) continue;
      for (int col = 0; col < cols; col++) count += bytes[col] == sent_rows[id]->byte[row][col];
      if (2 * count >= cols && count > best_count) {
        best = row;
        best_count = count;
      }
    }
  }
  return best;
}

/* Frame and decode a block as it stands, with the captured mode and pass count, and return the rows
   that its data holds */
int tb_place_frame(int id, int raw_mode, int passes) {
  if (!sent_rows[id]) {
    fprintf(stderr, "top_dpi: block %d has no kept rows\n", id);
    exit(2);
  }
  placed_config = system_model.active;
  placed_config.raw_mode = raw_mode;
  placed_config.passes = passes;
  placed_raw = raw_mode;
  dnd_frame(geometry, block_sent(id), &placed_framed);
  dnd_decode_block(geometry, &placed_config, &placed_framed, &placed_decoded);
  placed_config.passes = 1;
  dnd_decode_block(geometry, &placed_config, &placed_framed, &placed_handoff);
  dnd_delivered(geometry, raw_mode, &placed_framed, &placed_decoded, placed_data);
  return raw_mode ? geometry->rows : dnd_data_rows(geometry);
}

int tb_place_rows_received(void) {
  return placed_framed.rows_received;
}

int tb_place_row_lost(int row) {
  return placed_framed.lost[row];
}

/* Sent row that the model stores at a row, before any pass */
int tb_place_stored_source(int id, int row) {
  return sent_source(id, placed_framed.stored.byte[row], geometry->cols, row);
}

/* Sent row that the model delivers at a data row */
int tb_place_model_source(int id, int row) {
  const int cols = placed_raw ? geometry->cols : dnd_data_cols(geometry);
  return sent_source(id, &placed_data[(size_t)row * (size_t)cols], cols, row);
}

/* Sent row that the design delivered at a data row of the slot */
int tb_place_delivered_source(int id, long long slot_address, int row) {
  uint8_t bytes[DND_MAX_DIM];
  const int cols = placed_raw ? geometry->cols : dnd_data_cols(geometry);
  for (int col = 0; col < cols; col++) {
    bytes[col] = memory_read((uint64_t)slot_address + (uint64_t)row * (uint64_t)cols + (uint64_t)col);
  }
  return sent_source(id, bytes, cols, row);
}

/* Failed rows and columns after the last pass (0), and at the hand-off (1) */
int tb_place_row_failed(int handoff_state, int row) {
  return handoff_state ? placed_handoff.row_failed[row] : placed_decoded.row_failed[row];
}

int tb_place_col_failed(int handoff_state, int col) {
  return handoff_state ? placed_handoff.col_failed[col] : placed_decoded.col_failed[col];
}

/* Configuration, mirrored in the model when the commit takes effect */

void tb_cfg_enable(int on) {
  config.enable = on;
}

void tb_cfg_raw(int on) {
  config.raw_mode = on;
}

void tb_cfg_passes(int passes) {
  config.passes = passes;
}

void tb_cfg_policy(int pass, int policy) {
  config.policy[pass - 1] = policy;
}

void tb_cfg_ring(int stream, long long base, int slots, int stride) {
  config.ring[stream].base = (uint64_t)base;
  config.ring[stream].slots = (uint32_t)slots;
  config.ring[stream].stride = (uint32_t)stride;
}

/* Cutoff and limits of the shadow copy, a limit below zero standing for the build's parity count.
   CONFIDENCE joins the shadow writes from its first use on, as INJECT does. */
void tb_cfg_confidence(int cutoff, int row_limit, int col_limit) {
  config.confidence.cutoff = cutoff;
  config.confidence.row_limit = row_limit < 0 ? DND_LIMIT_BUILD : row_limit;
  config.confidence.col_limit = col_limit < 0 ? DND_LIMIT_BUILD : col_limit;
  confidence_written = 1;
}

int tb_cfg_confidence_value(void) {
  return (int)dnd_confidence_word(geometry, &config.confidence);
}

void tb_cfg_threshold(int count, int value) {
  config.threshold[count] = (uint32_t)value;
}

int tb_cfg_passes_active(void) {
  return system_model.active.passes;
}

static uint32_t ctrl_value(const dnd_config_t *value) {
  return (uint32_t)(value->enable << DND_CTRL_ENABLE_SHIFT) |
         (uint32_t)(value->raw_mode << DND_CTRL_RAW_MODE_SHIFT) |
         (uint32_t)(value->passes << DND_CTRL_PASSES_SHIFT);
}

static uint32_t policy_value(const dnd_config_t *value) {
  return dnd_policy_word(value);
}

/* Register writes that program the shadow copy */
int tb_cfg_write_count(void) {
  return 2 + DND_MODEL_STAT_COUNT + 4 * geometry->streams + (inject_written ? 1 : 0) + (confidence_written ? 1 : 0);
}

static uint32_t inject_value(const dnd_config_t *value) {
  return (uint32_t)(value->inject.enable ? DND_INJECT_ENABLE_MASK : 0) |
         ((uint32_t)value->inject.word << DND_INJECT_WORD_SHIFT & DND_INJECT_WORD_MASK) |
         ((uint32_t)value->inject.bit_a << DND_INJECT_BIT_A_SHIFT & DND_INJECT_BIT_A_MASK) |
         ((uint32_t)value->inject.bit_b << DND_INJECT_BIT_B_SHIFT & DND_INJECT_BIT_B_MASK);
}

/* Test flip of the shadow copy. INJECT joins the shadow writes from its first use on, so that the
   tests without it keep their bus timing. */
void tb_cfg_inject(int enable, int word, int bit_a, int bit_b) {
  config.inject.enable = enable;
  config.inject.word = word;
  config.inject.bit_a = bit_a;
  config.inject.bit_b = bit_b;
  inject_written = 1;
}

int tb_cfg_inject_value(void) {
  return (int)inject_value(&config);
}

void tb_cfg_write(int index, int *address, int *data) {
  if (index == 0) {
    *address = DND_CTRL_OFFSET;
    *data = (int)ctrl_value(&config);
    return;
  }
  if (index == 1) {
    *address = DND_POLICY_OFFSET;
    *data = (int)policy_value(&config);
    return;
  }
  index -= 2;
  if (index < DND_MODEL_STAT_COUNT) {
    *address = (int)DND_THRESHOLD_OFFSET(index);
    *data = (int)config.threshold[index];
    return;
  }
  index -= DND_MODEL_STAT_COUNT;
  if (index == 4 * geometry->streams && inject_written) {
    *address = DND_INJECT_OFFSET;
    *data = (int)inject_value(&config);
    return;
  }
  if (index >= 4 * geometry->streams) {
    *address = DND_CONFIDENCE_OFFSET;
    *data = tb_cfg_confidence_value();
    return;
  }
  int stream = index / 4;
  const dnd_ring_t *ring = &config.ring[stream];
  switch (index % 4) {
    case 0:
      *address = (int)DND_RING_BASE_LO_OFFSET(stream);
      *data = (int)(uint32_t)ring->base;
      break;
    case 1:
      *address = (int)DND_RING_BASE_HI_OFFSET(stream);
      *data = (int)(uint32_t)(ring->base >> 32);
      break;
    case 2:
      *address = (int)DND_RING_SLOTS_OFFSET(stream);
      *data = (int)ring->slots;
      break;
    default:
      *address = (int)DND_RING_STRIDE_OFFSET(stream);
      *data = (int)ring->stride;
      break;
  }
}

int tb_cfg_ctrl_value(void) {
  return (int)ctrl_value(&config);
}

/* COMMIT_STATUS the model expects from a commit of the shadow copy */
int tb_commit_expected(void) {
  return (int)dnd_commit_check(&system_model, &config);
}

static void remember_rings(const dnd_config_t *value) {
  for (int stream = 0; stream < geometry->streams; stream++) {
    const dnd_ring_t *ring = &value->ring[stream];
    int known = 0;
    if (ring->slots == 0) continue;
    for (int index = 0; index < rings_seen_count[stream]; index++) {
      const dnd_ring_t *seen = &rings_seen[stream][index];
      known |= seen->base == ring->base && seen->slots == ring->slots && seen->stride == ring->stride;
    }
    if (!known && rings_seen_count[stream] < MAX_RINGS_SEEN) rings_seen[stream][rings_seen_count[stream]++] = *ring;
  }
}

/* Make the committed copy active in the model */
void tb_cfg_committed(void) {
  dnd_system_config(&system_model, &config);
  remember_rings(&config);
}

/* Commit whose cycle the testbench has worked out: the shadow copy is taken there and applied to the model
   before any event of a later cycle */

void tb_cfg_commit_at(long long cycle) {
  timed_config = config;
  timed_cycle = cycle;
  timed_due = 1;
}

static void timed_commit_apply(long long cycle) {
  if (!timed_due || cycle <= timed_cycle) return;
  timed_due = 0;
  timed_status = (int)dnd_system_commit(&system_model, &timed_config);
  if (timed_status == 0) remember_rings(&timed_config);
  if (verbose) {
    printf("[model] commit at the end of cycle %lld: %s, passes %d\n", timed_cycle,
           timed_status ? "refused" : "active", system_model.active.passes);
  }
}

void tb_cfg_due(long long cycle) {
  timed_commit_apply(cycle);
}

/* COMMIT_STATUS of the last timed commit */
int tb_commit_timed_status(void) {
  return timed_status;
}

/* Register offsets from the software header */
enum {
  REG_COMMIT,
  REG_COMMIT_STATUS,
  REG_ACTIVE_CTRL,
  REG_LATENCY,
  REG_INT_STATUS,
  REG_CONSUMER,
  REG_PRODUCER,
  REG_OLD_PRODUCER,
  REG_RING_STATUS,
  REG_COUNT_DISABLED,
  REG_COUNT_NO_HEADER,
  REG_COUNT_BAD_STREAM,
  REG_COUNT_NO_BUFFER,
  REG_COUNT_NO_BANK,
  REG_COUNT_ENGINE_BUSY,
  REG_COUNT_STALE_HEADER,
  REG_COUNT_OVER_LENGTH,
  REG_COUNT_RING_FULL,
  REG_STAT_TOTAL,
  REG_STAT_WINDOW,
  REG_STAT_FILL,
  REG_RECORD_OFFSET,
  REG_MIN_SLOT_STRIDE,
  REG_TIME_LO,
  REG_TIME_HI,
  REG_STAT_CROSSED,
  REG_COUNT_WRITE_ERROR,
  REG_TIME_LOAD_LO,
  REG_TIME_LOAD_HI,
  REG_INT_ENABLE,
  REG_COUNT_QUEUE_FULL,
  REG_CTRL,
  REG_ACTIVE_POLICY,
  REG_INJECT,
  REG_COUNT_MEMORY_CORRECTED,
  REG_COUNT_MEMORY_UNCORRECTABLE,
  REG_CONFIDENCE,
  REG_ACTIVE_CONFIDENCE
};

int tb_reg(int which, int stream, int count) {
  switch (which) {
    case REG_COMMIT: return DND_COMMIT_OFFSET;
    case REG_COMMIT_STATUS: return DND_COMMIT_STATUS_OFFSET;
    case REG_ACTIVE_CTRL: return DND_ACTIVE_CTRL_OFFSET;
    case REG_LATENCY: return DND_LATENCY_OFFSET;
    case REG_INT_STATUS: return DND_INT_STATUS_OFFSET;
    case REG_CONSUMER: return (int)DND_CONSUMER_OFFSET(stream);
    case REG_PRODUCER: return (int)DND_PRODUCER_OFFSET(stream);
    case REG_OLD_PRODUCER: return (int)DND_OLD_PRODUCER_OFFSET(stream);
    case REG_RING_STATUS: return (int)DND_RING_STATUS_OFFSET(stream);
    case REG_COUNT_DISABLED: return DND_COUNT_DISCARDED_DISABLED_OFFSET;
    case REG_COUNT_NO_HEADER: return DND_COUNT_DROPPED_NO_HEADER_OFFSET;
    case REG_COUNT_BAD_STREAM: return DND_COUNT_DROPPED_BAD_STREAM_OFFSET;
    case REG_COUNT_NO_BUFFER: return DND_COUNT_DROPPED_NO_BUFFER_OFFSET;
    case REG_COUNT_NO_BANK: return DND_COUNT_DROPPED_NO_BANK_OFFSET;
    case REG_COUNT_ENGINE_BUSY: return DND_COUNT_DROPPED_ENGINE_BUSY_OFFSET;
    case REG_COUNT_STALE_HEADER: return DND_COUNT_STALE_HEADER_OFFSET;
    case REG_COUNT_OVER_LENGTH: return DND_COUNT_OVER_LENGTH_OFFSET;
    case REG_COUNT_RING_FULL: return DND_COUNT_DISCARDED_RING_FULL_OFFSET;
    case REG_STAT_TOTAL: return (int)DND_STAT_TOTAL_OFFSET(stream, count);
    case REG_STAT_WINDOW: return (int)DND_STAT_WINDOW_OFFSET(stream, count);
    case REG_STAT_FILL: return (int)DND_STAT_FILL_OFFSET(stream);
    case REG_RECORD_OFFSET: return DND_RECORD_OFFSET_OFFSET;
    case REG_MIN_SLOT_STRIDE: return DND_MIN_SLOT_STRIDE_OFFSET;
    case REG_TIME_LO: return DND_TIME_LO_OFFSET;
    case REG_TIME_HI: return DND_TIME_HI_OFFSET;
    case REG_STAT_CROSSED: return (int)DND_STAT_CROSSED_OFFSET(stream);
    case REG_COUNT_WRITE_ERROR: return DND_COUNT_WRITE_ERROR_OFFSET;
    case REG_TIME_LOAD_LO: return DND_TIME_LOAD_LO_OFFSET;
    case REG_TIME_LOAD_HI: return DND_TIME_LOAD_HI_OFFSET;
    case REG_INT_ENABLE: return DND_INT_ENABLE_OFFSET;
    case REG_COUNT_QUEUE_FULL: return DND_COUNT_DROPPED_QUEUE_FULL_OFFSET;
    case REG_CTRL: return DND_CTRL_OFFSET;
    case REG_ACTIVE_POLICY: return DND_ACTIVE_POLICY_OFFSET;
    case REG_INJECT: return DND_INJECT_OFFSET;
    case REG_COUNT_MEMORY_CORRECTED: return DND_COUNT_MEMORY_CORRECTED_OFFSET;
    case REG_COUNT_MEMORY_UNCORRECTABLE: return DND_COUNT_MEMORY_UNCORRECTABLE_OFFSET;
    case REG_CONFIDENCE: return DND_CONFIDENCE_OFFSET;
    case REG_ACTIVE_CONFIDENCE: return DND_ACTIVE_CONFIDENCE_OFFSET;
    default: return -1;
  }
}

/* Field of RING_STATUS that shows a pending ring change, zero while the register map has none */
int tb_ring_pending_mask(void) {
#ifdef DND_RING_STATUS_PENDING_MASK
  return (int)DND_RING_STATUS_PENDING_MASK;
#else
  return 0;
#endif
}

/* Base of the ring the output uses for a stream */
long long tb_ring_base(int stream) {
  return system_model.ring[stream].ring_valid ? (long long)system_model.ring[stream].ring.base : -1;
}

/* Switches of a stream the output has made visible so far */
int tb_switch_rises(int stream) {
  return system_model.ring[stream].switch_rises;
}

/* Hold every buffer of the model until the given cycle, as the clear after reset does */
void tb_buffers_free_at(long long cycle) {
  for (int buffer = 0; buffer < DND_BUFFERS; buffer++) dnd_system_buffer_free(&system_model, buffer, (uint64_t)cycle);
}

/* Threshold crossings of one count of a stream in the model since reset */
int tb_stat_crossings(int stream, int count) {
  return system_model.stats[stream].crossings[count];
}

/* What the model expects a register to read, or -1 where it has no opinion */
long long tb_reg_expected(int which, int stream, int count) {
  const dnd_system_t *model = &system_model;
  switch (which) {
    case REG_ACTIVE_CTRL: return ctrl_value(&model->active);
    case REG_ACTIVE_POLICY: return policy_value(&model->active);
    case REG_ACTIVE_CONFIDENCE: return dnd_confidence_word(geometry, &model->active.confidence);
    case REG_PRODUCER: return model->ring[stream].producer;
    case REG_OLD_PRODUCER: return model->ring[stream].ring_switch ? (long long)model->ring[stream].old_producer : -1;
    case REG_RING_STATUS:
      return (model->ring[stream].switch_status ? 1 : 0) |
             (model->ring[stream].change_pending ? tb_ring_pending_mask() : 0);
    case REG_COUNT_DISABLED: return model->count_disabled;
    case REG_COUNT_NO_HEADER: return model->count_no_header;
    case REG_COUNT_BAD_STREAM: return model->count_bad_stream;
    case REG_COUNT_NO_BUFFER: return model->count_no_buffer;
    case REG_COUNT_NO_BANK: return model->count_no_bank;
    case REG_COUNT_ENGINE_BUSY: return model->count_engine_busy;
    case REG_COUNT_STALE_HEADER: return model->count_stale_header;
    case REG_COUNT_OVER_LENGTH: return model->count_over_length;
    case REG_COUNT_RING_FULL: return model->count_ring_full;
    case REG_COUNT_QUEUE_FULL: return model->count_queue_full;
    case REG_STAT_TOTAL: return (long long)(uint32_t)model->stats[stream].total[count];
    case REG_STAT_WINDOW: return model->stats[stream].window[count] & 0xfffffu;
    case REG_STAT_FILL: return model->stats[stream].fill;
    case REG_STAT_CROSSED: {
      long long bits = 0;
      for (int index = 0; index < DND_MODEL_STAT_COUNT; index++) {
        if (model->stats[stream].crossings[index]) bits |= 1ll << index;
      }
      return bits;
    }
    case REG_COUNT_WRITE_ERROR: return write_errors_seen;
    case REG_RECORD_OFFSET: return (long long)dnd_record_offset(geometry);
    case REG_MIN_SLOT_STRIDE: return (long long)dnd_min_slot_stride(geometry);
    case REG_COUNT_MEMORY_CORRECTED: return model->count_memory_corrected;
    case REG_COUNT_MEMORY_UNCORRECTABLE: return model->count_memory_uncorrectable;
    default: return -1;
  }
}

/* Traffic seen at the ports */

void tb_header(long long cycle, long long value) {
  timed_commit_apply(cycle);
  dnd_system_header(&system_model, (uint64_t)cycle, (uint64_t)value);
}

static const char *outcome_name(int outcome) {
  switch (outcome) {
    case DND_OUTCOME_DECODED: return "decoded";
    case DND_OUTCOME_DROP_RECORD: return "drop record";
    case DND_OUTCOME_DISCARDED_DISABLED: return "discarded, disabled";
    case DND_OUTCOME_DROPPED_NO_HEADER: return "dropped, no header";
    case DND_OUTCOME_DROPPED_BAD_STREAM: return "dropped, bad stream";
    case DND_OUTCOME_DROPPED_QUEUE_FULL: return "dropped, drop queue full";
    default: return "discarded, ring full";
  }
}

static void report(const dnd_expected_t *item, const char *when, long long cycle) {
  if (!verbose) return;
  printf("[model] block %d %s %lld stream %d: %s", item->id, when, cycle, item->stream, outcome_name(item->outcome));
  if (item->ring_full) printf(", ring full");
  if (item->outcome == DND_OUTCOME_DECODED && !item->open && !item->ring_full) {
    printf(", rows failed %d, columns failed %d, corrected %d, erasures %d",
           item->record.stats.rows_uncorrectable, item->record.stats.cols_uncorrectable,
           item->record.stats.symbols_corrected, item->record.stats.erasures_used);
    if (item->record.memory_corrected || item->record.memory_uncorrectable) {
      printf(", memory reads corrected %d, uncorrectable %d", item->record.memory_corrected,
             item->record.memory_uncorrectable);
    }
  }
  printf("\n");
}

/* Note what the model made of a block at its first beat and at its tlast */
static block_view_t *view_of(int id) {
  return id >= 0 && id < MAX_BLOCKS ? &block_view[id] : NULL;
}

static int drop_reason(const dnd_expected_t *item) {
  if (!(item->record.flags & DND_FLAG_DROPPED)) return DND_DROP_NONE;
  return (item->record.flags >> DND_FLAG_DROP_REASON_SHIFT) & 7;
}

static void view_start(int id, const dnd_expected_t *item, long long arrival) {
  block_view_t *view = view_of(id);
  if (!view) return;
  memset(view, 0, sizeof(*view));
  view->known = 1;
  view->outcome = item->outcome;
  view->bank = item->bank;
  view->engine = -1;
  view->busy = DND_BUSY_NONE;
  view->drop_reason = queued(item) ? drop_reason(item) : -1;
  view->arrival = arrival;
  view->tlast = -1;
  view->ready = -1;
  view->record_order = -1;
  view->bytes_not_as_sent = -1;
}

static void view_end(int id, const dnd_expected_t *item, long long tlast) {
  block_view_t *view = view_of(id);
  if (!view || !view->known) return;
  view->tlast = tlast;
  if (!item) return;
  view->outcome = item->outcome;
  view->engine = item->engine;
  view->busy = item->busy;
  view->drop_reason = drop_reason(item);
  view->ready = (long long)item->ready;
}

/* Take in the first beat of a block */
int tb_block_start(int id, long long arrival) {
  dnd_expected_t *item = (dnd_expected_t *)calloc(1, sizeof(*item));
  timed_commit_apply(arrival);
  blocks_in++;
  if (id >= 0 && id < MAX_BLOCKS) block_check_cycle[id] = -1;
  if (block_open) fail("block started while the previous one is still open");
  dnd_system_start(&system_model, (uint64_t)arrival, item);
  item->id = id;
  report(item, "arrival", arrival);
  view_start(id, item, arrival);

  // Queue every block that gets a record for the output
  if (queued(item)) {
    if (output_count == OUTPUT_QUEUE) {
      fail("output queue of the model overflows");
    } else {
      output_queue[(output_head + output_count) % OUTPUT_QUEUE] = item;
      output_count++;
    }
  }

  // Only a block still to be decoded is completed at its last beat
  block_open = 1;
  open_block = item->open ? item : NULL;
  if (!queued(item)) free(item);
  return open_block ? DND_OUTCOME_DECODED : -1;
}

/* Memory protection */

/* Hand the block's planned upsets to the model before it predicts the block */
static void model_upsets(dnd_expected_t *item, int id) {
  const upset_list_t *list = &upsets[id];
  item->upset_count = 0;
  for (int index = 0; index < list->count && index < DND_MAX_UPSETS; index++) {
    item->upset[index].word = list->word[index];
    item->upset[index].bit = list->bit[index];
    item->upset_count++;
  }
}

/* Plan a flip of one stored bit of a word of the block, made at its hand-off */
void tb_block_upset(int id, int word, int bit) {
  upset_list_t *list = &upsets[id];
  block_at(id);
  if (list->count == MAX_UPSETS) {
    fprintf(stderr, "top_dpi: too many upsets in block %d\n", id);
    exit(2);
  }
  list->word[list->count] = word;
  list->bit[list->count] = bit;
  list->count++;
  upsets_planned++;
}

/* Decoded block that holds a buffer, or NULL */
static const dnd_expected_t *block_in_buffer(int buffer) {
  for (int index = 0; index < output_count; index++) {
    const dnd_expected_t *item = output_queue[(output_head + index) % OUTPUT_QUEUE];
    if (item->buffer == buffer && item->outcome == DND_OUTCOME_DECODED) return item;
  }
  for (int stream = 0; stream < DND_MODEL_STREAMS; stream++) {
    for (int index = 0; index < expected[stream].count; index++) {
      const dnd_expected_t *item = expected[stream].item[(expected[stream].head + index) % DND_MAX_EXPECTED];
      if (item->buffer == buffer && item->outcome == DND_OUTCOME_DECODED) return item;
    }
  }
  return NULL;
}

static int buffer_block_id(int buffer) {
  const dnd_expected_t *item = block_in_buffer(buffer);
  return item && item->id >= 0 && item->id < MAX_BLOCKS ? item->id : -1;
}

int tb_upset_count(int buffer) {
  const int id = buffer_block_id(buffer);
  return id < 0 ? 0 : upsets[id].count;
}

/* Word times 256 plus the stored bit of one planned upset */
int tb_upset(int buffer, int index) {
  const int id = buffer_block_id(buffer);
  if (id < 0 || index >= upsets[id].count) return -1;
  return upsets[id].word[index] * 256 + upsets[id].bit[index];
}

void tb_upset_applied(void) {
  upsets_applied++;
}

/* Planned upsets (0) and those made (1) over the run */
int tb_upsets(int which) {
  return (int)(which ? upsets_applied : upsets_planned);
}

/* Whether the test flipped a bit of a word of the block in a buffer, by INJECT or by an upset */
int tb_buffer_word_flipped(int buffer, int word) {
  const dnd_expected_t *item = block_in_buffer(buffer);
  if (!item) return 0;
  if (item->config.inject.enable && (int)item->config.inject.word == word) return 1;
  if (item->id >= 0 && item->id < MAX_BLOCKS) {
    for (int index = 0; index < upsets[item->id].count; index++) {
      if (upsets[item->id].word[index] == word) return 1;
    }
  }
  return 0;
}

/* Whether the model reads a word of the block with an uncorrectable flip of a data bit */
int tb_buffer_invariants_off(int buffer) {
  const dnd_expected_t *item = block_in_buffer(buffer);
  return item ? item->memory.invariants_off : 0;
}

/* The model's memory counts of a block (0 corrected, 1 uncorrectable, 2 invariants off), known from its T */
int tb_block_memory(int id, int which) {
  block_at(id);
  return which < 2 ? memory_counts[id][which] : memory_marked[id];
}

/* Engines and banks */

int tb_model_engines(void) {
  return system_model.engines;
}

int tb_engine_preferred(void) {
  return dnd_system_preferred_engine(&system_model);
}

/* Engine that a block ending in this cycle would take, or -1 with the ENGINE_BUSY rule in busy */
int tb_engine_choice(long long tlast, int *busy) {
  return dnd_system_engine_choice(&system_model, (uint64_t)tlast, busy);
}

/* Decode-complete of the engine's last block, 0 if it has none */
long long tb_engine_complete(int engine) {
  return (long long)dnd_system_engine_complete(&system_model, engine);
}

int tb_bank_choice(long long arrival) {
  return dnd_system_bank_choice(&system_model, (uint64_t)arrival);
}

/* First free cycle of a bank */
long long tb_bank_free_at(int bank) {
  if (bank < 0 || bank >= system_model.banks) return -1;
  return system_model.bank_free_at[bank] == UINT64_MAX ? -1 : (long long)system_model.bank_free_at[bank];
}

/* What the model made of a block: 0 the engine it took or -1, 1 the ENGINE_BUSY rule, 2 its bank or -1,
   3 its drop reason or -1 without a record, 4 its outcome. A block the model has not seen gives -2. */
int tb_block_model(int id, int which) {
  const block_view_t *view = view_of(id);
  if (!view || !view->known) return -2;
  switch (which) {
    case 0: return view->engine;
    case 1: return view->busy;
    case 2: return view->bank;
    case 3: return view->drop_reason;
    default: return view->outcome;
  }
}

/* Cycles of a block: 0 its first beat, 1 its tlast, 2 its ready cycle in the model, -1 where unknown */
long long tb_block_cycle(int id, int which) {
  const block_view_t *view = view_of(id);
  if (!view || !view->known) return -1;
  switch (which) {
    case 0: return view->arrival;
    case 1: return view->tlast;
    default: return view->ready;
  }
}

static int bitmap_population(const uint8_t *bitmap) {
  int count = 0;
  for (int index = 0; index < DND_MAX_DIM; index++) count += (bitmap[index / 8] >> (index % 8)) & 1;
  return count;
}

/* The design's record of a block as it landed: 0 its place among the records checked, from 1, 1 flags,
   2 decode time, 3 drain time, 4 pass count, 5 arrival time, 6 and 7 its corrected and uncorrectable
   memory reads, 8 and 9 its policy word and CONFIDENCE value, 10 to 14 its counts in record order, 15 and
   16 the rows and columns its bitmaps mark failed, 17 whether the record and data area matched the model,
   18 the data bytes that differ from the block as sent, or -1 where the block was not kept exact. Gives -1
   before the record has landed. */
long long tb_block_record(int id, int which) {
  const block_view_t *view = view_of(id);
  if (!view || !view->known || view->record_order < 0) return -1;
  switch (which) {
    case 0: return view->record_order;
    case 1: return view->record.flags;
    case 2: return (long long)view->record.decode_time;
    case 3: return (long long)view->record.drain_time;
    case 4: return view->record.passes;
    case 5: return (long long)view->record.arrival_time;
    case 6: return view->record.memory_corrected;
    case 7: return view->record.memory_uncorrectable;
    case 8: return view->record.policy;
    case 9: return view->record.confidence;
    case 10: return view->record.stats.rows_first_pass_errors;
    case 11: return view->record.stats.rows_uncorrectable;
    case 12: return view->record.stats.cols_uncorrectable;
    case 13: return view->record.stats.symbols_corrected;
    case 14: return view->record.stats.erasures_used;
    case 15: return bitmap_population(view->record.row_failed);
    case 16: return bitmap_population(view->record.col_failed);
    case 17: return view->record_matches;
    default: return view->bytes_not_as_sent;
  }
}

/* Complete a block at its last beat */
int tb_block_sent(int id, long long tlast) {
  dnd_expected_t *item = open_block;
  dnd_expected_t closed;
  timed_commit_apply(tlast);
  if (!block_open) {
    fail("block %d ended without a first beat", id);
    return -1;
  }
  block_open = 0;
  open_block = NULL;
  if (!item) {
    memset(&closed, 0, sizeof(closed));
    closed.id = id;
    dnd_system_end(&system_model, block_sent(id), (uint64_t)tlast, &closed);
    view_end(id, NULL, tlast);
    if (exact_data[id]) fail("block %d: the model drops a block that must come out exact", id);
    return -1;
  }
  item->id = id;
  model_upsets(item, id);
  dnd_system_end(&system_model, block_sent(id), (uint64_t)tlast, item);
  view_end(id, item, tlast);
  if (id >= 0 && id < MAX_BLOCKS) {
    memory_counts[id][0] = item->record.memory_corrected;
    memory_counts[id][1] = item->record.memory_uncorrectable;
    memory_marked[id] = (uint8_t)item->memory.invariants_off;
  }
  report(item, "T", tlast);
  if (exact_data[id]) {
    if (item->outcome != DND_OUTCOME_DECODED || item->config.raw_mode ||
        memcmp(item->data, exact_data[id], item->data_bytes) != 0) {
      fail("block %d: the model does not deliver the block exact", id);
    } else {
      checks_passed++;
      if (verbose) printf("[model] block %d delivered exact\n", id);
    }
  }
  return item->outcome;
}

/* Records still to come, counting the blocks that have not yet reached the output */
int tb_expected_pending(void) {
  int total = output_count;
  for (int stream = 0; stream < DND_MODEL_STREAMS; stream++) total += expected[stream].count;
  return total;
}

/* Output and ring-full check */

static void output_take(dnd_expected_t *item) {
  expect_queue_t *queue = &expected[item->stream];
  if (queue->count == DND_MAX_EXPECTED) {
    fail("expectation queue of stream %d overflows", item->stream);
    return;
  }
  queue->item[(queue->head + queue->count) % DND_MAX_EXPECTED] = item;
  queue->count++;
  output_item = item;
}

/* A discarded block leaves no record, and the output is finished with it in the cycle of its check */
static void output_discard(dnd_expected_t *item) {
  discards_seen++;
  if (item->id >= 0 && item->id < MAX_BLOCKS) discarded_block[item->id] = 1;
  dnd_system_output(&system_model, item);
  if (item->buffer >= 0) {
    dnd_system_buffer_free(&system_model, item->buffer, item->check_cycle + DND_CLEAR_CYCLES + 4);
  } else {
    dnd_system_drop_returned(&system_model, item->check_cycle);
  }
  dnd_expected_free(item);
  free(item);
}

static void report_reach(const dnd_expected_t *item, int result) {
  if (!verbose) return;
  printf("[model] block %d stream %d, %s ready in cycle %" PRIu64 ", ring-full check in cycle %" PRIu64 ": ",
         item->id, item->stream, item->outcome == DND_OUTCOME_DECODED ? "decoded block" : "drop record", item->ready,
         item->check_cycle);
  if (result == DND_REACH_RECORD) printf("slot %u\n", item->slot);
  else printf("discarded, ring full\n");
}

/* Make the ring-full check of every block whose check cycle is two cycles away. By then every consumer
   write that the check can see has had its access phase. */
static void output_step(uint64_t now) {
  while (!output_item && output_count && !output_queue[output_head]->open) {
    dnd_expected_t *item = output_queue[output_head];
    const uint64_t cycle = dnd_system_reach_cycle(&system_model, item);
    int result;

    if (now + 2 < cycle) break;
    if (now + 2 > cycle) {
      fail("block %d: ring-full check of cycle %" PRIu64 " made late, in cycle %" PRIu64, item->id, cycle, now);
    }
    output_head = (output_head + 1) % OUTPUT_QUEUE;
    output_count--;
    result = dnd_system_reach(&system_model, item, cycle);
    report_reach(item, result);

    // Note the check for the count of the writes around it
    checks_made++;
    writes_before_check += item->writes_last_seen;
    stream_checked[item->stream] = 1;
    stream_check_cycle[item->stream] = cycle;
    if (item->id >= 0 && item->id < MAX_BLOCKS) block_check_cycle[item->id] = (long long)cycle;

    if (result == DND_REACH_DISCARD) {
      output_discard(item);
    } else {
      output_take(item);
    }
  }

  // Every check still to come lies three cycles ahead or more, so it sees the writes up to this cycle
  dnd_system_consumer_before(&system_model, now + 1);
}

static void consumer_claim_check(uint64_t now);

/* Called in every cycle out of reset */
void tb_output_due(long long now) {
  if (now < 0) return;
  current_cycle = (uint64_t)now;
  consumer_claim_check(current_cycle);
  output_step(current_cycle);
}

/* Consumer write seen on the bus in its access phase */
void tb_consumer_access(int stream, int value, long long access_cycle) {
  if (!dnd_system_consumer_at(&system_model, stream, (uint32_t)value, (uint64_t)access_cycle)) {
    fail("too many consumer writes waiting for the output");
  }
  if (verbose) printf("[model] consumer index %d written to stream %d, taken in cycle %lld\n", value, stream, access_cycle + 1);
  consumer_seen[consumer_seen_count % CONSUMER_SEEN].stream = stream;
  consumer_seen[consumer_seen_count % CONSUMER_SEEN].value = (uint32_t)value;
  consumer_seen_count++;

  // Count a write that reaches the output in the cycle of the stream's last check or the one after
  if (stream >= 0 && stream < DND_MODEL_STREAMS && stream_checked[stream]) {
    if ((uint64_t)access_cycle + 1 == stream_check_cycle[stream]) writes_in_check++;
    if ((uint64_t)access_cycle == stream_check_cycle[stream]) writes_after_check++;
  }
}

/* A test wrote the consumer index, which the bus watch must have seen by the next cycle */
void tb_consumer_written(int stream, int value) {
  consumer_claimed = stream;
  consumer_claimed_value = (uint32_t)value;
  consumer_claimed_cycle = current_cycle;
}

static void consumer_claim_check(uint64_t now) {
  int seen = 0;
  if (consumer_claimed < 0 || now <= consumer_claimed_cycle + 1) return;
  for (int index = 0; index < CONSUMER_SEEN && index < consumer_seen_count; index++) {
    seen |= consumer_seen[index].stream == consumer_claimed && consumer_seen[index].value == consumer_claimed_value;
  }
  if (!seen) fail("consumer write of %u to stream %d not seen on the bus", consumer_claimed_value, consumer_claimed);
  consumer_claimed = -1;
}

/* Whether the block was discarded for a full ring */
int tb_block_discarded(int id) {
  return id >= 0 && id < MAX_BLOCKS ? discarded_block[id] : 0;
}

int tb_discards(void) {
  return discards_seen;
}

/* Cycle of the block's ring-full check, or -1 before it is made */
long long tb_block_check_cycle(int id) {
  return id >= 0 && id < MAX_BLOCKS ? block_check_cycle[id] : -1;
}

/* Ring-full checks made, then the consumer writes of the block's stream that reach the output one cycle
   before the check, in the check cycle and one cycle after it */
int tb_ring_checks(int which) {
  switch (which) {
    case 0: return checks_made;
    case 1: return writes_before_check;
    case 2: return writes_in_check;
    default: return writes_after_check;
  }
}

/* Slots of the ring the output uses for a stream, zero before its first block */
int tb_ring_slots(int stream) {
  return system_model.ring[stream].ring_valid ? (int)system_model.ring[stream].ring.slots : 0;
}

void tb_switch_cleared(int stream) {
  dnd_system_switch_clear(&system_model, stream);
}

/* Hand out a due consumer write */
int tb_consumer_due(int *stream, int *value) {
  if (pending_consumer_stream < 0) return 0;
  *stream = pending_consumer_stream;
  *value = (int)pending_consumer_value;
  pending_consumer_stream = -1;
  return 1;
}

/* Memory writes and responses */

void tb_mem_write(long long address, const svBitVecVal *data, const svBitVecVal *strobe, int bytes) {
  for (int lane = 0; lane < bytes; lane++) {
    if (!((strobe[lane / 32] >> (lane % 32)) & 1)) continue;
    uint64_t target = (uint64_t)address + (uint64_t)lane;
    uint8_t *page = page_of(target, 1);
    page[target & (PAGE_BYTES - 1)] = (uint8_t)(data[lane / 4] >> (8 * (lane % 4)));
  }
}

/* One byte of the memory model, for checks that the testbench makes without the model */
int tb_mem_read(long long address) {
  return memory_read((uint64_t)address);
}

static slot_track_t *track_of(uint64_t slot_address) {
  for (int index = 0; index < TRACK_SLOTS; index++) {
    if (track[index].address == slot_address && (track[index].data_responses || track[index].record_bytes)) {
      return &track[index];
    }
  }
  for (int index = 0; index < TRACK_SLOTS; index++) {
    if (!track[index].data_responses && !track[index].record_bytes) {
      track[index].address = slot_address;
      return &track[index];
    }
  }
  fprintf(stderr, "top_dpi: too many slots in flight\n");
  exit(2);
}

static void check_record(int stream, uint64_t slot_address, slot_track_t *slot, uint64_t time);

/* One burst's write response, at the testbench time of the handshake */
void tb_mem_response(long long address, int bytes, long long time, int response) {
  uint64_t first = (uint64_t)address;
  uint64_t last = first + (uint64_t)bytes - 1;
  const uint64_t record_offset = dnd_record_offset(geometry);

  timed_commit_apply(time);
  if (response != 0) write_errors_seen++;
  for (int stream = 0; stream < geometry->streams; stream++) {
    for (int index = 0; index < rings_seen_count[stream]; index++) {
      const dnd_ring_t *ring = &rings_seen[stream][index];
      uint64_t end = ring->base + (uint64_t)ring->slots * ring->stride;
      if (first < ring->base || first >= end) continue;

      uint64_t slot_index = (first - ring->base) / ring->stride;
      uint64_t slot_address = ring->base + slot_index * ring->stride;
      uint64_t offset = first - slot_address;
      slot_track_t *slot = track_of(slot_address);

      // Data area, then the record
      if (last < slot_address + record_offset) {
        size_t area = dnd_delivered_bytes(geometry, 1);
        if (last >= slot_address + area) fail("burst at 0x%" PRIx64 " runs past the data area", first);
        slot->data_responses++;
        slot->data_bytes += (uint64_t)bytes;
        slot->last_data_response = (uint64_t)time;
        if (response != 0) slot->data_errors++;
        return;
      }
      if (offset < record_offset || last >= slot_address + record_offset + DND_RECORD_BYTES) {
        fail("burst at 0x%" PRIx64 " of %d bytes straddles the record of slot 0x%" PRIx64, first, bytes,
             slot_address);
        return;
      }
      slot->record_bytes += bytes;
      if (slot->record_bytes >= DND_RECORD_BYTES) {
        check_record(stream, slot_address, slot, (uint64_t)time);
        memset(slot, 0, sizeof(*slot));
      }
      return;
    }
  }
  fail("write at 0x%" PRIx64 " of %d bytes lies outside every ring", first, bytes);
}

static int bitmap_equal(const uint8_t *a, const uint8_t *b) {
  return memcmp(a, b, DND_MAX_DIM / 8) == 0;
}

/* Delivered bytes against the block as sent, with the record as read back */

static uint8_t delivered_data[DND_MAX_DIM * DND_MAX_DIM];
static const dnd_expected_t *delivered_item;

static void bitmap_unpack(const uint8_t *bitmap, uint8_t *flags) {
  for (int index = 0; index < DND_MAX_DIM; index++) flags[index] = (uint8_t)((bitmap[index / 8] >> (index % 8)) & 1);
}

/* Faults of a block as the testbench made them, found from the positions that its beats carry */
static void describe_sent(int id) {
  const dnd_stream_t *stream = block_at(id);
  const int cols = geometry->cols;
  const int positions = geometry->rows * cols;
  static uint8_t arrived[DND_MAX_DIM * DND_MAX_DIM];
  int shown = 0;
  int last = -1;
  int inserted = 0;
  int inserted_marks = 0;
  char marks[32];

  printf("[delivered] block %d sent %d beats:", id, stream->count);
  memset(arrived, 0, (size_t)positions);
  for (int index = 0; index <= stream->count; index++) {
    const dnd_beat_t *beat = index < stream->count ? &stream->beat[index] : NULL;
    const int marked = beat && (beat->user & DND_TUSER_ROW_START) != 0;

    // Name a run of inserted bytes by the position before it
    if (beat && beat->position < 0) {
      inserted++;
      inserted_marks += marked;
      continue;
    }
    if (inserted && shown < 12) {
      marks[0] = 0;
      if (inserted_marks) snprintf(marks, sizeof(marks), " (%d marked)", inserted_marks);
      if (last < 0) {
        printf(" %d %s%s inserted ahead of the block,", inserted, inserted == 1 ? "byte" : "bytes", marks);
      } else {
        printf(" %d %s%s inserted after row %d column %d,", inserted, inserted == 1 ? "byte" : "bytes", marks,
               last / cols, last % cols);
      }
      shown++;
    }
    inserted = 0;
    inserted_marks = 0;
    if (!beat) break;

    // Name marks that sit off a row start and row starts without a mark
    arrived[beat->position] = 1;
    last = beat->position;
    if (marked != (beat->position % cols == 0) && shown < 12) {
      printf(" %s row %d column %d,", marked ? "mark at" : "no mark at", beat->position / cols, beat->position % cols);
      shown++;
    }
  }

  // Name the positions whose bytes were never sent, row by row
  for (int row = 0; row < geometry->rows && shown < 12; row++) {
    int first = -1;
    int count = 0;
    for (int col = 0; col < cols; col++) {
      if (arrived[row * cols + col]) continue;
      if (first < 0) first = col;
      count++;
    }
    if (count) {
      printf(" row %d: %d %s from column %d never sent,", row, count, count == 1 ? "byte" : "bytes", first);
      shown++;
    }
  }
  printf(" %s\n", shown ? "as listed" : "no framing fault");
}

static void check_delivered(int id, uint64_t slot_address, const dnd_record_t *got, const slot_track_t *slot) {
  uint8_t row_failed[DND_MAX_DIM];
  uint8_t col_failed[DND_MAX_DIM];
  dnd_delivered_check_t result;
  const int raw = got->mode & 1;
  char expected[48];

  delivered_blocks++;
  if (id < 0 || id >= block_count) {
    delivered_failed++;
    fail("[delivered] record at 0x%" PRIx64 " belongs to no block the testbench sent", slot_address);
    return;
  }

  // The rule is stated only for blocks without memory_error, which must match the model's prediction
  if (!(got->flags & DND_FLAG_DROPPED) && (got->flags & DND_FLAG_MEMORY_ERROR)) {
    const dnd_expected_t *item = delivered_item;
    int wrong = 0;
    memory_error_blocks++;
    if (!item || item->id != id || !item->data) {
      delivered_failed++;
      memory_error_failed++;
      fail("[delivered] block %d: memory_error set, and the model has no prediction of its bytes", id);
      return;
    }
    for (size_t index = 0; index < item->data_bytes; index++) wrong += memory_read(slot_address + index) != item->data[index];
    if (wrong) {
      delivered_failed++;
      memory_error_failed++;
      fail("[delivered] block %d: memory_error set, %d bytes differ from the model's prediction", id, wrong);
    } else {
      checks_passed++;
      if (verbose) printf("[delivered] block %d: memory_error set, every byte as the model predicts\n", id);
    }
    return;
  }

  // A dropped block writes no data
  if (got->flags & DND_FLAG_DROPPED) {
    if (slot->data_responses) {
      delivered_failed++;
      fail("[delivered] block %d: drop record after %d data bursts", id, slot->data_responses);
    } else {
      checks_passed++;
      if (verbose) printf("[delivered] block %d: drop record, no data written\n", id);
    }
    return;
  }

  for (size_t index = 0; index < dnd_delivered_bytes(geometry, raw); index++) {
    delivered_data[index] = memory_read(slot_address + index);
  }
  bitmap_unpack(got->row_failed, row_failed);
  bitmap_unpack(got->col_failed, col_failed);
  dnd_check_delivered(geometry, raw, sent_bytes[id], block_at(id), delivered_data, row_failed, col_failed, &result);
  delivered_differ += result.bytes_differ;
  delivered_unreported += result.unreported;
  if (!result.unreported) {
    checks_passed++;
    if (verbose) {
      printf("[delivered] block %d %s: %d bytes differ, all in failed rows or columns\n", id, raw ? "raw" : "corrected",
             result.bytes_differ);
    }
    return;
  }

  delivered_failed++;
  if (result.first_expected < 0) {
    snprintf(expected, sizeof(expected), "no byte received there");
  } else {
    snprintf(expected, sizeof(expected), "%s 0x%02x", raw ? "received" : "sent", result.first_expected);
  }
  fail("[delivered] block %d %s row %d column %d: wrote 0x%02x, %s, row and column not marked failed "
       "(%d such bytes, record counts failed rows %d, failed columns %d)",
       id, raw ? "raw" : "corrected", result.first_row, result.first_col, result.first_written, expected,
       result.unreported, got->stats.rows_uncorrectable, got->stats.cols_uncorrectable);
  describe_sent(id);
}

static void check_record(int stream, uint64_t slot_address, slot_track_t *slot, uint64_t time) {
  expect_queue_t *queue = &expected[stream];
  dnd_record_t got;
  uint8_t bytes[DND_RECORD_BYTES];
  const uint64_t record_address = slot_address + dnd_record_offset(geometry);
  int errors = checks_failed;

  for (int index = 0; index < DND_RECORD_BYTES; index++) bytes[index] = memory_read(record_address + index);
  dnd_record_unpack(bytes, &got);
  records_checked++;

  if (queue->count == 0) {
    if (output_item) {
      printf("[case] stream %d: record with header 0x%016" PRIx64 " while the model writes block %d of stream %d, "
             "checked in cycle %" PRIu64 "\n", stream, got.header, output_item->id, output_item->stream,
             output_item->check_cycle);
    }
    fail("stream %d: unexpected record at 0x%" PRIx64 " (header 0x%016" PRIx64 ")", stream, record_address,
         got.header);
    return;
  }
  dnd_expected_t *item = queue->item[queue->head];
  const dnd_record_t *want = &item->record;
  const int dropped = item->outcome == DND_OUTCOME_DROP_RECORD;
  block_view_t *view = view_of(item->id);

  // Keep the record as written, for tests that look at the order and times of several blocks
  if (view) {
    view->record_order = records_checked;
    view->record = got;
  }

  if (item->open) fail("block %d: record written before the block ended", item->id);

  // Compare the slot and every record field
  dnd_record_t want_now = *want;
  if (slot->data_errors) want_now.flags |= DND_FLAG_WRITE_ERROR;
  if (!dropped) want_now.drain_time = slot->data_responses ? slot->last_data_response : 0;
  if (slot_address != item->slot_address) {
    fail("block %d: record in slot 0x%" PRIx64 ", expected 0x%" PRIx64, item->id, slot_address,
         item->slot_address);
  }
  if (got.header != want_now.header) {
    printf("[case] block %d stream %d: another record in its slot, kept by the ring-full check in cycle %" PRIu64 "\n",
           item->id, stream, item->check_cycle);
    fail("block %d: header 0x%016" PRIx64 ", expected 0x%016" PRIx64, item->id, got.header, want_now.header);
  }
  if (got.arrival_time != want_now.arrival_time) {
    fail("block %d: arrival time %" PRIu64 ", expected %" PRIu64, item->id, got.arrival_time,
         want_now.arrival_time);
  }
  if (got.decode_time != want_now.decode_time) {
    fail("block %d: decode time %" PRIu64 ", expected %" PRIu64 " (off by %" PRId64 ")", item->id, got.decode_time,
         want_now.decode_time, (int64_t)(got.decode_time - want_now.decode_time));
  }
  if (got.drain_time != want_now.drain_time) {
    fail("block %d: drain time %" PRIu64 ", expected %" PRIu64, item->id, got.drain_time, want_now.drain_time);
  }
  if (got.flags != want_now.flags) fail("block %d: flags 0x%04x, expected 0x%04x", item->id, got.flags, want_now.flags);
  if (got.stream != want_now.stream) fail("block %d: stream %u, expected %u", item->id, got.stream, want_now.stream);
  if (got.passes != want_now.passes) fail("block %d: passes %u, expected %u", item->id, got.passes, want_now.passes);
  if (got.mode != want_now.mode) fail("block %d: mode %u, expected %u", item->id, got.mode, want_now.mode);
  if (got.rows_received != want_now.rows_received) {
    fail("block %d: rows received %u, expected %u", item->id, got.rows_received, want_now.rows_received);
  }
  if (!bitmap_equal(got.row_failed, want_now.row_failed)) fail("block %d: row bitmap differs", item->id);
  if (!bitmap_equal(got.col_failed, want_now.col_failed)) fail("block %d: column bitmap differs", item->id);
  if (memcmp(&got.stats, &want_now.stats, sizeof(got.stats)) != 0) {
    fail("block %d: counts %d %d %d %d %d, expected %d %d %d %d %d", item->id, got.stats.rows_first_pass_errors,
         got.stats.rows_uncorrectable, got.stats.cols_uncorrectable, got.stats.symbols_corrected,
         got.stats.erasures_used, want_now.stats.rows_first_pass_errors, want_now.stats.rows_uncorrectable,
         want_now.stats.cols_uncorrectable, want_now.stats.symbols_corrected, want_now.stats.erasures_used);
  }
  if (got.memory_corrected != want_now.memory_corrected || got.memory_uncorrectable != want_now.memory_uncorrectable) {
    fail("block %d: memory reads corrected %u, uncorrectable %u, expected %u and %u", item->id, got.memory_corrected,
         got.memory_uncorrectable, want_now.memory_corrected, want_now.memory_uncorrectable);
  }
  if (got.policy != want_now.policy || got.confidence != want_now.confidence) {
    fail("block %d: policy word %08x and confidence %08x, expected %08x and %08x", item->id, got.policy,
         got.confidence, want_now.policy, want_now.confidence);
  }
  for (int index = 124; index < DND_RECORD_BYTES; index++) {
    if (bytes[index] != 0) {
      fail("block %d: reserved record byte %d is 0x%02x", item->id, index, bytes[index]);
      break;
    }
  }

  // Delivered bytes against the block as sent, where it must come out exact
  if (!dropped && exact_data[item->id]) {
    int wrong = 0;
    for (size_t index = 0; index < item->data_bytes; index++) {
      if (memory_read(slot_address + index) != exact_data[item->id][index]) wrong++;
    }
    if (view) view->bytes_not_as_sent = wrong;
    if (wrong || got.stats.rows_uncorrectable || got.stats.cols_uncorrectable) {
      fail("block %d: delivered with %d bytes wrong, %d rows and %d columns failed", item->id, wrong,
           got.stats.rows_uncorrectable, got.stats.cols_uncorrectable);
    } else if (verbose) {
      printf("[score] block %d delivered exact\n", item->id);
    }
  }

  // Delivered bytes of a decoded block
  if (!dropped) {
    // Check that the data bursts cover the area once, so no discarded block wrote into this slot
    if (slot->data_bytes < item->data_bytes || slot->data_bytes >= item->data_bytes + 32) {
      fail("block %d: %" PRIu64 " bytes of data bursts in its slot for a data area of %zu bytes", item->id,
           slot->data_bytes, item->data_bytes);
    }

    int wrong = 0;
    size_t first_wrong = 0;
    for (size_t index = 0; index < item->data_bytes; index++) {
      if (memory_read(slot_address + index) != item->data[index]) {
        if (!wrong) first_wrong = index;
        wrong++;
      }
    }
    if (wrong) {
      fail("block %d: %d data bytes differ, first at offset %zu (got 0x%02x, expected 0x%02x)", item->id, wrong,
           first_wrong, memory_read(slot_address + first_wrong), item->data[first_wrong]);
    }
  } else {
    drops_seen++;
    if (item->buffer < 0) dnd_system_drop_returned(&system_model, time);
    if (slot->data_responses) fail("block %d: drop record with %d data bursts", item->id, slot->data_responses);
  }

  if (view) view->record_matches = checks_failed == errors;
  if (checks_failed == errors) {
    checks_passed++;
    if (verbose) {
      printf("[score] block %d stream %d slot %u: record %s\n", item->id, stream, item->slot,
             dropped ? "of a drop matches" : "and data match");
    }
  }

  // Delivered bytes, kept apart from the comparison with the model
  delivered_item = item;
  check_delivered(item->id, slot_address, &got, slot);
  delivered_item = NULL;

  // The output has passed the block and applied its ring change, and is finished with it in this cycle
  dnd_system_output(&system_model, item);
  if (item == output_item) {
    output_item = NULL;
    dnd_system_output_finished(&system_model, time);
  }

  // The buffer is cleared after the record has landed
  if (item->buffer >= 0) dnd_system_buffer_free(&system_model, item->buffer, time + DND_CLEAR_CYCLES + 4);

  // Free the slot for the producer
  if (consumer_follow) {
    const dnd_ring_t *ring = &system_model.ring[stream].ring;
    pending_consumer_stream = stream;
    pending_consumer_value = ring->slots ? (item->slot + 1) % ring->slots : 0;
  }
  dnd_expected_free(item);
  free(item);
  queue->head = (queue->head + 1) % DND_MAX_EXPECTED;
  queue->count--;
}

/* Results */

void tb_check(int condition, const char *name) {
  if (condition) {
    checks_passed++;
  } else {
    fail("%s", name);
  }
}

int tb_failed(void) {
  return checks_failed;
}

int tb_passed(void) {
  return checks_passed;
}

int tb_records(void) {
  return records_checked;
}

int tb_drops(void) {
  return drops_seen;
}

int tb_blocks_in(void) {
  return blocks_in;
}

int tb_write_errors(void) {
  return write_errors_seen;
}

/* First beats that met a buffer release too closely to predict */
int tb_near_calls(void) {
  return (int)system_model.near_calls;
}

void tb_finish(void) {
  // Check that every slot with data bursts got its record, so a discarded block wrote nothing
  for (int index = 0; index < TRACK_SLOTS; index++) {
    if (track[index].data_responses) {
      fail("slot 0x%" PRIx64 ": %d data bursts without a record", track[index].address, track[index].data_responses);
    }
  }
  for (int index = 0; index < output_count; index++) {
    fail("block %d never reached the output", output_queue[(output_head + index) % OUTPUT_QUEUE]->id);
  }
  for (int stream = 0; stream < DND_MODEL_STREAMS; stream++) {
    for (int index = 0; index < expected[stream].count; index++) {
      const dnd_expected_t *item = expected[stream].item[(expected[stream].head + index) % DND_MAX_EXPECTED];
      fail("block %d: record for stream %d never arrived", item->id, stream);
    }
  }
  dnd_delivered_summary(delivered_blocks, delivered_failed, delivered_differ, delivered_unreported);
  if (memory_error_blocks || upsets_planned) {
    printf("[delivered] %d blocks with memory_error checked against the model's prediction, %d failed\n",
           memory_error_blocks, memory_error_failed);
    printf("[memory] %ld upsets planned, %ld made at the hand-off\n", upsets_planned, upsets_applied);
  }
  for (int id = 0; id < block_count; id++) {
    dnd_stream_free(&blocks[id]);
    free(exact_data[id]);
    exact_data[id] = NULL;
    free(sent_bytes[id]);
    sent_bytes[id] = NULL;
    free(reliability_set[id]);
    reliability_set[id] = NULL;
    reliability_sets[id] = 0;
    reliability_capacity[id] = 0;
  }
  memory_clear();
}

#ifdef __cplusplus
}
#endif

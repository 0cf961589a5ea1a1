/* Dandenong-ECC block reference model */

#ifndef DND_MODEL_H
#define DND_MODEL_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define DND_MAX_DIM 256
#define DND_MAX_PARITY 16
#define DND_MAX_PASSES 12
#define DND_MAX_PASSES_ONE_ENGINE 6
#define DND_MAX_ENGINES 2
#define DND_MAX_BANKS (DND_MAX_ENGINES + 1)
#define DND_MODEL_STREAMS 8
#define DND_RECORD_BYTES 128
#define DND_RECORD_ALIGN 256
#define DND_WINDOW_BLOCKS 8
#define DND_MODEL_STAT_COUNT 5
#define DND_MAX_HEADERS 64
#define DND_MAX_EXPECTED 256
#define DND_BUFFERS 4
#define DND_CLEAR_CYCLES 256
#define DND_DROP_QUEUE 12
#define DND_MAX_CONSUMER_WRITES 1024

/* Buffer words, 128 data bits and 9 check bits each */
#define DND_WORD_BYTES 16
#define DND_MAX_WORDS (DND_MAX_DIM * DND_MAX_DIM / DND_WORD_BYTES)
#define DND_DATA_BITS 128
#define DND_CHECK_BITS 9
#define DND_CODE_BITS 137
#define DND_POISON 0x003
#define DND_MAX_UPSETS 16

/* Geometry and build */
typedef struct {
  int rows;
  int cols;
  int row_parity;
  int col_parity;
  int streams;
} dnd_geometry_t;

extern const dnd_geometry_t dnd_geometry_default;

int dnd_data_rows(const dnd_geometry_t *geometry);
int dnd_data_cols(const dnd_geometry_t *geometry);
int dnd_mark_accept_distance(const dnd_geometry_t *geometry);
uint64_t dnd_record_offset(const dnd_geometry_t *geometry);
uint64_t dnd_min_slot_stride(const dnd_geometry_t *geometry);

/* Hand-off delay D0 and decode latency L for a Chien lane count */
uint32_t dnd_handoff_delay(const dnd_geometry_t *geometry, int lanes);
uint32_t dnd_pass_time(const dnd_geometry_t *geometry, int lanes, int pass);
uint32_t dnd_decode_latency(const dnd_geometry_t *geometry, int lanes, int passes);

/* Largest pass count that a commit accepts with this many engines */
int dnd_max_passes(int engines);

/* Configuration */
enum { DND_ERASE_NONE = 0, DND_ERASE_FLAGS = 1, DND_ERASE_FAILED = 2, DND_ERASE_WEIGHTED = 3 };

/* Byte ranks: 0 for a flagged byte, 1 + reliability otherwise */
#define DND_RELIABILITY_MAX 7
#define DND_MAX_RANK 8
#define DND_RANK_NONE 0xff
#define DND_SCORE_BITS 11

/* A limit of DND_LIMIT_BUILD stands for the build's parity count, the register's reset value */
#define DND_LIMIT_BUILD (-1)

typedef struct {
  int cutoff;
  int row_limit;
  int col_limit;
} dnd_confidence_t;

void dnd_confidence_resolve(const dnd_geometry_t *geometry, dnd_confidence_t *confidence);

typedef struct {
  uint64_t base;
  uint32_t slots;
  uint32_t stride;
} dnd_ring_t;

/* INJECT register, bit positions of 137 or more flip nothing */
typedef struct {
  int enable;
  int word;
  int bit_a;
  int bit_b;
} dnd_inject_t;

typedef struct {
  int enable;
  int raw_mode;
  int passes;
  int policy[DND_MAX_PASSES];
  dnd_ring_t ring[DND_MODEL_STREAMS];
  uint32_t threshold[DND_MODEL_STAT_COUNT];
  dnd_inject_t inject;
  dnd_confidence_t confidence;
} dnd_config_t;

/* Reset values. dnd_config_default leaves the limits at DND_LIMIT_BUILD, and dnd_config_reset gives
   the build's parity counts. */
void dnd_config_default(dnd_config_t *config);
void dnd_config_reset(dnd_config_t *config, const dnd_geometry_t *geometry);

/* Register words: POLICY (2 bits a pass, pass 1 lowest) and CONFIDENCE */
uint32_t dnd_policy_word(const dnd_config_t *config);
void dnd_policy_from_word(uint32_t word, dnd_config_t *config);
uint32_t dnd_confidence_word(const dnd_geometry_t *geometry, const dnd_confidence_t *confidence);
void dnd_confidence_from_word(uint32_t word, dnd_confidence_t *confidence);

/* GF(2^8), field 0x11D, alpha = 2 */
uint8_t dnd_gf_mul(uint8_t a, uint8_t b);
uint8_t dnd_gf_inv(uint8_t a);
uint8_t dnd_gf_pow_alpha(int power);

/* Single codeword, byte p is the coefficient of x^(n-1-p) */
typedef struct {
  int accept;
  int errors;
  int erasures;
  int reg_length;
  int fix_count;
  uint8_t fix_pos[DND_MAX_PARITY];
  uint8_t fix_value[DND_MAX_PARITY];
} dnd_word_result_t;

void dnd_word_encode(int n, int k, const uint8_t *data, uint8_t *codeword);
void dnd_word_syndromes(int n, int parity, const uint8_t *word, uint8_t *syndromes);
void dnd_word_decode(int n, int parity, const uint8_t *word, const uint8_t *erasure_pos,
                     int erasure_count, dnd_word_result_t *result);

/* A word whose weighted erasure list was cut is accepted only with 2e + f <= parity - 2 */
void dnd_word_decode_cut(int n, int parity, int cut, const uint8_t *word, const uint8_t *erasure_pos,
                         int erasure_count, dnd_word_result_t *result);

/* Product code block in matrix order */
typedef struct {
  uint8_t byte[DND_MAX_DIM][DND_MAX_DIM];
} dnd_matrix_t;

uint32_t dnd_random(uint64_t *state);
void dnd_block_random(const dnd_geometry_t *geometry, uint64_t *seed, dnd_matrix_t *block);
void dnd_block_encode(const dnd_geometry_t *geometry, dnd_matrix_t *block);

/* Byte stream as the demodulator sends it */
enum {
  DND_TUSER_ERASURE = 1,
  DND_TUSER_ROW_START = 2,
  DND_TUSER_RELIABILITY_SHIFT = 2,
  DND_TUSER_RELIABILITY = 0x1c,
  DND_TUSER_BITS = 5
};

int dnd_user_reliability(uint8_t user);
int dnd_user_rank(uint8_t user);
uint8_t dnd_user_with_reliability(uint8_t user, int reliability);

/* Position is row * cols + col in the block as sent, or -1 for a byte that belongs to no position */
typedef struct {
  uint8_t data;
  uint8_t user;
  uint8_t last;
  int position;
} dnd_beat_t;

typedef struct {
  int count;
  int capacity;
  dnd_beat_t *beat;
} dnd_stream_t;

void dnd_stream_init(dnd_stream_t *stream);
void dnd_stream_free(dnd_stream_t *stream);
void dnd_stream_from_block(const dnd_geometry_t *geometry, const dnd_matrix_t *block,
                           dnd_stream_t *stream);
int dnd_stream_index(const dnd_geometry_t *geometry, int row, int col);
void dnd_stream_xor(dnd_stream_t *stream, int index, uint8_t value);
void dnd_stream_flag(dnd_stream_t *stream, int index);
void dnd_stream_mark(dnd_stream_t *stream, int index, int on);
void dnd_stream_delete(dnd_stream_t *stream, int index, int count);
void dnd_stream_insert(dnd_stream_t *stream, int index, uint8_t data, uint8_t user);
void dnd_stream_truncate(dnd_stream_t *stream, int count);
void dnd_stream_append(dnd_stream_t *stream, uint8_t data, uint8_t user);
void dnd_stream_close(dnd_stream_t *stream);
void dnd_stream_reliability(dnd_stream_t *stream, int index, int reliability);

/* Channel model: a reliability on every beat, drawn from the seed alone. A beat is errored when its
   data differs from the sent byte at its position or it has no position. Errored beats draw mostly
   from 0..2 and good beats mostly from 4..7, with some overlap. Data, flags, marks and tlast are kept. */
int dnd_channel_draw(int errored, uint64_t *state);
void dnd_stream_channel(const dnd_geometry_t *geometry, const dnd_matrix_t *sent, dnd_stream_t *stream,
                        uint64_t seed);

/* What lands in the buffer */
typedef struct {
  dnd_matrix_t stored;
  uint8_t opened[DND_MAX_DIM];
  uint8_t lost[DND_MAX_DIM];
  uint8_t flag_count[DND_MAX_DIM];
  uint8_t flag_overflow[DND_MAX_DIM];
  uint8_t flag_pos[DND_MAX_DIM][DND_MAX_PARITY];
  int rows_received;
  int over_length;
  int any_lost;
  int beats;

  /* Words that the ingest writes, those holding a position that received a byte */
  uint8_t word_written[DND_MAX_WORDS];
  int words_written;

  /* Rank of every stored byte (DND_RANK_NONE where none was stored) and the row scores */
  uint8_t rank[DND_MAX_DIM][DND_MAX_DIM];
  uint16_t score[DND_MAX_DIM];
} dnd_framed_t;

void dnd_frame(const dnd_geometry_t *geometry, const dnd_stream_t *stream, dnd_framed_t *framed);

/* Erasure candidates of a row at a cutoff, lowest rank first, ties to the lower column */
typedef struct {
  int candidates;
  int count;
  int overflow;
  uint8_t pos[DND_MAX_PARITY];
  uint8_t rank[DND_MAX_PARITY];
} dnd_row_list_t;

void dnd_row_list(const dnd_geometry_t *geometry, const dnd_framed_t *framed, int row, int cutoff,
                  dnd_row_list_t *list);
void dnd_rank_list(const uint8_t *rank, int length, int cutoff, int parity, dnd_row_list_t *list);

/* Erasures of a row word under a policy, or -1 for errors only. FAILED is not a row rule here. */
int dnd_row_erasures(const dnd_geometry_t *geometry, const dnd_confidence_t *confidence, int policy,
                     const dnd_row_list_t *list, uint8_t *positions);
int dnd_row_cut(const dnd_geometry_t *geometry, const dnd_confidence_t *confidence, int policy,
                const dnd_row_list_t *list);

/* Failed-row key: lost and missing rows above every intact row, then the higher score. Lost rows
   carry a zero score so that they rank by row among themselves. */
uint32_t dnd_fail_key(int lost, int score);

/* Ranked failed-row list of a row pass, COL_PARITY deep, with the count of every failed row */
typedef struct {
  int count;
  int held;
  uint8_t row[DND_MAX_PARITY];
  uint32_t key[DND_MAX_PARITY];
} dnd_failed_list_t;

void dnd_failed_list(const dnd_geometry_t *geometry, const uint8_t *failed, const uint8_t *lost,
                     const uint16_t *score, dnd_failed_list_t *list);

/* Erasures of a column word under a policy from the previous row pass's list, or -1 for errors only */
int dnd_col_erasures(const dnd_geometry_t *geometry, const dnd_confidence_t *confidence, int policy,
                     const dnd_failed_list_t *list, const uint8_t *failed_rows, uint8_t *positions);
int dnd_col_cut(const dnd_geometry_t *geometry, const dnd_confidence_t *confidence, int policy,
                const dnd_failed_list_t *list);

/* Pass schedule and its outcome */
typedef struct {
  int rows_first_pass_errors;
  int rows_uncorrectable;
  int cols_uncorrectable;
  int symbols_corrected;
  int erasures_used;
} dnd_block_stats_t;

typedef struct {
  dnd_matrix_t corrected;
  uint8_t row_failed[DND_MAX_DIM];
  uint8_t col_failed[DND_MAX_DIM];
  dnd_block_stats_t stats;
  int pass_failures[DND_MAX_PASSES + 1];
  int pass_erasure_lists[DND_MAX_PASSES + 1];

  /* Every codeword of every pass, and the lost rows that entered each pass */
  uint8_t word_state[DND_MAX_PASSES + 1][DND_MAX_DIM];
  uint8_t word_erasures[DND_MAX_PASSES + 1][DND_MAX_DIM];
  uint8_t word_errors[DND_MAX_PASSES + 1][DND_MAX_DIM];
  uint8_t word_reg_length[DND_MAX_PASSES + 1][DND_MAX_DIM];
  int pass_lost_rows[DND_MAX_PASSES + 1];

  /* Errata of every accepted codeword in ascending position, zero-valued erasures included */
  uint8_t errata_count[DND_MAX_PASSES + 1][DND_MAX_DIM];
  uint8_t errata_pos[DND_MAX_PASSES + 1][DND_MAX_DIM][DND_MAX_PARITY];

  /* Row lists at the block's cutoff, and the ranked failed-row list of every row pass */
  dnd_row_list_t row_list[DND_MAX_DIM];
  dnd_failed_list_t failed_list[DND_MAX_PASSES + 1];

  /* Erasures given to every decoded word, in the order the model chose them */
  uint8_t erasure_pos[DND_MAX_PASSES + 1][DND_MAX_DIM][DND_MAX_PARITY];
} dnd_decoded_t;

enum { DND_WORD_FAILED = 0, DND_WORD_ACCEPTED = 1, DND_WORD_LOST = 2 };

void dnd_decode_block(const dnd_geometry_t *geometry, const dnd_config_t *config,
                      const dnd_framed_t *framed, dnd_decoded_t *decoded);
size_t dnd_delivered_bytes(const dnd_geometry_t *geometry, int raw_mode);
void dnd_delivered(const dnd_geometry_t *geometry, int raw_mode, const dnd_framed_t *framed,
                   const dnd_decoded_t *decoded, uint8_t *out);

/* Delivered bytes against the block as sent, with the failed rows and columns of its record */
typedef struct {
  int bytes_differ;
  int unreported;
  int first_row;
  int first_col;
  int first_written;
  int first_expected;
} dnd_delivered_check_t;

int dnd_check_delivered(const dnd_geometry_t *geometry, int raw_mode, const uint8_t *sent,
                        const dnd_stream_t *stream, const uint8_t *written, const uint8_t *row_failed,
                        const uint8_t *col_failed, dnd_delivered_check_t *check);
void dnd_delivered_summary(int blocks, int blocks_failed, long bytes_differ, long unreported);

/* Buffer words of a block, ceil(rows * cols / 16) */
int dnd_buffer_words(const dnd_geometry_t *geometry);

/* Word code: column of a stored bit (0..136), and the check bits of 16 data bytes */
uint16_t dnd_secded_column(int bit);
uint16_t dnd_secded_encode(const uint8_t *data);

/* Flip of one stored bit by the testbench, after the ingest write and before the block's first read */
typedef struct {
  int word;
  int bit;
} dnd_upset_t;

/* Buffer of one block as flips away from the bytes the model expects there. Check flips count from the
   word's last write, and the syndrome is what the next read computes. */
typedef struct {
  uint8_t data_flip[DND_MAX_WORDS][DND_WORD_BYTES];
  uint16_t check_flip[DND_MAX_WORDS];
  uint16_t syndrome[DND_MAX_WORDS];
  uint8_t poisoned[DND_MAX_WORDS];
} dnd_memory_t;

enum { DND_READ_INTACT = 0, DND_READ_CORRECTED = 1, DND_READ_UNCORRECTABLE = 2 };

/* Read counts of one block. A block discarded at a full ring adds only the corrector's counts to the
   counters. The syndrome invariants are off once a read leaves a data flip in the bytes it uses. */
typedef struct {
  uint32_t corrected;
  uint32_t uncorrectable;
  uint32_t corrector_corrected;
  uint32_t corrector_uncorrectable;
  uint32_t corrector_reads;
  uint32_t drain_reads;
  int memory_error;
  int invariants_off;
} dnd_memory_counts_t;

/* Clear the buffer and apply the injection to a word that the ingest writes */
void dnd_memory_init(dnd_memory_t *memory, const dnd_framed_t *framed, const dnd_inject_t *inject);

/* Invert one stored bit, so two upsets of one bit cancel */
void dnd_memory_flip(dnd_memory_t *memory, int word, int bit);

/* Outcome of a read, with the data flips it leaves in data (16 bytes, may be NULL) */
int dnd_memory_read(const dnd_memory_t *memory, int word, uint8_t *data);

/* Corrector and drain reads of a decoded block. Applies the injection and upsets, counts every read,
   scrubs and poisons in corrected mode and flips the bytes of uncorrectable reads in delivered
   (the output of dnd_delivered, may be NULL). */
void dnd_memory_block(const dnd_geometry_t *geometry, const dnd_config_t *config, const dnd_framed_t *framed,
                      const dnd_decoded_t *decoded, const dnd_upset_t *upset, int upset_count,
                      dnd_memory_t *memory, dnd_memory_counts_t *counts, uint8_t *delivered);

/* Status record */
enum {
  DND_DROP_NONE = 0,
  DND_DROP_NO_BUFFER = 1,
  DND_DROP_NO_BANK = 2,
  DND_DROP_ENGINE_BUSY = 3
};

enum {
  DND_FLAG_DROPPED = 1u << 0,
  DND_FLAG_DROP_REASON_SHIFT = 1,
  DND_FLAG_LOST_ROWS = 1u << 4,
  DND_FLAG_OVER_LENGTH = 1u << 5,
  DND_FLAG_WRITE_ERROR = 1u << 6,
  DND_FLAG_MULTI_HEADER = 1u << 7,
  DND_FLAG_RING_SWITCH = 1u << 8,
  DND_FLAG_MEMORY_ERROR = 1u << 9
};

typedef struct {
  uint64_t header;
  uint64_t arrival_time;
  uint64_t decode_time;
  uint64_t drain_time;
  uint8_t row_failed[DND_MAX_DIM / 8];
  uint8_t col_failed[DND_MAX_DIM / 8];
  dnd_block_stats_t stats;
  uint8_t passes;
  uint8_t mode;
  uint16_t flags;
  uint8_t stream;
  uint8_t rows_received;
  uint16_t memory_corrected;
  uint16_t memory_uncorrectable;
  uint32_t policy;
  uint32_t confidence;
} dnd_record_t;

void dnd_record_pack(const dnd_record_t *record, uint8_t *bytes);
void dnd_record_unpack(const uint8_t *bytes, dnd_record_t *record);

/* Pairing, admission, rings and statistics */
enum { DND_RING_KEPT = 0, DND_RING_ADOPTED = 1, DND_RING_SWITCHED = 2 };

enum { DND_REACH_RECORD = 0, DND_REACH_DISCARD = 1 };

/* Why a block was dropped for ENGINE_BUSY, or that no engine rule dropped it */
enum {
  DND_BUSY_NONE = 0,
  DND_BUSY_HANDOFF = 1,
  DND_BUSY_ENGINES = 2,
  DND_BUSY_RESERVE = 3
};

/* Cycles from the later of ready and the previous block's finish to the ring-full check */
#define DND_OUTPUT_DELAY 3

enum {
  DND_COMMIT_PASSES = 1u << 0,
  DND_COMMIT_POLICY = 1u << 1,
  DND_COMMIT_CONFIDENCE = 1u << 2,
  DND_COMMIT_LAYOUT_SHIFT = 8,
  DND_COMMIT_SWITCH_SHIFT = 16
};

enum {
  DND_OUTCOME_DECODED = 0,
  DND_OUTCOME_DROP_RECORD = 1,
  DND_OUTCOME_DISCARDED_DISABLED = 2,
  DND_OUTCOME_DROPPED_NO_HEADER = 3,
  DND_OUTCOME_DROPPED_BAD_STREAM = 4,
  DND_OUTCOME_DROPPED_QUEUE_FULL = 5
};

typedef struct {
  int id;
  int outcome;
  int stream;
  int stale_headers;
  int bank;
  int buffer;

  /* Engine taken at the tlast, -1 if none, and the rule that dropped the block for ENGINE_BUSY */
  int engine;
  int busy;
  int open;
  int ring_full;
  int ring_change;
  int carries_change;
  uint32_t change_id;
  dnd_config_t config;
  uint64_t ready;
  uint64_t check_cycle;
  int writes_last_seen;
  uint64_t slot_address;
  uint32_t slot;
  dnd_record_t record;
  size_t data_bytes;
  uint8_t *data;

  /* Upsets set by the testbench between dnd_system_start and dnd_system_end */
  dnd_upset_t upset[DND_MAX_UPSETS];
  int upset_count;

  /* Buffer reads, and whether the counters have taken them */
  dnd_memory_counts_t memory;
  int memory_added;
} dnd_expected_t;

typedef struct {
  uint64_t cycle;
  uint64_t value;
} dnd_header_event_t;

/* Consumer index write, in the cycle the output takes it */
typedef struct {
  uint64_t cycle;
  int stream;
  uint32_t value;
} dnd_consumer_write_t;

typedef struct {
  uint64_t total[DND_MODEL_STAT_COUNT];
  uint32_t history[DND_WINDOW_BLOCKS][DND_MODEL_STAT_COUNT];
  int fill;
  int next;
  uint32_t window[DND_MODEL_STAT_COUNT];
  int crossings[DND_MODEL_STAT_COUNT];
} dnd_stream_stats_t;

typedef struct {
  dnd_ring_t ring;
  int ring_valid;
  uint32_t producer;
  uint32_t consumer;
  int ring_switch;
  uint32_t old_producer;
  int change_pending;
  int change_captured;
  uint32_t change_id;
  int switch_status;
  int switch_rises;
} dnd_ring_state_t;

typedef struct {
  dnd_geometry_t geometry;
  uint32_t latency[DND_MAX_PASSES + 1];
  uint32_t handoff_delay;
  dnd_config_t active;

  dnd_header_event_t header[DND_MAX_HEADERS];
  int header_count;

  /* Engines, the last kept block and the first free cycle of each bank */
  int engines;
  int banks;
  int have_kept;
  int kept_engine;
  uint64_t kept_handoff;
  int engine_used[DND_MAX_ENGINES];
  uint64_t engine_complete[DND_MAX_ENGINES];
  uint64_t bank_free_at[DND_MAX_BANKS];
  uint64_t buffer_free_at[DND_BUFFERS];
  uint32_t near_calls;
  int drops_waiting;
  uint64_t drop_return_cycle;

  dnd_ring_state_t ring[DND_MODEL_STREAMS];
  dnd_stream_stats_t stats[DND_MODEL_STREAMS];
  dnd_consumer_write_t consumer_write[DND_MAX_CONSUMER_WRITES];
  int consumer_writes;
  int output_finished_valid;
  uint64_t output_finished;

  uint32_t count_disabled;
  uint32_t count_no_header;
  uint32_t count_bad_stream;
  uint32_t count_no_buffer;
  uint32_t count_no_bank;
  uint32_t count_engine_busy;
  uint32_t count_stale_header;
  uint32_t count_over_length;
  uint32_t count_ring_full;
  uint32_t count_queue_full;
  uint32_t count_memory_corrected;
  uint32_t count_memory_uncorrectable;

  /* Nonzero additions, each raising its interrupt cause */
  uint32_t memory_corrected_raises;
  uint32_t memory_uncorrectable_raises;
  uint32_t blocks;
} dnd_system_t;

/* The latency table holds L for 0 to DND_MAX_PASSES passes. The system starts with two engines. */
void dnd_system_init(dnd_system_t *system, const dnd_geometry_t *geometry,
                     const uint32_t *latency, uint32_t handoff_delay);

/* Engines of the build, 1 or 2, with one bank more. Call after dnd_system_init, before the first block. */
void dnd_system_engines(dnd_system_t *system, int engines);

/* Engine that a block ending in this cycle would take, or -1 with the ENGINE_BUSY rule in busy (may be NULL) */
int dnd_system_engine_choice(const dnd_system_t *system, uint64_t tlast, int *busy);
int dnd_system_preferred_engine(const dnd_system_t *system);

/* Decode-complete of the engine's last block, 0 if it has none */
uint64_t dnd_system_engine_complete(const dnd_system_t *system, int engine);

/* Bank that a block starting in this cycle would take, or -1 if every bank is held */
int dnd_system_bank_choice(const dnd_system_t *system, uint64_t arrival);
void dnd_system_config(dnd_system_t *system, const dnd_config_t *config);
uint32_t dnd_commit_check(const dnd_system_t *system, const dnd_config_t *config);
uint32_t dnd_system_commit(dnd_system_t *system, const dnd_config_t *config);

/* The output is done with the block: its ring change ends and its memory counts are added, the
   corrector's alone if it was discarded. Call once the record's response is accepted or at the discard. */
void dnd_system_output(dnd_system_t *system, dnd_expected_t *expected);

void dnd_system_header(dnd_system_t *system, uint64_t cycle, uint64_t value);
void dnd_system_consumer(dnd_system_t *system, int stream, uint32_t consumer);
int dnd_system_consumer_at(dnd_system_t *system, int stream, uint32_t consumer, uint64_t access_cycle);
void dnd_system_consumer_before(dnd_system_t *system, uint64_t cycle);
void dnd_system_switch_clear(dnd_system_t *system, int stream);
void dnd_system_buffer_free(dnd_system_t *system, int buffer, uint64_t cycle);
void dnd_system_drop_returned(dnd_system_t *system, uint64_t cycle);
void dnd_system_start(dnd_system_t *system, uint64_t arrival, dnd_expected_t *expected);
void dnd_system_end(dnd_system_t *system, const dnd_stream_t *stream, uint64_t tlast,
                    dnd_expected_t *expected);
void dnd_system_output_finished(dnd_system_t *system, uint64_t cycle);
uint64_t dnd_system_reach_cycle(const dnd_system_t *system, const dnd_expected_t *expected);
int dnd_system_reach(dnd_system_t *system, dnd_expected_t *expected, uint64_t cycle);
void dnd_system_block(dnd_system_t *system, const dnd_stream_t *stream, uint64_t arrival,
                      uint64_t tlast, dnd_expected_t *expected);
void dnd_expected_free(dnd_expected_t *expected);

#ifdef __cplusplus
}
#endif

#endif

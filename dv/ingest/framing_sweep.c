/* Framing rule sweep */

#include <stdlib.h>

#include "dnd_model.h"
#include "ingest_ref.c"

#define FAULT_ROW 70
#define MOST_LOST 2

static slot_t sweep_slot;
static dnd_stream_t model_stream;
static dnd_framed_t model_framed;
static dnd_decoded_t model_decoded;
static int checked;
static int failures;
static int disagreements;

/* Position of each built beat in the block as sent, -1 for a byte that belongs to none */
static int build_position[MAX_BEATS];
static uint8_t delivered[ROWS * COLS];
static int delivered_check_on;
static int delivered_blocks;
static int delivered_failed;
static long delivered_differ;
static long delivered_unreported;

static void emit_at(int row, int col, int mark) {
  build_position[build_count] = row * COLS + col;
  emit(clean[row][col], 0, mark);
}

static void emit_extra(uint8_t data, int mark) {
  build_position[build_count] = -1;
  emit(data, 0, mark);
}

/* Count the fields where the block model frames the stream differently */
static int model_differences(void) {
  int differences = 0;
  int row;
  model_stream.count = 0;
  for (row = 0; row < build_count; row++) {
    const beat_t *beat = &build_beat[row];
    dnd_stream_append(&model_stream, beat->data,
                      (uint8_t)((beat->erasure ? DND_TUSER_ERASURE : 0) | (beat->mark ? DND_TUSER_ROW_START : 0)));
    model_stream.beat[row].position = build_position[row];
  }
  dnd_stream_close(&model_stream);
  dnd_frame(&dnd_geometry_default, &model_stream, &model_framed);
  differences += model_framed.rows_received != sweep_slot.rows_received;
  differences += model_framed.over_length != sweep_slot.over_length;
  for (row = 0; row < ROWS; row++) {
    differences += model_framed.lost[row] != (sweep_slot.state[row] != ROW_INTACT);
    differences += memcmp(model_framed.stored.byte[row], sweep_slot.stored[row], COLS) != 0;
  }
  return differences;
}

/* Decode the framed stream in both modes and check its delivered bytes against the clean block */
static void check_delivered(const char *fault, int size) {
  dnd_config_t config;
  dnd_delivered_check_t result;
  int raw;
  dnd_config_default(&config);
  for (raw = 0; raw <= 1; raw++) {
    config.raw_mode = raw;
    dnd_decode_block(&dnd_geometry_default, &config, &model_framed, &model_decoded);
    dnd_delivered(&dnd_geometry_default, raw, &model_framed, &model_decoded, delivered);
    dnd_check_delivered(&dnd_geometry_default, raw, &clean[0][0], &model_stream, delivered, model_decoded.row_failed,
                        model_decoded.col_failed, &result);
    delivered_blocks++;
    delivered_differ += result.bytes_differ;
    delivered_unreported += result.unreported;
    if (result.unreported) {
      delivered_failed++;
      printf("[delivered] FAIL %s %d, %s: row %d column %d wrote 0x%02x, expected 0x%02x, %d bytes not marked\n",
             fault, size, raw ? "raw" : "corrected", result.first_row, result.first_col, result.first_written,
             result.first_expected & 0xff, result.unreported);
    }
  }
}

/* Frame the built stream and check its cost */
static void check_stream(const char *fault, int size) {
  build_beat[build_count - 1].last = 1;
  sweep_slot.beats = build_count;
  memcpy(sweep_slot.beat, build_beat, sizeof(beat_t) * (size_t)build_count);
  frame(&sweep_slot);
  checked++;
  if (sweep_slot.rows_lost > MOST_LOST || sweep_slot.rows_misplaced != 0) {
    failures++;
    printf("[sweep] FAIL %s %d: %d rows lost, %d misplaced\n", fault, size, sweep_slot.rows_lost,
           sweep_slot.rows_misplaced);
  }

  // Compare with the block model, which frames the same stream by the same rules
  {
    const int differences = model_differences();
    if (differences) {
      disagreements++;
      printf("[sweep] FAIL %s %d: block model differs in %d fields (rows received %d and %d)\n", fault, size,
             differences, model_framed.rows_received, sweep_slot.rows_received);
    }
  }
  if (delivered_check_on) check_delivered(fault, size);
}

/* Emit every row but one in full, with marks */
static void emit_rows(int first, int last) {
  int row, col;
  for (row = first; row < last; row++) {
    for (col = 0; col < COLS; col++) emit_at(row, col, col == 0);
  }
}

static void false_mark(int fault_row, int offset) {
  int col;
  build_count = 0;
  emit_rows(0, fault_row);
  for (col = 0; col < COLS; col++) emit_at(fault_row, col, col == 0 || col == offset);
  emit_rows(fault_row + 1, ROWS);
  check_stream("false mark at", offset);
}

/* Sweep from 2, because a mark on the byte after the row start with an inserted byte moves later rows */
static void inserted_and_false_mark(int fault_row, int offset) {
  int start;
  int col;
  build_count = 0;
  emit_rows(0, fault_row);
  start = build_count;
  for (col = 0; col < COLS; col++) {
    if (col == 100) emit_extra(0xa5, 0);
    emit_at(fault_row, col, col == 0);
  }
  build_beat[start + offset].mark = 1;
  emit_rows(fault_row + 1, ROWS);
  check_stream("inserted byte and false mark at", offset);
}

static void short_row(int fault_row, int length) {
  int col;
  build_count = 0;
  emit_rows(0, fault_row);
  for (col = 0; col < length; col++) emit_at(fault_row, col, col == 0);
  emit_rows(fault_row + 1, ROWS);
  check_stream("short row of", length);
}

static void inserted_byte(int fault_row, int position) {
  int col;
  build_count = 0;
  emit_rows(0, fault_row);
  for (col = 0; col <= COLS; col++) {
    if (col == position) emit_extra(0xa5, col == 0);
    if (col < COLS) emit_at(fault_row, col, col == 0 && position != 0);
  }
  emit_rows(fault_row + 1, ROWS);
  check_stream("inserted byte at", position);
}

static void dropped_byte(int fault_row, int position) {
  int col;
  build_count = 0;
  emit_rows(0, fault_row);
  for (col = 0; col < COLS; col++) {
    if (col != position) emit_at(fault_row, col, col == 0 || (position == 0 && col == 1));
  }
  emit_rows(fault_row + 1, ROWS);
  check_stream("dropped byte at", position);
}

static void missing_mark(int fault_row) {
  int col;
  build_count = 0;
  emit_rows(0, fault_row);
  for (col = 0; col < COLS; col++) emit_at(fault_row, col, 0);
  emit_rows(fault_row + 1, ROWS);
  check_stream("missing mark in row", fault_row);
}

static void stray_start(int count) {
  int index;
  build_count = 0;
  for (index = 0; index < count; index++) emit_extra((uint8_t)(0x3c + index), 0);
  emit_rows(0, ROWS);
  check_stream("stray bytes before row 0:", count);
}

int main(int argc, char **argv) {
  static const int fault_rows[] = {0, 1, FAULT_ROW, ROWS - 3, ROWS - 1};
  int index, size;

  dnd_stream_init(&model_stream);
  ingest_ref_seed(argc > 1 ? atoi(argv[1]) : 1);
  make_clean_block();

  /* Run the stray bytes as their own test, apart from the single faults. Only this run decodes every stream,
     because a four-pass decode of each of the single faults would take a quarter of an hour. */
  if (argc > 2 && strcmp(argv[2], "stray") == 0) {
    printf("[sweep] stray bytes before row 0\n");
    delivered_check_on = 1;
    for (size = 1; size < COLS; size++) stray_start(size);
    printf("[sweep] %d streams, %d failed, %d differ from the block model\n", checked, failures, disagreements);
    dnd_delivered_summary(delivered_blocks, delivered_failed, delivered_differ, delivered_unreported);
    return failures != 0 || disagreements != 0 || checked == 0 || delivered_blocks == 0 || delivered_failed != 0;
  }

  for (index = 0; index < (int)(sizeof(fault_rows) / sizeof(fault_rows[0])); index++) {
    int fault_row = fault_rows[index];
    printf("[sweep] faults in row %d\n", fault_row);
    for (size = 1; size < COLS; size++) false_mark(fault_row, size);
    for (size = 1; size < COLS; size++) short_row(fault_row, size);
    for (size = 0; size <= COLS; size++) inserted_byte(fault_row, size);
    for (size = 0; size < COLS; size++) dropped_byte(fault_row, size);
    for (size = 2; size < COLS; size++) inserted_and_false_mark(fault_row, size);
    if (fault_row > 0) missing_mark(fault_row);
  }

  printf("[sweep] %d streams, %d failed, %d differ from the block model\n", checked, failures, disagreements);
  return failures != 0 || disagreements != 0 || checked == 0;
}

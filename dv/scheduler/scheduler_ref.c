/* Scheduler testbench reference */

#include "../model/dnd_model.h"

#include <stdint.h>
#include <string.h>

enum {
  SCENARIO_CLEAN = 0,
  SCENARIO_SCATTERED = 1,
  SCENARIO_HEAVY_ROWS = 2,
  SCENARIO_LOST_ROWS = 3,
  SCENARIO_MANY_FAILED_ROWS = 4,
  SCENARIO_COLUMN_BURSTS = 5,
  SCENARIO_TRUNCATED = 6,
  SCENARIO_UNCORRECTABLE = 7,
  SCENARIO_CUT_SHORT = 8,
  SCENARIO_16_LOST_ROWS = 9,
  SCENARIO_17_LOST_ROWS = 10,
  SCENARIO_SHIFTED = 11,
  SCENARIO_LOST_UNDER_ERRORS = 12,
  SCENARIO_COUNT = 13
};

/* Pass counts of a two-engine build, which the block model may not reach */
#define SCHED_MAX_PASSES 12

/* Outcome of every pass, corrected mode */
typedef struct {
  dnd_matrix_t corrected;
  uint8_t row_failed[DND_MAX_DIM];
  uint8_t col_failed[DND_MAX_DIM];
  dnd_block_stats_t stats;
  int pass_failures[SCHED_MAX_PASSES + 1];
} outcome_t;

static dnd_geometry_t geometry;
static dnd_config_t config;
static int policy[SCHED_MAX_PASSES];
static dnd_framed_t framed;
static dnd_decoded_t first;
static dnd_decoded_t model_state;
static outcome_t final_state;
static int model_agrees;
static uint8_t first_row_syndromes[DND_MAX_DIM][DND_MAX_PARITY];
static uint8_t first_col_syndromes[DND_MAX_DIM][DND_MAX_PARITY];
static uint8_t final_row_syndromes[DND_MAX_DIM][DND_MAX_PARITY];
static uint8_t final_col_syndromes[DND_MAX_DIM][DND_MAX_PARITY];
static uint8_t fail_rows[DND_MAX_DIM];
static int fail_count;
static uint8_t handoff_row_failed[DND_MAX_DIM];
static uint8_t handoff_col_failed[DND_MAX_DIM];
static uint64_t random_state;

static int below(int limit) {
  return (int)(dnd_random(&random_state) % (uint32_t)limit);
}

static int nonzero_byte(void) {
  return 1 + below(255);
}

/* Flip one byte, and flag it as an erasure now and then */
static void damage(int row, int col, int flag_percent) {
  framed.stored.byte[row][col] ^= (uint8_t)nonzero_byte();
  if (below(100) < flag_percent) {
    if (framed.flag_count[row] < DND_MAX_PARITY && framed.flag_count[row] < geometry.row_parity) {
      int count = framed.flag_count[row];
      int slot = count;
      for (int entry = 0; entry < count; entry++) {
        if (framed.flag_pos[row][entry] == col) return;
      }
      /* Keep the flags in column order, as the ingest collects them */
      while (slot > 0 && framed.flag_pos[row][slot - 1] > col) {
        framed.flag_pos[row][slot] = framed.flag_pos[row][slot - 1];
        slot--;
      }
      framed.flag_pos[row][slot] = (uint8_t)col;
      framed.flag_count[row]++;
    } else {
      framed.flag_overflow[row] = 1;
    }
  }
}

static void lose_row(int row) {
  memset(framed.stored.byte[row], 0, (size_t)geometry.cols);
  framed.lost[row] = 1;
  framed.any_lost = 1;
}

/* A lost row that still holds the bytes that reached it, as after an ignored mark */
static void mark_lost(int row) {
  framed.lost[row] = 1;
  framed.any_lost = 1;
}

/* Lost rows spread over the block, each with a few wrong bytes */
static void lose_spread_rows(int count) {
  const int step = geometry.rows / count;
  for (int index = 0; index < count; index++) {
    int row = index * step + below(step);
    mark_lost(row);
    for (int error = 0; error < 2; error++) damage(row, below(geometry.cols), 0);
  }
}

static void column_syndromes(const dnd_matrix_t *matrix, int col, uint8_t *syndromes) {
  uint8_t word[DND_MAX_DIM];
  for (int row = 0; row < geometry.rows; row++) word[row] = matrix->byte[row][col];
  dnd_word_syndromes(geometry.rows, geometry.col_parity, word, syndromes);
}

static void damage_block(int scenario) {
  const int rows = geometry.rows;
  const int cols = geometry.cols;

  switch (scenario) {
    case SCENARIO_CLEAN:
      break;
    case SCENARIO_SCATTERED:
      for (int count = 0; count < 300; count++) damage(below(rows), below(cols), 30);
      break;
    case SCENARIO_HEAVY_ROWS:
      for (int count = 0; count < 12; count++) {
        int row = below(rows);
        for (int error = 0; error < 8; error++) damage(row, below(cols), 10);
      }
      for (int count = 0; count < 100; count++) damage(below(rows), below(cols), 0);
      break;
    case SCENARIO_LOST_ROWS:
      for (int count = 0; count < 6; count++) lose_row(below(rows));
      for (int count = 0; count < 150; count++) damage(below(rows), below(cols), 20);
      break;
    case SCENARIO_MANY_FAILED_ROWS:
      /* Seventeen failed rows force an errors-only column pass */
      for (int count = 0; count < 17; count++) {
        int row = (count * 12 + below(12)) % rows;
        for (int error = 0; error < 7; error++) damage(row, below(cols), 0);
      }
      break;
    case SCENARIO_COLUMN_BURSTS:
      for (int count = 0; count < 24; count++) {
        int row = below(rows);
        int start = below(cols - 12);
        for (int col = start; col < start + 12; col++) damage(row, col, 0);
      }
      for (int count = 0; count < 3; count++) {
        int col = below(cols);
        for (int error = 0; error < 12; error++) damage(below(rows), col, 0);
      }
      break;
    case SCENARIO_UNCORRECTABLE: {
      /* A square of errors too wide for the rows and too tall for the columns */
      int top = below(rows - 12);
      int left = below(cols - 12);
      for (int row = top; row < top + 12; row++) {
        for (int col = left; col < left + 12; col++) damage(row, col, 0);
      }
      for (int count = 0; count < 100; count++) damage(below(rows), below(cols), 20);
      break;
    }
    case SCENARIO_CUT_SHORT: {
      /* At most eight rows arrive and the last is cut, to one byte in a one-beat block */
      int received = 1 + below(8);
      int kept = received == 1 && below(2) ? 1 : 1 + below(cols - 1);
      for (int count = 0; count < 4 * received; count++) damage(below(received), below(cols), 0);
      for (int row = received; row < rows; row++) lose_row(row);
      memset(framed.stored.byte[received - 1] + kept, 0, (size_t)(cols - kept));
      mark_lost(received - 1);
      framed.rows_received = received;
      break;
    }
    case SCENARIO_16_LOST_ROWS:
      lose_spread_rows(16);
      break;
    case SCENARIO_17_LOST_ROWS:
      lose_spread_rows(17);
      break;
    case SCENARIO_SHIFTED: {
      /* Stray bytes ahead of the row 0 mark store every row one row late and drop the last */
      int stray = 91 + below(91);
      for (int row = rows - 1; row > 0; row--) {
        memcpy(framed.stored.byte[row], framed.stored.byte[row - 1], (size_t)cols);
      }
      memset(framed.stored.byte[0], 0, (size_t)cols);
      for (int col = 0; col < stray; col++) framed.stored.byte[0][col] = (uint8_t)below(256);
      mark_lost(0);
      for (int count = 0; count < 40; count++) damage(below(rows), below(cols), 0);
      break;
    }
    case SCENARIO_LOST_UNDER_ERRORS: {
      /* Two lost rows with their bytes, and a square of errors that no pass corrects */
      int top = below(rows - 20);
      int left = below(cols - 20);
      for (int row = top; row < top + 20; row++) {
        for (int col = left; col < left + 20; col++) damage(row, col, 0);
      }
      for (int count = 0; count < 2; count++) {
        int row = below(rows);
        while (row >= top && row < top + 20) row = below(rows);
        mark_lost(row);
        damage(row, below(cols), 0);
      }
      break;
    }
    case SCENARIO_TRUNCATED:
    default: {
      int received = rows - 1 - below(12);
      for (int row = received; row < rows; row++) lose_row(row);
      framed.rows_received = received;
      for (int count = 0; count < 100; count++) damage(below(rows), below(cols), 20);
      break;
    }
  }
}


static int all_zero(const uint8_t *syndromes, int parity) {
  for (int lane = 0; lane < parity; lane++) {
    if (syndromes[lane]) return 0;
  }
  return 1;
}

static int nonzero_fixes(const dnd_word_result_t *result) {
  int count = 0;
  for (int fix = 0; fix < result->fix_count; fix++) count += result->fix_value[fix] != 0;
  return count;
}

/* Run passes 1 to passes of the interface specification's schedule on the framed block */
static void run_passes(int passes, outcome_t *out) {
  const int rows = geometry.rows;
  const int cols = geometry.cols;
  uint8_t lost[DND_MAX_DIM];
  uint8_t failed_rows[DND_MAX_DIM];
  uint8_t failed_cols[DND_MAX_DIM];
  int failed_row_count = 0;
  int failed_col_count = 0;
  int handoff_lost = 0;
  uint8_t word[DND_MAX_DIM];
  uint8_t syndromes[DND_MAX_PARITY];
  dnd_word_result_t result;

  memset(out, 0, sizeof(*out));
  memcpy(&out->corrected, &framed.stored, sizeof(out->corrected));
  memcpy(lost, framed.lost, sizeof(lost));
  for (int row = 0; row < rows; row++) handoff_lost += lost[row] != 0;

  for (int pass = 1; pass <= passes; pass++) {
    const int choice = policy[pass - 1];
    int failed = 0;

    if (pass % 2 == 1) {
      /* Row pass: lost rows fail undecoded, the rest take flags or the failed columns */
      const int use_list = pass > 1 && choice == DND_ERASE_FAILED && failed_col_count <= geometry.row_parity;
      uint8_t now_failed[DND_MAX_DIM];
      for (int row = 0; row < rows; row++) {
        uint8_t *bytes = out->corrected.byte[row];
        const uint8_t *erasures = failed_cols;
        int erasure_count = 0;
        if (pass == 1) {
          dnd_word_syndromes(cols, geometry.row_parity, bytes, syndromes);
          if (lost[row] || !all_zero(syndromes, geometry.row_parity)) out->stats.rows_first_pass_errors++;
        }
        if (lost[row]) {
          now_failed[failed++] = (uint8_t)row;
          continue;
        }
        if (use_list) {
          erasures = failed_cols;
          erasure_count = failed_col_count;
        } else if (choice == DND_ERASE_FLAGS && !framed.flag_overflow[row]) {
          erasures = framed.flag_pos[row];
          erasure_count = framed.flag_count[row];
        }
        dnd_word_decode(cols, geometry.row_parity, bytes, erasures, erasure_count, &result);
        out->stats.erasures_used += erasure_count;
        if (!result.accept) {
          now_failed[failed++] = (uint8_t)row;
          continue;
        }
        for (int fix = 0; fix < result.fix_count; fix++) bytes[result.fix_pos[fix]] ^= result.fix_value[fix];
        out->stats.symbols_corrected += nonzero_fixes(&result);
      }
      memcpy(failed_rows, now_failed, (size_t)failed);
      failed_row_count = failed;
    } else {
      /* Column pass: the failed rows are erasures while the parity holds them */
      const int use_list = choice == DND_ERASE_FAILED && failed_row_count <= geometry.col_parity;
      uint8_t now_failed[DND_MAX_DIM];
      for (int col = 0; col < cols; col++) {
        const int erasure_count = use_list ? failed_row_count : 0;
        for (int row = 0; row < rows; row++) word[row] = out->corrected.byte[row][col];
        dnd_word_decode(rows, geometry.col_parity, word, failed_rows, erasure_count, &result);
        out->stats.erasures_used += erasure_count;
        if (!result.accept) {
          now_failed[failed++] = (uint8_t)col;
          continue;
        }
        for (int fix = 0; fix < result.fix_count; fix++) {
          out->corrected.byte[result.fix_pos[fix]][col] ^= result.fix_value[fix];
        }
        out->stats.symbols_corrected += nonzero_fixes(&result);
      }
      memcpy(failed_cols, now_failed, (size_t)failed);
      failed_col_count = failed;

      /* Clear the lost marks once the columns hold, unless more rows were lost than they can restore */
      if (handoff_lost <= geometry.col_parity && failed <= geometry.row_parity) memset(lost, 0, sizeof(lost));
    }
    out->pass_failures[pass] = failed;
  }

  /* Bitmaps and counts of the block as delivered */
  int lost_left = 0;
  for (int row = 0; row < rows; row++) lost_left |= lost[row] != 0;
  for (int row = 0; row < rows; row++) {
    dnd_word_syndromes(cols, geometry.row_parity, out->corrected.byte[row], syndromes);
    out->row_failed[row] = (uint8_t)(lost[row] || !all_zero(syndromes, geometry.row_parity));
    out->stats.rows_uncorrectable += out->row_failed[row];
  }
  for (int col = 0; col < cols; col++) {
    column_syndromes(&out->corrected, col, syndromes);
    out->col_failed[col] = (uint8_t)(lost_left || !all_zero(syndromes, geometry.col_parity));
    out->stats.cols_uncorrectable += out->col_failed[col];
  }
}

/* Compare the schedule above with the block model's, for the pass counts the model runs */
static int same_as_model(int passes) {
  dnd_config_t model_config = config;
  if (passes > DND_MAX_PASSES) return 1;
  model_config.raw_mode = 0;
  dnd_decode_block(&geometry, &model_config, &framed, &model_state);
  if (memcmp(&model_state.corrected, &final_state.corrected, sizeof(dnd_matrix_t)) != 0) return 0;
  if (memcmp(&model_state.stats, &final_state.stats, sizeof(dnd_block_stats_t)) != 0) return 0;
  for (int row = 0; row < geometry.rows; row++) {
    if (model_state.row_failed[row] != final_state.row_failed[row]) return 0;
  }
  for (int col = 0; col < geometry.cols; col++) {
    if (model_state.col_failed[col] != final_state.col_failed[col]) return 0;
  }
  for (int pass = 1; pass <= passes; pass++) {
    if (model_state.pass_failures[pass] != final_state.pass_failures[pass]) return 0;
  }
  return 1;
}

#ifdef __cplusplus
extern "C" {
#endif

/* Build one block and decode it in the model, first pass alone and then in full */
int sched_ref_block(int seed, int scenario, int passes, int raw_mode, int policy_bits) {
  dnd_matrix_t block;

  geometry = dnd_geometry_default;
  dnd_config_default(&config);
  config.enable = 1;
  config.passes = passes;
  config.raw_mode = raw_mode;
  for (int pass = 0; pass < SCHED_MAX_PASSES; pass++) {
    policy[pass] = (policy_bits >> (2 * pass)) & 3;
    if (pass < DND_MAX_PASSES) config.policy[pass] = policy[pass];
  }

  random_state = 0x9e3779b97f4a7c15ull ^ (uint64_t)(uint32_t)seed;
  dnd_block_random(&geometry, &random_state, &block);

  memset(&framed, 0, sizeof(framed));
  memcpy(&framed.stored, &block, sizeof(block));
  framed.rows_received = geometry.rows;
  for (int row = 0; row < geometry.rows; row++) framed.opened[row] = 1;
  damage_block(scenario % SCENARIO_COUNT);

  /* The first pass, as the ingest leaves it at the hand-off */
  dnd_config_t first_config = config;
  first_config.passes = 1;
  dnd_decode_block(&geometry, &first_config, &framed, &first);
  fail_count = 0;
  for (int row = 0; row < geometry.rows; row++) {
    dnd_word_syndromes(geometry.cols, geometry.row_parity, first.corrected.byte[row],
                       first_row_syndromes[row]);
    if (first.row_failed[row]) fail_rows[fail_count++] = (uint8_t)row;
  }
  for (int col = 0; col < geometry.cols; col++) {
    column_syndromes(&first.corrected, col, first_col_syndromes[col]);
  }

  /* Failures at the hand-off, which the bitmaps of a raw block keep */
  for (int row = 0; row < geometry.rows; row++) {
    handoff_row_failed[row] = framed.lost[row] || first.word_state[1][row] != DND_WORD_ACCEPTED;
  }
  for (int col = 0; col < geometry.cols; col++) {
    int nonzero = 0;
    for (int lane = 0; lane < geometry.col_parity; lane++) nonzero |= first_col_syndromes[col][lane];
    handoff_col_failed[col] = nonzero != 0;
  }

  /* Decode in corrected mode, because the counts and the final flags do not depend on the mode */
  run_passes(passes, &final_state);
  model_agrees = same_as_model(passes);
  for (int row = 0; row < geometry.rows; row++) {
    dnd_word_syndromes(geometry.cols, geometry.row_parity, final_state.corrected.byte[row],
                       final_row_syndromes[row]);
  }
  for (int col = 0; col < geometry.cols; col++) {
    column_syndromes(&final_state.corrected, col, final_col_syndromes[col]);
  }
  return fail_count;
}

/* Buffer and store at the hand-off */
int sched_ref_buffer_byte(int row, int col) {
  return config.raw_mode ? framed.stored.byte[row][col] : first.corrected.byte[row][col];
}

int sched_ref_row_syndrome(int row, int lane) {
  return first_row_syndromes[row][lane];
}

int sched_ref_col_syndrome(int col, int lane) {
  return first_col_syndromes[col][lane];
}

int sched_ref_lost(int row) {
  return framed.lost[row];
}

int sched_ref_flag_count(int row) {
  return framed.flag_count[row];
}

int sched_ref_flag_overflow(int row) {
  return framed.flag_overflow[row];
}

int sched_ref_flag_pos(int row, int entry) {
  return framed.flag_pos[row][entry];
}

int sched_ref_fail_count(void) {
  return fail_count;
}

int sched_ref_fail_row(int entry) {
  return entry < fail_count ? fail_rows[entry] : 0;
}

int sched_ref_rows_received(void) {
  return framed.rows_received;
}

int sched_ref_any_lost(void) {
  return framed.any_lost;
}

/* Which: 0 rows with first-pass errors, 1 symbols corrected, 2 erasures used */
int sched_ref_first_stat(int which) {
  switch (which) {
    case 0: return first.stats.rows_first_pass_errors;
    case 1: return first.stats.symbols_corrected;
    default: return first.stats.erasures_used;
  }
}

/* Outcome after every pass */
int sched_ref_final_byte(int row, int col) {
  return config.raw_mode ? framed.stored.byte[row][col] : final_state.corrected.byte[row][col];
}

int sched_ref_final_row_syndrome(int row, int lane) {
  return final_row_syndromes[row][lane];
}

int sched_ref_final_col_syndrome(int col, int lane) {
  return final_col_syndromes[col][lane];
}

/* Bitmaps of the record, which for a raw block also mark the failures at the hand-off */
int sched_ref_row_failed(int row) {
  return final_state.row_failed[row] || (config.raw_mode && handoff_row_failed[row]);
}

int sched_ref_col_failed(int col) {
  return final_state.col_failed[col] || (config.raw_mode && handoff_col_failed[col]);
}

/* Rows and columns failed at the hand-off that no longer fail after the last pass */
int sched_ref_cleared_rows(void) {
  int count = 0;
  for (int row = 0; row < geometry.rows; row++) {
    count += handoff_row_failed[row] && !final_state.row_failed[row];
  }
  return count;
}

int sched_ref_cleared_cols(void) {
  int count = 0;
  for (int col = 0; col < geometry.cols; col++) {
    count += handoff_col_failed[col] && !final_state.col_failed[col];
  }
  return count;
}

/* Which: 0 first-pass errors, 1 rows uncorrectable, 2 columns uncorrectable, 3 symbols, 4 erasures */
int sched_ref_final_stat(int which) {
  switch (which) {
    case 0: return final_state.stats.rows_first_pass_errors;
    case 1: return final_state.stats.rows_uncorrectable;
    case 2: return final_state.stats.cols_uncorrectable;
    case 3: return final_state.stats.symbols_corrected;
    default: return final_state.stats.erasures_used;
  }
}

int sched_ref_pass_failures(int pass) {
  return final_state.pass_failures[pass];
}

/* Whether the block model, where it runs the pass count, gives the same outcome */
int sched_ref_model_agrees(void) {
  return model_agrees;
}

/* Hand-off delay and decode latency of the default geometry, by the model's formula */
int sched_ref_handoff_delay(int lanes) {
  return (int)dnd_handoff_delay(&dnd_geometry_default, lanes);
}

int sched_ref_decode_latency(int lanes, int passes) {
  return (int)dnd_decode_latency(&dnd_geometry_default, lanes, passes);
}

#ifdef __cplusplus
}
#endif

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
  SCENARIO_16_FAILED_ROWS = 13,
  SCENARIO_40_FAILED_ROWS = 14,
  SCENARIO_ROWS_OF_11_CANDIDATES = 15,
  SCENARIO_LOST_BESIDE_FAILED = 16,
  SCENARIO_COLUMNS_PAST_COL_PARITY = 17,
  SCENARIO_COUNT = 18
};

/* Pass counts of a two-engine build, which the block model may not reach */
#define SCHED_MAX_PASSES 12

/* Erasure policy codes, WEIGHTED beside the model's three */
#define SCHED_ERASE_WEIGHTED 3
#define SCHED_MAX_RANK 8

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
static outcome_t first;
static uint8_t first_failed[DND_MAX_DIM];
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

/* Geometry of the build under test, the default until the testbench names another */
static dnd_geometry_t build_geometry;
static int build_geometry_named = 0;

static const dnd_geometry_t *build_under_test(void) {
  return build_geometry_named ? &build_geometry : &dnd_geometry_default;
}

/* Rows and columns of the next error grid, drawn when the testbench gives none */
static int grid_rows[DND_MAX_DIM];
static int grid_cols[DND_MAX_DIM];
static int grid_row_count = 0;
static int grid_col_count = 0;

/* Confidence settings, kept from one block to the next */
static int cutoff = 0;
static int row_limit = 10;
static int col_limit = 16;

/* Byte ranks and what the ingest keeps of each row */
static uint64_t reliability_state;
static uint8_t flagged[DND_MAX_DIM][DND_MAX_DIM];
static uint8_t errored[DND_MAX_DIM][DND_MAX_DIM];
static uint8_t byte_rank[DND_MAX_DIM][DND_MAX_DIM];
static int stored_cols[DND_MAX_DIM];
static int row_score[DND_MAX_DIM];
static int list_count[DND_MAX_DIM];
static int list_overflow[DND_MAX_DIM];
static uint8_t list_pos[DND_MAX_DIM][DND_MAX_PARITY];

/* Erasures of every job of the later passes, and weighted cuts seen */
static int job_count[SCHED_MAX_PASSES + 1][DND_MAX_DIM];
static uint8_t job_pos[SCHED_MAX_PASSES + 1][DND_MAX_DIM][DND_MAX_PARITY];
static uint8_t job_lost[SCHED_MAX_PASSES + 1][DND_MAX_DIM];
static uint8_t job_cut[SCHED_MAX_PASSES + 1][DND_MAX_DIM];
static int row_cuts;
static int column_cuts;
static int reordered_cuts;
static int lost_rows_chosen;

static int below(int limit) {
  return (int)(dnd_random(&random_state) % (uint32_t)limit);
}

static int nonzero_byte(void) {
  return 1 + below(255);
}

/* Flip one byte, and flag it as an erasure now and then */
static void damage(int row, int col, int flag_percent) {
  framed.stored.byte[row][col] ^= (uint8_t)nonzero_byte();
  errored[row][col] = 1;
  if (below(100) < flag_percent) flagged[row][col] = 1;
}

/* A row that never reached the buffer, so none of its bytes is stored */
static void lose_row(int row) {
  memset(framed.stored.byte[row], 0, (size_t)geometry.cols);
  framed.lost[row] = 1;
  framed.any_lost = 1;
  stored_cols[row] = 0;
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

/* Rows that fail pass 1 on errors alone, spread over the block, each with seven errors in distinct
   columns */
static void fail_spread_rows(int count) {
  const int step = geometry.rows / count;
  for (int index = 0; index < count; index++) {
    int row = index * step + below(step);
    int start = below(geometry.cols);
    for (int error = 0; error < 7; error++) damage(row, (start + 25 * error) % geometry.cols, 0);
  }
}

/* Pick count distinct indices below limit */
static void pick_distinct(int count, int limit, int *picked) {
  int pool[DND_MAX_DIM];
  for (int index = 0; index < limit; index++) pool[index] = index;
  for (int index = 0; index < count; index++) {
    int other = index + below(limit - index);
    int kept = pool[other];
    pool[other] = pool[index];
    pool[index] = kept;
    picked[index] = kept;
  }
}

/* Draw more failing rows than the column parity, and more failing columns than the column parity but
   at most the row parity. Each row then holds more errors than the row code corrects, and each column
   more than the column code corrects without erasures. */
static void draw_grid(void) {
  int least_cols = 1 + (geometry.col_parity > geometry.row_parity / 2 ? geometry.col_parity
                                                                      : geometry.row_parity / 2);
  if (least_cols > geometry.row_parity) least_cols = geometry.row_parity;
  grid_row_count = geometry.col_parity + 1 + below(4);
  if (grid_row_count > geometry.rows) grid_row_count = geometry.rows;
  grid_col_count = least_cols + below(geometry.row_parity - least_cols + 1);
  pick_distinct(grid_row_count, geometry.rows, grid_rows);
  pick_distinct(grid_col_count, geometry.cols, grid_cols);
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
      stored_cols[received - 1] = kept;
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
    case SCENARIO_16_FAILED_ROWS:
      fail_spread_rows(16);
      break;
    case SCENARIO_40_FAILED_ROWS:
      fail_spread_rows(40);
      break;
    case SCENARIO_ROWS_OF_11_CANDIDATES:
      /* Rows of ten and of eleven flagged errors, and scattered errors around them */
      for (int count = 0; count < 8; count++) {
        int row = count * (rows / 8) + below(rows / 8);
        int flags = 10 + count % 2;
        int start = below(cols - 3 * flags);
        for (int error = 0; error < flags; error++) damage(row, start + 3 * error, 100);
      }
      for (int count = 0; count < 60; count++) damage(below(rows), below(cols), 0);
      break;
    case SCENARIO_LOST_BESIDE_FAILED: {
      /* Eighteen rows that fail on errors, and a lost row with its bytes below all of them */
      int lost = rows - 1 - below(rows - 18 * (rows / 18));
      fail_spread_rows(18);
      mark_lost(lost);
      damage(lost, below(cols), 0);
      break;
    }
    case SCENARIO_COLUMNS_PAST_COL_PARITY:
      /* One error where each grid row meets each grid column */
      if (grid_row_count == 0 || grid_col_count == 0) draw_grid();
      for (int row = 0; row < grid_row_count; row++) {
        for (int col = 0; col < grid_col_count; col++) damage(grid_rows[row], grid_cols[col], 0);
      }
      break;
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


/* Reliability of every stored byte, low on most errored bytes and now and then on a good one. The
   draws come from a generator of their own, so the damage of a scenario does not depend on them. */
static int reliability_below(int limit) {
  return (int)(dnd_random(&reliability_state) % (uint32_t)limit);
}

static void assign_ranks(void) {
  for (int row = 0; row < geometry.rows; row++) {
    for (int col = 0; col < geometry.cols; col++) {
      int reliability;
      if (errored[row][col]) {
        reliability = reliability_below(8) == 0 ? 4 + reliability_below(4) : reliability_below(4);
      } else {
        reliability = reliability_below(64) == 0 ? reliability_below(4) : 4 + reliability_below(4);
      }
      byte_rank[row][col] = (uint8_t)(flagged[row][col] ? 0 : 1 + reliability);
    }
  }
}

/* Build each row's list of its lowest-ranked candidates, and its score */
static void build_row_lists(void) {
  for (int row = 0; row < geometry.rows; row++) {
    int candidates = 0;
    row_score[row] = 0;
    list_count[row] = 0;
    memset(list_pos[row], 0, sizeof(list_pos[row]));
    for (int col = 0; col < stored_cols[row]; col++) {
      row_score[row] += SCHED_MAX_RANK - byte_rank[row][col];
    }
    for (int rank = 0; rank <= cutoff; rank++) {
      for (int col = 0; col < stored_cols[row]; col++) {
        if (byte_rank[row][col] != rank) continue;
        if (candidates < geometry.row_parity) list_pos[row][candidates] = (uint8_t)col;
        candidates++;
      }
    }
    list_count[row] = candidates < geometry.row_parity ? candidates : geometry.row_parity;
    list_overflow[row] = candidates > geometry.row_parity;

    /* Give the block model the same ranks and score, from which it builds its own lists */
    for (int col = 0; col < geometry.cols; col++) {
      framed.rank[row][col] = col < stored_cols[row] ? (uint8_t)byte_rank[row][col] : DND_RANK_NONE;
    }
    framed.score[row] = (uint16_t)row_score[row];

    /* The block model takes these as its flags */
    framed.flag_count[row] = (uint8_t)list_count[row];
    framed.flag_overflow[row] = (uint8_t)list_overflow[row];
    memcpy(framed.flag_pos[row], list_pos[row], sizeof(list_pos[row]));
  }
}

/* Rank failed rows, lost ones above every intact one */
static int rank_before(int row_a, int lost_a, int row_b, int lost_b) {
  int key_a = lost_a ? 1 << 11 : row_score[row_a];
  int key_b = lost_b ? 1 << 11 : row_score[row_b];
  if (key_a != key_b) return key_a > key_b;
  return row_a < row_b;
}

/* Insert a failed row into a list of all failed rows, kept in rank order */
static void rank_insert(uint8_t *rows_ranked, uint8_t *lost_ranked, int count, int row, int lost) {
  int slot = count;
  while (slot > 0 && rank_before(row, lost, rows_ranked[slot - 1], lost_ranked[slot - 1])) {
    rows_ranked[slot] = rows_ranked[slot - 1];
    lost_ranked[slot] = lost_ranked[slot - 1];
    slot--;
  }
  rows_ranked[slot] = (uint8_t)row;
  lost_ranked[slot] = (uint8_t)lost;
}

static int smaller(int a, int b) {
  return a < b ? a : b;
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
static void run_passes(int passes, outcome_t *out, uint8_t *first_failed) {
  const int rows = geometry.rows;
  const int cols = geometry.cols;
  const int row_take = smaller(row_limit, geometry.row_parity - 2);
  const int col_take = smaller(col_limit, geometry.col_parity - 2);
  uint8_t lost[DND_MAX_DIM];
  uint8_t failed_rows[DND_MAX_DIM];
  uint8_t failed_lost[DND_MAX_DIM];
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
      /* Row pass: lost rows fail undecoded, the rest take their candidates or the failed columns */
      const int use_list = pass > 1 && choice == DND_ERASE_FAILED && failed_col_count <= geometry.row_parity;
      uint8_t now_failed[DND_MAX_DIM];
      uint8_t now_lost[DND_MAX_DIM];
      for (int row = 0; row < rows; row++) {
        uint8_t *bytes = out->corrected.byte[row];
        const uint8_t *erasures = failed_cols;
        int erasure_count = 0;
        if (pass == 1) {
          dnd_word_syndromes(cols, geometry.row_parity, bytes, syndromes);
          if (lost[row] || !all_zero(syndromes, geometry.row_parity)) out->stats.rows_first_pass_errors++;
        }
        job_lost[pass][row] = lost[row] != 0;
        job_count[pass][row] = 0;
        job_cut[pass][row] = 0;
        if (lost[row]) {
          rank_insert(now_failed, now_lost, failed++, row, 1);
          continue;
        }
        if (use_list) {
          erasures = failed_cols;
          erasure_count = failed_col_count;
        } else if (choice == DND_ERASE_FLAGS && !list_overflow[row]) {
          erasures = list_pos[row];
          erasure_count = list_count[row];
        } else if (choice == SCHED_ERASE_WEIGHTED) {
          erasures = list_pos[row];
          if (!list_overflow[row] && list_count[row] <= row_limit) {
            erasure_count = list_count[row];
          } else {
            erasure_count = row_take;
            job_cut[pass][row] = 1;
            row_cuts += pass > 1;
          }
        }
        job_count[pass][row] = erasure_count;
        memcpy(job_pos[pass][row], erasures, (size_t)erasure_count);
        dnd_word_decode_cut(cols, geometry.row_parity, job_cut[pass][row], bytes, erasures, erasure_count, &result);
        out->stats.erasures_used += erasure_count;
        if (!result.accept) {
          rank_insert(now_failed, now_lost, failed++, row, 0);
          continue;
        }
        for (int fix = 0; fix < result.fix_count; fix++) bytes[result.fix_pos[fix]] ^= result.fix_value[fix];
        out->stats.symbols_corrected += nonzero_fixes(&result);
      }
      memcpy(failed_rows, now_failed, (size_t)failed);
      memcpy(failed_lost, now_lost, (size_t)failed);
      failed_row_count = failed;

      /* Keep the pass-1 failures as the hand-off gives them */
      if (pass == 1 && first_failed) {
        memset(first_failed, 0, DND_MAX_DIM);
        for (int entry = 0; entry < failed; entry++) first_failed[failed_rows[entry]] = 1;
        fail_count = failed;
        memcpy(fail_rows, failed_rows, (size_t)failed);
      }
    } else {
      /* Column pass: the failed rows are erasures while the parity or the limit holds them */
      int erasure_count = 0;
      int cut = 0;
      uint8_t now_failed[DND_MAX_DIM];
      if (choice == DND_ERASE_FAILED && failed_row_count <= geometry.col_parity) {
        erasure_count = failed_row_count;
      } else if (choice == SCHED_ERASE_WEIGHTED) {
        if (failed_row_count <= col_limit) {
          erasure_count = failed_row_count;
        } else {
          /* Note whether the rank chose other rows than the lowest-numbered ones */
          int lowest_taken = 0;
          int lost_taken = 0;
          erasure_count = col_take;
          cut = 1;
          column_cuts++;
          for (int entry = 0; entry < col_take; entry++) {
            int below_count = 0;
            for (int other = 0; other < failed_row_count; other++) {
              below_count += failed_rows[other] < failed_rows[entry];
            }
            lowest_taken += below_count < col_take;
            lost_taken += failed_lost[entry];
          }
          reordered_cuts += lowest_taken != col_take;
          lost_rows_chosen += lost_taken;
        }
      }
      for (int col = 0; col < cols; col++) {
        job_lost[pass][col] = 0;
        job_cut[pass][col] = (uint8_t)cut;
        job_count[pass][col] = erasure_count;
        memcpy(job_pos[pass][col], failed_rows, (size_t)erasure_count);
        for (int row = 0; row < rows; row++) word[row] = out->corrected.byte[row][col];
        dnd_word_decode_cut(rows, geometry.col_parity, cut, word, failed_rows, erasure_count, &result);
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

/* Compare the schedule above with the block model's, for the pass counts that the model runs, at
   cutoff 0 and without weighted passes */
static int same_as_model(int passes) {
  dnd_config_t model_config = config;
  if (passes > DND_MAX_PASSES || cutoff != 0) return 1;
  for (int pass = 0; pass < passes; pass++) {
    if (policy[pass] == SCHED_ERASE_WEIGHTED) return 1;
  }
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

/* The same block in the block model with the ranks of its bytes, at its own cutoff and limits */
static dnd_framed_t ranked_framed;
static dnd_decoded_t ranked_state;
static int block_passes;

static int ranked_model_difference(void) {
  dnd_config_t model_config = config;
  memcpy(&ranked_framed, &framed, sizeof(framed));
  for (int row = 0; row < geometry.rows; row++) {
    for (int col = 0; col < DND_MAX_DIM; col++) {
      ranked_framed.rank[row][col] = col < stored_cols[row] ? byte_rank[row][col] : DND_RANK_NONE;
    }
    ranked_framed.score[row] = (uint16_t)row_score[row];
  }
  model_config.raw_mode = 0;
  model_config.confidence.cutoff = cutoff;
  model_config.confidence.row_limit = row_limit;
  model_config.confidence.col_limit = col_limit;
  dnd_decode_block(&geometry, &model_config, &ranked_framed, &ranked_state);

  /* Name the first field that differs */
  for (int pass = 1; pass <= block_passes; pass++) {
    if (ranked_state.pass_failures[pass] != final_state.pass_failures[pass]) return 10 + pass;
  }
  if (memcmp(&ranked_state.corrected, &final_state.corrected, sizeof(dnd_matrix_t)) != 0) return 1;
  if (memcmp(&ranked_state.stats, &final_state.stats, sizeof(dnd_block_stats_t)) != 0) return 2;
  for (int row = 0; row < geometry.rows; row++) {
    if (ranked_state.row_failed[row] != final_state.row_failed[row]) return 3;
  }
  for (int col = 0; col < geometry.cols; col++) {
    if (ranked_state.col_failed[col] != final_state.col_failed[col]) return 4;
  }
  return 0;
}

#ifdef __cplusplus
extern "C" {
#endif

/* Build one block and decode it in the model, first pass alone and then in full */
int sched_ref_block(int seed, int scenario, int passes, int raw_mode, int policy_bits) {
  dnd_matrix_t block;

  geometry = *build_under_test();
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
  memset(flagged, 0, sizeof(flagged));
  memset(errored, 0, sizeof(errored));
  for (int row = 0; row < geometry.rows; row++) stored_cols[row] = geometry.cols;
  damage_block(scenario % SCENARIO_COUNT);
  grid_row_count = 0;
  grid_col_count = 0;

  /* Rank the stored bytes and build the row lists */
  reliability_state = 0x2545f4914f6cdd1dull ^ (uint64_t)(uint32_t)seed;
  assign_ranks();
  build_row_lists();

  /* The first pass, as the ingest leaves it at the hand-off */
  run_passes(1, &first, first_failed);
  for (int row = 0; row < geometry.rows; row++) {
    dnd_word_syndromes(geometry.cols, geometry.row_parity, first.corrected.byte[row],
                       first_row_syndromes[row]);
  }
  for (int col = 0; col < geometry.cols; col++) {
    column_syndromes(&first.corrected, col, first_col_syndromes[col]);
  }

  /* Failures at the hand-off, which the bitmaps of a raw block keep */
  for (int row = 0; row < geometry.rows; row++) {
    handoff_row_failed[row] = first_failed[row];
  }
  for (int col = 0; col < geometry.cols; col++) {
    int nonzero = 0;
    for (int lane = 0; lane < geometry.col_parity; lane++) nonzero |= first_col_syndromes[col][lane];
    handoff_col_failed[col] = nonzero != 0;
  }

  /* Decode in corrected mode, because the counts and the final flags do not depend on the mode */
  row_cuts = 0;
  column_cuts = 0;
  reordered_cuts = 0;
  lost_rows_chosen = 0;
  run_passes(passes, &final_state, NULL);
  model_agrees = same_as_model(passes);
  block_passes = passes;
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

int sched_ref_row_score(int row) {
  return row_score[row];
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

/* Zero when the block model with byte ranks decodes the block as the reference does, else the first
   field that differs: 1 data, 2 counts, 3 row flags, 4 column flags, 10 + pass a pass's failures */
int sched_ref_ranked_model_difference(void) {
  return ranked_model_difference();
}

int sched_ref_ranked_model_failures(int pass) {
  return ranked_state.pass_failures[pass];
}

/* Confidence settings of the blocks that follow */
void sched_ref_confidence(int new_cutoff, int new_row_limit, int new_col_limit) {
  cutoff = new_cutoff;
  row_limit = new_row_limit;
  col_limit = new_col_limit;
}

/* Erasures of a job of pass 2 or later, in the order the scheduler takes them */
int sched_ref_job_count(int pass, int index) {
  return job_count[pass][index];
}

int sched_ref_job_pos(int pass, int index, int entry) {
  return job_pos[pass][index][entry];
}

int sched_ref_job_lost(int pass, int index) {
  return job_lost[pass][index];
}

int sched_ref_job_cut(int pass, int index) {
  return job_cut[pass][index];
}

/* Which: 0 cut row jobs of later passes, 1 cut column passes, 2 of them choosing other rows than the
   lowest-numbered, 3 lost rows chosen by cut column passes */
int sched_ref_cuts(int which) {
  switch (which) {
    case 0: return row_cuts;
    case 1: return column_cuts;
    case 2: return reordered_cuts;
    default: return lost_rows_chosen;
  }
}

/* Geometry of the build, with the reset limits of its CONFIDENCE */
void sched_ref_geometry(int rows, int cols, int row_parity, int col_parity) {
  build_geometry = dnd_geometry_default;
  build_geometry.rows = rows;
  build_geometry.cols = cols;
  build_geometry.row_parity = row_parity;
  build_geometry.col_parity = col_parity;
  build_geometry_named = 1;
  row_limit = row_parity;
  col_limit = col_parity;
}

/* Lines of the error grid of the next block of its scenario */
void sched_ref_grid_row(int row) {
  if (grid_row_count < DND_MAX_DIM) grid_rows[grid_row_count++] = row;
}

void sched_ref_grid_col(int col) {
  if (grid_col_count < DND_MAX_DIM) grid_cols[grid_col_count++] = col;
}

/* Hand-off delay and decode latency of the build, by the model's formula */
int sched_ref_handoff_delay(int lanes) {
  return (int)dnd_handoff_delay(build_under_test(), lanes);
}

int sched_ref_decode_latency(int lanes, int passes) {
  return (int)dnd_decode_latency(build_under_test(), lanes, passes);
}

#ifdef __cplusplus
}
#endif

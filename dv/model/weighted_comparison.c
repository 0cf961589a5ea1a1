/* Flags-only against weighted erasures */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dnd_model.h"

#define BLOCKS 48
#define PASSES 4

typedef struct {
  const char *name;
  int cutoff;
  int row_limit;
  int col_limit;
  int first_policy;
  int row_policy;
  int col_policy;
} setting_t;

typedef struct {
  long rows_failed;
  long cols_failed;
  long erasures_used;
  long unreported;
  int clean;
  int miscorrected;
} tally_t;

static const setting_t settings[] = {
    {"flags only, cutoff 0", 0, DND_LIMIT_BUILD, DND_LIMIT_BUILD, DND_ERASE_FLAGS, DND_ERASE_FAILED, DND_ERASE_FAILED},
    {"weighted, cutoff 2", 2, DND_LIMIT_BUILD, DND_LIMIT_BUILD, DND_ERASE_WEIGHTED, DND_ERASE_WEIGHTED, DND_ERASE_WEIGHTED},
    {"weighted, cutoff 3", 3, DND_LIMIT_BUILD, DND_LIMIT_BUILD, DND_ERASE_WEIGHTED, DND_ERASE_WEIGHTED, DND_ERASE_WEIGHTED},
    {"weighted rows, cutoff 2", 2, DND_LIMIT_BUILD, DND_LIMIT_BUILD, DND_ERASE_WEIGHTED, DND_ERASE_WEIGHTED, DND_ERASE_FAILED},
    {"weighted rows, cutoff 3", 3, DND_LIMIT_BUILD, DND_LIMIT_BUILD, DND_ERASE_WEIGHTED, DND_ERASE_WEIGHTED, DND_ERASE_FAILED},
    {"weighted, cutoff 2, 8/14", 2, 8, 14, DND_ERASE_WEIGHTED, DND_ERASE_WEIGHTED, DND_ERASE_WEIGHTED},
    {"weighted, cutoff 3, 8/14", 3, 8, 14, DND_ERASE_WEIGHTED, DND_ERASE_WEIGHTED, DND_ERASE_WEIGHTED},
    {"weighted rows, cutoff 2, 8", 2, 8, DND_LIMIT_BUILD, DND_ERASE_WEIGHTED, DND_ERASE_WEIGHTED, DND_ERASE_FAILED},
    {"weighted rows, cutoff 3, 8", 3, 8, DND_LIMIT_BUILD, DND_ERASE_WEIGHTED, DND_ERASE_WEIGHTED, DND_ERASE_FAILED},
};
#define SETTINGS ((int)(sizeof(settings) / sizeof(settings[0])))

/* Error densities in byte errors per block, with bursts */
static const int densities[] = {1000, 1500, 2000, 2500};
#define DENSITIES ((int)(sizeof(densities) / sizeof(densities[0])))

static dnd_matrix_t block;
static dnd_framed_t framed;
static dnd_decoded_t decoded;
static tally_t tally[DENSITIES][SETTINGS];
static tally_t flags_tally[DENSITIES];
static int tracing;

static void damage(const dnd_geometry_t *geometry, dnd_stream_t *stream, int errors, uint64_t *seed) {
  int placed = 0;

  // Place bursts of 20 to 99 bytes until a quarter of the errors are used
  while (placed < errors / 4) {
    const int length = 20 + (int)(dnd_random(seed) % 80u);
    const int start = (int)(dnd_random(seed) % (uint32_t)(stream->count - length));
    for (int index = start; index < start + length; index++) {
      dnd_stream_xor(stream, index, (uint8_t)(1 + dnd_random(seed) % 255u));
      if (dnd_random(seed) % 100u < 30) dnd_stream_flag(stream, index);
    }
    placed += length;
  }

  // Scatter the rest, flagging about one in five
  for (; placed < errors; placed++) {
    const int index = (int)(dnd_random(seed) % (uint32_t)stream->count);
    dnd_stream_xor(stream, index, (uint8_t)(1 + dnd_random(seed) % 255u));
    if (dnd_random(seed) % 100u < 20) dnd_stream_flag(stream, index);
  }

  // Add false flags on good bytes, one in two thousand
  const int positions = geometry->rows * geometry->cols;
  for (int index = 0; index < positions / 2000; index++) {
    dnd_stream_flag(stream, (int)(dnd_random(seed) % (uint32_t)stream->count));
  }
}

static void configure(const dnd_geometry_t *geometry, const setting_t *setting, int passes, dnd_config_t *config) {
  dnd_config_reset(config, geometry);
  config->passes = passes;
  config->confidence.cutoff = setting->cutoff;
  if (setting->row_limit != DND_LIMIT_BUILD) config->confidence.row_limit = setting->row_limit;
  if (setting->col_limit != DND_LIMIT_BUILD) config->confidence.col_limit = setting->col_limit;
  config->policy[0] = setting->first_policy;
  for (int pass = 1; pass < PASSES; pass++) config->policy[pass] = pass % 2 ? setting->col_policy : setting->row_policy;
}

static uint8_t byte_of(const dnd_matrix_t *matrix, int row_pass, int index, int position) {
  return row_pass ? matrix->byte[index][position] : matrix->byte[position][index];
}

static int unreported_at(const dnd_geometry_t *geometry, int row_pass, int index, int position, uint8_t value) {
  const int row = row_pass ? index : position;
  const int col = row_pass ? position : index;
  if (row >= dnd_data_rows(geometry) || col >= dnd_data_cols(geometry)) return 0;
  if (decoded.corrected.byte[row][col] != value || value == block.byte[row][col]) return 0;
  return !decoded.row_failed[row] && !decoded.col_failed[col];
}

static void print_trace_word(const dnd_geometry_t *geometry, const setting_t *setting, const dnd_config_t *config,
                             const dnd_matrix_t *input, const dnd_decoded_t *after, int errors, int trial, int pass,
                             int index) {
  const int row_pass = pass % 2;
  const int length = row_pass ? geometry->cols : geometry->rows;
  const int parity = row_pass ? geometry->row_parity : geometry->col_parity;
  const int policy = config->policy[pass - 1];
  const dnd_failed_list_t *failed = row_pass ? NULL : &after->failed_list[pass - 1];
  const int erasure_count = after->word_erasures[pass][index];
  const uint8_t *erasures = after->erasure_pos[pass][index];
  int wrote = 0;
  int left = 0;
  int wrong = 0;

  // Count the delivered wrong bytes that this decode wrote or let stand
  for (int position = 0; position < length; position++) {
    const uint8_t old_value = byte_of(input, row_pass, index, position);
    const uint8_t new_value = byte_of(&after->corrected, row_pass, index, position);
    if (new_value == byte_of(&block, row_pass, index, position)) continue;
    wrong++;
    if (unreported_at(geometry, row_pass, index, position, new_value)) {
      if (new_value != old_value) wrote++;
      else left++;
    }
  }

  int cut;
  int suspects;
  int limit;
  if (row_pass) {
    cut = dnd_row_cut(geometry, &config->confidence, policy, &after->row_list[index]);
    suspects = after->row_list[index].candidates;
    limit = config->confidence.row_limit;
  } else {
    cut = dnd_col_cut(geometry, &config->confidence, policy, failed);
    suspects = failed->count;
    limit = config->confidence.col_limit;
  }
  printf("trace: %d errors, block %d, %s, pass %d %s %d: %d wrong after decode, delivered unreported %d written "
         "and %d let stand\n",
         errors, trial, setting->name, pass, row_pass ? "row" : "column", index, wrong, wrote, left);
  printf("trace:   policy %d, %d suspects, limit %d, cut %d, erasures (position:rank)", policy, suspects, limit, cut);
  for (int erasure = 0; erasure < erasure_count; erasure++) {
    const int position = erasures[erasure];
    int rank = -1;
    if (row_pass) {
      rank = framed.rank[index][position];
    } else {
      for (int slot = 0; slot < failed->held; slot++) {
        if (failed->row[slot] == position) rank = slot;
      }
    }
    printf(" %d:%d", position, rank);
  }

  // Print the errors held against the block as sent, erased ones starred, the others of a row ranked
  printf("\ntrace:   held (position:error)");
  int held_errors = 0;
  int held_erased = 0;
  for (int position = 0; position < length; position++) {
    const uint8_t error = byte_of(input, row_pass, index, position) ^ byte_of(&block, row_pass, index, position);
    if (!error) continue;
    int erased = 0;
    for (int erasure = 0; erasure < erasure_count; erasure++) erased |= erasures[erasure] == position;
    held_errors += !erased;
    held_erased += erased;
    printf(" %d:%02x%s", position, error, erased ? "*" : "");
    if (row_pass && !erased) printf("(rank %d)", framed.rank[index][position]);
  }
  printf("\ntrace:   %d errors outside the erasures and %d on them, so 2e + f = %d against %d parity\n", held_errors,
         held_erased, 2 * held_errors + erasure_count, parity);

  // Print the decode it was accepted with
  printf("trace:   accepted with e = %d, f = %d, 2e + f = %d, fixes (position:value)", after->word_errors[pass][index],
         erasure_count, 2 * after->word_errors[pass][index] + erasure_count);
  for (int position = 0; position < length; position++) {
    const uint8_t fix = byte_of(input, row_pass, index, position) ^ byte_of(&after->corrected, row_pass, index, position);
    if (fix) printf(" %d:%02x", position, fix);
  }
  printf("\n");

  // Print the word, erasures, decode and sent word for an outside decoder
  printf("word %d %d %d ", length, parity, cut);
  for (int position = 0; position < length; position++) printf("%02x", byte_of(input, row_pass, index, position));
  printf(" ");
  for (int erasure = 0; erasure < erasure_count; erasure++) printf("%s%d", erasure ? "," : "", erasures[erasure]);
  if (!erasure_count) printf("-");
  printf(" ");
  for (int position = 0; position < length; position++) printf("%02x", byte_of(&after->corrected, row_pass, index, position));
  printf(" ");
  for (int position = 0; position < length; position++) printf("%02x", byte_of(&block, row_pass, index, position));
  printf("\n");
}

/* Print every accepted word whose decode changed it and left it wrong. Words accepted unchanged while
   wrong, made codewords by an earlier pass, are only counted. */
static void trace_block(const dnd_geometry_t *geometry, const setting_t *setting, int errors, int trial) {
  static dnd_decoded_t before;
  static dnd_decoded_t after;
  dnd_config_t config;

  for (int pass = 1; pass <= PASSES; pass++) {
    const int row_pass = pass % 2;
    const int words = row_pass ? geometry->rows : geometry->cols;
    const int length = row_pass ? geometry->cols : geometry->rows;
    const dnd_matrix_t *input = &framed.stored;

    // Decode up to the pass before, then through this pass
    if (pass > 1) {
      configure(geometry, setting, pass - 1, &config);
      dnd_decode_block(geometry, &config, &framed, &before);
      input = &before.corrected;
    }
    configure(geometry, setting, pass, &config);
    dnd_decode_block(geometry, &config, &framed, &after);
    dnd_confidence_resolve(geometry, &config.confidence);

    int unchanged = 0;
    for (int index = 0; index < words; index++) {
      if (after.word_state[pass][index] != DND_WORD_ACCEPTED) continue;
      int changed = 0;
      int wrong = 0;
      for (int position = 0; position < length; position++) {
        const uint8_t new_value = byte_of(&after.corrected, row_pass, index, position);
        changed |= new_value != byte_of(input, row_pass, index, position);
        wrong |= new_value != byte_of(&block, row_pass, index, position);
      }
      if (wrong && changed) print_trace_word(geometry, setting, &config, input, &after, errors, trial, pass, index);
      unchanged += wrong && !changed;
    }
    printf("trace: %d errors, block %d, %s, pass %d: %d wrong %s accepted unchanged\n", errors, trial, setting->name,
           pass, unchanged, row_pass ? "rows" : "columns");
  }
}

static int decode_with(const dnd_geometry_t *geometry, const setting_t *setting, tally_t *count) {
  dnd_config_t config;

  configure(geometry, setting, PASSES, &config);
  dnd_decode_block(geometry, &config, &framed, &decoded);

  // Count wrong data bytes that neither bitmap marks
  long unreported = 0;
  int wrong = 0;
  for (int row = 0; row < dnd_data_rows(geometry); row++) {
    for (int col = 0; col < dnd_data_cols(geometry); col++) {
      if (decoded.corrected.byte[row][col] == block.byte[row][col]) continue;
      wrong = 1;
      if (!decoded.row_failed[row] && !decoded.col_failed[col]) unreported++;
    }
  }

  count->rows_failed += decoded.stats.rows_uncorrectable;
  count->cols_failed += decoded.stats.cols_uncorrectable;
  count->erasures_used += decoded.stats.erasures_used;
  count->unreported += unreported;
  count->clean += !wrong && decoded.stats.rows_uncorrectable == 0 && decoded.stats.cols_uncorrectable == 0;
  count->miscorrected += unreported > 0;
  return unreported > 0;
}

static void channel_block(const dnd_geometry_t *geometry, int errors, uint64_t *seed, dnd_stream_t *stream) {
  dnd_block_random(geometry, seed, &block);
  dnd_stream_from_block(geometry, &block, stream);
  damage(geometry, stream, errors, seed);
  dnd_stream_channel(geometry, &block, stream, *seed);
  dnd_frame(geometry, stream, &framed);
}

int main(int argc, char **argv) {
  const dnd_geometry_t *geometry = &dnd_geometry_default;
  uint64_t seed = argc > 1 ? strtoull(argv[1], NULL, 0) : 1;
  tracing = argc > 2 && strcmp(argv[2], "trace") == 0;
  const int per_density = BLOCKS / DENSITIES;
  const int flags_per_density = per_density * (SETTINGS - 1);
  dnd_stream_t stream;

  // Draw the blocks decoded under flags only alone from a stream of their own, so that the shared blocks
  // stay those of the seed
  uint64_t flags_seed = seed ^ 0x9e3779b97f4a7c15ull;

  printf("comparison: %d blocks at each of %d error densities under every setting, %d more under flags only, "
         "%d passes, seed %llu\n",
         per_density, DENSITIES, flags_per_density - per_density, PASSES, (unsigned long long)seed);
  dnd_stream_init(&stream);
  for (int density = 0; density < DENSITIES; density++) {
    printf("comparison: %d byte errors per block\n", densities[density]);
    fflush(stdout);
    for (int trial = 0; trial < per_density; trial++) {
      channel_block(geometry, densities[density], &seed, &stream);
      for (int setting = 0; setting < SETTINGS; setting++) {
        if (decode_with(geometry, &settings[setting], &tally[density][setting]) && tracing) {
          trace_block(geometry, &settings[setting], densities[density], trial);
        }
      }
    }

    // Decode as many blocks under flags only as under all weighted settings together
    flags_tally[density] = tally[density][0];
    for (int trial = per_density; trial < flags_per_density; trial++) {
      channel_block(geometry, densities[density], &flags_seed, &stream);
      if (decode_with(geometry, &settings[0], &flags_tally[density]) && tracing) {
        trace_block(geometry, &settings[0], densities[density], trial);
      }
    }
  }
  dnd_stream_free(&stream);

  // Print the results by density and setting
  printf("\n%-8s %-28s %12s %12s %8s %14s %14s\n", "errors", "setting", "rows failed", "cols failed", "clean",
         "miscorrected", "erasures used");
  int flags_miscorrected = 0;
  int weighted_miscorrected = 0;
  for (int density = 0; density < DENSITIES; density++) {
    for (int setting = 0; setting <= SETTINGS; setting++) {
      const tally_t *count = setting < SETTINGS ? &tally[density][setting] : &flags_tally[density];
      const char *name = setting < SETTINGS ? settings[setting].name : "flags only, all blocks";
      const int blocks = setting < SETTINGS ? per_density : flags_per_density;
      printf("%-8d %-28s %12ld %12ld %5d/%-3d %13d %14ld\n", densities[density], name, count->rows_failed,
             count->cols_failed, count->clean, blocks, count->miscorrected, count->erasures_used);
      if (setting > 0 && setting < SETTINGS) weighted_miscorrected += count->miscorrected;
    }
    flags_miscorrected += flags_tally[density].miscorrected;
  }
  printf("\nmiscorrected: %d of %d blocks under flags only, %d of %d block decodes under the %d weighted settings\n",
         flags_miscorrected, flags_per_density * DENSITIES, weighted_miscorrected,
         per_density * DENSITIES * (SETTINGS - 1), SETTINGS - 1);
  printf("\nRows and columns failed are summed over the blocks of a density. A block is clean when every data byte\n"
         "is delivered right and nothing is failed, and miscorrected when a wrong byte lies in no failed row or column.\n"
         "Weighted rows take WEIGHTED in the row passes and FAILED in the column passes. A setting that ends in\n"
         "8/14 or 8 sets ROW_LIMIT to 8 and COL_LIMIT to 14, the others leave both at the parity counts. Flags only,\n"
         "all blocks, adds blocks of its own to the shared ones.\n");
  return 0;
}

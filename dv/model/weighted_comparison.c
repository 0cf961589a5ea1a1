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
    {"flags only, cutoff 0", 0, DND_ERASE_FLAGS, DND_ERASE_FAILED, DND_ERASE_FAILED},
    {"weighted, cutoff 2", 2, DND_ERASE_WEIGHTED, DND_ERASE_WEIGHTED, DND_ERASE_WEIGHTED},
    {"weighted, cutoff 3", 3, DND_ERASE_WEIGHTED, DND_ERASE_WEIGHTED, DND_ERASE_WEIGHTED},
    {"weighted rows, cutoff 2", 2, DND_ERASE_WEIGHTED, DND_ERASE_WEIGHTED, DND_ERASE_FAILED},
    {"weighted rows, cutoff 3", 3, DND_ERASE_WEIGHTED, DND_ERASE_WEIGHTED, DND_ERASE_FAILED},
};
#define SETTINGS ((int)(sizeof(settings) / sizeof(settings[0])))

/* Error densities in byte errors per block, with bursts */
static const int densities[] = {1000, 1500, 2000, 2500};
#define DENSITIES ((int)(sizeof(densities) / sizeof(densities[0])))

static dnd_matrix_t block;
static dnd_framed_t framed;
static dnd_decoded_t decoded;
static tally_t tally[DENSITIES][SETTINGS];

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

static void decode_with(const dnd_geometry_t *geometry, const setting_t *setting, tally_t *count) {
  dnd_config_t config;

  dnd_config_reset(&config, geometry);
  config.passes = PASSES;
  config.confidence.cutoff = setting->cutoff;
  config.policy[0] = setting->first_policy;
  for (int pass = 1; pass < PASSES; pass++) config.policy[pass] = pass % 2 ? setting->col_policy : setting->row_policy;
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
}

int main(int argc, char **argv) {
  const dnd_geometry_t *geometry = &dnd_geometry_default;
  uint64_t seed = argc > 1 ? strtoull(argv[1], NULL, 0) : 1;
  dnd_stream_t stream;

  printf("comparison: %d blocks at each of %d error densities, %d passes, seed %llu\n", BLOCKS / DENSITIES * DENSITIES,
         DENSITIES, PASSES, (unsigned long long)seed);
  dnd_stream_init(&stream);
  for (int density = 0; density < DENSITIES; density++) {
    printf("comparison: %d byte errors per block\n", densities[density]);
    fflush(stdout);
    for (int trial = 0; trial < BLOCKS / DENSITIES; trial++) {
      dnd_block_random(geometry, &seed, &block);
      dnd_stream_from_block(geometry, &block, &stream);
      damage(geometry, &stream, densities[density], &seed);
      dnd_stream_channel(geometry, &block, &stream, seed);
      dnd_frame(geometry, &stream, &framed);
      for (int setting = 0; setting < SETTINGS; setting++) decode_with(geometry, &settings[setting], &tally[density][setting]);
    }
  }
  dnd_stream_free(&stream);

  // Print the results by density and setting
  const int per_density = BLOCKS / DENSITIES;
  printf("\n%-8s %-24s %12s %12s %8s %14s %14s\n", "errors", "setting", "rows failed", "cols failed", "clean",
         "miscorrected", "erasures used");
  for (int density = 0; density < DENSITIES; density++) {
    for (int setting = 0; setting < SETTINGS; setting++) {
      const tally_t *count = &tally[density][setting];
      printf("%-8d %-24s %12ld %12ld %5d/%-2d %14d %14ld\n", densities[density], settings[setting].name,
             count->rows_failed, count->cols_failed, count->clean, per_density, count->miscorrected,
             count->erasures_used);
    }
  }
  printf("\nRows and columns failed are summed over the blocks of a density. A block is clean when every data byte\n"
         "is delivered right and nothing is failed, and miscorrected when a wrong byte lies in no failed row or column.\n"
         "Weighted rows take WEIGHTED in the row passes and FAILED in the column passes.\n");
  return 0;
}

// Register block types

package dnd_regs_pkg;

  // The map lists every field, and only some are used in the register block
  /* verilator lint_off UNUSEDPARAM */
  `include "dnd_regs_map.svh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned WORD_W = dnd_pkg::APB_DATA_W;
  localparam int unsigned ADDR_W = dnd_pkg::APB_ADDR_W;
  localparam int unsigned PULSE_COUNT = 11;
  localparam int unsigned COUNTER_COUNT = PULSE_COUNT + 2;
  localparam int unsigned MEMORY_CORRECTED_COUNTER = PULSE_COUNT;
  localparam int unsigned MEMORY_UNCORRECTABLE_COUNTER = PULSE_COUNT + 1;
  localparam int unsigned CAUSE_COUNT = 9;
  localparam int unsigned COUNT_INDEX_W = $clog2(dnd_pkg::STAT_COUNT);
  localparam int unsigned AREA_WORDS = 64;
  localparam int unsigned STATS_WORDS = 128;
  localparam int unsigned AREA_INDEX_W = $clog2(AREA_WORDS);
  localparam int unsigned STATS_INDEX_W = $clog2(STATS_WORDS);

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [ADDR_W-1:0] address_t;

  // Read areas
  localparam address_t RING_AREA = RING_BASE_LO_OFFSET;
  localparam address_t STATS_AREA = STAT_TOTAL_OFFSET;
  localparam address_t STATS_END = STATS_AREA + address_t'(STATS_WORDS * 4);

  typedef enum logic [1:0] {
    AREA_NONE   = 2'd0,
    AREA_GLOBAL = 2'd1,
    AREA_RING   = 2'd2,
    AREA_STATS  = 2'd3
  } read_area_e;

  // Statistics words kept by the statistics unit
  typedef enum logic [1:0] {
    STATS_TOTAL  = 2'd0,
    STATS_WINDOW = 2'd1,
    STATS_FILL   = 2'd2
  } stats_kind_e;

  // Event counter addresses, pulse counters first
  localparam address_t COUNTER_OFFSET[COUNTER_COUNT] = '{
      COUNT_DISCARDED_DISABLED_OFFSET,
      COUNT_DROPPED_NO_HEADER_OFFSET,
      COUNT_DROPPED_BAD_STREAM_OFFSET,
      COUNT_DROPPED_NO_BUFFER_OFFSET,
      COUNT_DROPPED_NO_BANK_OFFSET,
      COUNT_DROPPED_ENGINE_BUSY_OFFSET,
      COUNT_STALE_HEADER_OFFSET,
      COUNT_OVER_LENGTH_OFFSET,
      COUNT_DROPPED_QUEUE_FULL_OFFSET,
      COUNT_DISCARDED_RING_FULL_OFFSET,
      COUNT_WRITE_ERROR_OFFSET,
      COUNT_MEMORY_CORRECTED_OFFSET,
      COUNT_MEMORY_UNCORRECTABLE_OFFSET
  };

  // Word index of an offset within its area
  function automatic int unsigned word_of(address_t offset, address_t area_base);
    return (int'(offset) - int'(area_base)) >> 2;
  endfunction

endpackage

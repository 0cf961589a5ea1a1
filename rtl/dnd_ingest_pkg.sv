// Ingest internal types

package dnd_ingest_pkg;

  // Widths
  localparam int unsigned COUNT_ROW_W = dnd_pkg::INDEX_W + 1;
  localparam int unsigned LANE_W = $clog2(dnd_pkg::WORD_BYTES);
  localparam int unsigned BYTE_ADDR_W = dnd_pkg::BUF_ADDR_W + LANE_W;

  // Byte reliability and rank, and the weighted erasure limit
  typedef logic [dnd_pkg::RELIABILITY_W-1:0] reliability_t;
  typedef logic [dnd_pkg::BYTE_RANK_W-1:0] rank_t;
  typedef logic [dnd_pkg::LIMIT_W-1:0] limit_t;

  // Byte placed by the framer
  typedef struct packed {
    logic [dnd_pkg::BANK_W-1:0]  bank;
    logic [dnd_pkg::INDEX_W-1:0] row;
    logic [dnd_pkg::INDEX_W-1:0] col;
    logic [dnd_pkg::SYM_W-1:0]   data;
    rank_t                       rank;
  } placed_byte_t;

  // End of a row as framed
  typedef struct packed {
    logic [dnd_pkg::BANK_W-1:0]  bank;
    logic [dnd_pkg::INDEX_W-1:0] row;
    logic [COUNT_ROW_W-1:0]      stored;
    logic                        lost;
    logic [COUNT_ROW_W-1:0]      skip;
    logic                        block_last;
    logic                        past_end;
  } row_end_t;

  // Ended row with its syndromes and flags
  typedef struct packed {
    row_end_t            frame;
    dnd_pkg::syndromes_t syndrome;
    dnd_pkg::row_info_t  info;
  } row_event_t;

  // Row waiting in the row FIFO
  typedef struct packed {
    logic [dnd_pkg::BANK_W-1:0]  bank;
    logic [dnd_pkg::INDEX_W-1:0] row;
    logic [BYTE_ADDR_W-1:0]      base;
    logic [COUNT_ROW_W-1:0]      stored;
    logic                        lost;
    logic [COUNT_ROW_W-1:0]      skip;
    logic                        block_last;
    logic [dnd_pkg::SCORE_W-1:0] score;
  } row_desc_t;

  // Pass-1 outcome of an intact row
  typedef struct packed {
    logic [dnd_pkg::BANK_W-1:0]  bank;
    logic [dnd_pkg::INDEX_W-1:0] row;
    logic                        accept;
    logic [dnd_pkg::COUNT_W-1:0] fix_count;
    dnd_pkg::positions_t         fix_pos;
    dnd_pkg::syndromes_t         fix_value;
  } row_fix_t;

  // Row still in the engine
  typedef struct packed {
    logic [dnd_pkg::BANK_W-1:0]  bank;
    logic [dnd_pkg::INDEX_W-1:0] row;
    dnd_pkg::syndromes_t         syndrome;
    dnd_pkg::row_info_t          info;
  } pending_row_t;

  // Byte leaving the row FIFO, or a block end with no byte
  typedef struct packed {
    logic                        has_byte;
    logic                        block_end;
    logic [dnd_pkg::BANK_W-1:0]  bank;
    logic [dnd_pkg::INDEX_W-1:0] row;
    logic [dnd_pkg::INDEX_W-1:0] col;
    logic [BYTE_ADDR_W-1:0]      addr;
    logic [dnd_pkg::SYM_W-1:0]   fix;
  } release_t;

  // Row outcome for the failure list, in row order
  typedef struct packed {
    logic [dnd_pkg::BANK_W-1:0]  bank;
    logic [dnd_pkg::INDEX_W-1:0] row;
    logic                        failed;
    logic                        lost;
    logic [dnd_pkg::SCORE_W-1:0] score;
    logic [COUNT_ROW_W-1:0]      skip;
  } row_outcome_t;

  // Lost rows to mark, first to last - 1
  typedef struct packed {
    logic [dnd_pkg::BANK_W-1:0] bank;
    logic [COUNT_ROW_W-1:0] first;
    logic [COUNT_ROW_W-1:0] last;
  } lost_range_t;

  // Read the flag of a bank, low for a code past the last bank
  // Per-bank arrays are read through this and through compares with each bank, so that no index of
  // BANK_W bits can reach past the BANK_COUNT entries.
  function automatic logic bank_flag(logic [dnd_pkg::BANK_COUNT-1:0] flags,
                                     logic [dnd_pkg::BANK_W-1:0] bank);
    logic flag = 1'b0;
    for (int index = 0; index < dnd_pkg::BANK_COUNT; index++) begin
      flag |= flags[index] && bank == dnd_pkg::BANK_W'(index);
    end
    return flag;
  endfunction

endpackage

// Dandenong-ECC shared definitions

package dnd_pkg;

  // Field and sizes
  localparam int unsigned SYM_W = 8;
  localparam int unsigned INDEX_W = 8;
  localparam int unsigned MAX_DIM = 256;
  localparam int unsigned MAX_PARITY = 16;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned MAX_PASSES = 12;
  localparam int unsigned PASS_W = 4;
  localparam int unsigned MAX_PASSES_ONE_ENGINE = 6;
  localparam int unsigned MAX_STREAMS = 8;
  localparam int unsigned STREAM_W = 3;
  localparam int unsigned TIME_W = 64;
  localparam int unsigned HEADER_W = 64;
  localparam int unsigned STAT_W = 16;
  localparam int unsigned STAT_COUNT = 5;
  localparam int unsigned THRESHOLD_W = 20;

  // Byte confidence: rank 0 is a flagged byte, rank 1 + r a byte of reliability r
  localparam int unsigned RELIABILITY_W = 3;
  localparam int unsigned BYTE_RANK_W = 4;
  localparam int unsigned MAX_RANK = 8;
  localparam int unsigned SCORE_W = 11;
  localparam int unsigned LIMIT_W = 5;

  // Block buffers
  localparam int unsigned BUF_COUNT = 4;
  localparam int unsigned BUF_ID_W = 2;
  localparam int unsigned WORD_BYTES = 16;
  localparam int unsigned BUF_WORD_W = WORD_BYTES * SYM_W;
  localparam int unsigned BUF_ADDR_W = 12;
  localparam int unsigned BUF_READ_LATENCY = 2;
  localparam int unsigned MACRO_WORDS = 256;
  localparam int unsigned CLEAR_CYCLES = MACRO_WORDS;

  // Decode engines and syndrome banks
  localparam int unsigned MAX_ENGINES = 2;
  localparam int unsigned ENGINE_W = 1;
  localparam int unsigned BANK_COUNT = 3;
  localparam int unsigned BANK_W = 2;

  // Buffer word protection, a Hsiao (137,128) code with the check bits above the data
  localparam int unsigned BUF_CHECK_W = 9;
  localparam int unsigned BUF_CODE_W = BUF_WORD_W + BUF_CHECK_W;
  localparam int unsigned CODE_BIT_W = 8;
  localparam logic [BUF_CHECK_W-1:0] BUF_POISON = 9'h003;

  // AXI and APB
  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_BURST_BEATS = 16;
  localparam int unsigned AXI_MAX_OUTSTANDING = 8;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // Status record
  localparam int unsigned RECORD_BYTES = 128;
  localparam int unsigned RECORD_ALIGN = 256;

  // Build parameters
  typedef struct packed {
    int unsigned rows;
    int unsigned cols;
    int unsigned row_parity;
    int unsigned col_parity;
    int unsigned chien_lanes;
    int unsigned streams;
    int unsigned engines;
  } build_t;

  localparam build_t BUILD_DEFAULT = '{
      rows: 208,
      cols: 182,
      row_parity: 10,
      col_parity: 16,
      chien_lanes: 8,
      streams: 8,
      engines: 2
  };

  // Small geometry for the formal proofs
  localparam build_t BUILD_SMALL = '{
      rows: 24,
      cols: 20,
      row_parity: 4,
      col_parity: 6,
      chien_lanes: 4,
      streams: 2,
      engines: 2
  };

  // Derived geometry
  function automatic int unsigned data_rows(build_t build);
    return build.rows - build.col_parity;
  endfunction

  function automatic int unsigned data_cols(build_t build);
    return build.cols - build.row_parity;
  endfunction

  function automatic int unsigned block_bytes(build_t build);
    return build.rows * build.cols;
  endfunction

  function automatic int unsigned buffer_words(build_t build);
    return (block_bytes(build) + WORD_BYTES - 1) / WORD_BYTES;
  endfunction

  function automatic int unsigned buffer_macros(build_t build);
    return (buffer_words(build) + MACRO_WORDS - 1) / MACRO_WORDS;
  endfunction

  // Round a row up to whole marks: a mark is accepted from three quarters of a row on
  function automatic int unsigned mark_accept_distance(build_t build);
    return (3 * build.cols + 3) / 4;
  endfunction

  // The record follows the largest data area, the raw block
  function automatic int unsigned record_offset(build_t build);
    return ((block_bytes(build) + RECORD_ALIGN - 1) / RECORD_ALIGN) * RECORD_ALIGN;
  endfunction

  function automatic int unsigned min_slot_stride(build_t build);
    return record_offset(build) + RECORD_BYTES;
  endfunction

  // Shared vector types
  typedef logic [SYM_W-1:0] symbol_t;
  typedef logic [MAX_PARITY-1:0][SYM_W-1:0] syndromes_t;
  typedef logic [MAX_PARITY-1:0][INDEX_W-1:0] positions_t;
  typedef logic [TIME_W-1:0] time_t;
  typedef logic [MAX_DIM-1:0] bitmap_t;

  // Erasure policy of one pass
  typedef enum logic [1:0] {
    ERASE_NONE = 2'd0,
    ERASE_FLAGS = 2'd1,
    ERASE_FAILED = 2'd2,
    ERASE_WEIGHTED = 2'd3
  } erasure_policy_e;

  // Erasure selection by confidence: candidate cutoff and the weighted limits for rows and columns
  typedef struct packed {
    logic [LIMIT_W-1:0] col_limit;
    logic [LIMIT_W-1:0] row_limit;
    logic [BYTE_RANK_W-1:0] cutoff;
  } confidence_cfg_t;

  // Failed-row rank key: lost and missing rows above every intact row, then the row score
  typedef struct packed {
    logic               lost;
    logic [SCORE_W-1:0] score;
  } fail_key_t;

  // Erasures of a weighted list
  typedef struct packed {
    logic               cut;
    logic [COUNT_W-1:0] count;
  } weighted_take_t;

  // Take all n candidates up to the limit, else cut the list and keep two parity symbols free
  function automatic weighted_take_t weighted_take(
      input logic [INDEX_W:0] count, input logic overflow, input logic [LIMIT_W-1:0] limit,
      input int unsigned parity);
    weighted_take_t take;
    take.cut = overflow || count > (INDEX_W + 1)'(limit);
    if (!take.cut) begin
      take.count = COUNT_W'(count);
    end else if (int'(limit) + 2 < int'(parity)) begin
      take.count = COUNT_W'(limit);
    end else begin
      take.count = COUNT_W'(parity - 2);
    end
    return take;
  endfunction

  // Drop reasons that leave a record
  typedef enum logic [2:0] {
    DROP_NONE        = 3'd0,
    DROP_NO_BUFFER   = 3'd1,
    DROP_NO_BANK     = 3'd2,
    DROP_ENGINE_BUSY = 3'd3
  } drop_reason_e;

  // Ring of one stream
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] base;
    logic [15:0]           slots;
    logic [31:0]           stride;
  } ring_cfg_t;

  // Test flip of one or two bits of a buffer word, applied when the ingest writes that word
  typedef struct packed {
    logic                  enable;
    logic [BUF_ADDR_W-1:0] word;
    logic [CODE_BIT_W-1:0] bit_a;
    logic [CODE_BIT_W-1:0] bit_b;
  } inject_cfg_t;

  // Configuration, shadowed and applied at block boundaries
  typedef struct packed {
    inject_cfg_t                            inject;
    logic                                   enable;
    logic                                   raw_mode;
    logic [PASS_W-1:0]                      passes;
    erasure_policy_e [MAX_PASSES-1:0]       policy;
    confidence_cfg_t                        confidence;
    ring_cfg_t [MAX_STREAMS-1:0]            ring;
    logic [STAT_COUNT-1:0][THRESHOLD_W-1:0] threshold;
  } cfg_t;

  // Per-block statistics, in record order
  typedef struct packed {
    logic [STAT_W-1:0] erasures_used;
    logic [STAT_W-1:0] symbols_corrected;
    logic [STAT_W-1:0] cols_uncorrectable;
    logic [STAT_W-1:0] rows_uncorrectable;
    logic [STAT_W-1:0] rows_first_pass_errors;
  } block_stats_t;

  // Buffer reads that found a flipped bit
  typedef struct packed {
    logic [STAT_W-1:0] uncorrectable;
    logic [STAT_W-1:0] corrected;
  } memory_counts_t;

  // Record flags
  typedef struct packed {
    logic [5:0]   reserved;
    logic         memory_error;
    logic         ring_switch;
    logic         multi_header;
    logic         write_error;
    logic         over_length;
    logic         lost_rows;
    drop_reason_e drop_reason;
    logic         dropped;
  } record_flags_t;

  // Status record, byte k of the record is bits [8k+7:8k]
  typedef struct packed {
    logic [31:0]         reserved;
    logic [31:0]         confidence;
    logic [31:0]         policy;
    memory_counts_t      memory;
    logic [7:0]          rows_received;
    logic [7:0]          stream;
    record_flags_t       flags;
    logic [7:0]          mode;
    logic [7:0]          passes;
    block_stats_t        stats;
    bitmap_t             col_failed;
    bitmap_t             row_failed;
    time_t               drain_time;
    time_t               decode_time;
    time_t               arrival_time;
    logic [HEADER_W-1:0] header;
  } record_t;

  // Codeword kinds
  typedef enum logic {
    CW_ROW = 1'b0,
    CW_COL = 1'b1
  } cw_kind_e;

  // Decode job: positions are byte indices within the codeword in matrix order. A job whose weighted
  // erasure list was cut keeps two parity symbols out of the correction, to detect errors with. The
  // key of a later-pass row rides with the job to its done result, for the failed-row ranking.
  typedef struct packed {
    cw_kind_e           kind;
    logic               first_pass;
    logic               force_fail;
    logic               cut;
    fail_key_t          key;
    logic [INDEX_W-1:0] index;
    logic [COUNT_W-1:0] erasure_count;
    positions_t         erasure_pos;
    syndromes_t         syndrome;
  } job_t;

  // Key-equation result: locator and evaluator share one unknown scale
  typedef struct packed {
    cw_kind_e                         kind;
    logic                             first_pass;
    logic                             force_fail;
    logic                             cut;
    fail_key_t                        key;
    logic [INDEX_W-1:0]               index;
    logic [COUNT_W-1:0]               erasure_count;
    logic [COUNT_W-1:0]               reg_length;
    logic [MAX_PARITY:0][SYM_W-1:0]   lambda;
    logic [MAX_PARITY-1:0][SYM_W-1:0] omega;
  } kes_result_t;

  // Decode result: fixes in ascending position, all zero when not accepted
  typedef struct packed {
    cw_kind_e           kind;
    logic               first_pass;
    logic               force_fail;
    fail_key_t          key;
    logic [INDEX_W-1:0] index;
    logic               accept;
    logic [COUNT_W-1:0] error_count;
    logic [COUNT_W-1:0] erasure_count;
    logic [COUNT_W-1:0] fix_count;
    positions_t         fix_pos;
    syndromes_t         fix_value;
  } result_t;

  // Codeword finished by the corrector
  typedef struct packed {
    cw_kind_e           kind;
    fail_key_t          key;
    logic [INDEX_W-1:0] index;
    logic               accept;
    logic [COUNT_W-1:0] erasure_count;
    logic [COUNT_W-1:0] symbols_corrected;
    logic [COUNT_W-1:0] memory_corrected;
    logic [COUNT_W-1:0] memory_uncorrectable;
  } cw_done_t;

  // Erasure candidates of one row, lowest rank first, and the row score
  typedef struct packed {
    logic [SCORE_W-1:0] score;
    logic               overflow;
    logic [COUNT_W-1:0] flag_count;
    positions_t         flag_pos;
  } row_info_t;

  // Block context captured at the first beat
  typedef struct packed {
    logic [HEADER_W-1:0]              header;
    logic [STREAM_W-1:0]              stream;
    time_t                            arrival_time;
    logic [BUF_ID_W-1:0]              buffer;
    logic [BANK_W-1:0]                bank;
    logic                             raw_mode;
    logic [PASS_W-1:0]                passes;
    erasure_policy_e [MAX_PASSES-1:0] policy;
    confidence_cfg_t                  confidence;
    ring_cfg_t                        ring;
    logic                             ring_change;
    logic                             ring_epoch;
    logic                             multi_header;
    drop_reason_e                     drop_reason;
  } block_ctx_t;

  // Hand-off of a filled block at T + D0
  typedef struct packed {
    logic [BUF_ID_W-1:0]              buffer;
    logic [BANK_W-1:0]                bank;
    logic [ENGINE_W-1:0]              engine;
    logic                             dropped;
    logic                             raw_mode;
    logic [PASS_W-1:0]                passes;
    erasure_policy_e [MAX_PASSES-1:0] policy;
    confidence_cfg_t                  confidence;
    logic [INDEX_W:0]                 rows_received;
    logic                             over_length;
    logic                             lost_rows;
    logic [STAT_W-1:0]                rows_first_pass_errors;
    logic [STAT_W-1:0]                symbols_corrected;
    logic [STAT_W-1:0]                erasures_used;
    logic [INDEX_W:0]                 fail_count;
    positions_t                       fail_rows;
  } handoff_t;

  // Decode-complete of a block, or the drop of a filled block
  typedef struct packed {
    logic [BUF_ID_W-1:0] buffer;
    logic                dropped;
    time_t               decode_time;
    bitmap_t             row_failed;
    bitmap_t             col_failed;
    block_stats_t        stats;
    memory_counts_t      memory;
    logic [INDEX_W:0]    rows_received;
    logic                over_length;
    logic                lost_rows;
  } completion_t;

  // Block buffer accesses, byte address a is lane a % 16 of word a / 16. The stored word carries
  // the data in bits 127 to 0 and the check bits above them.
  typedef struct packed {
    logic [BUF_ID_W-1:0]   buffer;
    logic [BUF_ADDR_W-1:0] addr;
    logic [BUF_CODE_W-1:0] data;
  } buf_write_t;

  typedef struct packed {
    logic [BUF_ID_W-1:0]   buffer;
    logic                  write;
    logic [BUF_ADDR_W-1:0] addr;
    logic [BUF_CODE_W-1:0] data;
  } buf_access_t;

  // Buffer ownership
  typedef enum logic [1:0] {
    BUF_FREE     = 2'd0,
    BUF_FILLING  = 2'd1,
    BUF_DECODING = 2'd2,
    BUF_DRAINING = 2'd3
  } buf_state_e;

  // Counted events, one-cycle pulses
  typedef struct packed {
    logic discarded_disabled;
    logic dropped_no_header;
    logic dropped_bad_stream;
    logic dropped_no_buffer;
    logic dropped_no_bank;
    logic dropped_engine_busy;
    logic stale_header;
    logic over_length;
  } ingest_events_t;

  typedef struct packed {
    logic dropped_queue_full;
    logic discarded_ring_full;
    logic write_error;
  } dma_events_t;

  // Stream ports
  typedef struct packed {
    logic       tvalid;
    logic [7:0] tdata;
    logic [4:0] tuser;
    logic       tlast;
  } data_req_t;

  localparam int unsigned TUSER_ERASURE = 0;
  localparam int unsigned TUSER_ROW_START = 1;
  localparam int unsigned TUSER_RELIABILITY = 2;

  typedef struct packed {logic tready;} stream_rsp_t;

  typedef struct packed {
    logic                tvalid;
    logic [HEADER_W-1:0] tdata;
  } header_req_t;

  // Header fields
  localparam int unsigned HEADER_STREAM_LSB = 56;
  localparam int unsigned HEADER_STREAM_W = 8;

  // AXI4 write address and response channels
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic                  lock;
    logic [3:0]            cache;
    logic [2:0]            prot;
    logic [3:0]            qos;
  } axi_aw_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } axi_b_t;

  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;

  // Default 128-bit write master
  typedef struct packed {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } axi_w_t;

  typedef struct packed {
    axi_aw_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
  } axi_rsp_t;

  // APB4
  typedef struct packed {
    logic                  psel;
    logic                  penable;
    logic                  pwrite;
    logic [APB_ADDR_W-1:0] paddr;
    logic [2:0]            pprot;
    logic [APB_DATA_W-1:0] pwdata;
    logic [3:0]            pstrb;
  } apb_req_t;

  typedef struct packed {
    logic                  pready;
    logic [APB_DATA_W-1:0] prdata;
    logic                  pslverr;
  } apb_rsp_t;

  // Check bit pattern of data bit i: the weight-3 patterns of nine bits in ascending order, then the
  // weight-5 ones, so every column is odd and distinct from the unit columns of the check bits
  function automatic logic [BUF_CHECK_W-1:0] secded_column(input int unsigned data_bit);
    int unsigned found;
    found = 0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int pattern = 0; pattern < 2 ** BUF_CHECK_W; pattern++) begin
        if ($countones(pattern) == weight) begin
          if (found == data_bit) return BUF_CHECK_W'(pattern);
          found++;
        end
      end
    end
    return '0;
  endfunction

  // Data bits that feed check bit k
  function automatic logic [BUF_WORD_W-1:0] secded_row(input int unsigned check_bit);
    logic [BUF_WORD_W-1:0] row;
    for (int data_bit = 0; data_bit < BUF_WORD_W; data_bit++) begin
      logic [BUF_CHECK_W-1:0] column;
      column = secded_column(data_bit);
      row[data_bit] = column[check_bit];
    end
    return row;
  endfunction

  // GF(2^8) arithmetic
  localparam logic [8:0] GF_POLY = 9'h11d;

  function automatic symbol_t gf_mul(input symbol_t a, input symbol_t b);
    logic [14:0] product;
    product = '0;
    for (int bit_index = 0; bit_index < SYM_W; bit_index++) begin
      if (b[bit_index]) product ^= 15'(a) << bit_index;
    end
    for (int bit_index = 14; bit_index >= SYM_W; bit_index--) begin
      if (product[bit_index]) product ^= 15'(GF_POLY) << (bit_index - SYM_W);
    end
    return product[SYM_W-1:0];
  endfunction

  `include "dnd_gf_tables.svh"

  // alpha^power for any non-negative power
  function automatic symbol_t gf_pow_alpha(input int unsigned power);
    return gf_exp(8'(power % 255));
  endfunction

  // Largest pass count of a build
  function automatic int unsigned max_passes(build_t build);
    return build.engines > 1 ? MAX_PASSES : MAX_PASSES_ONE_ENGINE;
  endfunction

  // Syndrome banks of a build, one filling and one per engine
  function automatic int unsigned syndrome_banks(build_t build);
    return build.engines + 1;
  endfunction

  // Decode timing, in cycles
  function automatic int unsigned handoff_delay(build_t build);
    int unsigned lanes = build.chien_lanes;
    int unsigned first_pass;
    int unsigned release_end;
    // Worst pass-1 decode: a column codeword ahead in each engine stage, then the row itself
    first_pass = build.col_parity + (build.rows + lanes - 1) / lanes + 1
        + build.row_parity + (build.cols + lanes - 1) / lanes + 1 + 10;
    // Tlast to job, the decode, one row released, then the last column write and failure list
    release_end = 8 + first_pass + build.cols + 24;
    return release_end > build.rows + 8 ? release_end : build.rows + 8;
  endfunction

  function automatic int unsigned decode_latency(build_t build, int unsigned passes);
    int unsigned lanes = build.chien_lanes;
    int unsigned row_kes = build.row_parity;
    int unsigned row_chien = (build.cols + lanes - 1) / lanes;
    // Hand-off, and the bitmap capture and count after the last barrier
    int unsigned total = handoff_delay(build) + 4;
    for (int unsigned pass = 2; pass <= passes; pass++) begin
      bit          row_pass = pass % 2 == 1;
      int unsigned codewords = row_pass ? build.rows : build.cols;
      int unsigned parity = row_pass ? build.row_parity : build.col_parity;
      int unsigned length = row_pass ? build.cols : build.rows;
      int unsigned kes = parity;
      int unsigned chien = (length + lanes - 1) / lanes;
      int unsigned corrector = 2 * parity;
      // One codeword through every stage, 16 cycles of pipeline and the barrier cycle
      int unsigned single = kes + chien + corrector + 17;
      // Corrector bound, after two next-block rows in both engine stages at the pass start
      int unsigned pass_cycles = single + (codewords - 1) * corrector + 2 * (row_kes + row_chien);
      // Engine stage bound: the next block's rows at the worst phase, one more for the phase and
      // one left from the barrier, as the fixed point of span = work + rows(span) x cost
      for (int stage = 0; stage < 2; stage++) begin
        int unsigned occupancy = stage == 0 ? kes : chien;
        int unsigned cost = stage == 0 ? row_kes : row_chien;
        int unsigned work = single + (codewords - 1) * occupancy;
        int unsigned span = work;
        int unsigned next = work;
        do begin
          span = next;
          next = work + (span / build.cols + 2) * cost;
        end while (next != span);
        if (span > pass_cycles) pass_cycles = span;
      end
      total += pass_cycles;
    end
    return total;
  endfunction

endpackage

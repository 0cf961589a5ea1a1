// Top-level testbench model interface

/* verilator coverage_off */

package tb_top_pkg;

  // Model set-up
  import "DPI-C" function void tb_init(input int rows, input int cols, input int row_parity, input int col_parity,
                                       input int lanes, input int streams, input int engines, input int seed);
  import "DPI-C" function int tb_model_latency(input int passes);
  import "DPI-C" function int tb_model_handoff();
  import "DPI-C" function void tb_set_verbose(input int on);
  import "DPI-C" function void tb_consumer_follow(input int on);
  import "DPI-C" function void tb_model_reset();
  import "DPI-C" function longint tb_record_offset();

  // Blocks and their faults
  import "DPI-C" function int tb_block_new();
  import "DPI-C" function int tb_block_beats(input int id);
  import "DPI-C" function int tb_block_beat(input int id, input int index);
  import "DPI-C" function int tb_index(input int row, input int col);
  import "DPI-C" function void tb_block_errors(input int id, input int count, input int flagged_percent);
  import "DPI-C" function void tb_block_row_errors(input int id, input int row, input int first_col,
                                                   input int count, input int step, input int flagged);
  import "DPI-C" function void tb_block_flag(input int id, input int index);
  import "DPI-C" function void tb_block_reliability(input int id, input int index, input int value);
  import "DPI-C" function void tb_block_row_reliability(input int id, input int row, input int first_col,
                                                        input int count, input int step, input int value);
  import "DPI-C" function int tb_block_reliability_of(input int id, input int index);
  import "DPI-C" function void tb_block_insert(input int id, input int index);
  import "DPI-C" function void tb_block_delete(input int id, input int index, input int count);
  import "DPI-C" function void tb_block_mark(input int id, input int index, input int on);
  import "DPI-C" function void tb_block_truncate(input int id, input int count);
  import "DPI-C" function void tb_block_extend(input int id, input int count);
  import "DPI-C" function int tb_block_join(input int first, input int second);
  import "DPI-C" function void tb_block_exact(input int id);
  import "DPI-C" function int tb_block_lost_rows(input int id);
  import "DPI-C" function int tb_block_corrects(input int id, input int passes);
  import "DPI-C" function void tb_block_not_exact(input int id);

  // Planted row patterns
  import "DPI-C" function int tb_last_block();
  import "DPI-C" function void tb_block_row_codeword(input int id, input int row, input int first_col, input int value);
  import "DPI-C" function void tb_block_row_parity_image(input int id, input int row, input int power,
                                                         input int value);
  import "DPI-C" function void tb_block_row_first_syndrome(input int id, input int row, input int value);

  // Decode trace of one block in the model
  import "DPI-C" function int tb_trace_block(input int id);
  import "DPI-C" function int tb_trace_word(input int pass, input int index, output int erasures, output int errors,
                                            output int reg_length);
  import "DPI-C" function int tb_trace_pass_failures(input int pass);
  import "DPI-C" function int tb_trace_erasure_list(input int pass);
  import "DPI-C" function int tb_trace_lost_rows(input int pass);
  import "DPI-C" function int tb_trace_row_lost(input int row);
  import "DPI-C" function int tb_trace_row_flags(input int row);
  import "DPI-C" function int tb_trace_rows_received();
  import "DPI-C" function int tb_trace_rows_one_late(input int first);
  import "DPI-C" function int tb_trace_over_length();
  import "DPI-C" function int tb_trace_rows_failed();
  import "DPI-C" function int tb_trace_cols_failed();
  import "DPI-C" function int tb_trace_column_errors(input int pass, input int col);
  import "DPI-C" function int tb_trace_row_roots(input int row, output int reg_length, output int degree,
                                                 output int roots_valid);
  import "DPI-C" function int tb_trace_rank(input int row, input int col);
  import "DPI-C" function int tb_trace_row_score(input int row);
  import "DPI-C" function int tb_trace_row_candidates(input int row);
  import "DPI-C" function int tb_trace_row_list(input int row, input int index);
  import "DPI-C" function int tb_trace_failed_count(input int pass);
  import "DPI-C" function int tb_trace_failed_row(input int pass, input int index);
  import "DPI-C" function int tb_trace_erasure(input int pass, input int index, input int slot);

  // Row placement against the block as sent
  import "DPI-C" function void tb_place_keep(input int id);
  import "DPI-C" function int tb_place_frame(input int id, input int raw_mode, input int passes);
  import "DPI-C" function int tb_place_rows_received();
  import "DPI-C" function int tb_place_row_lost(input int row);
  import "DPI-C" function int tb_place_stored_source(input int id, input int row);
  import "DPI-C" function int tb_place_model_source(input int id, input int row);
  import "DPI-C" function int tb_place_delivered_source(input int id, input longint slot_address, input int row);
  import "DPI-C" function int tb_place_row_failed(input int handoff_state, input int row);
  import "DPI-C" function int tb_place_col_failed(input int handoff_state, input int col);

  // Configuration
  import "DPI-C" function void tb_cfg_enable(input int on);
  import "DPI-C" function void tb_cfg_raw(input int on);
  import "DPI-C" function void tb_cfg_passes(input int passes);
  import "DPI-C" function void tb_cfg_policy(input int pass, input int policy);
  import "DPI-C" function void tb_cfg_ring(input int stream, input longint base, input int slots,
                                           input int stride);
  import "DPI-C" function void tb_cfg_threshold(input int count, input int value);
  import "DPI-C" function void tb_cfg_confidence(input int cutoff, input int row_limit, input int col_limit);
  import "DPI-C" function int tb_cfg_confidence_value();
  import "DPI-C" function void tb_cfg_inject(input int enable, input int word, input int bit_a, input int bit_b);
  import "DPI-C" function int tb_cfg_inject_value();
  import "DPI-C" function int tb_cfg_write_count();
  import "DPI-C" function void tb_cfg_write(input int index, output int address, output int data);
  import "DPI-C" function int tb_cfg_ctrl_value();
  import "DPI-C" function int tb_cfg_passes_active();
  import "DPI-C" function void tb_cfg_committed();
  import "DPI-C" function void tb_cfg_commit_at(input longint cycle);
  import "DPI-C" function void tb_cfg_due(input longint cycle);
  import "DPI-C" function int tb_commit_timed_status();
  import "DPI-C" function longint tb_ring_base(input int stream);
  import "DPI-C" function int tb_reg(input int which, input int stream, input int count);
  import "DPI-C" function longint tb_reg_expected(input int which, input int stream, input int count);
  import "DPI-C" function int tb_commit_expected();
  import "DPI-C" function int tb_ring_pending_mask();
  import "DPI-C" function int tb_switch_rises(input int stream);
  import "DPI-C" function int tb_stat_crossings(input int stream, input int count);
  import "DPI-C" function void tb_buffers_free_at(input longint cycle);

  // Port traffic
  import "DPI-C" function void tb_header(input longint cycle, input longint value);
  import "DPI-C" function int tb_block_start(input int id, input longint arrival);
  import "DPI-C" function int tb_block_sent(input int id, input longint tlast);
  import "DPI-C" function int tb_expected_pending();
  import "DPI-C" function void tb_consumer_written(input int stream, input int value);
  import "DPI-C" function void tb_consumer_access(input int stream, input int value, input longint access_cycle);
  import "DPI-C" function void tb_output_due(input longint now);
  import "DPI-C" function int tb_block_discarded(input int id);
  import "DPI-C" function int tb_discards();
  import "DPI-C" function int tb_ring_checks(input int which);
  import "DPI-C" function longint tb_block_check_cycle(input int id);
  import "DPI-C" function int tb_ring_slots(input int stream);
  import "DPI-C" function void tb_switch_cleared(input int stream);
  import "DPI-C" function int tb_consumer_due(output int stream, output int value);
  import "DPI-C" function void tb_mem_write(input longint address, input bit [255:0] data,
                                            input bit [31:0] strobe, input int bytes);
  import "DPI-C" function void tb_mem_response(input longint address, input int bytes, input longint now,
                                               input int response);

  // Results
  import "DPI-C" function void tb_check(input int condition, input string name);
  import "DPI-C" function int tb_failed();
  import "DPI-C" function int tb_passed();
  import "DPI-C" function int tb_records();
  import "DPI-C" function int tb_drops();
  import "DPI-C" function int tb_blocks_in();
  import "DPI-C" function int tb_write_errors();
  import "DPI-C" function int tb_near_calls();
  import "DPI-C" function int tb_delivered_differ();
  import "DPI-C" function void tb_finish();

  // Memory protection
  import "DPI-C" function void tb_block_upset(input int id, input int word, input int bit_index);
  import "DPI-C" function int tb_upset_count(input int buffer);
  import "DPI-C" function int tb_upset(input int buffer, input int index);
  import "DPI-C" function void tb_upset_applied();
  import "DPI-C" function int tb_upsets(input int which);
  import "DPI-C" function int tb_block_memory(input int id, input int which);

  // Engines, banks and the records of single blocks
  import "DPI-C" function int tb_model_engines();
  import "DPI-C" function int tb_engine_preferred();
  import "DPI-C" function int tb_engine_choice(input longint tlast, output int busy);
  import "DPI-C" function longint tb_engine_complete(input int engine);
  import "DPI-C" function int tb_bank_choice(input longint arrival);
  import "DPI-C" function longint tb_bank_free_at(input int bank);
  import "DPI-C" function int tb_block_model(input int id, input int which);
  import "DPI-C" function longint tb_block_cycle(input int id, input int which);
  import "DPI-C" function longint tb_block_record(input int id, input int which);

  // Register selectors, in the order the model glue lists them
  typedef enum int {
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
  } reg_select_e;

  // Model outcomes
  localparam int OUTCOME_DECODED = 0;
  localparam int OUTCOME_DROP_RECORD = 1;

  // Views of a block in the model, its cycles and its record
  localparam int MODEL_ENGINE = 0;
  localparam int MODEL_BUSY = 1;
  localparam int MODEL_BANK = 2;
  localparam int MODEL_DROP_REASON = 3;
  localparam int MODEL_OUTCOME = 4;
  localparam int CYCLE_ARRIVAL = 0;
  localparam int CYCLE_TLAST = 1;
  localparam int CYCLE_READY = 2;
  localparam int RECORD_ORDER = 0;
  localparam int RECORD_FLAGS = 1;
  localparam int RECORD_DECODE_TIME = 2;
  localparam int RECORD_DRAIN_TIME = 3;
  localparam int RECORD_PASSES = 4;
  localparam int RECORD_ARRIVAL_TIME = 5;
  localparam int RECORD_MEMORY_CORRECTED = 6;
  localparam int RECORD_MEMORY_UNCORRECTABLE = 7;
  localparam int RECORD_POLICY = 8;
  localparam int RECORD_CONFIDENCE = 9;
  localparam int RECORD_ROWS_FIRST_PASS_ERRORS = 10;
  localparam int RECORD_ROWS_UNCORRECTABLE = 11;
  localparam int RECORD_COLS_UNCORRECTABLE = 12;
  localparam int RECORD_SYMBOLS_CORRECTED = 13;
  localparam int RECORD_ERASURES_USED = 14;
  localparam int RECORD_ROWS_MARKED = 15;
  localparam int RECORD_COLS_MARKED = 16;
  localparam int RECORD_MATCHES_MODEL = 17;
  localparam int RECORD_BYTES_NOT_AS_SENT = 18;

  // Rules of the model that drop a block for ENGINE_BUSY
  localparam int BUSY_NONE = 0;
  localparam int BUSY_HANDOFF = 1;
  localparam int BUSY_ENGINES = 2;
  localparam int BUSY_RESERVE = 3;

  // Codeword states of the decode trace
  localparam int WORD_FAILED = 0;
  localparam int WORD_ACCEPTED = 1;
  localparam int WORD_LOST = 2;

  // Interrupt causes
  localparam int INT_COMMIT_DONE = 0;
  localparam int INT_COMMIT_ERROR = 1;
  localparam int INT_PRODUCER = 2;
  localparam int INT_RING_SWITCH = 3;
  localparam int INT_THRESHOLD = 4;
  localparam int INT_WRITE_ERROR = 5;
  localparam int INT_DROP = 6;
  localparam int INT_MEMORY_CORRECTED = 7;
  localparam int INT_MEMORY_UNCORRECTABLE = 8;

  // COMMIT_STATUS fields
  localparam int COMMIT_STATUS_PASSES = 0;
  localparam int COMMIT_STATUS_POLICY = 1;
  localparam int COMMIT_STATUS_CONFIDENCE = 2;
  localparam int COMMIT_STATUS_LAYOUT_LSB = 8;
  localparam int COMMIT_STATUS_SWITCH_LSB = 16;

  localparam int POLICY_NONE = 0;
  localparam int POLICY_FLAGS = 1;
  localparam int POLICY_FAILED = 2;
  localparam int POLICY_WEIGHTED = 3;

  // Limit that stands for the build's parity count
  localparam int LIMIT_BUILD = -1;

endpackage

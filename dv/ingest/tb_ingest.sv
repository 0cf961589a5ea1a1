// Ingest unit testbench

module tb_ingest #(
    parameter int ENGINES = dnd_pkg::BUILD_DEFAULT.engines
);

  import dnd_pkg::*;

  localparam build_t BUILD = '{
      rows: BUILD_DEFAULT.rows,
      cols: BUILD_DEFAULT.cols,
      row_parity: BUILD_DEFAULT.row_parity,
      col_parity: BUILD_DEFAULT.col_parity,
      chien_lanes: BUILD_DEFAULT.chien_lanes,
      streams: BUILD_DEFAULT.streams,
      engines: ENGINES
  };
  localparam int ROWS = BUILD.rows;
  localparam int COLS = BUILD.cols;
  localparam int WORDS = buffer_words(BUILD);
  localparam int HANDOFF_DELAY = handoff_delay(BUILD);
  localparam int LIST = MAX_PARITY;
  localparam longint WATCHDOG_CYCLES = 2_500_000;
  localparam int CODE_CHUNKS = (BUF_CODE_W + 31) / 32;
  localparam int BANKS = ENGINES + 1;
  localparam longint SOON_SPAN = longint'(ROWS * COLS + 1);

  // Block kinds and reference fields, kept in step with ingest_ref.c
  localparam int KIND_CLEAN = 0;
  localparam int KIND_ERRORS = 1;
  localparam int KIND_INSERTED = 2;
  localparam int KIND_DROPPED = 3;
  localparam int KIND_MISSING_MARK = 4;
  localparam int KIND_FALSE_MARK = 5;
  localparam int KIND_CUT_50 = 6;
  localparam int KIND_CUT_100 = 7;
  localparam int KIND_ONE_BYTE_ROWS = 8;
  localparam int KIND_TRUNCATED = 9;
  localparam int KIND_OVER_LENGTH = 10;
  localparam int KIND_FLAGS = 11;
  localparam int KIND_PAUSE = 12;
  localparam int KIND_SHORT = 13;
  localparam int KIND_MIXED = 14;
  localparam int KIND_TINY = 15;
  localparam int KIND_FALSE_1 = 16;
  localparam int KIND_FALSE_2 = 17;
  localparam int KIND_FALSE_45 = 18;
  localparam int KIND_FALSE_46 = 19;
  localparam int KIND_DOUBLE_MARK = 20;
  localparam int KIND_CUT_91 = 21;
  localparam int KIND_CUT_120 = 22;
  localparam int KIND_CUT_136 = 23;
  localparam int KIND_TLAST_MARK = 24;
  localparam int KIND_FALSE_137 = 25;
  localparam int KIND_FALSE_150 = 26;
  localparam int KIND_FALSE_170 = 27;
  localparam int KIND_FALSE_180 = 28;
  localparam int KIND_FALSE_181 = 29;
  localparam int KIND_EARLY_DOUBLE = 30;
  localparam int KIND_STRAY_1 = 31;
  localparam int KIND_STRAY_50 = 32;
  localparam int KIND_STRAY_90 = 33;
  localparam int KIND_STRAY_91 = 34;
  localparam int KIND_STRAY_136 = 35;
  localparam int KIND_STRAY_150 = 36;
  localparam int KIND_STRAY_181 = 37;
  localparam int KIND_CUT_THEN_FALSE = 38;
  localparam int KIND_FULL_TLAST_MARK = 39;
  localparam int KIND_LAST_ROW_FALSE_150 = 40;
  localparam int KIND_ONE_BEAT_OVER = 41;
  localparam int KIND_TIE_REANCHOR = 42;
  localparam int KIND_JUMP_PAST_LAST = 43;
  localparam int KIND_RANKED_ROWS = 44;
  localparam int KIND_MANY_FAILED = 45;
  localparam int KIND_LAST_ROW_FAILS = 46;

  // Pass-1 policies by their POLICY codes
  localparam int POLICY_NONE = 0;
  localparam int POLICY_FLAGS = 1;
  localparam int POLICY_WEIGHTED = 3;

  localparam int ROW_INTACT = 1;
  localparam int ROW_LOST = 2;
  localparam int ROW_SKIPPED = 3;
  localparam int ROW_MISSING = 4;

  localparam int HANDOFF_ROWS_RECEIVED = 0;
  localparam int HANDOFF_OVER_LENGTH = 1;
  localparam int HANDOFF_LOST_ROWS = 2;
  localparam int HANDOFF_FIRST_ERRORS = 3;
  localparam int HANDOFF_SYMBOLS = 4;
  localparam int HANDOFF_ERASURES = 5;
  localparam int HANDOFF_FAIL_COUNT = 6;
  localparam int HANDOFF_FAIL_ROW = 7;

  // Outcomes a block is given at its first beat
  localparam int FIRST_ADMIT = 0;
  localparam int FIRST_DISABLED = 1;
  localparam int FIRST_NO_HEADER = 2;
  localparam int FIRST_BAD_STREAM = 3;
  localparam int FIRST_NO_BUFFER = 4;
  localparam int FIRST_NO_BANK = 5;
  localparam int FIRST_OUTCOMES = 6;
  localparam logic [7:0] BAD_STREAM_TAG = 8'hff;

  import "DPI-C" function void ingest_ref_seed(input int seed);
  import "DPI-C" function int ingest_ref_random(input int bound);
  import "DPI-C" function void ingest_ref_settings(
    input int cutoff,
    input int row_limit,
    input int col_limit,
    input int cut
  );
  import "DPI-C" function int ingest_ref_block(
    input int slot,
    input int kind,
    input int policy,
    input int raw_mode
  );
  import "DPI-C" function int ingest_ref_confidence(input int slot);
  import "DPI-C" function void ingest_ref_many_failed_rows(input int rows);
  import "DPI-C" function int ingest_ref_row_score(
    input int slot,
    input int row
  );
  import "DPI-C" function int ingest_ref_legacy_differences(input int slot);
  import "DPI-C" function int ingest_ref_candidates(
    input int slot,
    input int row
  );
  import "DPI-C" function int ingest_ref_beat(
    input int slot,
    input int index
  );
  import "DPI-C" function int ingest_ref_pause(
    input int slot,
    input int index
  );
  import "DPI-C" function int ingest_ref_code_column(input int code_bit);
  import "DPI-C" function void ingest_ref_inject(
    input int slot,
    input int enable,
    input int word,
    input int bit_a,
    input int bit_b
  );
  import "DPI-C" function int ingest_ref_word_written(
    input int slot,
    input int word
  );
  import "DPI-C" function int ingest_ref_stored_word(
    input int slot,
    input int word,
    input int flipped,
    input int chunk
  );
  import "DPI-C" function int ingest_ref_col_syndrome(
    input int slot,
    input int col,
    input int lane
  );
  import "DPI-C" function int ingest_ref_row_state(
    input int slot,
    input int row
  );
  import "DPI-C" function int ingest_ref_row_syndrome(
    input int slot,
    input int row,
    input int lane
  );
  import "DPI-C" function int ingest_ref_raw_syndrome(
    input int slot,
    input int row,
    input int lane
  );
  import "DPI-C" function int ingest_ref_row_info(
    input int slot,
    input int row,
    input int field
  );
  import "DPI-C" function int ingest_ref_over_length(input int slot);
  import "DPI-C" function int ingest_ref_rows_lost(input int slot);
  import "DPI-C" function int ingest_ref_rows_misplaced(input int slot);
  import "DPI-C" function int ingest_ref_job_erasures(
    input int slot,
    input int row
  );
  import "DPI-C" function int ingest_ref_job_cut(
    input int slot,
    input int row
  );
  import "DPI-C" function int ingest_ref_handoff(
    input int slot,
    input int field
  );
  import "DPI-C" function void ingest_ref_decode_load(
    input int lane,
    input int syndrome,
    input int erasure
  );
  import "DPI-C" function int ingest_ref_decode(
    input int erasure_count,
    input int cut
  );
  import "DPI-C" function int ingest_ref_decode_field(input int field);
  import "DPI-C" function void ingest_ref_engines(input int engines);
  import "DPI-C" function int ingest_ref_choose(
    input int handoff_waiting,
    input longint tlast,
    input longint done_0,
    input longint done_1
  );

  // Clock, reset and time
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  time_t now = '0;
  longint cycle = 0;
  int passed = 0;
  int failed = 0;
  int seed = 1;
  int engine_latency = 60;
  int decode_cycles = 3000;

  always #1 clk = !clk;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    now   <= now + 1'b1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("[ingest] watchdog expired at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // Design under test
  data_req_t                        data_req;
  stream_rsp_t                      data_rsp;
  header_req_t                      header_req;
  stream_rsp_t                      header_rsp;
  cfg_t                             cfg;
  logic                             block_open;
  logic                             block_end;
  logic                             free_valid;
  logic           [   BUF_ID_W-1:0] free_buffer;
  logic                             alloc;
  logic                             buf_write_valid;
  buf_write_t                       buf_write;
  logic                             fill_done;
  logic                             fill_drop;
  logic           [   BUF_ID_W-1:0] fill_buffer;
  logic                             bind_valid;
  logic           [     BANK_W-1:0] bind_bank;
  logic                             col_rd_valid;
  logic           [     BANK_W-1:0] col_rd_bank;
  logic           [    INDEX_W-1:0] col_rd_index;
  syndromes_t                       col_rd_data;
  logic                             col_wr_valid;
  logic           [     BANK_W-1:0] col_wr_bank;
  logic           [    INDEX_W-1:0] col_wr_index;
  syndromes_t                       col_wr_data;
  logic                             row_wr_valid;
  logic           [     BANK_W-1:0] row_wr_bank;
  logic           [    INDEX_W-1:0] row_wr_index;
  syndromes_t                       row_wr_syndrome;
  row_info_t                        row_wr_info;
  logic                             lost_valid;
  logic           [     BANK_W-1:0] lost_bank;
  logic           [    INDEX_W-1:0] lost_index;
  logic                             missing_valid;
  logic           [     BANK_W-1:0] missing_bank;
  logic           [      INDEX_W:0] missing_from;
  logic                             first_job_valid;
  logic                             first_job_ready;
  job_t                             first_job;
  logic                             first_result_valid;
  result_t                          first_result;
  logic           [MAX_ENGINES-1:0] engine_release;
  logic           [MAX_ENGINES-1:0] engine_release_soon;
  logic           [MAX_ENGINES-1:0] bank_release_valid;
  logic           [MAX_ENGINES-1:0][BANK_W-1:0] bank_release;
  logic                             handoff_valid;
  handoff_t                         handoff;
  logic                             arrival_valid;
  block_ctx_t                       arrival;
  logic           [MAX_STREAMS-1:0] ring_pending = '0;
  logic           [MAX_STREAMS-1:0] ring_epoch = '0;
  logic           [MAX_STREAMS-1:0] ring_capture;
  logic           [MAX_STREAMS-1:0] capture_last = '0;
  logic                             drop_room = 1'b1;
  logic                             drop_room_last = 1'b1;
  bit                               queue_full = 1'b0;
  bit                               change_forced = 1'b0;
  ingest_events_t                   events;

  dnd_ingest #(
      .BUILD(BUILD)
  ) u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .data_req_i           (data_req),
      .data_rsp_o           (data_rsp),
      .header_req_i         (header_req),
      .header_rsp_o         (header_rsp),
      .cfg_i                (cfg),
      .ring_pending_i       (ring_pending),
      .ring_epoch_i         (ring_epoch),
      .block_open_o         (block_open),
      .block_end_o          (block_end),
      .now_i                (now),
      .free_valid_i         (free_valid),
      .free_buffer_i        (free_buffer),
      .alloc_o              (alloc),
      .buf_write_valid_o    (buf_write_valid),
      .buf_write_o          (buf_write),
      .fill_done_o          (fill_done),
      .fill_drop_o          (fill_drop),
      .fill_buffer_o        (fill_buffer),
      .bind_valid_o         (bind_valid),
      .bind_bank_o          (bind_bank),
      .col_rd_valid_o       (col_rd_valid),
      .col_rd_bank_o        (col_rd_bank),
      .col_rd_index_o       (col_rd_index),
      .col_rd_data_i        (col_rd_data),
      .col_wr_valid_o       (col_wr_valid),
      .col_wr_bank_o        (col_wr_bank),
      .col_wr_index_o       (col_wr_index),
      .col_wr_data_o        (col_wr_data),
      .row_wr_valid_o       (row_wr_valid),
      .row_wr_bank_o        (row_wr_bank),
      .row_wr_index_o       (row_wr_index),
      .row_wr_syndrome_o    (row_wr_syndrome),
      .row_wr_info_o        (row_wr_info),
      .lost_valid_o         (lost_valid),
      .lost_bank_o          (lost_bank),
      .lost_index_o         (lost_index),
      .missing_valid_o      (missing_valid),
      .missing_bank_o       (missing_bank),
      .missing_from_o       (missing_from),
      .first_job_valid_o    (first_job_valid),
      .first_job_ready_i    (first_job_ready),
      .first_job_o          (first_job),
      .first_result_valid_i (first_result_valid),
      .first_result_i       (first_result),
      .engine_release_i     (engine_release),
      .engine_release_soon_i(engine_release_soon),
      .bank_release_valid_i (bank_release_valid),
      .bank_release_i       (bank_release),
      .handoff_valid_o      (handoff_valid),
      .handoff_o            (handoff),
      .drop_room_i          (drop_room),
      .arrival_valid_o      (arrival_valid),
      .arrival_o            (arrival),
      .ring_capture_o       (ring_capture),
      .events_o             (events)
  );

  // Pass and fail bookkeeping
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("[ingest] FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  // Confidence settings in the CONFIDENCE register layout
  function automatic int confidence_word(input confidence_cfg_t confidence);
    return int'(confidence.cutoff) | int'(confidence.row_limit) << 8
        | int'(confidence.col_limit) << 16;
  endfunction

  // Stored word of the reference, with or without the block's test flip
  function automatic logic [BUF_CODE_W-1:0] reference_word(input int slot, input int word,
                                                           input bit flipped);
    logic [CODE_CHUNKS*32-1:0] pieces;
    for (int chunk = 0; chunk < CODE_CHUNKS; chunk++) begin
      pieces[chunk*32+:32] = 32'(ingest_ref_stored_word(slot, word, int'(flipped), chunk));
    end
    return pieces[BUF_CODE_W-1:0];
  endfunction

  // Check the reference's code columns against the testbench code and the listed values
  task automatic check_code_columns();
    int listed_bit[8] = '{0, 1, 2, 3, 4, 84, 85, 86};
    int listed_column[8] = '{7, 11, 13, 14, 19, 31, 47, 55};
    int errors = 0;
    for (int code_bit = 0; code_bit < BUF_CODE_W; code_bit++) begin
      if (ingest_ref_code_column(code_bit) != int'(tb_word_code_pkg::COLUMNS[code_bit])) errors++;
    end
    foreach (listed_bit[entry]) begin
      if (ingest_ref_code_column(listed_bit[entry]) != listed_column[entry]) errors++;
    end
    check(errors == 0, $sformatf("reference code columns: %0d against the listing", errors));
    $display("[ingest] reference code columns checked, data bit 127 has column %0d",
             ingest_ref_code_column(BUF_WORD_W - 1));
  endtask

  // Rows a single framing fault may cost, or -1 where the kind has no such bound
  function automatic int fault_cost(input int kind);
    case (kind)
      KIND_CLEAN: return 0;
      KIND_INSERTED, KIND_DROPPED, KIND_FALSE_MARK: return 1;
      KIND_FALSE_1, KIND_FALSE_2, KIND_FALSE_45, KIND_FALSE_46: return 1;
      KIND_MISSING_MARK, KIND_DOUBLE_MARK: return 2;
      KIND_CUT_50, KIND_CUT_91, KIND_CUT_100, KIND_CUT_120, KIND_CUT_136: return 2;
      KIND_FALSE_137, KIND_FALSE_150, KIND_FALSE_170, KIND_FALSE_180, KIND_FALSE_181: return 2;
      KIND_EARLY_DOUBLE: return 4;
      KIND_STRAY_1, KIND_STRAY_50, KIND_STRAY_90: return 1;
      KIND_CUT_THEN_FALSE: return 2;
      KIND_FULL_TLAST_MARK: return 0;
      KIND_LAST_ROW_FALSE_150, KIND_ONE_BEAT_OVER: return 1;
      KIND_TIE_REANCHOR: return 2;
      default: return -1;
    endcase
  endfunction

  // Check that the framing rules cost no more rows than the fault, and keep later rows in place
  task automatic check_fault_cost(input int slot, input int kind, input int number);
    int lost = ingest_ref_rows_lost(slot);
    int misplaced = ingest_ref_rows_misplaced(slot);
    int expected = fault_cost(kind);
    if (expected < 0) return;
    check(lost == expected && misplaced == 0, $sformatf(
          "block %0d kind %0d framing costs %0d rows with %0d misplaced, expected %0d and none",
          number,
          kind,
          lost,
          misplaced,
          expected
          ));
  endtask

  // Rows received, over-length flag and lost rows of the end-of-block cases, worked from the framing rules
  function automatic bit rule_case(input int kind, output int rows_received, output int over_length,
                                   output int lost);
    case (kind)
      KIND_TLAST_MARK: begin
        // The disregarded mark is the 183rd byte of row 149, and rows 150 to 207 are missing
        rows_received = 150;
        over_length = 0;
        lost = ROWS - 149;
      end
      KIND_FULL_TLAST_MARK: begin
        rows_received = ROWS;
        over_length = 0;
        lost = 0;
      end
      KIND_LAST_ROW_FALSE_150: begin
        rows_received = ROWS;
        over_length = 0;
        lost = 1;
      end
      KIND_ONE_BEAT_OVER: begin
        rows_received = ROWS;
        over_length = 1;
        lost = 1;
      end
      KIND_TIE_REANCHOR: begin
        rows_received = ROWS;
        over_length = 1;
        lost = 2;
      end
      KIND_JUMP_PAST_LAST: begin
        // Rows 205 + round(455 / 182) = 208, so rows 206 and 207 are skipped
        rows_received = ROWS;
        over_length = 0;
        lost = 3;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Check the reference against the rules for the end-of-block cases
  task automatic check_rule_case(input int slot, input int kind, input int number);
    int rows_received;
    int over_length;
    int lost;
    if (!rule_case(kind, rows_received, over_length, lost)) return;
    check(ingest_ref_handoff(slot, HANDOFF_ROWS_RECEIVED) == rows_received
            && ingest_ref_handoff(slot, HANDOFF_OVER_LENGTH) == over_length
            && ingest_ref_rows_lost(slot) == lost && ingest_ref_rows_misplaced(slot) == 0,
          $sformatf(
          "block %0d kind %0d reference gives %0d rows received, over-length %0d, %0d lost, expected %0d, %0d, %0d",
          number,
          kind,
          ingest_ref_handoff(
              slot, HANDOFF_ROWS_RECEIVED
          ),
          ingest_ref_handoff(
              slot, HANDOFF_OVER_LENGTH
          ),
          ingest_ref_rows_lost(
              slot
          ),
          rows_received,
          over_length,
          lost
          ));
  endtask

  // Blocks in flight
  typedef struct {
    int                  slot;
    int                  kind;
    int                  number;
    logic [HEADER_W-1:0] header;
    longint              tlast_cycle;
    bit                  ended;
    bit                  expect_keep;
    bit                  arrived;
    int                  buffer;
    int                  bank;
    int                  next_job_row;
    bit                  done;
    bit                  ring_change;
    bit                  ring_epoch;
    int                  first_outcome;
    inject_cfg_t         inject;
    int                  inject_flips;
    bit                  inject_written;
    int                  beats;
    int                  beats_seen;
    bit                  recorded;
    bit                  started;
    longint              first_cycle;
    drop_reason_e        expect_reason;
    int                  expect_bank;
    int                  expect_engine;
    longint              span;
    longint              free_from;
    int                  tune[MAX_ENGINES];
    int                  policy;
    confidence_cfg_t     confidence;
  } block_t;

  block_t blocks          [$];
  int     block_count = 0;

  // Test flip named for the next block, with the bits it must leave flipped in its word
  inject_cfg_t named_inject = '0;
  int named_flips = -1;
  bit named_written = 1'b0;
  int named_flips_sent = 0;
  int named_flips_checked = 0;

  task automatic name_flip(input int word, input int bit_a, input int bit_b, input int flips,
                           input bit written);
    named_inject = '{enable: 1'b1, word: BUF_ADDR_W'(word), bit_a: CODE_BIT_W'(bit_a),
                     bit_b: CODE_BIT_W'(bit_b)};
    named_flips = flips;
    named_written = written;
  endtask

  // Buffer pool model: four buffers cleared after use
  localparam int POOL_FREE = 0;
  localparam int POOL_FILLING = 1;
  localparam int POOL_HELD = 2;

  logic [BUF_CODE_W-1:0] memory[BUF_COUNT][WORDS];
  bit written[BUF_COUNT][WORDS];
  int pool_state[BUF_COUNT];
  longint pool_free_at[BUF_COUNT];

  // Offer a free buffer also while the unit is in reset, so one is on offer in the first cycle after it.
  // Offer none while a block is to be dropped for want of a buffer.
  bit buffers_withheld = 1'b0;

  always_ff @(posedge clk) begin
    free_valid <= 1'b0;
    for (int buffer = BUF_COUNT - 1; buffer >= 0; buffer--) begin
      if (pool_state[buffer] == POOL_FREE && !buffers_withheld
          && !(rst_n && alloc && free_buffer == BUF_ID_W'(buffer))) begin
        free_valid  <= 1'b1;
        free_buffer <= BUF_ID_W'(buffer);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (alloc) begin
        if (!free_valid || pool_state[free_buffer] != POOL_FREE) begin
          check(1'b0, "alloc of a buffer that is not free");
        end
        pool_state[free_buffer] = POOL_FILLING;
      end
      if (buf_write_valid) begin
        if (pool_state[buf_write.buffer] != POOL_FILLING || int'(buf_write.addr) >= WORDS
            || written[buf_write.buffer][buf_write.addr]) begin
          check(1'b0, $sformatf(
                "buffer write to %0d word %0d not allowed", buf_write.buffer, buf_write.addr));
        end else begin
          memory[buf_write.buffer][buf_write.addr]  = buf_write.data;
          written[buf_write.buffer][buf_write.addr] = 1'b1;
        end
      end
      for (int buffer = 0; buffer < BUF_COUNT; buffer++) begin
        if (pool_state[buffer] == POOL_HELD && cycle >= pool_free_at[buffer]) begin
          for (int word = 0; word < WORDS; word++) begin
            memory[buffer][word]  = '0;
            written[buffer][word] = 1'b0;
          end
          pool_state[buffer] = POOL_FREE;
        end
      end
    end
  end

  // Syndrome store model: three banks, invalid entries read as zero
  syndromes_t col_syndrome[BANK_COUNT] [ROWS];
  bit         col_valid   [BANK_COUNT] [ROWS];
  syndromes_t row_syndrome[BANK_COUNT] [ROWS];
  row_info_t  row_info    [BANK_COUNT] [ROWS];
  bit         row_valid   [BANK_COUNT] [ROWS];
  bit         row_lost    [BANK_COUNT] [ROWS];
  bit         bank_bound  [BANK_COUNT];

  always @(posedge clk) begin
    if (rst_n) begin
      col_rd_data <= col_rd_valid && col_valid[col_rd_bank][col_rd_index]
                   ? col_syndrome[col_rd_bank][col_rd_index] : '0;
      if (col_wr_valid) begin
        if (!bank_bound[col_wr_bank] || int'(col_wr_index) >= COLS) begin
          check(1'b0, "column write outside its bank");
        end
        col_syndrome[col_wr_bank][col_wr_index] = col_wr_data;
        col_valid[col_wr_bank][col_wr_index] = 1'b1;
      end
      if (row_wr_valid) begin
        if (!bank_bound[row_wr_bank] || int'(row_wr_index) >= ROWS) begin
          check(1'b0, "row write outside its bank");
        end
        row_syndrome[row_wr_bank][row_wr_index] = row_wr_syndrome;
        row_info[row_wr_bank][row_wr_index] = row_wr_info;
        row_valid[row_wr_bank][row_wr_index] = 1'b1;
      end
      if (lost_valid) begin
        row_lost[lost_bank][lost_index] = 1'b1;
      end
      if (missing_valid) begin
        for (int row = 0; row < ROWS; row++) begin
          if (row >= int'(missing_from)) row_lost[missing_bank][row] = 1'b1;
        end
      end
      if (bind_valid) begin
        if (bank_bound[bind_bank] || int'(bind_bank) >= BANKS) check(1'b0, "bind of a bank in use");
        bank_bound[bind_bank] = 1'b1;
        for (int index = 0; index < ROWS; index++) begin
          col_valid[bind_bank][index] = 1'b0;
          row_valid[bind_bank][index] = 1'b0;
          row_lost[bind_bank][index]  = 1'b0;
        end
      end
    end
  end

  // Scheduler model: each engine decodes its block for the block's span, then frees its bank. Its
  // state changes only at clock edges, so the unit samples it as it would sample the schedulers.
  bit     engine_busy_q [MAX_ENGINES] = '{default: 1'b0};
  longint engine_done_q [MAX_ENGINES] = '{default: 0};
  int     engine_bank_q [MAX_ENGINES] = '{default: 0};
  int     engine_block_q[MAX_ENGINES] = '{default: 0};
  longint bank_span_q   [ BANK_COUNT] = '{default: 0};

  for (genvar engine = 0; engine < MAX_ENGINES; engine++) begin : g_engine_model
    logic start;
    assign start = handoff_valid && !handoff.dropped && int'(handoff.engine) == engine;
    if (engine < ENGINES) begin : g_built
      assign engine_release[engine] = !start
          && (!engine_busy_q[engine] || engine_done_q[engine] <= cycle + 1);
      assign engine_release_soon[engine] = start ? bank_span_q[handoff.bank] <= SOON_SPAN
          : !engine_busy_q[engine] || engine_done_q[engine] <= cycle + SOON_SPAN;
      assign bank_release_valid[engine] = engine_busy_q[engine] && engine_done_q[engine] == cycle;
      assign bank_release[engine] = BANK_W'(engine_bank_q[engine]);
    end else begin : g_tied
      assign engine_release[engine] = 1'b1;
      assign engine_release_soon[engine] = 1'b1;
      assign bank_release_valid[engine] = 1'b0;
      assign bank_release[engine] = '0;
    end
  end

  // Span of the next block sent, and the decode-complete cycles relative to its tlast that the engines
  // are moved to one cycle before it (-1 leaves an engine alone)
  longint next_span = 0;

  // Confidence settings of the blocks sent from now on, and the bytes of a short last row
  confidence_cfg_t next_confidence = '{
      col_limit: LIMIT_W'(BUILD.col_parity),
      row_limit: LIMIT_W'(BUILD.row_parity),
      cutoff: '0
  };
  int next_cut = 60;
  int     next_tune [MAX_ENGINES] = '{default: -1};

  // Whether a bank is held in cycle at, by blocks admitted before it and not yet free
  function automatic bit bank_in_use(input int bank, input longint at);
    foreach (blocks[index]) begin
      if (blocks[index].started && blocks[index].expect_reason == DROP_NONE && blocks[index].recorded
          && blocks[index].expect_bank == bank && blocks[index].first_cycle < at
          && (blocks[index].free_from < 0 || at < blocks[index].free_from)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Follow the blocks cycle by cycle: hand-offs, first beats, tlasts and completions
  bit in_block_tb = 1'b0;
  int current = -1;

  always @(posedge clk) begin
    bit     busy_next [MAX_ENGINES];
    longint done_next [MAX_ENGINES];
    int     bank_next [MAX_ENGINES];
    int     block_next[MAX_ENGINES];
    busy_next  = engine_busy_q;
    done_next  = engine_done_q;
    bank_next  = engine_bank_q;
    block_next = engine_block_q;
    if (!rst_n) begin
      in_block_tb = 1'b0;
      current = -1;
      busy_next = '{default: 1'b0};
      ingest_ref_engines(ENGINES);
    end else begin
      automatic bit beat_now = data_req.tvalid;

      // A kept block handed off in this cycle starts its engine
      if (handoff_valid) begin
        automatic int index = -1;
        foreach (blocks[candidate]) begin
          if (index < 0 && !blocks[candidate].done && blocks[candidate].ended
              && blocks[candidate].bank == int'(handoff.bank)) begin
            index = candidate;
          end
        end
        if (index < 0) begin
          check(1'b0, "hand-off without a block");
        end else begin
          check_handoff(index);
          if (!handoff.dropped && int'(handoff.engine) < ENGINES) begin
            busy_next[handoff.engine]  = 1'b1;
            done_next[handoff.engine]  = cycle + blocks[index].span;
            bank_next[handoff.engine]  = int'(handoff.bank);
            block_next[handoff.engine] = index;
          end
        end
      end

      // A first beat opens the next block, which takes the lowest free bank
      if (beat_now && !in_block_tb) begin
        current = -1;
        foreach (blocks[index]) if (current < 0 && !blocks[index].started) current = index;
        if (current < 0) begin
          check(1'b0, "first beat without a block");
        end else begin
          blocks[current].started = 1'b1;
          blocks[current].first_cycle = cycle;
          blocks[current].beats_seen = 0;
          blocks[current].expect_reason = DROP_NONE;
          blocks[current].expect_bank = -1;
          if (blocks[current].first_outcome == FIRST_NO_BUFFER) begin
            blocks[current].expect_reason = DROP_NO_BUFFER;
          end else begin
            for (int bank = BANKS - 1; bank >= 0; bank--) begin
              if (!bank_in_use(bank, cycle)) blocks[current].expect_bank = bank;
            end
            if (blocks[current].expect_bank < 0) blocks[current].expect_reason = DROP_NO_BANK;
          end
        end
      end

      // Move the engines one cycle before the tlast of a block that asks for it
      if (beat_now && current >= 0) begin
        blocks[current].beats_seen++;
        if (blocks[current].beats_seen == blocks[current].beats - 1) begin
          for (int engine = 0; engine < ENGINES; engine++) begin
            if (blocks[current].tune[engine] >= 0) begin
              if (!busy_next[engine]) check(1'b0, $sformatf("engine %0d idle when moved", engine));
              done_next[engine] = cycle + 1 + longint'(blocks[current].tune[engine]);
            end
          end
        end
      end

      // The block's engine is chosen at its tlast from what the engines showed in this cycle
      if (beat_now && data_req.tlast && current >= 0) begin
        automatic block_t block = blocks[current];
        blocks[current].ended = 1'b1;
        blocks[current].tlast_cycle = cycle;
        blocks[current].expect_keep = 1'b0;
        blocks[current].expect_engine = -1;
        if (block.beats_seen != block.beats) check(1'b0, "tlast at an unexpected beat");
        if (block.recorded && block.expect_reason == DROP_NONE) begin
          automatic longint done[MAX_ENGINES];
          automatic int waiting = 0;
          foreach (blocks[other]) begin
            if (other != current && blocks[other].ended && blocks[other].expect_keep
                && cycle > blocks[other].tlast_cycle
                && cycle < blocks[other].tlast_cycle + longint'(HANDOFF_DELAY)) begin
              waiting = 1;
            end
          end
          for (int engine = 0; engine < MAX_ENGINES; engine++) begin
            if (handoff_valid && !handoff.dropped && int'(handoff.engine) == engine) begin
              done[engine] = done_next[engine];
            end else if (engine_busy_q[engine]) begin
              done[engine] = engine_done_q[engine];
            end else begin
              done[engine] = -1;
            end
          end
          blocks[current].expect_engine = ingest_ref_choose(waiting, cycle, done[0], done[1]);
          blocks[current].expect_keep = blocks[current].expect_engine >= 0;
          if (!blocks[current].expect_keep) begin
            blocks[current].free_from = cycle + longint'(HANDOFF_DELAY) + 1;
          end
          bank_span_q[block.expect_bank] <= block.span;
        end
      end
      if (beat_now) in_block_tb = !data_req.tlast;

      // Engines that complete in this cycle free their banks from the next
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (engine_busy_q[engine] && engine_done_q[engine] == cycle) begin
          busy_next[engine] = 1'b0;
          blocks[engine_block_q[engine]].free_from = cycle + 1;
          bank_bound[engine_bank_q[engine]] = 1'b0;
        end
      end
    end
    engine_busy_q  <= busy_next;
    engine_done_q  <= done_next;
    engine_bank_q  <= bank_next;
    engine_block_q <= block_next;
  end

  // Wait until every block is handed off and both engines are done
  task automatic wait_engines_idle();
    drain();
    while (engine_busy_q[0] || engine_busy_q[1]) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  // Engine model: decode in the C codec, answer in order after a fixed latency
  typedef struct {
    longint  due;
    result_t result;
  } answer_t;

  answer_t answers[$];

  // The engine takes a job in 85 of 100 cycles, or in every cycle where a case needs exact timing
  bit job_ready_always = 1'b0;

  always @(posedge clk) begin
    first_job_ready <= rst_n && (ingest_ref_random(100) < 85 || job_ready_always);
  end

  always @(posedge clk) begin
    first_result_valid <= 1'b0;
    if (rst_n && answers.size() > 0 && answers[0].due <= cycle) begin
      first_result_valid <= 1'b1;
      first_result <= answers.pop_front().result;
    end
    if (rst_n && first_job_valid && first_job_ready) begin
      accept_job(first_job);
    end
  end

  task automatic accept_job(input job_t job);
    answer_t answer;
    int count;
    answer.due = cycle + longint'(engine_latency);
    answer.result = '0;
    answer.result.kind = job.kind;
    answer.result.first_pass = job.first_pass;
    answer.result.index = job.index;
    for (int lane = 0; lane < MAX_PARITY; lane++) begin
      ingest_ref_decode_load(lane, int'(job.syndrome[lane]), int'(job.erasure_pos[lane]));
    end
    answer.result.accept = ingest_ref_decode(int'(job.erasure_count), int'(job.cut)) != 0;
    answer.result.error_count = COUNT_W'(ingest_ref_decode_field(0));
    answer.result.erasure_count = COUNT_W'(ingest_ref_decode_field(1));
    count = ingest_ref_decode_field(2);
    answer.result.fix_count = COUNT_W'(count);
    for (int lane = 0; lane < MAX_PARITY; lane++) begin
      answer.result.fix_pos[lane]   = INDEX_W'(ingest_ref_decode_field(3 + lane));
      answer.result.fix_value[lane] = SYM_W'(ingest_ref_decode_field(3 + MAX_PARITY + lane));
    end
    answers.push_back(answer);
    check_job(job);
  endtask

  // Jobs come in row order, block after block; a dropped block may lose its last jobs
  task automatic check_job(input job_t job);
    bit ok = 1'b0;
    int slot;
    int row;
    foreach (blocks[index]) begin
      slot = blocks[index].slot;
      if (blocks[index].done || !blocks[index].arrived || blocks[index].bank < 0) continue;
      row = blocks[index].next_job_row;
      while (row < ROWS && ingest_ref_row_state(slot, row) != ROW_INTACT) row++;
      if (row == ROWS) continue;
      if (row == int'(job.index)) begin
        ok = job.kind == CW_ROW && job.first_pass && !job.force_fail && job.key == '0
          && int'(job.erasure_count) == ingest_ref_job_erasures(slot, row)
          && int'(job.cut) == ingest_ref_job_cut(slot, row);
        for (int lane = 0; lane < MAX_PARITY; lane++) begin
          ok &= int'(job.syndrome[lane]) == ingest_ref_raw_syndrome(slot, row, lane);
          if (lane < int'(job.erasure_count)) begin
            ok &= int'(job.erasure_pos[lane]) == ingest_ref_row_info(slot, row, 2 + lane);
          end else begin
            ok &= job.erasure_pos[lane] == '0;
          end
        end
        blocks[index].next_job_row = row + 1;
        if (!ok) begin
          $display(
              "[ingest]   job row %0d: erasures %0d expected %0d, cut %0b expected %0d, syndrome %h expected lane 0 %02x",
              row, job.erasure_count, ingest_ref_job_erasures(slot, row), job.cut,
              ingest_ref_job_cut(slot, row), job.syndrome,
              ingest_ref_raw_syndrome(slot, row, 0));
        end
        break;
      end
      if (blocks[index].ended && !blocks[index].expect_keep) continue;
      break;
    end
    if (!ok) begin
      foreach (blocks[index]) begin
        $display("[ingest]   block %0d: arrived %0d bank %0d done %0d next row %0d",
                 blocks[index].number, blocks[index].arrived, blocks[index].bank,
                 blocks[index].done, blocks[index].next_job_row);
      end
      check(1'b0, $sformatf("unexpected or wrong pass-1 job for row %0d", job.index));
    end
  endtask

  // Arrival records, against the admission worked out at the first beat
  always @(posedge clk) begin
    bit found;
    drop_reason_e reason;
    string wanted;
    if (rst_n && arrival_valid) begin
      found = 1'b0;
      foreach (blocks[index]) begin
        if (!blocks[index].arrived && !found) begin
          found = 1'b1;
          reason = blocks[index].expect_reason;
          blocks[index].arrived = 1'b1;
          blocks[index].buffer = int'(arrival.buffer);
          blocks[index].bank = reason == DROP_NONE ? int'(arrival.bank) : -1;
          blocks[index].done = reason != DROP_NONE;
          check(
              arrival.header == blocks[index].header && arrival.drop_reason == reason
                && int'(arrival.stream) == int'(blocks[index].header[63:56])
                && arrival.arrival_time == now - 1'b1
                && arrival.ring_change == blocks[index].ring_change
                && arrival.ring_epoch == blocks[index].ring_epoch
                && confidence_word(arrival.confidence) == ingest_ref_confidence(blocks[index].slot)
                && (reason != DROP_NONE || int'(arrival.bank) == blocks[index].expect_bank)
                && capture_last == (blocks[index].ring_change
                    && (reason == DROP_NONE || drop_room_last) ?
                    MAX_STREAMS'(1) << blocks[index].header[63:56] : '0),
              $sformatf(
              "arrival of block %0d, drop reason %0d expected %0d, bank %0d expected %0d",
              blocks[index].number,
              arrival.drop_reason,
              reason,
              arrival.bank,
              blocks[index].expect_bank
              ));
          if (reason != DROP_NONE) begin
            wanted = reason == DROP_NO_BUFFER ? "buffer" : "bank";
            $display(
                "[ingest] block %0d recorded as dropped for want of a %s, ring change %0d, queue room %0d",
                blocks[index].number, wanted, blocks[index].ring_change, drop_room_last);
          end
        end
      end
      if (!found) check(1'b0, "arrival without a block");
    end
    if (rst_n && !arrival_valid && capture_last != '0) begin
      check(1'b0, "ring change capture without an arrival");
    end
  end

  // Drop record room, and the capture and the room of the cycle before each arrival
  always @(posedge clk) begin
    drop_room <= !queue_full && $urandom_range(3) != 0;
    drop_room_last <= drop_room;
    capture_last <= ring_capture;
  end

  // Count the event pulses
  int over_length_events = 0;
  int over_length_expected = 0;
  int first_drop_events[FIRST_OUTCOMES] = '{default: 0};

  always @(posedge clk) begin
    if (rst_n) begin
      if (events.over_length) over_length_events++;
      if (events.discarded_disabled) first_drop_events[FIRST_DISABLED]++;
      if (events.dropped_no_header) first_drop_events[FIRST_NO_HEADER]++;
      if (events.dropped_bad_stream) first_drop_events[FIRST_BAD_STREAM]++;
      if (events.dropped_no_buffer) first_drop_events[FIRST_NO_BUFFER]++;
      if (events.dropped_no_bank) first_drop_events[FIRST_NO_BANK]++;
    end
  end

  // Block end flag of the commit logic
  always @(posedge clk) begin
    if (rst_n && block_end != (data_req.tvalid && data_req.tlast)) begin
      check(1'b0, "block_end_o differs from the tlast beat");
    end
  end

  task automatic check_handoff(input int index);
    block_t block = blocks[index];
    int slot = block.slot;
    int buffer = int'(handoff.buffer);
    int errors = 0;
    string name = $sformatf("block %0d", block.number);

    check(cycle == block.tlast_cycle + longint'(HANDOFF_DELAY), $sformatf(
          "%s hand-off at T + %0d, expected T + %0d", name, cycle - block.tlast_cycle, HANDOFF_DELAY
          ));
    check(
        handoff.dropped == !block.expect_keep && fill_done == block.expect_keep
          && fill_drop == !block.expect_keep && int'(fill_buffer) == block.buffer,
        $sformatf("%s kept %0d, expected %0d", name, !handoff.dropped, block.expect_keep));
    blocks[index].done   = 1'b1;

    // Free the pool buffer and the bank
    pool_state[buffer]   = POOL_HELD;
    pool_free_at[buffer] = cycle + (block.expect_keep ? block.span + 100 : 300);
    if (handoff.dropped) begin
      bank_bound[handoff.bank] = 1'b0;
      $display("[ingest] %s dropped at its tlast as expected", name);
      return;
    end
    check(int'(handoff.engine) == block.expect_engine, $sformatf(
          "%s hand-off to engine %0d, expected %0d", name, handoff.engine, block.expect_engine));

    // Hand-off fields
    errors = 0;
    if (confidence_word(handoff.confidence) != ingest_ref_confidence(slot)) errors++;
    if (int'(handoff.rows_received) != ingest_ref_handoff(slot, HANDOFF_ROWS_RECEIVED)) errors++;
    if (int'(handoff.over_length) != ingest_ref_handoff(slot, HANDOFF_OVER_LENGTH)) errors++;
    if (int'(handoff.lost_rows) != ingest_ref_handoff(slot, HANDOFF_LOST_ROWS)) errors++;
    if (int'(handoff.rows_first_pass_errors) != ingest_ref_handoff(
            slot, HANDOFF_FIRST_ERRORS
        )) begin
      errors++;
    end
    if (int'(handoff.symbols_corrected) != ingest_ref_handoff(slot, HANDOFF_SYMBOLS)) errors++;
    if (int'(handoff.erasures_used) != ingest_ref_handoff(slot, HANDOFF_ERASURES)) errors++;
    if (int'(handoff.fail_count) != ingest_ref_handoff(slot, HANDOFF_FAIL_COUNT)) errors++;
    for (int entry = 0; entry < LIST; entry++) begin
      if (entry < ingest_ref_handoff(
              slot, HANDOFF_FAIL_COUNT
          ) && int'(handoff.fail_rows[entry]) != ingest_ref_handoff(
              slot, HANDOFF_FAIL_ROW + entry
          )) begin
        errors++;
      end
    end
    check(errors == 0, $sformatf(
          "%s hand-off fields: %0d wrong (rows %0d/%0d, fail %0d/%0d, first %0d/%0d, symbols %0d/%0d, erasures %0d/%0d)",
          name,
          errors,
          handoff.rows_received,
          ingest_ref_handoff(
              slot, HANDOFF_ROWS_RECEIVED
          ),
          handoff.fail_count,
          ingest_ref_handoff(
              slot, HANDOFF_FAIL_COUNT
          ),
          handoff.rows_first_pass_errors,
          ingest_ref_handoff(
              slot, HANDOFF_FIRST_ERRORS
          ),
          handoff.symbols_corrected,
          ingest_ref_handoff(
              slot, HANDOFF_SYMBOLS
          ),
          handoff.erasures_used,
          ingest_ref_handoff(
              slot, HANDOFF_ERASURES
          )
          ));

    // Buffer words, their check bits and test flips, and which words were written
    begin
      int byte_errors = 0;
      int check_errors = 0;
      int written_errors = 0;
      for (int word = 0; word < WORDS; word++) begin
        logic [BUF_CODE_W-1:0] expected = reference_word(slot, word, 1'b1);
        logic [BUF_CODE_W-1:0] got = memory[buffer][word];
        bit should_write = ingest_ref_word_written(slot, word) != 0;
        if (written[buffer][word] != should_write) begin
          if (written_errors < 4) begin
            $display("[ingest]   word %0d: written %0d, expected %0d", word, written[buffer][word],
                     should_write);
          end
          written_errors++;
        end
        for (int lane = 0; lane < WORD_BYTES; lane++) begin
          int address = word * WORD_BYTES + lane;
          if (got[lane*8+:8] != expected[lane*8+:8]) begin
            if (byte_errors < 4) begin
              $display("[ingest]   byte %0d (row %0d col %0d): got %02x expected %02x", address,
                       address / COLS, address % COLS, got[lane*8+:8], expected[lane*8+:8]);
            end
            byte_errors++;
          end
        end
        if (got[BUF_CODE_W-1:BUF_WORD_W] != expected[BUF_CODE_W-1:BUF_WORD_W]) begin
          if (check_errors < 4) begin
            $display("[ingest]   word %0d check bits: got %03x expected %03x", word,
                     got[BUF_CODE_W-1:BUF_WORD_W], expected[BUF_CODE_W-1:BUF_WORD_W]);
          end
          check_errors++;
        end
      end
      check(byte_errors == 0, $sformatf("%s buffer: %0d bytes wrong", name, byte_errors));
      check(check_errors == 0, $sformatf(
            "%s buffer: %0d words with wrong check bits", name, check_errors));
      check(written_errors == 0, $sformatf(
            "%s buffer: %0d words written or left against the rule", name, written_errors));
    end

    // A named test flip leaves just its own bits flipped, and nothing in a word never written
    if (block.inject_flips >= 0) begin
      int word = int'(block.inject.word);
      logic [BUF_CODE_W-1:0] flipped = memory[buffer][word] ^ reference_word(slot, word, 1'b0);
      check(written[buffer][word] == block.inject_written
              && $countones(flipped) == block.inject_flips,
            $sformatf(
            "%s word %0d: written %0d with %0d bits flipped, expected %0d with %0d",
            name,
            word,
            written[buffer][word],
            $countones(
                flipped
            ),
            block.inject_written,
            block.inject_flips
            ));
      $display("[ingest] %s test flip of bits %0d and %0d in word %0d checked", name,
               block.inject.bit_a, block.inject.bit_b, word);
      named_flips_checked++;
    end

    // Column syndromes
    errors = 0;
    for (int col = 0; col < COLS; col++) begin
      for (int lane = 0; lane < MAX_PARITY; lane++) begin
        int got = col_valid[handoff.bank][col] ? int'(col_syndrome[handoff.bank][col][lane]) : 0;
        if (got != ingest_ref_col_syndrome(slot, col, lane)) errors++;
      end
    end
    check(errors == 0, $sformatf("%s column syndromes: %0d lanes wrong", name, errors));

    // Row syndromes, row info and lost bits
    errors = 0;
    for (int row = 0; row < ROWS; row++) begin
      int state = ingest_ref_row_state(slot, row);
      bit ended = state == ROW_INTACT || state == ROW_LOST;
      bit lost = state == ROW_LOST || state == ROW_SKIPPED || state == ROW_MISSING;
      row_info_t info = row_valid[handoff.bank][row] ? row_info[handoff.bank][row] : '0;
      if (row_valid[handoff.bank][row] != ended) errors++;
      if (row_lost[handoff.bank][row] != lost) errors++;
      for (int lane = 0; lane < MAX_PARITY; lane++) begin
        int got = row_valid[handoff.bank][row] ? int'(row_syndrome[handoff.bank][row][lane]) : 0;
        if (got != ingest_ref_row_syndrome(slot, row, lane)) errors++;
      end
      if (int'(info.flag_count) != ingest_ref_row_info(slot, row, 0)) errors++;
      if (int'(info.overflow) != ingest_ref_row_info(slot, row, 1)) errors++;
      if (int'(info.score) != ingest_ref_row_score(slot, row)) errors++;
      for (int lane = 0; lane < MAX_PARITY; lane++) begin
        if (int'(info.flag_pos[lane]) != ingest_ref_row_info(slot, row, 2 + lane)) errors++;
      end
      if (errors != 0 && errors < 3) begin
        $display("[ingest]   row %0d state %0d: valid %0d lost %0d", row, state,
                 row_valid[handoff.bank][row], row_lost[handoff.bank][row]);
      end
    end
    check(errors == 0, $sformatf("%s row store: %0d fields wrong", name, errors));

    // Every pass-1 job of a kept block was issued
    begin
      int row = block.next_job_row;
      while (row < ROWS && ingest_ref_row_state(slot, row) != ROW_INTACT) row++;
      check(row == ROWS, $sformatf("%s pass-1 jobs stop before row %0d", name, row));
    end
    $display("[ingest] %s checked at its hand-off (%0d passed, %0d failed so far)", name, passed,
             failed);
  endtask

  // Drive one block: header first, beats with pauses and short random gaps
  task automatic send_block(input int kind, input int gap, input int policy, input bit raw_mode,
                            input bit header_with_first_beat, input bit random_gaps,
                            input bit from_reset = 1'b0, input int first_outcome = FIRST_ADMIT);
    block_t block;
    int slot = block_count % 4;
    int beats;
    bit send_header = first_outcome != FIRST_NO_HEADER;
    bit leaves_record = first_outcome inside {FIRST_ADMIT, FIRST_NO_BUFFER, FIRST_NO_BANK};
    ingest_ref_settings(int'(next_confidence.cutoff), int'(next_confidence.row_limit),
                        int'(next_confidence.col_limit), next_cut);
    beats = ingest_ref_block(slot, kind, policy, int'(raw_mode));
    block.policy = policy;
    block.confidence = next_confidence;
    block.slot = slot;
    block.kind = kind;
    block.number = block_count;
    block.header = {8'(block_count % int'(BUILD.streams)), 24'h0, 32'(block_count)};
    if (first_outcome == FIRST_BAD_STREAM) block.header[63:56] = BAD_STREAM_TAG;
    block.ended = 1'b0;
    block.arrived = !leaves_record;
    block.bank = -1;
    block.buffer = -1;
    block.next_job_row = 0;
    block.done = !leaves_record;
    block.first_outcome = first_outcome;
    block.expect_keep = 1'b0;
    block.expect_engine = -1;
    block.expect_reason = DROP_NONE;
    block.expect_bank = -1;
    block.tlast_cycle = 0;
    block.beats = beats;
    block.beats_seen = 0;
    block.recorded = leaves_record;
    block.started = 1'b0;
    block.first_cycle = 0;
    block.free_from = -1;
    block.span = next_span > 0 ? next_span : longint'(decode_cycles);
    block.tune = next_tune;
    next_span = 0;
    next_tune = '{default: -1};
    block.ring_change = 1'($urandom()) || change_forced;
    block.ring_epoch = 1'($urandom());
    block_count++;
    over_length_expected += ingest_ref_over_length(slot);

    // Take the named test flip, or draw one, some with positions past the word
    if (named_flips >= 0) begin
      block.inject = named_inject;
      block.inject_flips = named_flips;
      block.inject_written = named_written;
      named_flips = -1;
      named_flips_sent++;
    end else begin
      block.inject.enable = 1'(ingest_ref_random(2));
      block.inject.word = BUF_ADDR_W'(ingest_ref_random(WORDS));
      block.inject.bit_a = CODE_BIT_W'(ingest_ref_random(160));
      block.inject.bit_b = ingest_ref_random(4) == 0 ? block.inject.bit_a
                                                     : CODE_BIT_W'(ingest_ref_random(160));
      block.inject_flips = -1;
      block.inject_written = 1'b0;
    end
    ingest_ref_inject(slot, int'(block.inject.enable), int'(block.inject.word),
                      int'(block.inject.bit_a), int'(block.inject.bit_b));
    check_fault_cost(slot, kind, block.number);
    if (block.confidence.cutoff == '0) begin
      check(ingest_ref_legacy_differences(slot) == 0, $sformatf(
            "block %0d at cutoff 0: %0d rows whose candidates are not the first ten flags",
            block.number, ingest_ref_legacy_differences(slot)));
    end
    check_rule_case(slot, kind, block.number);

    // Mark a ring change on the block's stream, and noise on the others
    ring_pending <= MAX_STREAMS'($urandom());
    ring_epoch   <= MAX_STREAMS'($urandom());
    if (int'(block.header[63:56]) < MAX_STREAMS) begin
      ring_pending[block.header[63:56]] <= block.ring_change;
      ring_epoch[block.header[63:56]]   <= block.ring_epoch;
    end

    cfg.raw_mode <= raw_mode;
    cfg.inject <= block.inject;
    cfg.policy[0] <= erasure_policy_e'(policy);
    cfg.confidence <= block.confidence;
    cfg.enable <= first_outcome != FIRST_DISABLED;
    buffers_withheld = first_outcome == FIRST_NO_BUFFER;

    for (int pause = 0; pause < gap; pause++) begin
      if (!header_with_first_beat && send_header && pause == gap / 2) begin
        header_req.tvalid <= 1'b1;
        header_req.tdata  <= block.header;
      end else begin
        header_req.tvalid <= 1'b0;
      end
      @(posedge clk);
    end
    blocks.push_back(block);
    $display("[ingest] block %0d: kind %0d, %0d beats, gap %0d, first-beat outcome %0d",
             block.number, kind, beats, gap, first_outcome);

    // Hold the header and the first beat through a reset, so both are taken in the first cycle after it
    if (from_reset) begin
      int value = ingest_ref_beat(slot, 0);
      rst_n <= 1'b0;
      data_req.tvalid <= 1'b1;
      data_req.tdata <= 8'(value);
      data_req.tuser[TUSER_ERASURE] <= value[8];
      data_req.tuser[TUSER_ROW_START] <= value[9];
      data_req.tuser[TUSER_RELIABILITY+:RELIABILITY_W] <= value[13:11];
      data_req.tlast <= value[10];
      header_req.tvalid <= 1'b1;
      header_req.tdata <= block.header;
      repeat (5) @(posedge clk);
      rst_n <= 1'b1;
    end

    for (int index = 0; index < beats; index++) begin
      int value = ingest_ref_beat(slot, index);
      int pause = ingest_ref_pause(slot, index);
      if (random_gaps && ingest_ref_random(40) == 0) pause += 1 + ingest_ref_random(3);
      for (int idle = 0; idle < pause; idle++) begin
        data_req.tvalid   <= 1'b0;
        header_req.tvalid <= 1'b0;
        @(posedge clk);
      end
      data_req.tvalid <= 1'b1;
      data_req.tdata <= 8'(value);
      data_req.tuser[TUSER_ERASURE] <= value[8];
      data_req.tuser[TUSER_ROW_START] <= value[9];
      data_req.tuser[TUSER_RELIABILITY+:RELIABILITY_W] <= value[13:11];
      data_req.tlast <= value[10];
      header_req.tvalid <= index == 0 && header_with_first_beat && send_header;
      header_req.tdata <= block.header;
      @(posedge clk);
      buffers_withheld = 1'b0;
    end
    data_req.tvalid   <= 1'b0;
    header_req.tvalid <= 1'b0;
    cfg.enable        <= 1'b1;
  endtask

  // Send a block that the unit refuses at its first beat, then check that it is counted for that
  // reason, and as over-length exactly when the reference finds it longer than ROWS * COLS beats
  task automatic send_refused_block(input int kind, input int first_outcome, input int gap);
    int over_length_before = over_length_events;
    int refused_before = first_drop_events[first_outcome];
    int expected;
    int counted;
    int number;
    send_block(kind, gap, 1, 0, gap < 2, 0, 0, first_outcome);
    number   = blocks[blocks.size()-1].number;
    expected = ingest_ref_over_length(blocks[blocks.size()-1].slot);
    repeat (4) @(posedge clk);
    counted = over_length_events - over_length_before;
    check(first_drop_events[first_outcome] - refused_before == 1, $sformatf(
          "block %0d counted %0d times for first-beat outcome %0d, expected once",
          number,
          first_drop_events[first_outcome] - refused_before,
          first_outcome
          ));
    check(counted == expected, $sformatf(
          "block %0d counted %0d times as over-length, the reference gives %0d",
          number,
          counted,
          expected
          ));
    $display("[ingest] block %0d refused at its first beat (outcome %0d), over-length count %0d",
             number, first_outcome, counted);
  endtask

  // Reset the unit once every block is decoded and its buffer is back, then start a block with the reset
  task automatic send_block_from_reset(input int kind);
    drain();
    repeat (decode_cycles + 400) @(posedge clk);
    $display("[ingest] first beat in the first cycle after reset: kind %0d, beat and header held through it",
             kind);
    send_block(kind, 0, 1, 0, 1, 0, 1);
  endtask

  // Wait until every block has been handed off
  task automatic drain();
    bit busy = 1'b1;
    while (busy) begin
      busy = 1'b0;
      foreach (blocks[index]) if (!blocks[index].done) busy = 1'b1;
      @(posedge clk);
    end
  endtask

  // Outcome of a block at its tlast: -1 dropped, else its engine
  function automatic int outcome_of(input int number);
    foreach (blocks[index]) begin
      if (blocks[index].number == number) return blocks[index].expect_keep ? blocks[index].expect_engine : -1;
    end
    return -2;
  endfunction

  function automatic drop_reason_e reason_of(input int number);
    foreach (blocks[index]) if (blocks[index].number == number) return blocks[index].expect_reason;
    return DROP_NONE;
  endfunction

  // Decode spans of the engine choice cases, as a scheduler has them
  localparam int CASE_PASSES[3] = '{12, 8, 6};

  function automatic longint span_of(input int passes);
    return longint'(decode_latency(BUILD, passes)) - longint'(HANDOFF_DELAY);
  endfunction

  // Full block A, short block B straight behind it, then full blocks C and D. When A's engine completes
  // later than a full block could follow B, B must not take the other engine from C. At twelve and
  // eight passes B is dropped and C and D are kept. At six passes B is kept.
  task automatic full_block_after_short(input int passes);
    int first = block_count;
    if (passes > int'(max_passes(BUILD))) return;
    $display("[ingest] engine choice: full block, short block, two full blocks at %0d passes", passes);
    for (int index = 0; index < 4; index++) begin
      next_span = span_of(passes);
      send_block(index == 1 ? KIND_SHORT : KIND_CLEAN, 64, 1, 0, 0, 0);
    end
    drain();
    $display("[ingest]   outcomes %0d %0d %0d %0d", outcome_of(first), outcome_of(first + 1),
             outcome_of(first + 2), outcome_of(first + 3));
    if (ENGINES > 1) begin
      for (int index = 0; index < 4; index++) begin
        check(reason_of(first + index) == DROP_NONE, $sformatf(
              "%0d passes: block %0d found no bank or buffer", passes, first + index));
      end
      check(outcome_of(first) >= 0 && (outcome_of(first + 1) < 0) == (passes > 6)
              && outcome_of(first + 2) >= 0 && outcome_of(first + 3) >= 0, $sformatf(
            "%0d passes: the reference keeps the short block %0d and the full blocks %0d and %0d",
            passes, outcome_of(first + 1) >= 0, outcome_of(first + 2) >= 0, outcome_of(first + 3) >= 0));
    end
    wait_engines_idle();
  endtask

  // Two full blocks at twelve passes hold both engines and two banks. A short block behind them takes
  // the third bank and is dropped because both engines are busy, and a one-beat block straight after it
  // finds all three banks held.
  task automatic three_banks_held();
    int first = block_count;
    $display("[ingest] engine choice: both engines busy, then all banks held");
    for (int index = 0; index < 2; index++) begin
      next_span = span_of(max_passes(BUILD));
      send_block(KIND_CLEAN, 64, 1, 0, 0, 0);
    end
    send_block(KIND_SHORT, 64, 1, 0, 0, 0);
    send_block(KIND_TINY, 1, 1, 0, 1, 0);
    drain();
    $display("[ingest]   outcomes %0d %0d %0d, last block's drop reason %0d", outcome_of(first),
             outcome_of(first + 1), outcome_of(first + 2), reason_of(first + 3));
    if (ENGINES > 1) begin
      check(outcome_of(first) >= 0 && outcome_of(first + 1) >= 0 && outcome_of(first + 2) == -1
              && reason_of(first + 2) == DROP_NONE && reason_of(first + 3) == DROP_NO_BANK,
            {"the reference keeps two full blocks, drops the short one for a busy engine and the ",
             "next for want of a bank"});
    end
    wait_engines_idle();
  endtask

  // Full blocks keep every engine busy, and a short block behind them is dropped for a busy engine.
  // Its bank is held through its hand-off at T + D0 and free from T + D0 + 1, so a one-beat block
  // that starts in the hand-off cycle finds no bank and one that starts a cycle later takes it.
  task automatic dropped_block_bank_free_after_handoff(input bit first_free);
    int first = block_count;
    int short_block;
    int tiny_block;
    longint short_tlast = -1;
    longint tiny_first = -1;
    int short_bank = -1;
    int tiny_bank = -2;
    $display("[ingest] engine choice: a first beat %0s the hand-off of a block dropped for a busy engine",
             first_free ? "one cycle after" : "in the cycle of");
    for (int index = 0; index < ENGINES; index++) begin
      next_span = span_of(max_passes(BUILD));
      send_block(KIND_CLEAN, 64, 1, 0, 0, 0);
    end
    short_block = block_count;
    send_block(KIND_SHORT, 64, 1, 0, 0, 0);
    tiny_block = block_count;
    send_block(KIND_TINY, HANDOFF_DELAY - 1 + int'(first_free), 1, 0, 1, 0);
    drain();
    foreach (blocks[index]) begin
      if (blocks[index].number == short_block) begin
        short_tlast = blocks[index].tlast_cycle;
        short_bank  = blocks[index].expect_bank;
      end
      if (blocks[index].number == tiny_block) begin
        tiny_first = blocks[index].first_cycle;
        tiny_bank  = blocks[index].expect_bank;
      end
    end
    $display("[ingest]   short block dropped with reason %0d in bank %0d, one-beat block starts at T + %0d",
             reason_of(short_block), short_bank, tiny_first - short_tlast);
    check(outcome_of(first) >= 0 && outcome_of(short_block) == -1 && reason_of(short_block) == DROP_NONE
            && tiny_first - short_tlast == longint'(HANDOFF_DELAY) + longint'(first_free),
          "the full blocks keep every engine busy and the short block is dropped at its tlast");
    if (first_free) begin
      check(reason_of(tiny_block) == DROP_NONE && tiny_bank == short_bank,
            "the one-beat block takes the dropped block's bank at T + D0 + 1");
    end else begin
      check(reason_of(tiny_block) == DROP_NO_BANK,
            "the one-beat block finds every bank held at T + D0");
    end
    wait_engines_idle();
  endtask

  // Blocks Y1 and Y2 take one engine each, then block X prefers Y1's engine. One cycle before X's
  // tlast the engines are moved to complete late_first and late_second cycles after it (-1 leaves an
  // engine as it is). A completion at T or T + 1 frees an engine, one at T + 2 does not.
  task automatic completion_at_tlast(input longint span_first, input longint span_second,
                                     input int late_first, input int late_second);
    int first = block_count;
    int expected;
    $display("[ingest] engine choice: decode spans %0d and %0d, engines complete at T + %0d and T + %0d",
             span_first, span_second, late_first, late_second);
    next_span = span_first;
    send_block(KIND_SHORT, 64, 1, 0, 0, 0);
    next_span = span_second;
    send_block(KIND_SHORT, 64, 1, 0, 0, 0);
    @(posedge clk);
    if (outcome_of(first) >= 0 && outcome_of(first + 1) >= 0) begin
      next_tune[outcome_of(first)] = late_first;
      next_tune[outcome_of(first + 1)] = late_second;
    end
    send_block(KIND_SHORT, 64, 1, 0, 0, 0);
    drain();

    // The preferred engine if it is free at T + 1, else the other one if it is
    if (late_first < 0 || late_first <= 1) expected = outcome_of(first);
    else if (late_second < 0 || late_second <= 1) expected = outcome_of(first + 1);
    else expected = -1;
    $display("[ingest]   blocks on engines %0d and %0d, the third on %0d", outcome_of(first),
             outcome_of(first + 1), outcome_of(first + 2));
    check(outcome_of(first) >= 0 && outcome_of(first + 1) >= 0 && outcome_of(first) != outcome_of(first + 1)
            && outcome_of(first + 2) == expected, $sformatf(
          "the reference puts the third block on %0d, the rule gives %0d", outcome_of(first + 2),
          expected));
    wait_engines_idle();
  endtask

  // Send a one-beat block whose first beat falls in the given cycle
  task automatic send_tiny_at(input longint beat_cycle);
    while (cycle < beat_cycle - 1) @(posedge clk);
    send_block(KIND_TINY, 0, 1, 0, 1, 0);
  endtask

  // Expect a one-beat block dropped for want of a bank, or holding the given bank
  task automatic expect_bank_of(input int number, input int bank, input longint beat_cycle,
                                input string label);
    drop_reason_e reason = reason_of(number);
    int got = -1;
    longint first_cycle = -1;
    foreach (blocks[index]) begin
      if (blocks[index].number == number) begin
        got = blocks[index].expect_bank;
        first_cycle = blocks[index].first_cycle;
      end
    end
    $display("[ingest]   %s: block %0d first beat in cycle %0d, drop reason %0d, bank %0d", label,
             number, first_cycle, reason, got);
    check(first_cycle == beat_cycle, $sformatf("%s: block %0d first beat in cycle %0d, wanted %0d",
                                               label, number, first_cycle, beat_cycle));
    if (bank < 0) begin
      check(reason == DROP_NO_BANK, $sformatf(
            "%s: the reference gives block %0d reason %0d, expected NO_BANK", label, number, reason));
    end else begin
      check(reason == DROP_NONE && got == bank, $sformatf(
            "%s: the reference gives block %0d reason %0d and bank %0d, expected bank %0d", label,
            number, reason, got, bank));
    end
  endtask

  // Blocks A and, with two engines, B hold every engine. A short block C behind them is dropped
  // for ENGINE_BUSY and holds the last bank. One-beat blocks then start in the last held cycle of a
  // bank and in its first free cycle: at T + D0 and T + D0 + 1 of C, or, with A moved to complete
  // 100 cycles after C's tlast, in the cycle of A's decode-complete and the cycle after.
  task automatic bank_release_meets_first_beat(input bit at_decode_complete);
    int first = block_count;
    int freed_bank;
    longint short_tlast;
    longint release_cycle;
    string label = at_decode_complete ? "bank freed by a decode-complete"
                                      : "bank freed by an ENGINE_BUSY drop";
    $display("[ingest] %s, meeting first beats", label);
    for (int index = 0; index < int'(ENGINES); index++) begin
      next_span = span_of(max_passes(BUILD));
      send_block(KIND_CLEAN, 64, 1, 0, 0, 0);
    end
    @(posedge clk);
    if (at_decode_complete && outcome_of(first) >= 0) next_tune[outcome_of(first)] = 100;
    send_block(KIND_SHORT, 64, 1, 0, 0, 0);
    repeat (2) @(posedge clk);
    foreach (blocks[index]) begin
      if (blocks[index].number == first + int'(ENGINES)) short_tlast = blocks[index].tlast_cycle;
    end
    check(outcome_of(first) >= 0 && outcome_of(first + int'(ENGINES)) == -1
            && reason_of(first + int'(ENGINES)) == DROP_NONE,
          $sformatf("%s: the reference keeps block %0d and drops the short block %0d at its tlast",
                    label, first, first + int'(ENGINES)));
    release_cycle = at_decode_complete ? short_tlast + 100 : short_tlast + longint'(HANDOFF_DELAY);
    freed_bank = at_decode_complete ? 0 : int'(BANKS) - 1;

    send_tiny_at(release_cycle);
    send_tiny_at(release_cycle + 1);
    drain();
    expect_bank_of(first + int'(ENGINES) + 1, -1, release_cycle, {label, ", last held cycle"});
    expect_bank_of(first + int'(ENGINES) + 2, freed_bank, release_cycle + 1,
                   {label, ", first free cycle"});
    wait_engines_idle();
  endtask

  // Settings of the blocks sent from now on
  task automatic set_confidence(input int cutoff, input int row_limit, input int cut = 60);
    next_confidence.cutoff = BYTE_RANK_W'(cutoff);
    next_confidence.row_limit = LIMIT_W'(row_limit);
    next_confidence.col_limit = LIMIT_W'(BUILD.col_parity - cutoff % 3);
    next_cut = cut;
  endtask

  // Rows of the last block sent whose candidates number exactly n, or more than the list holds
  function automatic int rows_with_candidates(input int n);
    int slot = blocks[blocks.size()-1].slot;
    int rows = 0;
    for (int row = 0; row < ROWS; row++) begin
      int count = ingest_ref_candidates(slot, row);
      if (n < 0 ? count > int'(BUILD.row_parity) : count == n) rows++;
    end
    return rows;
  endfunction

  // A block whose rows hold 0 to 60 candidates under cutoff 3, with exactly k - 1, k and k + 1
  task automatic ranked_rows(input int policy, input int row_limit);
    set_confidence(3, row_limit);
    send_block(KIND_RANKED_ROWS, 64, policy, 0, 0, 1);
    $display("[ingest] ranked rows, policy %0d, k = %0d: %0d rows with k, %0d with k + 1, %0d longer",
             policy, row_limit, rows_with_candidates(row_limit),
             rows_with_candidates(row_limit + 1), rows_with_candidates(-1));
    check(rows_with_candidates(row_limit) > 0 && rows_with_candidates(row_limit + 1) > 0
            && rows_with_candidates(-1) > 0,
          $sformatf("ranked rows at k = %0d lack a row with k or k + 1 candidates or a long row",
                    row_limit));
    drain();
  endtask

  // The last block sent fails more rows than the list holds, and lists lost and intact rows
  task automatic check_many_failed();
    int slot = blocks[blocks.size()-1].slot;
    int listed_lost = 0;
    for (int entry = 0; entry < int'(BUILD.col_parity); entry++) begin
      int row = ingest_ref_handoff(slot, HANDOFF_FAIL_ROW + entry);
      if (ingest_ref_row_state(slot, row) != ROW_INTACT) listed_lost++;
    end
    $display("[ingest] block %0d fails %0d rows, %0d lost or missing rows lead its list",
             blocks[blocks.size()-1].number, ingest_ref_handoff(slot, HANDOFF_FAIL_COUNT),
             listed_lost);
    check(ingest_ref_handoff(slot, HANDOFF_FAIL_COUNT) > int'(BUILD.col_parity) && listed_lost > 0
            && listed_lost < int'(BUILD.col_parity),
          "the many-failed block does not list lost rows beside more than COL_PARITY failed rows");
  endtask

  // Failed-row list of the last block taken wholly by lost and missing rows
  task automatic check_list_all_lost();
    int slot = blocks[blocks.size()-1].slot;
    int listed_lost = 0;
    for (int entry = 0; entry < int'(BUILD.col_parity); entry++) begin
      int row = ingest_ref_handoff(slot, HANDOFF_FAIL_ROW + entry);
      if (ingest_ref_row_state(slot, row) != ROW_INTACT) listed_lost++;
    end
    $display("[ingest] block %0d fails %0d rows, %0d of its %0d listed rows lost or missing",
             blocks[blocks.size()-1].number, ingest_ref_handoff(slot, HANDOFF_FAIL_COUNT),
             listed_lost, BUILD.col_parity);
    check(listed_lost == int'(BUILD.col_parity),
          "the cut many-failed block does not list only lost and missing rows");
  endtask

  // Lost-row writes that meet a failed pass-1 result in one cycle
  int lost_meets_result = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_first_pass.lost_write && u_dut.u_first_pass.result_live
        && !u_dut.u_first_pass.result_q.accept) begin
      lost_meets_result++;
    end
  end

  // Short blocks whose failing row 19 is followed by a lost last row of cut bytes, so that its lost
  // write meets the result of row 19 at one of the cut lengths. The engine takes every job at once,
  // so the two move one cycle closer with each cut.
  task automatic lost_row_meets_result();
    int earlier = lost_meets_result;
    job_ready_always = 1'b1;
    for (int cut = 50; cut <= 80; cut++) begin
      set_confidence(0, int'(BUILD.row_parity), cut);
      send_block(KIND_LAST_ROW_FAILS, 64, POLICY_NONE, 0, 0, 0);
      wait_engines_idle();
    end
    job_ready_always = 1'b0;
    $display("[ingest] a lost row and a failed pass-1 result in one cycle %0d times",
             lost_meets_result - earlier);
    check(lost_meets_result > earlier, "no lost row met a failed pass-1 result in one cycle");
  endtask

  // Check the run's totals and end it
  task automatic finish_run(input int flips_expected);
    repeat (50) @(posedge clk);
    check(over_length_events == over_length_expected, $sformatf(
          "%0d blocks counted as over-length in the run, the reference gives %0d",
          over_length_events,
          over_length_expected
          ));
    check(named_flips_sent == flips_expected && named_flips_checked == named_flips_sent, $sformatf(
          "%0d named test flips checked of %0d sent, expected %0d", named_flips_checked,
          named_flips_sent, flips_expected));
    $display("[ingest] run ends at cycle %0d of the %0d the watchdog allows", cycle,
             WATCHDOG_CYCLES);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "ingest test failed");
    $finish;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("engine_latency=%d", engine_latency));
    ingest_ref_seed(seed);
    $display("[ingest] seed %0d, hand-off delay %0d, engine latency %0d", seed, HANDOFF_DELAY,
             engine_latency);

    data_req = '0;
    header_req = '0;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.passes = PASS_W'(4);
    for (int stream = 0; stream < MAX_STREAMS; stream++) cfg.ring[stream].slots = 16'd8;
    first_result = '0;
    for (int buffer = 0; buffer < BUF_COUNT; buffer++) begin
      pool_state[buffer] = POOL_FREE;
      for (int word = 0; word < WORDS; word++) begin
        memory[buffer][word]  = '0;
        written[buffer][word] = 1'b0;
      end
    end
    for (int bank = 0; bank < BANK_COUNT; bank++) bank_bound[bank] = 1'b0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    check_code_columns();

    // Engine choice in a run of its own: a short block between full ones at three pass counts, three
    // banks held with both engines busy, and engines that complete at or just after a tlast
    if ($test$plusargs("engine_cases")) begin
      $display("[ingest] engine choice cases with %0d engines", ENGINES);
      for (int index = 0; index < 3; index++) full_block_after_short(CASE_PASSES[index]);
      three_banks_held();
      dropped_block_bank_free_after_handoff(1'b0);
      dropped_block_bank_free_after_handoff(1'b1);
      bank_release_meets_first_beat(1'b0);
      bank_release_meets_first_beat(1'b1);
      if (ENGINES > 1) begin
        for (int late = 0; late <= 2; late++) completion_at_tlast(3000, 3000, 100, late);
        for (int late = 0; late <= 1; late++) completion_at_tlast(100, 3000, -1, late);
        for (int late = 1; late <= 2; late++) completion_at_tlast(3000, 100, late, -1);
      end
      finish_run(0);
    end

    // Confidence cases in a run of their own
    if ($test$plusargs("weighted_cases")) begin
      $display("[ingest] confidence-weighted erasure cases with %0d engines", ENGINES);

      // Back-to-back blocks with different cutoffs and limits
      set_confidence(2, int'(BUILD.row_parity));
      send_block(KIND_ERRORS, 64, POLICY_FLAGS, 0, 0, 1);
      set_confidence(5, 6);
      send_block(KIND_ERRORS, 1, POLICY_WEIGHTED, 0, 1, 0);
      drain();
      repeat (decode_cycles + 200) @(posedge clk);
      set_confidence(7, 3);
      send_block(KIND_ERRORS, 64, POLICY_WEIGHTED, 0, 0, 0);
      set_confidence(0, int'(BUILD.row_parity));
      send_block(KIND_ERRORS, 1, POLICY_WEIGHTED, 0, 1, 0);
      drain();
      wait_engines_idle();

      // Cutoff 8 makes every stored byte a candidate
      set_confidence(8, int'(BUILD.row_parity));
      send_block(KIND_ERRORS, 64, POLICY_WEIGHTED, 0, 0, 1);
      set_confidence(8, int'(BUILD.row_parity));
      send_block(KIND_MIXED, 64, POLICY_FLAGS, 0, 0, 1);
      drain();

      // Candidate lists past the list depth with tied ranks, at k = 0, k = ROW_PARITY and between
      ranked_rows(POLICY_WEIGHTED, 0);
      ranked_rows(POLICY_WEIGHTED, 1);
      ranked_rows(POLICY_WEIGHTED, 5);
      ranked_rows(POLICY_WEIGHTED, int'(BUILD.row_parity) - 2);
      ranked_rows(POLICY_WEIGHTED, int'(BUILD.row_parity) - 1);
      ranked_rows(POLICY_WEIGHTED, int'(BUILD.row_parity));
      ranked_rows(POLICY_FLAGS, int'(BUILD.row_parity));
      ranked_rows(POLICY_NONE, 4);

      // More than COL_PARITY failed rows beside lost rows, whole and with missing rows at the end
      set_confidence(4, int'(BUILD.row_parity), 0);
      send_block(KIND_MANY_FAILED, 64, POLICY_NONE, 0, 0, 1);
      check_many_failed();
      set_confidence(1, 2, 60);
      send_block(KIND_MANY_FAILED, 64, POLICY_WEIGHTED, 0, 0, 1);
      check_many_failed();
      drain();
      wait_engines_idle();

      // Cut the block after row 120, so that its missing rows must push twenty intact failed rows out
      // of the list in the last cycles before the hand-off
      set_confidence(0, int'(BUILD.row_parity), 60);
      ingest_ref_many_failed_rows(120);
      send_block(KIND_MANY_FAILED, 64, POLICY_FLAGS, 0, 0, 1);
      ingest_ref_many_failed_rows(200);
      check_list_all_lost();
      drain();
      wait_engines_idle();

      lost_row_meets_result();
      finish_run(0);
    end

    // Clean and corrupted blocks, then every framing fault
    // The first blocks carry named test flips: one and two data bits, one and two check bits, a data
    // and a check bit, both positions past the word, and one of them past it.
    name_flip(100, 37, 37, 1, 1'b1);
    send_block(KIND_CLEAN, 20, 1, 0, 0, 0);
    name_flip(11, 3, 70, 2, 1'b1);
    send_block(KIND_ERRORS, 64, 1, 0, 0, 1);
    drain();
    name_flip(1000, 133, 133, 1, 1'b1);
    send_block(KIND_INSERTED, 64, 1, 0, 0, 1);
    name_flip(WORDS - 1, 128, 136, 2, 1'b1);
    send_block(KIND_DROPPED, 64, 1, 0, 0, 1);
    drain();
    name_flip(0, 0, 131, 2, 1'b1);
    send_block(KIND_MISSING_MARK, 64, 1, 0, 1, 1);
    name_flip(500, 137, 255, 0, 1'b1);
    send_block(KIND_FALSE_MARK, 64, 1, 0, 0, 1);
    drain();
    name_flip(1500, 200, 127, 1, 1'b1);
    send_block(KIND_CUT_50, 64, 1, 0, 0, 1);
    send_block(KIND_CUT_100, 64, 1, 0, 0, 1);
    drain();
    send_block(KIND_ONE_BYTE_ROWS, 64, 1, 0, 0, 1);
    send_block(KIND_FLAGS, 64, 1, 0, 0, 1);
    drain();
    send_block(KIND_FLAGS, 64, 0, 0, 0, 1);
    send_block(KIND_PAUSE, 64, 1, 0, 0, 0);
    drain();
    send_block(KIND_FALSE_1, 64, 1, 0, 0, 1);
    send_block(KIND_FALSE_2, 64, 1, 0, 0, 1);
    drain();
    send_block(KIND_FALSE_45, 64, 1, 0, 0, 1);
    send_block(KIND_FALSE_46, 64, 1, 0, 0, 1);
    drain();
    send_block(KIND_DOUBLE_MARK, 64, 1, 0, 1, 1);
    send_block(KIND_CUT_91, 64, 1, 0, 0, 1);
    drain();
    send_block(KIND_CUT_120, 64, 1, 0, 0, 1);
    send_block(KIND_CUT_136, 64, 1, 0, 0, 1);
    drain();

    // False marks late in a row, and a start mark repeated on the byte before
    send_block(KIND_FALSE_137, 64, 1, 0, 0, 1);
    send_block(KIND_FALSE_150, 64, 1, 0, 0, 1);
    drain();
    send_block(KIND_FALSE_170, 64, 1, 0, 0, 1);
    send_block(KIND_FALSE_180, 64, 1, 0, 0, 1);
    drain();
    send_block(KIND_FALSE_181, 64, 1, 0, 0, 1);
    send_block(KIND_EARLY_DOUBLE, 64, 1, 0, 1, 1);
    drain();

    // Stray bytes ahead of the row 0 mark, and a cut row followed by a false mark
    send_block(KIND_STRAY_1, 64, 1, 0, 0, 1);
    send_block(KIND_STRAY_50, 64, 1, 0, 0, 1);
    drain();
    send_block(KIND_STRAY_90, 64, 1, 0, 0, 1);
    send_block(KIND_STRAY_91, 64, 1, 0, 0, 1);
    drain();
    send_block(KIND_STRAY_136, 64, 1, 0, 0, 1);
    send_block(KIND_STRAY_150, 64, 1, 0, 0, 1);
    drain();
    send_block(KIND_STRAY_181, 64, 1, 0, 0, 1);
    send_block(KIND_CUT_THEN_FALSE, 64, 1, 0, 0, 1);
    drain();

    // A row-start mark on the tlast beat is stored as a byte of the current row
    // Its test flip names word 2332 of missing row 205, which is never written, so nothing flips
    repeat (decode_cycles + 200) @(posedge clk);
    name_flip(2332, 5, 9, 0, 1'b0);
    send_block(KIND_TLAST_MARK, 64, 1, 0, 0, 1);
    drain();
    repeat (decode_cycles + 200) @(posedge clk);
    send_block(KIND_FULL_TLAST_MARK, 64, 1, 0, 0, 1);
    send_block(KIND_LAST_ROW_FALSE_150, 64, 1, 0, 0, 1);
    drain();

    // One beat over a full block, the tie re-anchor and a mark that jumps past the last row
    send_block(KIND_ONE_BEAT_OVER, 64, 1, 0, 0, 1);
    send_block(KIND_TIE_REANCHOR, 64, 1, 0, 0, 1);
    drain();
    name_flip(2355, 64, 64, 0, 1'b0);  // skipped row 207
    send_block(KIND_JUMP_PAST_LAST, 64, 1, 0, 0, 1);
    drain();
    repeat (decode_cycles + 200) @(posedge clk);
    send_block(KIND_OVER_LENGTH, 64, 1, 0, 0, 1);
    name_flip(40, 1, 129, 2, 1'b1);  // raw mode
    send_block(KIND_MIXED, 64, 1, 1, 0, 1);
    drain();

    // Truncated block followed by a full one, and back-to-back blocks
    send_block(KIND_TRUNCATED, 64, 1, 0, 0, 1);
    repeat (decode_cycles + 200) @(posedge clk);
    send_block(KIND_ERRORS, 1, 1, 0, 1, 0);
    drain();
    repeat (decode_cycles + 200) @(posedge clk);
    send_block(KIND_ERRORS, 64, 1, 0, 0, 0);
    send_block(KIND_ERRORS, 1, 1, 0, 1, 0);
    drain();

    // Short blocks behind a kept one take the other engine, and the next is dropped by the engine rule
    repeat (decode_cycles + 200) @(posedge clk);
    send_block(KIND_SHORT, 64, 1, 0, 0, 0);
    repeat (ENGINES) send_block(KIND_SHORT, 1, 1, 0, 1, 0);

    // The tiny block is dropped for want of a bank while the output queue has no room, so it carries
    // its stream's pending ring change but captures nothing
    queue_full = 1'b1;
    change_forced = 1'b1;
    send_block(KIND_TINY, 1, 1, 0, 1, 0);
    queue_full = 1'b0;
    change_forced = 1'b0;
    repeat (decode_cycles + 200) @(posedge clk);
    send_block(KIND_ERRORS, 64, 1, 0, 0, 1);
    drain();

    // Blocks refused at their first beat are counted as over-length by their beats alone
    send_refused_block(KIND_OVER_LENGTH, FIRST_DISABLED, 64);
    send_refused_block(KIND_ONE_BEAT_OVER, FIRST_DISABLED, 64);
    send_refused_block(KIND_FULL_TLAST_MARK, FIRST_DISABLED, 64);
    send_refused_block(KIND_OVER_LENGTH, FIRST_NO_HEADER, 64);
    send_refused_block(KIND_ONE_BEAT_OVER, FIRST_BAD_STREAM, 64);
    send_refused_block(KIND_OVER_LENGTH, FIRST_NO_BUFFER, 64);
    send_refused_block(KIND_FULL_TLAST_MARK, FIRST_NO_BUFFER, 64);
    drain();

    // A short block dropped at its tlast holds the last bank, so the over-length block straight
    // behind finds none
    repeat (decode_cycles + 200) @(posedge clk);
    send_block(KIND_SHORT, 64, 1, 0, 0, 0);
    repeat (ENGINES) send_block(KIND_SHORT, 1, 1, 0, 1, 0);
    send_refused_block(KIND_OVER_LENGTH, FIRST_NO_BANK, 1);
    drain();

    // First beat in the first cycle after reset, unmarked with the row 0 mark 90 bytes later
    send_block_from_reset(KIND_STRAY_90);
    drain();

    // Mark and tlast in the first cycle after reset, with a block straight behind
    send_block_from_reset(KIND_TINY);
    send_block(KIND_CLEAN, 0, 1, 0, 1, 0);
    drain();

    // Compare each byte with the cutoff of its own bank
    // Back-to-back blocks at cutoffs 2 and 4 leave the third bank at cutoff 0, so a byte compared
    // with another bank's cutoff changes its row's candidates.
    $display("[ingest] back-to-back blocks at cutoffs 2 and 4 beside a bank at cutoff 0");
    set_confidence(2, int'(BUILD.row_parity));
    send_block(KIND_ERRORS, 64, POLICY_FLAGS, 0, 0, 0);
    set_confidence(4, 6);
    send_block(KIND_ERRORS, 1, POLICY_WEIGHTED, 0, 1, 0);
    drain();
    set_confidence(0, int'(BUILD.row_parity));

    finish_run(10);
  end

  // Bank cover points
  c_first_beat_meets_bank_release :
  cover property (@(posedge clk) disable iff (!rst_n) u_dut.first && |bank_release_valid);
  c_first_beat_at_drop_handoff :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_dut.first && handoff_valid && handoff.dropped);
  c_first_beat_after_drop_handoff :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_dut.first && u_dut.admit && $past(handoff_valid && handoff.dropped)
      && u_dut.free_bank == $past(handoff.bank));
  c_bank_taken_first_free_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_dut.first && u_dut.admit
      && ($past(bank_release_valid[0]) && u_dut.free_bank == $past(bank_release[0])
          || $past(bank_release_valid[1]) && u_dut.free_bank == $past(bank_release[1])));

endmodule

// Scheduler, engine and corrector testbench

module tb_scheduler;

  import dnd_pkg::*;
  import tb_word_code_pkg::*;

  parameter int ROWS = BUILD_DEFAULT.rows;
  parameter int COLS = BUILD_DEFAULT.cols;
  parameter int ROW_PARITY = BUILD_DEFAULT.row_parity;
  parameter int COL_PARITY = BUILD_DEFAULT.col_parity;
  parameter int CHIEN_LANES = 8;
  parameter int BLOCKS = 32;
  parameter int ENGINE = 0;

  localparam build_t BUILD = '{
      rows: ROWS,
      cols: COLS,
      row_parity: ROW_PARITY,
      col_parity: COL_PARITY,
      chien_lanes: CHIEN_LANES,
      streams: BUILD_DEFAULT.streams,
      engines: BUILD_DEFAULT.engines
  };
  localparam int WORDS = buffer_words(BUILD);
  localparam int D0 = handoff_delay(BUILD);
  localparam int unsigned SEED = 32'h5c4e_d001;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int BUILD_PASSES = max_passes(BUILD);
  localparam int LEGACY_PASSES = MAX_PASSES_ONE_ENGINE;
  localparam longint SOON_SPAN = longint'(ROWS * COLS + 1);

  import "DPI-C" function int sched_ref_block(int seed, int scenario, int passes, int raw_mode,
                                              int policy_bits);
  import "DPI-C" function int sched_ref_buffer_byte(int row, int col);
  import "DPI-C" function int sched_ref_row_syndrome(int row, int lane);
  import "DPI-C" function int sched_ref_col_syndrome(int col, int lane);
  import "DPI-C" function int sched_ref_lost(int row);
  import "DPI-C" function int sched_ref_flag_count(int row);
  import "DPI-C" function int sched_ref_flag_overflow(int row);
  import "DPI-C" function int sched_ref_flag_pos(int row, int entry);
  import "DPI-C" function int sched_ref_row_score(int row);
  import "DPI-C" function void sched_ref_confidence(int cutoff, int row_limit, int col_limit);
  import "DPI-C" function int sched_ref_job_count(int pass, int index);
  import "DPI-C" function int sched_ref_job_pos(int pass, int index, int entry);
  import "DPI-C" function int sched_ref_job_lost(int pass, int index);
  import "DPI-C" function int sched_ref_job_cut(int pass, int index);
  import "DPI-C" function int sched_ref_cuts(int which);
  import "DPI-C" function int sched_ref_fail_count();
  import "DPI-C" function int sched_ref_fail_row(int entry);
  import "DPI-C" function int sched_ref_rows_received();
  import "DPI-C" function int sched_ref_any_lost();
  import "DPI-C" function int sched_ref_first_stat(int which);
  import "DPI-C" function int sched_ref_final_byte(int row, int col);
  import "DPI-C" function int sched_ref_final_row_syndrome(int row, int lane);
  import "DPI-C" function int sched_ref_final_col_syndrome(int col, int lane);
  import "DPI-C" function int sched_ref_row_failed(int row);
  import "DPI-C" function int sched_ref_col_failed(int col);
  import "DPI-C" function int sched_ref_final_stat(int which);
  import "DPI-C" function int sched_ref_cleared_rows();
  import "DPI-C" function int sched_ref_cleared_cols();
  import "DPI-C" function int sched_ref_pass_failures(int pass);
  import "DPI-C" function int sched_ref_model_agrees();
  import "DPI-C" function int sched_ref_ranked_model_difference();
  import "DPI-C" function int sched_ref_ranked_model_failures(int pass);
  import "DPI-C" function int sched_ref_handoff_delay(int lanes);
  import "DPI-C" function int sched_ref_decode_latency(int lanes, int passes);
  import "DPI-C" function void sched_ref_geometry(int rows, int cols, int row_parity, int col_parity);
  import "DPI-C" function void sched_ref_grid_row(int row);
  import "DPI-C" function void sched_ref_grid_col(int col);

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Give the asynchronous reset an edge before the first clock
  initial #1 rst_n = 1'b0;

  time_t cycle = '0;

  always @(posedge clk) cycle <= cycle + 1;

  // Scheduler
  logic                  handoff_valid = 1'b0;
  handoff_t              handoff = '0;
  logic                  engine_release;
  logic                  engine_release_soon;
  logic                  bank_release_valid;
  logic [BANK_W-1:0]     bank_release;
  logic                  decode_valid;
  logic [BANK_W-1:0]     decode_bank;
  logic                  sched_col_rd_valid;
  logic [INDEX_W-1:0]    sched_col_rd_index;
  syndromes_t            sched_col_rd_data;
  logic                  sched_row_rd_valid;
  logic [INDEX_W-1:0]    sched_row_rd_index;
  syndromes_t            sched_row_rd_syndrome;
  row_info_t             sched_row_rd_info;
  bitmap_t               row_nonzero;
  bitmap_t               col_nonzero;
  bitmap_t               row_lost;
  logic                  lost_clear;
  logic                  job_valid;
  logic                  job_ready;
  job_t                  job;
  logic [BUF_ID_W-1:0]   decode_buffer;
  logic                  raw_mode;
  logic                  done_valid;
  cw_done_t              done;
  logic                  corrector_idle;
  logic                  decode_done;
  logic                  completion_valid;
  completion_t           completion;

  // Engine and corrector
  logic                  first_job_valid = 1'b0;
  logic                  first_job_ready;
  job_t                  first_job = '0;
  logic                  first_result_valid;
  result_t               first_result;
  logic                  result_valid;
  logic                  result_ready;
  result_t               result;
  logic                  buf_valid;
  buf_access_t           buf_access;
  logic [BUF_CODE_W-1:0] buf_rdata;
  logic                  corr_col_rd_valid;
  logic [INDEX_W-1:0]    corr_col_rd_index;
  syndromes_t            corr_col_rd_data;
  logic                  corr_col_wr_valid;
  logic [INDEX_W-1:0]    corr_col_wr_index;
  syndromes_t            corr_col_wr_data;
  logic                  corr_row_rd_valid;
  logic [INDEX_W-1:0]    corr_row_rd_index;
  syndromes_t            corr_row_rd_syndrome;
  logic                  corr_row_wr_valid;
  logic [INDEX_W-1:0]    corr_row_wr_index;
  syndromes_t            corr_row_wr_syndrome;

  dnd_pass_scheduler #(
      .BUILD (BUILD),
      .ENGINE(ENGINE)
  ) u_scheduler (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .now_i                (cycle),
      .handoff_valid_i      (handoff_valid),
      .handoff_i            (handoff),
      .engine_release_o     (engine_release),
      .engine_release_soon_o(engine_release_soon),
      .bank_release_valid_o (bank_release_valid),
      .bank_release_o       (bank_release),
      .decode_valid_o       (decode_valid),
      .decode_bank_o        (decode_bank),
      .col_rd_valid_o       (sched_col_rd_valid),
      .col_rd_index_o       (sched_col_rd_index),
      .col_rd_data_i        (sched_col_rd_data),
      .row_rd_valid_o       (sched_row_rd_valid),
      .row_rd_index_o       (sched_row_rd_index),
      .row_rd_syndrome_i    (sched_row_rd_syndrome),
      .row_rd_info_i        (sched_row_rd_info),
      .row_nonzero_i        (row_nonzero),
      .col_nonzero_i        (col_nonzero),
      .row_lost_i           (row_lost),
      .lost_clear_o         (lost_clear),
      .job_valid_o          (job_valid),
      .job_ready_i          (job_ready),
      .job_o                (job),
      .decode_buffer_o      (decode_buffer),
      .raw_mode_o           (raw_mode),
      .done_valid_i         (done_valid),
      .done_i               (done),
      .corrector_idle_i     (corrector_idle),
      .decode_done_o        (decode_done),
      .completion_valid_o   (completion_valid),
      .completion_o         (completion)
  );

  dnd_engine #(
      .BUILD     (BUILD),
      .FIRST_PASS(ENGINE == 0)
  ) u_engine (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .first_job_valid_i   (first_job_valid),
      .first_job_ready_o   (first_job_ready),
      .first_job_i         (first_job),
      .first_result_valid_o(first_result_valid),
      .first_result_o      (first_result),
      .job_valid_i         (job_valid),
      .job_ready_o         (job_ready),
      .job_i               (job),
      .result_valid_o      (result_valid),
      .result_ready_i      (result_ready),
      .result_o            (result)
  );

  dnd_corrector #(
      .BUILD(BUILD)
  ) u_corrector (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .buffer_i         (decode_buffer),
      .raw_mode_i       (raw_mode),
      .result_valid_i   (result_valid),
      .result_ready_o   (result_ready),
      .result_i         (result),
      .buf_valid_o      (buf_valid),
      .buf_o            (buf_access),
      .buf_rdata_i      (buf_rdata),
      .col_rd_valid_o   (corr_col_rd_valid),
      .col_rd_index_o   (corr_col_rd_index),
      .col_rd_data_i    (corr_col_rd_data),
      .col_wr_valid_o   (corr_col_wr_valid),
      .col_wr_index_o   (corr_col_wr_index),
      .col_wr_data_o    (corr_col_wr_data),
      .row_rd_valid_o   (corr_row_rd_valid),
      .row_rd_index_o   (corr_row_rd_index),
      .row_rd_syndrome_i(corr_row_rd_syndrome),
      .row_wr_valid_o   (corr_row_wr_valid),
      .row_wr_index_o   (corr_row_wr_index),
      .row_wr_syndrome_o(corr_row_wr_syndrome),
      .done_valid_o     (done_valid),
      .done_o           (done),
      .idle_o           (corrector_idle)
  );

  // Results and counters
  int passed = 0;
  int failed = 0;

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // Buffer model, read data two cycles after the request
  logic [BUF_CODE_W-1:0] memory[WORDS];
  logic [BUF_CODE_W-1:0] read_stage;
  logic [BUF_ID_W-1:0]   expect_buffer = '0;
  int                    buffer_faults = 0;

  always @(posedge clk) begin
    if (rst_n && buf_valid) begin
      if (buf_access.buffer != expect_buffer) buffer_faults++;
      if (buf_access.write) memory[buf_access.addr] <= buf_access.data;
      else read_stage <= memory[buf_access.addr];
    end
    buf_rdata <= read_stage;
  end

  // Classify every corrector read with the testbench code
  int block_corrected = 0;
  int block_uncorrectable = 0;
  int total_corrected = 0;
  int total_uncorrectable = 0;

  always @(posedge clk) begin
    if (rst_n && buf_valid && !buf_access.write) begin
      automatic read_t stored = read_word(memory[buf_access.addr]);
      if (stored.corrected) block_corrected++;
      if (stored.uncorrectable) block_uncorrectable++;
    end
  end

  // Store model of the decoding bank, a read of the entry being written returns the old data
  syndromes_t col_store[COLS];
  syndromes_t row_store[ROWS];
  row_info_t  info_store[ROWS];
  logic [BANK_W-1:0] expect_bank = '0;
  int         store_faults = 0;

  always @(posedge clk) begin
    if (sched_col_rd_valid) sched_col_rd_data <= col_store[sched_col_rd_index];
    if (sched_row_rd_valid) begin
      sched_row_rd_syndrome <= row_store[sched_row_rd_index];
      sched_row_rd_info <= info_store[sched_row_rd_index];
    end
    if (corr_col_rd_valid) corr_col_rd_data <= col_store[corr_col_rd_index];
    if (corr_row_rd_valid) corr_row_rd_syndrome <= row_store[corr_row_rd_index];
    if (rst_n && corr_col_wr_valid) begin
      col_store[corr_col_wr_index] <= corr_col_wr_data;
      col_nonzero[corr_col_wr_index] <= corr_col_wr_data != '0;
    end
    if (rst_n && corr_row_wr_valid) begin
      row_store[corr_row_wr_index] <= corr_row_wr_syndrome;
      row_nonzero[corr_row_wr_index] <= corr_row_wr_syndrome != '0;
    end
    if (rst_n && lost_clear) row_lost <= '0;
    if (rst_n && (sched_col_rd_valid && corr_col_rd_valid || sched_row_rd_valid && corr_row_rd_valid)) begin
      store_faults++;
    end
    if (rst_n && (sched_col_rd_valid || sched_row_rd_valid || corr_col_wr_valid
                  || corr_row_wr_valid) && decode_bank != expect_bank) begin
      store_faults++;
    end
  end

  // Count the lost-mark clears of the block being decoded
  int lost_clears = 0;

  always @(posedge clk) begin
    if (rst_n && lost_clear) lost_clears++;
  end

  // Compare the erasures of every later-pass job with the reference, as a set of positions
  int job_faults = 0;
  int jobs_checked = 0;
  int wide_row_jobs = 0;

  always @(posedge clk) begin
    if (rst_n && job_valid && job_ready && due_cycle >= 0) begin
      automatic int pass = int'(u_scheduler.pass_q);
      automatic int index = int'(job.index);
      automatic int count = sched_ref_job_count(pass, index);
      automatic bitmap_t taken = '0;
      automatic bitmap_t expected = '0;
      automatic bit stray = 1'b0;
      automatic fail_key_t key = '0;
      if (job.kind == CW_ROW) begin
        key.lost  = sched_ref_job_lost(pass, index) != 0;
        key.score = key.lost ? '0 : SCORE_W'(sched_ref_row_score(index));
      end
      for (int entry = 0; entry < MAX_PARITY; entry++) begin
        if (entry < int'(job.erasure_count)) taken[job.erasure_pos[entry]] = 1'b1;
        else if (job.erasure_pos[entry] != '0) stray = 1'b1;
        if (entry < count) expected[sched_ref_job_pos(pass, index, entry)] = 1'b1;
      end
      if (int'(job.erasure_count) != count || taken != expected || stray
          || job.force_fail != (sched_ref_job_lost(pass, index) != 0)
          || job.cut != (sched_ref_job_cut(pass, index) != 0) || job.key != key) begin
        if (job_faults < 4) begin
          $display("FAIL at cycle %0d: pass %0d word %0d, %0d erasures, forced %0b, cut %0b, key %0b/%0d, expected %0d cut %0b key %0b/%0d",
                   cycle, pass, index, job.erasure_count, job.force_fail, job.cut, job.key.lost,
                   job.key.score, count, sched_ref_job_cut(pass, index), key.lost, key.score);
        end
        job_faults++;
      end
      jobs_checked++;
      if (job.kind == CW_ROW && int'(job.erasure_count) > COL_PARITY) wide_row_jobs++;
    end
  end

  // Most codewords between the store read and the result
  int most_in_flight = 0;

  always @(posedge clk) begin
    if (rst_n && u_scheduler.state_q == 3'd1) begin
      automatic int in_flight = int'(u_scheduler.issue_index_q) - int'(u_scheduler.done_count_q);
      if (in_flight > most_in_flight) most_in_flight = in_flight;
    end
  end

  // Rows of the next block, one pass-1 job per row time at a chosen phase
  int  first_phase = -1;
  int  first_offered = 0;
  int  first_returned = 0;
  int  first_ready_cycles = 0;

  always @(posedge clk) begin
    if (first_job_valid && first_job_ready) first_job_valid <= 1'b0;
    if (rst_n && first_phase >= 0 && int'(cycle % COLS) == first_phase) begin
      automatic job_t next = '0;
      next.kind = CW_ROW;
      next.first_pass = 1'b1;
      next.index = INDEX_W'($urandom_range(0, ROWS - 1));
      for (int lane = 0; lane < ROW_PARITY; lane++) next.syndrome[lane] = 8'($urandom);
      next.erasure_count = COUNT_W'($urandom_range(0, ROW_PARITY));
      for (int entry = 0; entry < int'(next.erasure_count); entry++) begin
        next.erasure_pos[entry] = INDEX_W'((entry * 17 + 3) % COLS);
      end
      if (ENGINE == 0 && first_job_valid && !first_job_ready) begin
        check(1'b0, "a pass-1 row waited a whole row time");
      end
      first_job_valid <= 1'b1;
      first_job <= next;
      first_offered++;
    end
    if (rst_n && first_result_valid) first_returned++;
    if (rst_n && first_job_ready) first_ready_cycles++;
  end

  // Hand-offs that this scheduler takes
  logic start_seen;

  assign start_seen = handoff_valid && !handoff.dropped && int'(handoff.engine) == ENGINE;

  // Decode-complete timing
  longint watchdog_mark = 0;
  longint handoff_cycle = -1;
  longint due_cycle = -1;
  longint ready_cycle = -1;
  int     worst_margin[MAX_PASSES+1] = '{default: 1 << 30};
  int     block_passes = 1;
  bit     block_raw = 1'b0;
  int     block_lost_rows = 0;
  int     completions = 0;
  int     completions_by_passes[MAX_PASSES+1] = '{default: 0};
  int     timing_faults = 0;
  int     soon_at_start[MAX_PASSES+1] = '{default: -1};

  always @(posedge clk) begin
    if (rst_n) begin
      automatic bit busy = due_cycle >= 0;
      automatic bit expect_release = !start_seen && (!busy || longint'(cycle) >= due_cycle - 1);
      automatic bit expect_soon = !busy || due_cycle - longint'(cycle) <= SOON_SPAN;
      if (u_scheduler.counts_ready && ready_cycle < 0) ready_cycle = longint'(cycle);
      if (engine_release != expect_release) timing_faults++;
      if (engine_release_soon != expect_soon) timing_faults++;
      if (decode_valid != (busy && !start_seen)) timing_faults++;
      if (decode_valid && decode_bank != expect_bank) timing_faults++;
      if (start_seen) soon_at_start[block_passes] = engine_release_soon;
      if (decode_done != (busy && longint'(cycle) == due_cycle)) timing_faults++;
      if (completion_valid != decode_done || bank_release_valid != decode_done) timing_faults++;
      if (decode_done) begin
        automatic int margin = int'(longint'(cycle) - ready_cycle);
        if (margin < worst_margin[block_passes]) worst_margin[block_passes] = margin;
        completions++;
        completions_by_passes[block_passes]++;
        due_cycle = -1;
      end
    end
  end

  // Pass durations, printed with +passes
  longint pass_start = 0;
  bit     show_passes = 1'b0;

  always @(posedge clk) begin
    if (rst_n && handoff_valid && !handoff.dropped) pass_start = longint'(cycle) + 1;
    if (rst_n && u_scheduler.state_q == 3'd2) begin
      if (show_passes) begin
        $display("  pass %0d: %0d cycles", u_scheduler.pass_q, longint'(cycle) - pass_start);
      end
      pass_start = longint'(cycle) + 1;
    end
  end

  // Confidence settings of the blocks that follow, the reset values at first
  confidence_cfg_t confidence = '{
      cutoff: '0,
      row_limit: LIMIT_W'(ROW_PARITY),
      col_limit: LIMIT_W'(COL_PARITY)
  };

  task automatic set_confidence(int cutoff, int row_limit, int col_limit);
    confidence.cutoff = BYTE_RANK_W'(cutoff);
    confidence.row_limit = LIMIT_W'(row_limit);
    confidence.col_limit = LIMIT_W'(col_limit);
    sched_ref_confidence(cutoff, row_limit, col_limit);
  endtask

  // Load the hand-off state of one block and start it
  task automatic start_block(int index, int scenario, int passes, bit raw, int policy_bits,
                             int phase);
    automatic handoff_t value = '0;
    automatic int fail_total = sched_ref_block(int'(SEED) + index, scenario, passes, raw,
                                               policy_bits);
    // Engine 1 has no pass-1 port, so the rows it is offered must stay untaken
    first_phase = phase;

    for (int word = 0; word < WORDS; word++) memory[word] = '0;
    for (int row = 0; row < ROWS; row++) begin
      for (int col = 0; col < COLS; col++) begin
        automatic int address = row * COLS + col;
        memory[address/WORD_BYTES][(address%WORD_BYTES)*8+:8] = 8'(sched_ref_buffer_byte(row,
                                                                                           col));
      end
    end

    // Store check bits, one flipped in a quarter of the words and two in a sixteenth, which
    // leaves every data byte as the model has it
    for (int word = 0; word < WORDS; word++) begin
      automatic int draw = $urandom_range(0, 15);
      automatic int first = BUF_WORD_W + $urandom_range(0, BUF_CHECK_W - 1);
      automatic int second = BUF_WORD_W + (first - BUF_WORD_W + $urandom_range(1, BUF_CHECK_W - 1))
                             % BUF_CHECK_W;
      memory[word] = codeword(memory[word][BUF_WORD_W-1:0]);
      if (draw <= 4) memory[word][first] = ~memory[word][first];
      if (draw == 4) memory[word][second] = ~memory[word][second];
    end
    block_corrected = 0;
    block_uncorrectable = 0;
    row_nonzero = '0;
    col_nonzero = '0;
    row_lost = '0;
    for (int row = 0; row < ROWS; row++) begin
      automatic row_info_t info = '0;
      row_store[row] = '0;
      for (int lane = 0; lane < ROW_PARITY; lane++) begin
        row_store[row][lane] = 8'(sched_ref_row_syndrome(row, lane));
      end
      row_nonzero[row] = row_store[row] != '0;
      row_lost[row] = sched_ref_lost(row) != 0;
      info.overflow = sched_ref_flag_overflow(row) != 0;
      info.flag_count = COUNT_W'(sched_ref_flag_count(row));
      info.score = SCORE_W'(sched_ref_row_score(row));
      for (int entry = 0; entry < int'(info.flag_count); entry++) begin
        info.flag_pos[entry] = INDEX_W'(sched_ref_flag_pos(row, entry));
      end
      info_store[row] = info;
    end
    for (int col = 0; col < COLS; col++) begin
      col_store[col] = '0;
      for (int lane = 0; lane < COL_PARITY; lane++) begin
        col_store[col][lane] = 8'(sched_ref_col_syndrome(col, lane));
      end
      col_nonzero[col] = col_store[col] != '0;
    end

    value.buffer = BUF_ID_W'($urandom_range(0, BUF_COUNT - 1));
    value.bank = BANK_W'($urandom_range(0, BANK_COUNT - 1));
    value.engine = ENGINE_W'(ENGINE);
    value.raw_mode = raw;
    value.passes = PASS_W'(passes);
    for (int pass = 0; pass < MAX_PASSES; pass++) begin
      value.policy[pass] = erasure_policy_e'((policy_bits >> (2 * pass)) & 3);
    end
    value.confidence = confidence;
    value.rows_received = (INDEX_W + 1)'(sched_ref_rows_received());
    value.lost_rows = sched_ref_any_lost() != 0;
    value.rows_first_pass_errors = STAT_W'(sched_ref_first_stat(0));
    value.symbols_corrected = STAT_W'(sched_ref_first_stat(1));
    value.erasures_used = STAT_W'(sched_ref_first_stat(2));
    value.fail_count = (INDEX_W + 1)'(fail_total);

    // Hand over the first COL_PARITY failed rows, as the ingest keeps them
    for (int entry = 0; entry < COL_PARITY; entry++) begin
      value.fail_rows[entry] = INDEX_W'(sched_ref_fail_row(entry));
    end
    expect_buffer = value.buffer;
    expect_bank = value.bank;
    block_lost_rows = $countones(row_lost);
    lost_clears = 0;
    job_faults = 0;
    jobs_checked = 0;
    wide_row_jobs = 0;

    @(negedge clk);
    handoff_valid = 1'b1;
    handoff = value;
    handoff_cycle = longint'(cycle);
    due_cycle = handoff_cycle + longint'(sched_ref_decode_latency(CHIEN_LANES, passes))
        - longint'(sched_ref_handoff_delay(CHIEN_LANES));
    ready_cycle = -1;
    block_passes = passes;
    block_raw = raw;
    @(negedge clk);
    handoff_valid = 1'b0;
    handoff = '0;
  endtask

  // Raw blocks whose bitmaps mark more than the counts
  int raw_marked_blocks = 0;

  // Wait for decode-complete and compare the block with the model
  task automatic finish_block(string name);
    automatic completion_t seen;
    automatic int byte_errors = 0;
    automatic int row_errors = 0;
    automatic int col_errors = 0;
    automatic int bitmap_errors = 0;

    while (!completion_valid) @(negedge clk);
    seen = completion;
    check(longint'(cycle) == due_cycle || due_cycle < 0,
          $sformatf("%s: decode-complete off T + L", name));
    check(longint'(seen.decode_time) == longint'(cycle), $sformatf("%s: decode time", name));
    check(seen.buffer == expect_buffer && !seen.dropped, $sformatf("%s: buffer", name));
    check(bank_release == expect_bank, $sformatf("%s: released bank", name));

    for (int row = 0; row < ROWS; row++) begin
      if (seen.row_failed[row] != (sched_ref_row_failed(row) != 0)) bitmap_errors++;
    end
    for (int col = 0; col < COLS; col++) begin
      if (seen.col_failed[col] != (sched_ref_col_failed(col) != 0)) bitmap_errors++;
    end
    for (int index = ROWS; index < MAX_DIM; index++) if (seen.row_failed[index]) bitmap_errors++;
    for (int index = COLS; index < MAX_DIM; index++) if (seen.col_failed[index]) bitmap_errors++;
    check(bitmap_errors == 0, $sformatf("%s: %0d bitmap bits differ", name, bitmap_errors));

    // Check the lost-mark clears against the column passes and the lost rows at the hand-off
    begin
      automatic int expect_clears = 0;
      if (block_lost_rows <= COL_PARITY) begin
        for (int pass = 2; pass <= block_passes; pass += 2) begin
          if (sched_ref_pass_failures(pass) <= ROW_PARITY) expect_clears++;
        end
      end
      check(lost_clears == expect_clears,
            $sformatf("%s: %0d lost-mark clears with %0d rows lost at the hand-off, expected %0d",
                      name, lost_clears, block_lost_rows, expect_clears));
    end

    // Check that every column fails when the lost marks must remain
    if (block_lost_rows > COL_PARITY || (block_passes == 1 && block_lost_rows > 0)) begin
      automatic int good_cols = 0;
      for (int col = 0; col < COLS; col++) good_cols += !seen.col_failed[col];
      check(good_cols == 0 && int'(seen.stats.cols_uncorrectable) == COLS,
            $sformatf("%s: %0d columns good and %0d counted failed with %0d lost rows kept", name,
                      good_cols, seen.stats.cols_uncorrectable, block_lost_rows));
    end

    check(int'(seen.stats.rows_first_pass_errors) == sched_ref_final_stat(0),
          $sformatf("%s: rows with first-pass errors %0d, expected %0d", name,
                    seen.stats.rows_first_pass_errors, sched_ref_final_stat(0)));
    check(int'(seen.stats.rows_uncorrectable) == sched_ref_final_stat(1),
          $sformatf("%s: rows uncorrectable %0d, expected %0d", name,
                    seen.stats.rows_uncorrectable, sched_ref_final_stat(1)));
    check(int'(seen.stats.cols_uncorrectable) == sched_ref_final_stat(2),
          $sformatf("%s: columns uncorrectable %0d, expected %0d", name,
                    seen.stats.cols_uncorrectable, sched_ref_final_stat(2)));
    check(int'(seen.stats.symbols_corrected) == sched_ref_final_stat(3),
          $sformatf("%s: symbols corrected %0d, expected %0d", name,
                    seen.stats.symbols_corrected, sched_ref_final_stat(3)));
    check(int'(seen.stats.erasures_used) == sched_ref_final_stat(4),
          $sformatf("%s: erasures used %0d, expected %0d", name, seen.stats.erasures_used,
                    sched_ref_final_stat(4)));
    check(int'(seen.memory.corrected) == block_corrected
          && int'(seen.memory.uncorrectable) == block_uncorrectable,
          $sformatf("%s: memory counts %0d corrected and %0d uncorrectable, reads found %0d and %0d",
                    name, seen.memory.corrected, seen.memory.uncorrectable, block_corrected,
                    block_uncorrectable));
    total_corrected += block_corrected;
    total_uncorrectable += block_uncorrectable;
    check(job_faults == 0 && (block_passes == 1 || jobs_checked > 0),
          $sformatf("%s: %0d of %0d later-pass jobs take other erasures than the reference", name,
                    job_faults, jobs_checked));
    check(sched_ref_model_agrees() != 0,
          $sformatf("%s: the reference's pass schedule differs from the block model's", name));

    // Compare with the block model given the byte ranks, at the block's own cutoff and limits
    begin
      automatic int difference = sched_ref_ranked_model_difference();
      automatic string counts = "";
      for (int pass = 1; pass <= block_passes; pass++) begin
        counts = {counts, $sformatf(" %0d/%0d", sched_ref_pass_failures(pass),
                                    sched_ref_ranked_model_failures(pass))};
      end
      check(difference == 0, $sformatf(
            "%s: the ranked block model decodes otherwise (field %0d, failures reference/model:%s)",
            name, difference, counts));
    end
    check(int'(seen.rows_received) == sched_ref_rows_received()
          && seen.lost_rows == (sched_ref_any_lost() != 0) && !seen.over_length,
          $sformatf("%s: hand-off fields", name));

    for (int row = 0; row < ROWS; row++) begin
      for (int col = 0; col < COLS; col++) begin
        automatic int address = row * COLS + col;
        if (memory[address/WORD_BYTES][(address%WORD_BYTES)*8+:8] != 8'(sched_ref_final_byte(row,
                                                                                             col))) begin
          byte_errors++;
        end
      end
    end
    check(byte_errors == 0, $sformatf("%s: %0d buffer bytes differ", name, byte_errors));

    // Stored syndromes must equal those of the delivered block
    for (int row = 0; row < ROWS; row++) begin
      for (int lane = 0; lane < MAX_PARITY; lane++) begin
        automatic int expect_value = lane < ROW_PARITY ? sched_ref_final_row_syndrome(row, lane) : 0;
        if (row_store[row][lane] != 8'(expect_value)) begin
          row_errors++;
        end
      end
    end
    for (int col = 0; col < COLS; col++) begin
      for (int lane = 0; lane < MAX_PARITY; lane++) begin
        automatic int expect_value = lane < COL_PARITY ? sched_ref_final_col_syndrome(col, lane) : 0;
        if (col_store[col][lane] != 8'(expect_value)) col_errors++;
      end
    end
    check(row_errors == 0 && col_errors == 0,
          $sformatf("%s: %0d row and %0d column syndromes differ from the block", name, row_errors,
                    col_errors));
    $display("%s: decode-complete at T + %0d, margin %0d cycles, %0d rows and %0d columns failed",
             name, longint'(cycle) - handoff_cycle + D0,
             ready_cycle < 0 ? 0 : int'(longint'(cycle) - ready_cycle),
             seen.stats.rows_uncorrectable, seen.stats.cols_uncorrectable);
    $display("%s: %0d corrected and %0d uncorrectable buffer reads", name, block_corrected,
             block_uncorrectable);
    if (block_raw) begin
      automatic int marked_rows = $countones(seen.row_failed);
      automatic int marked_cols = $countones(seen.col_failed);
      $display("%s: raw bitmaps mark %0d rows and %0d columns", name, marked_rows, marked_cols);
      if (marked_rows > int'(seen.stats.rows_uncorrectable)
          || marked_cols > int'(seen.stats.cols_uncorrectable)) begin
        raw_marked_blocks++;
      end
    end
  endtask

  // Watchdog, restarted by every completion
  always @(posedge clk) begin
    if (decode_done) watchdog_mark = longint'(cycle);
    if (longint'(cycle) - watchdog_mark > WATCHDOG_CYCLES) begin
      $display("FAIL: no decode-complete for %0d cycles", WATCHDOG_CYCLES);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1);
    end
  end

  // Policies packed two bits per pass
  localparam int POLICY_DEFAULT = 32'h00aa_aaa9;  // flags, then failed lists
  localparam int POLICY_ROW_FLAGS = 32'h0099_9999;  // later row passes use their own flags
  localparam int POLICY_NONE = 32'h0000;

  // Raw blocks by scenario: lost rows, a truncated block and rows too damaged for pass 1
  localparam int RAW_BLOCKS = 12;
  localparam int RAW_SCENARIO[RAW_BLOCKS] = '{3, 3, 3, 3, 3, 3, 6, 6, 6, 2, 2, 2};
  localparam int RAW_PASSES[RAW_BLOCKS] = '{1, 2, 3, 4, 5, 6, 2, 3, 5, 2, 4, 6};

  // Blocks cut short, with 16 or 17 lost rows, shifted by a row, or with lost rows under errors
  localparam int KEPT_BLOCKS = 18;
  localparam int KEPT_SCENARIO[KEPT_BLOCKS] = '{
      8, 8, 8, 8, 9, 9, 10, 10, 10, 11, 11, 11, 12, 12, 12, 12, 12, 12
  };
  localparam int KEPT_PASSES[KEPT_BLOCKS] = '{2, 3, 4, 6, 2, 4, 2, 3, 5, 1, 3, 4, 1, 2, 3, 4, 5, 6};

  // Blocks past six passes, which only a two-engine build runs
  localparam int LONG_BLOCKS = 12;
  localparam int LONG_SCENARIO[LONG_BLOCKS] = '{1, 2, 3, 4, 5, 7, 12, 6, 11, 9, 1, 8};
  localparam int LONG_PASSES[LONG_BLOCKS] = '{7, 8, 9, 10, 11, 12, 12, 12, 12, 12, 12, 8};

  // Weighted erasure blocks: scenario, passes, policies, cutoff, the limits k and F, and what the
  // reference must see in the block for it to test its rule
  localparam int POLICY_WEIGHTED_COLUMNS = 32'h0000_00dd;  // flags in rows, weighted columns
  localparam int POLICY_WEIGHTED_LATER = 32'h0000_00fd;  // flags, then weighted
  localparam int POLICY_WEIGHTED_SECOND = 32'h0000_000d;  // flags, then one weighted column pass
  localparam int POLICY_WEIGHTED_ROWS = 32'h0000_03bb;  // weighted rows, failed lists in columns
  localparam int POLICY_WEIGHTED_THIRD = 32'h0000_0030;  // errors only, then weighted rows
  localparam int POLICY_MIXED = 32'h009c_3daf;  // every policy, mixed over twelve passes

  typedef enum int {
    EXPECT_REORDERED_CUT,
    EXPECT_COLUMN_CUT,
    EXPECT_NO_COLUMN_CUT,
    EXPECT_ROW_CUT,
    EXPECT_LOST_ROW_CHOSEN,
    EXPECT_FAILED_ROWS
  } expect_e;

  localparam int WEIGHTED_BLOCKS = 18;
  localparam int WEIGHTED_SCENARIO[WEIGHTED_BLOCKS] = '{
      4, 4, 4, 4, 13, 13, 4, 14, 14, 2, 2, 2, 15, 15, 16, 1, 12, 7
  };
  localparam int WEIGHTED_PASSES[WEIGHTED_BLOCKS] = '{
      4, 4, 2, 2, 2, 2, 4, 4, 4, 5, 5, 5, 3, 3, 4, 12, 12, 12
  };
  localparam int WEIGHTED_POLICY[WEIGHTED_BLOCKS] = '{
      POLICY_WEIGHTED_COLUMNS,
      POLICY_WEIGHTED_LATER,
      POLICY_WEIGHTED_SECOND,
      POLICY_WEIGHTED_SECOND,
      POLICY_WEIGHTED_SECOND,
      POLICY_WEIGHTED_SECOND,
      POLICY_DEFAULT,
      POLICY_DEFAULT,
      POLICY_WEIGHTED_LATER,
      POLICY_WEIGHTED_ROWS,
      POLICY_WEIGHTED_ROWS,
      POLICY_WEIGHTED_ROWS,
      POLICY_WEIGHTED_THIRD,
      POLICY_WEIGHTED_THIRD,
      POLICY_WEIGHTED_LATER,
      POLICY_MIXED,
      POLICY_MIXED,
      POLICY_MIXED
  };
  localparam int WEIGHTED_CUTOFF[WEIGHTED_BLOCKS] = '{
      0, 2, 0, 0, 0, 0, 0, 0, 0, 3, 3, 3, 0, 0, 0, 4, 8, 2
  };
  localparam int WEIGHTED_ROW_LIMIT[WEIGHTED_BLOCKS] = '{
      10, 10, 10, 10, 10, 10, 10, 10, 10, 0, 5, 10, 10, 9, 10, 7, 4, 10
  };
  localparam int WEIGHTED_COL_LIMIT[WEIGHTED_BLOCKS] = '{
      8, 0, 16, 15, 16, 15, 16, 16, 16, 16, 16, 16, 16, 16, 10, 12, 16, 3
  };
  localparam expect_e WEIGHTED_EXPECT[WEIGHTED_BLOCKS] = '{
      EXPECT_REORDERED_CUT,
      EXPECT_COLUMN_CUT,
      EXPECT_COLUMN_CUT,
      EXPECT_COLUMN_CUT,
      EXPECT_NO_COLUMN_CUT,
      EXPECT_COLUMN_CUT,
      EXPECT_FAILED_ROWS,
      EXPECT_FAILED_ROWS,
      EXPECT_COLUMN_CUT,
      EXPECT_ROW_CUT,
      EXPECT_ROW_CUT,
      EXPECT_ROW_CUT,
      EXPECT_ROW_CUT,
      EXPECT_ROW_CUT,
      EXPECT_LOST_ROW_CHOSEN,
      EXPECT_ROW_CUT,
      EXPECT_ROW_CUT,
      EXPECT_COLUMN_CUT
  };
  localparam int WEIGHTED_FAILED_ROWS[WEIGHTED_BLOCKS] = '{
      17, 0, 17, 17, 16, 16, 17, 40, 40, 0, 0, 0, 0, 0, 19, 0, 0, 0
  };

  // Check that the reference saw what the weighted block is meant to test
  function automatic string weighted_intent(int index, int fail_total);
    automatic int wanted_fails = WEIGHTED_FAILED_ROWS[index];
    if (wanted_fails != 0 && fail_total != wanted_fails) begin
      return $sformatf("%0d rows failed pass 1, the case needs %0d", fail_total, wanted_fails);
    end
    case (WEIGHTED_EXPECT[index])
      EXPECT_REORDERED_CUT:
      if (sched_ref_cuts(2) == 0) return "no cut column pass chose other rows than the lowest";
      EXPECT_COLUMN_CUT: if (sched_ref_cuts(1) == 0) return "no column pass left a failed row out";
      EXPECT_NO_COLUMN_CUT:
      if (sched_ref_cuts(1) != 0) return "a column pass left a failed row out";
      EXPECT_ROW_CUT: if (sched_ref_cuts(0) == 0) return "no later row job left a candidate out";
      EXPECT_LOST_ROW_CHOSEN:
      if (sched_ref_cuts(3) == 0) return "no cut column pass chose the lost row";
      default: ;
    endcase
    return "";
  endfunction

  // Blocks with more failed columns than COL_PARITY before a FAILED row pass. The first has five rows,
  // each wrong in the same six columns, where the build has room for them, and the rest are drawn.
  localparam int SCENARIO_COLUMNS_PAST_COL_PARITY = 17;
  localparam int COLUMN_BLOCKS = 8;
  localparam int COLUMN_PASSES[COLUMN_BLOCKS] = '{4, 3, 5, 6, 4, 12, 3, 8};
  localparam int GRID_ROWS[5] = '{0, 1, 2, 7, 19};
  localparam int GRID_COLS[6] = '{5, 7, 8, 15, 16, 18};

  // Use the fixed grid only where its rows fail pass 1 and its columns an errors-only pass 2
  function automatic bit fixed_grid_fits();
    return ROWS > 19 && COLS > 18 && 5 > COL_PARITY && 6 > ROW_PARITY / 2 && 6 <= ROW_PARITY;
  endfunction

  // Hand a kept block to the other engine, which this scheduler must ignore
  task automatic send_other_engine(int passes);
    automatic longint left = due_cycle - longint'(cycle);
    repeat ($urandom_range(1, left > 3000 ? 3000 : int'(left) - 2)) @(negedge clk);
    handoff_valid = 1'b1;
    handoff = '0;
    handoff.engine = ENGINE_W'(1 - ENGINE);
    handoff.passes = PASS_W'(passes);
    handoff.buffer = ~expect_buffer;
    handoff.bank = BANK_W'((int'(expect_bank) + 1) % BANK_COUNT);
    @(negedge clk);
    handoff_valid = 1'b0;
    handoff = '0;
  endtask

  initial begin
    automatic int policies[3] = '{POLICY_DEFAULT, POLICY_ROW_FLAGS, POLICY_NONE};
    automatic int sweep_step = 0;
    automatic int expected_blocks = 0;
    automatic bit regular_list = 1'b0;
    void'($urandom(SEED));
    show_passes = $test$plusargs("passes");
    sched_ref_geometry(ROWS, COLS, ROW_PARITY, COL_PARITY);
    $display("geometry %0d x %0d, row parity %0d, column parity %0d", ROWS, COLS, ROW_PARITY,
             COL_PARITY);
    $display("engine %0d, decode latency for P = %0d at 1 to %0d passes:", ENGINE, CHIEN_LANES,
             BUILD_PASSES);
    for (int passes = 1; passes <= BUILD_PASSES; passes++) begin
      $display("  %0d passes: %0d cycles", passes, sched_ref_decode_latency(CHIEN_LANES, passes));
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // A sweep of the next block's row phase, or the regular block list
    if ($value$plusargs("sweep=%d", sweep_step)) begin
      automatic int sweep_passes = 4;
      automatic int long_step = 0;
      automatic int part = 1;
      automatic int parts = 1;
      automatic int sweep_index = 0;
      void'($value$plusargs("sweep_passes=%d", sweep_passes));
      void'($value$plusargs("part=%d", part));
      void'($value$plusargs("parts=%d", parts));
      check(parts >= 1 && part >= 1 && part <= parts, "the sweep part lies outside its part count");
      if (parts < 1) parts = 1;

      // Deal the blocks of a split sweep out in turn, so that every part gets its share of long blocks
      if (parts > 1) $display("sweep part %0d of %0d", part, parts);
      for (int phase = 0; phase < COLS; phase += sweep_step) begin
        if (sweep_index++ % parts == part - 1) begin
          start_block(phase, 1, sweep_passes, 1'b0, POLICY_DEFAULT, phase);
          finish_block($sformatf("sweep phase %0d (%0d passes)", phase, sweep_passes));
          expected_blocks++;
          repeat ($urandom_range(1, 40)) @(negedge clk);
        end
      end

      // Sweep the phase again at the largest pass count, in coarser steps
      if ($value$plusargs("sweep_long=%d", long_step)) begin
        for (int phase = 0; phase < COLS; phase += long_step) begin
          if (sweep_index++ % parts == part - 1) begin
            start_block(COLS + phase, 1, BUILD_PASSES, 1'b0, POLICY_DEFAULT, phase);
            finish_block($sformatf("sweep phase %0d (%0d passes)", phase, BUILD_PASSES));
            expected_blocks++;
            repeat ($urandom_range(1, 40)) @(negedge clk);
          end
        end
      end
      check(expected_blocks > 0, "the sweep part holds no block");
    end else if ($test$plusargs("columns_past_col_parity")) begin
      // Row passes after a column pass that fails more columns than COL_PARITY
      $display("blocks with more failed columns than column parity before a row pass");
      check(ROW_PARITY > COL_PARITY, "the build has no more row parity than column parity");
      for (int index = 0; index < COLUMN_BLOCKS; index++) begin
        automatic int passes = COLUMN_PASSES[index];
        automatic bit raw = index % 3 == 2;
        automatic int phase = (index % 4 == 3) ? -1 : (index * 7) % COLS;
        automatic string name;
        automatic int pass2_failures;
        name = $sformatf("failed-column block %0d (%0d passes, phase %0d)", index, passes, phase);
        if (raw) name = $sformatf("failed-column block %0d (%0d passes, raw, phase %0d)", index, passes,
                                  phase);
        if (index == 0 && fixed_grid_fits()) begin
          automatic string lines = "";
          foreach (GRID_ROWS[entry]) begin
            sched_ref_grid_row(GRID_ROWS[entry]);
            lines = {lines, $sformatf(" %0d", GRID_ROWS[entry])};
          end
          lines = {lines, " each wrong in columns"};
          foreach (GRID_COLS[entry]) begin
            sched_ref_grid_col(GRID_COLS[entry]);
            lines = {lines, $sformatf(" %0d", GRID_COLS[entry])};
          end
          $display("%s: rows%s", name, lines);
        end
        start_block(300 + index, SCENARIO_COLUMNS_PAST_COL_PARITY, passes, raw, POLICY_DEFAULT,
                    phase);
        pass2_failures = sched_ref_pass_failures(2);
        check(pass2_failures > COL_PARITY && pass2_failures <= ROW_PARITY,
              $sformatf("%s: pass 2 fails %0d columns, the case needs %0d to %0d", name,
                        pass2_failures, COL_PARITY + 1, ROW_PARITY));
        $display("%s: %0d rows fail pass 1 and %0d columns fail pass 2, then %0d symbols corrected and %0d erasures used",
                 name, sched_ref_pass_failures(1), pass2_failures, sched_ref_final_stat(3),
                 sched_ref_final_stat(4));
        finish_block(name);
        check(wide_row_jobs >= ROWS,
              $sformatf("%s: %0d row jobs took more erasures than COL_PARITY, expected at least %0d",
                        name, wide_row_jobs, ROWS));
        expected_blocks++;
        repeat ($urandom_range(1, 40)) @(negedge clk);
      end
    end else begin
      regular_list = 1'b1;
      for (int index = 0; index < BLOCKS; index++) begin
        automatic int scenario = index % 8;
        automatic int passes = 1 + (index * 5 + index / 7) % LEGACY_PASSES;
        automatic bit raw = (index % 5) == 3;
        automatic int policy = policies[(index / 3) % 3];
        automatic int phase = (index % 4 == 2) ? -1 : (index * 53) % COLS;
        automatic string name;
        if (index < 4) passes = 4;
        name = $sformatf("block %0d (scenario %0d, %0d passes%s, phase %0d)", index, scenario, passes,
                         raw ? ", raw" : "", phase);
        start_block(index, scenario, passes, raw, policy, phase);

        // A dropped hand-off must leave the decode alone
        if (index % 6 == 5) begin
          repeat ($urandom_range(50, 3000)) @(negedge clk);
          handoff_valid = 1'b1;
          handoff = '0;
          handoff.dropped = 1'b1;
          handoff.buffer = ~expect_buffer;
          @(negedge clk);
          handoff_valid = 1'b0;
          handoff = '0;
        end
        if (index % 6 == 2 && passes > 1) send_other_engine(1 + index % BUILD_PASSES);
        finish_block(name);
        repeat ($urandom_range(1, 40)) @(negedge clk);
      end
      expected_blocks = BLOCKS;

      // Raw blocks with rows lost, missing or failed at the hand-off
      $display("raw blocks with failures at the hand-off");
      for (int index = 0; index < RAW_BLOCKS; index++) begin
        automatic int scenario = RAW_SCENARIO[index];
        automatic int passes = RAW_PASSES[index];
        automatic int policy = policies[index % 3];
        automatic int phase = (index % 4 == 1) ? -1 : (index * 37) % COLS;
        automatic string name = $sformatf("raw block %0d (scenario %0d, %0d passes, phase %0d)",
                                          index, scenario, passes, phase);
        start_block(BLOCKS + 2 + index, scenario, passes, 1'b1, policy, phase);
        if (passes > 1) begin
          check(sched_ref_cleared_rows() > 0,
                $sformatf("%s: no row failed at the hand-off is cleared by a later pass", name));
        end
        $display("%s: %0d rows and %0d columns cleared after the hand-off", name,
                 sched_ref_cleared_rows(), sched_ref_cleared_cols());
        finish_block(name);
        expected_blocks++;
        repeat ($urandom_range(1, 40)) @(negedge clk);
      end

      // Blocks with lost marks kept to the end or cleared at the column parity
      $display("blocks with many lost rows or a lost row left at the end");
      for (int index = 0; index < KEPT_BLOCKS; index++) begin
        automatic int scenario = KEPT_SCENARIO[index];
        automatic int passes = KEPT_PASSES[index];
        automatic bit raw = (index % 4) == 1;
        automatic int policy = policies[index % 3];
        automatic int phase = (index % 4 == 2) ? -1 : (index * 29) % COLS;
        automatic string name = $sformatf(
            "lost-mark block %0d (scenario %0d, %0d passes%s, phase %0d)", index, scenario, passes,
            raw ? ", raw" : "", phase);
        start_block(BLOCKS + 2 + RAW_BLOCKS + index, scenario, passes, raw, policy, phase);
        $display("%s: %0d rows lost at the hand-off", name, block_lost_rows);
        finish_block(name);
        expected_blocks++;
        repeat ($urandom_range(1, 40)) @(negedge clk);
      end

      // Blocks of seven to twelve passes, each with the other engine's hand-off in its decode
      if (BUILD_PASSES > LEGACY_PASSES) begin
        $display("blocks of seven to twelve passes");
        for (int index = 0; index < LONG_BLOCKS; index++) begin
          automatic int scenario = LONG_SCENARIO[index];
          automatic int passes = LONG_PASSES[index];
          automatic bit raw = (index % 3) == 2;
          automatic int policy = policies[index % 3];
          automatic int phase = (index % 4 == 3) ? -1 : (index * 41) % COLS;
          automatic string name = $sformatf("long block %0d (scenario %0d, %0d passes%s, phase %0d)",
                                            index, scenario, passes, raw ? ", raw" : "", phase);
          start_block(BLOCKS + 2 + RAW_BLOCKS + KEPT_BLOCKS + index, scenario, passes, raw, policy,
                      phase);
          send_other_engine(1 + index);
          finish_block(name);
          expected_blocks++;
          repeat ($urandom_range(1, 40)) @(negedge clk);
        end
      end

      // Weighted erasures at and around their limits, and mixed policies over twelve passes
      $display("blocks with weighted erasures");
      for (int index = 0; index < WEIGHTED_BLOCKS; index++) begin
        automatic int scenario = WEIGHTED_SCENARIO[index];
        automatic int passes = WEIGHTED_PASSES[index];
        automatic int phase = (index % 4 == 1) ? -1 : (index * 31) % COLS;
        automatic string name = $sformatf(
            "weighted block %0d (scenario %0d, %0d passes, cutoff %0d, k %0d, F %0d, phase %0d)",
            index, scenario, passes, WEIGHTED_CUTOFF[index], WEIGHTED_ROW_LIMIT[index],
            WEIGHTED_COL_LIMIT[index], phase);
        automatic string intent;
        set_confidence(WEIGHTED_CUTOFF[index], WEIGHTED_ROW_LIMIT[index],
                       WEIGHTED_COL_LIMIT[index]);
        start_block(100 + index, scenario, passes, 1'b0, WEIGHTED_POLICY[index], phase);
        intent = weighted_intent(index, sched_ref_fail_count());
        check(intent == "", $sformatf("%s: %s", name, intent));
        $display("%s: %0d failed pass 1, %0d cut row jobs, %0d cut column passes, %0d reordered",
                 name, sched_ref_fail_count(), sched_ref_cuts(0), sched_ref_cuts(1),
                 sched_ref_cuts(2));
        finish_block(name);
        expected_blocks++;
        repeat ($urandom_range(1, 40)) @(negedge clk);
      end
      set_confidence(0, ROW_PARITY, COL_PARITY);

      // Reset in the middle of a decode, then decode one more block from the first cycle after it
      $display("reset during a decode");
      start_block(BLOCKS, 2, 4, 1'b0, POLICY_DEFAULT, -1);
      repeat ($urandom_range(400, 12000)) @(negedge clk);
      #2 rst_n = 1'b0;
      due_cycle = -1;
      repeat ($urandom_range(1, 8)) @(negedge clk);
      rst_n = 1'b1;
      check(engine_release && !job_valid && corrector_idle && !completion_valid,
            "scheduler not idle after reset");
      start_block(BLOCKS + 1, 1, 4, 1'b0, POLICY_DEFAULT, 90);
      finish_block("block after reset");
      expected_blocks++;
    end
    first_phase = -1;
    repeat (400) @(negedge clk);

    check(completions == expected_blocks, $sformatf("%0d completions for %0d blocks", completions,
                                                     expected_blocks));
    check(timing_faults == 0, $sformatf("%0d cycles with a wrong release or completion",
                                        timing_faults));
    check(buffer_faults == 0, $sformatf("%0d buffer accesses to another buffer", buffer_faults));
    check(store_faults == 0, $sformatf("%0d store accesses in conflict or to another bank",
                                       store_faults));
    if (ENGINE == 0) begin
      check(first_returned == first_offered, $sformatf("%0d pass-1 rows offered, %0d returned",
                                                       first_offered, first_returned));
    end else begin
      $display("%0d pass-1 rows offered to engine 1", first_offered);
      check(first_offered > 0 && first_ready_cycles == 0 && first_returned == 0, $sformatf(
            "engine 1 took pass-1 rows in %0d cycles and returned %0d of %0d offered",
            first_ready_cycles, first_returned, first_offered));
    end
    if (regular_list) begin
      for (int passes = 1; passes <= BUILD_PASSES; passes++) begin
        check(completions_by_passes[passes] > 0, $sformatf("no block of %0d passes completed",
                                                           passes));
      end
    end
    $display("at most %0d codewords between the store read and the result", most_in_flight);
    $display("%0d raw blocks with bitmaps beyond the final flags", raw_marked_blocks);
    $display("%0d corrected and %0d uncorrectable buffer reads", total_corrected,
             total_uncorrectable);
    check(total_corrected > 0 && total_uncorrectable > 0, "no flipped word was read");
    for (int passes = 1; passes <= MAX_PASSES; passes++) begin
      if (soon_at_start[passes] >= 0) begin
        $display("release soon in the hand-off cycle with %0d passes: %0d", passes,
                 soon_at_start[passes]);
      end
    end
    for (int passes = 1; passes <= MAX_PASSES; passes++) begin
      if (worst_margin[passes] < (1 << 30)) begin
        $display("worst completion margin with %0d passes: %0d cycles", passes,
                 worst_margin[passes]);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

  // Pass count and engine cover points
  c_twelve_passes_engine0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      ENGINE == 0 && decode_done && block_passes == MAX_PASSES);
  c_twelve_passes_engine1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      ENGINE == 1 && decode_done && block_passes == MAX_PASSES);
  c_other_engine_handoff_in_decode :
  cover property (@(posedge clk) disable iff (!rst_n)
      handoff_valid && !handoff.dropped && int'(handoff.engine) != ENGINE && decode_valid);
  c_engine1_pass1_rows_ignored :
  cover property (@(posedge clk) disable iff (!rst_n)
      ENGINE == 1 && first_job_valid && decode_valid);

endmodule

// Corrector testbench

module tb_corrector;

  import dnd_pkg::*;
  import tb_word_code_pkg::*;

  localparam build_t BUILD = BUILD_DEFAULT;
  localparam int ROWS = BUILD.rows;
  localparam int COLS = BUILD.cols;
  localparam int ROW_PARITY = BUILD.row_parity;
  localparam int COL_PARITY = BUILD.col_parity;
  localparam int WORDS = buffer_words(BUILD);
  localparam int unsigned SEED = 32'h5eed_0001;
  localparam int WATCHDOG_CYCLES = 2_000_000;

  typedef byte unsigned matrix_t[ROWS][COLS];

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Give the asynchronous reset an edge before the first clock
  initial #1 rst_n = 1'b0;

  // Device under test
  logic [BUF_ID_W-1:0]   buffer;
  logic                  raw_mode;
  logic                  result_valid;
  logic                  result_ready;
  result_t               result;
  logic                  buf_valid;
  buf_access_t           buf_access;
  logic [BUF_CODE_W-1:0] buf_rdata;
  logic                  col_rd_valid;
  logic [INDEX_W-1:0]    col_rd_index;
  syndromes_t            col_rd_data;
  logic                  col_wr_valid;
  logic [INDEX_W-1:0]    col_wr_index;
  syndromes_t            col_wr_data;
  logic                  row_rd_valid;
  logic [INDEX_W-1:0]    row_rd_index;
  syndromes_t            row_rd_syndrome;
  logic                  row_wr_valid;
  logic [INDEX_W-1:0]    row_wr_index;
  syndromes_t            row_wr_syndrome;
  logic                  done_valid;
  cw_done_t              done;
  logic                  idle;

  dnd_corrector #(
      .BUILD(BUILD)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .buffer_i         (buffer),
      .raw_mode_i       (raw_mode),
      .result_valid_i   (result_valid),
      .result_ready_o   (result_ready),
      .result_i         (result),
      .buf_valid_o      (buf_valid),
      .buf_o            (buf_access),
      .buf_rdata_i      (buf_rdata),
      .col_rd_valid_o   (col_rd_valid),
      .col_rd_index_o   (col_rd_index),
      .col_rd_data_i    (col_rd_data),
      .col_wr_valid_o   (col_wr_valid),
      .col_wr_index_o   (col_wr_index),
      .col_wr_data_o    (col_wr_data),
      .row_rd_valid_o   (row_rd_valid),
      .row_rd_index_o   (row_rd_index),
      .row_rd_syndrome_i(row_rd_syndrome),
      .row_wr_valid_o   (row_wr_valid),
      .row_wr_index_o   (row_wr_index),
      .row_wr_syndrome_o(row_wr_syndrome),
      .done_valid_o     (done_valid),
      .done_o           (done),
      .idle_o           (idle)
  );

  // Buffer model, read data two cycles after the request
  logic [BUF_CODE_W-1:0] memory[WORDS];
  logic [BUF_CODE_W-1:0] read_stage;
  int                    buffer_writes = 0;
  int                    buffer_reads = 0;
  int                    wrong_buffer = 0;

  always @(posedge clk) begin
    if (buf_valid) begin
      if (rst_n && buf_access.buffer != buffer) wrong_buffer++;
      if (buf_access.write) begin
        memory[buf_access.addr] <= buf_access.data;
        buffer_writes <= buffer_writes + 1;
      end else begin
        read_stage <= memory[buf_access.addr];
        buffer_reads <= buffer_reads + 1;
      end
    end
    buf_rdata <= read_stage;
  end

  // Every write must follow the read of its word by two cycles, and in corrected mode every read
  // must be written back then
  logic                  read_valid_d1 = 1'b0;
  logic                  read_valid_d2 = 1'b0;
  logic [BUF_ADDR_W-1:0] read_addr_d1;
  logic [BUF_ADDR_W-1:0] read_addr_d2;
  int                    slot_errors = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (buf_valid && buf_access.write && !(read_valid_d2 && read_addr_d2 == buf_access.addr)) begin
        slot_errors++;
      end
      if (read_valid_d2 && !raw_mode
          && !(buf_valid && buf_access.write && buf_access.addr == read_addr_d2)) begin
        slot_errors++;
      end
    end
    read_valid_d1 <= rst_n && buf_valid && !buf_access.write;
    read_addr_d1  <= buf_access.addr;
    read_valid_d2 <= read_valid_d1;
    read_addr_d2  <= read_addr_d1;
  end

  // Store model, a read of the entry being written returns the old data
  syndromes_t col_store[COLS];
  syndromes_t row_store[ROWS];

  always @(posedge clk) begin
    if (col_rd_valid) col_rd_data <= col_store[col_rd_index];
    if (col_wr_valid) col_store[col_wr_index] <= col_wr_data;
    if (row_rd_valid) row_rd_syndrome <= row_store[row_rd_index];
    if (row_wr_valid) row_store[row_wr_index] <= row_wr_syndrome;
  end

  // Reference field, built from the polynomial
  byte unsigned exp_table[512];
  int           log_table[256];

  function automatic void build_field();
    int value = 1;
    for (int power = 0; power < 255; power++) begin
      exp_table[power] = byte'(value);
      exp_table[power+255] = byte'(value);
      log_table[value] = power;
      value = value << 1;
      if ((value & 'h100) != 0) value = value ^ 'h11d;
    end
    exp_table[510] = exp_table[0];
    exp_table[511] = exp_table[1];
  endfunction

  function automatic byte unsigned multiply(byte unsigned a, byte unsigned b);
    if (a == 0 || b == 0) return 0;
    return exp_table[log_table[a]+log_table[b]];
  endfunction

  // Reference state, the buffer as stored words with their check bits
  matrix_t    logical;
  word_t      expect_memory[WORDS];
  int         expect_corrected[MAX_DIM];
  int         expect_uncorrectable[MAX_DIM];
  syndromes_t expect_col[COLS];
  syndromes_t expect_row[ROWS];
  int         passed = 0;
  int         failed = 0;
  longint     cycle = 0;

  always_ff @(posedge clk) cycle <= cycle + 1;

  function automatic syndromes_t row_syndromes(int row);
    syndromes_t syndromes = '0;
    for (int lane = 0; lane < ROW_PARITY; lane++) begin
      byte unsigned sum = 0;
      for (int col = 0; col < COLS; col++) sum = multiply(sum, exp_table[lane]) ^ logical[row][col];
      syndromes[lane] = sum;
    end
    return syndromes;
  endfunction

  function automatic syndromes_t col_syndromes(int col);
    syndromes_t syndromes = '0;
    for (int lane = 0; lane < COL_PARITY; lane++) begin
      byte unsigned sum = 0;
      for (int row = 0; row < ROWS; row++) sum = multiply(sum, exp_table[lane]) ^ logical[row][col];
      syndromes[lane] = sum;
    end
    return syndromes;
  endfunction

  function automatic int word_of(int row, int col);
    return (row * COLS + col) / WORD_BYTES;
  endfunction

  // Stored bit of bit_index in the byte at row, col
  function automatic int code_bit_of(int row, int col, int bit_index);
    return ((row * COLS + col) % WORD_BYTES) * 8 + bit_index;
  endfunction

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // Results
  function automatic result_t make_result(cw_kind_e kind, int index, bit accept, int positions[$]);
    result_t value = '0;
    value.kind = kind;
    value.index = INDEX_W'(index);
    value.accept = accept;
    // Key a row by a fixed mix of its index, and mark some failed rows lost
    if (kind == CW_ROW) begin
      value.key.lost  = !accept && index % 7 == 3;
      value.key.score = value.key.lost ? '0 : SCORE_W'(index * 1103 + 611);
    end
    value.erasure_count = COUNT_W'($urandom_range(0, positions.size()));
    if (!accept) return value;
    positions.sort();
    value.fix_count = COUNT_W'(positions.size());
    value.error_count = value.fix_count - value.erasure_count;
    foreach (positions[fix]) begin
      value.fix_pos[fix] = INDEX_W'(positions[fix]);
      value.fix_value[fix] = ($urandom_range(0, 7) == 0) ? 8'h00 : 8'($urandom_range(1, 255));
    end
    return value;
  endfunction

  function automatic result_t random_result(cw_kind_e kind, int index);
    int length = kind == CW_ROW ? COLS : ROWS;
    int parity = kind == CW_ROW ? ROW_PARITY : COL_PARITY;
    int count = $urandom_range(0, parity);
    int positions[$];
    bit taken[256] = '{default: 0};
    if ($urandom_range(0, 9) == 0) return make_result(kind, index, 1'b0, positions);
    while (positions.size() < count) begin
      int position = $urandom_range(0, length - 1);
      if (!taken[position]) begin
        taken[position] = 1'b1;
        positions.push_back(position);
      end
    end
    return make_result(kind, index, 1'b1, positions);
  endfunction

  // First column of row whose byte starts a buffer word
  function automatic int word_start(int row);
    return (WORD_BYTES - (row * COLS) % WORD_BYTES) % WORD_BYTES;
  endfunction

  // Expected done of each result
  cw_done_t expected_done[$];

  function automatic cw_done_t done_of(result_t value);
    cw_done_t expect_value = '0;
    expect_value.kind = value.kind;
    expect_value.key = value.key;
    expect_value.index = value.index;
    expect_value.accept = value.accept;
    expect_value.erasure_count = value.erasure_count;
    for (int fix = 0; fix < int'(value.fix_count); fix++) begin
      if (value.fix_value[fix] != 0) expect_value.symbols_corrected++;
    end
    return expect_value;
  endfunction

  always @(posedge clk) begin
    if (rst_n && done_valid) begin
      if (expected_done.size() == 0) begin
        check(1'b0, "done with no result outstanding");
      end else begin
        automatic cw_done_t expect_value = expected_done.pop_front();
        check(done == expect_value, $sformatf("done kind %0d index %0d: got %p expected %p",
                                              expect_value.kind, expect_value.index, done,
                                              expect_value));
      end
    end
  end

  // Accept spacing and done latency
  longint accept_cycles[$];
  longint done_cycles[$];

  always @(posedge clk) begin
    if (rst_n && result_valid && result_ready) accept_cycles.push_back(cycle);
    if (rst_n && done_valid) done_cycles.push_back(cycle);
  end

  // Result driver
  result_t drive_queue[$];
  int      drive_gap_max = 0;
  int      gap_left = 0;

  always @(posedge clk) begin
    if (result_valid && result_ready) begin
      void'(drive_queue.pop_front());
      gap_left = drive_gap_max == 0 ? 0 : $urandom_range(0, drive_gap_max);
    end
    if (!(result_valid && !result_ready)) begin
      if (gap_left > 0) begin
        gap_left--;
        result_valid <= 1'b0;
      end else begin
        result_valid <= drive_queue.size() != 0;
        result <= drive_queue.size() != 0 ? drive_queue[0] : '0;
      end
    end
  end

  // Apply a pass and compare buffer and store with the reference
  task automatic run_pass(string name, bit raw, int gap_max, result_t results[$]);
    syndromes_t cross_before[256];
    bit touched[256] = '{default: 0};
    cw_kind_e kind = results[0].kind;
    int write_count = buffer_writes;
    int read_count = buffer_reads;
    int slot_errors_before = slot_errors;
    int expect_reads = 0;
    int pass_corrected = 0;
    int pass_uncorrectable = 0;
    int spacing_errors = 0;
    int latency_errors = 0;

    raw_mode = raw;
    accept_cycles.delete();
    done_cycles.delete();

    // Reference update
    if (kind == CW_ROW) begin
      for (int col = 0; col < COLS; col++) cross_before[col] = col_syndromes(col);
    end else begin
      for (int row = 0; row < ROWS; row++) cross_before[row] = row_syndromes(row);
    end
    foreach (results[entry]) begin
      result_t value = results[entry];
      cw_done_t expect_value = done_of(value);
      int words[$];
      logic [BUF_WORD_W-1:0] masks[$];
      if (value.accept) begin
        touched[value.index] = 1'b1;
        for (int fix = 0; fix < int'(value.fix_count); fix++) begin
          int row = kind == CW_ROW ? int'(value.index) : int'(value.fix_pos[fix]);
          int col = kind == CW_ROW ? int'(value.fix_pos[fix]) : int'(value.index);
          int found[$] = words.find_first_index(item) with (item == word_of(row, col));
          logical[row][col] ^= value.fix_value[fix];
          if (found.size() == 0) begin
            words.push_back(word_of(row, col));
            masks.push_back('0);
            found.push_back(words.size() - 1);
          end
          masks[found[0]][code_bit_of(row, col, 0)+:8] ^= value.fix_value[fix];
        end
      end

      // Read each word once, count what the code finds and write back unless raw
      foreach (words[entry_word]) begin
        read_t stored = read_word(expect_memory[words[entry_word]]);
        word_t written = codeword(stored.data ^ masks[entry_word]);
        if (stored.uncorrectable) written[BUF_CODE_W-1:BUF_WORD_W] ^= POISON;
        if (stored.corrected) expect_value.memory_corrected++;
        if (stored.uncorrectable) expect_value.memory_uncorrectable++;
        if (!raw) expect_memory[words[entry_word]] = written;
      end
      expect_reads += words.size();
      pass_corrected += int'(expect_value.memory_corrected);
      pass_uncorrectable += int'(expect_value.memory_uncorrectable);
      expect_corrected[value.index] = int'(expect_value.memory_corrected);
      expect_uncorrectable[value.index] = int'(expect_value.memory_uncorrectable);
      expected_done.push_back(expect_value);
    end

    // Drive
    drive_gap_max = gap_max;
    foreach (results[entry]) drive_queue.push_back(results[entry]);
    do @(negedge clk); while (drive_queue.size() != 0 || !idle);
    repeat (2) @(negedge clk);

    // Expected store contents, cross entries move by the change of their recomputed syndromes
    for (int row = 0; row < ROWS; row++) begin
      if (kind == CW_ROW && touched[row]) expect_row[row] = '0;
      if (kind == CW_COL) expect_row[row] ^= cross_before[row] ^ row_syndromes(row);
    end
    for (int col = 0; col < COLS; col++) begin
      if (kind == CW_COL && touched[col]) expect_col[col] = '0;
      if (kind == CW_ROW) expect_col[col] ^= cross_before[col] ^ col_syndromes(col);
    end

    // Compare
    begin
      automatic int row_errors = 0;
      automatic int col_errors = 0;
      automatic int word_errors = 0;
      for (int row = 0; row < ROWS; row++) begin
        if (row_store[row] != expect_row[row]) begin
          if (row_errors == 0) begin
            $display("%s: row %0d syndromes %h, expected %h", name, row, row_store[row],
                     expect_row[row]);
          end
          row_errors++;
        end
      end
      for (int col = 0; col < COLS; col++) if (col_store[col] != expect_col[col]) col_errors++;
      for (int word = 0; word < WORDS; word++) begin
        if (memory[word] !== expect_memory[word]) begin
          if (word_errors == 0) begin
            $display("%s: word %0d holds %h, expected %h", name, word, memory[word],
                     expect_memory[word]);
          end
          word_errors++;
        end
      end
      check(row_errors == 0, $sformatf("%s: %0d row syndrome entries differ", name, row_errors));
      check(col_errors == 0, $sformatf("%s: %0d column syndrome entries differ", name,
                                       col_errors));
      check(word_errors == 0, $sformatf("%s: %0d buffer words differ", name, word_errors));
      if (raw) check(buffer_writes == write_count, $sformatf("%s: buffer written in raw mode", name));
      check(buffer_reads - read_count == expect_reads,
            $sformatf("%s: %0d buffer reads, expected %0d", name, buffer_reads - read_count,
                      expect_reads));
      check(slot_errors == slot_errors_before,
            $sformatf("%s: %0d writes off the slot two cycles after their read", name,
                      slot_errors - slot_errors_before));
      check(expected_done.size() == 0, $sformatf("%s: %0d codewords not done", name,
                                                 expected_done.size()));
    end

    // Fixed occupancy and latency
    for (int entry = 1; entry < accept_cycles.size(); entry++) begin
      int spacing = int'(accept_cycles[entry] - accept_cycles[entry-1]);
      int slots = 2 * (kind == CW_ROW ? ROW_PARITY : COL_PARITY);
      if (spacing < slots || (gap_max == 0 && spacing != slots)) spacing_errors++;
    end
    for (int entry = 1; entry < done_cycles.size(); entry++) begin
      if (done_cycles[entry] - accept_cycles[entry] != done_cycles[0] - accept_cycles[0]) begin
        latency_errors++;
      end
    end
    check(spacing_errors == 0, $sformatf("%s: %0d accepts off the fixed window", name,
                                         spacing_errors));
    check(latency_errors == 0, $sformatf("%s: %0d codewords with another latency", name,
                                         latency_errors));
    $display("%s: %0d codewords, latency %0d cycles, %0d reads, %0d corrected, %0d uncorrectable",
             name, results.size(), done_cycles.size() > 0 ? done_cycles[0] - accept_cycles[0] : 0,
             expect_reads, pass_corrected, pass_uncorrectable);
    $display("%s: %0d passed, %0d failed so far", name, passed, failed);
  endtask

  // Forwarding events seen inside the corrector
  int forwards = 0;

  always @(posedge clk) if (rst_n && dut.forward_q) forwards++;

  // Flip stored bits between passes, in the model of the buffer and in the reference
  task automatic flip(int word, int code_bit);
    memory[word][code_bit] = ~memory[word][code_bit];
    expect_memory[word][code_bit] = ~expect_memory[word][code_bit];
  endtask

  // Flip one or two bits in words that the code finds intact, so no word ever holds three
  task automatic flip_random_words(int count);
    int flipped = 0;
    while (flipped < count) begin
      int word = $urandom_range(0, WORDS - 1);
      int first = $urandom_range(0, BUF_CODE_W - 1);
      int second = $urandom_range(0, BUF_CODE_W - 1);
      if (syndrome(expect_memory[word]) == '0) begin
        flip(word, first);
        if (second != first && $urandom_range(0, 1) == 1) flip(word, second);
        flipped++;
      end
    end
  endtask

  // Check what the code finds in a word after a pass
  task automatic check_word(string name, int word, check_t expect_syndrome);
    check(syndrome(memory[word]) == expect_syndrome,
          $sformatf("%s: word %0d has syndrome %h, expected %h", name, word, syndrome(memory[word]),
                    expect_syndrome));
  endtask

  task automatic check_counts(string name, int index, int corrected, int uncorrectable);
    check(expect_corrected[index] == corrected && expect_uncorrectable[index] == uncorrectable,
          $sformatf("%s: codeword %0d counts %0d corrected and %0d uncorrectable reads, expected %0d and %0d",
                    name, index, expect_corrected[index], expect_uncorrectable[index], corrected,
                    uncorrectable));
  endtask

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1);
  end

  initial begin
    result_t results[$];
    int      forwards_before;
    void'($urandom(SEED));
    build_field();
    buffer = 2'd1;
    raw_mode = 1'b0;
    result_valid = 1'b0;
    result = '0;

    // Check the testbench code against the columns that the code's description lists
    $display("checking the testbench code");
    check(COLUMNS[0] == 9'd7 && COLUMNS[1] == 9'd11 && COLUMNS[2] == 9'd13 && COLUMNS[3] == 9'd14
          && COLUMNS[4] == 9'd19, "first weight-3 columns");
    check(COLUMNS[83] == 9'd448 && COLUMNS[84] == 9'd31 && COLUMNS[85] == 9'd47
          && COLUMNS[86] == 9'd55, "last weight-3 and first weight-5 columns");
    check(COLUMNS[128] == 9'd1 && COLUMNS[136] == 9'd256, "check bit columns");
    check(syndrome(codeword(128'h0123_4567_89ab_cdef_fedc_ba98_7654_3210)) == '0,
          "syndrome of an encoded word");

    // Random block, buffer and syndromes that match it
    $display("loading a random block");
    for (int row = 0; row < ROWS; row++) begin
      for (int col = 0; col < COLS; col++) begin
        logical[row][col] = byte'($urandom_range(0, 255));
      end
    end
    for (int word = 0; word < WORDS; word++) expect_memory[word] = '0;
    for (int row = 0; row < ROWS; row++) begin
      for (int col = 0; col < COLS; col++) begin
        expect_memory[word_of(row, col)][code_bit_of(row, col, 0)+:8] = logical[row][col];
      end
    end
    for (int word = 0; word < WORDS; word++) begin
      expect_memory[word] = codeword(expect_memory[word][BUF_WORD_W-1:0]);
      memory[word] = expect_memory[word];
    end
    for (int row = 0; row < ROWS; row++) begin
      expect_row[row] = row_syndromes(row);
      row_store[row]  = expect_row[row];
    end
    for (int col = 0; col < COLS; col++) begin
      expect_col[col] = col_syndromes(col);
      col_store[col]  = expect_col[col];
    end

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // Row pass with same-word fixes, a word shared by two rows and a shared column
    begin
      automatic int first = word_start(0);
      automatic int second = word_start(1);
      automatic int third = word_start(2);
      results.delete();
      results.push_back(make_result(CW_ROW, 0, 1'b1, '{first + 3, first + 11}));
      results.push_back(make_result(CW_ROW, 1, 1'b1, '{second, second + 7, second + 15}));
      results.push_back(make_result(CW_ROW, 2, 1'b1, '{third + 10, third + 11, third + 12,
                                                       third + 13, third + 14, third + 15,
                                                       third + 16, third + 17, third + 18,
                                                       third + 19}));
      results.push_back(make_result(CW_ROW, 3, 1'b1, '{COLS - 1}));
      results.push_back(make_result(CW_ROW, 4, 1'b1, '{0}));
      results.push_back(make_result(CW_ROW, 5, 1'b1, '{60, 70, 80, 90, 100, 110, 120, 130, 140,
                                                       150}));
      results.push_back(make_result(CW_ROW, 6, 1'b1, '{150}));
      results.push_back(make_result(CW_ROW, 7, 1'b0, '{}));
      results.push_back(make_result(CW_ROW, 8, 1'b1, '{20, 30, 40, 50, 60, 70, 80, 90, 100, 110}));
      for (int row = 9; row < ROWS; row++) results.push_back(random_result(CW_ROW, row));
      forwards_before = forwards;
      run_pass("row pass", 1'b0, 0, results);
      check(forwards > forwards_before, "row pass: no forwarded cross update");
    end

    // Column pass with a shared row and a full set of fixes
    begin
      results.delete();
      results.push_back(make_result(CW_COL, 0, 1'b1, '{10, 20, 30, 40, 50, 60, 70, 80, 90, 100,
                                                       110, 120, 130, 140, 150, 160}));
      results.push_back(make_result(CW_COL, 1, 1'b1, '{160, 161}));
      results.push_back(make_result(CW_COL, 2, 1'b1, '{0, 1, 2, 3, 4, 5, 6, 7, 100, 120, 140,
                                                       160, 180, 200, 206, 207}));
      results.push_back(make_result(CW_COL, 3, 1'b0, '{}));
      for (int col = 4; col < COLS; col++) results.push_back(random_result(CW_COL, col));
      forwards_before = forwards;
      run_pass("column pass", 1'b0, 0, results);
      check(forwards > forwards_before, "column pass: no forwarded cross update");
    end

    // Row pass over words with single and double flips, at a row boundary and two fixes in one word
    begin
      automatic string name = "row pass with flipped words";
      automatic int two_fixes = word_of(10, 64);
      automatic int check_flip = word_of(11, 100);
      automatic int data_pair = word_of(12, 100);
      automatic int mixed_pair = word_of(13, 100);
      automatic int check_pair = word_of(14, 100);
      automatic int second_fix = word_of(15, 40);
      automatic int boundary_single = word_of(20, COLS - 1);
      automatic int boundary_double = word_of(22, COLS - 1);
      automatic int failed_row = word_of(30, 100);
      automatic int no_fix_row = word_of(31, 100);
      automatic word_t failed_before;
      automatic word_t no_fix_before;
      check(word_of(10, 65) == two_fixes && word_of(21, 0) == boundary_single
            && word_of(23, 0) == boundary_double, "flip words chosen as shared");
      flip(two_fixes, code_bit_of(10, 64, 3));
      flip(check_flip, BUF_WORD_W + 5);
      flip(data_pair, code_bit_of(12, 100, 0));
      flip(data_pair, 77);
      flip(mixed_pair, 5);
      flip(mixed_pair, BUF_WORD_W + 2);
      flip(check_pair, BUF_WORD_W);
      flip(check_pair, BUF_CODE_W - 1);
      flip(second_fix, code_bit_of(15, 40, 6));
      flip(boundary_single, code_bit_of(21, 0, 1));
      flip(boundary_double, code_bit_of(22, COLS - 1, 2));
      flip(boundary_double, code_bit_of(23, 0, 7));
      flip(failed_row, code_bit_of(30, 100, 4));
      flip(no_fix_row, BUF_WORD_W + 8);
      failed_before = memory[failed_row];
      no_fix_before = memory[no_fix_row];
      results.delete();
      for (int row = 0; row < ROWS; row++) begin
        case (row)
          10: results.push_back(make_result(CW_ROW, row, 1'b1, '{64, 65}));
          11, 12, 13, 14: results.push_back(make_result(CW_ROW, row, 1'b1, '{100}));
          15: results.push_back(make_result(CW_ROW, row, 1'b1, '{40, 100}));
          20, 22: results.push_back(make_result(CW_ROW, row, 1'b1, '{90, COLS - 1}));
          21, 23: results.push_back(make_result(CW_ROW, row, 1'b1, '{0, 90}));
          30: results.push_back(make_result(CW_ROW, row, 1'b0, '{}));
          31: results.push_back(make_result(CW_ROW, row, 1'b1, '{}));
          default: results.push_back(random_result(CW_ROW, row));
        endcase
      end
      run_pass(name, 1'b0, 0, results);
      check_counts(name, 10, 1, 0);
      check_counts(name, 11, 1, 0);
      check_counts(name, 12, 0, 1);
      check_counts(name, 13, 0, 1);
      check_counts(name, 14, 0, 1);
      check_counts(name, 15, 1, 0);
      check_counts(name, 20, 1, 0);
      check_counts(name, 21, 0, 0);
      check_counts(name, 22, 0, 1);
      check_counts(name, 23, 0, 1);
      check_counts(name, 30, 0, 0);
      check_counts(name, 31, 0, 0);
      check_word(name, two_fixes, '0);
      check_word(name, check_flip, '0);
      check_word(name, data_pair, POISON);
      check_word(name, mixed_pair, POISON);
      check_word(name, check_pair, POISON);
      check_word(name, second_fix, '0);
      check_word(name, boundary_single, '0);
      check_word(name, boundary_double, POISON);
      check(memory[failed_row] == failed_before && memory[no_fix_row] == no_fix_before,
            $sformatf("%s: a word without a read was written", name));
    end

    // Raw row pass over flipped words, where every read of a flipped word counts
    begin
      automatic string name = "raw row pass with flipped words";
      automatic int single = word_of(40, 100);
      automatic int pair = word_of(41, 100);
      automatic int boundary = word_of(42, COLS - 1);
      automatic word_t single_before;
      automatic word_t pair_before;
      automatic word_t boundary_before;
      check(word_of(43, 0) == boundary, "raw flip word chosen as shared");
      flip(single, code_bit_of(40, 100, 5));
      flip(pair, code_bit_of(41, 100, 1));
      flip(pair, BUF_WORD_W + 4);
      flip(boundary, code_bit_of(42, COLS - 1, 0));
      single_before = memory[single];
      pair_before = memory[pair];
      boundary_before = memory[boundary];
      results.delete();
      for (int row = 0; row < ROWS; row++) begin
        case (row)
          40, 41: results.push_back(make_result(CW_ROW, row, 1'b1, '{100, 101}));
          42: results.push_back(make_result(CW_ROW, row, 1'b1, '{COLS - 1}));
          43: results.push_back(make_result(CW_ROW, row, 1'b1, '{0}));
          default: results.push_back(random_result(CW_ROW, row));
        endcase
      end
      run_pass(name, 1'b1, 0, results);
      check_counts(name, 40, 1, 0);
      check_counts(name, 41, 0, 1);
      check_counts(name, 42, 1, 0);
      check_counts(name, 43, 1, 0);
      check(memory[single] == single_before && memory[pair] == pair_before
            && memory[boundary] == boundary_before, $sformatf("%s: a flipped word changed", name));
    end

    // Column pass over a single and a double flip
    begin
      automatic string name = "column pass with flipped words";
      automatic int single = word_of(60, 50);
      automatic int pair = word_of(120, 50);
      flip(single, code_bit_of(60, 50, 2));
      flip(pair, code_bit_of(120, 50, 3));
      flip(pair, code_bit_of(120, 50, 4));
      results.delete();
      for (int col = 0; col < COLS; col++) begin
        if (col == 50) results.push_back(make_result(CW_COL, col, 1'b1, '{10, 60, 120}));
        else results.push_back(random_result(CW_COL, col));
      end
      run_pass(name, 1'b0, 0, results);
      check_counts(name, 50, 1, 1);
      check_word(name, single, '0);
      check_word(name, pair, POISON);
    end

    // Raw mode row pass
    flip_random_words(40);
    results.delete();
    for (int row = 0; row < ROWS; row++) results.push_back(random_result(CW_ROW, row));
    run_pass("raw row pass", 1'b1, 0, results);

    // Raw mode column pass
    flip_random_words(40);
    results.delete();
    for (int col = 0; col < COLS; col++) results.push_back(random_result(CW_COL, col));
    run_pass("raw column pass", 1'b1, 0, results);

    // Passes with gaps between results
    flip_random_words(40);
    results.delete();
    for (int row = 0; row < ROWS; row++) results.push_back(random_result(CW_ROW, row));
    run_pass("row pass with gaps", 1'b0, 40, results);
    flip_random_words(40);
    results.delete();
    for (int col = 0; col < COLS; col++) results.push_back(random_result(CW_COL, col));
    run_pass("column pass with gaps", 1'b0, 40, results);

    check(wrong_buffer == 0, "accesses named another buffer");
    check(slot_errors == 0, $sformatf("%0d writes off their slot", slot_errors));
    $display("%0d forwarded cross updates", forwards);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule

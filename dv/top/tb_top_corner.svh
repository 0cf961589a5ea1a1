// Corner cases of the requirements

/* verilator coverage_off */

  // Trace helpers

  function automatic string word_state_name(input int state);
    case (state)
      WORD_ACCEPTED: return "accepted";
      WORD_LOST: return "lost, not decoded";
      default: return "failed";
    endcase
  endfunction

  // Compare one codeword of the model's trace with the case, where errors below zero match any count
  function automatic bit word_matches(input int pass, input int index, input int state, input int erasures,
                                      input int errors, input bit show);
    int seen_state;
    int seen_erasures;
    int seen_errors;
    int seen_length;
    seen_state = tb_trace_word(pass, index, seen_erasures, seen_errors, seen_length);
    if (show && seen_state == WORD_ACCEPTED) begin
      $display("[case] pass %0d word %0d: accepted, f = %0d, e = %0d", pass, index, seen_erasures, seen_errors);
    end else if (show) begin
      $display("[case] pass %0d word %0d: %s, f = %0d, L_r = %0d", pass, index, word_state_name(seen_state),
               seen_erasures, seen_length);
    end
    return seen_state == state && seen_erasures == erasures && (errors < 0 || seen_errors == errors);
  endfunction

  // Fail the test unless the model decoded this codeword the way the case needs
  task automatic expect_word(input int pass, input int index, input int state, input int erasures, input int errors,
                             input string name);
    tb_check(word_matches(pass, index, state, erasures, errors, 1'b1), name);
  endtask

  task automatic expect_pass(input int pass, input int failures, input int erasure_list, input string name);
    $display("[case] pass %0d: %0d failed, erasure list %0d, %0d lost rows entering", pass,
             tb_trace_pass_failures(pass), tb_trace_erasure_list(pass), tb_trace_lost_rows(pass));
    tb_check(tb_trace_pass_failures(pass) == failures && tb_trace_erasure_list(pass) == erasure_list, name);
  endtask

  task automatic expect_clean(input string name);
    $display("[case] delivered block: %0d rows and %0d columns failed", tb_trace_rows_failed(), tb_trace_cols_failed());
    tb_check(tb_trace_rows_failed() == 0 && tb_trace_cols_failed() == 0, name);
  endtask

  // Pass count of the corner blocks and engine of the next one, where a test asks for them
  int corner_passes = 0;
  int corner_engine = -1;
  int corner_block = -1;
  localparam int CORNER_AHEAD_BEATS = 2_000;

  function automatic int corner_pass_count(input int passes);
    return corner_passes > 0 ? corner_passes : passes;
  endfunction

  // Send a corner block of stream 0 and wait for its record. Where an engine is asked for and the block
  // would prefer the other one, a short block sent ahead takes that one first. The block after it is
  // then asked to take the other engine, which it prefers.
  task automatic corner_send(input int id, input int passes);
    int ahead;
    ahead = -1;
    corner_block = id;
    if (corner_engine >= 0 && tb_engine_preferred() != corner_engine) begin
      ahead = tb_block_new();
      tb_block_truncate(ahead, CORNER_AHEAD_BEATS);
      send(ahead, 0, 64);
    end
    send(id, 0, 64);
    wait_records(longint'(latency_of(corner_pass_count(passes))) + 20_000);
    if (corner_engine >= 0) begin
      $display("[case] block %0d decoded on engine %0d at %0d passes%s", id, tb_block_model(id, MODEL_ENGINE),
               corner_pass_count(passes), ahead >= 0 ? $sformatf(", behind block %0d", ahead) : "");
      tb_check(tb_block_model(id, MODEL_ENGINE) == corner_engine, "the corner block takes the engine asked for");
      if (corner_engine == 1 && tb_block_record(id, RECORD_ORDER) > 0) begin
        note_case(CASE_CORNER_ENGINE_1, $sformatf("corner block %0d decoded on engine 1", id));
      end
      corner_engine = 1 - corner_engine;
    end
  endtask

  // Policies that a test puts in place of those of the corner blocks, except where these decode errors
  // only. NONE keeps the block's own policy.
  int corner_policy[MAX_PASSES] = '{default: POLICY_NONE};

  task automatic commit_policies(input int passes, input int first, input int second, input int third);
    default_config(1, corner_pass_count(passes));
    tb_cfg_policy(1, first);
    tb_cfg_policy(2, second);
    tb_cfg_policy(3, third);
    for (int pass = 1; pass <= int'(MAX_PASSES); pass++) begin
      int own;
      own = pass == 1 ? first : pass == 2 ? second : pass == 3 ? third : POLICY_FAILED;
      if (corner_policy[pass - 1] != POLICY_NONE && own != POLICY_NONE) tb_cfg_policy(pass, corner_policy[pass - 1]);
    end
    commit_config();
  endtask

  // Flags in pass 1

  // Ten flagged errors, then ten flags of which only six are wrong
  task automatic send_ten_flags_first_pass(output int id);
    commit_policies(4, POLICY_FLAGS, POLICY_FAILED, POLICY_FAILED);
    id = tb_block_new();
    tb_block_row_errors(id, 40, 3, 10, 17, 1);
    tb_block_row_errors(id, 41, 5, 6, 17, 1);
    for (int index = 6; index < 10; index++) tb_block_flag(id, tb_index(41, 5 + 17 * index));
    corner_send(id, 4);
    void'(tb_trace_block(id));
  endtask

  // Eleven flags with five wrong bytes, then eleven flagged errors. The eleventh flag carries an error,
  // so a decoder that took the first ten flags as erasures would fail the row instead of correcting it.
  task automatic send_eleven_flags_first_pass(output int id);
    commit_policies(4, POLICY_FLAGS, POLICY_FAILED, POLICY_FAILED);
    id = tb_block_new();
    for (int index = 0; index < 11; index++) begin
      if (index % 3 == 0 || index == 10) tb_block_row_errors(id, 40, 3 + 17 * index, 1, 1, 1);
      else tb_block_flag(id, tb_index(40, 3 + 17 * index));
    end
    tb_block_row_errors(id, 41, 3, 11, 17, 1);
    corner_send(id, 4);
    void'(tb_trace_block(id));
  endtask

  // Flags in pass 3

  localparam int FLAGS_ROW_TEN = 30;
  localparam int FLAGS_ROW_ELEVEN = 31;
  localparam int FLAGS_FIRST_COL = 8;
  localparam int FLAGS_STEP = 15;

  // Passes 1 and 2 decode errors only and leave both rows and their eleven columns failed, so pass 3
  // is the first to see the flags
  task automatic place_flags_third_pass(input int id);
    // Place ten flagged errors in one row
    tb_block_row_errors(id, FLAGS_ROW_TEN, FLAGS_FIRST_COL, 10, FLAGS_STEP, 1);

    // Place eleven flags with five wrong bytes, plus three errors that pass 2 removes
    for (int index = 0; index < 11; index++) begin
      int col = FLAGS_FIRST_COL + FLAGS_STEP * index;
      if (index % 3 == 0 || index == 10) tb_block_row_errors(id, FLAGS_ROW_ELEVEN, col, 1, 1, 1);
      else tb_block_flag(id, tb_index(FLAGS_ROW_ELEVEN, col));
    end
    tb_block_row_errors(id, FLAGS_ROW_ELEVEN, 170, 3, 5, 0);

    // Fill the eleven columns past the column code's reach
    for (int row = 50; row < 140; row += 10) tb_block_row_errors(id, row, FLAGS_FIRST_COL, 11, FLAGS_STEP, 0);
  endtask

  task automatic send_flags_third_pass(output int id);
    commit_policies(4, POLICY_NONE, POLICY_NONE, POLICY_FLAGS);

    // Draw the block again where an errors-only decode takes a row of eleven errors for a wrong codeword
    for (int tries = 0; tries < 4; tries++) begin
      id = tb_block_new();
      place_flags_third_pass(id);
      void'(tb_trace_block(id));
      if (tb_trace_pass_failures(1) == 11 && tb_trace_pass_failures(2) == 11) break;
      $display("[case] block %0d: pass 1 fails %0d rows and pass 2 %0d columns in the model, drawn again", id,
               tb_trace_pass_failures(1), tb_trace_pass_failures(2));
    end

    corner_send(id, 4);
    void'(tb_trace_block(id));
    expect_pass(1, 11, -1, "pass 1 fails the two flagged rows and nine others");
    expect_pass(2, 11, -1, "pass 2 decodes errors only and fails the eleven columns");
  endtask

  task automatic test_row_10_erasures();
    int id;
    $display("[test] row with exactly ten flagged erasures, FLAGS in pass 1");
    send_ten_flags_first_pass(id);
    tb_check(tb_trace_row_flags(40) == 10 && tb_trace_row_flags(41) == 10, "both rows carry exactly ten flags");
    expect_word(1, 40, WORD_ACCEPTED, 10, 0, "ten flagged errors corrected as erasures in pass 1");
    expect_word(1, 41, WORD_ACCEPTED, 10, 0, "ten flags over six errors corrected, four fixes of zero");
    expect_clean("block clean after pass 1 with ten erasures");

    $display("[test] row with exactly ten flagged erasures, FLAGS in pass 3 after errors-only passes");
    send_flags_third_pass(id);
    tb_check(tb_trace_row_flags(FLAGS_ROW_TEN) == 10, "the row carries exactly ten flags");
    expect_word(1, FLAGS_ROW_TEN, WORD_FAILED, 0, -1, "pass 1 under NONE fails the ten errors");
    expect_word(3, FLAGS_ROW_TEN, WORD_ACCEPTED, 10, 0, "pass 3 under FLAGS corrects the ten erasures");
    expect_clean("block clean after four passes");
    check_counters();
  endtask

  task automatic test_row_11_erasures();
    int id;
    $display("[test] row with eleven flags, FLAGS in pass 1");
    send_eleven_flags_first_pass(id);
    tb_check(tb_trace_row_flags(40) < 0 && tb_trace_row_flags(41) < 0, "both rows carry more than ten flags");
    expect_word(1, 40, WORD_ACCEPTED, 0, 5, "eleven flags decoded errors only, five errors corrected");
    expect_word(1, 41, WORD_FAILED, 0, -1, "eleven flagged errors fail the errors-only decode");
    expect_clean("block clean after the column pass");

    $display("[test] row with eleven flags, FLAGS in pass 3 after errors-only passes");
    send_flags_third_pass(id);
    tb_check(tb_trace_row_flags(FLAGS_ROW_ELEVEN) < 0, "the row carries more than ten flags");
    expect_word(1, FLAGS_ROW_ELEVEN, WORD_FAILED, 0, -1, "pass 1 fails the row");
    expect_word(3, FLAGS_ROW_ELEVEN, WORD_ACCEPTED, 0, 5, "pass 3 decodes errors only and corrects five");
    expect_clean("block clean after four passes");
    check_counters();
  endtask

  // Column capacity

  localparam int CAPACITY_COL = 100;

  // Failed rows give every column its erasures, and three rows hold a row codeword each, which pass 1
  // cannot see, so the column at CAPACITY_COL has three errors outside the erasures
  task automatic send_column_capacity(input int failed_rows, output int id);
    commit_policies(4, POLICY_FLAGS, POLICY_FAILED, POLICY_FAILED);
    id = tb_block_new();
    for (int index = 0; index < failed_rows; index++) tb_block_row_errors(id, 20 + 15 * index, 2 + index, 8, 21, 0);
    tb_block_row_codeword(id, 5, CAPACITY_COL - int'(BUILD.row_parity), 8'h3c);
    tb_block_row_codeword(id, 6, CAPACITY_COL, 8'h81);
    tb_block_row_codeword(id, 7, CAPACITY_COL - int'(BUILD.row_parity) / 2, 8'he7);
    corner_send(id, 4);
    void'(tb_trace_block(id));
    for (int row = 5; row <= 7; row++) expect_word(1, row, WORD_ACCEPTED, 0, 0, "row codeword passes pass 1 unseen");
    expect_pass(1, failed_rows, -1, "pass 1 fails the rows with eight errors");
    tb_check(tb_trace_erasure_list(2) == failed_rows, "pass 2 erases the failed rows");
    $display("[case] column %0d in pass 2: %0d wrong bytes outside the erasures", CAPACITY_COL,
             tb_trace_column_errors(2, CAPACITY_COL));
    tb_check(tb_trace_column_errors(2, CAPACITY_COL) == 3, "three errors outside the erasures");
  endtask

  task automatic test_col_2e_f_16();
    int id;
    $display("[test] column with 2e + f = 16 in pass 2: ten failed rows and three errors");
    send_column_capacity(10, id);
    expect_word(2, CAPACITY_COL, WORD_ACCEPTED, 10, 3, "column at 2e + f = 16 corrected");
    expect_pass(2, 0, 10, "every column corrected in pass 2");
    expect_clean("block clean after pass 2");
    check_counters();
  endtask

  task automatic test_col_2e_f_17();
    int id;
    $display("[test] column with 2e + f = 17 in pass 2: eleven failed rows and three errors");
    send_column_capacity(11, id);
    expect_word(2, CAPACITY_COL, WORD_FAILED, 11, -1, "column at 2e + f = 17 not accepted");
    expect_pass(2, 1, 11, "only that column fails pass 2");
    expect_pass(3, 0, 1, "pass 3 erases the failed column and corrects the rows");
    expect_clean("block clean after pass 3");
    check_counters();
  endtask

  // Lost row kept into pass 3

  localparam int LOST_ROW = 60;
  localparam int LOST_ROW_BYTES = 150;

  // Row LOST_ROW is cut short and eleven columns above its cut carry too many errors for pass 2, so
  // the lost mark survives pass 2. Twenty rows hold five errors in those columns and two elsewhere,
  // which pass 1 cannot correct, pass 2 reduces to five and pass 3 corrects.
  function automatic int lost_row_rows_matched();
    int matched;
    matched = 0;
    for (int index = 0; index < 20; index++) begin
      matched += int'(word_matches(1, 10 + 9 * index, WORD_FAILED, 0, -1, 1'b0)
                      && word_matches(3, 10 + 9 * index, WORD_ACCEPTED, 0, 5, 1'b0));
    end
    return matched;
  endfunction

  task automatic send_lost_row_block(input int passes, output int id);
    int matched;
    int tries;
    commit_policies(passes, POLICY_FLAGS, POLICY_FAILED, POLICY_FAILED);

    // Draw the error values again where the seven errors of a row happen to decode as a wrong codeword,
    // which leaves that row out of the case
    tries = 0;
    do begin
      id = tb_block_new();
      for (int index = 0; index < 20; index++) begin
        int row = 10 + 9 * index;
        for (int slot = 0; slot < 5; slot++) tb_block_row_errors(id, row, 151 + 2 * ((5 * index + slot) % 11), 1, 1, 0);
        tb_block_row_errors(id, row, (7 * index + 3) % 140, 1, 1, 0);
        tb_block_row_errors(id, row, (7 * index + 73) % 140, 1, 1, 0);
      end
      tb_block_delete(id, tb_index(LOST_ROW, LOST_ROW_BYTES), int'(BUILD.cols) - LOST_ROW_BYTES);
      void'(tb_trace_block(id));
      tries++;
      matched = tb_trace_pass_failures(1) == 21 ? lost_row_rows_matched() : 0;
      if (matched != 20) $display("[case] block %0d: %0d of 20 rows show the case, drawn again", id, matched);
    end while (matched != 20 && tries < 4);

    corner_send(id, passes);
    void'(tb_trace_block(id));
    tb_check(tb_trace_row_lost(LOST_ROW) != 0 && tb_trace_lost_rows(1) == 1, "only the cut row is lost");
    expect_pass(1, 21, -1, "pass 1 fails the lost row and the twenty rows");
    expect_pass(2, 11, -1, "pass 2 decodes errors only and fails eleven columns");
    expect_pass(3, 1, -1, "pass 3 decodes errors only and fails the lost row alone");
    tb_check(tb_trace_lost_rows(3) == 1, "the lost mark is kept into pass 3");
    expect_word(3, LOST_ROW, WORD_LOST, 0, 0, "the lost row fails pass 3 without a decode");
    matched = lost_row_rows_matched();
    $display("[case] %0d of 20 rows failed pass 1 and had five errors corrected in pass 3", matched);
    tb_check(matched == 20, "only pass 3 clears the twenty rows");
  endtask

  task automatic test_lost_row_third_pass();
    int id;
    $display("[test] lost row kept through pass 2 into pass 3, four passes");
    send_lost_row_block(4, id);
    expect_pass(4, 0, 1, "pass 4 erases the lost row and clears its mark");
    expect_clean("block clean after four passes");

    // A pass count set by the test would clear the lost row in any case
    if (corner_passes == 0) begin
      $display("[test] the same block at three passes leaves the lost row reported failed");
      send_lost_row_block(3, id);
      tb_check(tb_trace_rows_failed() >= 1, "the lost row is still reported failed");
    end
    check_counters();
  endtask

  // Parity and shortened positions

  task automatic test_parity_errors();
    int id;
    int length;
    int degree;
    int roots;
    $display("[test] errors in parity bytes");
    commit_policies(4, POLICY_FLAGS, POLICY_FAILED, POLICY_FAILED);
    id = tb_block_new();

    // Give row 70 parity errors whose only nonzero syndrome is the first
    tb_block_row_first_syndrome(id, 70, 8'h5a);

    // Put correctable errors in parity columns, parity rows and both
    tb_block_row_errors(id, 71, 172, 3, 4, 0);
    tb_block_row_errors(id, 200, 40, 2, 60, 0);
    tb_block_row_errors(id, 205, 175, 2, 3, 0);

    // Fail a parity row in pass 1 so that pass 2 corrects the column parity
    tb_block_row_errors(id, 201, 1, 8, 22, 0);

    corner_send(id, 4);
    void'(tb_trace_block(id));
    void'(tb_trace_row_roots(70, length, degree, roots));
    $display("[case] row 70: L_r = %0d, locator degree %0d, %0d roots", length, degree, roots);
    tb_check(length == 1 && degree == 0, "parity errors give the locator 1 with register length 1");
    expect_word(1, 70, WORD_FAILED, 0, -1, "locator 1 with register length 1 not accepted");
    expect_word(1, 71, WORD_ACCEPTED, 0, 3, "three parity-column errors corrected in pass 1");
    expect_word(1, 200, WORD_ACCEPTED, 0, 2, "parity-row errors corrected in pass 1");
    expect_word(1, 205, WORD_ACCEPTED, 0, 2, "errors in parity rows and columns corrected in pass 1");
    expect_word(1, 201, WORD_FAILED, 0, -1, "parity row with eight errors fails pass 1");
    expect_pass(2, 0, 2, "pass 2 erases rows 70 and 201 and corrects every column");
    expect_clean("block clean after pass 2");
    check_counters();
  endtask

  task automatic test_shortened_root();
    int id;
    int rows[4] = '{80, 81, 82, 83};
    int powers[4] = '{int'(BUILD.cols), 200, 254, 190};
    $display("[test] candidates with a root in the shortened part of the row code");
    commit_policies(4, POLICY_FLAGS, POLICY_FAILED, POLICY_FAILED);
    id = tb_block_new();
    foreach (rows[index]) tb_block_row_parity_image(id, rows[index], powers[index], 8'h33 + index);

    // Add one real error, so that one root of two is valid
    tb_block_row_errors(id, 83, 50, 1, 1, 0);

    corner_send(id, 4);
    void'(tb_trace_block(id));
    foreach (rows[index]) begin
      int length;
      int degree;
      int valid;
      int roots;
      int want;
      want = index == 3 ? 2 : 1;
      roots = tb_trace_row_roots(rows[index], length, degree, valid);
      $display("[case] row %0d, image of x^%0d: L_r = %0d, degree %0d, %0d valid roots of %0d", rows[index],
               powers[index], length, degree, valid, roots);
      tb_check(length == want && degree == want && roots == want && valid == want - 1,
               "a root of the candidate lies in the shortened part");
      expect_word(1, rows[index], WORD_FAILED, 0, -1, "candidate with a shortened root not accepted");
    end
    expect_pass(2, 0, 4, "pass 2 erases the four rows and corrects every column");
    expect_clean("block clean after pass 2");
    check_counters();
  endtask

  // Existing tests under the names of their cases

  task automatic test_17_failed_rows();
    test_bitmaps_of_delivered_block();
    void'(tb_trace_block(corner_block));
    expect_pass(1, 17, -1, "pass 1 fails seventeen rows");
    expect_pass(2, 11, -1, "pass 2 decodes errors only and fails eleven columns");
    expect_clean("block clean after four passes");
  endtask

  task automatic test_reset_mid_block();
    fork
      test_reset();
      begin
        @(negedge rst_n);
        $display("[case] reset at %0d: block open %0d, newest header at %0d, first beat at %0d", now,
                 demod.in_block, demod.last_header, demod.last_arrival);
        tb_check(demod.in_block, "a block is open when reset is asserted");
        tb_check(demod.last_header > demod.last_arrival, "the next block's header arrived before the reset");
        @(posedge rst_n);
        tb_check(header_req.tvalid, "a header is presented as reset ends");
      end
    join
  endtask

  // Stream tags

  task automatic test_stream_without_ring();
    int value;
    $display("[test] block for a stream without a ring");
    default_config(2, 2);
    reg_write(REG_INT_ENABLE, 0, 1 << INT_DROP);
    send(tb_block_new(), 3, 64);
    idle(100);
    check_cause(INT_DROP, "a block for a stream without a ring raises DROP");
    clear_causes(1 << INT_DROP);
    send(tb_block_new(), 0, 64);
    wait_records(longint'(latency_of(2)) + 20_000);

    $display("[test] block with a tag past the stream count");
    send(tb_block_new(), 200, 64);
    idle(100);
    check_cause(INT_DROP, "a block with a tag past the stream count raises DROP");
    reg_write(REG_INT_ENABLE, 0, 0);
    tb_check(tb_reg_expected(REG_COUNT_BAD_STREAM, 0, 0) == 2, "the model drops both blocks for their tags");

    $display("[test] stream 3 gets a ring and its next block is decoded");
    tb_cfg_ring(3, ring_base(3), RING_SLOTS, RING_STRIDE);
    commit_config();
    send(tb_block_new(), 3, 64);
    wait_records(longint'(latency_of(2)) + 20_000);
    reg_read(REG_PRODUCER, 3, 0, value);
    tb_check(value == 1, "stream 3 advanced its producer index");
    check_counters();
    check_producers(4);
  endtask

  // Raw blocks with lost and misplaced rows

  localparam int LATE_ROW = 199;

  // Check in the model that framing loses the given rows and that the passes clear them in corrected mode
  task automatic expect_raw_case(input int id, input int passes, input int lost_rows, input string name);
    $display("[case] %s: %0d lost rows in the model, corrected in %0d passes: %0d", name, tb_block_lost_rows(id),
             passes, tb_block_corrects(id, passes));
    tb_check(tb_block_lost_rows(id) == lost_rows, $sformatf("%s loses %0d rows", name, lost_rows));
    tb_check(tb_block_corrects(id, passes) != 0, $sformatf("%s is corrected in %0d passes", name, passes));
  endtask

  task automatic send_raw_lost_rows(input int passes);
    int ids[6];
    int differ;
    $display("[test] raw mode at %0d passes, single framing faults and rows stored one row late", passes);
    default_config(1, passes);
    tb_cfg_raw(1);
    commit_config();

    // Make one block per single fault, each with errors that pass 1 corrects
    for (int index = 0; index < 5; index++) begin
      ids[index] = tb_block_new();
      tb_block_errors(ids[index], 100, 10);
    end
    tb_block_insert(ids[0], tb_index(50, 10));
    expect_raw_case(ids[0], passes, 1, "byte inserted before byte 10 of row 50");
    tb_block_delete(ids[1], tb_index(80, 40), 1);
    expect_raw_case(ids[1], passes, 1, "byte 40 of row 80 dropped");
    tb_block_mark(ids[2], tb_index(110, 100), 1);
    expect_raw_case(ids[2], passes, 1, "false mark 100 bytes into row 110");
    tb_block_delete(ids[3], tb_index(140, 100), int'(BUILD.cols) - 100);
    expect_raw_case(ids[3], passes, 2, "row 140 cut to 100 bytes");
    tb_block_mark(ids[4], tb_index(170, 0), 0);
    expect_raw_case(ids[4], passes, 2, "mark of row 170 missing");

    // Repeat the start mark of row 199 on its next byte and insert a byte in the row, so the held mark
    // opens row 200 and rows from 200 on are stored one row late. The block carries no errors because
    // each column then holds seven wrong bytes and two erasures, which is all the column code corrects.
    ids[5] = tb_block_new();
    tb_block_insert(ids[5], tb_index(LATE_ROW, 100));
    tb_block_mark(ids[5], tb_index(LATE_ROW, 1), 1);
    expect_raw_case(ids[5], passes, 2, "marks at A, A + 1 and A + 183 in row 199");
    void'(tb_trace_block(ids[5]));
    $display("[case] rows %0d and %0d lost: %0d %0d, rows stored one row late: %0d", LATE_ROW, LATE_ROW + 1,
             tb_trace_row_lost(LATE_ROW), tb_trace_row_lost(LATE_ROW + 1), tb_trace_rows_one_late(LATE_ROW + 2));
    tb_check(tb_trace_row_lost(LATE_ROW) != 0 && tb_trace_row_lost(LATE_ROW + 1) != 0,
             "rows 199 and 200 lost in the model");
    tb_check(tb_trace_rows_one_late(LATE_ROW + 2) == int'(BUILD.rows) - LATE_ROW - 2,
             "rows 201 to 207 hold the rows sent before them");

    differ = tb_delivered_differ();
    foreach (ids[index]) send(ids[index], 0, 64);
    wait_records(longint'(latency_of(passes)) + 2 * BLOCK_PERIOD);
    $display("[case] %0d delivered bytes differ from those received", tb_delivered_differ() - differ);
    tb_check(tb_delivered_differ() > differ, "the raw blocks deliver bytes that differ from those received");
  endtask

  task automatic test_raw_block_with_lost_rows();
    send_raw_lost_rows(2);
    send_raw_lost_rows(4);
    check_counters();
    check_producers(1);
  endtask

  // More failed rows than column parity, row 0 clean

  // Rows 1 to COL_PARITY + 1 each carry one error more than the row code corrects, so pass 1 fails one
  // row more than its failed-row list keeps, and row 0, decoded clean, is not among them. A block cut
  // after its first one or two rows does the same with its missing rows.
  localparam int PAST_PARITY_ROWS = int'(BUILD.col_parity) + 1;
  localparam int PAST_PARITY_ERRORS = int'(BUILD.row_parity) / 2 + 1;
  localparam int PAST_PARITY_PASSES = 3;

  // Space the shared error columns five apart, or closer where the row's errors would wrap past its last
  // column onto a column already hit
  localparam int PAST_PARITY_SPACING = int'(BUILD.cols) / PAST_PARITY_ERRORS;
  localparam int PAST_PARITY_STEP = PAST_PARITY_SPACING < 5 ? PAST_PARITY_SPACING : 5;

  // Send a block of stream 0 with no gaps, wait for its record and give the engine that took it
  task automatic send_past_parity(input int id, input int passes, output int engine);
    corner_send(id, passes);
    engine = tb_block_model(id, MODEL_ENGINE);
    $display("[case] block %0d: %0d beats from cycle %0d to tlast at %0d, engine %0d", id, tb_block_beats(id),
             tb_block_cycle(id, 0), tb_block_cycle(id, 1), engine);
    tb_check(tb_block_cycle(id, 1) - tb_block_cycle(id, 0) == longint'(tb_block_beats(id) - 1),
             "the block arrives with no gaps");
    tb_check(engine >= 0, "the block is kept and decoded");
  endtask

  // Whether the model's trace of the block shows pass 1 failing rows 1 to COL_PARITY + 1 and no other
  function automatic bit past_parity_pass_1(input bit show);
    bit shown;
    shown = tb_trace_lost_rows(1) == 0 && tb_trace_pass_failures(1) == PAST_PARITY_ROWS
        && tb_trace_failed_count(1) == PAST_PARITY_ROWS && word_matches(1, 0, WORD_ACCEPTED, 0, 0, show);
    for (int row = 1; row <= PAST_PARITY_ROWS; row++) shown &= word_matches(1, row, WORD_FAILED, 0, -1, 1'b0);
    return shown;
  endfunction

  // Full-length block. With spread set, the errors of the rows fall in different columns and pass 2
  // corrects them errors only. Otherwise the rows share their error columns, which pass 2 fails and
  // pass 3 gives the rows as erasures.
  task automatic send_failed_rows_past_parity(input bit spread, output int engine);
    int id;

    // Draw the error values again where a row's errors decode as a wrong codeword
    for (int tries = 0; tries < 4; tries++) begin
      id = tb_block_new();
      tb_block_exact(id);
      for (int row = 1; row <= PAST_PARITY_ROWS; row++) begin
        if (spread) tb_block_row_errors(id, row, PAST_PARITY_ERRORS * row, PAST_PARITY_ERRORS, 1, 0);
        else tb_block_row_errors(id, row, 3, PAST_PARITY_ERRORS, PAST_PARITY_STEP, 0);
      end
      void'(tb_trace_block(id));
      if (past_parity_pass_1(1'b0)) break;
      $display("[case] block %0d: pass 1 fails %0d rows in the model, drawn again", id, tb_trace_pass_failures(1));
    end

    $display("[test] %0d rows from row 1 with %0d errors each, %0s columns", PAST_PARITY_ROWS, PAST_PARITY_ERRORS,
             spread ? "in different" : "sharing their");
    send_past_parity(id, PAST_PARITY_PASSES, engine);
    void'(tb_trace_block(id));
    tb_check(past_parity_pass_1(1'b1), "pass 1 fails rows 1 to COL_PARITY + 1 and decodes row 0 clean");
    expect_pass(1, PAST_PARITY_ROWS, -1, "pass 1 fails one row more than the column parity");
    $display("[case] pass-1 failed-row list: %0d rows, %0d kept, first %0d, last kept %0d", tb_trace_failed_count(1),
             int'(BUILD.col_parity), tb_trace_failed_row(1, 0), tb_trace_failed_row(1, int'(BUILD.col_parity) - 1));
    for (int entry = 0; entry < int'(BUILD.col_parity); entry++) begin
      tb_check(tb_trace_failed_row(1, entry) >= 1 && tb_trace_failed_row(1, entry) <= PAST_PARITY_ROWS,
               "the failed-row list keeps failed rows only");
    end
    if (spread) begin
      expect_pass(2, 0, -1, "pass 2 decodes errors only and corrects every column");
    end else begin
      expect_pass(2, PAST_PARITY_ERRORS, -1, "pass 2 decodes errors only and fails the shared columns");
      expect_pass(3, 0, PAST_PARITY_ERRORS, "pass 3 erases the failed columns and corrects the rows");
    end
    expect_clean("block delivered exact after three passes");
  endtask

  // A block cut after its first rows, which are as encoded. The rows it misses are more than the column
  // parity, so every lost mark is kept to the end of the block.
  task automatic send_cut_after_rows(input int rows_sent, output int engine);
    int id;
    int missing;
    bit shown;
    string rows_text;
    missing = int'(BUILD.rows) - rows_sent;
    id = tb_block_new();
    tb_block_truncate(id, tb_index(rows_sent, 0));
    rows_text = rows_sent == 1 ? "one row" : $sformatf("%0d rows", rows_sent);
    $display("[test] block cut after %s, %0d beats, marks on the first beat of each row", rows_text,
             tb_block_beats(id));
    tb_check(tb_block_beats(id) == rows_sent * int'(BUILD.cols), "the cut block ends on the last beat of its rows");
    send_past_parity(id, PAST_PARITY_PASSES, engine);
    void'(tb_trace_block(id));
    shown = tb_trace_lost_rows(1) == missing && tb_trace_pass_failures(1) == missing
        && tb_trace_failed_count(1) == missing;
    for (int row = 0; row < rows_sent; row++) shown &= word_matches(1, row, WORD_ACCEPTED, 0, 0, 1'b1);
    for (int row = rows_sent; row < int'(BUILD.rows); row++) shown &= tb_trace_row_lost(row) != 0;
    expect_pass(1, missing, -1, "pass 1 fails the missing rows");
    tb_check(shown, "pass 1 fails the missing rows alone and decodes the rows received clean");
    tb_check(tb_trace_lost_rows(PAST_PARITY_PASSES) == missing, "every lost mark is kept into the last pass");
    $display("[case] delivered block: %0d rows and %0d columns failed", tb_trace_rows_failed(), tb_trace_cols_failed());
    tb_check(tb_trace_rows_failed() >= missing && tb_trace_cols_failed() == int'(BUILD.cols),
             "the missing rows and every column are reported failed");
  endtask

  // Each case on every engine, the blocks taking the engines in turn
  task automatic test_more_failed_rows_than_column_parity_row_0_clean();
    int engines_seen[4][2];
    string names[4] = '{"failed rows in different columns", "failed rows sharing their columns",
                        "block cut after one row", "block cut after two rows"};
    $display("[test] more failed rows than column parity with row 0 clean, %0d passes, reset POLICY and CONFIDENCE",
             PAST_PARITY_PASSES);
    default_config(1, PAST_PARITY_PASSES);
    for (int kind = 0; kind < 4; kind++) begin
      engines_seen[kind] = '{0, 0};
      for (int round = 0; round < int'(BUILD.engines); round++) begin
        int engine;
        case (kind)
          0: send_failed_rows_past_parity(1'b1, engine);
          1: send_failed_rows_past_parity(1'b0, engine);
          2: send_cut_after_rows(1, engine);
          default: send_cut_after_rows(2, engine);
        endcase
        if (engine >= 0 && engine < 2) engines_seen[kind][engine]++;
      end
      $display("[case] %s: %0d blocks on engine 0, %0d on engine 1", names[kind], engines_seen[kind][0],
               engines_seen[kind][1]);
      tb_check(engines_seen[kind][0] > 0 && (BUILD.engines < 2 || engines_seen[kind][1] > 0),
               "the case is decoded on every engine");
    end
    check_counters();
    check_producers(1);
    check_statistics(1);
  endtask

  // More failed columns than column parity before a FAILED row pass

  // Check the design's record of a block that must come out as sent against counts worked from the
  // specification
  task automatic expect_record_restored(input int id, input int first_pass_errors, input int symbols,
                                        input int erasures);
    $display("[case] record of block %0d: %0d rows and %0d columns marked failed, uncorrectable %0d and %0d",
             id, tb_block_record(id, RECORD_ROWS_MARKED), tb_block_record(id, RECORD_COLS_MARKED),
             tb_block_record(id, RECORD_ROWS_UNCORRECTABLE), tb_block_record(id, RECORD_COLS_UNCORRECTABLE));
    $display("[case] record of block %0d: %0d rows failing pass 1, %0d symbols corrected, %0d erasures used", id,
             tb_block_record(id, RECORD_ROWS_FIRST_PASS_ERRORS), tb_block_record(id, RECORD_SYMBOLS_CORRECTED),
             tb_block_record(id, RECORD_ERASURES_USED));
    $display("[case] block %0d delivered with %0d bytes not as sent", id,
             tb_block_record(id, RECORD_BYTES_NOT_AS_SENT));
    tb_check(tb_block_record(id, RECORD_ORDER) > 0, "the block's record landed");
    tb_check(tb_block_record(id, RECORD_MATCHES_MODEL) == 1, "the record and data area match the model");
    tb_check(tb_block_record(id, RECORD_ROWS_MARKED) == 0 && tb_block_record(id, RECORD_COLS_MARKED) == 0,
             "the record marks no row or column failed");
    tb_check(tb_block_record(id, RECORD_ROWS_UNCORRECTABLE) == 0 && tb_block_record(id, RECORD_COLS_UNCORRECTABLE) == 0,
             "the record counts no uncorrectable row or column");
    tb_check(tb_block_record(id, RECORD_ROWS_FIRST_PASS_ERRORS) == longint'(first_pass_errors),
             $sformatf("the record counts %0d rows failing pass 1", first_pass_errors));
    tb_check(tb_block_record(id, RECORD_SYMBOLS_CORRECTED) == longint'(symbols),
             $sformatf("the record counts %0d symbols corrected", symbols));
    tb_check(tb_block_record(id, RECORD_ERASURES_USED) == longint'(erasures),
             $sformatf("the record counts %0d erasures used", erasures));
    tb_check(tb_block_record(id, RECORD_BYTES_NOT_AS_SENT) == 0, "the block is delivered as sent");
  endtask

  // The block of the case: rows 0, 1, 2, 7 and 19 each carry a wrong byte in columns 5, 7, 8, 15, 16 and 18
  function automatic bit six_columns_shown(input bit show);
    int rows[5] = '{0, 1, 2, 7, 19};
    bit shown;
    shown = tb_trace_lost_rows(1) == 0 && tb_trace_pass_failures(1) == 5 && tb_trace_erasure_list(2) == -1
        && tb_trace_pass_failures(2) == 6 && tb_trace_erasure_list(3) == 6 && tb_trace_pass_failures(3) == 0;
    foreach (rows[index]) begin
      shown &= word_matches(1, rows[index], WORD_FAILED, 0, -1, 1'b0);
      shown &= word_matches(3, rows[index], WORD_ACCEPTED, 6, 0, show);
    end
    return shown;
  endfunction

  // Check that the block goes out as one row-marked run of beats with its only tlast on the last beat and
  // no erasure flag
  task automatic check_plain_beats(input int id);
    bit plain;
    int beats;
    plain = 1'b1;
    beats = tb_block_beats(id);
    for (int index = 0; index < beats; index++) begin
      int beat;
      beat = tb_block_beat(id, index);
      plain &= beat[9] == (index % int'(BUILD.cols) == 0) && beat[8] == 1'b0 && beat[13] == (index == beats - 1);
    end
    $display("[case] block %0d: %0d beats, row marks on the first beat of each row, tlast on beat %0d, no flags: %0d",
             id, beats, beats - 1, plain);
    tb_check(beats == int'(BUILD.rows * BUILD.cols) && plain, "the block is sent whole with marks, tlast and no flags");
  endtask

  // Four passes at the reset POLICY and CONFIDENCE on a build with ROW_PARITY 8 and COL_PARITY 4. Pass 1
  // fails the five rows, pass 2 decodes errors only and fails the six columns, and pass 3 gives every row
  // those six columns as erasures.
  task automatic test_failed_row_pass_erases_six_columns_past_column_parity();
    int rows[5] = '{0, 1, 2, 7, 19};
    int cols[6] = '{5, 7, 8, 15, 16, 18};
    int engines_seen[2] = '{0, 0};
    $display("[test] six failed columns before a FAILED row pass, ROW_PARITY %0d, COL_PARITY %0d, four passes",
             BUILD.row_parity, BUILD.col_parity);
    tb_check(BUILD.rows == 24 && BUILD.cols == 20 && BUILD.row_parity == 8 && BUILD.col_parity == 4,
             "the build has 24 rows, 20 columns, ROW_PARITY 8 and COL_PARITY 4");
    default_config(1, 4);
    for (int round = 0; round < int'(BUILD.engines); round++) begin
      int id;
      int engine;
      bit placed;

      // Draw the error values again where a row or column decodes as a wrong codeword
      for (int tries = 0; tries < 4; tries++) begin
        id = tb_block_new();
        tb_block_exact(id);
        foreach (rows[row]) foreach (cols[col]) tb_block_row_errors(id, rows[row], cols[col], 1, 1, 0);
        void'(tb_trace_block(id));
        if (six_columns_shown(1'b0)) break;
        $display("[case] block %0d: passes 1 to 3 fail %0d, %0d and %0d in the model, drawn again", id,
                 tb_trace_pass_failures(1), tb_trace_pass_failures(2), tb_trace_pass_failures(3));
      end

      check_plain_beats(id);
      send_past_parity(id, 4, engine);
      void'(tb_trace_block(id));
      expect_pass(1, 5, -1, "pass 1 fails the five rows with six errors each");
      placed = 1'b1;
      for (int col = 0; col < int'(BUILD.cols); col++) begin
        int wrong;
        wrong = 0;
        foreach (cols[index]) if (cols[index] == col) wrong = 5;
        placed &= tb_trace_column_errors(2, col) == wrong;
      end
      tb_check(placed, "after pass 1 the six columns hold five wrong bytes each and the others none");
      expect_pass(2, 6, -1, "pass 2 decodes errors only and fails the six columns");
      expect_pass(3, 0, 6, "pass 3 erases the six failed columns and restores the five rows");
      tb_check(six_columns_shown(1'b1), "each of the five rows is accepted in pass 3 with six erasures, no error");
      placed = 1'b1;
      for (int row = 0; row < int'(BUILD.rows); row++) begin
        foreach (cols[slot]) placed &= tb_trace_erasure(3, row, slot) == cols[slot];
      end
      tb_check(placed, "every row of pass 3 takes columns 5, 7, 8, 15, 16 and 18 as erasures");
      expect_pass(4, 0, 0, "pass 4 finds nothing");
      expect_clean("block clean after four passes");
      expect_record_restored(id, 5, 30, 144);
      if (engine >= 0 && engine < 2) engines_seen[engine]++;
    end
    $display("[case] blocks on engine 0: %0d, on engine 1: %0d", engines_seen[0], engines_seen[1]);
    tb_check(engines_seen[0] > 0 && (BUILD.engines < 2 || engines_seen[1] > 0), "the case is decoded on every engine");
    check_counters();
    check_producers(1);
    check_statistics(1);
  endtask

  // Blocks drawn from the seed. A grid of failed rows and failed columns reaches a column pass that fails
  // COL_PARITY + 1 to ROW_PARITY columns in pass 2. At six passes, helper rows with errors in further
  // columns make pass 2 fail ROW_PARITY + 1 columns, so that pass 3 decodes errors only, corrects the
  // helper rows and leaves the grid to pass 4.
  localparam int WIDE_HELPER_ROWS = int'(BUILD.col_parity) / 2 + 1;

  // Give 0 to count - 1 in an order drawn from the seed
  function automatic void draw_order(input int count, output int order[$]);
    order.delete();
    for (int index = 0; index < count; index++) order.push_back(index);
    for (int index = count - 1; index > 0; index--) begin
      int other;
      int kept;
      other = $urandom_range(index);
      kept = order[index];
      order[index] = order[other];
      order[other] = kept;
    end
  endfunction

  // Place the grid and, with helpers set, the helper rows. Each helper row has an error in each of the
  // extra columns, which pass 2 fails, and makes up one more error than the row code corrects in easy
  // columns of at most COL_PARITY / 2 errors, which pass 2 corrects.
  task automatic place_wide_case(input int id, input int failed_rows, input int failed_cols, input bit helpers,
                                 output int symbols);
    int rows[$];
    int cols[$];
    int extra;
    int per_row;
    int easy;
    draw_order(int'(BUILD.rows), rows);
    draw_order(int'(BUILD.cols), cols);
    for (int row = 0; row < failed_rows; row++) begin
      for (int col = 0; col < failed_cols; col++) tb_block_row_errors(id, rows[row], cols[col], 1, 1, 0);
    end
    symbols = failed_rows * failed_cols;
    if (!helpers) return;

    extra = int'(BUILD.row_parity) + 1 - failed_cols;
    per_row = int'(BUILD.row_parity) / 2 + 1 - extra;
    easy = (WIDE_HELPER_ROWS * per_row + int'(BUILD.col_parity) / 2 - 1) / (int'(BUILD.col_parity) / 2);
    tb_check(failed_cols + extra + easy <= int'(BUILD.cols) && failed_rows + WIDE_HELPER_ROWS <= int'(BUILD.rows),
             "the grid and the helper rows fit the block");
    if (failed_cols + extra + easy > int'(BUILD.cols) || failed_rows + WIDE_HELPER_ROWS > int'(BUILD.rows)) return;
    for (int helper = 0; helper < WIDE_HELPER_ROWS; helper++) begin
      int row;
      row = rows[failed_rows + helper];
      for (int col = 0; col < extra; col++) tb_block_row_errors(id, row, cols[failed_cols + col], 1, 1, 0);
      for (int error = 0; error < per_row; error++) begin
        int slot;
        slot = failed_cols + extra + (helper * per_row + error) % easy;
        tb_block_row_errors(id, row, cols[slot], 1, 1, 0);
      end
    end
    symbols += WIDE_HELPER_ROWS * (int'(BUILD.row_parity) / 2 + 1);
  endtask

  // Whether the model's trace shows the case. The column pass that fails the grid's columns is pass 2 at
  // four passes and pass 4 at six, and the row pass after it erases them and restores the block.
  function automatic bit wide_case_shown(input int passes, input int failed_rows, input int failed_cols);
    bit shown;
    shown = tb_trace_lost_rows(1) == 0 && tb_trace_erasure_list(2) == -1;
    if (passes == 4) begin
      shown &= tb_trace_pass_failures(1) == failed_rows && tb_trace_pass_failures(2) == failed_cols
          && tb_trace_erasure_list(3) == failed_cols && tb_trace_pass_failures(3) == 0;
    end else begin
      shown &= tb_trace_pass_failures(1) == failed_rows + WIDE_HELPER_ROWS
          && tb_trace_pass_failures(2) == int'(BUILD.row_parity) + 1 && tb_trace_erasure_list(3) == -1
          && tb_trace_pass_failures(3) == failed_rows && tb_trace_erasure_list(4) == -1
          && tb_trace_pass_failures(4) == failed_cols && tb_trace_erasure_list(5) == failed_cols
          && tb_trace_pass_failures(5) == 0;
    end
    for (int pass = passes == 4 ? 4 : 6; pass <= passes; pass++) shown &= tb_trace_pass_failures(pass) == 0;
    return shown && tb_trace_rows_failed() == 0 && tb_trace_cols_failed() == 0;
  endfunction

  task automatic test_failed_row_pass_erases_up_to_row_parity_columns();
    int pass_counts[2] = '{4, 6};
    int first_cols;
    int shift;
    int blocks;
    int engines_seen[2] = '{0, 0};
    first_cols = int'(BUILD.col_parity) + 1;
    if (first_cols < int'(BUILD.row_parity) / 2 + 1) first_cols = int'(BUILD.row_parity) / 2 + 1;
    $display("[test] %0d to %0d failed columns before a FAILED row pass, at four and six passes", first_cols,
             BUILD.row_parity);
    tb_check(first_cols <= int'(BUILD.row_parity), "the build has more row parity than column parity");
    shift = $urandom_range(5);
    blocks = 0;
    foreach (pass_counts[count]) begin
      int passes;
      passes = pass_counts[count];
      default_config(1, passes);
      for (int failed_cols = first_cols; failed_cols <= int'(BUILD.row_parity); failed_cols++) begin
        int failed_rows;
        int id;
        int engine;
        int symbols;
        int first_pass_errors;
        int pass;
        bit helpers;
        failed_rows = int'(BUILD.col_parity) + 1 + (blocks + shift) % 6;
        helpers = passes == 6;
        first_pass_errors = failed_rows + (helpers ? WIDE_HELPER_ROWS : 0);
        pass = helpers ? 4 : 2;

        // Draw the lines and error values again where a word decodes as a wrong codeword
        for (int tries = 0; tries < 4; tries++) begin
          id = tb_block_new();
          tb_block_exact(id);
          place_wide_case(id, failed_rows, failed_cols, helpers, symbols);
          void'(tb_trace_block(id));
          if (wide_case_shown(passes, failed_rows, failed_cols)) break;
          $display("[case] block %0d: the model's passes do not show the case, drawn again", id);
        end

        $display("[test] %0d passes, %0d failed rows, %0d failed columns in pass %0d%s", passes, failed_rows,
                 failed_cols, pass, helpers ? $sformatf(", %0d helper rows", WIDE_HELPER_ROWS) : "");
        send_past_parity(id, passes, engine);
        void'(tb_trace_block(id));
        for (int index = 1; index <= passes; index++) begin
          $display("[case] pass %0d: %0d failed, erasure list %0d", index, tb_trace_pass_failures(index),
                   tb_trace_erasure_list(index));
        end
        tb_check(wide_case_shown(passes, failed_rows, failed_cols),
                 "a column pass fails more columns than COL_PARITY and the row pass after it restores the block");
        expect_pass(pass, failed_cols, -1, "the column pass decodes errors only and fails the grid's columns");
        expect_pass(pass + 1, 0, failed_cols, "the row pass erases every failed column and restores the block");
        expect_clean($sformatf("block clean after %0d passes", passes));
        expect_record_restored(id, first_pass_errors, symbols, int'(BUILD.rows) * failed_cols);
        if (engine >= 0 && engine < 2) engines_seen[engine]++;
        blocks++;
      end
    end
    $display("[case] %0d blocks, on engine 0: %0d, on engine 1: %0d", blocks, engines_seen[0], engines_seen[1]);
    tb_check(engines_seen[0] > 0 && (BUILD.engines < 2 || engines_seen[1] > 0), "the case is decoded on every engine");
    check_counters();
    check_producers(1);
    check_statistics(1);
  endtask

  task automatic run_corner_test(input string test, output bit found);
    found = 1'b1;
    case (test)
      "row_10_erasures": test_row_10_erasures();
      "row_11_erasures": test_row_11_erasures();
      "col_2e_f_16": test_col_2e_f_16();
      "col_2e_f_17": test_col_2e_f_17();
      "lost_row_third_pass": test_lost_row_third_pass();
      "parity_errors": test_parity_errors();
      "shortened_root": test_shortened_root();
      "17_failed_rows": test_17_failed_rows();
      "reset_mid_block": test_reset_mid_block();
      "stream_without_ring": test_stream_without_ring();
      "raw_block_with_lost_rows": test_raw_block_with_lost_rows();
      "more_failed_rows_than_column_parity_row_0_clean": test_more_failed_rows_than_column_parity_row_0_clean();
      "failed_row_pass_erases_six_columns_past_column_parity":
        test_failed_row_pass_erases_six_columns_past_column_parity();
      "failed_row_pass_erases_up_to_row_parity_columns": test_failed_row_pass_erases_up_to_row_parity_columns();
      default: found = 1'b0;
    endcase
  endtask

// Confidence-weighted erasures

/* verilator coverage_off */

// Set-up

function automatic int weighted_most(input int parity, input int limit, input int suspects);
  if (suspects <= limit) return suspects;
  return limit < parity - 2 ? limit : parity - 2;
endfunction

// Four policies, then FAILED, with the given cutoff and limits (LIMIT_BUILD for the parity count)
task automatic weighted_config(input int passes, input int first, input int second, input int third, input int fourth,
                               input int cutoff, input int row_limit, input int col_limit, input int streams = 1);
  int value;
  tb_cfg_enable(1);
  tb_cfg_raw(0);
  tb_cfg_passes(passes);
  tb_cfg_policy(1, first);
  tb_cfg_policy(2, second);
  tb_cfg_policy(3, third);
  tb_cfg_policy(4, fourth);
  for (int pass = 5; pass <= int'(MAX_PASSES); pass++) tb_cfg_policy(pass, POLICY_FAILED);
  for (int stream = 0; stream < int'(BUILD.streams); stream++) begin
    tb_cfg_ring(stream, ring_base(stream), stream < streams ? RING_SLOTS : 0, RING_STRIDE);
  end
  tb_cfg_confidence(cutoff, row_limit, col_limit);
  commit_config();
  check_confidence("after the commit");
endtask

task automatic check_confidence(input string name);
  int value;
  longint expected;
  expected = tb_reg_expected(REG_ACTIVE_CONFIDENCE, 0, 0);
  reg_read(REG_ACTIVE_CONFIDENCE, 0, 0, value);
  if (longint'(value) != expected) $display("ERROR ACTIVE_CONFIDENCE reads %h, model %h: %s", value, expected, name);
  tb_check(longint'(value) == expected, {"ACTIVE_CONFIDENCE ", name});
  reg_read(REG_ACTIVE_POLICY, 0, 0, value);
  expected = tb_reg_expected(REG_ACTIVE_POLICY, 0, 0);
  if (longint'(value) != expected) $display("ERROR ACTIVE_POLICY reads %h, model %h: %s", value, expected, name);
  tb_check(longint'(value) == expected, {"ACTIVE_POLICY ", name});
endtask

// Boundaries and records

longint weighted_boundaries;
int weighted_decoded;
int weighted_failures;
bit weighted_block_ok;

task automatic weighted_mark();
`ifndef DND_GATE_LEVEL
  weighted_boundaries = invariants.boundaries;
`endif
  weighted_decoded = tb_records() - tb_drops();
  weighted_failures = tb_failed();
endtask

// Check that the syndrome invariants were checked at every pass boundary of the blocks decoded since the mark
function automatic bit weighted_invariants_checked(input int passes);
  int decoded;
  longint boundaries;
  decoded = tb_records() - tb_drops() - weighted_decoded;
  boundaries = decoded * passes;
`ifndef DND_GATE_LEVEL
  boundaries = invariants.boundaries - weighted_boundaries;
`endif
  $display("[case] %0d decoded blocks at %0d passes, %0d pass boundaries checked", decoded, passes, boundaries);
  return decoded > 0 && boundaries == longint'(decoded * passes);
endfunction

// Send a block as a corner block, on the engine asked for, and trace it in the model. The block counts as
// shown when its record landed, no check failed meanwhile and the invariants were checked at its boundaries.
task automatic weighted_send(input int id, input int passes);
  bit checked;
  weighted_mark();
  corner_send(id, passes);
  void'(tb_trace_block(id));
  checked = weighted_invariants_checked(corner_pass_count(passes));
  tb_check(checked, "the syndrome invariants were checked at every pass boundary");
  weighted_block_ok = checked && tb_block_record(id, RECORD_ORDER) > 0 && tb_failed() == weighted_failures;
  if (weighted_block_ok) weighted_invariants_shown++;
  if (weighted_block_ok) begin
    $display("[case] block %0d: %0d rows and %0d columns failed in the model, record matches", id,
             tb_trace_rows_failed(), tb_trace_cols_failed());
  end else begin
    $display("[case] block %0d: %0d rows and %0d columns failed in the model, a check failed", id,
             tb_trace_rows_failed(), tb_trace_cols_failed());
  end
endtask

int weighted_invariants_shown = 0;

// Note a case once the model's trace showed it and the design's record matched
task automatic weighted_note(input weighted_case_e which, input bit shown, input string text);
  if (shown && weighted_block_ok) note_weighted_case(which, text);
endtask

// Engine of the next corner block, alternating from the given one
task automatic weighted_round(input int round);
  corner_engine = BUILD.engines > 1 ? round % 2 : -1;
  $display("[test] round %0d, first block on engine %0d", round + 1, corner_engine);
endtask

task automatic weighted_end();
  corner_engine = -1;
  corner_policy = '{default: POLICY_NONE};
  watch_engine = -1;
  if (weighted_invariants_shown > 0 && tb_failed() == 0) begin
    note_weighted_case(CASE_WEIGHTED_INVARIANTS, "syndrome invariants checked at every pass boundary of the test");
  end
  check_counters();
endtask

// Give every byte of a row one reliability
task automatic row_reliability(input int id, input int row, input int value);
  tb_block_row_reliability(id, row, 0, int'(BUILD.cols), 1, value);
endtask

// Compare the erasures that the engine gave the watched word with those of the model
function automatic bit watched_erasures_match(input int pass, input int index);
  int expected[$];
  int seen[$];
  int erasures;
  int errors;
  int length;
  void'(tb_trace_word(pass, index, erasures, errors, length));
  for (int slot = 0; slot < erasures; slot++) expected.push_back(tb_trace_erasure(pass, index, slot));
  seen = watch_positions;
  expected.sort();
  seen.sort();
  $display("[case] pass %0d word %0d: the engine gave %0d erasures in %0d jobs, the model %0d", pass, index,
           seen.size(), watch_jobs, expected.size());
  if (watch_jobs != 1 || seen.size() != expected.size()) return 1'b0;
  foreach (seen[slot]) if (seen[slot] != expected[slot]) return 1'b0;
  return 1'b1;
endfunction

function automatic int erasure_count(input int pass, input int index);
  int erasures;
  int errors;
  int length;
  void'(tb_trace_word(pass, index, erasures, errors, length));
  return erasures;
endfunction

// W1: rows and columns past their limits keep two parity symbols free

localparam int LIMIT_ROW_ELEVEN = 40;
localparam int LIMIT_ROW_TEN = 41;

// Eleven flags with errors on flags 0, 2, 4, 6 and 10, and ten flags with errors on all but flag 8. A
// decoder that erased ten of the eleven would be left with the eleventh error and no parity to spare.
task automatic place_limit_rows(input int id, input int row_eleven, input int row_ten, input int first_col,
                                input int step);
  for (int index = 0; index < 11; index++) begin
    int col = first_col + step * index;
    if (index % 2 == 0 && index != 8) tb_block_row_errors(id, row_eleven, col, 1, 1, 1);
    else tb_block_flag(id, tb_index(row_eleven, col));
  end
  for (int index = 0; index < 10; index++) begin
    int col = first_col + 2 + step * index;
    if (index != 8) tb_block_row_errors(id, row_ten, col, 1, 1, 1);
    else tb_block_flag(id, tb_index(row_ten, col));
  end
endtask

function automatic bit row_limit_shown(input int pass, input int row_eleven, input int row_ten, input int limit,
                                       input int first_col, input int step);
  bit shown;
  int ten;
  ten = weighted_most(int'(BUILD.row_parity), limit, 10);
  // A cut list leaves an error among the suspects left out, which the detection margin refuses
  shown = word_matches(pass, row_eleven, WORD_FAILED, weighted_most(int'(BUILD.row_parity), limit, 11), -1, 1'b1);
  shown &= word_matches(pass, row_ten, ten == 10 ? WORD_ACCEPTED : WORD_FAILED, ten, ten == 10 ? 0 : -1, 1'b1);
  for (int slot = 0; slot < int'(BUILD.row_parity) - 2; slot++) begin
    shown &= tb_trace_erasure(pass, row_eleven, slot) == first_col + step * slot;
  end
  return shown;
endfunction

task automatic test_weighted_row_limit_leaves_parity();
  int limits[2] = '{10, 9};
  bit shown;
  bit watched;
  $display("[test] WEIGHTED rows with eleven and ten flags at row limits 10 and 9");
  for (int round = 0; round < 2; round++) begin
    weighted_round(round);
    foreach (limits[index]) begin
      int id;
      $display("[test] pass 1, k = %0d", limits[index]);
      weighted_config(2, POLICY_WEIGHTED, POLICY_FAILED, POLICY_FAILED, POLICY_FAILED, 0, limits[index], LIMIT_BUILD);
      id = tb_block_new();
      place_limit_rows(id, LIMIT_ROW_ELEVEN, LIMIT_ROW_TEN, 3, 17);
      weighted_send(id, 2);
      shown = row_limit_shown(1, LIMIT_ROW_ELEVEN, LIMIT_ROW_TEN, limits[index], 3, 17);
      tb_check(shown, "pass 1 erases the first min(k, 8) of more than k flags and all of at most k");
      expect_clean("block clean after the column pass");
      weighted_note(CASE_WEIGHTED_ROW_LIMIT, shown, $sformatf("pass-1 rows at k = %0d", limits[index]));

      // Keep the rows failed through an errors-only pass 2, so that an engine decodes them in pass 3
      $display("[test] pass 3, k = %0d", limits[index]);
      weighted_config(4, POLICY_NONE, POLICY_NONE, POLICY_WEIGHTED, POLICY_FAILED, 0, limits[index], LIMIT_BUILD);
      id = tb_block_new();
      place_limit_rows(id, FLAGS_ROW_ELEVEN, FLAGS_ROW_TEN, FLAGS_FIRST_COL, FLAGS_STEP);
      tb_block_row_errors(id, FLAGS_ROW_ELEVEN, 170, 3, 5, 0);
      for (int row = 50; row < 140; row += 10) begin
        tb_block_row_errors(id, row, FLAGS_FIRST_COL, 11, FLAGS_STEP, 0);
        tb_block_row_errors(id, row, FLAGS_FIRST_COL + 2, 10, FLAGS_STEP, 0);
      end
      watch_job(corner_engine >= 0 ? corner_engine : 0, CW_ROW, FLAGS_ROW_ELEVEN, 3);
      weighted_send(id, 4);
      shown = row_limit_shown(3, FLAGS_ROW_ELEVEN, FLAGS_ROW_TEN, limits[index], FLAGS_FIRST_COL, FLAGS_STEP);
      tb_check(shown, "pass 3 erases the first min(k, 8) of more than k flags and all of at most k");
      watched = watched_erasures_match(3, FLAGS_ROW_ELEVEN);
      tb_check(watched, "the engine erases the flags that the model chose");
      shown &= watched;
      expect_clean("block clean after four passes");
      weighted_note(CASE_WEIGHTED_ROW_LIMIT, shown, $sformatf("pass-3 rows at k = %0d on engine %0d", limits[index],
                                                               tb_block_model(id, MODEL_ENGINE)));
    end
  end
  weighted_end();
endtask

// Failed rows with eight errors each, every row in columns of its own
task automatic place_failed_rows(input int id, input int first_row, input int rows, input int row_step);
  for (int index = 0; index < rows; index++) tb_block_row_errors(id, first_row + row_step * index, 8 * index, 8, 1, 0);
endtask

task automatic test_weighted_column_limit_leaves_parity();
  int rows[4] = '{17, 17, 16, 16};
  int limits[4] = '{16, 15, 16, 15};
  bit shown;
  bit watched;
  $display("[test] WEIGHTED column pass with 16 and 17 failed rows at column limits 16 and 15");
  for (int round = 0; round < 2; round++) begin
    weighted_round(round);
    foreach (rows[index]) begin
      int id;
      int most;
      int outside;
      most = weighted_most(int'(BUILD.col_parity), limits[index], rows[index]);
      $display("[test] %0d failed rows, F = %0d: %0d erasures expected", rows[index], limits[index], most);
      weighted_config(2, POLICY_FLAGS, POLICY_WEIGHTED, POLICY_FAILED, POLICY_FAILED, 0, LIMIT_BUILD, limits[index]);
      id = tb_block_new();
      place_failed_rows(id, 10, rows[index], 1);
      void'(tb_trace_block(id));

      // Watch a column of the first row of the ranked list left out of the erasures, if any
      outside = tb_trace_failed_row(1, most < rows[index] ? most : 0);
      watch_job(corner_engine >= 0 ? corner_engine : 0, CW_COL, 8 * (outside - 10), 2);
      weighted_send(id, 2);
      expect_pass(1, rows[index], -1, "pass 1 fails the rows with eight errors");
      shown = tb_trace_failed_count(1) == rows[index] && tb_trace_erasure_list(2) == most;
      // A cut column holds an error of a row left out, which the detection margin refuses
      shown &= word_matches(2, 8 * (outside - 10), most < rows[index] ? WORD_FAILED : WORD_ACCEPTED, most,
                            most < rows[index] ? -1 : 0, 1'b1);
      tb_check(shown, "the column pass erases min(F, 14) of more than F failed rows and all of at most F");
      watched = watched_erasures_match(2, 8 * (outside - 10));
      tb_check(watched, "the engine erases the rows that the model chose");
      shown &= watched;
      if (most == rows[index]) expect_clean("block clean after the column pass");
      weighted_note(CASE_WEIGHTED_COL_LIMIT, shown, $sformatf("%0d failed rows at F = %0d", rows[index],
                                                               limits[index]));
    end
  end
  weighted_end();
endtask

// W2: the column pass takes the failed rows of highest score

localparam int SCORE_ROWS = 20;

function automatic int score_row(input int index);
  return 10 + 9 * index;
endfunction

// Twenty failed rows. The six lowest-numbered are given the most reliable bytes and the other fourteen
// ever less reliable ones, so the fourteen of highest score are the last fourteen. Rows 14 and 15, 16 and
// 17, 18 and 19 share their columns, which a pass that erased the lowest-numbered rows could not correct.
// The error values are drawn again where pass 1 takes eight errors of a row for a wrong codeword.
task automatic send_score_block(input bit flat, input int cutoff, output int id);
  int tries;
  weighted_config(2, POLICY_FLAGS, POLICY_WEIGHTED, POLICY_FAILED, POLICY_FAILED, cutoff, LIMIT_BUILD, LIMIT_BUILD);
  tries = 0;
  do begin
    id = tb_block_new();
    for (int index = 0; index < SCORE_ROWS; index++) begin
      int first_col;
      first_col = index < 14 ? 8 * index : 8 * (14 + (index - 14) / 2);
      tb_block_row_errors(id, score_row(index), first_col, 8, 1, 0);
    end
    for (int index = 0; index < SCORE_ROWS; index++) begin
      row_reliability(id, score_row(index), 7);
      if (!flat && index >= 6) tb_block_row_reliability(id, score_row(index), 100, 5 * index, 1, 0);
    end
    void'(tb_trace_block(id));
    tries++;
  end while (tb_trace_pass_failures(1) != SCORE_ROWS && tries < 4);
endtask

function automatic bit score_list_shown(input bit flat);
  bit shown;
  shown = tb_trace_failed_count(1) == SCORE_ROWS;
  for (int entry = 0; entry < int'(BUILD.col_parity) - 2; entry++) begin
    shown &= tb_trace_failed_row(1, entry) == score_row(flat ? entry : SCORE_ROWS - 1 - entry);
  end
  $display("[case] ranked failed rows of pass 1: %0d %0d %0d ... %0d, scores %0d %0d %0d ... %0d",
           tb_trace_failed_row(1, 0), tb_trace_failed_row(1, 1), tb_trace_failed_row(1, 2), tb_trace_failed_row(1, 13),
           tb_trace_row_score(tb_trace_failed_row(1, 0)), tb_trace_row_score(tb_trace_failed_row(1, 1)),
           tb_trace_row_score(tb_trace_failed_row(1, 2)), tb_trace_row_score(tb_trace_failed_row(1, 13)));
  return shown;
endfunction

// Erasures of a column of pass 2 against the lowest-numbered failed rows
function automatic bit erasures_beyond_lowest_rows(input int col);
  int lowest;
  bit beyond;
  beyond = 1'b0;
  lowest = score_row(int'(BUILD.col_parity) - 3);
  for (int slot = 0; slot < erasure_count(2, col); slot++) beyond |= tb_trace_erasure(2, col, slot) > lowest;
  return beyond;
endfunction

task automatic test_weighted_column_pass_takes_highest_scores();
  localparam int PAIRED_COL = 8 * 14;
  bit shown;
  bit watched;
  bit flat_shown;
  $display("[test] WEIGHTED column pass with 20 failed rows, the fourteen of highest score last");
  for (int round = 0; round < 2; round++) begin
    int id;
    weighted_round(round);

    $display("[test] scores rising with the row, cutoff 0");
    send_score_block(1'b0, 0, id);
    watch_job(corner_engine >= 0 ? corner_engine : 0, CW_COL, PAIRED_COL, 2);
    weighted_send(id, 2);
    shown = score_list_shown(1'b0) && erasure_count(2, PAIRED_COL) == int'(BUILD.col_parity) - 2;
    shown &= erasures_beyond_lowest_rows(PAIRED_COL);
    tb_check(shown, "the column pass erases the fourteen rows of highest score, not the lowest-numbered");
    watched = watched_erasures_match(2, PAIRED_COL);
    tb_check(watched, "the engine erases the rows that the model chose");
    shown &= watched;

    // The columns that hold errors of the six rows left out are refused, so the block keeps them failed
    $display("[test] the same scores at cutoff 8, which must not change them");
    send_score_block(1'b0, 8, id);
    weighted_send(id, 2);
    shown &= score_list_shown(1'b0) && erasures_beyond_lowest_rows(PAIRED_COL);
    tb_check(shown, "the scores do not depend on the cutoff");
    shown &= weighted_block_ok;

    $display("[test] every failed row scored zero, so ties go to the lower rows");
    send_score_block(1'b1, 0, id);
    weighted_send(id, 2);
    flat_shown = score_list_shown(1'b1) && !erasures_beyond_lowest_rows(PAIRED_COL);
    $display("[case] with equal scores the model leaves %0d columns failed", tb_trace_cols_failed());
    flat_shown &= tb_trace_cols_failed() > 0;
    tb_check(flat_shown, "with equal scores the lowest-numbered rows are erased and the shared columns fail");
    weighted_note(CASE_WEIGHTED_SCORE_ORDER, shown && flat_shown,
                  $sformatf("rows of highest score erased, on engines %0d and %0d", 1 - corner_engine, corner_engine));
  end
  weighted_end();
endtask

// W4: a commit under back-to-back traffic, seen in every record

task automatic test_weighted_commit_back_to_back_records();
  int confidence_values[$];
  int unique_values[$];
  bit shown;
  $display("[test] CONFIDENCE and POLICY committed in mid-block, ten blocks back to back over two streams");
  timed_commits = 1'b1;
  weighted_config(2, POLICY_FLAGS, POLICY_FAILED, POLICY_FAILED, POLICY_FAILED, 0, LIMIT_BUILD, LIMIT_BUILD, 2);
  weighted_mark();
  train_clear();
  for (int index = 0; index < 10; index++) begin
    int id;
    id = tb_block_new();
    tb_block_errors(id, 300, 20);
    place_failed_rows(id, 30, 15 + index, 3);
    train_add(id, index % 2);
  end

  fork
    send_train();
    begin
      wait (train_planned);
      wait_until(train_arrival[2] + 1_000);
      tb_cfg_confidence(3, 8, 12);
      tb_cfg_policy(1, POLICY_WEIGHTED);
      tb_cfg_policy(2, POLICY_WEIGHTED);
      boundary_commit("cutoff 3, k = 8, F = 12, WEIGHTED passes, requested in block 2", train_tlast[2]);
      check_confidence("after the commit in block 2");
      wait_until(train_arrival[5] + 1_000);
      tb_cfg_confidence(8, 10, 16);
      tb_cfg_policy(1, POLICY_FLAGS);
      boundary_commit("cutoff 8, k = 10, F = 16, FLAGS in pass 1, requested in block 5", train_tlast[5]);
      check_confidence("after the commit in block 5");
      wait_until(train_arrival[7] + 1_000);
      tb_cfg_confidence(0, LIMIT_BUILD, LIMIT_BUILD);
      tb_cfg_policy(2, POLICY_FAILED);
      boundary_commit("reset settings, requested in block 7", train_tlast[7]);
      check_confidence("after the commit in block 7");
    end
  join

  wait_records(longint'(latency_of(2)) + 2 * BLOCK_PERIOD);
  foreach (train_ids[index]) begin
    $display("[case] block %0d: record policy %h, confidence %h", train_ids[index],
             32'(tb_block_record(train_ids[index], RECORD_POLICY)),
             32'(tb_block_record(train_ids[index], RECORD_CONFIDENCE)));
    confidence_values.push_back(int'(tb_block_record(train_ids[index], RECORD_CONFIDENCE)));
  end
  unique_values = confidence_values.unique();
  shown = weighted_invariants_checked(2) && tb_failed() == weighted_failures && unique_values.size() == 3;
  tb_check(shown, "every record landed with one of the three settings and matched the model");
  if (shown) weighted_invariants_shown++;
  if (shown) note_weighted_case(CASE_WEIGHTED_COMMIT_RECORDS, "records of back-to-back blocks carry their settings");
  check_producers(2);
  weighted_end();
endtask

// Row lists: more candidates than the list holds, with ties

localparam int TIED_ROW = 50;

// At cutoff 3 the row holds two flags, five bytes of rank 1 and seven of rank 3, so the list keeps the
// rank-3 bytes of the three lowest columns. The first eight entries are erased, and of the errors outside
// them only column 60 remains, which a list that broke the tie at column 5 the other way would not leave.
task automatic place_tied_row(input int id, input int row, input bit all_chosen);
  int lowest[5] = '{150, 10, 90, 30, 170};
  int tied[7] = '{5, 60, 120, 45, 160, 80, 140};
  int errors[$];
  row_reliability(id, row, 7);
  foreach (lowest[index]) tb_block_reliability(id, tb_index(row, lowest[index]), 0);
  foreach (tied[index]) tb_block_reliability(id, tb_index(row, tied[index]), 2);
  if (all_chosen) errors = '{10, 30, 90, 150, 170, 5, 60};
  else errors = '{10, 5, 60};
  foreach (errors[index]) tb_block_row_errors(id, row, errors[index], 1, 1, 0);
  tb_block_row_errors(id, row, 100, 1, 1, 1);
  if (all_chosen) tb_block_row_errors(id, row, 20, 1, 1, 1);
  else tb_block_flag(id, tb_index(row, 20));
endtask

function automatic bit tied_row_shown(input int pass, input int row);
  int expected[10] = '{20, 100, 10, 30, 90, 150, 170, 5, 45, 60};
  bit shown;
  shown = tb_trace_row_candidates(row) == 14;
  foreach (expected[index]) shown &= tb_trace_row_list(row, index) == expected[index];
  for (int slot = 0; slot < 8; slot++) shown &= tb_trace_erasure(pass, row, slot) == expected[slot];
  $display("[case] row %0d: %0d candidates, list %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", row,
           tb_trace_row_candidates(row), tb_trace_row_list(row, 0), tb_trace_row_list(row, 1),
           tb_trace_row_list(row, 2), tb_trace_row_list(row, 3), tb_trace_row_list(row, 4), tb_trace_row_list(row, 5),
           tb_trace_row_list(row, 6), tb_trace_row_list(row, 7), tb_trace_row_list(row, 8), tb_trace_row_list(row, 9));
  // One error lies among the candidates left out, which the detection margin refuses
  return shown && word_matches(pass, row, WORD_FAILED, 8, -1, 1'b1);
endfunction

task automatic test_weighted_row_list_overflow_with_ties();
  bit shown;
  bit watched;
  $display("[test] WEIGHTED row with fourteen candidates at cutoff 3, ties at the end of the list");
  for (int round = 0; round < 2; round++) begin
    int id;
    weighted_round(round);

    $display("[test] pass 1");
    weighted_config(2, POLICY_WEIGHTED, POLICY_FAILED, POLICY_FAILED, POLICY_FAILED, 3, LIMIT_BUILD, LIMIT_BUILD);
    id = tb_block_new();
    place_tied_row(id, TIED_ROW, 1'b0);
    weighted_send(id, 2);
    shown = tied_row_shown(1, TIED_ROW);
    tb_check(shown, "pass 1 erases the first eight entries of the ranked list");
    expect_clean("block clean after the column pass");
    weighted_note(CASE_WEIGHTED_LIST_TIES, shown, "pass-1 row with ties past the list");

    // Nine errors fail the row in pass 1 and their columns in pass 2 beside nine filler rows
    $display("[test] pass 3, after errors-only passes");
    weighted_config(4, POLICY_NONE, POLICY_NONE, POLICY_WEIGHTED, POLICY_FAILED, 3, LIMIT_BUILD, LIMIT_BUILD);
    id = tb_block_new();
    place_tied_row(id, TIED_ROW, 1'b1);
    for (int row = 100; row < 190; row += 10) begin
      int cols[9] = '{20, 100, 10, 30, 90, 150, 170, 5, 60};
      row_reliability(id, row, 7);
      foreach (cols[index]) tb_block_row_errors(id, row, cols[index], 1, 1, 0);
    end
    watch_job(corner_engine >= 0 ? corner_engine : 0, CW_ROW, TIED_ROW, 3);
    weighted_send(id, 4);
    shown = tied_row_shown(3, TIED_ROW);
    tb_check(shown, "pass 3 erases the first eight entries of the ranked list");
    watched = watched_erasures_match(3, TIED_ROW);
    tb_check(watched, "the engine erases the candidates that the model chose");
    shown &= watched;
    expect_clean("block clean after four passes");
    weighted_note(CASE_WEIGHTED_LIST_TIES, shown, $sformatf("pass-3 row with ties on engine %0d",
                                                             tb_block_model(id, MODEL_ENGINE)));
  end
  weighted_end();
endtask

// A row at 2e + f = 10 with f = k, and one error more

task automatic place_capacity_row(input int id, input int row, input int limit, input int extra);
  row_reliability(id, row, 7);
  tb_block_row_errors(id, row, 10, limit, 20, 0);
  tb_block_row_reliability(id, row, 10, limit, 20, 1);
  tb_block_row_errors(id, row, 10 + 20 * limit, (int'(BUILD.row_parity) - limit) / 2 + extra, 7, 0);
endtask

task automatic test_weighted_row_at_capacity_and_one_past();
  int limits[2] = '{4, 6};
  bit shown;
  $display("[test] WEIGHTED rows with k erasures and (10 - k) / 2 errors, and one error more");
  for (int round = 0; round < 2; round++) begin
    weighted_round(round);
    foreach (limits[index]) begin
      int id;
      int tries;
      int errors;
      errors = (int'(BUILD.row_parity) - limits[index]) / 2;
      weighted_config(2, POLICY_WEIGHTED, POLICY_WEIGHTED, POLICY_FAILED, POLICY_FAILED, 2, limits[index], LIMIT_BUILD);

      // Draw the error values again where the row one past capacity decodes as a wrong codeword
      tries = 0;
      do begin
        id = tb_block_new();
        place_capacity_row(id, 60, limits[index], 0);
        place_capacity_row(id, 61, limits[index], 1);
        void'(tb_trace_block(id));
        tries++;
      end while (!word_matches(1, 61, WORD_FAILED, limits[index], -1, 1'b0) && tries < 4);
      $display("[test] k = %0d: %0d erasures and %0d errors, then %0d errors", limits[index], limits[index], errors,
               errors + 1);
      weighted_send(id, 2);
      shown = word_matches(1, 60, WORD_ACCEPTED, limits[index], errors, 1'b1);
      shown &= word_matches(1, 61, WORD_FAILED, limits[index], -1, 1'b1);
      tb_check(shown, "the row at capacity is corrected and the row one error past it fails");
      expect_clean("the column pass erases the failed row");
      weighted_note(CASE_WEIGHTED_ROW_CAPACITY, shown, $sformatf("rows at and past capacity at k = %0d",
                                                                  limits[index]));
    end
  end
  weighted_end();
endtask

// Cutoffs 0 and 8, and limits of zero

task automatic test_weighted_cutoff_and_limit_ends();
  bit shown[4];
  $display("[test] WEIGHTED at cutoffs 0 and 8 and at k = 0 and F = 0");
  for (int round = 0; round < 2; round++) begin
    int id;
    weighted_round(round);

    $display("[test] cutoff 0: flags are the only candidates");
    weighted_config(2, POLICY_WEIGHTED, POLICY_WEIGHTED, POLICY_FAILED, POLICY_FAILED, 0, LIMIT_BUILD, LIMIT_BUILD);
    id = tb_block_new();
    tb_block_row_errors(id, 70, 4, 10, 17, 1);
    row_reliability(id, 71, 7);
    tb_block_row_errors(id, 71, 9, 3, 31, 0);
    tb_block_row_reliability(id, 71, 9, 3, 31, 0);
    weighted_send(id, 2);
    shown[0] = word_matches(1, 70, WORD_ACCEPTED, 10, 0, 1'b1) && word_matches(1, 71, WORD_ACCEPTED, 0, 3, 1'b1);
    tb_check(shown[0], "at cutoff 0 ten flags are erased and unflagged bytes of reliability 0 are not");

    $display("[test] cutoff 8: every stored byte is a candidate");
    weighted_config(2, POLICY_WEIGHTED, POLICY_WEIGHTED, POLICY_FAILED, POLICY_FAILED, 8, LIMIT_BUILD, LIMIT_BUILD);
    id = tb_block_new();
    row_reliability(id, 72, 7);
    tb_block_row_errors(id, 72, 40, 6, 23, 0);
    tb_block_row_reliability(id, 72, 40, 6, 23, 0);
    weighted_send(id, 2);
    shown[1] = tb_trace_row_candidates(72) == int'(BUILD.cols) && word_matches(1, 72, WORD_ACCEPTED, 8, 0, 1'b1);
    for (int slot = 0; slot < 6; slot++) shown[1] &= tb_trace_erasure(1, 72, slot) == 40 + 23 * slot;
    shown[1] &= tb_trace_erasure(1, 72, 6) == 0 && tb_trace_erasure(1, 72, 7) == 1;
    tb_check(shown[1], "at cutoff 8 the six bytes of rank 1 and then columns 0 and 1 are erased");
    expect_clean("block clean at cutoff 8");

    $display("[test] k = 0: rows decode errors only");
    weighted_config(2, POLICY_WEIGHTED, POLICY_WEIGHTED, POLICY_FAILED, POLICY_FAILED, 0, 0, LIMIT_BUILD);
    id = tb_block_new();
    tb_block_row_errors(id, 73, 11, 3, 40, 1);
    weighted_send(id, 2);
    shown[2] = word_matches(1, 73, WORD_ACCEPTED, 0, 3, 1'b1);
    tb_check(shown[2], "at k = 0 three flagged errors are corrected as errors");

    $display("[test] F = 0: columns decode errors only");
    weighted_config(2, POLICY_FLAGS, POLICY_WEIGHTED, POLICY_FAILED, POLICY_FAILED, 0, LIMIT_BUILD, 0);
    id = tb_block_new();
    place_failed_rows(id, 74, 3, 1);
    weighted_send(id, 2);
    shown[3] = tb_trace_failed_count(1) == 3 && tb_trace_erasure_list(2) == 0 && word_matches(2, 0, WORD_ACCEPTED, 0, 1, 1'b1);
    tb_check(shown[3], "at F = 0 the column pass decodes errors only");
    expect_clean("block clean at F = 0");
    weighted_note(CASE_WEIGHTED_CUTOFF_ENDS, shown[0] && shown[1] && shown[2] && shown[3],
                  "cutoffs 0 and 8, k = 0 and F = 0");
  end
  weighted_end();
endtask

// A lost row and missing rows beside failed rows of high score

task automatic test_weighted_lost_row_ranks_first();
  bit shown;
  $display("[test] WEIGHTED column pass with lost and missing rows beside seventeen failed rows");
  for (int round = 0; round < 2; round++) begin
    weighted_round(round);
    for (int truncated = 0; truncated < 2; truncated++) begin
      int id;
      int lost;
      int most;
      weighted_config(2, POLICY_FLAGS, POLICY_WEIGHTED, POLICY_FAILED, POLICY_FAILED, 0, LIMIT_BUILD, LIMIT_BUILD);
      id = tb_block_new();
      place_failed_rows(id, 20, 17, 2);
      for (int index = 0; index < 17; index++) row_reliability(id, 20 + 2 * index, 0);
      if (truncated) tb_block_truncate(id, tb_index(204, 0));
      tb_block_delete(id, tb_index(120, 100), int'(BUILD.cols) - 100);
      lost = tb_block_lost_rows(id);
      if (truncated) $display("[test] row 120 cut to 100 bytes, block ends after row 203: %0d rows lost", lost);
      else $display("[test] row 120 cut to 100 bytes: %0d rows lost", lost);
      weighted_send(id, 2);
      most = weighted_most(int'(BUILD.col_parity), int'(BUILD.col_parity), 17 + lost);
      shown = lost > 0 && tb_trace_failed_count(1) == 17 + lost && tb_trace_erasure_list(2) == most;
      for (int entry = 0; entry < lost; entry++) begin
        shown &= tb_trace_row_lost(tb_trace_failed_row(1, entry)) != 0;
        if (entry > 0) shown &= tb_trace_failed_row(1, entry) > tb_trace_failed_row(1, entry - 1);
      end
      for (int slot = 0; slot < lost; slot++) shown &= tb_trace_erasure(2, 0, slot) == tb_trace_failed_row(1, slot);
      $display("[case] ranked failed rows: %0d %0d %0d %0d %0d %0d, first failed row's score %0d", tb_trace_failed_row(1, 0),
               tb_trace_failed_row(1, 1), tb_trace_failed_row(1, 2), tb_trace_failed_row(1, 3), tb_trace_failed_row(1, 4),
               tb_trace_failed_row(1, 5), tb_trace_row_score(20));
      tb_check(shown, "lost and missing rows rank first, by row, and are erased ahead of rows of any score");
      weighted_note(CASE_WEIGHTED_LOST_ROW, shown, $sformatf("%0d lost and missing rows ranked first", lost));
    end
  end
  weighted_end();
endtask

// Seventeen and forty failed rows under FAILED and WEIGHTED

task automatic test_weighted_many_failed_rows();
  int counts[2] = '{17, 40};
  int policies[2] = '{POLICY_FAILED, POLICY_WEIGHTED};
  bit shown;
  $display("[test] 17 and 40 failed rows under FAILED and WEIGHTED column passes");
  for (int round = 0; round < 2; round++) begin
    weighted_round(round);
    foreach (counts[count_index]) begin
      foreach (policies[policy_index]) begin
        int id;
        int list;
        int policy = policies[policy_index];
        weighted_config(4, POLICY_FLAGS, policy, policy, policy, 0, LIMIT_BUILD, LIMIT_BUILD);
        id = tb_block_new();
        place_failed_rows(id, 5, counts[count_index], 5);
        $display("[test] %0d failed rows under %s", counts[count_index], policy == POLICY_FAILED ? "FAILED" : "WEIGHTED");
        weighted_send(id, 4);
        list = policy == POLICY_FAILED ? -1 : int'(BUILD.col_parity) - 2;
        expect_pass(1, counts[count_index], -1, "pass 1 fails every row with eight errors");
        shown = tb_trace_failed_count(1) == counts[count_index] && tb_trace_erasure_list(2) == list;
        tb_check(shown, "FAILED decodes errors only and WEIGHTED erases fourteen rows");
        weighted_note(CASE_WEIGHTED_MANY_FAILED_ROWS, shown && policy == POLICY_WEIGHTED && counts[count_index] == 40,
                      "forty failed rows under WEIGHTED");
      end
    end
  end
  weighted_end();
endtask

// Corner cases of the requirements under WEIGHTED

task automatic weighted_corners_all();
  corner_policy = '{default: POLICY_WEIGHTED};
endtask

task automatic test_weighted_corner_cases();
  int id;
  int failures;
  bit shown;
  bit all_shown;
  $display("[test] corner cases of the requirements under WEIGHTED");
  for (int round = 0; round < 2; round++) begin
    weighted_round(round);
    all_shown = 1'b1;
    failures = tb_failed();
    weighted_corners_all();

    $display("[test] rows with exactly ten flags, k = 10");
    send_ten_flags_first_pass(id);
    shown = word_matches(1, 40, WORD_ACCEPTED, 10, 0, 1'b1) && word_matches(1, 41, WORD_ACCEPTED, 10, 0, 1'b1);
    tb_check(shown, "ten flags are all erased at k = 10 in pass 1");
    expect_clean("block clean after pass 1");
    all_shown &= shown;

    $display("[test] rows with exactly ten and with eleven flags in pass 3");
    send_flags_third_pass(id);
    shown = word_matches(3, FLAGS_ROW_TEN, WORD_ACCEPTED, 10, 0, 1'b1);
    shown &= erasure_count(3, FLAGS_ROW_ELEVEN) == int'(BUILD.row_parity) - 2;
    tb_check(shown, "pass 3 erases all ten flags, and eight of eleven");
    expect_clean("block clean after four passes");
    all_shown &= shown;

    $display("[test] rows with eleven flags in pass 1, one past");
    send_eleven_flags_first_pass(id);
    shown = erasure_count(1, 40) == int'(BUILD.row_parity) - 2 && erasure_count(1, 41) == int'(BUILD.row_parity) - 2;
    tb_check(shown, "pass 1 erases eight of eleven flags");
    expect_clean("block clean after the column pass");
    all_shown &= shown;

    $display("[test] column at 2e + f = 16");
    send_column_capacity(10, id);
    shown = word_matches(2, CAPACITY_COL, WORD_ACCEPTED, 10, 3, 1'b1);
    tb_check(shown, "column at 2e + f = 16 corrected");
    expect_clean("block clean after pass 2");
    all_shown &= shown;

    $display("[test] column at 2e + f = 17, one past");
    send_column_capacity(11, id);
    shown = word_matches(2, CAPACITY_COL, WORD_FAILED, 11, -1, 1'b1);
    tb_check(shown, "column at 2e + f = 17 not accepted");
    all_shown &= shown;

    // Keep pass 2 under FAILED, so that the twenty-one failed rows leave it errors only
    $display("[test] lost row with scattered errors that only pass 3 clears");
    corner_policy[1] = POLICY_FAILED;
    send_lost_row_block(4, id);
    expect_pass(4, 0, 1, "pass 4 erases the lost row and clears its mark");
    expect_clean("block clean after four passes");
    weighted_corners_all();

    $display("[test] errors in parity bytes");
    test_parity_errors();

    // Draw the block again where pass 1 takes six errors of a row for a wrong codeword
    $display("[test] seventeen failed rows");
    commit_policies(4, POLICY_FLAGS, POLICY_FAILED, POLICY_FAILED);
    for (int tries = 0; tries < 4; tries++) begin
      id = tb_block_new();
      for (int row = 0; row < 9; row++) tb_block_row_errors(id, 10 + 20 * row, 3, 11, 15, 0);
      for (int row = 0; row < 8; row++) tb_block_row_errors(id, 15 + 20 * row, 4 + row, 6, 15, 0);
      void'(tb_trace_block(id));
      if (tb_trace_pass_failures(1) == 17) break;
    end
    weighted_send(id, 4);
    $display("[case] pass 1: %0d failed, pass 2: erasure list %0d", tb_trace_pass_failures(1), tb_trace_erasure_list(2));
    shown = tb_trace_pass_failures(1) == 17 && tb_trace_erasure_list(2) == int'(BUILD.col_parity) - 2;
    tb_check(shown, "seventeen failed rows give fourteen erasures in pass 2");
    all_shown &= shown && weighted_block_ok && tb_failed() == failures;
    if (all_shown) note_weighted_case(CASE_WEIGHTED_CORNERS, $sformatf("corner cases under WEIGHTED from engine %0d",
                                                                        round));
  end
  weighted_end();
endtask

// Mixed policies over twelve passes

task automatic test_weighted_mixed_policies_twelve_passes();
  int policies[12] = '{POLICY_WEIGHTED, POLICY_WEIGHTED, POLICY_FLAGS, POLICY_FAILED, POLICY_WEIGHTED, POLICY_NONE,
                       POLICY_FAILED, POLICY_WEIGHTED, POLICY_NONE, POLICY_WEIGHTED, POLICY_WEIGHTED, POLICY_FAILED};
  int ids[6];
  int engines_seen[2] = '{0, 0};
  int late_work;
  bit shown;
  $display("[test] twelve passes of mixed policies at cutoff 3, k = 8, F = 12");
  if (int'(max_passes(BUILD)) < 12) begin
    tb_check(0, "the build takes twelve passes");
    return;
  end
  weighted_config(12, POLICY_WEIGHTED, POLICY_WEIGHTED, POLICY_FLAGS, POLICY_FAILED, 3, 8, 12);
  foreach (policies[pass]) tb_cfg_policy(pass + 1, policies[pass]);
  commit_config();
  check_confidence("with twelve mixed policies");
  weighted_mark();
  late_work = 0;
  foreach (ids[index]) begin
    ids[index] = tb_block_new();
    tb_block_errors(ids[index], 2500 + 300 * index, 30);
    place_failed_rows(ids[index], 3 + index, 20, 9);
  end
  foreach (ids[index]) begin
    send(ids[index], 0, 64);
    $display("[test] block %0d of %0d sent at %0d", index + 1, $size(ids), now);
  end
  wait_records(longint'(latency_of(12)) + 2 * BLOCK_PERIOD);
  foreach (ids[index]) begin
    if (tb_block_model(ids[index], MODEL_ENGINE) >= 0) engines_seen[tb_block_model(ids[index], MODEL_ENGINE)]++;
    void'(tb_trace_block(ids[index]));
    for (int pass = 5; pass <= 12; pass++) late_work += tb_trace_pass_failures(pass - 1) > 0;
  end
  $display("[case] blocks on engine 0: %0d, on engine 1: %0d, passes 5 to 12 entered with failures: %0d",
           engines_seen[0], engines_seen[1], late_work);
  shown = weighted_invariants_checked(12) && tb_failed() == weighted_failures && late_work > 0;
  shown &= engines_seen[0] > 0 && (BUILD.engines < 2 || engines_seen[1] > 0);
  tb_check(shown, "every block decoded on both engines at twelve passes, as the model predicts");
  if (shown) weighted_invariants_shown++;
  if (shown) note_weighted_case(CASE_WEIGHTED_MIXED_POLICIES, "twelve passes of mixed policies on both engines");
  weighted_end();
endtask

// Reset in mid-block in weighted mode, and CONFIDENCE written in the first cycle after it

task automatic test_weighted_reset_mid_block();
  int id;
  int next;
  int value;
  int written;
  bit shown;
  $display("[test] reset in mid-block at cutoff 5, k = 8, F = 12, with the next stream's header arriving");
  weighted_config(2, POLICY_WEIGHTED, POLICY_WEIGHTED, POLICY_FAILED, POLICY_FAILED, 5, 8, 12, 2);
  id = tb_block_new();
  tb_block_errors(id, 800, 20);
  next = tb_block_new();
  tb_block_errors(next, 800, 20);
  written = 32'h000f_0906;
  fork
    send(id, 0, 64);
    begin
      idle(64 + 20_000);
      demod.send_header(header_for(1, 7777));
      idle(100);
      tb_check(demod.in_block, "a block is open when reset is asserted");
      tb_check(demod.last_header > demod.last_arrival, "the next block's header arrived before the reset");
      reset_assert();
      idle(2);
      demod.hold_header(header_for(1, next));
      idle(3);
      tb_model_reset();
      reset_release();
      idle(1);
      @(negedge clk);
      fork
        apb.write(tb_reg(REG_CONFIDENCE, 0, 0), written);
        demod.wait_header_taken();
      join
    end
  join
  $display("[test] first cycle: CONFIDENCE written in setup cycle %0d, header taken at %0d", apb.last_setup,
           demod.last_header);
  shown = apb.last_setup == 0 && demod.last_header == 0;
  tb_check(shown, "CONFIDENCE written and the header taken in the first cycle after reset");
  reg_read(REG_CONFIDENCE, 0, 0, value);
  tb_check(value == written, "the write in the first cycle reached the shadow CONFIDENCE");
  shown &= value == written;
  check_confidence("after reset");

  // Decode the next stream's block at the settings before the reset
  weighted_config(2, POLICY_WEIGHTED, POLICY_WEIGHTED, POLICY_FAILED, POLICY_FAILED, 5, 8, 12, 2);
  weighted_mark();
  idle(CLEAR_CYCLES + 20);
  demod.send_block(next);
  wait_records(longint'(latency_of(2)) + 20_000);
  shown &= tb_block_record(next, RECORD_ORDER) > 0 && tb_failed() == weighted_failures && weighted_invariants_checked(2);
  tb_check(shown, "the block after the reset is decoded at the weighted settings");
  if (shown) weighted_invariants_shown++;
  if (shown) note_weighted_case(CASE_WEIGHTED_RESET, "reset in mid-block in weighted mode, access in the first cycle");
  check_producers(2);
  weighted_end();
endtask

// Commits that CONFIDENCE must refuse

task automatic test_weighted_commit_refuses_confidence();
  int cutoffs[7] = '{9, 15, 0, 0, 0, 0, 9};
  int row_limits[7] = '{10, 10, 11, 31, 10, 10, 11};
  int col_limits[7] = '{16, 16, 16, 16, 17, 31, 17};
  int value;
  bit shown;
  $display("[test] commits with a cutoff above 8 or a limit above the parity count");
  weighted_config(1, POLICY_WEIGHTED, POLICY_FAILED, POLICY_FAILED, POLICY_FAILED, 4, 6, 12);
  shown = 1'b1;
  foreach (cutoffs[index]) begin
    tb_cfg_confidence(cutoffs[index], row_limits[index], col_limits[index]);
    refused_commit($sformatf("cutoff %0d, k = %0d, F = %0d", cutoffs[index], row_limits[index], col_limits[index]));
    reg_read(REG_COMMIT_STATUS, 0, 0, value);
    shown &= value[COMMIT_STATUS_CONFIDENCE];
    check_confidence("after a refused commit");
    reg_read(REG_CONFIDENCE, 0, 0, value);
    tb_check(value == tb_cfg_confidence_value(), "the refused value stays in the shadow CONFIDENCE");
  end

  $display("[test] a refused pass count and cutoff together");
  tb_cfg_passes(0);
  tb_cfg_confidence(12, LIMIT_BUILD, LIMIT_BUILD);
  refused_commit("zero passes and cutoff 12");
  reg_read(REG_COMMIT_STATUS, 0, 0, value);
  shown &= value[COMMIT_STATUS_CONFIDENCE] && value[COMMIT_STATUS_PASSES];
  tb_check(shown, "COMMIT_STATUS gives the CONFIDENCE cause of every refusal");

  $display("[test] the largest and the smallest settings are taken");
  weighted_config(2, POLICY_WEIGHTED, POLICY_WEIGHTED, POLICY_FAILED, POLICY_FAILED, 8, LIMIT_BUILD, LIMIT_BUILD);
  reg_read(REG_COMMIT_STATUS, 0, 0, value);
  tb_check(value == 0, "cutoff 8 with the parity counts as limits is taken");
  weighted_config(2, POLICY_WEIGHTED, POLICY_WEIGHTED, POLICY_FAILED, POLICY_FAILED, 0, 0, 0);
  reg_read(REG_COMMIT_STATUS, 0, 0, value);
  tb_check(value == 0, "cutoff 0 with limits of zero is taken");
  weighted_mark();
  begin
    int id;
    id = tb_block_new();
    tb_block_errors(id, 600, 20);
    send(id, 0, 64);
    wait_records(longint'(latency_of(2)) + 20_000);
  end
  shown &= tb_failed() == weighted_failures && weighted_invariants_checked(2);
  if (shown) weighted_invariants_shown++;
  if (shown) note_weighted_case(CASE_WEIGHTED_COMMIT_REFUSED, "COMMIT_STATUS.CONFIDENCE for every refused setting");
  weighted_end();
endtask

// The small geometry

task automatic test_weighted_small_geometry(input int blocks);
  int cutoffs[4] = '{0, 3, 8, 2};
  int row_limits[4];
  int col_limits[4];
  int engines_seen[2] = '{0, 0};
  bit shown;
  $display("[test] WEIGHTED in every pass, %0d blocks, cutoffs and limits at this build's ends", blocks);
  row_limits = '{LIMIT_BUILD, int'(BUILD.row_parity) - 1, LIMIT_BUILD, 0};
  col_limits = '{LIMIT_BUILD, int'(BUILD.col_parity) - 1, LIMIT_BUILD, 0};
  weighted_config(4, POLICY_WEIGHTED, POLICY_WEIGHTED, POLICY_WEIGHTED, POLICY_WEIGHTED, 0, LIMIT_BUILD, LIMIT_BUILD);
  tb_cfg_confidence(0, int'(BUILD.row_parity) + 1, LIMIT_BUILD);
  refused_commit("row limit above this build's row parity");
  tb_cfg_confidence(0, LIMIT_BUILD, int'(BUILD.col_parity) + 1);
  refused_commit("column limit above this build's column parity");

  weighted_mark();
  for (int index = 0; index < blocks; index++) begin
    int id;
    int setting = index % 4;
    weighted_config(4, POLICY_WEIGHTED, POLICY_WEIGHTED, POLICY_WEIGHTED, POLICY_WEIGHTED, cutoffs[setting],
                    row_limits[setting], col_limits[setting]);
    id = tb_block_new();
    tb_block_errors(id, scaled(600 + $urandom_range(1200)), 30);
    $display("[test] block %0d of %0d at cutoff %0d, k = %0d, F = %0d", index + 1, blocks, cutoffs[setting],
             row_limits[setting], col_limits[setting]);
    send(id, 0, 64);
    wait_records(longint'(latency_of(4)) + 20_000);
    if (tb_block_model(id, MODEL_ENGINE) >= 0) engines_seen[tb_block_model(id, MODEL_ENGINE)]++;
  end
  shown = weighted_invariants_checked(4) && tb_failed() == weighted_failures;
  shown &= engines_seen[0] > 0 && (BUILD.engines < 2 || engines_seen[1] > 0);
  $display("[case] blocks on engine 0: %0d, on engine 1: %0d", engines_seen[0], engines_seen[1]);
  tb_check(shown, "every block decoded as the model predicts, on both engines");
  if (shown) weighted_invariants_shown++;
  if (shown) note_weighted_case(CASE_WEIGHTED_SMALL, $sformatf("%0d blocks at a %0d x %0d geometry", blocks, ROWS, COLS));
  weighted_end();
endtask

task automatic run_weighted_test(input string test, output bit found);
  int blocks;
  if (!$value$plusargs("blocks=%d", blocks)) blocks = 6;
  found = 1'b1;
  case (test)
    "weighted_row_limit_leaves_parity": test_weighted_row_limit_leaves_parity();
    "weighted_column_limit_leaves_parity": test_weighted_column_limit_leaves_parity();
    "weighted_column_pass_takes_highest_scores": test_weighted_column_pass_takes_highest_scores();
    "weighted_commit_back_to_back_records": test_weighted_commit_back_to_back_records();
    "weighted_row_list_overflow_with_ties": test_weighted_row_list_overflow_with_ties();
    "weighted_row_at_capacity_and_one_past": test_weighted_row_at_capacity_and_one_past();
    "weighted_cutoff_and_limit_ends": test_weighted_cutoff_and_limit_ends();
    "weighted_lost_row_ranks_first": test_weighted_lost_row_ranks_first();
    "weighted_many_failed_rows": test_weighted_many_failed_rows();
    "weighted_corner_cases": test_weighted_corner_cases();
    "weighted_mixed_policies_twelve_passes": test_weighted_mixed_policies_twelve_passes();
    "weighted_reset_mid_block": test_weighted_reset_mid_block();
    "weighted_commit_refuses_confidence": test_weighted_commit_refuses_confidence();
    "weighted_small_geometry": test_weighted_small_geometry(blocks * 2);
    default: found = 1'b0;
  endcase
endtask

// Memory protection tests, included in the top-level testbench

/* verilator coverage_off */

localparam int unsigned CODE_BITS = 137;
localparam int unsigned UPSET_BLOCKS = 40;
localparam int UPSET_CONSUMER_GAP = 3000;

// Injection cases, one block each
typedef enum int {
  FLIP_DATA_SINGLE,
  FLIP_DATA_DOUBLE,
  FLIP_CHECK_SINGLE,
  FLIP_CHECK_DOUBLE,
  FLIP_DATA_AND_CHECK,
  FLIP_PARITY_SINGLE,
  FLIP_PARITY_DOUBLE,
  FLIP_TWO_FIXES,
  FLIP_ROW_BOUNDARY,
  FLIP_MISSING_ROW,
  FLIP_SKIPPED_ROW
} flip_case_e;

function automatic int buffer_word(input int row, input int col);
  return (row * int'(BUILD.cols) + col) / int'(WORD_BYTES);
endfunction

function automatic string flip_case_name(input flip_case_e which);
  case (which)
    FLIP_DATA_SINGLE: return "one data bit of a data word";
    FLIP_DATA_DOUBLE: return "two data bits of a data word";
    FLIP_CHECK_SINGLE: return "one check bit of a data word";
    FLIP_CHECK_DOUBLE: return "two check bits of a data word";
    FLIP_DATA_AND_CHECK: return "a data bit and a check bit of a data word";
    FLIP_PARITY_SINGLE: return "one data bit of a parity-row word";
    FLIP_PARITY_DOUBLE: return "two data bits of a parity-row word";
    FLIP_TWO_FIXES: return "one data bit of a word that two fixes of row 8 hit";
    FLIP_ROW_BOUNDARY: return "two data bits of word 11, fixed last by row 0 and first by row 1";
    FLIP_MISSING_ROW: return "one data bit of a word of missing row 205";
    default: return "two data bits of a word of row 101, skipped by a missing mark";
  endcase
endfunction

// Fail 17 rows in pass 1, so the errors-only column pass fixes columns 20 to 70 and fails columns 2, 5
// and 178, and pass 3 fixes those three with erasures. Row 0 ends and row 1 starts its pass-3 fixes in
// word 11, and both fixes of row 8 in columns 2 and 5 lie in word 91.
task automatic memory_fix_pattern(input int id);
  int rows[17];
  rows[0] = 0;
  rows[1] = 1;
  rows[2] = 8;
  for (int index = 3; index < 17; index++) rows[index] = 20 + 10 * (index - 3);
  foreach (rows[index]) begin
    tb_block_row_errors(id, rows[index], 2, 2, 3, 0);
    tb_block_row_errors(id, rows[index], 178, 1, 1, 0);
    tb_block_row_errors(id, rows[index], 20 + 3 * index, 3, 1, 0);
  end
endtask

// Program INJECT for a case and make its block
task automatic memory_case_block(input flip_case_e which, output int id, output int word);
  int bit_a;
  int bit_b;
  id = tb_block_new();
  memory_fix_pattern(id);
  case (which)
    FLIP_DATA_SINGLE: begin
      word = buffer_word(20, 40);
      bit_a = 37;
      bit_b = 255;
    end
    FLIP_DATA_DOUBLE: begin
      word = buffer_word(20, 40);
      bit_a = 3;
      bit_b = 70;
    end
    FLIP_CHECK_SINGLE: begin
      word = buffer_word(20, 40);
      bit_a = 130;
      bit_b = 130;
    end
    FLIP_CHECK_DOUBLE: begin
      word = buffer_word(20, 40);
      bit_a = 131;
      bit_b = 136;
    end
    FLIP_DATA_AND_CHECK: begin
      word = buffer_word(20, 40);
      bit_a = 60;
      bit_b = 133;
    end
    FLIP_PARITY_SINGLE: begin
      word = buffer_word(200, 50);
      bit_a = 90;
      bit_b = 90;
    end
    FLIP_PARITY_DOUBLE: begin
      word = buffer_word(200, 50);
      bit_a = 12;
      bit_b = 101;
    end
    FLIP_TWO_FIXES: begin
      word = buffer_word(8, 2);
      bit_a = 21;
      bit_b = 21;
    end
    FLIP_ROW_BOUNDARY: begin
      word = buffer_word(0, 178);
      bit_a = 3;
      bit_b = 70;
    end
    FLIP_MISSING_ROW: begin
      word = buffer_word(205, 20);
      bit_a = 44;
      bit_b = 44;
      tb_block_truncate(id, tb_index(201, 0));
    end
    default: begin
      word = buffer_word(101, 20);
      bit_a = 5;
      bit_b = 120;
      tb_block_mark(id, tb_index(101, 0), 0);
    end
  endcase
  tb_cfg_inject(1, word, bit_a, bit_b);
endtask

// Counts that follow from the spec alone, where the case allows: a flip that no read finds counts
// nothing, and at one pass the drain reads a word inside one data row once, or every word once in raw
// mode. Returns 0 where only the model can tell.
function automatic bit memory_counts_known(input flip_case_e which, input int passes, input bit raw,
                                           output int corrected, output int uncorrectable);
  corrected = 0;
  uncorrectable = 0;
  case (which)
    FLIP_MISSING_ROW, FLIP_SKIPPED_ROW: return 1'b1;
    FLIP_PARITY_SINGLE: begin
      if (raw && passes != 1) return 1'b0;
      corrected = raw ? 1 : 0;
      return 1'b1;
    end
    FLIP_PARITY_DOUBLE: begin
      if (raw && passes != 1) return 1'b0;
      uncorrectable = raw ? 1 : 0;
      return 1'b1;
    end
    FLIP_DATA_SINGLE, FLIP_CHECK_SINGLE: begin
      corrected = 1;
      return passes == 1;
    end
    FLIP_DATA_DOUBLE, FLIP_CHECK_DOUBLE, FLIP_DATA_AND_CHECK: begin
      uncorrectable = 1;
      return passes == 1;
    end
    default: return 1'b0;
  endcase
endfunction

function automatic string mode_name(input bit raw);
  string name;
  name = raw ? "raw" : "corrected";
  return name;
endfunction

function automatic string invariants_state(input int id);
  string state;
  state = tb_block_memory(id, 2) != 0 ? "off" : "on";
  return state;
endfunction

// A stored word with two flips, one of them in data, turns the invariants off whether or not it is read
function automatic bit invariants_expected_off(input flip_case_e which);
  return which inside {FLIP_DATA_DOUBLE, FLIP_DATA_AND_CHECK, FLIP_PARITY_DOUBLE, FLIP_ROW_BOUNDARY};
endfunction

// Print the model's view of a block and check it against what the spec alone gives
task automatic memory_case_check(input flip_case_e which, input int id, input int passes, input bit raw);
  int corrected;
  int uncorrectable;
  int model_corrected;
  int model_uncorrectable;
  idle(3);
  model_corrected = tb_block_memory(id, 0);
  model_uncorrectable = tb_block_memory(id, 1);
  $display("[case] block %0d, %s, %0d passes %s: model reads corrected %0d, uncorrectable %0d, invariants %s", id,
           flip_case_name(which), passes, mode_name(raw), model_corrected, model_uncorrectable,
           invariants_state(id));
  if (memory_counts_known(which, passes, raw, corrected, uncorrectable)) begin
    if (model_corrected != corrected || model_uncorrectable != uncorrectable) begin
      $display("ERROR [case] block %0d: the spec gives corrected %0d, uncorrectable %0d", id, corrected, uncorrectable);
    end
    tb_check(model_corrected == corrected && model_uncorrectable == uncorrectable,
             {"memory counts of ", flip_case_name(which)});
  end else begin
    tb_check(model_corrected + model_uncorrectable > 0, {"the flip is read: ", flip_case_name(which)});
  end
  tb_check((tb_block_memory(id, 2) != 0) == invariants_expected_off(which),
           {"the model turns the invariants off exactly for a stored double flip with a data bit: ",
            flip_case_name(which)});
endtask

// Check the two interrupt causes against the model's counters
task automatic check_memory_causes();
  int value;
  longint corrected;
  longint uncorrectable;
  corrected = tb_reg_expected(REG_COUNT_MEMORY_CORRECTED, 0, 0);
  uncorrectable = tb_reg_expected(REG_COUNT_MEMORY_UNCORRECTABLE, 0, 0);
  reg_read(REG_INT_STATUS, 0, 0, value);
  $display("[test] INT_STATUS %h, model counters corrected %0d, uncorrectable %0d", value, corrected, uncorrectable);
  tb_check(value[INT_MEMORY_CORRECTED] == (corrected > 0), "MEMORY_CORRECTED raised exactly when the model adds a count");
  tb_check(value[INT_MEMORY_UNCORRECTABLE] == (uncorrectable > 0),
           "MEMORY_UNCORRECTABLE raised exactly when the model adds a count");

`ifndef DND_GATE_LEVEL
  // Every block is done, so the reads seen at the pool's ports must add up to the model's counters.
  // The netlist has no pool ports to watch.
  $display("[test] reads seen at the buffer ports: %0d corrected, %0d uncorrectable", reads_corrected_seen,
           reads_uncorrectable_seen);
  tb_check(longint'(reads_corrected_seen) == corrected && longint'(reads_uncorrectable_seen) == uncorrectable,
           "reads classified at the buffer ports match the model's counters");
`endif
endtask

// Each case captures its own INJECT at its first beat and is sent straight after the commit
task automatic test_memory_injection(input bit raw, input flip_case_e cases[], input int passes[]);
  int most;
  most = 1;
  foreach (passes[index]) if (passes[index] > most) most = passes[index];
  $display("[test] injection through INJECT, %s mode: %0d blocks", mode_name(raw), cases.size());
  tb_check(sustained_passes() >= most, $sformatf("%0d passes sustained, so the blocks need no gaps", most));
  default_config(1, 1);
  foreach (cases[index]) begin
    int id;
    int word;
    memory_case_block(cases[index], id, word);
    tb_cfg_raw(raw);
    tb_cfg_passes(passes[index]);
    commit_config();
    $display("[test] block %0d: %s (word %0d, INJECT %h), %0d passes", id, flip_case_name(cases[index]), word,
             tb_cfg_inject_value(), passes[index]);

    // Give a cut block room, so the block ahead completes before its tlast
    send(id, 0, cases[index] == FLIP_MISSING_ROW ? latency_of(most) : 64);
    memory_case_check(cases[index], id, passes[index], raw);
  end
  wait_records(longint'(latency_of(most)) + 2 * BLOCK_PERIOD);
  check_counters();
  check_memory_causes();
  tb_cfg_inject(0, 0, 0, 0);
  commit_config();
endtask

task automatic test_memory_injection_corrected();
  flip_case_e cases[] = '{FLIP_DATA_SINGLE, FLIP_DATA_DOUBLE, FLIP_CHECK_SINGLE, FLIP_CHECK_DOUBLE, FLIP_DATA_AND_CHECK,
                          FLIP_PARITY_SINGLE, FLIP_TWO_FIXES, FLIP_ROW_BOUNDARY, FLIP_MISSING_ROW, FLIP_SKIPPED_ROW};
  int passes[] = '{1, 4, 6, 1, 4, 6, 4, 6, 6, 1};
  test_memory_injection(1'b0, cases, passes);
endtask

task automatic test_memory_injection_raw();
  flip_case_e cases[] = '{FLIP_DATA_SINGLE, FLIP_DATA_DOUBLE, FLIP_CHECK_SINGLE, FLIP_CHECK_DOUBLE, FLIP_DATA_AND_CHECK,
                          FLIP_PARITY_SINGLE, FLIP_PARITY_DOUBLE, FLIP_TWO_FIXES, FLIP_ROW_BOUNDARY, FLIP_MISSING_ROW,
                          FLIP_SKIPPED_ROW};
  int passes[] = '{4, 6, 1, 6, 1, 4, 6, 6, 4, 1, 4};
  test_memory_injection(1'b1, cases, passes);
endtask

// No read finds this word in corrected mode, yet its two wrong data bits break the invariants
task automatic test_memory_double_flip_in_unread_parity_word();
  flip_case_e cases[] = '{FLIP_PARITY_DOUBLE};
  int passes[] = '{1};
  test_memory_injection(1'b0, cases, passes);
endtask

function automatic bit word_used(input int used[$], input int word);
  foreach (used[index]) if (used[index] == word) return 1'b1;
  return 1'b0;
endfunction

// Plan up to three upsets in distinct words of a block: single or double flips, half of them in
// words that the pass-2 column fixes read and the rest anywhere in the buffer
task automatic memory_upsets(input int id, input int fixed_rows[], input int fixed_cols[], input int words);
  int count;
  int used[$];
  count = $urandom_range(3);
  for (int index = 0; index < count; index++) begin
    int word;
    int bit_a;
    int bit_b;
    do begin
      if ($urandom_range(1) == 0) begin
        int pick;
        pick = $urandom_range(fixed_rows.size() - 1);
        word = buffer_word(fixed_rows[pick], fixed_cols[pick * 6 + $urandom_range(5)]);
      end else begin
        word = $urandom_range(words - 1);
      end
    end while (word_used(used, word));
    used.push_back(word);
    bit_a = $urandom_range(CODE_BITS - 1);
    tb_block_upset(id, word, bit_a);
    if ($urandom_range(1) == 0) begin
      do bit_b = $urandom_range(CODE_BITS - 1); while (bit_b == bit_a);
      tb_block_upset(id, word, bit_b);
    end
  end
endtask

// Upsets written into the memory models between the ingest's writes and the decode
task automatic test_memory_upsets_back_to_back();
  int streams;
  int passes;
  int marked;
  int read_blocks;
  streams = int'(BUILD.streams);
  passes = sustained_passes();

  $display("[test] memory upsets: %0d blocks back to back at %0d passes over %0d streams, raw from block %0d",
           UPSET_BLOCKS, passes, streams, UPSET_BLOCKS / 2);
  memory.aw_stall_percent = 50;
  memory.w_stall_percent = 50;
  memory.b_delay_max = 256;
  default_config(streams, passes);
  timed_commits = 1'b1;
  consumer_random_start(streams, UPSET_CONSUMER_GAP);
  marked = 0;
  read_blocks = 0;
  for (int index = 0; index < int'(UPSET_BLOCKS); index++) begin
    int id;
    int fixed_rows[];
    int fixed_cols[];
    id = tb_block_new();
    tb_block_errors(id, scaled($urandom_range(300)), 20);

    // Rows of six errors fail pass 1, and the column pass reads their words
    fixed_rows = new[4];
    fixed_cols = new[4 * 6];
    foreach (fixed_rows[row]) begin
      fixed_rows[row] = $urandom_range(int'(BUILD.rows - BUILD.col_parity) - 1);
      for (int error = 0; error < 6; error++) fixed_cols[row * 6 + error] = (row * 40 + error * 5) % int'(BUILD.cols - BUILD.row_parity);
      tb_block_row_errors(id, fixed_rows[row], row * 40, 6, 5, 0);
    end
    memory_upsets(id, fixed_rows, fixed_cols, int'(buffer_words(BUILD)));

    // Switch to raw mode in mid-traffic, from the block after the commit's tlast
    if (index == int'(UPSET_BLOCKS) / 2 - 1) begin
      fork
        send(id, index % streams, 62);
        begin
          wait (demod.in_block);
          tb_cfg_raw(1);
          commit_config(1'b0, 40_000);
        end
      join
    end else begin
      send(id, index % streams, 62);
    end
    idle(3);
    marked += tb_block_memory(id, 2);
    read_blocks += tb_block_memory(id, 0) + tb_block_memory(id, 1) > 0;
    if ((index + 1) % 8 == 0) $display("[test] %0d of %0d blocks sent at %0d, %0d records checked", index + 1,
                                       UPSET_BLOCKS, now, tb_records());
  end
  wait_records(longint'(latency_of(passes)) + 4 * BLOCK_PERIOD);
  consumer_random_stop();
  timed_commits = 1'b0;
  $display("[result] upsets planned %0d, made %0d, %0d blocks with flips read, %0d with the invariants off",
           tb_upsets(0), tb_upsets(1), read_blocks, marked);
  tb_check(tb_upsets(0) > 0 && tb_upsets(1) == tb_upsets(0), "every planned upset made at its block's hand-off");
  tb_check(read_blocks > UPSET_BLOCKS / 4, "flips read in many blocks");
  tb_check(marked > 0, "some blocks read a data word with two flips");
  tb_check(tb_records() + tb_discards() == UPSET_BLOCKS, "every block left a checked record or was discarded");
  tb_check(tb_drops() == 0, "no drop record");
  check_counter_zero(REG_COUNT_NO_BUFFER, "no-buffer counter");
  check_counter_zero(REG_COUNT_NO_BANK, "no-bank counter");
  check_counter_zero(REG_COUNT_ENGINE_BUSY, "engine-busy counter");
  check_counter_zero(REG_COUNT_QUEUE_FULL, "queue-full counter");
  check_producers(streams);
  check_counters();
  check_memory_causes();
endtask

// Reset in mid-block with INJECT enabled, then INJECT read and a beat taken in the first cycle
task automatic test_memory_reset_with_injection();
  int first;
  int next;
  int later;
  int value;
  $display("[test] reset in mid-block with INJECT enabled");
  tb_cfg_inject(1, buffer_word(30, 50), 7, 7);
  default_config(1, 2);
  first = tb_block_new();
  next = tb_block_new();
  tb_block_truncate(next, 500);
  fork
    send(first, 0, 64);
    begin
      idle(64 + 20_000);
      reset_assert();
      idle(2);
      demod.hold_header(header_for(0, next));
      idle(3);
      tb_model_reset();
      reset_release();
    end
  join

  $display("[test] INJECT read and a data beat in the first cycle after reset");
  idle(1);
  @(negedge clk);
  fork
    apb.read(tb_reg(REG_INJECT, 0, 0), value);
    demod.send_block(next);
    demod.wait_header_taken();
  join
  $display("[test] first cycle: setup at %0d, beat at %0d, INJECT reads %h", apb.last_setup, demod.last_arrival, value);
  tb_check(apb.last_setup == 0, "register access set up in the first cycle");
  tb_check(demod.last_arrival == 0, "data beat taken in the first cycle");
  tb_check(value == 0, "INJECT reads zero after reset");
  idle(100);
  check_counter(REG_COUNT_DISABLED, "block in the first cycle discarded while disabled");

  $display("[test] one block with INJECT after the clear");
  tb_cfg_inject(1, buffer_word(30, 50), 7, 7);
  default_config(1, 2);
  reg_read(REG_INJECT, 0, 0, value);
  tb_check(value == tb_cfg_inject_value(), "INJECT reads back as written");
  idle(CLEAR_CYCLES + 20);
  later = tb_block_new();
  send(later, 0, 64);
  idle(3);
  $display("[case] block %0d: model reads corrected %0d, uncorrectable %0d", later, tb_block_memory(later, 0),
           tb_block_memory(later, 1));
  tb_check(tb_block_memory(later, 0) == 1 && tb_block_memory(later, 1) == 0,
           "a clean block reads its injected word once, in the drain");
  wait_records(longint'(latency_of(2)) + 20_000);
  check_counters();
  check_memory_causes();
endtask

task automatic memory_block_check(input int id, input string name);
  idle(3);
  $display("[case] block %0d, %s: model reads corrected %0d, uncorrectable %0d, invariants %s", id, name,
           tb_block_memory(id, 0), tb_block_memory(id, 1), invariants_state(id));
  tb_check(tb_block_memory(id, 0) > 0 && tb_block_memory(id, 1) > 0, {"flips read in both classes: ", name});
endtask

// One injected and two upset words at two passes, then a raw block, in any build
task automatic test_memory_flip_smoke();
  int id;
  int cols;
  cols = int'(BUILD.cols);
  $display("[test] memory flips: INJECT and upsets in a corrected and a raw block");
  tb_cfg_inject(1, buffer_word(1, 3), 9, 9);
  default_config(1, 2);
  id = tb_block_new();
  tb_block_row_errors(id, 2, 0, int'(BUILD.row_parity) / 2 + 1, 2, 0);
  tb_block_upset(id, buffer_word(2, 4), 11);
  tb_block_upset(id, buffer_word(2, 4), 100);
  tb_block_upset(id, buffer_word(3, cols / 2), 132);
  send(id, 0, 64);
  memory_block_check(id, "INJECT one data bit, upsets of two data bits in a word that pass 2 fixes and one check bit");

  tb_cfg_inject(1, buffer_word(4, 3), 129, 134);
  tb_cfg_raw(1);
  commit_config();
  id = tb_block_new();
  tb_block_upset(id, buffer_word(5, 3), 64);
  send(id, 0, 64);
  memory_block_check(id, "raw, INJECT two check bits, upset of one data bit");
  wait_records(longint'(latency_of(2)) + 2 * BLOCK_PERIOD);
  tb_check(tb_upsets(1) == tb_upsets(0), "every planned upset made at its block's hand-off");
  check_counters();
  check_memory_causes();
endtask

task automatic run_memory_test(input string test, output bit found);
  found = 1'b1;
  case (test)
    "memory_injection_corrected": test_memory_injection_corrected();
    "memory_injection_raw": test_memory_injection_raw();
    "memory_double_flip_in_unread_parity_word": test_memory_double_flip_in_unread_parity_word();
    "memory_upsets_back_to_back": test_memory_upsets_back_to_back();
    "memory_reset_with_injection": test_memory_reset_with_injection();
    "memory_flip_smoke": test_memory_flip_smoke();
    default: found = 1'b0;
  endcase
endtask

// Block boundaries, the last row and ring changes

/* verilator coverage_off */

// Blocks sent back to back, with their first and last cycles worked out before they are queued
int train_ids[$];
int train_streams[$];
longint train_arrival[$];
longint train_tlast[$];
bit train_planned = 1'b0;

task automatic wait_until(input longint cycle);
  while (now < cycle) @(negedge clk);
endtask

task automatic train_add(input int id, input int stream);
  train_ids.push_back(id);
  train_streams.push_back(stream);
endtask

task automatic train_clear();
  train_ids.delete();
  train_streams.delete();
  train_arrival.delete();
  train_tlast.delete();
  train_planned = 1'b0;
endtask

// Queue the whole train at once, so each first beat follows the previous tlast in the next cycle. Each
// header is presented in the first-beat cycle of its own block, because earlier it would be a candidate
// of the block before.
task automatic send_train();
  longint cycle;
  int sent;
  idle(64);
  demod.send_header(header_for(train_streams[0], train_ids[0]));
  idle(4);
  sent = demod.blocks_sent;

  // Plan the cycles
  @(negedge clk);
  cycle = now + 1;
  foreach (train_ids[index]) begin
    train_arrival.push_back(cycle);
    cycle += longint'(tb_block_beats(train_ids[index]));
    train_tlast.push_back(cycle - 1);
  end
  train_planned = 1'b1;
  foreach (train_ids[index]) demod.queue_block(train_ids[index]);
  $display("[test] train of %0d blocks from cycle %0d to %0d", train_ids.size(), train_arrival[0],
           train_tlast[train_tlast.size()-1]);

  // Present the headers
  for (int index = 1; index < train_ids.size(); index++) begin
    wait_until(train_arrival[index] - 1);
    if (index == 1) demod.largest_gap = -1;
    demod.hold_header(header_for(train_streams[index], train_ids[index]));
  end
  wait (demod.blocks_sent == sent + train_ids.size());
  @(negedge clk);
  $display("[test] train sent, last tlast in cycle %0d, largest gap %0d cycles", demod.last_tlast,
           demod.largest_gap);
  tb_check(demod.largest_gap == 0, "every block of the train started in the cycle after the previous tlast");
  tb_check(demod.last_tlast == train_tlast[train_tlast.size()-1], "the train took the cycles planned for it");
endtask

task automatic check_active(input string name);
  int value;
  int expected;
  reg_read(REG_ACTIVE_CTRL, 0, 0, value);
  expected = int'(tb_reg_expected(REG_ACTIVE_CTRL, 0, 0));
  if (value != expected) $display("ERROR ACTIVE_CTRL reads %h, model %h: %s", value, expected, name);
  tb_check(value == expected, {name, ": ACTIVE_CTRL"});
  reg_read(REG_ACTIVE_POLICY, 0, 0, value);
  expected = int'(tb_reg_expected(REG_ACTIVE_POLICY, 0, 0));
  if (value != expected) $display("ERROR ACTIVE_POLICY reads %h, model %h: %s", value, expected, name);
  tb_check(value == expected, {name, ": ACTIVE_POLICY"});
endtask

// Commit the shadow copy and poll COMMIT until it reads zero. The effect cycle must be the one given, or
// the access cycle where none is given. An access cycle of zero or more places the COMMIT write there.
task automatic boundary_commit(input string name, input longint expected_effect = -1, input longint access_cycle = -1);
  int address;
  int data;
  int value;
  int effects_before;
  longint access;
  longint setup;
  longint last_one;
  longint first_zero;
  longint start;

  // Write the shadow copy, then COMMIT
  effects_before = commits_timed;
  for (int index = 0; index < tb_cfg_write_count(); index++) begin
    tb_cfg_write(index, address, data);
    apb.write(address, data);
  end
  if (access_cycle >= 0) apb.write_in_cycle(tb_reg(REG_COMMIT, 0, 0), 1, access_cycle);
  else apb.write(tb_reg(REG_COMMIT, 0, 0), 1);
  access = apb.last_setup + 1;
  if (expected_effect < 0) expected_effect = access;
  $display("[test] %s: COMMIT access phase in cycle %0d, due to take effect at the end of cycle %0d", name, access,
           expected_effect);
  if (access_cycle >= 0) tb_check(access == access_cycle, {name, ": COMMIT written in the planned cycle"});

  // Poll COMMIT
  last_one = -1;
  first_zero = -1;
  start = now;
  do begin
    reg_read(REG_COMMIT, 0, 0, value);
    setup = apb.last_setup;
    if (value[0]) begin
      last_one = setup;
      idle(40);
    end else begin
      first_zero = setup;
    end
  end while (value[0] && now - start < 3 * BLOCK_PERIOD);
  tb_check(!value[0], {name, ": COMMIT reads zero afterwards"});
  tb_check(commits_timed == effects_before + 1, {name, ": the testbench saw the commit take effect"});
  $display("[test] %s: took effect at the end of cycle %0d (tlast %0d), COMMIT read one last at %0d and zero at %0d",
           name, commit_effect, commit_at_tlast, last_one, first_zero);
  tb_check(commit_effect == expected_effect, {name, ": the stream gives the planned effect cycle"});
  tb_check(last_one <= commit_effect, {name, ": COMMIT reads one until the commit takes effect"});
  tb_check(first_zero > commit_effect, {name, ": COMMIT reads zero from the cycle after"});

  // Compare the outcome with the model
  reg_read(REG_COMMIT_STATUS, 0, 0, value);
  if (value != tb_commit_timed_status()) begin
    $display("ERROR COMMIT_STATUS reads %h, model %h: %s", value, tb_commit_timed_status(), name);
  end
  tb_check(value == tb_commit_timed_status(), {name, ": COMMIT_STATUS"});
  check_active(name);
endtask

// Pass count changed in mid-block, then a ring, each applying from the next block
task automatic test_commit_back_to_back();
  longint moved;
  $display("[test] commits requested in mid-block, ten blocks back to back over three streams");
  timed_commits = 1'b1;
  default_config(3, 2);
  train_clear();
  for (int index = 0; index < 10; index++) begin
    int id;
    id = tb_block_new();
    tb_block_errors(id, 300, 10);
    train_add(id, index % 3);
  end
  moved = ring_base(0) + 64'h0080_0000;

  fork
    send_train();
    begin
      wait (train_planned);
      wait_until(train_arrival[2] + 1_000);
      tb_cfg_passes(3);
      boundary_commit("two passes to three, requested in block 2", train_tlast[2]);
      wait_until(train_arrival[5] + 20_000);
      tb_cfg_ring(0, moved, 8, RING_STRIDE);
      boundary_commit("ring of stream 0 moved, requested in block 5", train_tlast[5]);
      check_ring_status(0, "ring change of stream 0 pending");
    end
  join

  wait_records(longint'(latency_of(3)) + 2 * BLOCK_PERIOD);
  check_ring_status(0, "ring change of stream 0 ended");
  tb_check(tb_ring_base(0) == moved, "blocks of stream 0 from block 6 on were written into the new ring");
  check_producers(3);
  check_counters();
endtask

// One-beat blocks at the boundaries. One that follows a decoded block is dropped because the engine is
// still busy, and the block after it finds no free syndrome bank.
task automatic test_commit_one_beat_block();
  int lengths[8] = '{0, 0, 1, 0, 1, 0, 1, 0};
  longint moved;
  $display("[test] commits at the boundaries of one-beat blocks sent back to back");
  timed_commits = 1'b1;
  default_config(3, 2);
  train_clear();
  foreach (lengths[index]) begin
    int id;
    id = tb_block_new();
    if (lengths[index] != 0) tb_block_truncate(id, lengths[index]);
    else tb_block_errors(id, 300, 10);
    train_add(id, index % 3);
  end
  moved = ring_base(1) + 64'h0080_0000;

  fork
    send_train();
    begin
      wait (train_planned);
      wait_until(train_arrival[1] + 1_000);
      tb_cfg_passes(3);
      boundary_commit("two passes to three, requested in block 1, one-beat block 2 next", train_tlast[1]);
      wait_until(train_arrival[3] + 1_000);
      tb_cfg_ring(1, moved, 8, RING_STRIDE);
      boundary_commit("ring of stream 1 moved, requested in block 3, one-beat block 4 next", train_tlast[3]);
      check_ring_status(1, "ring change of stream 1 pending");
      wait_until(train_tlast[6] - 400);
      tb_cfg_passes(2);
      boundary_commit("three passes to two, written in the cycle of one-beat block 6", train_tlast[6],
                      train_tlast[6]);
    end
  join

  wait_records(longint'(latency_of(3)) + 2 * BLOCK_PERIOD);
  check_ring_status(1, "ring change of stream 1 ended");
  tb_check(tb_ring_base(1) == moved, "blocks 4 and 7 of stream 1 were written into the new ring");
  $display("[case] %0d blocks dropped for a busy engine and %0d for want of a syndrome bank",
           tb_reg_expected(REG_COUNT_ENGINE_BUSY, 0, 0), tb_reg_expected(REG_COUNT_NO_BANK, 0, 0));
  tb_check(tb_reg_expected(REG_COUNT_ENGINE_BUSY, 0, 0) > 0, "a one-beat block at a boundary is dropped in the model");
  check_producers(3);
  check_counters();
endtask

// COMMIT written in the tlast cycle, with the next block in the following cycle
task automatic test_commit_in_last_beat();
  int streams[5] = '{0, 1, 2, 1, 0};
  longint moved;
  $display("[test] COMMIT written in the tlast cycle of blocks sent back to back");
  timed_commits = 1'b1;
  default_config(3, 2);
  train_clear();
  foreach (streams[index]) begin
    int id;
    id = tb_block_new();
    tb_block_errors(id, 300, 10);
    train_add(id, streams[index]);
  end
  moved = ring_base(0) + 64'h0080_0000;

  fork
    send_train();
    begin
      wait (train_planned);
      wait_until(train_tlast[1] - 400);
      tb_cfg_passes(4);
      boundary_commit("two passes to four, written in the tlast cycle of block 1", train_tlast[1], train_tlast[1]);
      wait_until(train_tlast[3] - 400);
      tb_cfg_ring(0, moved, 8, RING_STRIDE);
      boundary_commit("ring of stream 0 moved, written in the tlast cycle of block 3", train_tlast[3],
                      train_tlast[3]);
      check_ring_status(0, "ring change of stream 0 pending");
    end
  join

  wait_records(longint'(latency_of(4)) + 2 * BLOCK_PERIOD);
  check_ring_status(0, "ring change of stream 0 ended");
  tb_check(tb_ring_base(0) == moved, "block 4 was written into the new ring of stream 0");
  check_producers(3);
  check_counters();
endtask

// A refused drop record captures no ring change, so the idle stream can be given another ring
task automatic test_ring_change_after_refused_drop();
  longint ring_y;
  longint ring_z;
  int id;
  int rises;
  int started;
  $display("[test] ring change of an idle stream after its drop record was refused");
  timed_commits = 1'b1;
  default_config(3, 1);
  require_pending_field();
  clear_causes(1 << INT_RING_SWITCH);
  ring_y = ring_base(1) + 64'h0080_0000;
  ring_z = ring_base(1) + 64'h00c0_0000;

  $display("[test] streams 0 and 1 adopt their first rings");
  send(tb_block_new(), 1, 64);
  send(tb_block_new(), 0, 64);
  wait_records(longint'(latency_of(1)) + 20_000);
  check_ring_status(1, "stream 1 on its first ring, nothing pending");

  // Streams 0 and 2 share the load, so neither ring fills while the consumer writes catch up
  $display("[test] four blocks hold the buffers behind a stopped write channel, twelve drop records wait");
  memory.aw_stall_percent = 100;
  for (int index = 0; index < 4; index++) begin
    id = tb_block_new();
    tb_block_truncate(id, 400);
    send(id, 2 * (index % 2), 64);
  end
  for (int index = 0; index < 12; index++) begin
    id = tb_block_new();
    tb_block_truncate(id, 20);
    send(id, 2 * (index % 2), 64);
  end
  idle(20);
  check_counter(REG_COUNT_QUEUE_FULL, "queue-full counter with twelve drop records waiting");

  $display("[test] stream 1 changed to ring Y");
  tb_cfg_ring(1, ring_y, 4, RING_STRIDE);
  boundary_commit("change of stream 1 to ring Y");
  check_ring_status(1, "change to ring Y pending");

  $display("[test] block of stream 1 dropped, its drop record refused");
  id = tb_block_new();
  tb_block_truncate(id, 20);
  send(id, 1, 64);
  idle(20);
  tb_check(tb_reg_expected(REG_COUNT_QUEUE_FULL, 0, 0) == 1, "the model refuses the drop record of stream 1");
  check_counter(REG_COUNT_QUEUE_FULL, "queue-full counter after the drop of stream 1");
  check_ring_status(1, "change to ring Y still pending, not captured");

  $display("[test] stream 1 changed again, to ring Z, while idle");
  tb_cfg_ring(1, ring_z, 4, RING_STRIDE);
  tb_check(tb_commit_expected() == 0, "the model takes the second change");
  boundary_commit("change of stream 1 to ring Z");
  check_ring_status(1, "change to ring Z pending");

  $display("[test] write channel released");
  memory.aw_stall_percent = 0;
  wait_records(4 * BLOCK_PERIOD);
  check_ring_status(1, "change to ring Z pending with no block of stream 1 queued");

  $display("[test] next block of stream 1");
  rises = tb_switch_rises(1);
  id = tb_block_new();
  idle(64);
  demod.send_header(header_for(1, id));
  started = demod.blocks_started;
  fork
    demod.send_block(id);
    begin
      wait (demod.blocks_started > started);
      idle(10);
      check_ring_status(1, "RING_PENDING reads one after the first beat of the capturing block");
    end
  join
  wait_records(longint'(latency_of(1)) + 20_000);
  check_ring_status(1, "change to ring Z ended once the record landed");
  tb_check(tb_ring_base(1) == ring_z, "the block of stream 1 was written into ring Z");
  check_switch_cause(rises, "the switch to ring Z raised RING_SWITCH", 1);
  check_old_producer("OLD_PRODUCER holds the last index of the first ring", 1);
  check_producers(3);
  check_counters();
endtask

// Model framing of a block against the rules for the end of a block
task automatic expect_framing(input int id, input int over_length, input int rows_received, input int last_row_lost,
                              input string name);
  void'(tb_trace_block(id));
  $display("[case] %s: %0d beats, %0d lost rows, last row %s, over-length %0d, rows received %0d", name,
           tb_block_beats(id), tb_block_lost_rows(id), tb_trace_row_lost(int'(BUILD.rows) - 1) != 0 ? "lost" : "intact",
           tb_trace_over_length(), tb_trace_rows_received());
  tb_check(tb_trace_over_length() == over_length, {name, ": over-length flag in the model"});
  tb_check(tb_trace_rows_received() == rows_received, {name, ": rows received in the model"});
  if (last_row_lost >= 0) begin
    tb_check(tb_trace_row_lost(int'(BUILD.rows) - 1) == last_row_lost, {name, ": last row in the model"});
  end
endtask

task automatic finish_framing_test();
  wait_records(longint'(latency_of(4)) + 2 * BLOCK_PERIOD);
  check_counters();
  check_producers(1);
endtask

task automatic test_mark_on_last_beat();
  int id;
  $display("[test] full block with a row-start mark on its tlast beat");
  default_config(1, 4);
  id = exact_block();
  tb_block_errors(id, 100, 10);
  tb_block_mark(id, tb_block_beats(id) - 1, 1);
  tb_check(tb_block_beats(id) == int'(BUILD.rows * BUILD.cols), "the block has ROWS x COLS beats");
  expect_framing(id, 0, int'(BUILD.rows), 0, "mark on the tlast beat");
  tb_check(tb_block_lost_rows(id) == 0, "no row lost in the model");
  tb_check(tb_block_corrects(id, 4) != 0, "the model corrects the block");
  send(id, 0, 64);
  finish_framing_test();
endtask

task automatic test_false_mark_in_last_row();
  int id;
  $display("[test] false mark 150 bytes into the last row");
  default_config(1, 4);
  id = exact_block();
  tb_block_errors(id, 100, 10);
  tb_block_mark(id, tb_index(int'(BUILD.rows) - 1, 150), 1);
  expect_framing(id, 0, int'(BUILD.rows), 1, "false mark 150 bytes into the last row");
  tb_check(tb_block_lost_rows(id) == 1, "only the last row lost in the model");
  tb_check(tb_block_corrects(id, 4) != 0, "the model corrects the block");
  send(id, 0, 64);
  finish_framing_test();
endtask

task automatic test_one_beat_over_length();
  int id;
  $display("[test] block of ROWS x COLS + 1 beats");
  default_config(1, 4);
  id = tb_block_new();
  tb_block_errors(id, 100, 10);
  tb_block_extend(id, 1);
  tb_block_mark(id, tb_block_beats(id) - 1, 0);
  tb_check(tb_block_beats(id) == int'(BUILD.rows * BUILD.cols) + 1, "the block has ROWS x COLS + 1 beats");
  expect_framing(id, 1, int'(BUILD.rows), -1, "one beat over length");
  send(id, 0, 64);
  finish_framing_test();
  tb_check(tb_reg_expected(REG_COUNT_OVER_LENGTH, 0, 0) == 1, "the model counts the block over-length");
endtask

// Marks of the last seven rows removed, and a mark half a row into the last row
task automatic test_mark_past_last_row();
  int id;
  int last;
  $display("[test] mark that jumps past the last row");
  default_config(1, 4);
  last = int'(BUILD.rows) - 1;
  id = tb_block_new();
  tb_block_errors(id, 100, 10);
  for (int row = last - 6; row <= last; row++) tb_block_mark(id, tb_index(row, 0), 0);
  tb_block_mark(id, tb_index(last, int'(BUILD.cols) / 2), 1);
  expect_framing(id, 0, int'(BUILD.rows), 1, "mark past the last row");
  send(id, 0, 64);
  finish_framing_test();
  tb_check(tb_reg_expected(REG_COUNT_OVER_LENGTH, 0, 0) == 0, "the model does not count the block over-length");
endtask

// Row 60 holds one inserted byte, so the mark of row 61 comes 183 bytes after the mark of row 60
task automatic test_false_mark_before_inserted_byte();
  int id;
  $display("[test] false mark 181 bytes into row 60, one byte inserted in row 60");
  default_config(1, 4);
  id = exact_block();
  tb_block_insert(id, tb_index(60, 10));
  tb_block_mark(id, tb_index(60, 0) + 181, 1);
  tb_block_errors(id, 100, 10);
  void'(tb_trace_block(id));
  tb_check(tb_trace_row_lost(60) != 0 && tb_trace_row_lost(61) != 0, "rows 60 and 61 lost in the model");
  tb_check(tb_block_corrects(id, 4) != 0, "the model corrects the block");
  send_slipped(id, "false mark at A + 181, true mark at A + 183", 2, 2);
  finish_framing_test();
endtask

task automatic test_repeated_mark_with_inserted_byte();
  int id;
  $display("[test] start mark of row 60 repeated on the next byte, one byte inserted in row 60");
  default_config(1, 4);
  id = exact_block();
  tb_block_insert(id, tb_index(60, 10));
  tb_block_mark(id, tb_index(60, 1), 1);
  tb_block_errors(id, 100, 10);
  send_slipped(id, "marks at A, A + 1 and A + 183");
  finish_framing_test();
endtask

task automatic run_boundary_test(input string test, output bit found);
  found = 1'b1;
  case (test)
    "commit_back_to_back": test_commit_back_to_back();
    "commit_one_beat_block": test_commit_one_beat_block();
    "commit_in_last_beat": test_commit_in_last_beat();
    "ring_change_after_refused_drop": test_ring_change_after_refused_drop();
    "mark_on_last_beat": test_mark_on_last_beat();
    "false_mark_in_last_row": test_false_mark_in_last_row();
    "one_beat_over_length": test_one_beat_over_length();
    "mark_past_last_row": test_mark_past_last_row();
    "false_mark_before_inserted_byte": test_false_mark_before_inserted_byte();
    "repeated_mark_with_inserted_byte": test_repeated_mark_with_inserted_byte();
    default: found = 1'b0;
  endcase
endtask

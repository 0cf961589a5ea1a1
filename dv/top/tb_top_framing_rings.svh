// Framing and ring change cases, included in the top-level testbench

/* verilator coverage_off */

// Block whose data must come out exact
function automatic int exact_block();
  int id;
  id = tb_block_new();
  tb_block_exact(id);
  return id;
endfunction

// Check the framing cost of a slipped block in the model, then send it
task automatic send_slipped(input int id, input string name, input int min_lost = 1, input int max_lost = 2);
  int lost;
  lost = tb_block_lost_rows(id);
  $display("[test] %s: %0d lost rows in the model", name, lost);
  tb_check(lost >= min_lost && lost <= max_lost, $sformatf("%s costs %0d to %0d rows", name, min_lost, max_lost));
  send(id, 0, 64);
endtask

task automatic test_false_marks_early_in_row();
  int marks[5] = '{1, 2, 45, 46, 100};
  int id;
  $display("[test] false marks early in a row, slipped bytes, a cut row and a missing mark, four passes");
  default_config(1, 4);

  foreach (marks[index]) begin
    id = exact_block();
    tb_block_mark(id, tb_index(60, marks[index]), 1);
    tb_block_errors(id, 100, 10);
    send_slipped(id, $sformatf("false mark %0d bytes into row 60", marks[index]));
  end

  id = exact_block();
  tb_block_mark(id, tb_index(61, 1), 1);
  tb_block_errors(id, 100, 10);
  send_slipped(id, "mark on the first two bytes of row 61");

  id = exact_block();
  tb_block_mark(id, tb_index(62, 60), 1);
  tb_block_mark(id, tb_index(62, 61), 1);
  tb_block_errors(id, 100, 10);
  send_slipped(id, "false mark on bytes 60 and 61 of row 62");

  id = exact_block();
  tb_block_delete(id, tb_index(50, 100), int'(BUILD.cols) - 100);
  tb_block_errors(id, 100, 10);
  send_slipped(id, "row 50 cut to 100 bytes");

  id = exact_block();
  tb_block_insert(id, tb_index(50, 10));
  tb_block_errors(id, 100, 10);
  send_slipped(id, "byte inserted in row 50");

  id = exact_block();
  tb_block_delete(id, tb_index(50, 10), 1);
  tb_block_errors(id, 100, 10);
  send_slipped(id, "byte dropped from row 50");

  id = exact_block();
  tb_block_mark(id, tb_index(51, 0), 0);
  tb_block_errors(id, 100, 10);
  send_slipped(id, "mark of row 51 missing");

  wait_records(longint'(latency_of(4)) + 2 * BLOCK_PERIOD);
  check_counters();
  check_producers(1);
endtask

task automatic test_false_marks_late_in_row();
  int marks[5] = '{137, 150, 170, 180, 181};
  int rows[2] = '{1, 207};
  int id;
  $display("[test] false marks late in a row and start marks repeated on the byte before, four passes");
  default_config(1, 4);

  foreach (marks[index]) begin
    id = exact_block();
    tb_block_mark(id, tb_index(60, marks[index]), 1);
    tb_block_errors(id, 100, 10);
    send_slipped(id, $sformatf("false mark %0d bytes into row 60", marks[index]));
  end

  foreach (rows[index]) begin
    id = exact_block();
    tb_block_mark(id, tb_index(rows[index], 0) - 1, 1);
    tb_block_errors(id, 100, 10);
    send_slipped(id, $sformatf("start mark of row %0d on two bytes, the early one first", rows[index]));
  end

  wait_records(longint'(latency_of(4)) + 2 * BLOCK_PERIOD);
  check_counters();
  check_producers(1);
endtask

task automatic test_one_short_row();
  int lengths[3] = '{91, 120, 136};
  $display("[test] one short row followed by full rows, four passes");
  default_config(1, 4);
  foreach (lengths[index]) begin
    int id;
    id = exact_block();
    tb_block_delete(id, tb_index(60, lengths[index]), int'(BUILD.cols) - lengths[index]);
    tb_block_errors(id, 100, 10);
    send_slipped(id, $sformatf("row 60 cut to %0d bytes", lengths[index]));
  end
  wait_records(longint'(latency_of(4)) + 2 * BLOCK_PERIOD);
  check_counters();
  check_producers(1);
endtask

// RING_STATUS against the model, with the pending field once the register map has one
task automatic check_ring_status(input int stream, input string name);
  int value;
  int mask;
  longint expected;
  mask = 1 | tb_ring_pending_mask();
  reg_read(REG_RING_STATUS, stream, 0, value);
  expected = tb_reg_expected(REG_RING_STATUS, stream, 0);
  if (longint'(value & mask) != expected) begin
    $display("ERROR RING_STATUS of stream %0d reads %h, model %h: %s", stream, value, expected, name);
  end
  tb_check(longint'(value & mask) == expected, name);
endtask

task automatic require_pending_field();
  if (tb_ring_pending_mask() == 0) tb_check(0, "RING_STATUS has a field for a pending ring change");
endtask

// Commit the shadow copy and compare COMMIT_STATUS with the model
task automatic model_commit(input string name, input int max_tries = 32);
  int expected;
  int value;
  expected = tb_commit_expected();
  $display("[test] commit, model expects COMMIT_STATUS %h: %s", expected, name);
  commit_config(expected != 0, max_tries);
  reg_read(REG_COMMIT_STATUS, 0, 0, value);
  if (value != expected) $display("ERROR COMMIT_STATUS reads %h, model %h: %s", value, expected, name);
  tb_check(value == expected, name);
  if (expected != 0) clear_causes(1 << INT_COMMIT_ERROR);
endtask

// INT_STATUS.RING_SWITCH is set exactly when a switch became visible since the last clear
task automatic check_switch_cause(input int rises_before, input string name, input int stream = 0);
  int value;
  bit expected;
  expected = tb_switch_rises(stream) != rises_before;
  reg_read(REG_INT_STATUS, 0, 0, value);
  if (value[INT_RING_SWITCH] != expected) begin
    $display("ERROR INT_STATUS.RING_SWITCH is %b, model %b: %s", value[INT_RING_SWITCH], expected, name);
  end
  tb_check(value[INT_RING_SWITCH] == expected, name);
  clear_causes(1 << INT_RING_SWITCH);
endtask

task automatic check_old_producer(input string name, input int stream = 0);
  int value;
  longint expected;
  reg_read(REG_OLD_PRODUCER, stream, 0, value);
  expected = tb_reg_expected(REG_OLD_PRODUCER, stream, 0);
  $display("[test] OLD_PRODUCER of stream %0d reads %0d, model %0d", stream, value, expected);
  tb_check(expected >= 0 && longint'(value) == expected, name);
endtask

// Stream 0 on ring X at producer 5, then a commit to ring Y
task automatic ring_change_start(output longint ring_y, output longint ring_z, output int rises);
  ring_y = ring_base(0) + 64'h0080_0000;
  ring_z = ring_base(0) + 64'h00c0_0000;
  default_config(1, 2);
  require_pending_field();
  clear_causes(1 << INT_RING_SWITCH);
  rises = tb_switch_rises(0);
  for (int index = 0; index < 5; index++) send(tb_block_new(), 0, 64);
  wait_records(longint'(latency_of(2)) + 20_000);
  check_producers(1);
  check_ring_status(0, "ring X adopted, nothing pending");

  tb_cfg_ring(0, ring_y, 4, RING_STRIDE);
  model_commit("change to ring Y taken");
  check_ring_status(0, "change to ring Y pending");
endtask

task automatic ring_change_finish(input longint ring_z, input int rises);
  $display("[test] ring Y records landed, switch visible");
  check_old_producer("OLD_PRODUCER holds the last index of ring X");
  check_switch_cause(rises, "the switch to ring Y raised RING_SWITCH");
  check_ring_status(0, "switch to ring Y visible, its change ended");
  rises = tb_switch_rises(0);

  tb_cfg_ring(0, ring_z, 4, RING_STRIDE);
  model_commit("change to ring Z refused while RING_SWITCH is set");

  $display("[test] software clears RING_SWITCH after the switch");
  reg_write(REG_RING_STATUS, 0, 1);
  tb_switch_cleared(0);
  check_ring_status(0, "clear after the switch leaves nothing pending");
  model_commit("change to ring Z taken after the clear");
  check_ring_status(0, "change to ring Z pending");
  send(tb_block_new(), 0, 64);
  send(tb_block_new(), 0, 64);
  wait_records(longint'(latency_of(2)) + 20_000);
  check_old_producer("OLD_PRODUCER holds the last index of ring Y");
  check_switch_cause(rises, "the switch to ring Z raised RING_SWITCH again");
  check_ring_status(0, "switch to ring Z visible");
  check_producers(1);
  check_counters();
endtask

// Commit the second change 20 cycles into the first carrier of ring Y
task automatic ring_change_second_commit(input longint ring_z, input bit clear_first);
  int carrier;
  int seen;
  carrier = tb_block_new();
  idle(64);
  demod.send_header(header_for(0, carrier));
  seen = demod.beats_seen;
  fork
    demod.send_block(carrier);
    begin
      wait (demod.beats_seen > seen);
      idle(10);
      if (clear_first) begin
        $display("[test] software clears RING_SWITCH before the first switch, at %0d", now);
        reg_write(REG_RING_STATUS, 0, 1);
        tb_switch_cleared(0);
      end
      idle(10);
      tb_cfg_ring(0, ring_z, 4, RING_STRIDE);
      model_commit("change to ring Z during the first carrier, which captured the change to Y", 40_000);
    end
  join
  check_ring_status(0, "change to ring Y pending after the second commit");
  send(tb_block_new(), 0, 64);
  wait_records(longint'(latency_of(2)) + 20_000);
endtask

task automatic test_two_ring_changes_slow_clear();
  longint ring_y;
  longint ring_z;
  int rises;
  $display("[test] two ring changes within one block period, software slow to clear RING_SWITCH");
  ring_change_start(ring_y, ring_z, rises);
  ring_change_second_commit(ring_z, 1'b0);
  ring_change_finish(ring_z, rises);
endtask

task automatic test_two_ring_changes_early_clear();
  longint ring_y;
  longint ring_z;
  int rises;
  $display("[test] two ring changes within one block period, RING_SWITCH cleared before the first switch");
  ring_change_start(ring_y, ring_z, rises);
  ring_change_second_commit(ring_z, 1'b1);
  ring_change_finish(ring_z, rises);
endtask

// Ring base moved on by whole steps
function automatic longint idle_ring(input int stream, input int step);
  return ring_base(stream) + longint'(step) * 64'h0040_0000;
endfunction

// Stream 1 idle after traffic, stream 2 never used
task automatic test_ring_change_idle_streams();
  int rises[3];
  $display("[test] ring changed twice on idle streams, then traffic on them");
  default_config(int'(BUILD.streams), 2);
  require_pending_field();
  clear_causes(1 << INT_RING_SWITCH);
  for (int index = 0; index < 3; index++) send(tb_block_new(), 1, 64);
  wait_records(longint'(latency_of(2)) + 20_000);
  check_producers(3);
  for (int stream = 1; stream < 3; stream++) check_ring_status(stream, $sformatf("stream %0d before the changes", stream));

  for (int step = 1; step <= 2; step++) begin
    tb_cfg_ring(1, idle_ring(1, step), 8, RING_STRIDE);
    tb_cfg_ring(2, idle_ring(2, step), 8, RING_STRIDE);
    tb_check(tb_commit_expected() == 0, $sformatf("the model takes change %0d", step));
    model_commit($sformatf("change %0d of the rings of idle streams 1 and 2", step));
    for (int stream = 1; stream < 3; stream++) check_ring_status(stream, $sformatf("stream %0d after change %0d", stream, step));
  end

  for (int stream = 1; stream < 3; stream++) rises[stream] = tb_switch_rises(stream);
  $display("[test] traffic on streams 1 and 2 after the changes");
  for (int index = 0; index < 2; index++) begin
    send(tb_block_new(), 1, 64);
    send(tb_block_new(), 2, 64);
  end
  wait_records(longint'(latency_of(2)) + 20_000);
  for (int stream = 1; stream < 3; stream++) begin
    $display("[test] stream %0d made %0d switches", stream, tb_switch_rises(stream) - rises[stream]);
    check_ring_status(stream, $sformatf("stream %0d after its traffic", stream));
    if (tb_reg_expected(REG_OLD_PRODUCER, stream, 0) >= 0) check_old_producer("OLD_PRODUCER after the switch", stream);
  end
  check_switch_cause(rises[1], "the switch of stream 1 raised RING_SWITCH", 1);
  check_producers(3);
  check_counters();
endtask

task automatic test_ring_change_without_slots();
  int rises;
  $display("[test] ring changed to one without slots and back, with traffic");
  default_config(1, 2);
  require_pending_field();
  clear_causes(1 << INT_RING_SWITCH);
  rises = tb_switch_rises(0);
  for (int index = 0; index < 3; index++) send(tb_block_new(), 0, 64);
  wait_records(longint'(latency_of(2)) + 20_000);

  tb_cfg_ring(0, ring_base(0), 0, RING_STRIDE);
  model_commit("change to the same base without slots");
  check_ring_status(0, "a ring without slots leaves nothing pending");
  send(tb_block_new(), 0, 64);
  wait_records(longint'(latency_of(2)) + 20_000);
  check_counters();

  tb_cfg_ring(0, ring_base(0), RING_SLOTS, RING_STRIDE);
  model_commit("change back to the ring of the output");
  check_ring_status(0, "change back pending");
  for (int index = 0; index < 2; index++) send(tb_block_new(), 0, 64);
  wait_records(longint'(latency_of(2)) + 20_000);
  check_ring_status(0, "change back reached the output");
  check_switch_cause(rises, "no switch for the same ring");

  $display("[test] no slots again, then a new ring");
  tb_cfg_ring(0, ring_base(0), 0, RING_STRIDE);
  model_commit("change to no slots again");
  tb_cfg_ring(0, idle_ring(0, 1), 4, RING_STRIDE);
  model_commit("change to a new ring with slots");
  check_ring_status(0, "new ring pending");
  rises = tb_switch_rises(0);
  for (int index = 0; index < 2; index++) send(tb_block_new(), 0, 64);
  wait_records(longint'(latency_of(2)) + 20_000);
  check_ring_status(0, "new ring reached the output");
  check_switch_cause(rises, "the switch to the new ring raised RING_SWITCH");
  check_old_producer("OLD_PRODUCER holds the last index of the first ring");
  check_producers(1);
  check_counters();
endtask

task automatic test_ring_change_back_before_capture();
  int rises;
  int sent;
  $display("[test] ring changed and changed back before any block captured it");
  default_config(1, 2);
  require_pending_field();
  clear_causes(1 << INT_RING_SWITCH);
  rises = tb_switch_rises(0);
  for (int index = 0; index < 3; index++) send(tb_block_new(), 0, 64);
  wait_records(longint'(latency_of(2)) + 20_000);

  tb_cfg_ring(0, idle_ring(0, 1), 4, RING_STRIDE);
  model_commit("change to ring Y");
  tb_cfg_ring(0, ring_base(0), RING_SLOTS, RING_STRIDE);
  model_commit("change back to ring X before any block");
  check_ring_status(0, "change back pending");
  sent = demod.blocks_sent;

  // Commit ring Z once the first carrier has reached the output, while the second still waits
  fork
    begin
      send(tb_block_new(), 0, 64);
      send(tb_block_new(), 0, 64);
    end
    begin
      while ((tb_reg_expected(REG_RING_STATUS, 0, 0) & tb_ring_pending_mask()) != 0 || demod.blocks_sent == sent) begin
        @(posedge clk);
      end
      $display("[test] first carrier reached the output at %0d", now);
      check_ring_status(0, "change back ended by the first carrier");
      check_switch_cause(rises, "no switch for the same ring");
      tb_check(tb_expected_pending() > 0, "the second carrier is still on its way at the commit");
      tb_cfg_ring(0, idle_ring(0, 2), 4, RING_STRIDE);
      model_commit("change to ring Z while the second carrier of the old change waits", 40_000);
    end
  join
  rises = tb_switch_rises(0);

  $display("[test] a block captures ring Z after the second carrier of the old change");
  send(tb_block_new(), 0, 64);
  check_ring_status(0, "ring Z still pending after the old carrier");
  tb_cfg_ring(0, idle_ring(0, 3), 4, RING_STRIDE);
  model_commit("change after ring Z was captured");
  wait_records(longint'(latency_of(2)) + 20_000);
  check_ring_status(0, "ring Z reached the output");
  check_switch_cause(rises, "the switch to ring Z raised RING_SWITCH");
  check_old_producer("OLD_PRODUCER holds the last index of ring X");
  check_producers(1);
  check_counters();
endtask

// Row 100 cut to 130 bytes, row 207 failing pass 1, then a clean block
task automatic test_short_row_then_failed_last_row();
  int id;
  $display("[test] row 100 cut to 130 bytes, full rows to row 207, row 207 fails pass 1");
  default_config(1, 4);
  id = exact_block();
  for (int row = 195; row < 207; row++) tb_block_row_errors(id, row, 7 + row % 11, 3, 19, 0);
  tb_block_row_errors(id, 207, 4, 8, 21, 0);
  tb_block_delete(id, tb_index(100, 130), int'(BUILD.cols) - 130);
  send_slipped(id, "row 100 cut to 130 bytes", 2, 2);
  id = exact_block();
  tb_block_row_errors(id, 0, 3, 4, 13, 0);
  send(id, 0, 64);
  wait_records(longint'(latency_of(4)) + 2 * BLOCK_PERIOD);
  check_counters();
  check_producers(1);
endtask

task automatic test_stray_bytes_before_row_0();
  int strays[6] = '{1, 50, 90, 91, 136, 150};
  int id;
  $display("[test] stray bytes before the row 0 mark, first beat unmarked, four passes");
  default_config(1, 4);

  foreach (strays[index]) begin
    id = exact_block();
    for (int count = 0; count < strays[index]; count++) tb_block_insert(id, 0);
    tb_block_errors(id, 100, 10);
    if (tb_block_corrects(id, 4) != 0) begin
      $display("[test] %0d stray bytes, the model corrects the block, checked exact", strays[index]);
    end else begin
      $display("[test] %0d stray bytes, the model does not correct the block, checked against the model",
               strays[index]);
      tb_block_not_exact(id);
    end
    send_slipped(id, $sformatf("%0d stray bytes before the row 0 mark", strays[index]));
  end

  wait_records(longint'(latency_of(4)) + 2 * BLOCK_PERIOD);
  check_counters();
  check_producers(1);
endtask

task automatic test_cut_row_then_false_mark();
  int id;
  $display("[test] row 4 cut to 150 bytes, false mark 60 bytes into row 5, four passes");
  default_config(1, 4);
  id = exact_block();
  tb_block_mark(id, tb_index(5, 60), 1);
  tb_block_delete(id, tb_index(4, 150), int'(BUILD.cols) - 150);
  tb_block_errors(id, 100, 10);
  tb_check(tb_block_corrects(id, 4) != 0, "the model corrects the block in four passes");
  send_slipped(id, "row 4 cut to 150 bytes, false mark in row 5", 2, 2);
  wait_records(longint'(latency_of(4)) + 2 * BLOCK_PERIOD);
  check_counters();
  check_producers(1);
endtask

// Mark of row 207 on the tlast beat, the next block's first beat one cycle later
task automatic test_tlast_mark_truncated_block();
  int first;
  int second;
  int seen;
  int sent;
  longint first_tlast;
  longint second_arrival;
  $display("[test] row 205 cut to 100 bytes, mark of row 207 on tlast, next block back to back");
  default_config(1, 4);
  first = exact_block();
  tb_block_errors(first, 100, 10);
  tb_block_delete(first, tb_index(205, 100), int'(BUILD.cols) - 100);
  tb_block_truncate(first, tb_index(207, 0) - (int'(BUILD.cols) - 100) + 1);
  tb_check(tb_block_lost_rows(first) == 3, "rows 205, 206 and 207 lost in the model");
  second = exact_block();
  tb_block_row_errors(second, 0, 2, 4, 17, 0);
  tb_block_row_errors(second, 1, 5, 8, 19, 0);

  idle(64);
  demod.send_header(header_for(0, first));
  seen = demod.beats_seen;
  sent = demod.blocks_sent;
  fork
    demod.send_block(first);
    begin
      wait (demod.beats_seen > seen);
      demod.send_header(header_for(0, second));
      demod.send_block(second);
    end
    begin
      wait (demod.blocks_sent > sent);
      @(negedge clk);
      first_tlast = demod.last_tlast;
      @(negedge clk);
      second_arrival = demod.last_arrival;
    end
  join
  $display("[test] first block ended at %0d, second started at %0d", first_tlast, second_arrival);
  tb_check(second_arrival == first_tlast + 1, "next block starts in the cycle after the tlast mark");
  wait_records(longint'(latency_of(4)) + 2 * BLOCK_PERIOD);
  check_counters();
  check_producers(1);
endtask

task automatic run_framing_ring_test(input string test, output bit found);
  found = 1'b1;
  case (test)
    "false_marks_early_in_row": test_false_marks_early_in_row();
    "false_marks_late_in_row": test_false_marks_late_in_row();
    "one_short_row": test_one_short_row();
    "two_ring_changes_slow_clear": test_two_ring_changes_slow_clear();
    "two_ring_changes_early_clear": test_two_ring_changes_early_clear();
    "ring_change_idle_streams": test_ring_change_idle_streams();
    "ring_change_without_slots": test_ring_change_without_slots();
    "ring_change_back_before_capture": test_ring_change_back_before_capture();
    "short_row_then_failed_last_row": test_short_row_then_failed_last_row();
    "tlast_mark_truncated_block": test_tlast_mark_truncated_block();
    "stray_bytes_before_row_0": test_stray_bytes_before_row_0();
    "cut_row_then_false_mark": test_cut_row_then_false_mark();
    default: found = 1'b0;
  endcase
endtask

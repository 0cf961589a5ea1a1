// Rules of the interface specification

/* verilator coverage_off */

// Send the header, then queue one block whose first beat and tlast fall in known cycles
task automatic send_planned(input int id, input int stream, output longint arrival, output longint tlast);
  idle(64);
  demod.send_header(header_for(stream, id));
  idle(4);
  @(negedge clk);
  arrival = now + 1;
  tlast = arrival + longint'(tb_block_beats(id)) - 1;
  demod.queue_block(id);
  $display("[test] block %0d planned from cycle %0d to %0d", id, arrival, tlast);
endtask

task automatic write_at(input int address, input int data, input longint access_cycle, input string name);
  apb.write_in_cycle(address, data, access_cycle);
  if (apb.last_setup + 1 != access_cycle) begin
    $display("ERROR %s: access phase in cycle %0d, planned %0d", name, apb.last_setup + 1, access_cycle);
  end
  tb_check(apb.last_setup + 1 == access_cycle, {name, ": access phase in the planned cycle"});
endtask

// Poll COMMIT after a timed commit and compare its effect cycle and outcome with the plan and the model
task automatic commit_outcome(input string name, input int effects_before, input longint expected_effect);
  int value;
  longint last_one;
  longint first_zero;
  longint start;
  last_one = -1;
  first_zero = -1;
  start = now;
  do begin
    reg_read(REG_COMMIT, 0, 0, value);
    if (value[0]) begin
      last_one = apb.last_setup;
      idle(40);
    end else begin
      first_zero = apb.last_setup;
    end
  end while (value[0] && now - start < 3 * BLOCK_PERIOD);
  $display("[test] %s: took effect at the end of cycle %0d, planned %0d, COMMIT read one last at %0d and zero at %0d",
           name, commit_effect, expected_effect, last_one, first_zero);
  tb_check(!value[0], {name, ": COMMIT reads zero afterwards"});
  tb_check(commits_timed == effects_before + 1, {name, ": exactly one commit took effect"});
  tb_check(commit_effect == expected_effect, {name, ": effect in the planned cycle"});
  tb_check(last_one <= commit_effect, {name, ": COMMIT reads one until the commit takes effect"});
  tb_check(first_zero > commit_effect, {name, ": COMMIT reads zero from the cycle after"});
  reg_read(REG_COMMIT_STATUS, 0, 0, value);
  if (value != tb_commit_timed_status()) begin
    $display("ERROR COMMIT_STATUS reads %h, model %h: %s", value, tb_commit_timed_status(), name);
  end
  tb_check(value == tb_commit_timed_status(), {name, ": COMMIT_STATUS"});
  check_active(name);
endtask

// COMMIT_DONE raised at a tlast against a read or a clear of INT_STATUS in the cycles around it. The
// cause is set in the cycle after the commit takes effect, and a clear in the effect cycle loses.
task automatic test_interrupt_cause_meets_its_clear();
  string kinds[5] = '{"read set up", "read set up", "clear in access phase", "clear in access phase",
                      "clear in access phase"};
  int offsets[5] = '{0, 1, -1, 0, 1};
  int read_bit[5] = '{0, 1, -1, -1, -1};
  int kept_bit[5] = '{1, 1, 1, 1, 0};
  $display("[test] COMMIT_DONE at a tlast against reads and clears of INT_STATUS");
  default_config(1, 1);
  tb_consumer_follow(0);
  reg_write(REG_INT_ENABLE, 0, 1 << INT_COMMIT_DONE);
  foreach (offsets[index]) begin
    int id;
    int value;
    longint arrival;
    longint tlast;
    longint target;
    string name;
    clear_causes(1 << INT_COMMIT_DONE);
    check_irq(0, "irq_o low once COMMIT_DONE is cleared");
    id = tb_block_new();
    tb_block_truncate(id, 1500);
    send_planned(id, 0, arrival, tlast);
    target = tlast + longint'(offsets[index]);
    name = $sformatf("%s at tlast %s %0d", kinds[index], offsets[index] < 0 ? "-" : "+",
                     offsets[index] < 0 ? -offsets[index] : offsets[index]);

    // Commit the unchanged shadow copy while the block is open
    wait_until(arrival + 200);
    apb.write(tb_reg(REG_COMMIT, 0, 0), 1);
    reg_read(REG_COMMIT, 0, 0, value);
    tb_check(value[0] == 1'b1, {name, ": the commit waits for the open block"});

    if (read_bit[index] >= 0) begin
      apb.read_in_cycle(tb_reg(REG_INT_STATUS, 0, 0), target, value);
      $display("[case] %s: INT_STATUS %h, set up in cycle %0d", name, value, apb.last_setup);
      tb_check(apb.last_setup == target, {name, ": setup in the planned cycle"});
      if (value[INT_COMMIT_DONE] != read_bit[index][0]) begin
        $display("ERROR %s: COMMIT_DONE reads %b, expected %0d", name, value[INT_COMMIT_DONE], read_bit[index]);
      end
      tb_check(value[INT_COMMIT_DONE] == read_bit[index][0], {name, ": COMMIT_DONE in the cycle read"});
    end else begin
      write_at(tb_reg(REG_INT_STATUS, 0, 0), 1 << INT_COMMIT_DONE, target, name);
    end

    wait_until(tlast + 20);
    tb_check(demod.last_arrival == arrival && demod.last_tlast == tlast, {name, ": block took its planned cycles"});
    reg_read(REG_COMMIT, 0, 0, value);
    tb_check(!value[0], {name, ": commit took effect at the tlast"});
    reg_read(REG_INT_STATUS, 0, 0, value);
    $display("[case] %s: COMMIT_DONE afterwards %b, expected %0d", name, value[INT_COMMIT_DONE], kept_bit[index]);
    tb_check(value[INT_COMMIT_DONE] == kept_bit[index][0], {name, ": COMMIT_DONE afterwards"});
    check_irq(kept_bit[index][0], {name, ": irq_o follows COMMIT_DONE"});
  end
  wait_records(longint'(latency_of(1)) + 20_000);
  reg_write(REG_INT_ENABLE, 0, 0);
  check_producers(1);
  check_counters();
endtask

// A shadow write in the cycle before a tlast holds a pending commit off until the next block's tlast
task automatic test_commit_deferred_by_late_shadow_write();
  int effects;
  $display("[test] shadow writes two cycles and one cycle before the tlast of a block with a commit pending");
  timed_commits = 1'b1;
  default_config(2, 2);
  train_clear();
  for (int index = 0; index < 4; index++) begin
    int id;
    id = tb_block_new();
    tb_block_errors(id, 300, 10);
    train_add(id, index % 2);
  end

  fork
    send_train();
    begin
      wait (train_planned);

      // Write CTRL two cycles before the tlast, so the commit still takes effect there
      wait_until(train_arrival[0] + 1_000);
      effects = commits_timed;
      apb.write(tb_reg(REG_COMMIT, 0, 0), 1);
      tb_cfg_passes(3);
      write_at(tb_reg(REG_CTRL, 0, 0), tb_cfg_ctrl_value(), train_tlast[0] - 2, "CTRL two cycles before tlast 0");
      commit_outcome("CTRL written two cycles before the tlast of block 0", effects, train_tlast[0]);

      // Write CTRL in the cycle before the tlast, so the commit moves to the tlast of the next block
      wait_until(train_arrival[1] + 1_000);
      effects = commits_timed;
      apb.write(tb_reg(REG_COMMIT, 0, 0), 1);
      tb_cfg_passes(2);
      write_at(tb_reg(REG_CTRL, 0, 0), tb_cfg_ctrl_value(), train_tlast[1] - 1, "CTRL one cycle before tlast 1");
      commit_outcome("CTRL written in the cycle before the tlast of block 1", effects, train_tlast[2]);
    end
  join

  wait_records(longint'(latency_of(3)) + 2 * BLOCK_PERIOD);
  check_producers(2);
  check_counters();
endtask

// A second COMMIT while one is pending is merged with it and takes the later shadow write
task automatic test_commit_merged_with_second_request();
  int effects;
  int value;
  $display("[test] two COMMIT writes and two CTRL writes in one block");
  timed_commits = 1'b1;
  default_config(2, 2);
  train_clear();
  for (int index = 0; index < 3; index++) begin
    int id;
    id = tb_block_new();
    tb_block_errors(id, 300, 10);
    train_add(id, index % 2);
  end

  fork
    send_train();
    begin
      wait (train_planned);

      // Request three passes
      wait_until(train_arrival[0] + 1_000);
      effects = commits_timed;
      tb_cfg_passes(3);
      apb.write(tb_reg(REG_CTRL, 0, 0), tb_cfg_ctrl_value());
      apb.write(tb_reg(REG_COMMIT, 0, 0), 1);

      // Request four passes while the first request waits
      wait_until(train_arrival[0] + 10_000);
      reg_read(REG_COMMIT, 0, 0, value);
      tb_check(value[0] == 1'b1, "first request still pending in mid-block");
      tb_cfg_passes(4);
      apb.write(tb_reg(REG_CTRL, 0, 0), tb_cfg_ctrl_value());
      apb.write(tb_reg(REG_COMMIT, 0, 0), 1);
      commit_outcome("two requests merged at the tlast of block 0", effects, train_tlast[0]);
      tb_check(tb_cfg_passes_active() == 4, "the model took the later CTRL write");

      // Look for a second effect up to the next tlast
      clear_causes(1 << INT_COMMIT_DONE);
      wait_until(train_tlast[1] + 20);
      reg_read(REG_INT_STATUS, 0, 0, value);
      $display("[case] INT_STATUS %h after the tlast of block 1", value);
      tb_check(value[INT_COMMIT_DONE] == 1'b0, "no second commit took effect");
      reg_read(REG_COMMIT, 0, 0, value);
      tb_check(value[0] == 1'b0, "COMMIT still reads zero");
      tb_check(commits_timed == effects + 1, "the testbench saw one commit");
    end
  join

  wait_records(longint'(latency_of(4)) + 2 * BLOCK_PERIOD);
  check_producers(2);
  check_counters();
endtask

// COMMIT written in the first-beat cycle of a block waits for that block's tlast
task automatic test_commit_in_first_beat();
  $display("[test] COMMIT written in the first-beat cycle of a full block");
  timed_commits = 1'b1;
  default_config(2, 2);
  train_clear();
  for (int index = 0; index < 3; index++) begin
    int id;
    id = tb_block_new();
    tb_block_errors(id, 300, 10);
    train_add(id, index % 2);
  end

  fork
    send_train();
    begin
      wait (train_planned);
      wait_until(train_arrival[1] - 400);
      tb_cfg_passes(4);
      boundary_commit("two passes to four, written in the first-beat cycle of block 1", train_tlast[1],
                      train_arrival[1]);
    end
  join

  wait_records(longint'(latency_of(4)) + 2 * BLOCK_PERIOD);
  check_producers(2);
  check_counters();
endtask

// A ring change that meets the first beat of a block carrying an earlier change is refused, also when the
// block is one beat long
task automatic test_ring_change_meets_first_beat();
  longint ring_y;
  longint ring_z;
  longint ring_w;
  int id;
  $display("[test] ring change committed in the first-beat cycle of a block that captures a pending change");
  timed_commits = 1'b1;
  default_config(2, 1);
  require_pending_field();
  ring_y = ring_base(0) + 64'h0080_0000;
  ring_z = ring_base(0) + 64'h00c0_0000;
  ring_w = ring_base(0) + 64'h0040_0000;

  $display("[test] stream 0 adopts its first ring, then a change to ring Y is made pending");
  send(tb_block_new(), 0, 64);
  wait_records(longint'(latency_of(1)) + 20_000);
  tb_cfg_ring(0, ring_y, 4, RING_STRIDE);
  boundary_commit("stream 0 changed to ring Y while idle");
  check_ring_status(0, "change to ring Y pending");

  $display("[test] change to ring Z written in the first-beat cycle of a block of stream 0");
  train_clear();
  id = tb_block_new();
  tb_block_truncate(id, 3_000);
  train_add(id, 1);
  id = tb_block_new();
  tb_block_truncate(id, 5_000);
  train_add(id, 0);
  fork
    send_train();
    begin
      wait (train_planned);
      wait_until(train_arrival[1] - 400);
      tb_cfg_ring(0, ring_z, 4, RING_STRIDE);
      boundary_commit("change to ring Z meets the first beat of a block of stream 0", train_tlast[1],
                      train_arrival[1]);
      $display("[case] model COMMIT_STATUS %h", tb_commit_timed_status());
      tb_check(tb_commit_timed_status() == 1 << COMMIT_STATUS_SWITCH_LSB,
               "the model refuses the change because the block captured ring Y");
      clear_causes(1 << INT_COMMIT_ERROR);
    end
  join
  wait_records(longint'(latency_of(1)) + 2 * BLOCK_PERIOD);
  check_ring_status(0, "stream 0 switched to ring Y");
  tb_check(tb_ring_base(0) == ring_y, "the block of stream 0 was written into ring Y");
  reg_write(REG_RING_STATUS, 0, 1);
  tb_switch_cleared(0);

  $display("[test] change to ring Z made pending, then ring W written in the cycle of a one-beat block");
  tb_cfg_ring(0, ring_z, 4, RING_STRIDE);
  boundary_commit("stream 0 changed to ring Z while idle");
  check_ring_status(0, "change to ring Z pending");
  train_clear();
  id = tb_block_new();
  tb_block_truncate(id, 3_000);
  train_add(id, 1);
  id = tb_block_new();
  tb_block_truncate(id, 1);
  train_add(id, 0);
  fork
    send_train();
    begin
      wait (train_planned);
      wait_until(train_arrival[1] - 400);
      tb_cfg_ring(0, ring_w, 4, RING_STRIDE);
      boundary_commit("change to ring W meets a one-beat block of stream 0", train_tlast[1], train_arrival[1]);
      $display("[case] model COMMIT_STATUS %h", tb_commit_timed_status());
      tb_check(tb_commit_timed_status() == 1 << COMMIT_STATUS_SWITCH_LSB,
               "the model refuses the change because the one-beat block captured ring Z");
      clear_causes(1 << INT_COMMIT_ERROR);
    end
  join
  wait_records(longint'(latency_of(1)) + 2 * BLOCK_PERIOD);
  check_ring_status(0, "stream 0 switched to ring Z");
  tb_check(tb_ring_base(0) == ring_z, "the one-beat block of stream 0 was written into ring Z");
  check_producers(2);
  check_counters();
endtask

// Window sums over more than eight blocks: a crossing, a sum held above, a fall on eviction and a second
// crossing. A drop record of the stream is left out.
task automatic test_statistics_window_past_eight_blocks();
  int heavy[10] = '{1, 0, 0, 0, 0, 0, 0, 0, 0, 1};
  int crossings_at_clear[STAT_COUNT];
  $display("[test] statistics of ten decoded blocks and one drop record of stream 0");
  tb_cfg_threshold(0, 30);
  tb_cfg_threshold(3, 100);
  default_config(1, 1);
  clear_causes(1 << INT_THRESHOLD);
  for (int count = 0; count < int'(STAT_COUNT); count++) crossings_at_clear[count] = tb_stat_crossings(0, count);

  foreach (heavy[index]) begin
    int id;
    int rows;
    int value;
    int expected_bits;
    rows = heavy[index] != 0 ? 40 : 2;
    id = tb_block_new();
    for (int row = 0; row < rows; row++) tb_block_row_errors(id, 5 + 5 * row, 3, 3, 7, 0);
    send(id, 0, 64);
    if (index == 4) begin
      id = tb_block_new();
      tb_block_truncate(id, 1);
      send(id, 0, 5);
    end
    wait_records(longint'(latency_of(1)) + 20_000);

    // Totals, window sums and fill against the model
    for (int count = 0; count < int'(STAT_COUNT); count++) begin
      reg_read(REG_STAT_TOTAL, 0, count, value);
      tb_check(longint'(value) == tb_reg_expected(REG_STAT_TOTAL, 0, count), "statistics total");
      reg_read(REG_STAT_WINDOW, 0, count, value);
      if (longint'(value) != tb_reg_expected(REG_STAT_WINDOW, 0, count)) begin
        $display("ERROR window %0d reads %0d, model %0d", count, value, tb_reg_expected(REG_STAT_WINDOW, 0, count));
      end
      tb_check(longint'(value) == tb_reg_expected(REG_STAT_WINDOW, 0, count), "statistics window");
    end
    reg_read(REG_STAT_FILL, 0, 0, value);
    tb_check(longint'(value) == tb_reg_expected(REG_STAT_FILL, 0, 0), "statistics window fill");
    $display("[case] block %0d: fill %0d, window of count 0 %0d, of count 3 %0d", index + 1, value,
             tb_reg_expected(REG_STAT_WINDOW, 0, 0), tb_reg_expected(REG_STAT_WINDOW, 0, 3));

    // Crossings since the last clear against the model
    expected_bits = 0;
    for (int count = 0; count < int'(STAT_COUNT); count++) begin
      if (tb_stat_crossings(0, count) != crossings_at_clear[count]) expected_bits |= 1 << count;
    end
    reg_read(REG_STAT_CROSSED, 0, 0, value);
    if (value != expected_bits) $display("ERROR STAT_CROSSED reads %b, model %b", value[4:0], expected_bits[4:0]);
    tb_check(value == expected_bits, "STAT_CROSSED since the last clear");
    reg_read(REG_INT_STATUS, 0, 0, value);
    tb_check(value[INT_THRESHOLD] == (expected_bits != 0), "THRESHOLD cause follows the crossings");

    // Clear the crossings the block raised
    if (expected_bits != 0) begin
      reg_write(REG_STAT_CROSSED, 0, expected_bits);
      reg_read(REG_STAT_CROSSED, 0, 0, value);
      tb_check(value == 0, "written ones clear STAT_CROSSED");
      clear_causes(1 << INT_THRESHOLD);
      for (int count = 0; count < int'(STAT_COUNT); count++) crossings_at_clear[count] = tb_stat_crossings(0, count);
    end
  end

  $display("[case] model crossings: count 0 %0d, count 3 %0d, drop records %0d", tb_stat_crossings(0, 0),
           tb_stat_crossings(0, 3), tb_drops());
  tb_check(tb_stat_crossings(0, 0) == 2 && tb_stat_crossings(0, 3) == 2, "the model crosses twice on counts 0 and 3");
  tb_check(tb_reg_expected(REG_COUNT_ENGINE_BUSY, 0, 0) == 1, "the model drops the one-beat block with a record");
  check_counters();
  check_producers(1);
endtask

// A ring of one slot is always full, and a consumer index of slots or more is ignored
task automatic test_ring_index_limits();
  int bad_values[3] = '{4, 9, 16'hffff};
  int value;
  $display("[test] ring of one slot, and consumer writes past the ring");
  tb_consumer_follow(0);
  tb_cfg_enable(1);
  tb_cfg_passes(1);
  for (int stream = 0; stream < int'(BUILD.streams); stream++) begin
    tb_cfg_ring(stream, ring_base(stream), stream == 0 ? 4 : (stream == 1 ? 1 : 0), RING_STRIDE);
  end
  commit_config();
  clear_causes(1 << INT_DROP);

  $display("[test] two blocks for the one-slot ring of stream 1");
  for (int index = 0; index < 2; index++) begin
    int id;
    id = tb_block_new();
    tb_block_truncate(id, 2_000);
    send(id, 1, 64);
  end
  idle(latency_of(1) + 10_000);
  tb_check(tb_reg_expected(REG_COUNT_RING_FULL, 0, 0) == 2, "the model discards both blocks");
  check_counter(REG_COUNT_RING_FULL, "ring-full counter after the one-slot ring");
  check_producers(2);
  check_cause(INT_DROP, "ring-full discards set DROP");
  clear_causes(1 << INT_DROP);

  $display("[test] three blocks fill the four-slot ring of stream 0");
  for (int index = 0; index < 3; index++) begin
    int id;
    id = tb_block_new();
    tb_block_truncate(id, 2_000);
    send(id, 0, 64);
  end
  wait_records(longint'(latency_of(1)) + 20_000);
  check_producers(1);

  foreach (bad_values[index]) begin
    reg_write(REG_CONSUMER, 0, bad_values[index]);
    reg_read(REG_CONSUMER, 0, 0, value);
    $display("[case] CONSUMER written with %0d reads %0d", bad_values[index], value);
    tb_check(value == 0, "consumer write of slots or more ignored");
  end

  $display("[test] a block for the full ring");
  send(tb_block_new(), 0, 64);
  idle(latency_of(1) + 10_000);
  tb_check(tb_reg_expected(REG_COUNT_RING_FULL, 0, 0) == 3, "the model discards the block");
  check_counter(REG_COUNT_RING_FULL, "ring-full counter after the ignored consumer writes");
  check_producers(1);

  $display("[test] consumer index 2 frees the ring");
  reg_write(REG_CONSUMER, 0, 2);
  tb_consumer_written(0, 2);
  reg_read(REG_CONSUMER, 0, 0, value);
  tb_check(value == 2, "consumer write below the slot count taken");
  send(tb_block_new(), 0, 64);
  wait_records(longint'(latency_of(1)) + 20_000);
  check_producers(2);
  check_counters();
endtask

// Headers accepted in a first-beat cycle are candidates of that block, and the newest candidate wins
task automatic test_header_candidates_at_first_beat();
  int ids[3];
  int stale;
  $display("[test] headers in the first-beat cycles of three blocks, two of them with stale candidates");
  default_config(3, 1);
  stale = int'(tb_reg_expected(REG_COUNT_STALE_HEADER, 0, 0));
  train_clear();
  ids[0] = tb_block_new();
  tb_block_errors(ids[0], 100, 10);
  ids[1] = tb_block_new();
  tb_block_truncate(ids[1], 1);
  ids[2] = tb_block_new();
  tb_block_truncate(ids[2], 1);
  for (int index = 0; index < 3; index++) train_add(ids[index], index);

  // Stale header for the first block, another one accepted during it for the second
  demod.send_header(header_for(1, 900));
  fork
    send_train();
    begin
      wait (train_planned);
      wait_until(train_arrival[0] + 1_000);
      demod.hold_header(header_for(2, 901));
    end
  join
  wait_records(longint'(latency_of(1)) + 2 * BLOCK_PERIOD);
  $display("[case] model: %0d stale headers, %0d engine-busy and %0d no-bank drops",
           tb_reg_expected(REG_COUNT_STALE_HEADER, 0, 0) - stale, tb_reg_expected(REG_COUNT_ENGINE_BUSY, 0, 0),
           tb_reg_expected(REG_COUNT_NO_BANK, 0, 0));
  tb_check(tb_reg_expected(REG_COUNT_STALE_HEADER, 0, 0) == stale + 2, "the model counts two stale headers");
  tb_check(tb_drops() == 2, "both one-beat blocks left drop records");
  check_counters();
  check_producers(3);
endtask

// Unmapped words, read-only registers and zero writes to W1C and W1S registers
task automatic test_register_access_refused();
  int unmapped[$] = '{'h054, 'h05c, 'h074, 'h07c, 'h0b4, 'h0b8, 'h0fc, 'h230, 'h23c, 'h3f0, 'h400, 'hffc};
  int read_only[$];
  int value;
  int read_before;
  int read_after;
  bit error;
  $display("[test] register accesses that must be refused or have no effect");
  default_config(1, 1);
  send(tb_block_new(), 0, 64);
  wait_records(longint'(latency_of(1)) + 20_000);
  if (BUILD.streams < 8) begin
    unmapped.push_back(tb_reg(REG_CONSUMER, int'(BUILD.streams), 0));
    unmapped.push_back(tb_reg(REG_STAT_FILL, int'(BUILD.streams), 0));
  end

  $display("[test] unmapped words");
  foreach (unmapped[index]) begin
    apb.transfer(1'b0, unmapped[index], 0, value, error);
    if (!error || value != 0) $display("ERROR read of %h: PSLVERR %b, data %h", unmapped[index], error, value);
    tb_check(error && value == 0, "unmapped read returns zero with PSLVERR");
    apb.transfer(1'b1, unmapped[index], -1, value, error);
    tb_check(error, "unmapped write answered with PSLVERR");
  end
  reg_read(REG_CTRL, 0, 0, value);
  tb_check(value == tb_cfg_ctrl_value(), "CTRL unchanged by unmapped writes");
  check_active("after unmapped writes");

  $display("[test] read-only registers");
  read_only = '{tb_reg(REG_COMMIT_STATUS, 0, 0), tb_reg(REG_ACTIVE_CTRL, 0, 0), tb_reg(REG_ACTIVE_POLICY, 0, 0),
                tb_reg(REG_ACTIVE_CONFIDENCE, 0, 0),
                tb_reg(REG_LATENCY, 0, 0), tb_reg(REG_TIME_HI, 0, 0), 'h060, 'h064, 'h068,
                tb_reg(REG_RECORD_OFFSET, 0, 0), tb_reg(REG_MIN_SLOT_STRIDE, 0, 0), tb_reg(REG_COUNT_DISABLED, 0, 0),
                tb_reg(REG_COUNT_STALE_HEADER, 0, 0), tb_reg(REG_COUNT_WRITE_ERROR, 0, 0),
                tb_reg(REG_PRODUCER, 0, 0), tb_reg(REG_OLD_PRODUCER, 0, 0), tb_reg(REG_STAT_TOTAL, 0, 3),
                tb_reg(REG_STAT_WINDOW, 0, 3), tb_reg(REG_STAT_FILL, 0, 0)};
  foreach (read_only[index]) begin
    apb.read(read_only[index], read_before);
    apb.transfer(1'b1, read_only[index], 32'h5a5a_a5a5, value, error);
    apb.read(read_only[index], read_after);
    if (!error || read_before != read_after) begin
      $display("ERROR write to %h: PSLVERR %b, read %h before and %h after", read_only[index], error, read_before,
               read_after);
    end
    tb_check(error, "write to a read-only register answered with PSLVERR");
    tb_check(read_before == read_after, "write to a read-only register changes nothing");
  end
  apb.transfer(1'b1, tb_reg(REG_TIME_LO, 0, 0), 0, value, error);
  tb_check(error, "write to TIME_LO answered with PSLVERR");
  check_producers(1);
  check_counters();
  check_statistics(1);

  $display("[test] zero writes to INT_STATUS and COMMIT");
  reg_read(REG_INT_STATUS, 0, 0, read_before);
  tb_check(read_before[INT_PRODUCER] == 1'b1, "PRODUCER cause set by the record");
  reg_write(REG_INT_STATUS, 0, 0);
  reg_read(REG_INT_STATUS, 0, 0, read_after);
  tb_check(read_after == read_before, "zeros written to INT_STATUS clear nothing");
  clear_causes(1 << INT_COMMIT_DONE);
  reg_write(REG_COMMIT, 0, 0);
  idle(10);
  reg_read(REG_INT_STATUS, 0, 0, value);
  tb_check(value[INT_COMMIT_DONE] == 1'b0, "a zero written to COMMIT requests nothing");
  reg_read(REG_COMMIT, 0, 0, value);
  tb_check(value == 0, "COMMIT reads zero after a zero write");

  $display("[test] the PENDING bit of RING_STATUS is read only");
  tb_cfg_ring(0, ring_base(0) + 64'h0080_0000, 4, RING_STRIDE);
  commit_config();
  check_ring_status(0, "ring change pending without traffic");
  apb.transfer(1'b1, tb_reg(REG_RING_STATUS, 0, 0), -1, value, error);
  tb_check(!error, "RING_STATUS takes a write");
  check_ring_status(0, "a write of ones leaves PENDING set");
endtask

// Raw mode switched on by a COMMIT in a tlast cycle and off in mid-block, blocks back to back
task automatic test_raw_mode_at_block_boundaries();
  int streams[4] = '{0, 1, 0, 1};
  $display("[test] raw mode on for blocks 1 and 2 of four back to back, with a slipped byte and a cut row");
  timed_commits = 1'b1;
  default_config(2, 2);
  train_clear();
  foreach (streams[index]) begin
    int id;
    id = tb_block_new();
    tb_block_errors(id, 300, 10);
    if (index == 1) tb_block_insert(id, tb_index(30, 40));
    if (index == 2) tb_block_delete(id, tb_index(60, 100), int'(BUILD.cols) - 100);
    train_add(id, streams[index]);
  end

  fork
    send_train();
    begin
      wait (train_planned);
      wait_until(train_tlast[0] - 400);
      tb_cfg_raw(1);
      boundary_commit("raw mode on, written in the tlast cycle of block 0", train_tlast[0], train_tlast[0]);
      wait_until(train_arrival[2] + 1_000);
      tb_cfg_raw(0);
      boundary_commit("raw mode off, requested in block 2", train_tlast[2]);
    end
  join

  wait_records(longint'(latency_of(2)) + 2 * BLOCK_PERIOD);
  check_producers(2);
  check_counters();
  check_statistics(2);
endtask

// Writes with partial or no strobes and any protection still write the whole word
task automatic test_partial_strobes_write_whole_word();
  int value;
  int address;
  int data;
  $display("[test] configuration written and committed with every strobe off, then with strobes 1010");
  apb.write_strobe = 4'b0000;
  apb.protection = 3'b111;
  tb_cfg_threshold(2, 20'h12345);
  default_config(1, 3);
  for (int index = 0; index < tb_cfg_write_count(); index++) begin
    tb_cfg_write(index, address, data);
    apb.read(address, value);
    if (value != data) $display("ERROR register %h reads %h, written %h without strobes", address, value, data);
    tb_check(value == data, "a write without strobes stores the whole word");
  end
  check_active("commit written without strobes");

  apb.write_strobe = 4'b1010;
  apb.protection = 3'b101;
  tb_cfg_passes(2);
  tb_cfg_ring(0, ring_base(0), 4, RING_STRIDE);
  commit_config();
  check_active("commit written with strobes 1010");
  reg_write(REG_TIME_LOAD_HI, 0, 32'h1234_5678);
  reg_read(REG_TIME_LOAD_HI, 0, 0, value);
  tb_check(value == 32'h1234_5678, "TIME_LOAD_HI takes all four bytes with strobes 1010");
  reg_write(REG_TIME_LOAD_HI, 0, 0);

  apb.write_strobe = 4'hf;
  apb.protection = 3'b000;
  send(tb_block_new(), 0, 64);
  wait_records(longint'(latency_of(2)) + 20_000);
  check_producers(1);
  check_counters();
endtask

// A sync input held high through a reset loads the timebase once after the reset, and no more while high
task automatic test_sync_held_through_reset();
  int low;
  longint offset;
  longint later;
  $display("[test] sync_i raised before a reset and held high for 2,000 cycles after it");
  @(negedge clk);
  sync = 1'b1;
  reset_assert();
  idle(4);
  tb_model_reset();
  reset_release();
  idle(CLEAR_CYCLES + 20);

  // Load value is the reset TIME_LOAD of zero, so the count trails the cycle by the load cycle
  reg_read(REG_TIME_LO, 0, 0, low);
  offset = apb.last_setup - longint'(low);
  $display("[case] TIME_LO %0d set up in cycle %0d, so the timebase was loaded with zero in cycle %0d", low,
           apb.last_setup, offset);
  tb_check(offset == 3, "one load, read from the fourth cycle after reset");

  idle(2_000);
  reg_read(REG_TIME_LO, 0, 0, low);
  later = apb.last_setup - longint'(low);
  tb_check(later == offset, "no second load while sync_i stays high");
  @(negedge clk);
  sync = 1'b0;
  idle(40);
  reg_read(REG_TIME_LO, 0, 0, low);
  later = apb.last_setup - longint'(low);
  $display("[case] load cycle seen after sync_i fell: %0d", later);
  tb_check(later == offset, "no load when sync_i falls");
  time_offset -= offset;
endtask

// A block that starts while the buffers are cleared after reset is dropped for NO_BUFFER
task automatic test_block_during_buffer_clear();
  int address;
  int data;
  int value;
  int id;
  $display("[test] block sent to an enabled decoder while the buffers are cleared after reset");
  reset_assert();
  idle(4);
  tb_model_reset();
  tb_buffers_free_at(CLEAR_CYCLES);
  reset_release();

  // Enable stream 0 only, to be done well inside the clear
  tb_cfg_enable(1);
  tb_cfg_passes(1);
  tb_cfg_ring(0, ring_base(0), RING_SLOTS, RING_STRIDE);
  for (int index = 0; index < tb_cfg_write_count(); index++) begin
    tb_cfg_write(index, address, data);
    if (index == 0 || (index >= 2 + int'(STAT_COUNT) && index < 6 + int'(STAT_COUNT))) apb.write(address, data);
  end
  apb.write(tb_reg(REG_COMMIT, 0, 0), 1);
  do reg_read(REG_COMMIT, 0, 0, value); while (value[0]);
  tb_cfg_committed();
  reg_read(REG_ACTIVE_CTRL, 0, 0, value);
  tb_check(value == tb_cfg_ctrl_value(), "decoder enabled during the clear");

  id = tb_block_new();
  tb_block_truncate(id, 300);
  demod.send_header(header_for(0, id));
  demod.send_block(id);
  $display("[case] first beat in cycle %0d of the %0d-cycle clear", demod.last_arrival, CLEAR_CYCLES);
  tb_check(demod.last_arrival < longint'(CLEAR_CYCLES) - 20, "the block started inside the clear");
  tb_check(tb_reg_expected(REG_COUNT_NO_BUFFER, 0, 0) == 1, "the model drops the block for NO_BUFFER");

  wait_until(longint'(CLEAR_CYCLES) + 100);
  send(tb_block_new(), 0, 64);
  wait_records(longint'(latency_of(1)) + 20_000);
  check_producers(1);
  check_counters();
endtask

// A block is kept when the previous decode-complete comes at its tlast or one cycle later, and dropped for
// ENGINE_BUSY when it comes two cycles later. With two engines the second block prefers the idle engine,
// so it is kept at every offset.
task automatic test_engine_busy_at_tlast_boundary();
  int offsets[3] = '{-2, -1, 0};
  $display("[test] short blocks ending two cycles, one cycle and no cycle before the previous decode-complete");
  default_config(2, 1);
  foreach (offsets[index]) begin
    int first;
    int second;
    int busy_before;
    int gap;
    bit kept;
    longint arrival;
    longint tlast;
    longint complete;
    longint second_tlast;
    first = tb_block_new();
    tb_block_truncate(first, 2_000);
    second = tb_block_new();
    tb_block_truncate(second, 100);
    busy_before = int'(tb_reg_expected(REG_COUNT_ENGINE_BUSY, 0, 0));

    // Plan both blocks, the second one after a gap that puts its tlast at the chosen cycle
    idle(64);
    demod.send_header(header_for(0, first));
    idle(4);
    @(negedge clk);
    arrival = now + 1;
    tlast = arrival + longint'(tb_block_beats(first)) - 1;
    complete = tlast + longint'(latency_of(1));
    second_tlast = complete + longint'(offsets[index]);
    gap = int'(second_tlast - tlast) - tb_block_beats(second);
    demod.queue_block(first);
    demod.queue_block(second, 0, gap);
    wait_until(arrival + 10);
    demod.hold_header(header_for(BUILD.streams > 1 ? 1 : 0, second));

    wait_until(second_tlast + 5);
    tb_check(demod.last_tlast == second_tlast, "the second block ended in its planned cycle");
    kept = int'(tb_reg_expected(REG_COUNT_ENGINE_BUSY, 0, 0)) == busy_before;
    $display("[case] decode-complete in cycle %0d, second tlast in cycle %0d: the model %s the block", complete,
             second_tlast, kept ? "keeps" : "drops");
    if (BUILD.engines > 1) tb_check(kept, "the model gives the block its preferred engine, which is idle");
    else tb_check(kept == (offsets[index] >= -1), "the model keeps the block exactly when decode-complete comes by T + 1");
    wait_records(longint'(latency_of(1)) + 20_000);
  end
  check_counters();
  check_producers(BUILD.streams > 1 ? 2 : 1);
endtask

// Whether slot holds the record of a block, by its header
function automatic bit record_in_slot(input int stream, input int slot, input int id);
  longint address;
  longint unsigned header;
  address = ring_base(stream) + longint'(slot) * longint'(RING_STRIDE) + tb_record_offset();
  header = 0;
  for (int index = 7; index >= 0; index--) header = (header << 8) | longint'(tb_mem_read(address + index) & 'hff);
  return header == longint'(header_for(stream, id));
endfunction

// Block of stream 0 for the four-slot ring, ended early so that it decodes and drains quickly
task automatic ring_check_block(output int id);
  id = tb_block_new();
  tb_block_truncate(id, 2_000);
endtask

// One-beat block of stream 0
task automatic ring_check_beat(output int id);
  id = tb_block_new();
  tb_block_truncate(id, 1);
endtask

// Cycle in which the response to the next record of a stream is due, once the memory has queued it
task automatic record_response_due(input longint record_address, output longint due);
  bit found;
  found = 1'b0;
  due = -1;
  while (!found) begin
    @(posedge clk);
    foreach (memory.responses[index]) begin
      if (!found && longint'(memory.responses[index].address) == record_address) begin
        due = memory.responses[index].due;
        found = 1'b1;
      end
    end
  end
endtask

// Pass count of each kind. The one-beat blocks behind the block of kind 2 must all be dropped for
// ENGINE_BUSY. With one engine two passes hold the engine long enough. With two engines the block
// ahead runs the most passes, so it is not free soon and the idle engine is kept for a full block.
function automatic int ring_check_passes(input int kind);
  if (kind != 2) return 1;
  return BUILD.engines > 1 ? int'(max_passes(BUILD)) : 2;
endfunction

// Send a block of stream 0 for each kind and plan the cycle of its ring-full check from the port events
task automatic ring_check_case(input int kind, output int id, output longint check);
  localparam int BEHIND_BEATS = 400;
  localparam int BUSY_GAP = 400;
  longint arrival;
  longint tlast;
  longint ahead_arrival;
  longint ahead_tlast;
  longint due;
  longint record_address;
  int ahead;
  int latency;
  int handoff;
  latency = latency_of(ring_check_passes(kind));
  handoff = tb_model_handoff();

  case (kind)
    // Decoded block that reaches an idle output at its decode-complete
    0: begin
      ring_check_block(id);
      send_planned(id, 0, arrival, tlast);
      check = tlast + longint'(latency) + 3;
    end

    // Decoded block that waits for the record response of a stream 1 block ahead of it
    1: begin
      ring_check_block(ahead);
      record_address = ring_base(1) + tb_reg_expected(REG_PRODUCER, 1, 0) * longint'(RING_STRIDE) + tb_record_offset();
      send_planned(ahead, 1, ahead_arrival, ahead_tlast);
      while (now <= ahead_tlast) @(posedge clk);
      id = tb_block_new();
      tb_block_truncate(id, BEHIND_BEATS);
      send_planned(id, 0, arrival, tlast);
      tb_check(tlast + 1 >= ahead_tlast + longint'(latency), "block ends after the decode-complete ahead, so it is kept");
      record_response_due(record_address, due);
      check = due + 3;
      $display("[test] record response of block %0d due in cycle %0d, block %0d ready in cycle %0d", ahead, due, id,
               tlast + longint'(latency));
      tb_check(tlast + longint'(latency) < due, "block ready before the record response ahead of it");
    end

    // Decoded block and three one-beat blocks dropped for ENGINE_BUSY hold the four buffers.
    // All four are discarded at once, and a one-beat block sent while their buffers are cleared is dropped
    // for NO_BUFFER with the output idle.
    2: begin
      ring_check_block(ahead);
      send_planned(ahead, 0, ahead_arrival, ahead_tlast);
      while (now <= ahead_tlast) @(posedge clk);
      for (int index = 0; index < 3; index++) begin
        int busy;
        ring_check_beat(busy);
        send(busy, 0, BUSY_GAP);
      end
      tb_check(now + 1 < ahead_tlast + longint'(latency), "one-beat blocks end while the engine is busy");
      while (now < ahead_tlast + longint'(latency) + 20) @(posedge clk);
      ring_check_beat(id);
      send_planned(id, 0, arrival, tlast);
      check = arrival + 1 + 3;
      tb_check(arrival + 1 > ahead_tlast + longint'(latency) + 3 + 9, "the output has discarded the four blocks ahead");
    end

    // One-beat block dropped for ENGINE_BUSY, ready after the block ahead has been discarded
    default: begin
      ring_check_block(ahead);
      send_planned(ahead, 0, ahead_arrival, ahead_tlast);
      while (now <= ahead_tlast) @(posedge clk);
      ring_check_beat(id);
      send_planned(id, 0, arrival, tlast);
      check = tlast + longint'(handoff) + 3;
      tb_check(tlast + 1 < ahead_tlast + longint'(latency), "one-beat block ends while the engine is busy");
      tb_check(tlast + longint'(handoff) > ahead_tlast + longint'(latency) + 3, "the output has discarded the block ahead");
    end
  endcase
endtask

// Free a full ring with a consumer write whose access phase is two cycles before, one cycle before or in
// the cycle of the ring-full check, for four kinds of block
task automatic test_consumer_write_meets_ring_full_check();
  localparam int SLOTS = 4;
  localparam int RESPONSE_DELAY = 64;
  string kinds[4] = '{"decoded block, output idle", "decoded block behind a record response",
                      "drop for NO_BUFFER, output idle", "drop for ENGINE_BUSY, output idle"};
  int consumer;
  int passes;
  int hits[3];

  $display("[test] consumer writes around the ring-full check of four kinds of block");
  tb_consumer_follow(0);
  memory.b_delay_fixed = RESPONSE_DELAY;
  passes = 1;
  tb_cfg_enable(1);
  tb_cfg_passes(passes);
  for (int stream = 0; stream < int'(BUILD.streams); stream++) begin
    tb_cfg_ring(stream, ring_base(stream), stream == 0 ? SLOTS : (stream == 1 ? int'(RING_SLOTS) : 0), RING_STRIDE);
  end
  commit_config();

  // Fill the ring of stream 0
  $display("[test] three blocks fill the four-slot ring of stream 0");
  for (int index = 0; index < SLOTS - 1; index++) begin
    int id;
    ring_check_block(id);
    send(id, 0, 64);
  end
  wait_records(longint'(latency_of(1)) + 20_000);
  consumer = 0;
  check_producers(1);

  foreach (kinds[kind]) begin
    bit missed = 1'b0;

    // Run the NO_BUFFER case at more passes, so that the decoded block ahead holds the engine long enough
    if (ring_check_passes(kind) != passes) begin
      passes = ring_check_passes(kind);
      tb_cfg_passes(passes);
      commit_config();
    end

    for (int offset = -2; offset <= 0; offset++) begin
      int id;
      int producer;
      int no_buffer;
      int engine_busy;
      longint check;
      bit kept;
      bit model_kept;
      string name;
      string model_text;
      string design_text;

      producer = int'(tb_reg_expected(REG_PRODUCER, 0, 0));
      tb_check((producer + 1) % SLOTS == consumer, "ring of stream 0 full before the write");
      name = $sformatf("%s, access phase %0d cycles from the check", kinds[kind], offset);

      // Free one slot with the access phase at the offset from the planned check
      no_buffer = int'(tb_reg_expected(REG_COUNT_NO_BUFFER, 0, 0));
      engine_busy = int'(tb_reg_expected(REG_COUNT_ENGINE_BUSY, 0, 0));
      ring_check_case(kind, id, check);
      write_at(tb_reg(REG_CONSUMER, 0, 0), (producer + 2) % SLOTS, check + longint'(offset), name);
      consumer = (producer + 2) % SLOTS;
      wait_records(longint'(latency_of(passes)) + 20_000);

      // Give the design time to write a record that the model does not expect
      idle(6_000);

      // Check that the model drops the blocks as planned
      tb_check(tb_reg_expected(REG_COUNT_NO_BUFFER, 0, 0) == no_buffer + (kind == 2 ? 1 : 0),
               {name, ": model drops exactly the planned block for NO_BUFFER"});
      tb_check(tb_reg_expected(REG_COUNT_ENGINE_BUSY, 0, 0) == engine_busy + (kind == 2 ? 3 : (kind == 3 ? 1 : 0)),
               {name, ": model drops exactly the planned blocks for ENGINE_BUSY"});

      kept = record_in_slot(0, producer, id);
      model_kept = tb_block_discarded(id) == 0;
      model_text = model_kept ? "kept" : "discarded";
      design_text = kept ? "kept" : "discarded";
      $display("[case] %s: block %0d checked in cycle %0d (model %0d), write reaches the output in cycle %0d, model %s, design %s",
               name, id, check, tb_block_check_cycle(id), check + longint'(offset) + 1, model_text, design_text);
      tb_check(tb_block_check_cycle(id) == check, {name, ": model checks in the planned cycle"});
      tb_check(model_kept == (offset <= -2), {name, ": model sees a write exactly when its access phase is two cycles before the check"});
      if (kept != model_kept) $display("ERROR %s: design %s the block, model %s it", name, design_text, model_text);
      tb_check(kept == model_kept, {name, ": outcome as the model expects"});

      // A check sees every earlier write, so once a write is missed a later one is missed too
      if (missed && kept) $display("ERROR %s: the design sees a write later than one it missed", name);
      tb_check(!(missed && kept), {name, ": no write seen after a missed one"});
      if (!kept) missed = 1'b1;
      check_counter(REG_COUNT_RING_FULL, "ring-full counter");
      check_producers(2);

      // Fill the ring again after a discard
      if (!model_kept) begin
        ring_check_block(id);
        send(id, 0, 64);
        wait_records(longint'(latency_of(passes)) + 20_000);
      end
    end
  end

  // Show that every offset was hit
  hits[0] = tb_ring_checks(1);
  hits[1] = tb_ring_checks(2);
  hits[2] = tb_ring_checks(3);
  $display("[result] consumer writes reaching the output one cycle before the check %0d, in it %0d, one cycle after %0d",
           hits[0], hits[1], hits[2]);
  tb_check(hits[0] > 0, "a consumer write reaching the output one cycle before the check");
  tb_check(hits[1] > 0, "a consumer write reaching the output in the check cycle");
  tb_check(hits[2] > 0, "a consumer write reaching the output one cycle after the check");
  memory.b_delay_fixed = -1;
  check_counters();
endtask

task automatic run_rules_test(input string test, output bit found);
  found = 1'b1;
  case (test)
    "interrupt_cause_meets_its_clear": test_interrupt_cause_meets_its_clear();
    "commit_deferred_by_late_shadow_write": test_commit_deferred_by_late_shadow_write();
    "commit_merged_with_second_request": test_commit_merged_with_second_request();
    "commit_in_first_beat": test_commit_in_first_beat();
    "ring_change_meets_first_beat": test_ring_change_meets_first_beat();
    "statistics_window_past_eight_blocks": test_statistics_window_past_eight_blocks();
    "ring_index_limits": test_ring_index_limits();
    "header_candidates_at_first_beat": test_header_candidates_at_first_beat();
    "register_access_refused": test_register_access_refused();
    "raw_mode_at_block_boundaries": test_raw_mode_at_block_boundaries();
    "partial_strobes_write_whole_word": test_partial_strobes_write_whole_word();
    "sync_held_through_reset": test_sync_held_through_reset();
    "block_during_buffer_clear": test_block_during_buffer_clear();
    "engine_busy_at_tlast_boundary": test_engine_busy_at_tlast_boundary();
    "consumer_write_meets_ring_full_check": test_consumer_write_meets_ring_full_check();
    default: found = 1'b0;
  endcase
endtask

// Ranked list testbench

module tb_ranked_list;

  parameter int unsigned DEPTH = 10;
  parameter int unsigned KEY_W = 4;
  parameter int unsigned VALUE_W = 8;

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned KEY_MAX = (1 << KEY_W) - 1;
  localparam int unsigned VALUE_MAX = (1 << VALUE_W) - 1;
  localparam int unsigned RANDOM_CYCLES = 40_000;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned RESTART_LENGTHS[4] = '{1, 10, 11, 182};

  typedef enum int {
    VALUES_ASCENDING,
    VALUES_DESCENDING,
    VALUES_RANDOM
  } value_order_e;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  logic                            clear;
  logic                            insert;
  logic [  KEY_W-1:0]              key_in;
  logic [VALUE_W-1:0]              value_in;
  logic [  DEPTH-1:0][  KEY_W-1:0] key_out;
  logic [  DEPTH-1:0][VALUE_W-1:0] value_out;
  logic [COUNT_W-1:0]              count_out;
  logic                            overflow_out;
  logic [  DEPTH-1:0][  KEY_W-1:0] key_next;
  logic [  DEPTH-1:0][VALUE_W-1:0] value_next;
  logic [COUNT_W-1:0]              count_next;
  logic                            overflow_next;

  dnd_ranked_list #(
      .DEPTH  (DEPTH),
      .KEY_W  (KEY_W),
      .VALUE_W(VALUE_W)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .clear_i        (clear),
      .insert_i       (insert),
      .key_i          (key_in),
      .value_i        (value_in),
      .key_o          (key_out),
      .value_o        (value_out),
      .count_o        (count_out),
      .overflow_o     (overflow_out),
      .key_next_o     (key_next),
      .value_next_o   (value_next),
      .count_next_o   (count_next),
      .overflow_next_o(overflow_next)
  );

  // Reference: every entry inserted since the last clear, as {key, value}
  longint unsigned inserted               [$];
  bit              used_value             [int unsigned];
  bit              used_entry             [longint unsigned];
  value_order_e    value_order;
  int unsigned     next_value;

  int unsigned     cycle = 0;
  int unsigned     passed = 0;
  int unsigned     failed = 0;
  int unsigned     drops = 0;
  int unsigned     refusals = 0;
  int unsigned     key_ties = 0;
  int unsigned     clears_alone = 0;
  int unsigned     clears_with_insert = 0;
  int unsigned     resets = 0;
  int unsigned     longest_list = 0;

  function automatic longint unsigned entry_of(int unsigned key, int unsigned value);
    return (longint'(key) << VALUE_W) | longint'(value);
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("[tb_ranked_list] cycle %0d: FAIL %s", cycle, what);
      end
    end
  endfunction

  // Compare one set of outputs with the first DEPTH entries of a sorted list
  function automatic void compare_list(longint unsigned list[$], logic [DEPTH-1:0][KEY_W-1:0] keys,
                                       logic [DEPTH-1:0][VALUE_W-1:0] values,
                                       logic [COUNT_W-1:0] count, logic overflow, string which);
    longint unsigned sorted         [$];
    longint unsigned expected;
    int unsigned     expected_count;
    sorted = list;
    sorted.sort();
    expected_count = sorted.size() < DEPTH ? sorted.size() : DEPTH;
    check(int'(count) == expected_count, $sformatf(
          "%s count %0d, expected %0d", which, count, expected_count));
    check(overflow == (sorted.size() > DEPTH), $sformatf(
          "%s overflow %0b with %0d entries since the clear", which, overflow, sorted.size()));
    for (int unsigned i = 0; i < DEPTH; i++) begin
      expected = i < sorted.size() ? sorted[i] : 0;
      check(entry_of(keys[i], values[i]) == expected, $sformatf(
            "%s entry %0d is key %0d value %0d, expected key %0d value %0d",
            which,
            i,
            keys[i],
            values[i],
            expected >> VALUE_W,
            expected & VALUE_MAX
            ));
    end
  endfunction

  // Choose a value not yet inserted since the clear, or at least a new {key, value}
  function automatic int unsigned pick_value(int unsigned key, bit clearing);
    int unsigned value;
    if (clearing) begin
      used_value.delete();
      used_entry.delete();
    end
    if (used_value.size() <= VALUE_MAX) begin
      case (value_order)
        VALUES_ASCENDING: begin
          value = next_value;
          while (used_value.exists(value)) value = (value + 1) & VALUE_MAX;
        end
        VALUES_DESCENDING: begin
          value = next_value;
          while (used_value.exists(value)) value = (value + VALUE_MAX) & VALUE_MAX;
        end
        default: begin
          do value = $urandom_range(VALUE_MAX); while (used_value.exists(value));
        end
      endcase
    end else begin
      value = $urandom_range(VALUE_MAX);
      while (used_entry.exists(entry_of(key, value))) value = (value + 1) & VALUE_MAX;
    end
    next_value = value_order == VALUES_DESCENDING ? (value + VALUE_MAX) & VALUE_MAX :
        (value + 1) & VALUE_MAX;
    used_value[value] = 1'b1;
    used_entry[entry_of(key, value)] = 1'b1;
    return value;
  endfunction

  // A new {key, value} with the same key as another must still be distinct
  function automatic bit key_full(int unsigned key);
    for (int unsigned value = 0; value <= VALUE_MAX; value++) begin
      if (!used_entry.exists(entry_of(key, value))) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Note the cases that the drive of this cycle reaches
  function automatic void note_cases();
    longint unsigned new_entry;
    new_entry = entry_of(key_in, value_in);
    if (insert && !clear && count_out == COUNT_W'(DEPTH)) begin
      if (new_entry < entry_of(key_out[DEPTH-1], value_out[DEPTH-1])) drops++;
      else refusals++;
    end
    if (insert && !clear) begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (i < count_out && key_out[i] == key_in) begin
          key_ties++;
          break;
        end
      end
    end
    if (clear && !insert && count_out != '0) clears_alone++;
    if (clear && insert && count_out != '0) clears_with_insert++;
  endfunction

  // Drive one cycle, check before the edge and advance the reference
  task automatic step(bit do_clear, bit do_insert, int unsigned key = 0);
    longint unsigned following[$];
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("[tb_ranked_list] watchdog expired at cycle %0d", cycle);
      $fatal(1);
    end
    clear  = do_clear;
    insert = do_insert;
    key_in = KEY_W'(key);
    if (do_insert) begin
      while (!do_clear && key_full(key_in)) key_in = KEY_W'($urandom_range(KEY_MAX));
      value_in = VALUE_W'(pick_value(key_in, do_clear));
    end else begin
      value_in = VALUE_W'($urandom_range(VALUE_MAX));
      if (do_clear) begin
        used_value.delete();
        used_entry.delete();
      end
    end
    #1;
    compare_list(inserted, key_out, value_out, count_out, overflow_out, "held");
    if (!do_clear) following = inserted;
    if (do_insert) following.push_back(entry_of(key_in, value_in));
    compare_list(following, key_next, value_next, count_next, overflow_next, "next");
    note_cases();
    inserted = following;
    if (inserted.size() > longest_list) longest_list = inserted.size();
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) step(1'b0, 1'b0, $urandom_range(KEY_MAX));
  endtask

  task automatic clear_list(bit with_insert = 1'b0, int unsigned key = 0);
    step(1'b1, with_insert, key);
  endtask

  task automatic insert_keys(int unsigned keys[$]);
    foreach (keys[i]) step(1'b0, 1'b1, keys[i]);
  endtask

  function automatic void start_values(value_order_e order, int unsigned first);
    value_order = order;
    next_value  = first & VALUE_MAX;
  endfunction

  function automatic int unsigned random_key();
    return $urandom_range(KEY_MAX);
  endfunction

  task automatic insert_random(int unsigned entries, int unsigned key_span = KEY_MAX);
    repeat (entries) step(1'b0, 1'b1, $urandom_range(key_span));
  endtask

  // Pulse the asynchronous reset between edges and empty the reference with it
  task automatic pulse_reset(int unsigned cycles);
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    inserted.delete();
    used_value.delete();
    used_entry.delete();
    resets++;
    #1;
    check(count_out == '0 && !overflow_out && key_out == '0 && value_out == '0,
          "list empty at once in reset");
    repeat (cycles) begin
      step(1'b0, 1'b1, random_key());
      inserted.delete();
      used_value.delete();
      used_entry.delete();
    end
    @(negedge clk);
    clear  = 1'b0;
    insert = 1'b0;
    #2;
    rst_n = 1'b1;
  endtask

  function automatic void report(string name);
    $display("[tb_ranked_list] %s done at cycle %0d: %0d checks, %0d failed", name, cycle,
             passed + failed, failed);
  endfunction

  initial begin
    int unsigned seed;
    int unsigned keys [$];
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("[tb_ranked_list] DEPTH %0d, KEY_W %0d, VALUE_W %0d, seed %0d", DEPTH, KEY_W, VALUE_W,
             seed);

    rst_n    = 1'b0;
    clear    = 1'b0;
    insert   = 1'b0;
    key_in   = '0;
    value_in = '0;
    start_values(VALUES_RANDOM, 0);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle(2);

    // Fill in ascending values with two keys, then random values
    start_values(VALUES_ASCENDING, 0);
    repeat (2 * DEPTH + 3) step(1'b0, 1'b1, $urandom_range(1));
    clear_list();
    start_values(VALUES_RANDOM, 0);
    repeat (2 * DEPTH + 3) step(1'b0, 1'b1, KEY_MAX - $urandom_range(1));
    clear_list();
    start_values(VALUES_DESCENDING, VALUE_MAX);
    repeat (DEPTH + 2) step(1'b0, 1'b1, 3 & KEY_MAX);
    clear_list();
    report("key ties");

    // Let each new entry push the last one off a full list
    start_values(VALUES_RANDOM, 0);
    keys.delete();
    for (int unsigned i = 0; i < 3 * DEPTH; i++)
    keys.push_back(KEY_MAX - (i * KEY_MAX) / (3 * DEPTH));
    insert_keys(keys);
    clear_list();
    insert_random(DEPTH);
    insert_random(2 * DEPTH, KEY_MAX / 4);
    clear_list();
    report("entries falling off a full list");

    // Offer entries larger than all to a full list
    keys.delete();
    for (int unsigned i = 0; i < DEPTH; i++) keys.push_back($urandom_range(KEY_MAX / 2));
    insert_keys(keys);
    repeat (DEPTH + 3) step(1'b0, 1'b1, KEY_MAX);
    clear_list();
    start_values(VALUES_ASCENDING, 0);
    repeat (DEPTH) step(1'b0, 1'b1, 0);
    repeat (DEPTH) step(1'b0, 1'b1, 0);
    start_values(VALUES_RANDOM, 0);
    clear_list();
    report("entries larger than all");

    // Clear alone: empty, partial, full and overflowed lists
    clear_list();
    clear_list();
    insert_random(DEPTH / 2 + 1);
    clear_list();
    insert_random(DEPTH);
    clear_list();
    idle(1);
    insert_random(DEPTH + 4);
    clear_list();
    report("clear alone");

    // Clear with an insertion in the same cycle
    clear_list(1'b1, random_key());
    insert_random(DEPTH + 2);
    clear_list(1'b1, random_key());
    insert_random(DEPTH - 1);
    clear_list(1'b1, KEY_MAX);
    clear_list(1'b1, 0);
    clear_list();
    report("clear with insert");

    // Restart between rows (clear with the next first entry) and between blocks (clear, then a gap)
    foreach (RESTART_LENGTHS[i]) begin
      start_values(VALUES_ASCENDING, 0);
      repeat (3) begin
        clear_list(1'b1, random_key());
        insert_random(RESTART_LENGTHS[i] - 1);
      end
      clear_list();
      idle(2);
      repeat (3) begin
        insert_random(RESTART_LENGTHS[i]);
        clear_list();
        idle($urandom_range(1, 4));
      end
      report($sformatf("restarts after %0d insertions", RESTART_LENGTHS[i]));
    end

    // Insertions every cycle and with idle gaps
    start_values(VALUES_RANDOM, 0);
    insert_random(200);
    clear_list();
    for (int unsigned i = 0; i < 300; i++) begin
      if ($urandom_range(2) == 0) idle($urandom_range(1, 6));
      step(1'b0, 1'b1, random_key());
    end
    clear_list();
    report("back-to-back and gaps");

    // Reset in mid-run, in a partial and in an overflowed list
    insert_random(DEPTH / 2 + 1);
    pulse_reset(2);
    insert_random(DEPTH + 3);
    pulse_reset(1);
    step(1'b0, 1'b1, random_key());
    insert_random(DEPTH);
    clear_list();
    report("reset in mid-run");

    // Random traffic
    for (int unsigned i = 0; i < RANDOM_CYCLES; i++) begin
      int unsigned choice;
      choice = $urandom_range(99);
      if (choice < 2) begin
        clear_list($urandom_range(1), random_key());
      end else if (choice < 3 && $urandom_range(19) == 0) begin
        pulse_reset($urandom_range(0, 2));
      end else if (choice < 80) begin
        step(1'b0, 1'b1, i % 2000 < 1000 ? random_key() : $urandom_range(KEY_MAX < 3 ? KEY_MAX : 3
             ));
      end else begin
        idle(1);
      end
      if (i % 10_000 == 9_999) report($sformatf("%0d random cycles", i + 1));
    end

    // Cases reached by the run
    $display(
        "[tb_ranked_list] %0d drops, %0d refusals, %0d key ties, %0d and %0d clears, %0d resets",
        drops, refusals, key_ties, clears_alone, clears_with_insert, resets);
    check(drops > 100, $sformatf("%0d insertions pushed an entry off a full list", drops));
    check(refusals > 100, $sformatf("%0d insertions larger than a full list", refusals));
    check(key_ties > 100, $sformatf("%0d insertions tied on a held key", key_ties));
    check(clears_alone > 10, $sformatf("%0d clears of a nonempty list", clears_alone));
    check(clears_with_insert > 10, $sformatf(
          "%0d clears with an insertion of a nonempty list", clears_with_insert));
    check(resets > 2, $sformatf("%0d resets in mid-run", resets));
    check(longest_list >= 182, $sformatf("longest list %0d entries since a clear", longest_list));

    $display("[tb_ranked_list] %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

  // Ranked list cover points
  c_full_list_drops_last :
  cover property (@(posedge clk) disable iff (!rst_n)
      insert && !clear && count_out == COUNT_W'(DEPTH) &&
      {key_in, value_in} < {key_out[DEPTH-1], value_out[DEPTH-1]});
  c_full_list_refuses_largest :
  cover property (@(posedge clk) disable iff (!rst_n)
      insert && !clear && count_out == COUNT_W'(DEPTH) &&
      {key_in, value_in} > {key_out[DEPTH-1], value_out[DEPTH-1]});
  c_insert_at_front :
  cover property (@(posedge clk) disable iff (!rst_n)
      insert && !clear && count_out != '0 && {key_in, value_in} < {key_out[0], value_out[0]});
  c_clear_with_insert :
  cover property (@(posedge clk) disable iff (!rst_n) clear && insert && overflow_out);
  c_clear_overflowed :
  cover property (@(posedge clk) disable iff (!rst_n) clear && !insert && overflow_out);

endmodule

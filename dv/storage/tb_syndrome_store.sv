// Syndrome store testbench

module tb_syndrome_store #(
    parameter bit SMALL = 1'b0
);

  import dnd_pkg::*;

  localparam build_t BUILD = SMALL ? BUILD_SMALL : BUILD_DEFAULT;
  localparam int unsigned ROWS = BUILD.rows;
  localparam int unsigned COLS = BUILD.cols;
  localparam int unsigned RANDOM_CYCLES = 200_000;
  localparam int unsigned WATCHDOG_CYCLES = 300_000;
  localparam int unsigned SWAP_CYCLES = 2_000;

  typedef logic [INDEX_W-1:0] index_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic bind_valid;
  logic bind_bank;
  logic fill_col_rd_valid;
  logic fill_col_rd_bank;
  index_t fill_col_rd_index;
  syndromes_t fill_col_rd_data;
  logic fill_col_wr_valid;
  logic fill_col_wr_bank;
  index_t fill_col_wr_index;
  syndromes_t fill_col_wr_data;
  logic fill_row_wr_valid;
  logic fill_row_wr_bank;
  index_t fill_row_wr_index;
  syndromes_t fill_row_wr_syndrome;
  row_info_t fill_row_wr_info;
  logic fill_lost_valid;
  logic fill_lost_bank;
  index_t fill_lost_index;
  logic fill_missing_valid;
  logic fill_missing_bank;
  logic [INDEX_W:0] fill_missing_from;
  logic decode_bank;
  logic sched_col_rd_valid;
  index_t sched_col_rd_index;
  syndromes_t sched_col_rd_data;
  logic sched_row_rd_valid;
  index_t sched_row_rd_index;
  syndromes_t sched_row_rd_syndrome;
  row_info_t sched_row_rd_info;
  logic corr_col_rd_valid;
  index_t corr_col_rd_index;
  syndromes_t corr_col_rd_data;
  logic corr_col_wr_valid;
  index_t corr_col_wr_index;
  syndromes_t corr_col_wr_data;
  logic corr_row_rd_valid;
  index_t corr_row_rd_index;
  syndromes_t corr_row_rd_syndrome;
  logic corr_row_wr_valid;
  index_t corr_row_wr_index;
  syndromes_t corr_row_wr_syndrome;
  logic lost_clear;
  bitmap_t row_nonzero;
  bitmap_t col_nonzero;
  bitmap_t row_lost;

  dnd_syndrome_store #(
      .BUILD(BUILD)
  ) dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .bind_valid_i           (bind_valid),
      .bind_bank_i            (bind_bank),
      .fill_col_rd_valid_i    (fill_col_rd_valid),
      .fill_col_rd_bank_i     (fill_col_rd_bank),
      .fill_col_rd_index_i    (fill_col_rd_index),
      .fill_col_rd_data_o     (fill_col_rd_data),
      .fill_col_wr_valid_i    (fill_col_wr_valid),
      .fill_col_wr_bank_i     (fill_col_wr_bank),
      .fill_col_wr_index_i    (fill_col_wr_index),
      .fill_col_wr_data_i     (fill_col_wr_data),
      .fill_row_wr_valid_i    (fill_row_wr_valid),
      .fill_row_wr_bank_i     (fill_row_wr_bank),
      .fill_row_wr_index_i    (fill_row_wr_index),
      .fill_row_wr_syndrome_i (fill_row_wr_syndrome),
      .fill_row_wr_info_i     (fill_row_wr_info),
      .fill_lost_valid_i      (fill_lost_valid),
      .fill_lost_bank_i       (fill_lost_bank),
      .fill_lost_index_i      (fill_lost_index),
      .fill_missing_valid_i   (fill_missing_valid),
      .fill_missing_bank_i    (fill_missing_bank),
      .fill_missing_from_i    (fill_missing_from),
      .decode_bank_i          (decode_bank),
      .sched_col_rd_valid_i   (sched_col_rd_valid),
      .sched_col_rd_index_i   (sched_col_rd_index),
      .sched_col_rd_data_o    (sched_col_rd_data),
      .sched_row_rd_valid_i   (sched_row_rd_valid),
      .sched_row_rd_index_i   (sched_row_rd_index),
      .sched_row_rd_syndrome_o(sched_row_rd_syndrome),
      .sched_row_rd_info_o    (sched_row_rd_info),
      .corr_col_rd_valid_i    (corr_col_rd_valid),
      .corr_col_rd_index_i    (corr_col_rd_index),
      .corr_col_rd_data_o     (corr_col_rd_data),
      .corr_col_wr_valid_i    (corr_col_wr_valid),
      .corr_col_wr_index_i    (corr_col_wr_index),
      .corr_col_wr_data_i     (corr_col_wr_data),
      .corr_row_rd_valid_i    (corr_row_rd_valid),
      .corr_row_rd_index_i    (corr_row_rd_index),
      .corr_row_rd_syndrome_o (corr_row_rd_syndrome),
      .corr_row_wr_valid_i    (corr_row_wr_valid),
      .corr_row_wr_index_i    (corr_row_wr_index),
      .corr_row_wr_syndrome_i (corr_row_wr_syndrome),
      .lost_clear_i           (lost_clear),
      .row_nonzero_o          (row_nonzero),
      .col_nonzero_o          (col_nonzero),
      .row_lost_o             (row_lost)
  );

  always #1 clk = ~clk;

  // Reference model: entries present only while valid
  syndromes_t  model_col           [2][int unsigned];
  syndromes_t  model_row           [2][int unsigned];
  row_info_t   model_info          [2][int unsigned];
  bit          model_lost          [2][int unsigned];

  // Expected read data of the next cycle
  bit          expect_fill_col;
  syndromes_t  fill_col_expected;
  bit          expect_sched_col;
  syndromes_t  sched_col_expected;
  bit          expect_sched_row;
  syndromes_t  sched_row_expected;
  row_info_t   sched_info_expected;
  bit          expect_corr_col;
  syndromes_t  corr_col_expected;
  bit          expect_corr_row;
  syndromes_t  corr_row_expected;

  int unsigned cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned collisions = 0;
  int unsigned both_banks = 0;
  int unsigned binds = 0;
  int unsigned zero_writes = 0;
  int unsigned lost_clears = 0;
  int unsigned missing_sets = 0;
  int unsigned out_of_range = 0;
  bit          fill_bank = 1'b0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("[tb_syndrome_store] cycle %0d: FAIL %s", cycle, what);
      end
    end
  endfunction

  // Lanes at or above the parity count are dropped by the store
  function automatic syndromes_t keep_lanes(syndromes_t value, int unsigned parity);
    syndromes_t kept = '0;
    for (int lane = 0; lane < parity; lane++) begin
      kept[lane] = value[lane];
    end
    return kept;
  endfunction

  function automatic row_info_t keep_info(row_info_t value);
    row_info_t kept = '0;
    kept.overflow   = value.overflow;
    kept.flag_count = value.flag_count;
    for (int lane = 0; lane < BUILD.row_parity; lane++) begin
      kept.flag_pos[lane] = value.flag_pos[lane];
    end
    return kept;
  endfunction

  function automatic syndromes_t random_syndromes(int unsigned parity);
    syndromes_t value;
    for (int lane = 0; lane < MAX_PARITY; lane++) begin
      value[lane] = SYM_W'($urandom());
    end
    // Zero the stored lanes now and then, leaving noise above them
    if ($urandom_range(3) == 0) begin
      for (int lane = 0; lane < parity; lane++) begin
        value[lane] = '0;
      end
    end
    return value;
  endfunction

  function automatic row_info_t random_info();
    row_info_t value;
    value.overflow   = 1'($urandom());
    value.flag_count = COUNT_W'($urandom());
    for (int lane = 0; lane < MAX_PARITY; lane++) begin
      value.flag_pos[lane] = INDEX_W'($urandom());
    end
    return value;
  endfunction

  function automatic syndromes_t col_entry(bit bank, int unsigned index);
    if (model_col[bank].exists(index)) return model_col[bank][index];
    return '0;
  endfunction

  function automatic syndromes_t row_entry(bit bank, int unsigned index);
    if (model_row[bank].exists(index)) return model_row[bank][index];
    return '0;
  endfunction

  // Indices: mostly in range, clustered now and then to force collisions
  function automatic index_t pick_index(int unsigned size, bit allow_outside);
    if (allow_outside && $urandom_range(31) == 0) begin
      return index_t'($urandom_range(255, size));
    end
    if ($urandom_range(3) == 0) begin
      return index_t'($urandom_range(3));
    end
    return index_t'($urandom_range(size - 1));
  endfunction

  task automatic idle_inputs();
    bind_valid           = 1'b0;
    bind_bank            = 1'($urandom());
    fill_col_rd_valid    = 1'b0;
    fill_col_rd_bank     = 1'($urandom());
    fill_col_rd_index    = index_t'($urandom());
    fill_col_wr_valid    = 1'b0;
    fill_col_wr_bank     = 1'($urandom());
    fill_col_wr_index    = index_t'($urandom());
    fill_col_wr_data     = random_syndromes(MAX_PARITY);
    fill_row_wr_valid    = 1'b0;
    fill_row_wr_bank     = 1'($urandom());
    fill_row_wr_index    = index_t'($urandom());
    fill_row_wr_syndrome = random_syndromes(MAX_PARITY);
    fill_row_wr_info     = random_info();
    fill_lost_valid      = 1'b0;
    fill_lost_bank       = 1'($urandom());
    fill_lost_index      = index_t'($urandom());
    fill_missing_valid   = 1'b0;
    fill_missing_bank    = 1'($urandom());
    fill_missing_from    = (INDEX_W + 1)'($urandom());
    sched_col_rd_valid   = 1'b0;
    sched_col_rd_index   = index_t'($urandom());
    sched_row_rd_valid   = 1'b0;
    sched_row_rd_index   = index_t'($urandom());
    corr_col_rd_valid    = 1'b0;
    corr_col_rd_index    = index_t'($urandom());
    corr_col_wr_valid    = 1'b0;
    corr_col_wr_index    = index_t'($urandom());
    corr_col_wr_data     = random_syndromes(MAX_PARITY);
    corr_row_rd_valid    = 1'b0;
    corr_row_rd_index    = index_t'($urandom());
    corr_row_wr_valid    = 1'b0;
    corr_row_wr_index    = index_t'($urandom());
    corr_row_wr_syndrome = random_syndromes(MAX_PARITY);
    lost_clear           = 1'b0;
  endtask

  // Compare the outputs of this cycle
  task automatic check_outputs();
    bitmap_t expected_row_nonzero = '0;
    bitmap_t expected_col_nonzero = '0;
    bitmap_t expected_lost = '0;

    if (expect_fill_col) begin
      check(fill_col_rd_data == fill_col_expected, $sformatf(
            "fill column read %h, expected %h", fill_col_rd_data, fill_col_expected));
    end
    if (expect_sched_col) begin
      check(sched_col_rd_data == sched_col_expected, $sformatf(
            "scheduler column read %h, expected %h", sched_col_rd_data, sched_col_expected));
    end
    if (expect_sched_row) begin
      check(sched_row_rd_syndrome == sched_row_expected, $sformatf(
            "scheduler row read %h, expected %h", sched_row_rd_syndrome, sched_row_expected));
      check(sched_row_rd_info == sched_info_expected, $sformatf(
            "scheduler row info %h, expected %h", sched_row_rd_info, sched_info_expected));
    end
    if (expect_corr_col) begin
      check(corr_col_rd_data == corr_col_expected, $sformatf(
            "corrector column read %h, expected %h", corr_col_rd_data, corr_col_expected));
    end
    if (expect_corr_row) begin
      check(corr_row_rd_syndrome == corr_row_expected, $sformatf(
            "corrector row read %h, expected %h", corr_row_rd_syndrome, corr_row_expected));
    end

    for (int unsigned index = 0; index < MAX_DIM; index++) begin
      expected_row_nonzero[index] = row_entry(decode_bank, index) != '0;
      expected_col_nonzero[index] = col_entry(decode_bank, index) != '0;
      expected_lost[index] = model_lost[decode_bank].exists(index);
    end
    check(row_nonzero == expected_row_nonzero, $sformatf(
          "row nonzero flags of bank %0d", decode_bank));
    check(col_nonzero == expected_col_nonzero, $sformatf(
          "column nonzero flags of bank %0d", decode_bank));
    check(row_lost == expected_lost, $sformatf("lost flags of bank %0d", decode_bank));
  endtask

  // Apply the inputs of this cycle to the model, reads before writes. A read that meets a write of
  // the same entry returns an undefined word, so only the write is checked, by later reads.
  task automatic update_model();
    bit decode_write;
    bit fill_write;
    bit fill_col_collision;
    bit corr_col_collision;
    bit corr_row_collision;

    fill_col_collision = fill_col_rd_valid && fill_col_wr_valid
        && fill_col_rd_bank == fill_col_wr_bank && fill_col_rd_index == fill_col_wr_index
        && int'(fill_col_rd_index) < COLS;
    corr_col_collision = corr_col_rd_valid && corr_col_wr_valid
        && corr_col_rd_index == corr_col_wr_index && int'(corr_col_rd_index) < COLS;
    corr_row_collision = corr_row_rd_valid && corr_row_wr_valid
        && corr_row_rd_index == corr_row_wr_index && int'(corr_row_rd_index) < ROWS;

    expect_fill_col = fill_col_rd_valid && !fill_col_collision;
    expect_sched_col = sched_col_rd_valid;
    expect_sched_row = sched_row_rd_valid;
    expect_corr_col = corr_col_rd_valid && !corr_col_collision;
    expect_corr_row = corr_row_rd_valid && !corr_row_collision;
    fill_col_expected = col_entry(fill_col_rd_bank, fill_col_rd_index);
    sched_col_expected = col_entry(decode_bank, sched_col_rd_index);
    corr_col_expected = col_entry(decode_bank, corr_col_rd_index);
    sched_row_expected = row_entry(decode_bank, sched_row_rd_index);
    corr_row_expected = row_entry(decode_bank, corr_row_rd_index);
    sched_info_expected = model_info[decode_bank].exists(sched_row_rd_index) ?
        model_info[decode_bank][sched_row_rd_index] : '0;
    if (fill_col_rd_valid && int'(fill_col_rd_index) >= COLS) out_of_range++;

    // Count reads that meet a write of the same entry
    collisions += int'(fill_col_collision) + int'(corr_col_collision) + int'(corr_row_collision);

    // Clears first, then the writes and sets of the same cycle
    if (bind_valid) begin
      model_col[bind_bank].delete();
      model_row[bind_bank].delete();
      model_info[bind_bank].delete();
      model_lost[bind_bank].delete();
      binds++;
    end
    if (lost_clear) begin
      model_lost[decode_bank].delete();
      lost_clears++;
    end

    if (fill_col_wr_valid) begin
      model_col[fill_col_wr_bank][fill_col_wr_index] =
          keep_lanes(fill_col_wr_data, BUILD.col_parity);
      if (keep_lanes(fill_col_wr_data, BUILD.col_parity) == '0) zero_writes++;
    end
    if (corr_col_wr_valid) begin
      model_col[decode_bank][corr_col_wr_index] = keep_lanes(corr_col_wr_data, BUILD.col_parity);
    end
    if (fill_row_wr_valid) begin
      model_row[fill_row_wr_bank][fill_row_wr_index] =
          keep_lanes(fill_row_wr_syndrome, BUILD.row_parity);
      model_info[fill_row_wr_bank][fill_row_wr_index] = keep_info(fill_row_wr_info);
    end
    if (corr_row_wr_valid) begin
      model_row[decode_bank][corr_row_wr_index] =
          keep_lanes(corr_row_wr_syndrome, BUILD.row_parity);
    end
    if (fill_lost_valid) begin
      model_lost[fill_lost_bank][fill_lost_index] = 1'b1;
    end
    if (fill_missing_valid) begin
      for (int unsigned row = fill_missing_from; row < ROWS; row++) begin
        model_lost[fill_missing_bank][row] = 1'b1;
      end
      missing_sets++;
    end

    fill_write   = fill_col_wr_valid || fill_row_wr_valid;
    decode_write = corr_col_wr_valid || corr_row_wr_valid;
    if (fill_write && decode_write && fill_col_wr_bank != decode_bank) begin
      both_banks++;
    end
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("[tb_syndrome_store] watchdog expired at cycle %0d", cycle);
      $fatal(1);
    end
    check_outputs();
  endtask

  // Random legal traffic: the filling side on its bank, the decoding side on the other
  task automatic random_cycle();
    idle_inputs();
    decode_bank = !fill_bank;

    // Now and then let the decoding side look at the filling bank while it is quiet
    if ($urandom_range(15) == 0) begin
      decode_bank = fill_bank;
    end

    if ($urandom_range(499) == 0) begin
      bind_valid = 1'b1;
      bind_bank  = fill_bank;
    end

    if (decode_bank != fill_bank || $urandom_range(1) == 0) begin
      fill_col_rd_valid = $urandom_range(1);
      fill_col_rd_bank  = fill_bank;
      fill_col_rd_index = pick_index(COLS, 1'b1);
      fill_col_wr_valid = $urandom_range(1);
      fill_col_wr_bank  = fill_bank;
      fill_col_wr_index = $urandom_range(1) ? fill_col_rd_index : pick_index(COLS, 1'b0);
      if (int'(fill_col_wr_index) >= COLS) fill_col_wr_index = index_t'(COLS - 1);
      fill_col_wr_data = random_syndromes(BUILD.col_parity);
      fill_row_wr_valid = $urandom_range(7) == 0;
      fill_row_wr_bank = fill_bank;
      fill_row_wr_index = pick_index(ROWS, 1'b0);
      fill_row_wr_syndrome = random_syndromes(BUILD.row_parity);
      fill_lost_valid = $urandom_range(31) == 0;
      fill_lost_bank = fill_bank;
      fill_lost_index = pick_index(ROWS, 1'b0);
      fill_missing_valid = $urandom_range(1999) == 0;
      fill_missing_bank = fill_bank;
      fill_missing_from = (INDEX_W + 1)'($urandom_range(ROWS + 2));
    end

    if (decode_bank != fill_bank) begin
      if ($urandom_range(1)) begin
        sched_col_rd_valid = $urandom_range(1);
        sched_col_rd_index = pick_index(COLS, 1'b1);
      end else begin
        corr_col_rd_valid = $urandom_range(1);
        corr_col_rd_index = pick_index(COLS, 1'b1);
      end
      if ($urandom_range(1)) begin
        sched_row_rd_valid = $urandom_range(1);
        sched_row_rd_index = pick_index(ROWS, 1'b1);
      end else begin
        corr_row_rd_valid = $urandom_range(1);
        corr_row_rd_index = pick_index(ROWS, 1'b1);
      end
      corr_col_wr_valid = $urandom_range(1);
      corr_col_wr_index = $urandom_range(1) ? corr_col_rd_index : pick_index(COLS, 1'b0);
      if (int'(corr_col_wr_index) >= COLS) corr_col_wr_index = index_t'(COLS - 1);
      corr_col_wr_data  = random_syndromes(BUILD.col_parity);
      corr_row_wr_valid = $urandom_range(1);
      corr_row_wr_index = $urandom_range(1) ? corr_row_rd_index : pick_index(ROWS, 1'b0);
      if (int'(corr_row_wr_index) >= ROWS) corr_row_wr_index = index_t'(ROWS - 1);
      corr_row_wr_syndrome = random_syndromes(BUILD.row_parity);
      lost_clear = $urandom_range(999) == 0;
    end else begin
      // Reads of the filling bank from the decoding side, with its own ports quiet
      sched_row_rd_valid = $urandom_range(1);
      sched_row_rd_index = pick_index(ROWS, 1'b1);
    end

    // Drop a scheduler read that meets another client's write of its entry
    if (sched_col_rd_valid && corr_col_wr_valid && sched_col_rd_index == corr_col_wr_index) begin
      sched_col_rd_valid = 1'b0;
    end
    if (sched_row_rd_valid && corr_row_wr_valid && sched_row_rd_index == corr_row_wr_index) begin
      sched_row_rd_valid = 1'b0;
    end
    if (sched_row_rd_valid && fill_row_wr_valid && fill_row_wr_bank == decode_bank
        && sched_row_rd_index == fill_row_wr_index) begin
      sched_row_rd_valid = 1'b0;
    end
  endtask

  // Read every entry of both banks through the decoding side
  task automatic sweep(string label);
    int unsigned mismatches_before = failed;
    for (int bank = 0; bank < 2; bank++) begin
      for (int unsigned index = 0; index < MAX_DIM; index++) begin
        step();
        idle_inputs();
        decode_bank        = 1'(bank);
        sched_col_rd_valid = 1'b1;
        sched_col_rd_index = index_t'(index);
        sched_row_rd_valid = 1'b1;
        sched_row_rd_index = index_t'(index);
        update_model();
      end
    end
    step();
    idle_inputs();
    update_model();
    $display("[tb_syndrome_store] %s: both banks swept, %0d mismatches", label,
             failed - mismatches_before);
  endtask

  // Fill a bank with nonzero entries and lost rows
  task automatic dirty(bit bank);
    for (int unsigned index = 0; index < ROWS || index < COLS; index++) begin
      step();
      idle_inputs();
      decode_bank = !bank;
      fill_col_wr_valid = int'(index) < COLS;
      fill_col_wr_bank = bank;
      fill_col_wr_index = index_t'(index);
      fill_col_wr_data = random_syndromes(MAX_PARITY) | syndromes_t'(1);
      fill_row_wr_valid = int'(index) < ROWS;
      fill_row_wr_bank = bank;
      fill_row_wr_index = index_t'(index);
      fill_row_wr_syndrome = random_syndromes(MAX_PARITY) | syndromes_t'(1);
      fill_lost_valid = int'(index) < ROWS && index % 3 == 0;
      fill_lost_bank = bank;
      fill_lost_index = index_t'(index);
      update_model();
    end
  endtask

  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("[tb_syndrome_store] seed %0d, %0d rows, %0d columns, parity %0d and %0d", seed, ROWS,
             COLS, BUILD.row_parity, BUILD.col_parity);

    // Hold reset with noise on the inputs
    idle_inputs();
    decode_bank = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    update_model();

    // Nothing is valid after reset
    sweep("after reset");

    // Bind clears one bank in one cycle and leaves the other
    $display("[tb_syndrome_store] bind");
    dirty(1'b0);
    dirty(1'b1);
    sweep("both banks written");
    step();
    idle_inputs();
    decode_bank = 1'b1;
    bind_valid  = 1'b1;
    bind_bank   = 1'b0;
    update_model();
    sweep("bank 0 bound");
    check(binds == 1, "one bind so far");

    // Random traffic with bank swaps
    $display("[tb_syndrome_store] random traffic, %0d cycles", RANDOM_CYCLES);
    for (int unsigned count = 0; count < RANDOM_CYCLES; count++) begin
      step();
      if (count % SWAP_CYCLES == SWAP_CYCLES - 1) begin
        fill_bank = !fill_bank;
      end
      random_cycle();
      update_model();
      if (count % 50_000 == 49_999) begin
        $display("[tb_syndrome_store] cycle %0d: %0d checks, %0d collisions, %0d binds", cycle,
                 passed + failed, collisions, binds);
      end
    end
    step();
    idle_inputs();
    update_model();
    sweep("after random traffic");

    // Coverage of the random run
    check(collisions > 1000, $sformatf("%0d reads of an entry written in the same cycle", collisions
          ));
    check(both_banks > 1000, $sformatf("%0d cycles writing both banks", both_banks));
    check(binds > 100, $sformatf("%0d binds", binds));
    check(zero_writes > 1000, $sformatf("%0d all-zero writes", zero_writes));
    check(lost_clears > 50, $sformatf("%0d lost clears", lost_clears));
    check(missing_sets > 20, $sformatf("%0d missing-row sets", missing_sets));
    check(out_of_range > 100, $sformatf("%0d reads past the geometry", out_of_range));

    $display("[tb_syndrome_store] %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule

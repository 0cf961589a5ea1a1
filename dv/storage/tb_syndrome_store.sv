// Syndrome store testbench

module tb_syndrome_store #(
    parameter bit SMALL = 1'b0,
    parameter int unsigned ENGINES = 2
);

  import dnd_pkg::*;

  localparam build_t BASE = SMALL ? BUILD_SMALL : BUILD_DEFAULT;
  localparam build_t BUILD = '{
      rows: BASE.rows,
      cols: BASE.cols,
      row_parity: BASE.row_parity,
      col_parity: BASE.col_parity,
      chien_lanes: BASE.chien_lanes,
      streams: BASE.streams,
      engines: ENGINES
  };
  localparam int unsigned ROWS = BUILD.rows;
  localparam int unsigned COLS = BUILD.cols;
  localparam int unsigned BANKS = syndrome_banks(BUILD);
  localparam int unsigned RANDOM_CYCLES = 200_000;
  localparam int unsigned WATCHDOG_CYCLES = 300_000;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [BANK_W-1:0] bank_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic bind_valid;
  bank_t bind_bank;
  logic fill_col_rd_valid;
  bank_t fill_col_rd_bank;
  index_t fill_col_rd_index;
  syndromes_t fill_col_rd_data;
  logic fill_col_wr_valid;
  bank_t fill_col_wr_bank;
  index_t fill_col_wr_index;
  syndromes_t fill_col_wr_data;
  logic fill_row_wr_valid;
  bank_t fill_row_wr_bank;
  index_t fill_row_wr_index;
  syndromes_t fill_row_wr_syndrome;
  row_info_t fill_row_wr_info;
  logic fill_lost_valid;
  bank_t fill_lost_bank;
  index_t fill_lost_index;
  logic fill_missing_valid;
  bank_t fill_missing_bank;
  logic [INDEX_W:0] fill_missing_from;
  logic [MAX_ENGINES-1:0] decode_valid;
  bank_t [MAX_ENGINES-1:0] decode_bank;
  logic [MAX_ENGINES-1:0] sched_col_rd_valid;
  index_t [MAX_ENGINES-1:0] sched_col_rd_index;
  syndromes_t [MAX_ENGINES-1:0] sched_col_rd_data;
  logic [MAX_ENGINES-1:0] sched_row_rd_valid;
  index_t [MAX_ENGINES-1:0] sched_row_rd_index;
  syndromes_t [MAX_ENGINES-1:0] sched_row_rd_syndrome;
  row_info_t [MAX_ENGINES-1:0] sched_row_rd_info;
  logic [MAX_ENGINES-1:0] corr_col_rd_valid;
  index_t [MAX_ENGINES-1:0] corr_col_rd_index;
  syndromes_t [MAX_ENGINES-1:0] corr_col_rd_data;
  logic [MAX_ENGINES-1:0] corr_col_wr_valid;
  index_t [MAX_ENGINES-1:0] corr_col_wr_index;
  syndromes_t [MAX_ENGINES-1:0] corr_col_wr_data;
  logic [MAX_ENGINES-1:0] corr_row_rd_valid;
  index_t [MAX_ENGINES-1:0] corr_row_rd_index;
  syndromes_t [MAX_ENGINES-1:0] corr_row_rd_syndrome;
  logic [MAX_ENGINES-1:0] corr_row_wr_valid;
  index_t [MAX_ENGINES-1:0] corr_row_wr_index;
  syndromes_t [MAX_ENGINES-1:0] corr_row_wr_syndrome;
  logic [MAX_ENGINES-1:0] lost_clear;
  bitmap_t [MAX_ENGINES-1:0] row_nonzero;
  bitmap_t [MAX_ENGINES-1:0] col_nonzero;
  bitmap_t [MAX_ENGINES-1:0] row_lost;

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
      .decode_valid_i         (decode_valid),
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
  syndromes_t model_col[BANK_COUNT][int unsigned];
  syndromes_t model_row[BANK_COUNT][int unsigned];
  row_info_t model_info[BANK_COUNT][int unsigned];
  bit model_lost[BANK_COUNT][int unsigned];

  // Bank lifecycle as the ingest and the schedulers drive it
  typedef enum {
    BANK_FREE,
    BANK_FILLING,
    BANK_DECODING
  } bank_role_e;

  bank_role_e role[BANK_COUNT];

  // Expected read data of the next cycle
  bit expect_fill_col;
  syndromes_t fill_col_expected;
  bit [MAX_ENGINES-1:0] expect_sched_col;
  syndromes_t [MAX_ENGINES-1:0] sched_col_expected;
  bit [MAX_ENGINES-1:0] expect_sched_row;
  syndromes_t [MAX_ENGINES-1:0] sched_row_expected;
  row_info_t [MAX_ENGINES-1:0] sched_info_expected;
  bit [MAX_ENGINES-1:0] expect_corr_col;
  syndromes_t [MAX_ENGINES-1:0] corr_col_expected;
  bit [MAX_ENGINES-1:0] expect_corr_row;
  syndromes_t [MAX_ENGINES-1:0] corr_row_expected;

  int unsigned cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned collisions = 0;
  int unsigned binds = 0;
  int unsigned decodes = 0;
  int unsigned zero_writes = 0;
  int unsigned lost_clears = 0;
  int unsigned missing_sets = 0;
  int unsigned out_of_range = 0;
  int unsigned both_engines = 0;
  int unsigned three_banks = 0;
  int unsigned freed_bind_same = 0;
  int unsigned freed_bind_other = 0;
  int unsigned ignored_accesses = 0;
  int unsigned bank_uses[BANK_COUNT];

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
    kept.score      = value.score;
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

  // Row info as the ingest writes it: at most the row parity of candidates, a full list under an
  // overflow, and a score from zero to its largest value, the ends now and then
  function automatic row_info_t random_info();
    row_info_t value;
    automatic int unsigned score_max = MAX_RANK * BUILD.cols;
    value.overflow   = $urandom_range(3) == 0;
    value.flag_count = value.overflow ? COUNT_W'(BUILD.row_parity) :
        COUNT_W'($urandom_range(BUILD.row_parity));
    for (int lane = 0; lane < MAX_PARITY; lane++) begin
      value.flag_pos[lane] = INDEX_W'($urandom());
    end
    case ($urandom_range(7))
      0: value.score = '0;
      1: value.score = SCORE_W'(score_max);
      default: value.score = SCORE_W'($urandom_range(score_max));
    endcase
    return value;
  endfunction

  function automatic syndromes_t col_entry(int bank, int unsigned index);
    if (bank < BANKS && model_col[bank].exists(index)) return model_col[bank][index];
    return '0;
  endfunction

  function automatic syndromes_t row_entry(int bank, int unsigned index);
    if (bank < BANKS && model_row[bank].exists(index)) return model_row[bank][index];
    return '0;
  endfunction

  function automatic row_info_t info_entry(int bank, int unsigned index);
    if (bank < BANKS && model_info[bank].exists(index)) return model_info[bank][index];
    return '0;
  endfunction

  function automatic bit lost_entry(int bank, int unsigned index);
    return bank < BANKS && model_lost[bank].exists(index);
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

  // Banks in a role, in random order
  function automatic int pick_bank(bank_role_e wanted);
    int candidates[$];
    for (int bank = 0; bank < BANKS; bank++) begin
      if (role[bank] == wanted) candidates.push_back(bank);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // Drive idle ports with noise. The decode registers of a built engine hold their value, and an
  // absent engine's ports carry noise that the store must ignore.
  task automatic idle_inputs();
    bind_valid           = 1'b0;
    bind_bank            = bank_t'($urandom());
    fill_col_rd_valid    = 1'b0;
    fill_col_rd_bank     = bank_t'($urandom());
    fill_col_rd_index    = index_t'($urandom());
    fill_col_wr_valid    = 1'b0;
    fill_col_wr_bank     = bank_t'($urandom());
    fill_col_wr_index    = index_t'($urandom());
    fill_col_wr_data     = random_syndromes(MAX_PARITY);
    fill_row_wr_valid    = 1'b0;
    fill_row_wr_bank     = bank_t'($urandom());
    fill_row_wr_index    = index_t'($urandom());
    fill_row_wr_syndrome = random_syndromes(MAX_PARITY);
    fill_row_wr_info     = random_info();
    fill_lost_valid      = 1'b0;
    fill_lost_bank       = bank_t'($urandom());
    fill_lost_index      = index_t'($urandom());
    fill_missing_valid   = 1'b0;
    fill_missing_bank    = bank_t'($urandom());
    fill_missing_from    = (INDEX_W + 1)'($urandom());
    for (int engine = 0; engine < MAX_ENGINES; engine++) begin
      sched_col_rd_valid[engine]   = 1'b0;
      sched_col_rd_index[engine]   = index_t'($urandom());
      sched_row_rd_valid[engine]   = 1'b0;
      sched_row_rd_index[engine]   = index_t'($urandom());
      corr_col_rd_valid[engine]    = 1'b0;
      corr_col_rd_index[engine]    = index_t'($urandom());
      corr_col_wr_valid[engine]    = 1'b0;
      corr_col_wr_index[engine]    = index_t'($urandom());
      corr_col_wr_data[engine]     = random_syndromes(MAX_PARITY);
      corr_row_rd_valid[engine]    = 1'b0;
      corr_row_rd_index[engine]    = index_t'($urandom());
      corr_row_wr_valid[engine]    = 1'b0;
      corr_row_wr_index[engine]    = index_t'($urandom());
      corr_row_wr_syndrome[engine] = random_syndromes(MAX_PARITY);
      lost_clear[engine]           = 1'b0;
      if (engine >= ENGINES) begin
        decode_valid[engine]       = 1'($urandom());
        decode_bank[engine]        = bank_t'($urandom());
        sched_col_rd_valid[engine] = 1'($urandom());
        sched_row_rd_valid[engine] = 1'($urandom());
        corr_col_rd_valid[engine]  = 1'($urandom());
        corr_col_wr_valid[engine]  = 1'($urandom());
        corr_row_rd_valid[engine]  = 1'($urandom());
        corr_row_wr_valid[engine]  = 1'($urandom());
        lost_clear[engine]         = $urandom_range(15) == 0;
      end
    end
  endtask

  // Compare the outputs of this cycle
  task automatic check_outputs();
    bitmap_t expected_row_nonzero;
    bitmap_t expected_col_nonzero;
    bitmap_t expected_lost;

    if (expect_fill_col) begin
      check(fill_col_rd_data == fill_col_expected, $sformatf(
            "fill column read %h, expected %h", fill_col_rd_data, fill_col_expected));
    end

    for (int engine = 0; engine < MAX_ENGINES; engine++) begin
      if (expect_sched_col[engine]) begin
        check(sched_col_rd_data[engine] == sched_col_expected[engine], $sformatf(
              "engine %0d scheduler column read %h, expected %h",
              engine,
              sched_col_rd_data[engine],
              sched_col_expected[engine]
              ));
      end
      if (expect_sched_row[engine]) begin
        check(sched_row_rd_syndrome[engine] == sched_row_expected[engine], $sformatf(
              "engine %0d scheduler row read %h, expected %h",
              engine,
              sched_row_rd_syndrome[engine],
              sched_row_expected[engine]
              ));
        check(sched_row_rd_info[engine] == sched_info_expected[engine], $sformatf(
              "engine %0d scheduler row info %h, expected %h",
              engine,
              sched_row_rd_info[engine],
              sched_info_expected[engine]
              ));
      end
      if (expect_corr_col[engine]) begin
        check(corr_col_rd_data[engine] == corr_col_expected[engine], $sformatf(
              "engine %0d corrector column read %h, expected %h",
              engine,
              corr_col_rd_data[engine],
              corr_col_expected[engine]
              ));
      end
      if (expect_corr_row[engine]) begin
        check(corr_row_rd_syndrome[engine] == corr_row_expected[engine], $sformatf(
              "engine %0d corrector row read %h, expected %h",
              engine,
              corr_row_rd_syndrome[engine],
              corr_row_expected[engine]
              ));
      end

      // Flags of the bank the engine names, and nothing from an absent engine
      expected_row_nonzero = '0;
      expected_col_nonzero = '0;
      expected_lost = '0;
      if (engine < ENGINES) begin
        for (int unsigned index = 0; index < MAX_DIM; index++) begin
          expected_row_nonzero[index] = row_entry(decode_bank[engine], index) != '0;
          expected_col_nonzero[index] = col_entry(decode_bank[engine], index) != '0;
          expected_lost[index] = lost_entry(decode_bank[engine], index);
        end
      end else begin
        check(
            sched_col_rd_data[engine] == '0 && sched_row_rd_syndrome[engine] == '0
                  && sched_row_rd_info[engine] == '0 && corr_col_rd_data[engine] == '0
                  && corr_row_rd_syndrome[engine] == '0,
            $sformatf("absent engine %0d reads zero", engine));
      end
      check(row_nonzero[engine] == expected_row_nonzero, $sformatf(
            "engine %0d row nonzero flags of bank %0d", engine, decode_bank[engine]));
      check(col_nonzero[engine] == expected_col_nonzero, $sformatf(
            "engine %0d column nonzero flags of bank %0d", engine, decode_bank[engine]));
      check(row_lost[engine] == expected_lost, $sformatf(
            "engine %0d lost flags of bank %0d", engine, decode_bank[engine]));
    end
  endtask

  // Apply the inputs of this cycle to the model, reads before writes. A read that meets a write of
  // the same entry returns an undefined word, so only the write is checked, by later reads.
  task automatic update_model();
    bit fill_col_collision;
    bit [MAX_ENGINES-1:0] corr_col_collision;
    bit [MAX_ENGINES-1:0] corr_row_collision;
    bit [MAX_ENGINES-1:0] active;
    bit fill_active;

    fill_col_collision = fill_col_rd_valid && fill_col_wr_valid
        && fill_col_rd_bank == fill_col_wr_bank && fill_col_rd_index == fill_col_wr_index
        && int'(fill_col_rd_index) < COLS;
    expect_fill_col = fill_col_rd_valid && !fill_col_collision;
    fill_col_expected = col_entry(fill_col_rd_bank, fill_col_rd_index);
    if (fill_col_rd_valid && int'(fill_col_rd_index) >= COLS) out_of_range++;
    collisions += int'(fill_col_collision);

    for (int engine = 0; engine < MAX_ENGINES; engine++) begin
      bit built;
      int bank;
      built = engine < ENGINES;
      bank = decode_bank[engine];
      corr_col_collision[engine] = corr_col_rd_valid[engine] && corr_col_wr_valid[engine]
          && corr_col_rd_index[engine] == corr_col_wr_index[engine]
          && int'(corr_col_rd_index[engine]) < COLS;
      corr_row_collision[engine] = corr_row_rd_valid[engine] && corr_row_wr_valid[engine]
          && corr_row_rd_index[engine] == corr_row_wr_index[engine]
          && int'(corr_row_rd_index[engine]) < ROWS;
      expect_sched_col[engine] = built && sched_col_rd_valid[engine];
      expect_sched_row[engine] = built && sched_row_rd_valid[engine];
      expect_corr_col[engine] = built && corr_col_rd_valid[engine] && !corr_col_collision[engine];
      expect_corr_row[engine] = built && corr_row_rd_valid[engine] && !corr_row_collision[engine];
      sched_col_expected[engine] = col_entry(bank, sched_col_rd_index[engine]);
      corr_col_expected[engine] = col_entry(bank, corr_col_rd_index[engine]);
      sched_row_expected[engine] = row_entry(bank, sched_row_rd_index[engine]);
      corr_row_expected[engine] = row_entry(bank, corr_row_rd_index[engine]);
      sched_info_expected[engine] = info_entry(bank, sched_row_rd_index[engine]);
      if (built) begin
        collisions += int'(corr_col_collision[engine]) + int'(corr_row_collision[engine]);
      end
      active[engine] = built && decode_valid[engine] && (sched_col_rd_valid[engine]
          || sched_row_rd_valid[engine] || corr_col_rd_valid[engine] || corr_col_wr_valid[engine]
          || corr_row_rd_valid[engine] || corr_row_wr_valid[engine]);
      if (!built && (sched_col_rd_valid[engine] || corr_col_wr_valid[engine]
          || corr_row_wr_valid[engine] || lost_clear[engine])) begin
        ignored_accesses++;
      end
    end

    // Count the cycles that use several banks at once
    fill_active = fill_col_rd_valid || fill_col_wr_valid || fill_row_wr_valid;
    if (active[0] && active[1]) both_engines++;
    if (active[0] && active[1] && fill_active) three_banks++;

    // Clears first, then the writes and sets of the same cycle
    if (bind_valid) begin
      model_col[bind_bank].delete();
      model_row[bind_bank].delete();
      model_info[bind_bank].delete();
      model_lost[bind_bank].delete();
      binds++;
    end
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (lost_clear[engine]) begin
        model_lost[decode_bank[engine]].delete();
        lost_clears++;
      end
    end

    if (fill_col_wr_valid) begin
      model_col[fill_col_wr_bank][fill_col_wr_index] =
          keep_lanes(fill_col_wr_data, BUILD.col_parity);
      if (keep_lanes(fill_col_wr_data, BUILD.col_parity) == '0) zero_writes++;
    end
    if (fill_row_wr_valid) begin
      model_row[fill_row_wr_bank][fill_row_wr_index] =
          keep_lanes(fill_row_wr_syndrome, BUILD.row_parity);
      model_info[fill_row_wr_bank][fill_row_wr_index] = keep_info(fill_row_wr_info);
    end
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (corr_col_wr_valid[engine]) begin
        model_col[decode_bank[engine]][corr_col_wr_index[engine]] =
            keep_lanes(corr_col_wr_data[engine], BUILD.col_parity);
      end
      if (corr_row_wr_valid[engine]) begin
        model_row[decode_bank[engine]][corr_row_wr_index[engine]] =
            keep_lanes(corr_row_wr_syndrome[engine], BUILD.row_parity);
      end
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

  // One idle cycle
  task automatic quiet();
    step();
    idle_inputs();
    update_model();
  endtask

  // Lifecycle moves of one cycle
  task automatic bind_bank_now(int bank);
    bind_valid = 1'b1;
    bind_bank  = bank_t'(bank);
    role[bank] = BANK_FILLING;
    bank_uses[bank]++;
  endtask

  task automatic start_decode(int engine, int bank);
    decode_valid[engine] = 1'b1;
    decode_bank[engine]  = bank_t'(bank);
    role[bank]           = BANK_DECODING;
    decodes++;
  endtask

  // The decode register keeps naming the bank after the decode, as the scheduler leaves it
  task automatic end_decode(int engine);
    decode_valid[engine]      = 1'b0;
    role[decode_bank[engine]] = BANK_FREE;
  endtask

  // Random traffic of one engine on its bank
  task automatic engine_traffic(int engine);
    if ($urandom_range(1)) begin
      sched_col_rd_valid[engine] = $urandom_range(1);
      sched_col_rd_index[engine] = pick_index(COLS, 1'b1);
    end else begin
      corr_col_rd_valid[engine] = $urandom_range(1);
      corr_col_rd_index[engine] = pick_index(COLS, 1'b1);
    end
    if ($urandom_range(1)) begin
      sched_row_rd_valid[engine] = $urandom_range(1);
      sched_row_rd_index[engine] = pick_index(ROWS, 1'b1);
    end else begin
      corr_row_rd_valid[engine] = $urandom_range(1);
      corr_row_rd_index[engine] = pick_index(ROWS, 1'b1);
    end
    corr_col_wr_valid[engine] = $urandom_range(1);
    corr_col_wr_index[engine] = $urandom_range(1) ? corr_col_rd_index[engine] :
        pick_index(COLS, 1'b0);
    if (int'(corr_col_wr_index[engine]) >= COLS) corr_col_wr_index[engine] = index_t'(COLS - 1);
    corr_col_wr_data[engine] = random_syndromes(BUILD.col_parity);
    corr_row_wr_valid[engine] = $urandom_range(1);
    corr_row_wr_index[engine] = $urandom_range(1) ? corr_row_rd_index[engine] :
        pick_index(ROWS, 1'b0);
    if (int'(corr_row_wr_index[engine]) >= ROWS) corr_row_wr_index[engine] = index_t'(ROWS - 1);
    corr_row_wr_syndrome[engine] = random_syndromes(BUILD.row_parity);
    lost_clear[engine] = $urandom_range(999) == 0;

    // Drop a scheduler read that meets the corrector's write of its entry
    if (sched_col_rd_valid[engine] && corr_col_wr_valid[engine]
        && sched_col_rd_index[engine] == corr_col_wr_index[engine]) begin
      sched_col_rd_valid[engine] = 1'b0;
    end
    if (sched_row_rd_valid[engine] && corr_row_wr_valid[engine]
        && sched_row_rd_index[engine] == corr_row_wr_index[engine]) begin
      sched_row_rd_valid[engine] = 1'b0;
    end
  endtask

  // Random ingest traffic, each access on one of the filling banks
  task automatic fill_traffic();
    int bank;
    bank = pick_bank(BANK_FILLING);
    if (bank < 0) return;
    fill_col_rd_valid = $urandom_range(1);
    fill_col_rd_bank  = bank_t'(bank);
    fill_col_rd_index = pick_index(COLS, 1'b1);
    fill_col_wr_valid = $urandom_range(1);
    fill_col_wr_bank  = bank_t'(bank);
    fill_col_wr_index = $urandom_range(1) ? fill_col_rd_index : pick_index(COLS, 1'b0);
    if (int'(fill_col_wr_index) >= COLS) fill_col_wr_index = index_t'(COLS - 1);
    fill_col_wr_data = random_syndromes(BUILD.col_parity);
    bank = pick_bank(BANK_FILLING);
    fill_row_wr_valid = $urandom_range(7) == 0;
    fill_row_wr_bank = bank_t'(bank);
    fill_row_wr_index = pick_index(ROWS, 1'b0);
    fill_row_wr_syndrome = random_syndromes(BUILD.row_parity);
    bank = pick_bank(BANK_FILLING);
    fill_lost_valid = $urandom_range(31) == 0;
    fill_lost_bank = bank_t'(bank);
    fill_lost_index = pick_index(ROWS, 1'b0);
    fill_missing_valid = $urandom_range(1999) == 0;
    fill_missing_bank = bank_t'(bank);
    fill_missing_from = (INDEX_W + 1)'($urandom_range(ROWS + 2));
  endtask

  // Bank lifecycle: bind a free bank, hand a filling bank to an idle engine, end a decode, and
  // drop a filling block now and then. The end of a decode often meets a bind, of the bank just
  // freed or of another, and the ingest binds at most one bank a cycle.
  task automatic lifecycle();
    int bank;
    int other;
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (decode_valid[engine] && $urandom_range(299) == 0) begin
        bank = decode_bank[engine];
        end_decode(engine);
        other = pick_bank(BANK_FREE);
        if (!bind_valid && $urandom_range(1)) begin
          bind_bank_now(bank);
          freed_bind_same++;
        end else if (!bind_valid && other != bank) begin
          bind_bank_now(other);
          freed_bind_other++;
        end
      end
    end
    if (!bind_valid && $urandom_range(199) == 0) begin
      bank = pick_bank(BANK_FREE);
      if (bank >= 0) bind_bank_now(bank);
    end
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (!decode_valid[engine] && $urandom_range(99) == 0) begin
        bank = pick_bank(BANK_FILLING);
        if (bank >= 0 && !(bind_valid && bind_bank == bank_t'(bank))) start_decode(engine, bank);
      end
    end
    if ($urandom_range(699) == 0) begin
      bank = pick_bank(BANK_FILLING);
      if (bank >= 0 && !(bind_valid && bind_bank == bank_t'(bank))) role[bank] = BANK_FREE;
    end
  endtask

  task automatic random_cycle();
    idle_inputs();
    lifecycle();
    fill_traffic();
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (decode_valid[engine]) engine_traffic(engine);
    end
  endtask

  // Read every entry of a decoding bank through an engine's scheduler ports
  task automatic sweep(int engine, string label);
    int unsigned mismatches_before = failed;
    for (int unsigned index = 0; index < MAX_DIM; index++) begin
      step();
      idle_inputs();
      sched_col_rd_valid[engine] = 1'b1;
      sched_col_rd_index[engine] = index_t'(index);
      sched_row_rd_valid[engine] = 1'b1;
      sched_row_rd_index[engine] = index_t'(index);
      update_model();
    end
    quiet();
    $display("[tb_syndrome_store] %s: bank %0d swept by engine %0d, %0d mismatches", label,
             decode_bank[engine], engine, failed - mismatches_before);
  endtask

  // Read every column entry of a bank that no engine decodes through the ingest's port
  task automatic fill_sweep(int bank, string label);
    int unsigned mismatches_before = failed;
    for (int unsigned index = 0; index < MAX_DIM; index++) begin
      step();
      idle_inputs();
      fill_col_rd_valid = 1'b1;
      fill_col_rd_bank  = bank_t'(bank);
      fill_col_rd_index = index_t'(index);
      update_model();
    end
    quiet();
    $display("[tb_syndrome_store] %s: bank %0d columns swept by the ingest, %0d mismatches", label,
             bank, failed - mismatches_before);
  endtask

  // Fill a bound bank with nonzero entries and lost rows
  task automatic dirty(int bank);
    for (int unsigned index = 0; index < ROWS || index < COLS; index++) begin
      step();
      idle_inputs();
      fill_col_wr_valid = int'(index) < COLS;
      fill_col_wr_bank = bank_t'(bank);
      fill_col_wr_index = index_t'(index);
      fill_col_wr_data = random_syndromes(MAX_PARITY) | syndromes_t'(1);
      fill_row_wr_valid = int'(index) < ROWS;
      fill_row_wr_bank = bank_t'(bank);
      fill_row_wr_index = index_t'(index);
      fill_row_wr_syndrome = random_syndromes(MAX_PARITY) | syndromes_t'(1);
      fill_lost_valid = int'(index) < ROWS && index % 3 == 0;
      fill_lost_bank = bank_t'(bank);
      fill_lost_index = index_t'(index);
      update_model();
    end
  endtask

  // Bind and dirty a bank in one go
  task automatic bind_and_dirty(int bank);
    step();
    idle_inputs();
    bind_bank_now(bank);
    update_model();
    dirty(bank);
  endtask

  // Hand a bank to an engine, or end an engine's decode
  task automatic hand_over(int engine, int bank);
    step();
    idle_inputs();
    start_decode(engine, bank);
    update_model();
  endtask

  task automatic finish(int engine);
    step();
    idle_inputs();
    end_decode(engine);
    update_model();
  endtask

  // Every bank busy: the ingest writes bank 2 while engine 0 and engine 1 read and write banks 0
  // and 1, all in the same cycles
  task automatic three_bank_burst();
    int unsigned mismatches_before = failed;
    for (int unsigned count = 0; count < 2 * MAX_DIM; count++) begin
      step();
      idle_inputs();
      fill_traffic();
      engine_traffic(0);
      engine_traffic(1);
      update_model();
    end
    quiet();
    $display("[tb_syndrome_store] three banks in use: %0d mismatches", failed - mismatches_before);
  endtask

  // A decode ends in the cycle of a bind. The freed bank reads zero to its next engine, while the
  // other engine's bank keeps its entries.
  task automatic freed_at_bind(bit same_bank);
    int freed;
    int bound;
    freed = decode_bank[0];
    bound = same_bank ? freed : pick_bank(BANK_FREE);
    step();
    idle_inputs();
    end_decode(0);
    bind_bank_now(bound);
    if (same_bank) freed_bind_same++;
    else freed_bind_other++;
    fill_traffic();
    engine_traffic(1);
    update_model();
    dirty(bound);
    fill_sweep(bound, same_bank ? "freed bank bound again" : "other bank bound");
    hand_over(0, bound);
    sweep(0, same_bank ? "freed bank bound again" : "other bank bound");
    sweep(1, "other engine's bank");
  endtask

  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display(
        "[tb_syndrome_store] seed %0d, %0d rows, %0d columns, parity %0d and %0d, %0d engines, %0d banks",
        seed, ROWS, COLS, BUILD.row_parity, BUILD.col_parity, ENGINES, BANKS);

    // Hold reset with noise on the inputs
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      role[bank] = BANK_FREE;
      bank_uses[bank] = 0;
    end
    decode_valid = '0;
    decode_bank  = '0;
    idle_inputs();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    update_model();

    // Nothing is valid after reset, in the columns and in the flags of every bank code
    for (int bank = 0; bank < BANKS; bank++) begin
      fill_sweep(bank, "after reset");
    end
    for (int code = 0; code < 2 ** BANK_W; code++) begin
      step();
      idle_inputs();
      for (int engine = 0; engine < ENGINES; engine++) begin
        decode_bank[engine] = bank_t'(code);
      end
      update_model();
    end
    quiet();

    // Bind clears one bank in one cycle and leaves the others
    $display("[tb_syndrome_store] bind");
    for (int bank = 0; bank < BANKS; bank++) begin
      bind_and_dirty(bank);
    end
    hand_over(0, 0);
    sweep(0, "every bank written");
    if (ENGINES > 1) begin
      hand_over(1, 1);
      sweep(1, "every bank written");
    end
    for (int bank = 1; bank < BANKS; bank++) begin
      if (role[bank] != BANK_DECODING) fill_sweep(bank, "every bank written");
    end
    finish(0);
    step();
    idle_inputs();
    bind_bank_now(0);
    update_model();
    fill_sweep(0, "bank 0 bound");
    hand_over(0, 0);
    sweep(0, "bank 0 bound");
    if (ENGINES > 1) begin
      sweep(1, "bank 0 bound");
      fill_sweep(2, "bank 0 bound");
    end else begin
      finish(0);
      hand_over(0, 1);
      sweep(0, "bank 0 bound");
    end
    check(binds == BANKS + 1, "one bind of each bank and one more so far");

    // Three banks at once, and a decode ending in the cycle of a bind
    if (ENGINES > 1) begin
      $display("[tb_syndrome_store] three banks");
      finish(0);
      finish(1);
      for (int bank = 0; bank < BANKS; bank++) begin
        bind_and_dirty(bank);
      end
      hand_over(0, 0);
      hand_over(1, 1);
      three_bank_burst();
      sweep(0, "after the burst");
      sweep(1, "after the burst");
      fill_sweep(2, "after the burst");

      $display("[tb_syndrome_store] decode ends at a bind");
      role[2] = BANK_FREE;
      freed_at_bind(1'b0);
      freed_at_bind(1'b1);
    end

    // Random traffic through the whole lifecycle
    $display("[tb_syndrome_store] random traffic, %0d cycles", RANDOM_CYCLES);
    for (int unsigned count = 0; count < RANDOM_CYCLES; count++) begin
      step();
      random_cycle();
      update_model();
      if (count % 50_000 == 49_999) begin
        $display(
            "[tb_syndrome_store] cycle %0d: %0d checks, %0d collisions, %0d binds, %0d decodes",
            cycle, passed + failed, collisions, binds, decodes);
      end
    end
    quiet();
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (decode_valid[engine]) sweep(engine, "after random traffic");
    end

    // Coverage of the random run
    check(collisions > 1000, $sformatf("%0d reads of an entry written in the same cycle", collisions
          ));
    check(binds > 100, $sformatf("%0d binds", binds));
    check(decodes > 100, $sformatf("%0d decodes", decodes));
    check(zero_writes > 1000, $sformatf("%0d all-zero writes", zero_writes));
    check(lost_clears > 50, $sformatf("%0d lost clears", lost_clears));
    check(missing_sets > 20, $sformatf("%0d missing-row sets", missing_sets));
    check(out_of_range > 100, $sformatf("%0d reads past the geometry", out_of_range));
    check(freed_bind_same > 20, $sformatf(
          "%0d decodes ending at a bind of their bank", freed_bind_same));
    check(freed_bind_other > 20, $sformatf(
          "%0d decodes ending at a bind of another bank", freed_bind_other));
    for (int bank = 0; bank < BANKS; bank++) begin
      check(bank_uses[bank] > 20, $sformatf("bank %0d bound %0d times", bank, bank_uses[bank]));
    end
    if (ENGINES > 1) begin
      check(both_engines > 1000, $sformatf(
            "%0d cycles with both engines on their banks", both_engines));
      check(three_banks > 1000, $sformatf("%0d cycles with the ingest and both engines", three_banks
            ));
    end else begin
      check(ignored_accesses > 1000, $sformatf(
            "%0d accesses of the absent engine ignored", ignored_accesses));
    end

    $display("[tb_syndrome_store] %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

  // Bank ownership cover points
  logic [MAX_ENGINES-1:0] decode_valid_q;
  logic [MAX_ENGINES-1:0] decode_ended;

  always @(posedge clk) decode_valid_q <= decode_valid;
  assign decode_ended = decode_valid_q & ~decode_valid;

  c_three_banks_written_one_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
      ENGINES > 1 && fill_col_wr_valid && decode_valid == '1 && corr_col_wr_valid == '1
      && fill_col_wr_bank != decode_bank[0] && fill_col_wr_bank != decode_bank[1]
      && decode_bank[0] != decode_bank[1]);
  c_freed_bank_bound_at_decode_end :
  cover property (@(posedge clk) disable iff (!rst_n)
      bind_valid && (decode_ended[0] && bind_bank == decode_bank[0]
                     || ENGINES > 1 && decode_ended[1] && bind_bank == decode_bank[1]));
  c_other_bank_bound_at_decode_end :
  cover property (@(posedge clk) disable iff (!rst_n)
      bind_valid && (decode_ended[0] && bind_bank != decode_bank[0]
                     || ENGINES > 1 && decode_ended[1] && bind_bank != decode_bank[1]));

endmodule

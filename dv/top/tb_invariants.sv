// Syndrome invariant checker

/* verilator coverage_off */

module tb_invariants #(
    parameter dnd_pkg::build_t BUILD = dnd_pkg::BUILD_DEFAULT
) (
    input logic clk_i
);
  import dnd_pkg::*;

  import "DPI-C" function void tb_inv_init(
    input int rows,
    input int cols,
    input int row_parity,
    input int col_parity
  );
  import "DPI-C" function void tb_inv_reset();
  import "DPI-C" function void tb_inv_bind(input int bank);
  import "DPI-C" function void tb_inv_first_pass(
    input int bank,
    input int row,
    input int accept,
    input int count,
    input bit [127:0] positions,
    input bit [127:0] values
  );
  import "DPI-C" function void tb_inv_fixes(
    input int bank,
    input int kind,
    input int index,
    input int count,
    input bit [127:0] positions,
    input bit [127:0] values
  );
  import "DPI-C" function void tb_inv_done(
    input int bank,
    input int kind,
    input int index,
    input int accept
  );
  import "DPI-C" function void tb_inv_entry(
    input int slot,
    input int which,
    input int index,
    input int lsb,
    input int width,
    input bit [127:0] bits
  );
  import "DPI-C" function void tb_inv_flags(
    input int slot,
    input int which,
    input int index,
    input int valid,
    input int nonzero,
    input int lost
  );
  import "DPI-C" function int tb_inv_check(
    input int slot,
    input int pass,
    input int bank,
    input int buffer,
    input int raw
  );
  import "DPI-C" function int tb_inv_barriers();
  import "DPI-C" function void tb_inv_summary();
  import tb_top_pkg::tb_check;
  import tb_top_pkg::tb_records;
  import tb_top_pkg::tb_drops;
  import tb_top_pkg::tb_upset_count;
  import tb_top_pkg::tb_upset;
  import tb_top_pkg::tb_upset_applied;

  localparam int ENTRY_BUFFER = 0;
  localparam int ENTRY_ROW = 1;
  localparam int ENTRY_COL = 2;
  localparam int ENTRY_CHECK = 3;

  localparam int unsigned ROWS = BUILD.rows;
  localparam int unsigned COLS = BUILD.cols;
  localparam int unsigned ROW_WIDTH = BUILD.row_parity * SYM_W;
  localparam int unsigned COL_WIDTH = BUILD.col_parity * SYM_W;
  localparam int unsigned MACROS = buffer_macros(BUILD);
  localparam int unsigned ENGINES = BUILD.engines;
  localparam int unsigned BANKS = ENGINES + 1;

  // Tiling of the store arrays, chosen as the two-port RAM wrapper chooses it
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam int unsigned SHAPES = 3;
  localparam int unsigned SHAPE_WORDS[SHAPES] = '{128, 64, 32};
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{64, 64, 46};
  localparam int unsigned SHAPE_AREA[SHAPES] = '{275, 229, 82};

  function automatic int unsigned tile_area(int unsigned words, int unsigned width, int unsigned shape);
    return ((words + SHAPE_WORDS[shape] - 1) / SHAPE_WORDS[shape])
        * ((width + SHAPE_WIDTH[shape] - 1) / SHAPE_WIDTH[shape]) * SHAPE_AREA[shape];
  endfunction

  function automatic int unsigned best_shape(int unsigned words, int unsigned width);
    int unsigned best = 0;
    for (int shape = 1; shape < SHAPES; shape++) begin
      if (tile_area(words, width, shape) < tile_area(words, width, best)) best = shape;
    end
    return best;
  endfunction

  localparam bit ROW_MACRO = ROWS * ROW_WIDTH > FLOP_LIMIT_BITS;
  localparam int unsigned ROW_SHAPE = best_shape(ROWS, ROW_WIDTH);
  localparam int unsigned ROW_TILE_WORDS = SHAPE_WORDS[ROW_SHAPE];
  localparam int unsigned ROW_TILE_WIDTH = SHAPE_WIDTH[ROW_SHAPE];
  localparam int unsigned ROW_TILE_ROWS = (ROWS + ROW_TILE_WORDS - 1) / ROW_TILE_WORDS;
  localparam int unsigned ROW_TILE_COLUMNS = (ROW_WIDTH + ROW_TILE_WIDTH - 1) / ROW_TILE_WIDTH;

  localparam bit COL_MACRO = COLS * COL_WIDTH > FLOP_LIMIT_BITS;
  localparam int unsigned COL_SHAPE = best_shape(COLS, COL_WIDTH);
  localparam int unsigned COL_TILE_WORDS = SHAPE_WORDS[COL_SHAPE];
  localparam int unsigned COL_TILE_WIDTH = SHAPE_WIDTH[COL_SHAPE];
  localparam int unsigned COL_TILE_ROWS = (COLS + COL_TILE_WORDS - 1) / COL_TILE_WORDS;
  localparam int unsigned COL_TILE_COLUMNS = (COL_WIDTH + COL_TILE_WIDTH - 1) / COL_TILE_WIDTH;

  // State codes of the pass scheduler
  localparam logic [2:0] SCHED_IDLE = 3'd0;
  localparam logic [2:0] SCHED_BARRIER = 3'd2;

  // Design state, read in place, one boundary per engine
  logic                   design_reset_n;
  logic [MAX_ENGINES-1:0] handoff_at;
  logic [MAX_ENGINES-1:0] barrier_at;
  logic [MAX_ENGINES-1:0] snapshot_at;
  int                     snapshot_pass  [MAX_ENGINES];
  int                     snapshot_bank  [MAX_ENGINES];
  int                     snapshot_buffer[MAX_ENGINES];
  bit                     snapshot_raw   [MAX_ENGINES];

  // The hand-off of this cycle, at most one
  logic                   handoff;
  int                     handoff_buffer;
  bit                     handoff_raw;

  assign design_reset_n = dut.rst_n;

  initial tb_inv_init(int'(ROWS), int'(COLS), int'(BUILD.row_parity), int'(BUILD.col_parity));

  always @(posedge clk_i) begin
    if (design_reset_n !== 1'b1) begin
      tb_inv_reset();
    end else begin
      if (dut.u_syndrome_store.bind_valid_i) tb_inv_bind(int'(dut.u_syndrome_store.bind_bank_i));

      if (dut.u_ingest.u_first_pass.result_live) begin
        tb_inv_first_pass(int'(dut.u_ingest.u_first_pass.fix.bank), int'(dut.u_ingest.u_first_pass.fix.row),
                          int'(dut.u_ingest.u_first_pass.fix.accept), int'(dut.u_ingest.u_first_pass.fix.fix_count),
                          dut.u_ingest.u_first_pass.fix.fix_pos, dut.u_ingest.u_first_pass.fix.fix_value);
      end
    end
  end

  // Follow each engine's boundaries and its corrector's codewords
  for (genvar engine = 0; engine < MAX_ENGINES; engine++) begin : g_engine
    if (engine < ENGINES) begin : g_built
      assign handoff_at[engine] = dut.g_engine[engine].u_pass_scheduler.state_q == SCHED_IDLE
          && dut.g_engine[engine].u_pass_scheduler.start;
      assign barrier_at[engine] = dut.g_engine[engine].u_pass_scheduler.state_q == SCHED_BARRIER;

      always_comb begin
        if (handoff_at[engine]) begin
          snapshot_pass[engine]   = 1;
          snapshot_bank[engine]   = int'(dut.g_engine[engine].u_pass_scheduler.handoff_i.bank);
          snapshot_buffer[engine] = int'(dut.g_engine[engine].u_pass_scheduler.handoff_i.buffer);
          snapshot_raw[engine]    = dut.g_engine[engine].u_pass_scheduler.handoff_i.raw_mode;
        end else begin
          snapshot_pass[engine]   = int'(dut.g_engine[engine].u_pass_scheduler.pass_q);
          snapshot_bank[engine]   = int'(dut.g_engine[engine].u_pass_scheduler.bank_q);
          snapshot_buffer[engine] = int'(dut.g_engine[engine].u_pass_scheduler.buffer_q);
          snapshot_raw[engine]    = dut.g_engine[engine].u_pass_scheduler.raw_q;
        end
      end

      always @(posedge clk_i) begin
        if (design_reset_n === 1'b1) begin
          if (dut.g_engine[engine].u_corrector.result_valid_i && dut.g_engine[engine].u_corrector.result_ready_o
              && dut.g_engine[engine].u_corrector.result_i.accept) begin
            tb_inv_fixes(int'(dut.g_engine[engine].u_pass_scheduler.bank_q),
                         int'(dut.g_engine[engine].u_corrector.result_i.kind),
                         int'(dut.g_engine[engine].u_corrector.result_i.index),
                         int'(dut.g_engine[engine].u_corrector.result_i.fix_count),
                         dut.g_engine[engine].u_corrector.result_i.fix_pos,
                         dut.g_engine[engine].u_corrector.result_i.fix_value);
          end
          if (dut.g_engine[engine].u_corrector.done_valid_o) begin
            tb_inv_done(int'(dut.g_engine[engine].u_pass_scheduler.bank_q),
                        int'(dut.g_engine[engine].u_corrector.done_o.kind),
                        int'(dut.g_engine[engine].u_corrector.done_o.index),
                        int'(dut.g_engine[engine].u_corrector.done_o.accept));
          end
        end
      end
    end else begin : g_absent
      assign handoff_at[engine] = 1'b0;
      assign barrier_at[engine] = 1'b0;
      always_comb begin
        snapshot_pass[engine]   = 0;
        snapshot_bank[engine]   = 0;
        snapshot_buffer[engine] = 0;
        snapshot_raw[engine]    = 1'b0;
      end
    end
    assign snapshot_at[engine] = design_reset_n === 1'b1 && (handoff_at[engine] || barrier_at[engine]);
  end

  always_comb begin
    handoff        = |handoff_at;
    handoff_buffer = 0;
    handoff_raw    = 1'b0;
    for (int engine = 0; engine < MAX_ENGINES; engine++) begin
      if (handoff_at[engine]) begin
        handoff_buffer = snapshot_buffer[engine];
        handoff_raw    = snapshot_raw[engine];
      end
    end
  end

  // Read the store flags and the array slices in the middle of the boundary cycle, into the engine's
  // own slot. The comparison waits for the next rising edge, after every slice below has been read.
  bit check_pending[MAX_ENGINES];
  int check_pass   [MAX_ENGINES];
  int check_bank   [MAX_ENGINES];
  int check_buffer [MAX_ENGINES];
  bit check_raw    [MAX_ENGINES];

  initial check_pending = '{default: 1'b0};

  always @(negedge clk_i) begin
    for (int engine = 0; engine < MAX_ENGINES; engine++) begin
      if (snapshot_at[engine]) begin
        automatic int bank = snapshot_bank[engine];
        check_pending[engine] = 1'b1;
        check_pass[engine] = snapshot_pass[engine];
        check_bank[engine] = bank;
        check_buffer[engine] = snapshot_buffer[engine];
        check_raw[engine] = snapshot_raw[engine];
        for (int row = 0; row < int'(ROWS); row++) begin
          tb_inv_flags(engine, ENTRY_ROW, row, int'(dut.u_syndrome_store.row_valid_q[bank][row]),
                       int'(dut.u_syndrome_store.row_nonzero_q[bank][row]),
                       int'(dut.u_syndrome_store.lost_q[bank][row]));
        end
        for (int col = 0; col < int'(COLS); col++) begin
          tb_inv_flags(engine, ENTRY_COL, col, int'(dut.u_syndrome_store.col_valid_q[bank][col]),
                       int'(dut.u_syndrome_store.col_nonzero_q[bank][col]), 0);
        end
      end
    end
  end

  always @(posedge clk_i) begin
    for (int engine = 0; engine < MAX_ENGINES; engine++) begin
      if (check_pending[engine]) begin
        int mismatches;
        check_pending[engine] = 1'b0;
        mismatches = tb_inv_check(engine, check_pass[engine], check_bank[engine], check_buffer[engine],
                                  int'(check_raw[engine]));
        tb_check(mismatches == 0, $sformatf(
                 "[invariants] syndromes after pass %0d of the block in bank %0d (engine %0d)",
                 check_pass[engine], check_bank[engine], engine));
      end
    end
  end

  // Buffer words and their check bits
  for (genvar buffer = 0; buffer < BUF_COUNT; buffer++) begin : g_buffer
    for (genvar macro = 0; macro < MACROS; macro++) begin : g_macro
      always @(negedge clk_i) begin
        for (int engine = 0; engine < MAX_ENGINES; engine++) begin
          if (snapshot_at[engine] && snapshot_buffer[engine] == buffer) begin

            // Make the block's planned upsets at its hand-off, after the ingest's last write and before
            // the corrector's first read
            if (handoff_at[engine]) begin
              for (int index = 0; index < tb_upset_count(buffer); index++) begin
                int upset;
                int word;
                int position;
                upset = tb_upset(buffer, index);
                word = upset / 256;
                position = upset % 256;
                if (word / MACRO_WORDS == macro) begin
                  if (position < BUF_WORD_W) begin
                    dut.u_buffer_pool.g_buffer[buffer].g_macro[macro].u_ram.g_macro.g_row[0].g_column[0]
                        .u_macro.memory[word % MACRO_WORDS][position] ^= 1'b1;
                  end else begin
                    dut.u_buffer_pool.g_buffer[buffer].g_macro[macro].u_ram.g_macro.g_row[0].g_narrow
                        .u_macro.memory[word % MACRO_WORDS][position - BUF_WORD_W] ^= 1'b1;
                  end
                  tb_upset_applied();
                end
              end
            end

            for (int word = 0; word < MACRO_WORDS; word++) begin
              if (macro * MACRO_WORDS + word < buffer_words(BUILD)) begin
                tb_inv_entry(engine, ENTRY_BUFFER, macro * MACRO_WORDS + word, 0, BUF_WORD_W,
                             dut.u_buffer_pool.g_buffer[buffer].g_macro[macro].u_ram.g_macro.g_row[0]
                                 .g_column[0].u_macro.memory[word]);
                tb_inv_entry(engine, ENTRY_CHECK, macro * MACRO_WORDS + word, 0, BUF_CHECK_W,
                             128'(dut.u_buffer_pool.g_buffer[buffer].g_macro[macro].u_ram.g_macro.g_row[0]
                                 .g_narrow.u_macro.memory[word][BUF_CHECK_W-1:0]));
              end
            end
          end
        end
      end
    end
  end

  // Syndrome entries of every bank in use
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    if (ROW_MACRO) begin : g_rows
      for (genvar tile_row = 0; tile_row < ROW_TILE_ROWS; tile_row++) begin : g_tile_row
        for (genvar tile_column = 0; tile_column < ROW_TILE_COLUMNS; tile_column++) begin : g_tile_column
          always @(negedge clk_i) begin
            for (int engine = 0; engine < MAX_ENGINES; engine++) begin
              if (snapshot_at[engine] && snapshot_bank[engine] == bank) begin
                for (int word = 0; word < ROW_TILE_WORDS; word++) begin
                  if (tile_row * ROW_TILE_WORDS + word < ROWS) begin
                    tb_inv_entry(engine, ENTRY_ROW, tile_row * ROW_TILE_WORDS + word,
                                 tile_column * ROW_TILE_WIDTH, ROW_TILE_WIDTH,
                                 128'(dut.u_syndrome_store.g_bank[bank].u_row_ram.g_macro
                                     .g_row[tile_row].g_column[tile_column].u_macro.memory[word]));
                  end
                end
              end
            end
          end
        end
      end
    end else begin : g_rows
      always @(negedge clk_i) begin
        for (int engine = 0; engine < MAX_ENGINES; engine++) begin
          if (snapshot_at[engine] && snapshot_bank[engine] == bank) begin
            for (int word = 0; word < int'(ROWS); word++) begin
              tb_inv_entry(engine, ENTRY_ROW, word, 0, ROW_WIDTH,
                           128'(dut.u_syndrome_store.g_bank[bank].u_row_ram.g_flops.memory[word]));
            end
          end
        end
      end
    end

    if (COL_MACRO) begin : g_cols
      for (genvar tile_row = 0; tile_row < COL_TILE_ROWS; tile_row++) begin : g_tile_row
        for (genvar tile_column = 0; tile_column < COL_TILE_COLUMNS; tile_column++) begin : g_tile_column
          always @(negedge clk_i) begin
            for (int engine = 0; engine < MAX_ENGINES; engine++) begin
              if (snapshot_at[engine] && snapshot_bank[engine] == bank) begin
                for (int word = 0; word < COL_TILE_WORDS; word++) begin
                  if (tile_row * COL_TILE_WORDS + word < COLS) begin
                    tb_inv_entry(engine, ENTRY_COL, tile_row * COL_TILE_WORDS + word,
                                 tile_column * COL_TILE_WIDTH, COL_TILE_WIDTH,
                                 128'(dut.u_syndrome_store.g_bank[bank].u_col_ram.g_macro
                                     .g_row[tile_row].g_column[tile_column].u_macro.memory[word]));
                  end
                end
              end
            end
          end
        end
      end
    end else begin : g_cols
      always @(negedge clk_i) begin
        for (int engine = 0; engine < MAX_ENGINES; engine++) begin
          if (snapshot_at[engine] && snapshot_bank[engine] == bank) begin
            for (int word = 0; word < int'(COLS); word++) begin
              tb_inv_entry(engine, ENTRY_COL, word, 0, COL_WIDTH,
                           128'(dut.u_syndrome_store.g_bank[bank].u_col_ram.g_flops.memory[word]));
            end
          end
        end
      end
    end
  end

  // Count the boundaries independently of the checks
  int boundaries;

  initial boundaries = 0;

  always @(posedge clk_i) begin
    boundaries += $countones(snapshot_at);
  end

  // Print the totals and fail a test in which a boundary went unchecked
  // Every decoded record had a hand-off, so a checker that saw fewer boundaries has lost track of the
  // scheduler, for example after its states were renumbered.
  task automatic report();
    tb_inv_summary();
    tb_check(boundaries == tb_inv_barriers(), $sformatf(
             "[invariants] %0d pass boundaries, %0d checked", boundaries, tb_inv_barriers()));
    tb_check(tb_inv_barriers() >= tb_records() - tb_drops(), $sformatf(
             "[invariants] %0d boundaries checked for %0d decoded records", tb_inv_barriers(),
             tb_records() - tb_drops()));
  endtask

endmodule

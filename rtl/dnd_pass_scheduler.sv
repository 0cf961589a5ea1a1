// Pass scheduler and decode-complete timer

module dnd_pass_scheduler #(
    parameter dnd_pkg::build_t BUILD = dnd_pkg::BUILD_DEFAULT,
    parameter int unsigned ENGINE = 0,
    parameter type job_t = dnd_pkg::job_t,
    parameter type syndromes_t = dnd_pkg::syndromes_t,
    parameter type row_info_t = dnd_pkg::row_info_t,
    parameter type handoff_t = dnd_pkg::handoff_t,
    parameter type cw_done_t = dnd_pkg::cw_done_t,
    parameter type completion_t = dnd_pkg::completion_t
) (
    input logic clk_i,
    input logic rst_ni,
    input dnd_pkg::time_t now_i,
    // Hand-off from the ingest, taken for this engine's kept blocks
    input logic handoff_valid_i,
    input handoff_t handoff_i,
    output logic engine_release_o,  // idle, or complete now or next
    output logic engine_release_soon_o,  // idle, or complete by ROWS * COLS + 1
    output logic bank_release_valid_o,
    output logic [dnd_pkg::BANK_W-1:0] bank_release_o,
    // Store, decoding side
    output logic decode_valid_o,
    output logic [dnd_pkg::BANK_W-1:0] decode_bank_o,
    output logic col_rd_valid_o,
    output logic [dnd_pkg::INDEX_W-1:0] col_rd_index_o,
    input syndromes_t col_rd_data_i,
    output logic row_rd_valid_o,
    output logic [dnd_pkg::INDEX_W-1:0] row_rd_index_o,
    input syndromes_t row_rd_syndrome_i,
    input row_info_t row_rd_info_i,
    input dnd_pkg::bitmap_t row_nonzero_i,
    input dnd_pkg::bitmap_t col_nonzero_i,
    input dnd_pkg::bitmap_t row_lost_i,
    output logic lost_clear_o,
    // Engine, later passes
    output logic job_valid_o,
    input logic job_ready_i,
    output job_t job_o,
    // Corrector
    output logic [dnd_pkg::BUF_ID_W-1:0] decode_buffer_o,
    output logic raw_mode_o,
    input logic done_valid_i,
    input cw_done_t done_i,
    input logic corrector_idle_i,
    // Decode-complete at exactly T + L
    output logic decode_done_o,  // to the buffer pool, buffer decode_buffer_o
    output logic completion_valid_o,  // same cycle, to the output DMA
    output completion_t completion_o
);

  import dnd_pkg::*;

  localparam int unsigned COUNTER_W = INDEX_W + 1;
  localparam int unsigned BUILD_PASSES = max_passes(BUILD);
  localparam int unsigned TIMER_W = $clog2(decode_latency(BUILD, BUILD_PASSES) + 1);
  localparam int unsigned SOON_SPAN = BUILD.rows * BUILD.cols + 1;
  localparam int unsigned GROUP_BITS = 16;
  localparam int unsigned GROUPS = MAX_DIM / GROUP_BITS;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP_BITS + 1);
  localparam int unsigned BITMAP_COUNT_W = $clog2(MAX_DIM + 1);
  localparam int unsigned D0 = handoff_delay(BUILD);
  localparam int unsigned ROW_PARITY = BUILD.row_parity;
  localparam int unsigned COL_PARITY = BUILD.col_parity;
  localparam int unsigned FAIL_KEY_W = $bits(fail_key_t);
  // Size the failed list for the next pass, which takes up to ROW_PARITY columns or COL_PARITY rows
  localparam int unsigned LIST_DEPTH = ROW_PARITY > COL_PARITY ? ROW_PARITY : COL_PARITY;
  localparam int unsigned LIST_COUNT_W = $clog2(LIST_DEPTH + 1);

  localparam int unsigned PASS_SLOTS = 2 ** PASS_W;

  // Load the timer so that decode-complete falls on T + L
  // Pass counts that the build does not run only pad the table to the range of the field.
  localparam int unsigned TIMER_LOAD[PASS_SLOTS] = '{
      0,
      1 <= BUILD_PASSES ? decode_latency(BUILD, 1) - D0 - 1 : 0,
      2 <= BUILD_PASSES ? decode_latency(BUILD, 2) - D0 - 1 : 0,
      3 <= BUILD_PASSES ? decode_latency(BUILD, 3) - D0 - 1 : 0,
      4 <= BUILD_PASSES ? decode_latency(BUILD, 4) - D0 - 1 : 0,
      5 <= BUILD_PASSES ? decode_latency(BUILD, 5) - D0 - 1 : 0,
      6 <= BUILD_PASSES ? decode_latency(BUILD, 6) - D0 - 1 : 0,
      7 <= BUILD_PASSES ? decode_latency(BUILD, 7) - D0 - 1 : 0,
      8 <= BUILD_PASSES ? decode_latency(BUILD, 8) - D0 - 1 : 0,
      9 <= BUILD_PASSES ? decode_latency(BUILD, 9) - D0 - 1 : 0,
      10 <= BUILD_PASSES ? decode_latency(BUILD, 10) - D0 - 1 : 0,
      11 <= BUILD_PASSES ? decode_latency(BUILD, 11) - D0 - 1 : 0,
      12 <= BUILD_PASSES ? decode_latency(BUILD, 12) - D0 - 1 : 0,
      0,
      0,
      0
  };

  typedef logic [COUNTER_W-1:0] counter_t;
  typedef logic [TIMER_W-1:0] timer_t;

  typedef enum logic [2:0] {
    SCHED_IDLE     = 3'd0,
    SCHED_PASS     = 3'd1,
    SCHED_BARRIER  = 3'd2,
    SCHED_SETTLE   = 3'd3,
    SCHED_FINISHED = 3'd4
  } sched_state_e;

  // Mask the bitmaps to the geometry
  function automatic bitmap_t low_ones(input int unsigned count);
    bitmap_t mask;
    for (int bit_index = 0; bit_index < MAX_DIM; bit_index++) begin
      mask[bit_index] = bit_index < count;
    end
    return mask;
  endfunction

  localparam bitmap_t ROW_MASK = low_ones(BUILD.rows);
  localparam bitmap_t COL_MASK = low_ones(BUILD.cols);

  // Hold the block state
  sched_state_e                     state_q;
  logic                             start;
  logic            [    PASS_W-1:0] passes;
  logic            [    PASS_W-1:0] passes_q;
  logic            [    PASS_W-1:0] pass_q;
  erasure_policy_e [MAX_PASSES-1:0] policy_q;
  logic            [  BUF_ID_W-1:0] buffer_q;
  logic            [    BANK_W-1:0] bank_q;
  logic                             raw_q;
  logic            [     INDEX_W:0] rows_received_q;
  logic                             over_length_q;
  logic                             lost_rows_q;
  logic            [    STAT_W-1:0] first_errors_q;
  logic            [    STAT_W-1:0] symbols_q;
  logic            [    STAT_W-1:0] erasures_q;

  assign start = handoff_valid_i && !handoff_i.dropped && int'(handoff_i.engine) == ENGINE;

  always_comb begin
    passes = handoff_i.passes;
    if (passes == '0) begin
      passes = PASS_W'(1);
    end
  end

  // Pad the policies to the range of the pass counter
  erasure_policy_e [PASS_SLOTS-1:0] policy_slots;

  always_comb begin
    for (int slot = 0; slot < PASS_SLOTS; slot++) begin
      policy_slots[slot] = ERASE_NONE;
    end
    policy_slots[MAX_PASSES-1:0] = policy_q;
  end

  // Derive the pass kind and size
  cw_kind_e        kind;
  counter_t        codewords;
  erasure_policy_e policy;
  int unsigned     kind_parity;

  assign kind        = pass_q[0] ? CW_ROW : CW_COL;
  assign codewords   = counter_t'(kind == CW_ROW ? BUILD.rows : BUILD.cols);
  assign policy      = policy_slots[pass_q-1'b1];
  assign kind_parity = kind == CW_ROW ? BUILD.row_parity : BUILD.col_parity;

  // Weighted limits
  logic           [LIMIT_W-1:0] row_limit_q;
  logic           [LIMIT_W-1:0] col_limit_q;

  // Keep the previous pass's failures for erasures and count the current pass's
  counter_t                     previous_count_q;
  positions_t                   previous_pos_q;
  counter_t                     current_count_q;

  // Choose each job's erasures
  logic                         weighted_rows;
  logic                         weighted_cols;
  logic                         list_whole;
  logic                         flags_whole;
  weighted_take_t               row_take;
  weighted_take_t               col_take;
  logic                         weighted_cut;

  assign weighted_rows = policy == ERASE_WEIGHTED && kind == CW_ROW;
  assign weighted_cols = policy == ERASE_WEIGHTED && kind == CW_COL;
  assign list_whole = policy == ERASE_FAILED && int'(previous_count_q) <= kind_parity;
  assign flags_whole = policy == ERASE_FLAGS && kind == CW_ROW && !row_rd_info_i.overflow
      && int'(row_rd_info_i.flag_count) <= ROW_PARITY;

  assign row_take = weighted_take(
      (INDEX_W + 1)'(row_rd_info_i.flag_count), row_rd_info_i.overflow, row_limit_q, ROW_PARITY
  );
  assign col_take = weighted_take(previous_count_q, 1'b0, col_limit_q, COL_PARITY);
  assign weighted_cut = weighted_rows && row_take.cut || weighted_cols && col_take.cut;

  // Issue one store read per job
  counter_t               issue_index_q;
  counter_t               done_count_q;
  logic                   read_pending_q;
  logic     [INDEX_W-1:0] read_index_q;
  logic                   job_valid_q;
  job_t                   job_q;
  job_t                   job_next;
  logic                   issue;
  logic                   pass_complete;

  assign issue = state_q == SCHED_PASS && issue_index_q < codewords && !read_pending_q
                 && (!job_valid_q || job_ready_i);

  assign col_rd_valid_o = issue && kind == CW_COL;
  assign col_rd_index_o = issue_index_q[INDEX_W-1:0];
  assign row_rd_valid_o = issue && kind == CW_ROW;
  assign row_rd_index_o = issue_index_q[INDEX_W-1:0];

  assign pass_complete = state_q == SCHED_PASS && issue_index_q == codewords && !read_pending_q
                         && !job_valid_q && done_count_q == codewords && corrector_idle_i;

  // Build the job from the store data, which arrives the cycle after the read
  logic       row_lost;
  positions_t erasure_source;

  assign row_lost = kind == CW_ROW && row_lost_i[read_index_q];

  always_comb begin
    job_next = '0;
    job_next.kind = kind;
    job_next.first_pass = 1'b0;
    job_next.index = read_index_q;
    job_next.force_fail = row_lost;
    job_next.cut = !row_lost && weighted_cut;
    job_next.key.lost = row_lost;
    job_next.key.score = kind == CW_ROW && !row_lost ? row_rd_info_i.score : '0;
    job_next.syndrome = kind == CW_ROW ? row_rd_syndrome_i : col_rd_data_i;
    job_next.erasure_count = '0;
    erasure_source = kind == CW_ROW && !list_whole ? row_rd_info_i.flag_pos : previous_pos_q;
    if (job_next.force_fail) begin
      job_next.erasure_count = '0;
    end else if (list_whole) begin
      job_next.erasure_count = COUNT_W'(previous_count_q);
    end else if (weighted_cols) begin
      job_next.erasure_count = col_take.count;
    end else if (flags_whole) begin
      job_next.erasure_count = row_rd_info_i.flag_count;
    end else if (weighted_rows) begin
      job_next.erasure_count = row_take.count;
    end

    // Zero the positions past the count, because a cut list still holds the rest
    for (int entry = 0; entry < MAX_PARITY; entry++) begin
      job_next.erasure_pos[entry] = COUNT_W'(entry) < job_next.erasure_count ?
          erasure_source[entry] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
      job_valid_q    <= 1'b0;
    end else begin
      read_pending_q <= issue;
      if (read_pending_q) begin
        job_valid_q <= 1'b1;
      end else if (job_ready_i) begin
        job_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      read_index_q <= issue_index_q[INDEX_W-1:0];
    end
    if (read_pending_q) begin
      job_q <= job_next;
    end
  end

  assign job_valid_o = job_valid_q;
  assign job_o       = job_q;

  // Sample the store flags after the hand-off
  // The store flags follow decode_bank_o, which changes at the start edge, so they are sampled one
  // cycle later. Nothing writes the bank before the first later-pass result, so they are still the
  // hand-off flags then.
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= state_q == SCHED_IDLE && start;
    end
  end

  // Count the rows lost or missing at the hand-off
  // The count takes three cycles. The first barrier comes at least two cycles per column later.
  logic    [        GROUPS-1:0][GROUP_COUNT_W-1:0] lost_group_q;
  logic    [BITMAP_COUNT_W-1:0]                    lost_sum;
  logic    [BITMAP_COUNT_W-1:0]                    lost_total_q;
  bitmap_t                                         lost_marks;
  logic                                            lost_grouped_q;
  logic                                            lost_summed_q;
  logic                                            keep_lost_q;

  assign lost_marks = row_lost_i & ROW_MASK;

  always_ff @(posedge clk_i) begin
    if (started_q) begin
      for (int group = 0; group < GROUPS; group++) begin
        lost_group_q[group] <= GROUP_COUNT_W'($countones(lost_marks[group*GROUP_BITS+:GROUP_BITS]));
      end
    end
    if (lost_grouped_q) begin
      lost_total_q <= lost_sum;
    end
  end

  always_comb begin
    lost_sum = '0;
    for (int group = 0; group < GROUPS; group++) begin
      lost_sum = lost_sum + BITMAP_COUNT_W'(lost_group_q[group]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_grouped_q <= 1'b0;
      lost_summed_q  <= 1'b0;
      keep_lost_q    <= 1'b0;
    end else begin
      lost_grouped_q <= started_q;
      lost_summed_q  <= lost_grouped_q;
      if (lost_summed_q) begin
        keep_lost_q <= int'(lost_total_q) > BUILD.col_parity;
      end
    end
  end

  // Clear the lost bits in the barrier cycle itself. The first job of the next row pass and the
  // bitmap capture after a final column pass must both see them cleared. A block with more lost
  // rows than column parity keeps them, because its column passes cannot have restored the rows.
  assign lost_clear_o = state_q == SCHED_BARRIER && kind == CW_COL
                        && int'(current_count_q) <= BUILD.row_parity
                        && !keep_lost_q;

  // Step through the passes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= SCHED_IDLE;
      pass_q           <= '0;
      issue_index_q    <= '0;
      done_count_q     <= '0;
      previous_count_q <= '0;
      current_count_q  <= '0;
    end else begin
      unique case (state_q)
        SCHED_IDLE: begin
          if (start) begin
            state_q          <= passes > PASS_W'(1) ? SCHED_PASS : SCHED_SETTLE;
            pass_q           <= PASS_W'(2);
            issue_index_q    <= '0;
            done_count_q     <= '0;
            previous_count_q <= handoff_i.fail_count;
            current_count_q  <= '0;
          end
        end
        SCHED_PASS: begin
          if (issue) begin
            issue_index_q <= issue_index_q + 1'b1;
          end
          if (done_valid_i) begin
            done_count_q <= done_count_q + 1'b1;
            if (!done_i.accept) begin
              current_count_q <= current_count_q + 1'b1;
            end
          end
          if (pass_complete) begin
            state_q <= SCHED_BARRIER;
          end
        end
        SCHED_BARRIER: begin
          previous_count_q <= current_count_q;
          current_count_q  <= '0;
          issue_index_q    <= '0;
          done_count_q     <= '0;
          if (pass_q == passes_q) begin
            state_q <= SCHED_SETTLE;
          end else begin
            state_q <= SCHED_PASS;
            pass_q  <= pass_q + 1'b1;
          end
        end
        SCHED_SETTLE: begin
          state_q <= SCHED_FINISHED;
        end
        SCHED_FINISHED: begin
        end
        default: begin
          state_q <= SCHED_IDLE;
        end
      endcase
      if (decode_done_o) begin
        state_q <= SCHED_IDLE;
      end
    end
  end

  // Rank failed codewords as their results arrive
  // A failed row goes in by its key, inverted so that the list puts higher keys first. A failed
  // column goes in with key zero, which keeps the list in column order.
  logic                                         failure;
  fail_key_t                                    failure_key;
  logic      [  LIST_DEPTH-1:0][FAIL_KEY_W-1:0] failed_key;
  logic      [  LIST_DEPTH-1:0][   INDEX_W-1:0] failed_index;
  logic      [LIST_COUNT_W-1:0]                 failed_listed;

  assign failure     = state_q == SCHED_PASS && done_valid_i && !done_i.accept;
  assign failure_key = kind == CW_ROW ? ~done_i.key : '0;

  /* verilator lint_off PINCONNECTEMPTY */
  dnd_ranked_list #(
      .DEPTH  (LIST_DEPTH),
      .KEY_W  (FAIL_KEY_W),
      .VALUE_W(INDEX_W)
  ) u_failed_list (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (state_q == SCHED_BARRIER),
      .insert_i       (failure),
      .key_i          (failure_key),
      .value_i        (done_i.index),
      .key_o          (failed_key),
      .value_o        (failed_index),
      .count_o        (failed_listed),
      .overflow_o     (),
      .key_next_o     (),
      .value_next_o   (),
      .count_next_o   (),
      .overflow_next_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Load the erasure list
  always_ff @(posedge clk_i) begin
    if (state_q == SCHED_IDLE && start) begin
      for (int entry = 0; entry < MAX_PARITY; entry++) begin
        previous_pos_q[entry] <= counter_t'(entry) < handoff_i.fail_count ?
            handoff_i.fail_rows[entry] : '0;
      end
    end else if (state_q == SCHED_BARRIER) begin
      previous_pos_q <= '0;
      for (int entry = 0; entry < LIST_DEPTH; entry++) begin
        previous_pos_q[entry] <= failed_index[entry];
      end
    end
  end

  // Capture the hand-off and add up the statistics
  memory_counts_t memory_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passes_q   <= PASS_W'(1);
      buffer_q   <= '0;
      bank_q     <= '0;
      raw_q      <= 1'b0;
      symbols_q  <= '0;
      erasures_q <= '0;
      memory_q   <= '0;
    end else if (state_q == SCHED_IDLE && start) begin
      passes_q   <= passes;
      buffer_q   <= handoff_i.buffer;
      bank_q     <= handoff_i.bank;
      raw_q      <= handoff_i.raw_mode;
      symbols_q  <= handoff_i.symbols_corrected;
      erasures_q <= handoff_i.erasures_used;
      memory_q   <= '0;
    end else if (state_q == SCHED_PASS && done_valid_i) begin
      symbols_q              <= symbols_q + STAT_W'(done_i.symbols_corrected);
      erasures_q             <= erasures_q + STAT_W'(done_i.erasure_count);
      memory_q.corrected     <= memory_q.corrected + STAT_W'(done_i.memory_corrected);
      memory_q.uncorrectable <= memory_q.uncorrectable + STAT_W'(done_i.memory_uncorrectable);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == SCHED_IDLE && start) begin
      policy_q        <= handoff_i.policy;
      row_limit_q     <= handoff_i.confidence.row_limit;
      col_limit_q     <= handoff_i.confidence.col_limit;
      rows_received_q <= handoff_i.rows_received;
      over_length_q   <= handoff_i.over_length;
      lost_rows_q     <= handoff_i.lost_rows;
      first_errors_q  <= handoff_i.rows_first_pass_errors;
    end
  end

  assign decode_bank_o   = bank_q;
  assign decode_buffer_o = buffer_q;
  assign raw_mode_o      = raw_q;

  // Capture the bitmaps once the last pass has settled and count them
  bitmap_t                                         row_failed_q;
  bitmap_t                                         col_failed_q;
  logic    [        GROUPS-1:0][GROUP_COUNT_W-1:0] row_group_q;
  logic    [        GROUPS-1:0][GROUP_COUNT_W-1:0] col_group_q;
  logic    [BITMAP_COUNT_W-1:0]                    row_sum;
  logic    [BITMAP_COUNT_W-1:0]                    col_sum;
  logic    [BITMAP_COUNT_W-1:0]                    row_total_q;
  logic    [BITMAP_COUNT_W-1:0]                    col_total_q;
  logic    [               1:0]                    finish_age_q;
  logic                                            counts_ready;
  logic                                            lost_left;

  // Fail every column while a row keeps its lost mark
  assign lost_left = lost_marks != '0;

  always_ff @(posedge clk_i) begin
    if (state_q == SCHED_SETTLE) begin
      row_failed_q <= (row_nonzero_i | row_lost_i) & ROW_MASK;
      col_failed_q <= col_nonzero_i & COL_MASK;
      if (lost_left) begin
        col_failed_q <= COL_MASK;
      end
    end
  end

  // Keep the hand-off failures of a raw block
  logic [BUILD.rows-1:0] row_handoff_q;
  logic [BUILD.cols-1:0] col_handoff_q;

  always_ff @(posedge clk_i) begin
    if (started_q) begin
      row_handoff_q <= raw_q ? row_nonzero_i[BUILD.rows-1:0] | row_lost_i[BUILD.rows-1:0] : '0;
      col_handoff_q <= raw_q ? col_nonzero_i[BUILD.cols-1:0] : '0;
    end
  end

  // Count the final flags only
  always_ff @(posedge clk_i) begin
    for (int group = 0; group < GROUPS; group++) begin
      row_group_q[group] <= GROUP_COUNT_W'($countones(row_failed_q[group*GROUP_BITS+:GROUP_BITS]));
      col_group_q[group] <= GROUP_COUNT_W'($countones(col_failed_q[group*GROUP_BITS+:GROUP_BITS]));
    end
  end

  always_comb begin
    row_sum = '0;
    col_sum = '0;
    for (int group = 0; group < GROUPS; group++) begin
      row_sum = row_sum + BITMAP_COUNT_W'(row_group_q[group]);
      col_sum = col_sum + BITMAP_COUNT_W'(col_group_q[group]);
    end
  end

  always_ff @(posedge clk_i) begin
    row_total_q <= row_sum;
    col_total_q <= col_sum;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_age_q <= '0;
    end else if (state_q != SCHED_FINISHED) begin
      finish_age_q <= '0;
    end else if (!counts_ready) begin
      finish_age_q <= finish_age_q + 1'b1;
    end
  end

  assign counts_ready = state_q == SCHED_FINISHED && finish_age_q == 2'd2;

  // Count down to decode-complete
  logic   timing_q;
  timer_t timer_q;
  logic   fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timing_q <= 1'b0;
      timer_q  <= '0;
    end else if (start) begin
      timing_q <= 1'b1;
      timer_q  <= timer_t'(TIMER_LOAD[passes]);
    end else if (fire) begin
      timing_q <= 1'b0;
    end else if (timing_q) begin
      timer_q <= timer_q - 1'b1;
    end
  end

  assign fire                 = timing_q && timer_q == '0;

  assign engine_release_o     = !start && (!timing_q || timer_q <= timer_t'(1));
  assign decode_valid_o       = timing_q;
  assign bank_release_valid_o = fire;
  assign bank_release_o       = bank_q;
  assign decode_done_o        = fire;
  assign completion_valid_o   = fire;

  // A block that starts now completes TIMER_LOAD + 1 cycles later
  always_comb begin
    if (start) begin
      engine_release_soon_o = TIMER_LOAD[passes] + 1 <= SOON_SPAN;
    end else begin
      engine_release_soon_o = !timing_q || int'(timer_q) <= SOON_SPAN;
    end
  end

  always_comb begin
    completion_o                              = '0;
    completion_o.buffer                       = buffer_q;
    completion_o.dropped                      = 1'b0;
    completion_o.decode_time                  = now_i;
    completion_o.row_failed                   = row_failed_q | bitmap_t'(row_handoff_q);
    completion_o.col_failed                   = col_failed_q | bitmap_t'(col_handoff_q);
    completion_o.stats.rows_first_pass_errors = first_errors_q;
    completion_o.stats.rows_uncorrectable     = STAT_W'(row_total_q);
    completion_o.stats.cols_uncorrectable     = STAT_W'(col_total_q);
    completion_o.stats.symbols_corrected      = symbols_q;
    completion_o.stats.erasures_used          = erasures_q;
    completion_o.memory                       = memory_q;
    completion_o.rows_received                = rows_received_q;
    completion_o.over_length                  = over_length_q;
    completion_o.lost_rows                    = lost_rows_q;
  end

  // Assertions
`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  initial begin
    for (int passes_index = 1; passes_index <= BUILD_PASSES; passes_index++) begin
      automatic int unsigned latency = decode_latency(BUILD, passes_index);
      assert (latency >= D0 + 4 && latency < 2 ** TIMER_W)
      else $fatal(1, "decode latency out of range for %0d passes", passes_index);
    end
  end

  // verilog_format: off
  a_start_when_free :
  assert property (@(posedge clk_i) disable iff (in_reset)
    start |-> state_q == SCHED_IDLE && !timing_q);

  a_passes_legal :
  assert property (@(posedge clk_i) disable iff (in_reset)
    start |-> handoff_i.passes != '0 && int'(handoff_i.passes) <= BUILD_PASSES);

  a_finished_before_complete :
  assert property (@(posedge clk_i) disable iff (in_reset)
    fire |-> counts_ready && corrector_idle_i && !job_valid_q && !read_pending_q);

  a_done_in_order :
  assert property (@(posedge clk_i) disable iff (in_reset)
    done_valid_i |-> state_q == SCHED_PASS && done_i.kind == kind
      && counter_t'(done_i.index) == done_count_q && done_count_q < issue_index_q);

  a_job_stable :
  assert property (@(posedge clk_i) disable iff (in_reset)
    job_valid_o && !job_ready_i |=> job_valid_o && $stable(job_o));

  a_job_erasures_fit :
  assert property (@(posedge clk_i) disable iff (in_reset)
    job_valid_o |-> int'(job_o.erasure_count) <= kind_parity);

  a_no_job_while_idle :
  assert property (@(posedge clk_i) disable iff (in_reset)
    state_q == SCHED_IDLE |-> !job_valid_o && !read_pending_q);

  a_decoding_while_busy :
  assert property (@(posedge clk_i) disable iff (in_reset)
    decode_valid_o == (state_q != SCHED_IDLE));

  a_bank_released_by_owner :
  assert property (@(posedge clk_i) disable iff (in_reset)
    bank_release_valid_o |-> decode_valid_o && bank_release_o == decode_bank_o);

  a_release_before_soon :
  assert property (@(posedge clk_i) disable iff (in_reset)
    engine_release_o |-> engine_release_soon_o);
  // verilog_format: on

  // Rows of the pass-1 failure list
  // Scan only the COL_PARITY entries that the list keeps. Past them the hand-off carries row 0, also
  // when more rows failed.
  bitmap_t listed_rows;

  always_comb begin
    listed_rows = '0;
    for (int entry = 0; entry < COL_PARITY; entry++) begin
      if (counter_t'(entry) < previous_count_q) begin
        listed_rows[previous_pos_q[entry]] = 1'b1;
      end
    end
  end

  // verilog_format: off
  a_handoff_flags_hold_list :
  assert property (@(posedge clk_i) disable iff (in_reset)
    started_q |-> (listed_rows & ~(row_nonzero_i | row_lost_i)) == '0);

  a_corrected_bitmaps_final :
  assert property (@(posedge clk_i) disable iff (in_reset)
    completion_valid_o && !raw_q |->
      completion_o.row_failed == row_failed_q && completion_o.col_failed == col_failed_q);

  a_raw_bitmaps_cover_final :
  assert property (@(posedge clk_i) disable iff (in_reset)
    completion_valid_o && raw_q |->
      (completion_o.row_failed & row_failed_q) == row_failed_q
      && (completion_o.col_failed & col_failed_q) == col_failed_q);

  a_one_pass_bitmaps_final :
  assert property (@(posedge clk_i) disable iff (in_reset)
    completion_valid_o && passes_q == PASS_W'(1) |->
      completion_o.row_failed == row_failed_q && completion_o.col_failed == col_failed_q);

  a_counts_final_flags :
  assert property (@(posedge clk_i) disable iff (in_reset)
    completion_valid_o |->
      int'(completion_o.stats.rows_uncorrectable) == $countones(row_failed_q)
      && int'(completion_o.stats.cols_uncorrectable) == $countones(col_failed_q));
  // verilog_format: on

  // Lost rows at the hand-off and after the last pass, counted at once
  int unsigned handoff_lost_count;
  logic        lost_at_settle;

  always_ff @(posedge clk_i) begin
    if (started_q) begin
      handoff_lost_count <= $countones(lost_marks);
    end
    if (state_q == SCHED_SETTLE) begin
      lost_at_settle <= lost_left;
    end
  end

  // verilog_format: off
  a_lost_count_before_barrier :
  assert property (@(posedge clk_i) disable iff (in_reset)
    state_q == SCHED_BARRIER |-> !started_q && !lost_grouped_q && !lost_summed_q);

  a_lost_clear_rule :
  assert property (@(posedge clk_i) disable iff (in_reset)
    state_q == SCHED_BARRIER |-> lost_clear_o == (kind == CW_COL
      && int'(current_count_q) <= BUILD.row_parity && handoff_lost_count <= BUILD.col_parity));

  a_lost_row_fails_every_column :
  assert property (@(posedge clk_i) disable iff (in_reset)
    completion_valid_o && lost_at_settle |->
      (completion_o.col_failed & COL_MASK) == COL_MASK
      && int'(completion_o.stats.cols_uncorrectable) == BUILD.cols);

  a_memory_counts_no_wrap :
  assert property (@(posedge clk_i) disable iff (in_reset)
    state_q == SCHED_PASS && done_valid_i |->
      int'(memory_q.corrected) + int'(done_i.memory_corrected) < 2 ** STAT_W
      && int'(memory_q.uncorrectable) + int'(done_i.memory_uncorrectable) < 2 ** STAT_W);
  // verilog_format: on

  // Jobs that leave a suspect out
  logic job_cut_q;

  always_ff @(posedge clk_i) begin
    if (read_pending_q) begin
      job_cut_q <= !job_next.force_fail && weighted_cut;
    end
  end

  // verilog_format: off
  a_limits_legal :
  assert property (@(posedge clk_i) disable iff (in_reset)
    start |-> int'(handoff_i.confidence.row_limit) <= ROW_PARITY
      && int'(handoff_i.confidence.col_limit) <= COL_PARITY);

  a_weighted_within_limit :
  assert property (@(posedge clk_i) disable iff (in_reset)
    job_valid_o && policy == ERASE_WEIGHTED |->
      job_o.erasure_count <= (kind == CW_ROW ? COUNT_W'(row_limit_q) : COUNT_W'(col_limit_q)));

  a_cut_leaves_two_free :
  assert property (@(posedge clk_i) disable iff (in_reset)
    job_valid_o && job_cut_q |-> int'(job_o.erasure_count) + 2 <= kind_parity);

  a_cut_only_weighted :
  assert property (@(posedge clk_i) disable iff (in_reset)
    job_valid_o && job_cut_q |-> policy == ERASE_WEIGHTED && !job_o.force_fail);

  a_column_result_without_key :
  assert property (@(posedge clk_i) disable iff (in_reset)
    done_valid_i && done_i.kind == CW_COL |-> done_i.key == '0);

  a_lost_row_result_failed :
  assert property (@(posedge clk_i) disable iff (in_reset)
    done_valid_i && done_i.key.lost |-> !done_i.accept && done_i.key.score == '0);

  a_list_counts_failures :
  assert property (@(posedge clk_i) disable iff (in_reset)
    state_q == SCHED_PASS || state_q == SCHED_BARRIER |->
      int'(failed_listed) == (int'(current_count_q) < LIST_DEPTH ?
                              int'(current_count_q) : LIST_DEPTH));

  a_failed_columns_in_order :
  assert property (@(posedge clk_i) disable iff (in_reset)
    kind == CW_COL && (state_q == SCHED_PASS || state_q == SCHED_BARRIER) |-> failed_key == '0);
  // verilog_format: on

  // Failed rows in rank order
  for (genvar entry = 0; entry + 1 < LIST_DEPTH; entry++) begin : g_rank_checks
    fail_key_t ahead;
    fail_key_t behind;

    assign ahead  = ~failed_key[entry];
    assign behind = ~failed_key[entry+1];

    a_failed_rows_ranked :
    assert property (@(posedge clk_i) disable iff (in_reset)
      int'(failed_listed) > entry + 1 |->
        ahead > behind
        || ahead == behind && failed_index[entry] < failed_index[entry+1]);
  end
`endif

`ifndef SYNTHESIS
  // Timer span from hand-off to decode-complete
  // verilog_format: off
  a_timer_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start |=> timing_q && timer_q == timer_t'(TIMER_LOAD[$past(passes)]));
  a_timer_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      timing_q && !fire && !start |=> timing_q && timer_q == $past(timer_q) - 1'b1);
  a_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire && !start |=> !timing_q);
  // verilog_format: on
`endif

`ifndef SYNTHESIS
  // Engine release against decode-complete
  // verilog_format: off
  a_release_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !timing_q && !start |-> engine_release_o && engine_release_soon_o);
  a_release_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      timing_q && engine_release_o |-> ##[0:1] fire);
  a_release_not_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !engine_release_o |-> !fire [* 2]);
  a_release_soon_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (timing_q || start) && engine_release_soon_o |-> ##[0:SOON_SPAN] fire);
  a_release_soon_not_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !engine_release_soon_o |-> !fire [* SOON_SPAN + 1]);
  // verilog_format: on
`endif

endmodule

// Ingest front end

module dnd_ingest #(
    parameter dnd_pkg::build_t BUILD = dnd_pkg::BUILD_DEFAULT,
    parameter type data_req_t = dnd_pkg::data_req_t,
    parameter type header_req_t = dnd_pkg::header_req_t,
    parameter type stream_rsp_t = dnd_pkg::stream_rsp_t,
    parameter type cfg_t = dnd_pkg::cfg_t,
    parameter type job_t = dnd_pkg::job_t,
    parameter type result_t = dnd_pkg::result_t,
    parameter type buf_write_t = dnd_pkg::buf_write_t,
    parameter type syndromes_t = dnd_pkg::syndromes_t,
    parameter type row_info_t = dnd_pkg::row_info_t,
    parameter type block_ctx_t = dnd_pkg::block_ctx_t,
    parameter type handoff_t = dnd_pkg::handoff_t
) (
    input logic clk_i,
    // tready follows the reset directly, so no beat is taken while the logic behind it is in reset.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Streams
    input data_req_t data_req_i,
    output stream_rsp_t data_rsp_o,  // tready: high whenever out of reset
    input header_req_t header_req_i,
    output stream_rsp_t header_rsp_o,  // tready: high whenever out of reset
    // Configuration and time
    // The thresholds of the configuration belong to the statistics.
    // verilator lint_off UNUSEDSIGNAL
    input cfg_t cfg_i,  // active configuration, captured at a first beat
    // verilator lint_on UNUSEDSIGNAL
    input logic [dnd_pkg::MAX_STREAMS-1:0] ring_pending_i,
    input logic [dnd_pkg::MAX_STREAMS-1:0] ring_epoch_i,
    output logic block_open_o,  // a framed block has begun and not ended (incl. this cycle's beat)
    output logic block_end_o,  // this cycle's beat is a tlast
    input dnd_pkg::time_t now_i,
    // Buffer pool
    input logic free_valid_i,
    input logic [dnd_pkg::BUF_ID_W-1:0] free_buffer_i,
    output logic alloc_o,
    output logic buf_write_valid_o,
    output buf_write_t buf_write_o,
    output logic fill_done_o,  // at T + D0, block kept
    output logic fill_drop_o,  // at T + D0, block dropped at its tlast
    output logic [dnd_pkg::BUF_ID_W-1:0] fill_buffer_o,
    // Syndrome store, filling side (see store ports)
    output logic bind_valid_o,
    output logic [dnd_pkg::BANK_W-1:0] bind_bank_o,
    output logic col_rd_valid_o,
    output logic [dnd_pkg::BANK_W-1:0] col_rd_bank_o,
    output logic [dnd_pkg::INDEX_W-1:0] col_rd_index_o,
    input syndromes_t col_rd_data_i,
    output logic col_wr_valid_o,
    output logic [dnd_pkg::BANK_W-1:0] col_wr_bank_o,
    output logic [dnd_pkg::INDEX_W-1:0] col_wr_index_o,
    output syndromes_t col_wr_data_o,
    output logic row_wr_valid_o,
    output logic [dnd_pkg::BANK_W-1:0] row_wr_bank_o,
    output logic [dnd_pkg::INDEX_W-1:0] row_wr_index_o,
    output syndromes_t row_wr_syndrome_o,
    output row_info_t row_wr_info_o,
    output logic lost_valid_o,
    output logic [dnd_pkg::BANK_W-1:0] lost_bank_o,
    output logic [dnd_pkg::INDEX_W-1:0] lost_index_o,
    output logic missing_valid_o,
    output logic [dnd_pkg::BANK_W-1:0] missing_bank_o,
    output logic [dnd_pkg::INDEX_W:0] missing_from_o,
    // Engine, first pass
    output logic first_job_valid_o,
    input logic first_job_ready_i,
    output job_t first_job_o,
    input logic first_result_valid_i,
    input result_t first_result_i,
    // Pass schedulers, one entry per engine
    input logic [dnd_pkg::MAX_ENGINES-1:0] engine_release_i,  // complete by the cycle after this one
    input logic [dnd_pkg::MAX_ENGINES-1:0] engine_release_soon_i,  // complete by ROWS * COLS + 1
    input logic [dnd_pkg::MAX_ENGINES-1:0] bank_release_valid_i,  // a decoding bank is free again
    input logic [dnd_pkg::MAX_ENGINES-1:0][dnd_pkg::BANK_W-1:0] bank_release_i,
    output logic handoff_valid_o,  // at T + D0 for kept and dropped-at-tlast blocks
    output handoff_t handoff_o,
    // Output DMA, one entry per block that leaves a record
    input logic drop_room_i,  // a drop record started now will be queued
    output logic arrival_valid_o,
    output block_ctx_t arrival_o,
    output logic [dnd_pkg::MAX_STREAMS-1:0] ring_capture_o,  // first beat, block carries a change
    // Counted events
    output dnd_pkg::ingest_events_t events_o
);

  import dnd_ingest_pkg::*;

  localparam int unsigned HANDOFF_DELAY = dnd_pkg::handoff_delay(BUILD);
  localparam int unsigned ROW_FIFO_DEPTH = 2 ** $clog2(HANDOFF_DELAY);
  localparam int unsigned TIMER_W = $clog2(HANDOFF_DELAY + 1);
  localparam int unsigned BUF_ID_W = dnd_pkg::BUF_ID_W;
  localparam int unsigned BANK_W = dnd_pkg::BANK_W;
  localparam int unsigned BANKS = dnd_pkg::BANK_COUNT;
  localparam int unsigned ENGINES = BUILD.engines;
  localparam int unsigned ENGINE_W = dnd_pkg::ENGINE_W;

  // One bank fills and each engine decodes one
  localparam logic [BANKS-1:0] BUILT_BANKS = BANKS'((1 << (ENGINES + 1)) - 1);

  typedef logic [TIMER_W-1:0] timer_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ENGINE_W-1:0] engine_t;

  // Block framing and admission
  logic ready;
  logic beat;
  logic first;
  logic in_block_q;
  logic store_q;
  bank_t bank_q;
  logic beat_store;
  bank_t beat_bank;
  logic header_found;
  logic header_stale;
  logic stream_ok;
  bank_t free_bank;
  logic admit;
  logic record_drop;
  logic block_end;
  logic keep;

  // Engine choice at tlast
  engine_t last_engine_q;
  engine_t preferred;
  engine_t other;
  logic handoff_clear;
  logic take_preferred;
  logic take_other;
  engine_t chosen;

  // Per-bank block state
  logic [BANKS-1:0] bank_busy_q;
  logic [BANKS-1:0][BUF_ID_W-1:0] buffer_q;
  logic [BANKS-1:0] raw_mode_q;
  dnd_pkg::inject_cfg_t [BANKS-1:0] inject_q;
  logic [BANKS-1:0][dnd_pkg::PASS_W-1:0] passes_q;
  dnd_pkg::erasure_policy_e [BANKS-1:0][dnd_pkg::MAX_PASSES-1:0] policy_q;
  dnd_pkg::confidence_cfg_t [BANKS-1:0] confidence_q;
  logic [BANKS-1:0] timer_active_q;
  timer_t [BANKS-1:0] timer_q;
  logic [BANKS-1:0] kept_q;
  engine_t [BANKS-1:0] engine_q;
  logic [BANKS-1:0] squash_q;
  logic [BANKS-1:0] fire;
  logic [BANKS-1:0] drop_release_q;
  logic [BANKS-1:0] admit_bank;
  logic [BANKS-1:0] end_bank;
  logic [BANKS-1:0] release_bank;

  // Pipeline links
  logic placed_valid;
  placed_byte_t placed;
  logic before_valid;
  row_end_t mark_end;
  logic after_valid;
  row_end_t last_end;
  logic over_length;
  bank_t over_length_bank;
  logic over_length_event;
  logic event_valid;
  row_event_t row_event;
  logic fix_valid;
  row_fix_t fix;
  logic fix_pop;
  logic release_valid;
  release_t release_byte;
  logic [dnd_pkg::SYM_W-1:0] release_data;
  logic outcome_valid;
  row_outcome_t outcome;
  logic range_valid;
  lost_range_t range;
  logic tally_valid;
  bank_t tally_bank;
  logic [dnd_pkg::INDEX_W:0] tally_first_errors;
  logic [dnd_pkg::COUNT_W-1:0] tally_erasures;
  logic tally_lost;
  logic tally_last;
  logic [dnd_pkg::INDEX_W:0] tally_rows_received;
  logic symbols_valid;
  bank_t symbols_bank;
  logic [dnd_pkg::COUNT_W-1:0] symbols;

  // Per-bank results
  logic [BANKS-1:0][dnd_pkg::STAT_W-1:0] first_errors;
  logic [BANKS-1:0][dnd_pkg::STAT_W-1:0] symbols_corrected;
  logic [BANKS-1:0][dnd_pkg::STAT_W-1:0] erasures_used;
  logic [BANKS-1:0] lost_rows;
  logic [BANKS-1:0] block_over_length;
  logic [BANKS-1:0][dnd_pkg::INDEX_W:0] rows_received;
  logic [BANKS-1:0][dnd_pkg::INDEX_W:0] fail_count;
  logic [BANKS-1:0][dnd_pkg::MAX_PARITY-1:0][dnd_pkg::INDEX_W-1:0] fail_rows;
  logic [BANKS-1:0] first_pass_busy;
  logic [BANKS-1:0] row_fifo_busy;
  logic [BANKS-1:0] col_accum_busy;
  logic [BANKS-1:0] writer_busy;
  logic [BANKS-1:0] walker_busy;
  logic [BANKS-1:0] tally_busy;
  logic [BANKS-1:0] bank_busy_work;

  assign ready = rst_ni;
  assign data_rsp_o.tready = ready;
  assign header_rsp_o.tready = ready;
  assign beat = data_req_i.tvalid && ready;
  assign first = beat && !in_block_q;
  assign block_open_o = beat || in_block_q;

  // Pair the header and admit the block
  dnd_ingest_admission #(
      .BUILD       (BUILD),
      .header_req_t(header_req_t),
      .cfg_t       (cfg_t),
      .block_ctx_t (block_ctx_t)
  ) u_admission (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .header_req_i   (header_req_i),
      .ready_i        (ready),
      .first_i        (first),
      .cfg_i          (cfg_i),
      .ring_pending_i (ring_pending_i),
      .ring_epoch_i   (ring_epoch_i),
      .now_i          (now_i),
      .free_valid_i   (free_valid_i),
      .free_buffer_i  (free_buffer_i),
      .bank_busy_i    (bank_busy_q | ~BUILT_BANKS),
      .drop_room_i    (drop_room_i),
      .admit_o        (admit),
      .free_bank_o    (free_bank),
      .record_drop_o  (record_drop),
      .header_found_o (header_found),
      .stream_ok_o    (stream_ok),
      .header_stale_o (header_stale),
      .arrival_valid_o(arrival_valid_o),
      .arrival_o      (arrival_o),
      .ring_capture_o (ring_capture_o)
  );
  assign alloc_o = admit;

  assign beat_store = first ? admit : store_q;
  assign beat_bank = first ? free_bank : bank_q;
  assign block_end = beat && data_req_i.tlast;
  assign block_end_o = block_end;

  // Choose the engine at tlast, the one the last kept block did not take first
  // The engine not taken must complete by T + ROWS * COLS + 1, the earliest tlast of a full block
  // behind this one, so that a short block never takes the last free engine from it.
  assign handoff_clear = !(|(timer_active_q & kept_q));
  assign preferred = ENGINES > 1 ? !last_engine_q : '0;
  assign other = !preferred;
  assign take_preferred = engine_release_i[preferred]
                       && (ENGINES == 1 || engine_release_soon_i[other]);
  assign take_other = ENGINES > 1 && engine_release_i[other] && engine_release_soon_i[preferred];
  assign keep = handoff_clear && (take_preferred || take_other);
  assign chosen = take_preferred ? preferred : other;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_engine_q <= '1;
    end else if (block_end && beat_store && keep) begin
      last_engine_q <= chosen;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_block_q <= 1'b0;
      store_q    <= 1'b0;
      bank_q     <= '0;
    end else if (beat) begin
      in_block_q <= !data_req_i.tlast;
      store_q    <= beat_store;
      bank_q     <= beat_bank;
    end
  end

  // Capture the configuration of an admitted block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_q     <= '0;
      raw_mode_q   <= '0;
      inject_q     <= '0;
      passes_q     <= '0;
      policy_q     <= '0;
      confidence_q <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (admit_bank[bank]) begin
          buffer_q[bank]     <= free_buffer_i;
          raw_mode_q[bank]   <= cfg_i.raw_mode;
          inject_q[bank]     <= cfg_i.inject;
          passes_q[bank]     <= cfg_i.passes;
          policy_q[bank]     <= cfg_i.policy;
          confidence_q[bank] <= cfg_i.confidence;
        end
      end
    end
  end

  // Erasure settings of each bank
  dnd_pkg::erasure_policy_e [BANKS-1:0] first_policy;
  rank_t [BANKS-1:0] cutoff;
  limit_t [BANKS-1:0] row_limit;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_first_pass_cfg
    assign first_policy[bank] = policy_q[bank][0];
    assign cutoff[bank]       = confidence_q[bank].cutoff;
    assign row_limit[bank]    = confidence_q[bank].row_limit;
  end

  // Decode the bank of each event
  // Every per-bank array is reached through these decodes, so no index can name a bank past the last.
  always_comb begin
    release_bank = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      admit_bank[bank] = admit && free_bank == bank_t'(bank);
      end_bank[bank]   = block_end && beat_store && beat_bank == bank_t'(bank);
      for (int engine = 0; engine < ENGINES; engine++) begin
        release_bank[bank] |= bank_release_valid_i[engine]
            && bank_release_i[engine] == bank_t'(bank);
      end
    end
  end

  // Bind, hand-off timers, drops and bank ownership
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_fire
    assign fire[bank] = timer_active_q[bank] && timer_q[bank] == timer_t'(1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_busy_q    <= '0;
      drop_release_q <= '0;
      timer_active_q <= '0;
      timer_q        <= '0;
      kept_q         <= '0;
      engine_q       <= '0;
      squash_q       <= '0;
    end else begin
      // Free a dropped block's bank in its hand-off cycle, so it is held through T + D0
      drop_release_q <= fire & ~kept_q;
      for (int bank = 0; bank < BANKS; bank++) begin
        if (timer_active_q[bank]) begin
          timer_q[bank] <= timer_q[bank] - 1'b1;
        end
        if (fire[bank]) begin
          timer_active_q[bank] <= 1'b0;
        end
        if (drop_release_q[bank]) begin
          bank_busy_q[bank] <= 1'b0;
        end
        if (release_bank[bank]) begin
          bank_busy_q[bank] <= 1'b0;
        end
        if (admit_bank[bank]) begin
          bank_busy_q[bank] <= 1'b1;
          squash_q[bank]    <= 1'b0;
        end
        if (end_bank[bank]) begin
          timer_active_q[bank] <= 1'b1;
          timer_q[bank]        <= timer_t'(HANDOFF_DELAY - 1);
          kept_q[bank]         <= keep;
          engine_q[bank]       <= chosen;
          squash_q[bank]       <= !keep;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bind_valid_o <= 1'b0;
      bind_bank_o  <= '0;
    end else begin
      bind_valid_o <= admit;
      if (admit) begin
        bind_bank_o <= free_bank;
      end
    end
  end

  // Frame rows
  dnd_ingest_framer #(
      .BUILD(BUILD)
  ) u_framer (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .beat_valid_i       (beat),
      .beat_data_i        (data_req_i.tdata),
      .beat_erasure_i     (data_req_i.tuser[dnd_pkg::TUSER_ERASURE]),
      .beat_reliability_i (data_req_i.tuser[dnd_pkg::TUSER_RELIABILITY+:dnd_pkg::RELIABILITY_W]),
      .beat_mark_i        (data_req_i.tuser[dnd_pkg::TUSER_ROW_START]),
      .beat_last_i        (data_req_i.tlast),
      .beat_first_i       (first),
      .beat_store_i       (beat_store),
      .beat_bank_i        (beat_bank),
      .placed_valid_o     (placed_valid),
      .placed_o           (placed),
      .before_valid_o     (before_valid),
      .before_o           (mark_end),
      .after_valid_o      (after_valid),
      .after_o            (last_end),
      .over_length_o      (over_length),
      .over_length_bank_o (over_length_bank),
      .over_length_event_o(over_length_event)
  );

  // Row syndromes, candidates and scores
  dnd_ingest_row_syndrome #(
      .BUILD      (BUILD),
      .syndromes_t(syndromes_t),
      .row_info_t (row_info_t)
  ) u_row_syndrome (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .placed_valid_i(placed_valid),
      .placed_i      (placed),
      .cutoff_i      (cutoff),
      .before_valid_i(before_valid),
      .before_i      (mark_end),
      .after_valid_i (after_valid),
      .after_i       (last_end),
      .event_valid_o (event_valid),
      .event_o       (row_event)
  );

  // Pass-1 jobs, results and row store writes
  dnd_ingest_first_pass #(
      .BUILD      (BUILD),
      .job_t      (job_t),
      .result_t   (result_t),
      .syndromes_t(syndromes_t),
      .row_info_t (row_info_t)
  ) u_first_pass (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .event_valid_i        (event_valid),
      .event_i              (row_event),
      .squash_i             (squash_q),
      .policy_i             (first_policy),
      .row_limit_i          (row_limit),
      .job_valid_o          (first_job_valid_o),
      .job_ready_i          (first_job_ready_i),
      .job_o                (first_job_o),
      .result_valid_i       (first_result_valid_i),
      .result_i             (first_result_i),
      .fix_valid_o          (fix_valid),
      .fix_pop_i            (fix_pop),
      .fix_o                (fix),
      .row_wr_valid_o       (row_wr_valid_o),
      .row_wr_bank_o        (row_wr_bank_o),
      .row_wr_index_o       (row_wr_index_o),
      .row_wr_syndrome_o    (row_wr_syndrome_o),
      .row_wr_info_o        (row_wr_info_o),
      .missing_valid_o      (missing_valid_o),
      .missing_bank_o       (missing_bank_o),
      .missing_from_o       (missing_from_o),
      .range_valid_o        (range_valid),
      .range_o              (range),
      .tally_valid_o        (tally_valid),
      .tally_bank_o         (tally_bank),
      .tally_first_errors_o (tally_first_errors),
      .tally_erasures_o     (tally_erasures),
      .tally_lost_o         (tally_lost),
      .tally_last_o         (tally_last),
      .tally_rows_received_o(tally_rows_received),
      .symbols_valid_o      (symbols_valid),
      .symbols_bank_o       (symbols_bank),
      .symbols_o            (symbols),
      .busy_o               (first_pass_busy)
  );

  // Row FIFO and fix merge
  dnd_ingest_row_fifo #(
      .BUILD(BUILD),
      .DEPTH(ROW_FIFO_DEPTH)
  ) u_row_fifo (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .placed_valid_i (placed_valid),
      .placed_i       (placed),
      .event_valid_i  (event_valid),
      .event_i        (row_event),
      .squash_i       (squash_q),
      .fix_valid_i    (fix_valid),
      .fix_i          (fix),
      .fix_pop_o      (fix_pop),
      .out_valid_o    (release_valid),
      .out_o          (release_byte),
      .out_data_o     (release_data),
      .outcome_valid_o(outcome_valid),
      .outcome_o      (outcome),
      .busy_o         (row_fifo_busy)
  );

  // Column syndromes of the filling bank
  dnd_ingest_col_accum #(
      .BUILD      (BUILD),
      .syndromes_t(syndromes_t)
  ) u_col_accum (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_valid_i    (release_valid),
      .in_i          (release_byte),
      .in_data_i     (release_data),
      .col_rd_valid_o(col_rd_valid_o),
      .col_rd_bank_o (col_rd_bank_o),
      .col_rd_index_o(col_rd_index_o),
      .col_rd_data_i (col_rd_data_i),
      .col_wr_valid_o(col_wr_valid_o),
      .col_wr_bank_o (col_wr_bank_o),
      .col_wr_index_o(col_wr_index_o),
      .col_wr_data_o (col_wr_data_o),
      .busy_o        (col_accum_busy)
  );

  // Buffer words
  dnd_ingest_writer #(
      .buf_write_t(buf_write_t)
  ) u_writer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (release_valid),
      .in_i         (release_byte),
      .in_data_i    (release_data),
      .buffer_i     (buffer_q),
      .raw_mode_i   (raw_mode_q),
      .inject_i     (inject_q),
      .write_valid_o(buf_write_valid_o),
      .write_o      (buf_write_o),
      .busy_o       (writer_busy)
  );

  // Lost bits of lost and skipped rows
  dnd_ingest_lost_walker u_lost_walker (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .range_valid_i(range_valid),
      .range_i      (range),
      .lost_valid_o (lost_valid_o),
      .lost_bank_o  (lost_bank_o),
      .lost_index_o (lost_index_o),
      .busy_o       (walker_busy)
  );

  // Statistics and failure list
  dnd_ingest_tally #(
      .BUILD(BUILD)
  ) u_tally (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .bind_i            (bind_valid_o),
      .bind_bank_i       (bind_bank_o),
      .row_valid_i       (tally_valid),
      .row_bank_i        (tally_bank),
      .row_first_errors_i(tally_first_errors),
      .row_erasures_i    (tally_erasures),
      .row_lost_i        (tally_lost),
      .row_last_i        (tally_last),
      .row_received_i    (tally_rows_received),
      .symbols_valid_i   (symbols_valid),
      .symbols_bank_i    (symbols_bank),
      .symbols_i         (symbols),
      .over_length_i     (over_length),
      .over_length_bank_i(over_length_bank),
      .outcome_valid_i   (outcome_valid),
      .outcome_i         (outcome),
      .first_errors_o    (first_errors),
      .symbols_o         (symbols_corrected),
      .erasures_o        (erasures_used),
      .lost_rows_o       (lost_rows),
      .over_length_o     (block_over_length),
      .rows_received_o   (rows_received),
      .fail_count_o      (fail_count),
      .fail_rows_o       (fail_rows),
      .busy_o            (tally_busy)
  );

  assign bank_busy_work = first_pass_busy | row_fifo_busy | col_accum_busy | writer_busy
                        | walker_busy | tally_busy;

  // Hand the block to the scheduler at T + D0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handoff_valid_o <= 1'b0;
      handoff_o       <= '0;
      fill_done_o     <= 1'b0;
      fill_drop_o     <= 1'b0;
      fill_buffer_o   <= '0;
    end else begin
      handoff_valid_o <= |fire;
      fill_done_o     <= |(fire & kept_q);
      fill_drop_o     <= |(fire & ~kept_q);
      // Tlasts are at least a cycle apart, so at most one timer fires
      for (int bank = 0; bank < BANKS; bank++) begin
        if (fire[bank]) begin
          fill_buffer_o                    <= buffer_q[bank];
          handoff_o.buffer                 <= buffer_q[bank];
          handoff_o.bank                   <= bank_t'(bank);
          handoff_o.engine                 <= engine_q[bank];
          handoff_o.dropped                <= !kept_q[bank];
          handoff_o.raw_mode               <= raw_mode_q[bank];
          handoff_o.passes                 <= passes_q[bank];
          handoff_o.policy                 <= policy_q[bank];
          handoff_o.confidence             <= confidence_q[bank];
          handoff_o.rows_received          <= rows_received[bank];
          handoff_o.over_length            <= block_over_length[bank];
          handoff_o.lost_rows              <= lost_rows[bank];
          handoff_o.rows_first_pass_errors <= first_errors[bank];
          handoff_o.symbols_corrected      <= symbols_corrected[bank];
          handoff_o.erasures_used          <= erasures_used[bank];
          handoff_o.fail_count             <= fail_count[bank];
          handoff_o.fail_rows              <= fail_rows[bank];
        end
      end
    end
  end

  // Count events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_o <= '0;
    end else begin
      events_o.discarded_disabled  <= first && !cfg_i.enable;
      events_o.dropped_no_header   <= first && cfg_i.enable && !header_found;
      events_o.dropped_bad_stream  <= first && cfg_i.enable && header_found && !stream_ok;
      events_o.dropped_no_buffer   <= record_drop && !free_valid_i;
      events_o.dropped_no_bank     <= record_drop && free_valid_i;
      events_o.dropped_engine_busy <= block_end && beat_store && !keep;
      events_o.stale_header        <= header_stale;
      events_o.over_length         <= over_length_event;
    end
  end

  // Elaboration checks
  initial begin
    assert (HANDOFF_DELAY >= 2)
    else $error("dnd_ingest needs a hand-off delay of at least two cycles");
    assert (ROW_FIFO_DEPTH >= BUILD.cols + 2)
    else $error("dnd_ingest row FIFO shorter than a row");
    assert (ENGINES >= 1 && ENGINES <= dnd_pkg::MAX_ENGINES && ENGINES + 1 <= BANKS)
    else $error("dnd_ingest takes one or two engines");
  end

  // Assertions
  // verilog_format: off
  a_one_fire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(fire));
  a_admit_bank_built :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit |-> $onehot(admit_bank));
  a_all_landed_at_handoff :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handoff_valid_o |-> !bank_flag(bank_busy_work, handoff_o.bank));
  a_no_write_after_handoff :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_write_valid_o |-> |bank_busy_q);
  a_store_writes_bound_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (col_wr_valid_o |-> bank_flag(bank_busy_q, col_wr_bank_o))
      and (row_wr_valid_o |-> bank_flag(bank_busy_q, row_wr_bank_o))
      and (lost_valid_o |-> bank_flag(bank_busy_q, lost_bank_o)));
  a_banks_built :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bank_busy_q & ~BUILT_BANKS) == '0);
  a_tlast_has_timer_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      block_end && beat_store |-> end_bank != '0 && (end_bank & timer_active_q) == '0);
  a_drop_frees_bank_at_handoff :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drop_release_q != '0 |-> handoff_valid_o && fill_drop_o
      && bank_flag(drop_release_q, handoff_o.bank));
  a_handoff_with_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handoff_valid_o |-> fill_done_o != fill_drop_o && fill_buffer_o == handoff_o.buffer);
  a_kept_engine_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      block_end && beat_store && keep |->
      int'(chosen) < ENGINES && engine_release_i[chosen] && handoff_clear);
  a_handoff_engine_built :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handoff_valid_o && !handoff_o.dropped |-> int'(handoff_o.engine) < ENGINES);

  // verilog_format: on

  // Bank releases, from each engine and from a drop at tlast
  for (genvar engine = 0; engine < dnd_pkg::MAX_ENGINES; engine++) begin : g_release_checks
    if (engine < ENGINES) begin : g_built
      logic [BANKS-1:0] releasable;
      logic             release_bank_held;

      assign releasable = bank_busy_q & ~timer_active_q & ~fire & ~drop_release_q;
      assign release_bank_held = bank_flag(releasable, bank_release_i[engine]);

      a_release_busy_bank :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          bank_release_valid_i[engine] |-> release_bank_held);
    end
  end

  // Engine choice and releases with two engines
  if (ENGINES > 1) begin : g_two_engines
    a_releases_apart :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bank_release_valid_i[0] && bank_release_valid_i[1] |-> bank_release_i[0] != bank_release_i[1]);
    a_not_taken_completes_soon :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        block_end && beat_store && keep |-> engine_release_soon_i[!chosen]);
    a_kept_engine_alternates :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        block_end && beat_store && keep && engine_release_i[preferred] && chosen != preferred
        |-> !engine_release_soon_i[other]);
  end

endmodule

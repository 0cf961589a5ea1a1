// Ingest front end and its planted fault side by side

module dnd_formal_ingest_miter_dut (
    input logic clk_i,
    input logic rst_ni,
    input dnd_pkg::data_req_t data_req_i,
    input dnd_pkg::header_req_t header_req_i,
    input dnd_pkg::cfg_t cfg_i,
    input logic [dnd_pkg::MAX_STREAMS-1:0] ring_pending_i,
    input logic [dnd_pkg::MAX_STREAMS-1:0] ring_epoch_i,
    input dnd_pkg::time_t now_i,
    input logic free_valid_i,
    input logic [dnd_pkg::BUF_ID_W-1:0] free_buffer_i,
    input dnd_pkg::syndromes_t col_rd_data_i,
    input logic first_job_ready_i,
    input logic first_result_valid_i,
    input dnd_pkg::result_t first_result_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0] engine_release_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0] engine_release_soon_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0] bank_release_valid_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0][dnd_pkg::BANK_W-1:0] bank_release_i,
    input logic drop_room_i,
    output logic out_match_o,
    output logic storage_match_o,
    output logic control_match_o,
    output logic admission_match_o,
    output logic framer_match_o,
    output logic row_syndrome_match_o,
    output logic first_pass_match_o,
    output logic row_fifo_match_o,
    output logic col_accum_match_o,
    output logic writer_match_o,
    output logic lost_walker_match_o,
    output logic tally_match_o,
    output logic admit_o,
    output logic [dnd_pkg::BANK_W-1:0] free_bank_o,
    output dnd_pkg::inject_cfg_t [dnd_pkg::BANK_COUNT-1:0] reference_inject_o,
    output dnd_pkg::inject_cfg_t [dnd_pkg::BANK_COUNT-1:0] mutant_inject_o,
    output logic [dnd_pkg::BANK_COUNT-1:0] timer_active_o,
    output logic [dnd_pkg::BANK_COUNT-1:0][dnd_pkg::ENGINE_W-1:0] reference_engine_o,
    output logic [dnd_pkg::BANK_COUNT-1:0][dnd_pkg::ENGINE_W-1:0] mutant_engine_o
);

  typedef struct packed {
    dnd_pkg::stream_rsp_t            data_rsp;
    dnd_pkg::stream_rsp_t            header_rsp;
    logic                            block_open;
    logic                            block_end;
    logic                            alloc;
    logic                            buf_write_valid;
    dnd_pkg::buf_write_t             buf_write;
    logic                            fill_done;
    logic                            fill_drop;
    logic [dnd_pkg::BUF_ID_W-1:0]    fill_buffer;
    logic                            bind_valid;
    logic [dnd_pkg::BANK_W-1:0]      bind_bank;
    logic                            col_rd_valid;
    logic [dnd_pkg::BANK_W-1:0]      col_rd_bank;
    logic [dnd_pkg::INDEX_W-1:0]     col_rd_index;
    logic                            col_wr_valid;
    logic [dnd_pkg::BANK_W-1:0]      col_wr_bank;
    logic [dnd_pkg::INDEX_W-1:0]     col_wr_index;
    dnd_pkg::syndromes_t             col_wr_data;
    logic                            row_wr_valid;
    logic [dnd_pkg::BANK_W-1:0]      row_wr_bank;
    logic [dnd_pkg::INDEX_W-1:0]     row_wr_index;
    dnd_pkg::syndromes_t             row_wr_syndrome;
    dnd_pkg::row_info_t              row_wr_info;
    logic                            lost_valid;
    logic [dnd_pkg::BANK_W-1:0]      lost_bank;
    logic [dnd_pkg::INDEX_W-1:0]     lost_index;
    logic                            missing_valid;
    logic [dnd_pkg::BANK_W-1:0]      missing_bank;
    logic [dnd_pkg::INDEX_W:0]       missing_from;
    logic                            first_job_valid;
    dnd_pkg::job_t                   first_job;
    logic                            handoff_valid;
    dnd_pkg::handoff_t               handoff;
    logic                            arrival_valid;
    dnd_pkg::block_ctx_t             arrival;
    logic [dnd_pkg::MAX_STREAMS-1:0] ring_capture;
    dnd_pkg::ingest_events_t         events;
  } ingest_out_t;

  ingest_out_t reference_out;
  ingest_out_t mutant_out;

  dnd_ingest #(
      .BUILD(dnd_pkg::BUILD_SMALL)
  ) u_reference (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .data_req_i           (data_req_i),
      .data_rsp_o           (reference_out.data_rsp),
      .header_req_i         (header_req_i),
      .header_rsp_o         (reference_out.header_rsp),
      .cfg_i                (cfg_i),
      .ring_pending_i       (ring_pending_i),
      .ring_epoch_i         (ring_epoch_i),
      .block_open_o         (reference_out.block_open),
      .block_end_o          (reference_out.block_end),
      .now_i                (now_i),
      .free_valid_i         (free_valid_i),
      .free_buffer_i        (free_buffer_i),
      .alloc_o              (reference_out.alloc),
      .buf_write_valid_o    (reference_out.buf_write_valid),
      .buf_write_o          (reference_out.buf_write),
      .fill_done_o          (reference_out.fill_done),
      .fill_drop_o          (reference_out.fill_drop),
      .fill_buffer_o        (reference_out.fill_buffer),
      .bind_valid_o         (reference_out.bind_valid),
      .bind_bank_o          (reference_out.bind_bank),
      .col_rd_valid_o       (reference_out.col_rd_valid),
      .col_rd_bank_o        (reference_out.col_rd_bank),
      .col_rd_index_o       (reference_out.col_rd_index),
      .col_rd_data_i        (col_rd_data_i),
      .col_wr_valid_o       (reference_out.col_wr_valid),
      .col_wr_bank_o        (reference_out.col_wr_bank),
      .col_wr_index_o       (reference_out.col_wr_index),
      .col_wr_data_o        (reference_out.col_wr_data),
      .row_wr_valid_o       (reference_out.row_wr_valid),
      .row_wr_bank_o        (reference_out.row_wr_bank),
      .row_wr_index_o       (reference_out.row_wr_index),
      .row_wr_syndrome_o    (reference_out.row_wr_syndrome),
      .row_wr_info_o        (reference_out.row_wr_info),
      .lost_valid_o         (reference_out.lost_valid),
      .lost_bank_o          (reference_out.lost_bank),
      .lost_index_o         (reference_out.lost_index),
      .missing_valid_o      (reference_out.missing_valid),
      .missing_bank_o       (reference_out.missing_bank),
      .missing_from_o       (reference_out.missing_from),
      .first_job_valid_o    (reference_out.first_job_valid),
      .first_job_ready_i    (first_job_ready_i),
      .first_job_o          (reference_out.first_job),
      .first_result_valid_i (first_result_valid_i),
      .first_result_i       (first_result_i),
      .engine_release_i     (engine_release_i),
      .engine_release_soon_i(engine_release_soon_i),
      .bank_release_valid_i (bank_release_valid_i),
      .bank_release_i       (bank_release_i),
      .handoff_valid_o      (reference_out.handoff_valid),
      .handoff_o            (reference_out.handoff),
      .drop_room_i          (drop_room_i),
      .arrival_valid_o      (reference_out.arrival_valid),
      .arrival_o            (reference_out.arrival),
      .ring_capture_o       (reference_out.ring_capture),
      .events_o             (reference_out.events)
  );

  dnd_ingest_mutant #(
      .BUILD(dnd_pkg::BUILD_SMALL)
  ) u_mutant (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .data_req_i           (data_req_i),
      .data_rsp_o           (mutant_out.data_rsp),
      .header_req_i         (header_req_i),
      .header_rsp_o         (mutant_out.header_rsp),
      .cfg_i                (cfg_i),
      .ring_pending_i       (ring_pending_i),
      .ring_epoch_i         (ring_epoch_i),
      .block_open_o         (mutant_out.block_open),
      .block_end_o          (mutant_out.block_end),
      .now_i                (now_i),
      .free_valid_i         (free_valid_i),
      .free_buffer_i        (free_buffer_i),
      .alloc_o              (mutant_out.alloc),
      .buf_write_valid_o    (mutant_out.buf_write_valid),
      .buf_write_o          (mutant_out.buf_write),
      .fill_done_o          (mutant_out.fill_done),
      .fill_drop_o          (mutant_out.fill_drop),
      .fill_buffer_o        (mutant_out.fill_buffer),
      .bind_valid_o         (mutant_out.bind_valid),
      .bind_bank_o          (mutant_out.bind_bank),
      .col_rd_valid_o       (mutant_out.col_rd_valid),
      .col_rd_bank_o        (mutant_out.col_rd_bank),
      .col_rd_index_o       (mutant_out.col_rd_index),
      .col_rd_data_i        (col_rd_data_i),
      .col_wr_valid_o       (mutant_out.col_wr_valid),
      .col_wr_bank_o        (mutant_out.col_wr_bank),
      .col_wr_index_o       (mutant_out.col_wr_index),
      .col_wr_data_o        (mutant_out.col_wr_data),
      .row_wr_valid_o       (mutant_out.row_wr_valid),
      .row_wr_bank_o        (mutant_out.row_wr_bank),
      .row_wr_index_o       (mutant_out.row_wr_index),
      .row_wr_syndrome_o    (mutant_out.row_wr_syndrome),
      .row_wr_info_o        (mutant_out.row_wr_info),
      .lost_valid_o         (mutant_out.lost_valid),
      .lost_bank_o          (mutant_out.lost_bank),
      .lost_index_o         (mutant_out.lost_index),
      .missing_valid_o      (mutant_out.missing_valid),
      .missing_bank_o       (mutant_out.missing_bank),
      .missing_from_o       (mutant_out.missing_from),
      .first_job_valid_o    (mutant_out.first_job_valid),
      .first_job_ready_i    (first_job_ready_i),
      .first_job_o          (mutant_out.first_job),
      .first_result_valid_i (first_result_valid_i),
      .first_result_i       (first_result_i),
      .engine_release_i     (engine_release_i),
      .engine_release_soon_i(engine_release_soon_i),
      .bank_release_valid_i (bank_release_valid_i),
      .bank_release_i       (bank_release_i),
      .handoff_valid_o      (mutant_out.handoff_valid),
      .handoff_o            (mutant_out.handoff),
      .drop_room_i          (drop_room_i),
      .arrival_valid_o      (mutant_out.arrival_valid),
      .arrival_o            (mutant_out.arrival),
      .ring_capture_o       (mutant_out.ring_capture),
      .events_o             (mutant_out.events)
  );

  // Compare every output port
  assign out_match_o = reference_out == mutant_out;

  // Compare the storage that has no reset
  assign storage_match_o = u_reference.u_first_pass.u_fixes.storage == u_mutant.u_first_pass.u_fixes.storage
      && u_reference.u_first_pass.u_job_queue.storage == u_mutant.u_first_pass.u_job_queue.storage
      && u_reference.u_first_pass.u_pending.storage == u_mutant.u_first_pass.u_pending.storage
      && u_reference.u_lost_walker.u_ranges.storage == u_mutant.u_lost_walker.u_ranges.storage
      && u_reference.u_row_fifo.u_bytes.g_flops.memory == u_mutant.u_row_fifo.u_bytes.g_flops.memory
      && u_reference.u_row_fifo.u_bytes.g_flops.read_data_q == u_mutant.u_row_fifo.u_bytes.g_flops.read_data_q
      && u_reference.u_row_fifo.u_rows.storage == u_mutant.u_row_fifo.u_rows.storage
      && u_reference.u_tally.u_outcomes.storage == u_mutant.u_tally.u_outcomes.storage;

  // Compare the block state of the front end
  assign control_match_o = u_reference.bank_busy_q == u_mutant.bank_busy_q
      && u_reference.drop_release_q == u_mutant.drop_release_q
      && u_reference.bank_q == u_mutant.bank_q
      && u_reference.buffer_q == u_mutant.buffer_q
      && u_reference.in_block_q == u_mutant.in_block_q
      && u_reference.kept_q == u_mutant.kept_q
      && u_reference.last_engine_q == u_mutant.last_engine_q
      && u_reference.passes_q == u_mutant.passes_q
      && u_reference.policy_q == u_mutant.policy_q
      && u_reference.confidence_q == u_mutant.confidence_q
      && u_reference.raw_mode_q == u_mutant.raw_mode_q
      && u_reference.squash_q == u_mutant.squash_q
      && u_reference.store_q == u_mutant.store_q
      && u_reference.timer_active_q == u_mutant.timer_active_q
      && u_reference.timer_q == u_mutant.timer_q;

  // Compare the header pairing and admission
  assign admission_match_o = u_reference.u_admission.arrival_o == u_mutant.u_admission.arrival_o
      && u_reference.u_admission.arrival_valid_o == u_mutant.u_admission.arrival_valid_o
      && u_reference.u_admission.u_header.held_q == u_mutant.u_admission.u_header.held_q
      && u_reference.u_admission.u_header.held_valid_q == u_mutant.u_admission.u_header.held_valid_q
      && u_reference.u_admission.u_header.multi_q == u_mutant.u_admission.u_header.multi_q;

  // Compare the framer
  assign framer_match_o = u_reference.u_framer.after_o == u_mutant.u_framer.after_o
      && u_reference.u_framer.after_valid_o == u_mutant.u_framer.after_valid_o
      && u_reference.u_framer.anchor_gap_q == u_mutant.u_framer.anchor_gap_q
      && u_reference.u_framer.bank_q == u_mutant.u_framer.bank_q
      && u_reference.u_framer.beats_left_q == u_mutant.u_framer.beats_left_q
      && u_reference.u_framer.before_o == u_mutant.u_framer.before_o
      && u_reference.u_framer.before_valid_o == u_mutant.u_framer.before_valid_o
      && u_reference.u_framer.block_bank_q == u_mutant.u_framer.block_bank_q
      && u_reference.u_framer.count_q == u_mutant.u_framer.count_q
      && u_reference.u_framer.data_q == u_mutant.u_framer.data_q
      && u_reference.u_framer.rank_q == u_mutant.u_framer.rank_q
      && u_reference.u_framer.first_q == u_mutant.u_framer.first_q
      && u_reference.u_framer.from_accepted_q == u_mutant.u_framer.from_accepted_q
      && u_reference.u_framer.from_held_q == u_mutant.u_framer.from_held_q
      && u_reference.u_framer.from_previous_q == u_mutant.u_framer.from_previous_q
      && u_reference.u_framer.has_previous_q == u_mutant.u_framer.has_previous_q
      && u_reference.u_framer.held_nearer_q == u_mutant.u_framer.held_nearer_q
      && u_reference.u_framer.held_q == u_mutant.u_framer.held_q
      && u_reference.u_framer.intact_q == u_mutant.u_framer.intact_q
      && u_reference.u_framer.last_q == u_mutant.u_framer.last_q
      && u_reference.u_framer.mark_q == u_mutant.u_framer.mark_q
      && u_reference.u_framer.open_q == u_mutant.u_framer.open_q
      && u_reference.u_framer.over_length_bank_o == u_mutant.u_framer.over_length_bank_o
      && u_reference.u_framer.over_length_event_o == u_mutant.u_framer.over_length_event_o
      && u_reference.u_framer.over_length_o == u_mutant.u_framer.over_length_o
      && u_reference.u_framer.over_next_q == u_mutant.u_framer.over_next_q
      && u_reference.u_framer.placed_o == u_mutant.u_framer.placed_o
      && u_reference.u_framer.placed_valid_o == u_mutant.u_framer.placed_valid_o
      && u_reference.u_framer.reanchor_ok_q == u_mutant.u_framer.reanchor_ok_q
      && u_reference.u_framer.row_gap_q == u_mutant.u_framer.row_gap_q
      && u_reference.u_framer.row_q == u_mutant.u_framer.row_q
      && u_reference.u_framer.store_q == u_mutant.u_framer.store_q
      && u_reference.u_framer.unanchored_q == u_mutant.u_framer.unanchored_q
      && u_reference.u_framer.valid_q == u_mutant.u_framer.valid_q;

  // Compare the row syndromes
  assign row_syndrome_match_o = u_reference.u_row_syndrome.event_o == u_mutant.u_row_syndrome.event_o
      && u_reference.u_row_syndrome.event_valid_o == u_mutant.u_row_syndrome.event_valid_o
      && u_reference.u_row_syndrome.info_q == u_mutant.u_row_syndrome.info_q
      && u_reference.u_row_syndrome.syndrome_q == u_mutant.u_row_syndrome.syndrome_q
      && u_reference.u_row_syndrome.score_q == u_mutant.u_row_syndrome.score_q
      && u_reference.u_row_syndrome.u_candidates.key_q == u_mutant.u_row_syndrome.u_candidates.key_q
      && u_reference.u_row_syndrome.u_candidates.value_q == u_mutant.u_row_syndrome.u_candidates.value_q
      && u_reference.u_row_syndrome.u_candidates.count_q == u_mutant.u_row_syndrome.u_candidates.count_q
      && u_reference.u_row_syndrome.u_candidates.overflow_q == u_mutant.u_row_syndrome.u_candidates.overflow_q
      && u_reference.u_row_syndrome.weight_next_q == u_mutant.u_row_syndrome.weight_next_q;

  // Compare the pass-1 jobs and fixes
  assign first_pass_match_o = u_reference.u_first_pass.hold_q == u_mutant.u_first_pass.hold_q
      && u_reference.u_first_pass.hold_valid_q == u_mutant.u_first_pass.hold_valid_q
      && u_reference.u_first_pass.missing_bank_o == u_mutant.u_first_pass.missing_bank_o
      && u_reference.u_first_pass.missing_from_o == u_mutant.u_first_pass.missing_from_o
      && u_reference.u_first_pass.missing_valid_o == u_mutant.u_first_pass.missing_valid_o
      && u_reference.u_first_pass.range_o == u_mutant.u_first_pass.range_o
      && u_reference.u_first_pass.range_valid_o == u_mutant.u_first_pass.range_valid_o
      && u_reference.u_first_pass.result_q == u_mutant.u_first_pass.result_q
      && u_reference.u_first_pass.result_valid_q == u_mutant.u_first_pass.result_valid_q
      && u_reference.u_first_pass.row_wr_bank_o == u_mutant.u_first_pass.row_wr_bank_o
      && u_reference.u_first_pass.row_wr_index_o == u_mutant.u_first_pass.row_wr_index_o
      && u_reference.u_first_pass.row_wr_info_o == u_mutant.u_first_pass.row_wr_info_o
      && u_reference.u_first_pass.row_wr_syndrome_o == u_mutant.u_first_pass.row_wr_syndrome_o
      && u_reference.u_first_pass.row_wr_valid_o == u_mutant.u_first_pass.row_wr_valid_o
      && u_reference.u_first_pass.symbols_bank_o == u_mutant.u_first_pass.symbols_bank_o
      && u_reference.u_first_pass.symbols_o == u_mutant.u_first_pass.symbols_o
      && u_reference.u_first_pass.symbols_valid_o == u_mutant.u_first_pass.symbols_valid_o
      && u_reference.u_first_pass.tally_bank_o == u_mutant.u_first_pass.tally_bank_o
      && u_reference.u_first_pass.tally_erasures_o == u_mutant.u_first_pass.tally_erasures_o
      && u_reference.u_first_pass.tally_first_errors_o == u_mutant.u_first_pass.tally_first_errors_o
      && u_reference.u_first_pass.tally_last_o == u_mutant.u_first_pass.tally_last_o
      && u_reference.u_first_pass.tally_lost_o == u_mutant.u_first_pass.tally_lost_o
      && u_reference.u_first_pass.tally_rows_received_o == u_mutant.u_first_pass.tally_rows_received_o
      && u_reference.u_first_pass.tally_valid_o == u_mutant.u_first_pass.tally_valid_o
      && u_reference.u_first_pass.u_fixes.count_q == u_mutant.u_first_pass.u_fixes.count_q
      && u_reference.u_first_pass.u_fixes.read_q == u_mutant.u_first_pass.u_fixes.read_q
      && u_reference.u_first_pass.u_fixes.write_q == u_mutant.u_first_pass.u_fixes.write_q
      && u_reference.u_first_pass.u_job_queue.count_q == u_mutant.u_first_pass.u_job_queue.count_q
      && u_reference.u_first_pass.u_job_queue.read_q == u_mutant.u_first_pass.u_job_queue.read_q
      && u_reference.u_first_pass.u_job_queue.write_q == u_mutant.u_first_pass.u_job_queue.write_q
      && u_reference.u_first_pass.u_pending.count_q == u_mutant.u_first_pass.u_pending.count_q
      && u_reference.u_first_pass.u_pending.read_q == u_mutant.u_first_pass.u_pending.read_q
      && u_reference.u_first_pass.u_pending.write_q == u_mutant.u_first_pass.u_pending.write_q;

  // Compare the row FIFO
  assign row_fifo_match_o = u_reference.u_row_fifo.col_q == u_mutant.u_row_fifo.col_q
      && u_reference.u_row_fifo.fix_index_q == u_mutant.u_row_fifo.fix_index_q
      && u_reference.u_row_fifo.out_o == u_mutant.u_row_fifo.out_o
      && u_reference.u_row_fifo.out_valid_o == u_mutant.u_row_fifo.out_valid_o
      && u_reference.u_row_fifo.outcome_o == u_mutant.u_row_fifo.outcome_o
      && u_reference.u_row_fifo.outcome_valid_o == u_mutant.u_row_fifo.outcome_valid_o
      && u_reference.u_row_fifo.read_q == u_mutant.u_row_fifo.read_q
      && u_reference.u_row_fifo.u_rows.count_q == u_mutant.u_row_fifo.u_rows.count_q
      && u_reference.u_row_fifo.u_rows.read_q == u_mutant.u_row_fifo.u_rows.read_q
      && u_reference.u_row_fifo.u_rows.write_q == u_mutant.u_row_fifo.u_rows.write_q
      && u_reference.u_row_fifo.write_q == u_mutant.u_row_fifo.write_q;

  // Compare the column accumulator
  assign col_accum_match_o = u_reference.u_col_accum.exponent_q == u_mutant.u_col_accum.exponent_q
      && u_reference.u_col_accum.last_bank_q == u_mutant.u_col_accum.last_bank_q
      && u_reference.u_col_accum.last_col_q == u_mutant.u_col_accum.last_col_q
      && u_reference.u_col_accum.last_data_q == u_mutant.u_col_accum.last_data_q
      && u_reference.u_col_accum.last_valid_q == u_mutant.u_col_accum.last_valid_q
      && u_reference.u_col_accum.product_bank_q == u_mutant.u_col_accum.product_bank_q
      && u_reference.u_col_accum.product_col_q == u_mutant.u_col_accum.product_col_q
      && u_reference.u_col_accum.product_lanes_q == u_mutant.u_col_accum.product_lanes_q
      && u_reference.u_col_accum.product_valid_q == u_mutant.u_col_accum.product_valid_q
      && u_reference.u_col_accum.weight_q == u_mutant.u_col_accum.weight_q;

  // Compare the buffer word writer
  assign writer_match_o = u_reference.u_writer.word_addr_q == u_mutant.u_writer.word_addr_q
      && u_reference.u_writer.word_bank_q == u_mutant.u_writer.word_bank_q
      && u_reference.u_writer.word_data_q == u_mutant.u_writer.word_data_q
      && u_reference.u_writer.word_end_q == u_mutant.u_writer.word_end_q
      && u_reference.u_writer.word_valid_q == u_mutant.u_writer.word_valid_q
      && u_reference.u_writer.write_o == u_mutant.u_writer.write_o
      && u_reference.u_writer.write_valid_o == u_mutant.u_writer.write_valid_o;

  // Compare the lost-row walker
  assign lost_walker_match_o = u_reference.u_lost_walker.lost_bank_o == u_mutant.u_lost_walker.lost_bank_o
      && u_reference.u_lost_walker.lost_index_o == u_mutant.u_lost_walker.lost_index_o
      && u_reference.u_lost_walker.lost_valid_o == u_mutant.u_lost_walker.lost_valid_o
      && u_reference.u_lost_walker.next_q == u_mutant.u_lost_walker.next_q
      && u_reference.u_lost_walker.started_q == u_mutant.u_lost_walker.started_q
      && u_reference.u_lost_walker.u_ranges.count_q == u_mutant.u_lost_walker.u_ranges.count_q
      && u_reference.u_lost_walker.u_ranges.read_q == u_mutant.u_lost_walker.u_ranges.read_q
      && u_reference.u_lost_walker.u_ranges.write_q == u_mutant.u_lost_walker.u_ranges.write_q;

  // Compare the ranked failed-row list of each bank
  logic [dnd_pkg::BANK_COUNT-1:0] failed_list_match;
  logic                           failed_lists_match;

  for (genvar bank = 0; bank < dnd_pkg::BANK_COUNT; bank++) begin : g_failed_lists
    assign failed_list_match[bank] =
        u_reference.u_tally.g_lists[bank].u_failed_rows.key_q == u_mutant.u_tally.g_lists[bank].u_failed_rows.key_q
        && u_reference.u_tally.g_lists[bank].u_failed_rows.value_q
           == u_mutant.u_tally.g_lists[bank].u_failed_rows.value_q
        && u_reference.u_tally.g_lists[bank].u_failed_rows.count_q
           == u_mutant.u_tally.g_lists[bank].u_failed_rows.count_q
        && u_reference.u_tally.g_lists[bank].u_failed_rows.overflow_q
           == u_mutant.u_tally.g_lists[bank].u_failed_rows.overflow_q;
  end

  assign failed_lists_match = &failed_list_match;

  // Compare the statistics tally
  assign tally_match_o = u_reference.u_tally.erasures_o == u_mutant.u_tally.erasures_o
      && u_reference.u_tally.fail_count_o == u_mutant.u_tally.fail_count_o
      && u_reference.u_tally.fail_rows_o == u_mutant.u_tally.fail_rows_o
      && u_reference.u_tally.first_errors_o == u_mutant.u_tally.first_errors_o
      && u_reference.u_tally.lost_rows_o == u_mutant.u_tally.lost_rows_o
      && u_reference.u_tally.over_length_o == u_mutant.u_tally.over_length_o
      && u_reference.u_tally.rows_received_o == u_mutant.u_tally.rows_received_o
      && u_reference.u_tally.symbols_o == u_mutant.u_tally.symbols_o
      && u_reference.u_tally.u_outcomes.count_q == u_mutant.u_tally.u_outcomes.count_q
      && u_reference.u_tally.u_outcomes.read_q == u_mutant.u_tally.u_outcomes.read_q
      && u_reference.u_tally.u_outcomes.write_q == u_mutant.u_tally.u_outcomes.write_q
      && u_reference.u_tally.walk_left_q == u_mutant.u_tally.walk_left_q
      && u_reference.u_tally.walk_row_q == u_mutant.u_tally.walk_row_q
      && u_reference.u_tally.walking_q == u_mutant.u_tally.walking_q
      && u_reference.u_tally.insert_q == u_mutant.u_tally.insert_q
      && u_reference.u_tally.insert_key_q == u_mutant.u_tally.insert_key_q
      && u_reference.u_tally.insert_row_q == u_mutant.u_tally.insert_row_q
      && u_reference.u_tally.step_q == u_mutant.u_tally.step_q
      && u_reference.u_tally.step_add_q == u_mutant.u_tally.step_add_q
      && failed_lists_match;

  // Tap the test-flip settings and their load
  assign admit_o = u_reference.admit;
  assign free_bank_o = u_reference.free_bank;
  assign reference_inject_o = u_reference.inject_q;
  assign mutant_inject_o = u_mutant.inject_q;

  // Tap the engine choice of each bank and its load
  assign timer_active_o = u_reference.timer_active_q;
  assign reference_engine_o = u_reference.engine_q;
  assign mutant_engine_o = u_mutant.engine_q;

endmodule

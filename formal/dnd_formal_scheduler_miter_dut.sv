// Pass scheduler and its planted fault side by side

module dnd_formal_scheduler_miter_dut (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  dnd_pkg::time_t      now_i,
    input  logic                handoff_valid_i,
    input  dnd_pkg::handoff_t   handoff_i,
    input  dnd_pkg::syndromes_t col_rd_data_i,
    input  dnd_pkg::syndromes_t row_rd_syndrome_i,
    input  dnd_pkg::row_info_t  row_rd_info_i,
    input  dnd_pkg::bitmap_t    row_nonzero_i,
    input  dnd_pkg::bitmap_t    col_nonzero_i,
    input  dnd_pkg::bitmap_t    row_lost_i,
    input  logic                job_ready_i,
    input  logic                done_valid_i,
    input  dnd_pkg::cw_done_t   done_i,
    input  logic                corrector_idle_i,
    output logic                ports_match_o,
    output logic                completion_valid_o,
    output logic                memory_match_o,
    output logic                state_match_o,
    output logic                idle_o,
    output logic                block_start_o
);

  import dnd_pkg::*;

  localparam logic [2:0] SCHED_IDLE = 3'd0;

  typedef struct packed {
    logic                engine_release;
    logic                engine_release_soon;
    logic                bank_release_valid;
    logic [BANK_W-1:0]   bank_release;
    logic                decode_valid;
    logic [BANK_W-1:0]   decode_bank;
    logic                col_rd_valid;
    logic [INDEX_W-1:0]  col_rd_index;
    logic                row_rd_valid;
    logic [INDEX_W-1:0]  row_rd_index;
    logic                lost_clear;
    logic                job_valid;
    job_t                job;
    logic [BUF_ID_W-1:0] decode_buffer;
    logic                raw_mode;
    logic                decode_done;
    logic                completion_valid;
    completion_t         completion;
  } ports_t;

  ports_t reference;
  ports_t mutant;

  dnd_pass_scheduler #(
      .BUILD(BUILD_SMALL)
  ) u_reference (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .now_i                (now_i),
      .handoff_valid_i      (handoff_valid_i),
      .handoff_i            (handoff_i),
      .engine_release_o     (reference.engine_release),
      .engine_release_soon_o(reference.engine_release_soon),
      .bank_release_valid_o (reference.bank_release_valid),
      .bank_release_o       (reference.bank_release),
      .decode_valid_o       (reference.decode_valid),
      .decode_bank_o        (reference.decode_bank),
      .col_rd_valid_o       (reference.col_rd_valid),
      .col_rd_index_o       (reference.col_rd_index),
      .col_rd_data_i        (col_rd_data_i),
      .row_rd_valid_o       (reference.row_rd_valid),
      .row_rd_index_o       (reference.row_rd_index),
      .row_rd_syndrome_i    (row_rd_syndrome_i),
      .row_rd_info_i        (row_rd_info_i),
      .row_nonzero_i        (row_nonzero_i),
      .col_nonzero_i        (col_nonzero_i),
      .row_lost_i           (row_lost_i),
      .lost_clear_o         (reference.lost_clear),
      .job_valid_o          (reference.job_valid),
      .job_ready_i          (job_ready_i),
      .job_o                (reference.job),
      .decode_buffer_o      (reference.decode_buffer),
      .raw_mode_o           (reference.raw_mode),
      .done_valid_i         (done_valid_i),
      .done_i               (done_i),
      .corrector_idle_i     (corrector_idle_i),
      .decode_done_o        (reference.decode_done),
      .completion_valid_o   (reference.completion_valid),
      .completion_o         (reference.completion)
  );

  dnd_pass_scheduler_mutant #(
      .BUILD(BUILD_SMALL)
  ) u_mutant (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .now_i                (now_i),
      .handoff_valid_i      (handoff_valid_i),
      .handoff_i            (handoff_i),
      .engine_release_o     (mutant.engine_release),
      .engine_release_soon_o(mutant.engine_release_soon),
      .bank_release_valid_o (mutant.bank_release_valid),
      .bank_release_o       (mutant.bank_release),
      .decode_valid_o       (mutant.decode_valid),
      .decode_bank_o        (mutant.decode_bank),
      .col_rd_valid_o       (mutant.col_rd_valid),
      .col_rd_index_o       (mutant.col_rd_index),
      .col_rd_data_i        (col_rd_data_i),
      .row_rd_valid_o       (mutant.row_rd_valid),
      .row_rd_index_o       (mutant.row_rd_index),
      .row_rd_syndrome_i    (row_rd_syndrome_i),
      .row_rd_info_i        (row_rd_info_i),
      .row_nonzero_i        (row_nonzero_i),
      .col_nonzero_i        (col_nonzero_i),
      .row_lost_i           (row_lost_i),
      .lost_clear_o         (mutant.lost_clear),
      .job_valid_o          (mutant.job_valid),
      .job_ready_i          (job_ready_i),
      .job_o                (mutant.job),
      .decode_buffer_o      (mutant.decode_buffer),
      .raw_mode_o           (mutant.raw_mode),
      .done_valid_i         (done_valid_i),
      .done_i               (done_i),
      .corrector_idle_i     (corrector_idle_i),
      .decode_done_o        (mutant.decode_done),
      .completion_valid_o   (mutant.completion_valid),
      .completion_o         (mutant.completion)
  );

  // Compare the ports, the memory counts apart
  ports_t reference_masked;
  ports_t mutant_masked;

  always_comb begin
    reference_masked                   = reference;
    mutant_masked                      = mutant;
    reference_masked.completion.memory = '0;
    mutant_masked.completion.memory    = '0;
  end

  assign ports_match_o = reference_masked == mutant_masked;
  assign completion_valid_o = reference.completion_valid;
  assign memory_match_o = reference.completion.memory == mutant.completion.memory;

  // Compare every register but the memory counts
  assign state_match_o = u_reference.state_q == u_mutant.state_q
                      && u_reference.passes_q == u_mutant.passes_q
                      && u_reference.pass_q == u_mutant.pass_q
                      && u_reference.policy_q == u_mutant.policy_q
                      && u_reference.buffer_q == u_mutant.buffer_q
                      && u_reference.bank_q == u_mutant.bank_q
                      && u_reference.raw_q == u_mutant.raw_q
                      && u_reference.rows_received_q == u_mutant.rows_received_q
                      && u_reference.over_length_q == u_mutant.over_length_q
                      && u_reference.lost_rows_q == u_mutant.lost_rows_q
                      && u_reference.first_errors_q == u_mutant.first_errors_q
                      && u_reference.symbols_q == u_mutant.symbols_q
                      && u_reference.erasures_q == u_mutant.erasures_q
                      && u_reference.previous_count_q == u_mutant.previous_count_q
                      && u_reference.previous_pos_q == u_mutant.previous_pos_q
                      && u_reference.current_count_q == u_mutant.current_count_q
                      && u_reference.u_failed_list.key_q == u_mutant.u_failed_list.key_q
                      && u_reference.u_failed_list.value_q == u_mutant.u_failed_list.value_q
                      && u_reference.u_failed_list.count_q == u_mutant.u_failed_list.count_q
                      && u_reference.u_failed_list.overflow_q == u_mutant.u_failed_list.overflow_q
                      && u_reference.issue_index_q == u_mutant.issue_index_q
                      && u_reference.done_count_q == u_mutant.done_count_q
                      && u_reference.read_pending_q == u_mutant.read_pending_q
                      && u_reference.read_index_q == u_mutant.read_index_q
                      && u_reference.job_valid_q == u_mutant.job_valid_q
                      && u_reference.job_q == u_mutant.job_q
                      && u_reference.started_q == u_mutant.started_q
                      && u_reference.lost_group_q == u_mutant.lost_group_q
                      && u_reference.lost_total_q == u_mutant.lost_total_q
                      && u_reference.lost_grouped_q == u_mutant.lost_grouped_q
                      && u_reference.lost_summed_q == u_mutant.lost_summed_q
                      && u_reference.keep_lost_q == u_mutant.keep_lost_q
                      && u_reference.row_failed_q == u_mutant.row_failed_q
                      && u_reference.col_failed_q == u_mutant.col_failed_q
                      && u_reference.row_handoff_q == u_mutant.row_handoff_q
                      && u_reference.col_handoff_q == u_mutant.col_handoff_q
                      && u_reference.row_group_q == u_mutant.row_group_q
                      && u_reference.col_group_q == u_mutant.col_group_q
                      && u_reference.row_total_q == u_mutant.row_total_q
                      && u_reference.col_total_q == u_mutant.col_total_q
                      && u_reference.finish_age_q == u_mutant.finish_age_q
                      && u_reference.timing_q == u_mutant.timing_q
                      && u_reference.timer_q == u_mutant.timer_q
                      && u_reference.row_limit_q == u_mutant.row_limit_q
                      && u_reference.col_limit_q == u_mutant.col_limit_q;

  // Tap the load of the memory counts
  assign idle_o = u_reference.state_q == SCHED_IDLE && !u_reference.timing_q;
  assign block_start_o = u_reference.state_q == SCHED_IDLE && u_reference.start;

endmodule

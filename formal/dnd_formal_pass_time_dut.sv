// Scheduler, engine and corrector under proof

module dnd_formal_pass_time_dut (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  dnd_pkg::time_t                                now_i,
    input  logic                                          handoff_valid_i,
    input  dnd_pkg::handoff_t                             handoff_i,
    input  dnd_pkg::syndromes_t                           col_rd_data_i,
    input  dnd_pkg::syndromes_t                           row_rd_syndrome_i,
    input  dnd_pkg::row_info_t                            row_rd_info_i,
    input  dnd_pkg::bitmap_t                              row_nonzero_i,
    input  dnd_pkg::bitmap_t                              col_nonzero_i,
    input  dnd_pkg::bitmap_t                              row_lost_i,
    input  logic                                          first_job_valid_i,
    input  dnd_pkg::job_t                                 first_job_i,
    input  logic                [dnd_pkg::BUF_WORD_W-1:0] buf_rdata_i,
    input  dnd_pkg::syndromes_t                           corr_col_rd_data_i,
    input  dnd_pkg::syndromes_t                           corr_row_rd_syndrome_i,
    output logic                                          first_job_ready_o,
    output logic                                          decode_done_o,
    output logic                [                    2:0] state_o,
    output logic                [    dnd_pkg::PASS_W-1:0] pass_o,
    output logic                                          timing_o,
    output logic                                          start_o,
    output logic                                          fire_o,
    output logic                                          finished_o,
    output logic                [     dnd_pkg::INDEX_W:0] done_count_o,
    output logic                [     dnd_pkg::INDEX_W:0] taken_count_o,
    output logic                                          done_valid_o,
    output logic                                          corrector_idle_o
);

  logic                                      job_valid;
  logic                                      job_ready;
  dnd_pkg::job_t                             job;
  logic                                      result_valid;
  logic                                      result_ready;
  dnd_pkg::result_t                          result;
  logic                                      done_valid;
  dnd_pkg::cw_done_t                         done;
  logic                                      corrector_idle;
  logic              [dnd_pkg::BUF_ID_W-1:0] decode_buffer;
  logic                                      raw_mode;

  dnd_pass_scheduler #(
      .BUILD(dnd_pkg::BUILD_SMALL)
  ) u_scheduler (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .now_i               (now_i),
      .handoff_valid_i     (handoff_valid_i),
      .handoff_i           (handoff_i),
      .engine_release_o    (),
      .bank_release_valid_o(),
      .bank_release_o      (),
      .decode_bank_o       (),
      .col_rd_valid_o      (),
      .col_rd_index_o      (),
      .col_rd_data_i       (col_rd_data_i),
      .row_rd_valid_o      (),
      .row_rd_index_o      (),
      .row_rd_syndrome_i   (row_rd_syndrome_i),
      .row_rd_info_i       (row_rd_info_i),
      .row_nonzero_i       (row_nonzero_i),
      .col_nonzero_i       (col_nonzero_i),
      .row_lost_i          (row_lost_i),
      .lost_clear_o        (),
      .job_valid_o         (job_valid),
      .job_ready_i         (job_ready),
      .job_o               (job),
      .decode_buffer_o     (decode_buffer),
      .raw_mode_o          (raw_mode),
      .done_valid_i        (done_valid),
      .done_i              (done),
      .corrector_idle_i    (corrector_idle),
      .decode_done_o       (decode_done_o),
      .completion_valid_o  (),
      .completion_o        ()
  );

  dnd_engine #(
      .BUILD(dnd_pkg::BUILD_SMALL)
  ) u_engine (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .first_job_valid_i   (first_job_valid_i),
      .first_job_ready_o   (first_job_ready_o),
      .first_job_i         (first_job_i),
      .first_result_valid_o(),
      .first_result_o      (),
      .job_valid_i         (job_valid),
      .job_ready_o         (job_ready),
      .job_i               (job),
      .result_valid_o      (result_valid),
      .result_ready_i      (result_ready),
      .result_o            (result)
  );

  dnd_corrector #(
      .BUILD(dnd_pkg::BUILD_SMALL)
  ) u_corrector (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .buffer_i         (decode_buffer),
      .raw_mode_i       (raw_mode),
      .result_valid_i   (result_valid),
      .result_ready_o   (result_ready),
      .result_i         (result),
      .buf_valid_o      (),
      .buf_o            (),
      .buf_rdata_i      (buf_rdata_i),
      .col_rd_valid_o   (),
      .col_rd_index_o   (),
      .col_rd_data_i    (corr_col_rd_data_i),
      .col_wr_valid_o   (),
      .col_wr_index_o   (),
      .col_wr_data_o    (),
      .row_rd_valid_o   (),
      .row_rd_index_o   (),
      .row_rd_syndrome_i(corr_row_rd_syndrome_i),
      .row_wr_valid_o   (),
      .row_wr_index_o   (),
      .row_wr_syndrome_o(),
      .done_valid_o     (done_valid),
      .done_o           (done),
      .idle_o           (corrector_idle)
  );

  // Tap the block state, the pass counters and the finish
  assign state_o = u_scheduler.state_q;
  assign pass_o = u_scheduler.pass_q;
  assign timing_o = u_scheduler.timing_q;
  assign start_o = u_scheduler.start;
  assign fire_o = u_scheduler.fire;
  assign done_count_o = u_scheduler.done_count_q;
  assign taken_count_o = u_scheduler.issue_index_q - (dnd_pkg::INDEX_W + 1)'(u_scheduler.read_pending_q)
                       - (dnd_pkg::INDEX_W + 1)'(u_scheduler.job_valid_q);
  assign done_valid_o = done_valid;
  assign corrector_idle_o = corrector_idle;
  assign finished_o = u_scheduler.counts_ready && corrector_idle && !u_scheduler.job_valid_q
                   && !u_scheduler.read_pending_q;

endmodule

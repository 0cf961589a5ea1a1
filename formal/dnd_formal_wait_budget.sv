// Wait budget composition harness

module dnd_formal_wait_budget (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input dnd_pkg::time_t                                now_i,
    input logic                                          handoff_valid_i,
    input dnd_pkg::handoff_t                             handoff_i,
    input dnd_pkg::syndromes_t                           col_rd_data_i,
    input dnd_pkg::syndromes_t                           row_rd_syndrome_i,
    input dnd_pkg::row_info_t                            row_rd_info_i,
    input dnd_pkg::bitmap_t                              row_nonzero_i,
    input dnd_pkg::bitmap_t                              col_nonzero_i,
    input dnd_pkg::bitmap_t                              row_lost_i,
    input logic                                          first_job_valid_i,
    input dnd_pkg::job_t                                 first_job_i,
    input logic                [dnd_pkg::BUF_CODE_W-1:0] buf_rdata_i,
    input dnd_pkg::syndromes_t                           corr_col_rd_data_i,
    input dnd_pkg::syndromes_t                           corr_row_rd_syndrome_i
);

  dnd_formal_pass_time u_pass_time (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .now_i                 (now_i),
      .handoff_valid_i       (handoff_valid_i),
      .handoff_i             (handoff_i),
      .col_rd_data_i         (col_rd_data_i),
      .row_rd_syndrome_i     (row_rd_syndrome_i),
      .row_rd_info_i         (row_rd_info_i),
      .row_nonzero_i         (row_nonzero_i),
      .col_nonzero_i         (col_nonzero_i),
      .row_lost_i            (row_lost_i),
      .first_job_valid_i     (first_job_valid_i),
      .first_job_i           (first_job_i),
      .buf_rdata_i           (buf_rdata_i),
      .corr_col_rd_data_i    (corr_col_rd_data_i),
      .corr_row_rd_syndrome_i(corr_row_rd_syndrome_i)
  );

  // Leave the internal taps open, the proof script connects them after flattening
  dnd_formal_wait_link u_link (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .state_i          (),
      .pass_i           (),
      .first_job_valid_i(first_job_valid_i),
      .first_job_ready_i(),
      .first_job_i      (first_job_i),
      .job_valid_i      (),
      .job_ready_i      (),
      .job_i            (),
      .read_pending_i   (),
      .issue_index_i    (),
      .result_valid_i   (),
      .result_row_i     (),
      .result_ready_i   (),
      .window_left_i    (),
      .accepted_i       (),
      .waited_i         (),
      .offered_i        (),
      .since_offer_i    ()
  );

endmodule

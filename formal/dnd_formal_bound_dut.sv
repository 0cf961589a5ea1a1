// Pass scheduler under proof, engine and corrector left out

module dnd_formal_bound_dut #(
    parameter int unsigned ENGINE = 0,
    localparam int unsigned TIMER_W = $clog2(
        dnd_pkg::decode_latency(dnd_pkg::BUILD_SMALL, dnd_pkg::max_passes(dnd_pkg::BUILD_SMALL)) + 1
    )
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  dnd_pkg::time_t                            now_i,
    input  logic                                      handoff_valid_i,
    input  dnd_pkg::handoff_t                         handoff_i,
    input  dnd_pkg::syndromes_t                       col_rd_data_i,
    input  dnd_pkg::syndromes_t                       row_rd_syndrome_i,
    input  dnd_pkg::row_info_t                        row_rd_info_i,
    input  dnd_pkg::bitmap_t                          row_nonzero_i,
    input  dnd_pkg::bitmap_t                          col_nonzero_i,
    input  dnd_pkg::bitmap_t                          row_lost_i,
    input  logic                                      job_ready_i,
    input  logic                                      done_valid_i,
    input  dnd_pkg::cw_done_t                         done_i,
    input  logic                                      corrector_idle_i,
    output logic                                      decode_done_o,
    output logic                                      completion_valid_o,
    output logic                [                2:0] state_o,
    output logic                                      timing_o,
    output logic                [        TIMER_W-1:0] timer_o,
    output logic                                      start_o,
    output logic                [dnd_pkg::PASS_W-1:0] pass_o,
    output logic                [dnd_pkg::PASS_W-1:0] passes_o,
    output logic                [                8:0] issue_index_o,
    output logic                [                8:0] done_count_o,
    output logic                                      read_pending_o,
    output logic                                      job_valid_o,
    output logic                [                1:0] finish_age_o,
    output logic                                      finished_o
);

  dnd_pass_scheduler #(
      .BUILD (dnd_pkg::BUILD_SMALL),
      .ENGINE(ENGINE)
  ) u_scheduler (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .now_i                (now_i),
      .handoff_valid_i      (handoff_valid_i),
      .handoff_i            (handoff_i),
      .engine_release_o     (),
      .engine_release_soon_o(),
      .bank_release_valid_o (),
      .bank_release_o       (),
      .decode_valid_o       (),
      .decode_bank_o        (),
      .col_rd_valid_o       (),
      .col_rd_index_o       (),
      .col_rd_data_i        (col_rd_data_i),
      .row_rd_valid_o       (),
      .row_rd_index_o       (),
      .row_rd_syndrome_i    (row_rd_syndrome_i),
      .row_rd_info_i        (row_rd_info_i),
      .row_nonzero_i        (row_nonzero_i),
      .col_nonzero_i        (col_nonzero_i),
      .row_lost_i           (row_lost_i),
      .lost_clear_o         (),
      .job_valid_o          (),
      .job_ready_i          (job_ready_i),
      .job_o                (),
      .decode_buffer_o      (),
      .raw_mode_o           (),
      .done_valid_i         (done_valid_i),
      .done_i               (done_i),
      .corrector_idle_i     (corrector_idle_i),
      .decode_done_o        (decode_done_o),
      .completion_valid_o   (completion_valid_o),
      .completion_o         ()
  );

  // Tap the block state, the pass counters, the timer and the finish
  assign state_o = u_scheduler.state_q;
  assign timing_o = u_scheduler.timing_q;
  assign timer_o = u_scheduler.timer_q;
  assign start_o = u_scheduler.start;
  assign pass_o = u_scheduler.pass_q;
  assign passes_o = u_scheduler.passes_q;
  assign issue_index_o = u_scheduler.issue_index_q;
  assign done_count_o = u_scheduler.done_count_q;
  assign read_pending_o = u_scheduler.read_pending_q;
  assign job_valid_o = u_scheduler.job_valid_q;
  assign finish_age_o = u_scheduler.finish_age_q;
  assign finished_o     = u_scheduler.counts_ready && corrector_idle_i && !u_scheduler.job_valid_q
                       && !u_scheduler.read_pending_q;

endmodule

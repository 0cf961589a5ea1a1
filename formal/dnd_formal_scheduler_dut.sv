// Pass scheduler under proof

module dnd_formal_scheduler_dut #(
    parameter int unsigned ENGINE = 0,
    localparam int unsigned TIMER_W = $clog2(
        dnd_pkg::decode_latency(dnd_pkg::BUILD_SMALL, dnd_pkg::max_passes(dnd_pkg::BUILD_SMALL)) + 1
    )
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  dnd_pkg::time_t                              now_i,
    input  logic                                        handoff_valid_i,
    input  dnd_pkg::handoff_t                           handoff_i,
    input  dnd_pkg::syndromes_t                         col_rd_data_i,
    input  dnd_pkg::syndromes_t                         row_rd_syndrome_i,
    input  dnd_pkg::row_info_t                          row_rd_info_i,
    input  dnd_pkg::bitmap_t                            row_nonzero_i,
    input  dnd_pkg::bitmap_t                            col_nonzero_i,
    input  dnd_pkg::bitmap_t                            row_lost_i,
    input  logic                                        job_ready_i,
    input  logic                                        done_valid_i,
    input  dnd_pkg::cw_done_t                           done_i,
    input  logic                                        corrector_idle_i,
    output logic                                        decode_done_o,
    output logic                                        completion_valid_o,
    output logic                                        engine_release_o,
    output logic                                        engine_release_soon_o,
    output logic                [                  2:0] state_o,
    output logic                                        timing_o,
    output logic                [          TIMER_W-1:0] timer_o,
    output logic                [dnd_pkg::ENGINE_W-1:0] engine_o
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
      .engine_release_o     (engine_release_o),
      .engine_release_soon_o(engine_release_soon_o),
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

  // Tap the block state and the timer, and give the engine index
  assign state_o  = u_scheduler.state_q;
  assign timing_o = u_scheduler.timing_q;
  assign timer_o  = u_scheduler.timer_q;
  assign engine_o = dnd_pkg::ENGINE_W'(ENGINE);

endmodule

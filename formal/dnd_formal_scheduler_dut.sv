// Pass scheduler under proof

module dnd_formal_scheduler_dut #(
    parameter int unsigned ENGINE = 0,
    parameter int unsigned ROW_PARITY = dnd_pkg::BUILD_SMALL.row_parity,
    parameter int unsigned COL_PARITY = dnd_pkg::BUILD_SMALL.col_parity,
    localparam dnd_pkg::build_t BUILD = '{
        rows: dnd_pkg::BUILD_SMALL.rows,
        cols: dnd_pkg::BUILD_SMALL.cols,
        row_parity: ROW_PARITY,
        col_parity: COL_PARITY,
        chien_lanes: dnd_pkg::BUILD_SMALL.chien_lanes,
        streams: dnd_pkg::BUILD_SMALL.streams,
        engines: dnd_pkg::BUILD_SMALL.engines
    },
    localparam int unsigned TIMER_W = $clog2(
        dnd_pkg::decode_latency(BUILD, dnd_pkg::max_passes(BUILD)) + 1
    ),
    localparam int unsigned LIST_DEPTH = ROW_PARITY > COL_PARITY ? ROW_PARITY : COL_PARITY,
    localparam int unsigned LIST_COUNT_W = $clog2(LIST_DEPTH + 1),
    localparam int unsigned KEY_W = $bits(dnd_pkg::fail_key_t),
    localparam int unsigned INDEX_W = dnd_pkg::INDEX_W
) (
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    input  dnd_pkg::time_t                                                  now_i,
    input  logic                                                            handoff_valid_i,
    input  dnd_pkg::handoff_t                                               handoff_i,
    input  dnd_pkg::syndromes_t                                             col_rd_data_i,
    input  dnd_pkg::syndromes_t                                             row_rd_syndrome_i,
    input  dnd_pkg::row_info_t                                              row_rd_info_i,
    input  dnd_pkg::bitmap_t                                                row_nonzero_i,
    input  dnd_pkg::bitmap_t                                                col_nonzero_i,
    input  dnd_pkg::bitmap_t                                                row_lost_i,
    input  logic                                                            job_ready_i,
    input  logic                                                            done_valid_i,
    input  dnd_pkg::cw_done_t                                               done_i,
    input  logic                                                            corrector_idle_i,
    output logic                                                            decode_done_o,
    output logic                                                            completion_valid_o,
    output logic                                                            engine_release_o,
    output logic                                                            engine_release_soon_o,
    output logic                     [                    2:0]              state_o,
    output logic                                                            timing_o,
    output logic                     [            TIMER_W-1:0]              timer_o,
    output logic                     [  dnd_pkg::ENGINE_W-1:0]              engine_o,
    output logic                     [    dnd_pkg::PASS_W-1:0]              pass_o,
    output dnd_pkg::erasure_policy_e [dnd_pkg::MAX_PASSES-1:0]              policy_o,
    output logic                     [              INDEX_W:0]              done_count_o,
    output logic                     [              INDEX_W:0]              current_count_o,
    output logic                     [              INDEX_W:0]              previous_count_o,
    output dnd_pkg::positions_t                                             previous_pos_o,
    output logic                     [       LIST_COUNT_W-1:0]              listed_o,
    output logic                     [         LIST_DEPTH-1:0][  KEY_W-1:0] listed_key_o,
    output logic                     [         LIST_DEPTH-1:0][INDEX_W-1:0] listed_index_o,
    output logic                                                            job_valid_o,
    output dnd_pkg::job_t                                                   job_o
);

  dnd_pass_scheduler #(
      .BUILD (BUILD),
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
      .job_valid_o          (job_valid_o),
      .job_ready_i          (job_ready_i),
      .job_o                (job_o),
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
  assign state_o          = u_scheduler.state_q;
  assign timing_o         = u_scheduler.timing_q;
  assign timer_o          = u_scheduler.timer_q;
  assign engine_o         = dnd_pkg::ENGINE_W'(ENGINE);

  // Tap the pass, the failure counts and the failed list
  assign pass_o           = u_scheduler.pass_q;
  assign policy_o         = u_scheduler.policy_q;
  assign done_count_o     = u_scheduler.done_count_q;
  assign current_count_o  = u_scheduler.current_count_q;
  assign previous_count_o = u_scheduler.previous_count_q;
  assign previous_pos_o   = u_scheduler.previous_pos_q;
  assign listed_o         = u_scheduler.failed_listed;
  assign listed_key_o     = u_scheduler.failed_key;
  assign listed_index_o   = u_scheduler.failed_index;

endmodule

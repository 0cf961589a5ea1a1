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
    input  logic                [dnd_pkg::BUF_CODE_W-1:0] buf_rdata_i,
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
    output logic                                          corrector_idle_o,
    output logic                [                    3:0] engine_later_o,
    output logic                                          engine_kinds_o,
    output logic                                          engine_counts_o,
    output logic                                          scheduler_job_o,
    output logic                                          scheduler_counts_o,
    output logic                                          result_valid_o,
    output dnd_pkg::cw_kind_e                             result_kind_o,
    output logic                                          result_first_o,
    output logic                                          corrector_accept_o,
    output logic                                          corrector_ready_o,
    output logic                                          corrector_running_o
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

  // Tap the corrector's port
  assign result_valid_o = result_valid;
  assign result_kind_o = result.kind;
  assign result_first_o = result.first_pass;
  assign corrector_accept_o = u_corrector.accept;
  assign corrector_ready_o = result_ready;
  assign corrector_running_o = u_corrector.running_q;

  // Place every word held in the engine, later-pass words of the pass's kind and pass-1 words as rows
  dnd_pkg::cw_kind_e pass_kind;

  assign pass_kind = u_scheduler.pass_q[0] ? dnd_pkg::CW_ROW : dnd_pkg::CW_COL;

  function automatic logic word_fits(logic valid, logic first_pass, dnd_pkg::cw_kind_e kind,
                                     dnd_pkg::cw_kind_e later_kind);
    return !valid || (first_pass ? kind == dnd_pkg::CW_ROW : kind == later_kind);
  endfunction

  logic kes_busy_later;
  logic kes_busy_first;
  logic kes_out_later;
  logic kes_out_first;
  logic chien_busy_later;
  logic chien_eval_later;
  logic chien_invert_later;
  logic chien_value_later;
  logic chien_collect_later;
  logic chien_out_later;

  assign kes_busy_later = u_engine.u_kes.busy_q && !u_engine.u_kes.first_pass_q;
  assign kes_busy_first = u_engine.u_kes.busy_q && u_engine.u_kes.first_pass_q;
  assign kes_out_later = u_engine.u_kes.result_valid_q && !u_engine.u_kes.result_q.first_pass;
  assign kes_out_first = u_engine.u_kes.result_valid_q && u_engine.u_kes.result_q.first_pass;

  assign chien_busy_later = u_engine.u_chien_forney.busy_q
                         && !u_engine.u_chien_forney.context_q.first_pass;
  assign chien_eval_later = u_engine.u_chien_forney.eval_valid_q
                         && u_engine.u_chien_forney.eval_info_q.last
                         && !u_engine.u_chien_forney.eval_info_q.word.first_pass;
  assign chien_invert_later = u_engine.u_chien_forney.invert_valid_q
                           && u_engine.u_chien_forney.invert_info_q.last
                           && !u_engine.u_chien_forney.invert_info_q.word.first_pass;
  assign chien_value_later = u_engine.u_chien_forney.value_valid_q
                          && u_engine.u_chien_forney.value_info_q.last
                          && !u_engine.u_chien_forney.value_info_q.word.first_pass;
  assign chien_collect_later = u_engine.u_chien_forney.collect_done_q
                            && !u_engine.u_chien_forney.collect_word_q.first_pass;
  assign chien_out_later = u_engine.u_chien_forney.result_valid_q
                        && !u_engine.u_chien_forney.result_q.first_pass;

  assign engine_later_o = 4'(u_engine.kes_later_pending_q) + 4'(u_engine.later_place_count)
                        + 4'(u_engine.chien_later_pending_q) + 4'(u_engine.result_place_count);

  assign engine_counts_o =
      u_engine.kes_later_pending_q == 2'(kes_busy_later) + 2'(kes_out_later)
      && u_engine.g_first.kes_first_pending_q == 2'(kes_busy_first) + 2'(kes_out_first)
      && u_engine.chien_later_pending_q == 2'(chien_busy_later) + 2'(chien_eval_later)
         + 2'(chien_invert_later) + 2'(chien_value_later) + 2'(chien_collect_later)
         + 2'(chien_out_later)
      && (!u_engine.u_kes.busy_q || {1'b0, u_engine.u_kes.iteration_q} < u_engine.u_kes.two_t)
      && (!u_engine.u_chien_forney.busy_q
          || u_engine.u_chien_forney.group_q <= u_engine.u_chien_forney.last_group)
      && u_engine.g_first.u_first_place.write_q == '0 && u_engine.g_first.u_first_place.read_q == '0
      && (u_engine.u_later_place.count_q == '0 || u_engine.u_later_place.count_q == 2'd2)
         == (u_engine.u_later_place.write_q == u_engine.u_later_place.read_q)
      && (u_engine.u_result_place.count_q == '0 || u_engine.u_result_place.count_q == 2'd2)
         == (u_engine.u_result_place.write_q == u_engine.u_result_place.read_q)
      && u_engine.u_later_place.count_q <= 2'd2 && u_engine.u_result_place.count_q <= 2'd2
      && int'(u_engine.g_first.kes_first_pending_q) + int'(u_engine.first_place_count) <= 1
      && int'(u_engine.kes_later_pending_q) + int'(u_engine.later_place_count) <= 2
      && int'(u_engine.chien_later_pending_q) + int'(u_engine.result_place_count) <= 2;

  assign engine_kinds_o = word_fits(
      u_engine.u_kes.busy_q, u_engine.u_kes.first_pass_q, u_engine.u_kes.kind_q, pass_kind
  ) && word_fits(
      u_engine.u_kes.result_valid_q,
      u_engine.u_kes.result_q.first_pass,
      u_engine.u_kes.result_q.kind,
      pass_kind
  ) && word_fits(
      u_engine.g_first.u_first_place.count_q != '0, 1'b1, u_engine.g_first.u_first_place.storage[0].kind, pass_kind
  ) && (u_engine.g_first.u_first_place.count_q == '0 || u_engine.g_first.u_first_place.storage[0].first_pass) &&
      word_fits(
      u_engine.u_later_place.count_q != '0,
      1'b0,
      u_engine.u_later_place.storage[u_engine.u_later_place.read_q].kind,
      pass_kind
  ) && word_fits(
      u_engine.u_later_place.count_q == 2'd2,
      1'b0,
      u_engine.u_later_place.storage[!u_engine.u_later_place.read_q].kind,
      pass_kind
  ) && (u_engine.u_later_place.count_q == '0 ||
        !u_engine.u_later_place.storage[u_engine.u_later_place.read_q].first_pass) &&
      (u_engine.u_later_place.count_q != 2'd2 ||
       !u_engine.u_later_place.storage[!u_engine.u_later_place.read_q].first_pass) && word_fits(
      u_engine.u_chien_forney.busy_q,
      u_engine.u_chien_forney.context_q.first_pass,
      u_engine.u_chien_forney.context_q.kind,
      pass_kind
  ) && word_fits(
      u_engine.u_chien_forney.eval_valid_q,
      u_engine.u_chien_forney.eval_info_q.word.first_pass,
      u_engine.u_chien_forney.eval_info_q.word.kind,
      pass_kind
  ) && word_fits(
      u_engine.u_chien_forney.invert_valid_q,
      u_engine.u_chien_forney.invert_info_q.word.first_pass,
      u_engine.u_chien_forney.invert_info_q.word.kind,
      pass_kind
  ) && word_fits(
      u_engine.u_chien_forney.value_valid_q,
      u_engine.u_chien_forney.value_info_q.word.first_pass,
      u_engine.u_chien_forney.value_info_q.word.kind,
      pass_kind
  ) && word_fits(
      u_engine.u_chien_forney.collect_done_q,
      u_engine.u_chien_forney.collect_word_q.first_pass,
      u_engine.u_chien_forney.collect_word_q.kind,
      pass_kind
  ) && word_fits(
      u_engine.u_chien_forney.result_valid_q,
      u_engine.u_chien_forney.result_q.first_pass,
      u_engine.u_chien_forney.result_q.kind,
      pass_kind
  ) && word_fits(
      u_engine.u_result_place.count_q != '0,
      1'b0,
      u_engine.u_result_place.storage[u_engine.u_result_place.read_q].kind,
      pass_kind
  ) && word_fits(
      u_engine.u_result_place.count_q == 2'd2,
      1'b0,
      u_engine.u_result_place.storage[!u_engine.u_result_place.read_q].kind,
      pass_kind
  ) && (u_engine.u_result_place.count_q == '0 ||
        !u_engine.u_result_place.storage[u_engine.u_result_place.read_q].first_pass) &&
      (u_engine.u_result_place.count_q != 2'd2 ||
       !u_engine.u_result_place.storage[!u_engine.u_result_place.read_q].first_pass);

  // Keep the scheduler's issue within the pass and its pass count legal
  logic [dnd_pkg::INDEX_W:0] codewords;

  assign codewords = (dnd_pkg::INDEX_W + 1)'(u_scheduler.pass_q[0] ? dnd_pkg::BUILD_SMALL.rows
                                                                   : dnd_pkg::BUILD_SMALL.cols);

  assign scheduler_counts_o =
      (u_scheduler.state_q == 3'd1
       ? u_scheduler.issue_index_q <= codewords
         && u_scheduler.issue_index_q >= (dnd_pkg::INDEX_W + 1)'(u_scheduler.read_pending_q)
            + (dnd_pkg::INDEX_W + 1)'(u_scheduler.job_valid_q)
       : !u_scheduler.read_pending_q && !u_scheduler.job_valid_q)
      && u_scheduler.passes_q != '0 && int'(u_scheduler.passes_q) <= dnd_pkg::MAX_PASSES
      && (!(u_scheduler.state_q == 3'd1 || u_scheduler.state_q == 3'd2)
          || u_scheduler.pass_q >= 3'd2 && u_scheduler.pass_q <= u_scheduler.passes_q)
      && u_scheduler.state_q <= 3'd4;

  // Tap the scheduler's job, a later-pass word of the pass's kind
  assign scheduler_job_o = !u_scheduler.job_valid_q
                        || u_scheduler.job_q.kind == pass_kind && !u_scheduler.job_q.first_pass;

endmodule

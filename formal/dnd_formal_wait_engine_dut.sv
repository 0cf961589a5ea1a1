// Decode engine under the wait budget

module dnd_formal_wait_engine_dut #(
    parameter int unsigned CHIEN_LANES = dnd_pkg::BUILD_SMALL.chien_lanes
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    first_job_valid_i,
    input  dnd_pkg::job_t           first_job_i,
    input  logic                    job_valid_i,
    input  dnd_pkg::job_t           job_i,
    input  logic                    result_ready_i,
    input  logic                    row_pass_i,
    output logic                    first_job_ready_o,
    output logic                    job_ready_o,
    output logic                    result_valid_o,
    output dnd_pkg::cw_kind_e       result_kind_o,
    output logic              [3:0] engine_later_o,
    output logic                    first_room_o,
    output logic                    first_place_valid_o,
    output logic                    first_place_pop_o,
    output logic                    solver_first_o,
    output logic              [3:0] solver_iteration_o,
    output logic                    solver_result_first_o,

    output logic engine_counts_o,
    output logic engine_kinds_o,

    output logic [38:0] control_o,
    output logic        control_fits_o
);

  localparam dnd_pkg::build_t BUILD = '{
      rows: dnd_pkg::BUILD_SMALL.rows,
      cols: dnd_pkg::BUILD_SMALL.cols,
      row_parity: dnd_pkg::BUILD_SMALL.row_parity,
      col_parity: dnd_pkg::BUILD_SMALL.col_parity,
      chien_lanes: CHIEN_LANES,
      streams: dnd_pkg::BUILD_SMALL.streams,
      engines: dnd_pkg::BUILD_SMALL.engines
  };

  dnd_pkg::result_t result;

  dnd_engine #(
      .BUILD(BUILD)
  ) u_engine (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .first_job_valid_i   (first_job_valid_i),
      .first_job_ready_o   (first_job_ready_o),
      .first_job_i         (first_job_i),
      .first_result_valid_o(),
      .first_result_o      (),
      .job_valid_i         (job_valid_i),
      .job_ready_o         (job_ready_o),
      .job_i               (job_i),
      .result_valid_o      (result_valid_o),
      .result_ready_i      (result_ready_i),
      .result_o            (result)
  );

  assign result_kind_o = result.kind;

  // Pack the engine's control state, each field cleared while its stage is empty
  logic kes_busy;
  logic kes_out;
  logic chien_busy;
  logic chien_eval;
  logic chien_invert;
  logic chien_value;
  logic chien_collect;
  logic chien_out;

  assign kes_busy = u_engine.u_kes.busy_q;
  assign kes_out = u_engine.u_kes.result_valid_q;
  assign chien_busy = u_engine.u_chien_forney.busy_q;
  assign chien_eval = u_engine.u_chien_forney.eval_valid_q;
  assign chien_invert = u_engine.u_chien_forney.invert_valid_q;
  assign chien_value = u_engine.u_chien_forney.value_valid_q;
  assign chien_collect = u_engine.u_chien_forney.collect_done_q;
  assign chien_out = u_engine.u_chien_forney.result_valid_q;

  assign control_o = {
    u_engine.u_kes.running_q,
    kes_busy,
    kes_busy ? u_engine.u_kes.iteration_q[2:0] : 3'd0,
    kes_busy && u_engine.u_kes.first_pass_q,
    kes_busy && u_engine.u_kes.kind_q == dnd_pkg::CW_COL,
    kes_out,
    kes_out && u_engine.u_kes.result_q.first_pass,
    u_engine.g_first.kes_first_pending_q,
    u_engine.kes_later_pending_q,
    u_engine.first_place_count,
    u_engine.later_place_count,
    chien_busy,
    chien_busy ? u_engine.u_chien_forney.group_q : 3'd0,
    chien_busy && u_engine.u_chien_forney.context_q.first_pass,
    chien_busy && u_engine.u_chien_forney.context_q.kind == dnd_pkg::CW_COL,
    chien_eval,
    chien_eval && u_engine.u_chien_forney.eval_info_q.last,
    chien_eval && u_engine.u_chien_forney.eval_info_q.word.first_pass,
    chien_invert,
    chien_invert && u_engine.u_chien_forney.invert_info_q.last,
    chien_invert && u_engine.u_chien_forney.invert_info_q.word.first_pass,
    chien_value,
    chien_value && u_engine.u_chien_forney.value_info_q.last,
    chien_value && u_engine.u_chien_forney.value_info_q.word.first_pass,
    chien_collect,
    chien_collect && u_engine.u_chien_forney.collect_word_q.first_pass,
    chien_out,
    chien_out && u_engine.u_chien_forney.result_q.first_pass,
    u_engine.chien_later_pending_q,
    u_engine.result_place_count
  };

  // The key drops the top iteration bit, so it must be clear
  assign control_fits_o = u_engine.u_kes.running_q == u_engine.u_chien_forney.running_q
      && (!kes_busy || !u_engine.u_kes.iteration_q[3]);

  // Tap where the pass-1 word is
  assign first_room_o = u_engine.first_room;
  assign first_place_valid_o = u_engine.first_place_valid;
  assign first_place_pop_o = u_engine.first_place_pop;
  assign solver_first_o = u_engine.u_kes.busy_q && u_engine.u_kes.first_pass_q;
  assign solver_iteration_o = 4'(u_engine.u_kes.iteration_q);
  assign solver_result_first_o = u_engine.u_kes.result_valid_q && u_engine.u_kes.result_q.first_pass;

  // Place every word held in the engine, later-pass words of the pass's kind and pass-1 words as rows
  dnd_pkg::cw_kind_e pass_kind;

  assign pass_kind = row_pass_i ? dnd_pkg::CW_ROW : dnd_pkg::CW_COL;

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

endmodule

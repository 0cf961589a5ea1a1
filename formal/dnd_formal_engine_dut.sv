// Decode engine under proof

module dnd_formal_engine_dut (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          first_job_valid_i,
    input  dnd_pkg::job_t first_job_i,
    input  logic          job_valid_i,
    input  dnd_pkg::job_t job_i,
    input  logic          result_ready_i,
    output logic          first_job_ready_o,
    output logic          job_ready_o,
    output logic          first_result_valid_o,
    output logic          result_valid_o,
    output logic          first_room_o,
    output logic          first_place_valid_o,
    output logic          first_place_pop_o,
    output logic          solver_running_o,
    output logic          solver_accept_o,
    output logic          solver_ready_o,
    output logic          solver_row_o,
    output logic          chien_running_o,
    output logic          chien_accept_o,
    output logic          chien_ready_o,
    output logic          chien_row_o
);

  dnd_engine #(
      .BUILD(dnd_pkg::BUILD_SMALL)
  ) u_engine (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .first_job_valid_i   (first_job_valid_i),
      .first_job_ready_o   (first_job_ready_o),
      .first_job_i         (first_job_i),
      .first_result_valid_o(first_result_valid_o),
      .first_result_o      (),
      .job_valid_i         (job_valid_i),
      .job_ready_o         (job_ready_o),
      .job_i               (job_i),
      .result_valid_o      (result_valid_o),
      .result_ready_i      (result_ready_i),
      .result_o            ()
  );

  // Tap the pass-1 priority and both stage handshakes
  assign first_room_o        = u_engine.first_room;
  assign first_place_valid_o = u_engine.first_place_valid;
  assign first_place_pop_o   = u_engine.first_place_pop;
  assign solver_running_o    = u_engine.u_kes.running_q;
  assign solver_accept_o     = u_engine.u_kes.accept;
  assign solver_ready_o      = u_engine.u_kes.job_ready_o;
  assign solver_row_o        = u_engine.kes_job.kind == dnd_pkg::CW_ROW;
  assign chien_running_o     = u_engine.u_chien_forney.running_q;
  assign chien_accept_o      = u_engine.u_chien_forney.accept;
  assign chien_ready_o       = u_engine.u_chien_forney.word_ready_o;
  assign chien_row_o         = u_engine.chien_word.kind == dnd_pkg::CW_ROW;

endmodule

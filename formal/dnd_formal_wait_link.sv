// Wait budget from the engine lemma

module dnd_formal_wait_link (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic          [                2:0] state_i,
    input logic          [dnd_pkg::PASS_W-1:0] pass_i,
    input logic                                first_job_valid_i,
    input logic                                first_job_ready_i,
    input dnd_pkg::job_t                       first_job_i,
    input logic                                job_valid_i,
    input logic                                job_ready_i,
    input dnd_pkg::job_t                       job_i,
    input logic                                read_pending_i,
    input logic          [ dnd_pkg::INDEX_W:0] issue_index_i,
    input logic                                result_valid_i,
    input logic                                result_row_i,
    input logic                                result_ready_i,
    input logic          [                4:0] window_left_i,
    input logic          [ dnd_pkg::INDEX_W:0] accepted_i,
    input logic          [                9:0] waited_i,
    input logic                                offered_i,
    input logic          [                7:0] since_offer_i
);

  import dnd_pkg::*;

  localparam logic [2:0] STATE_PASS = 3'd1;

  logic             in_pass;
  logic             job_valid;
  logic             read_pending;
  logic [INDEX_W:0] issued;
  logic             result_ready;
  logic [      4:0] window_left;
  logic [INDEX_W:0] codewords;
  logic [INDEX_W:0] accepted;
  logic [      9:0] waited;
  logic [      9:0] budget;
  logic             offer_legal;
  logic             pass_legal;

  assign in_pass = state_i == STATE_PASS;

  dnd_formal_wait_model #(
      .BUILD(BUILD_SMALL)
  ) u_model (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .pass_i           (in_pass),
      .row_pass_i       (pass_i[0]),
      .first_job_valid_i(first_job_valid_i),
      .first_job_ready_i(first_job_ready_i),
      .first_job_i      (first_job_i),
      .job_ready_i      (job_ready_i),
      .job_i            (job_i),
      .result_valid_i   (result_valid_i),
      .result_kind_i    (cw_kind_e'(result_row_i)),
      .job_valid_o      (job_valid),
      .read_pending_o   (read_pending),
      .issued_o         (issued),
      .result_ready_o   (result_ready),
      .accept_o         (),
      .window_left_o    (window_left),
      .codewords_o      (codewords),
      .accepted_o       (accepted),
      .waiting_o        (),
      .waited_o         (waited),
      .budget_o         (budget),
      .offer_legal_o    (offer_legal),
      .pass_legal_o     (pass_legal)
  );

  // Take the engine lemma, which holds while its environment has held in every earlier cycle
  always_comb begin
    if (rst_ni) assume (waited <= budget);
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // Drive the engine as the lemma's environment does
      a_link_offers :
      assert (offer_legal && offered_i == u_model.offered_q && since_offer_i == u_model.since_offer_q);
      a_link_passes : assert (pass_legal);
      a_link_jobs :
      assert (job_valid_i == job_valid && read_pending_i == read_pending
          && (!in_pass || issue_index_i == issued));
      a_link_window : assert (result_ready_i == result_ready && window_left_i == window_left);

      // Count the same accepts and waits as the budget property
      a_link_waits : assert (!in_pass || accepted_i == accepted && waited_i == waited);
    end
  end

endmodule

// Engine wait budget proof harness

module dnd_formal_wait_engine #(
    parameter int unsigned CHIEN_LANES = dnd_pkg::BUILD_SMALL.chien_lanes
) (
    input logic          clk_i,
    input logic          rst_ni,
    input logic          pass_i,
    input logic          row_pass_i,
    input logic          first_job_valid_i,
    input dnd_pkg::job_t first_job_i,
    input dnd_pkg::job_t job_i
);

  import dnd_pkg::*;

  localparam build_t BUILD = '{
      rows: BUILD_SMALL.rows,
      cols: BUILD_SMALL.cols,
      row_parity: BUILD_SMALL.row_parity,
      col_parity: BUILD_SMALL.col_parity,
      chien_lanes: CHIEN_LANES,
      streams: BUILD_SMALL.streams,
      engines: BUILD_SMALL.engines
  };

  localparam int unsigned ROW_WINDOW = 2 * BUILD.row_parity;
  localparam int unsigned COL_WINDOW = 2 * BUILD.col_parity;
  localparam int unsigned KES_WAIT = BUILD.col_parity > BUILD.row_parity ?
      BUILD.col_parity : BUILD.row_parity;
  localparam int unsigned ROW_GROUPS = (BUILD.cols + BUILD.chien_lanes - 1) / BUILD.chien_lanes;
  localparam int unsigned COL_GROUPS = (BUILD.rows + BUILD.chien_lanes - 1) / BUILD.chien_lanes;
  localparam int unsigned CHIEN_WAIT = COL_GROUPS > ROW_GROUPS ? COL_GROUPS : ROW_GROUPS;

  logic                 first_job_ready;
  logic                 job_valid;
  logic                 job_ready;
  logic                 result_valid;
  logic                 result_row;
  cw_kind_e             result_kind;
  logic                 result_ready;
  logic                 read_pending;
  logic     [INDEX_W:0] issued;
  logic                 accept;
  logic     [      4:0] window_left;
  logic     [INDEX_W:0] codewords;
  logic     [INDEX_W:0] accepted;
  logic                 waiting;
  logic     [      9:0] waited;
  logic     [      9:0] budget;
  logic                 offer_legal;
  logic                 pass_legal;
  logic     [      3:0] engine_later;
  logic                 first_room;
  logic                 first_place_valid;
  logic                 first_place_pop;
  logic                 solver_first;
  logic     [      3:0] solver_iteration;
  logic                 solver_result_first;
  logic                 engine_counts;
  logic                 engine_kinds;
  logic     [     38:0] control;
  logic                 control_fits;
  logic                 first_pass;

  dnd_formal_wait_engine_dut u_dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .first_job_valid_i    (first_job_valid_i),
      .first_job_i          (first_job_i),
      .job_valid_i          (job_valid),
      .job_i                (job_i),
      .result_ready_i       (result_ready),
      .row_pass_i           (row_pass_i),
      .first_job_ready_o    (first_job_ready),
      .job_ready_o          (job_ready),
      .result_valid_o       (result_valid),
      .result_kind_o        (result_row),
      .engine_later_o       (engine_later),
      .first_room_o         (first_room),
      .first_place_valid_o  (first_place_valid),
      .first_place_pop_o    (first_place_pop),
      .solver_first_o       (solver_first),
      .solver_iteration_o   (solver_iteration),
      .solver_result_first_o(solver_result_first),
      .engine_counts_o      (engine_counts),
      .engine_kinds_o       (engine_kinds),
      .control_o            (control),
      .control_fits_o       (control_fits),
      .first_pass_o         (first_pass)
  );

  assign result_kind = cw_kind_e'(result_row);

  dnd_formal_wait_model #(
      .BUILD(BUILD)
  ) u_model (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .pass_i           (pass_i),
      .row_pass_i       (row_pass_i),
      .first_job_valid_i(first_job_valid_i),
      .first_job_ready_i(first_job_ready),
      .first_job_i      (first_job_i),
      .job_ready_i      (job_ready),
      .job_i            (job_i),
      .result_valid_i   (result_valid),
      .result_kind_i    (result_kind),
      .job_valid_o      (job_valid),
      .read_pending_o   (read_pending),
      .issued_o         (issued),
      .result_ready_o   (result_ready),
      .accept_o         (accept),
      .window_left_o    (window_left),
      .codewords_o      (codewords),
      .accepted_o       (accepted),
      .waiting_o        (waiting),
      .waited_o         (waited),
      .budget_o         (budget),
      .offer_legal_o    (offer_legal),
      .pass_legal_o     (pass_legal)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Offer rows and open passes as the ingest and the scheduler do
  // The engine without the pass-1 port is offered no rows, as at the top level.
  always_comb begin
    if (rst_ni) begin
      assume (offer_legal);
      assume (pass_legal);
      if (!first_pass) assume (!first_job_valid_i);
    end
  end

  // Count the cycles a pass-1 word has waited at each stage
  logic [3:0] solver_wait_q;
  logic [3:0] chien_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      solver_wait_q <= '0;
      chien_wait_q  <= '0;
    end else begin
      solver_wait_q <= first_job_valid_i && first_room && !first_job_ready ?
          solver_wait_q + 1'b1 : '0;
      chien_wait_q <= first_place_valid && !first_place_pop ? chien_wait_q + 1'b1 : '0;
    end
  end

  // Key the state as the table does
  logic reach_ok;

  `include "dnd_formal_wait_reach.svh"

  assign reach_waited = waited;

  assign reach_key = {
    control,
    u_model.pass_q,
    u_model.row_pass_q,
    read_pending,
    job_valid,
    issued[4:0],
    window_left[3:0],
    accepted[4:0],
    u_model.offered_q,
    u_model.since_offer_q[4:0],
    solver_wait_q,
    chien_wait_q
  };

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // Keep the corrector's waits within the budget of the pass
      a_engine_wait_within_budget : assert (waited <= budget);

      // Stay in a state of the table, with no more waits than it allows there
      a_engine_reachable :
      assert (reach_ok && control_fits && u_model.running_q == control[38]
          && issued[INDEX_W:5] == '0 && accepted[INDEX_W:5] == '0 && !window_left[4]
          && u_model.since_offer_q[7:5] == '0);

      // Hold every taken word in exactly one engine place until the corrector takes it
      a_engine_consistent : assert (engine_counts && engine_kinds);
      a_engine_conserved :
      assert (issued - (INDEX_W + 1)'(read_pending) - (INDEX_W + 1)'(job_valid)
          == accepted + (INDEX_W + 1)'(engine_later) && issued <= codewords);

      // Clear the pass counters and the job between passes
      a_engine_between_passes :
      assert (u_model.pass_q || issued == '0 && accepted == '0 && waited == '0 && !read_pending
          && !job_valid);

      // Age the pass-1 word no more than its stage allows since its offer
      a_engine_first_age :
      assert (solver_wait_q < 4'(KES_WAIT) && chien_wait_q < 4'(CHIEN_WAIT)
          && (!u_model.offered_q || u_model.since_offer_q <= 8'(KES_WAIT - 1))
          && (!solver_first || u_model.since_offer_q <= 8'(KES_WAIT) + 8'(solver_iteration))
          && (!solver_result_first || u_model.since_offer_q <= 8'(KES_WAIT + 4))
          && (!first_place_valid || u_model.since_offer_q <= 8'(KES_WAIT + 5) + 8'(chien_wait_q)));

      // Open the window only on an accept of the pass
      a_engine_window :
      assert (accepted != '0 ? int'(window_left) < (row_pass_i ? ROW_WINDOW : COL_WINDOW)
          : !u_model.pass_q || window_left == '0);
    end
  end

endmodule

// Engine environment for the wait budget

module dnd_formal_wait_model #(
    parameter dnd_pkg::build_t BUILD = dnd_pkg::BUILD_SMALL
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   pass_i,
    input  logic                                   row_pass_i,
    input  logic                                   first_job_valid_i,
    input  logic                                   first_job_ready_i,
    input  dnd_pkg::job_t                          first_job_i,
    input  logic                                   job_ready_i,
    input  dnd_pkg::job_t                          job_i,
    input  logic                                   result_valid_i,
    input  dnd_pkg::cw_kind_e                      result_kind_i,
    output logic                                   job_valid_o,
    output logic                                   read_pending_o,
    output logic              [dnd_pkg::INDEX_W:0] issued_o,
    output logic                                   result_ready_o,
    output logic                                   accept_o,
    output logic              [               4:0] window_left_o,
    output logic              [dnd_pkg::INDEX_W:0] codewords_o,
    output logic              [dnd_pkg::INDEX_W:0] accepted_o,
    output logic                                   waiting_o,
    output logic              [               9:0] waited_o,
    output logic              [               9:0] budget_o,
    output logic                                   offer_legal_o,
    output logic                                   pass_legal_o
);

  import dnd_pkg::*;

  localparam int unsigned ROW_WINDOW = 2 * BUILD.row_parity;
  localparam int unsigned COL_WINDOW = 2 * BUILD.col_parity;
  localparam int unsigned DONE_DELAY = 4;

  // Budget the waits as the first deadline less one window and the done delay
  // The first deadline leaves three cycles of the pass time after the last done.
  localparam int unsigned COL_PASS = decode_latency(BUILD, 2) - decode_latency(BUILD, 1);
  localparam int unsigned ROW_PASS = decode_latency(BUILD, 3) - decode_latency(BUILD, 2);
  localparam int unsigned COL_FIRST = COL_PASS - 3 - (BUILD.cols - 1) * COL_WINDOW;
  localparam int unsigned ROW_FIRST = ROW_PASS - 3 - (BUILD.rows - 1) * ROW_WINDOW;
  localparam int unsigned COL_BUDGET = COL_FIRST - COL_WINDOW - DONE_DELAY;
  localparam int unsigned ROW_BUDGET = ROW_FIRST - ROW_WINDOW - DONE_DELAY;

  assign codewords_o = (INDEX_W + 1)'(row_pass_i ? BUILD.rows : BUILD.cols);

  // Issue one job per store read, as the scheduler does
  logic             issue;
  logic             read_pending_q;
  logic             job_valid_q;
  logic [INDEX_W:0] issued_q;

  assign issue = pass_i && issued_q < codewords_o && !read_pending_q
                 && (!job_valid_q || job_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
      job_valid_q    <= 1'b0;
      issued_q       <= '0;
    end else begin
      read_pending_q <= issue;
      if (read_pending_q) begin
        job_valid_q <= 1'b1;
      end else if (job_ready_i) begin
        job_valid_q <= 1'b0;
      end
      if (!pass_i) begin
        issued_q <= '0;
      end else if (issue) begin
        issued_q <= issued_q + 1'b1;
      end
    end
  end

  assign job_valid_o    = job_valid_q;
  assign read_pending_o = read_pending_q;
  assign issued_o       = issued_q;

  // Take a result once the window of the last accept has run out
  logic       running_q;
  logic [4:0] window_left_q;

  assign result_ready_o = running_q && window_left_q == '0;
  assign accept_o = result_valid_i && result_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q     <= 1'b0;
      window_left_q <= '0;
    end else begin
      running_q <= 1'b1;
      if (accept_o) begin
        window_left_q <= 5'(result_kind_i == CW_ROW ? ROW_WINDOW - 1 : COL_WINDOW - 1);
      end else if (window_left_q != '0) begin
        window_left_q <= window_left_q - 1'b1;
      end
    end
  end

  assign window_left_o = window_left_q;

  // Count the accepts of the pass and the cycles the corrector waits for one
  logic [INDEX_W:0] accepted_q;
  logic [      9:0] waited_q;

  assign waiting_o = pass_i && window_left_q == '0 && !accept_o && accepted_q < codewords_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      waited_q   <= '0;
    end else if (!pass_i) begin
      accepted_q <= '0;
      waited_q   <= '0;
    end else begin
      if (accept_o) begin
        accepted_q <= accepted_q + 1'b1;
      end
      if (waiting_o) begin
        waited_q <= waited_q + 1'b1;
      end
    end
  end

  assign accepted_o = accepted_q;
  assign waited_o   = waited_q;

  // Offer a pass-1 row at most once per row time, held until taken
  logic [7:0] since_offer_q;
  logic       offered_q;
  logic       offer;

  assign offer = first_job_valid_i && !offered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q     <= 1'b0;
      since_offer_q <= 8'(BUILD.cols);
    end else begin
      offered_q <= first_job_valid_i && !first_job_ready_i;
      if (offer) begin
        since_offer_q <= 8'd1;
      end else if (since_offer_q < 8'(BUILD.cols)) begin
        since_offer_q <= since_offer_q + 1'b1;
      end
    end
  end

  assign offer_legal_o = (!offered_q || first_job_valid_i)
      && (!offer || since_offer_q == 8'(BUILD.cols))
      && first_job_i.first_pass && first_job_i.kind == CW_ROW
      && int'(first_job_i.erasure_count) <= BUILD.row_parity;

  // Open a pass only with the window run out, and close it only once every result is taken
  logic pass_q;
  logic row_pass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q     <= 1'b0;
      row_pass_q <= 1'b0;
    end else begin
      pass_q     <= pass_i;
      row_pass_q <= row_pass_i;
    end
  end

  assign pass_legal_o = (pass_q || !pass_i || window_left_q == '0 && !read_pending_q && !job_valid_q)
      && (!pass_q || pass_i || accepted_q == codewords_o)
      && (!pass_q || row_pass_i == row_pass_q)
      && (!job_valid_q || !job_i.first_pass && job_i.kind == (row_pass_i ? CW_ROW : CW_COL));

  // Hold the waits of a pass to the budget of its kind, zero outside the passes
  assign budget_o = 10'(row_pass_q ? ROW_BUDGET : COL_BUDGET);

endmodule

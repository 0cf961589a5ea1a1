// Later-pass done deadline

module dnd_formal_deadline #(
    parameter dnd_pkg::build_t BUILD = dnd_pkg::BUILD_SMALL
) (
    input  logic                       clk_i,
    input  logic [                2:0] state_i,
    input  logic [dnd_pkg::PASS_W-1:0] pass_i,
    input  logic [ dnd_pkg::INDEX_W:0] done_count_i,
    input  logic                       done_valid_i,
    output logic [ dnd_pkg::INDEX_W:0] codewords_o,
    output logic [                9:0] window_o,
    output logic [                9:0] credit_o,
    output logic [                9:0] first_o,
    output logic                       late_o
);

  import dnd_pkg::*;

  localparam int unsigned CREDIT_W = 10;
  localparam int unsigned ROW_WINDOW = 2 * BUILD.row_parity;
  localparam int unsigned COL_WINDOW = 2 * BUILD.col_parity;

  // Place the first done so that the last one leaves three cycles of the pass budget
  // The pass then completes the cycle after its last done, and the barrier takes one more.
  localparam int unsigned COL_PASS = decode_latency(BUILD, 2) - decode_latency(BUILD, 1);
  localparam int unsigned ROW_PASS = decode_latency(BUILD, 3) - decode_latency(BUILD, 2);
  localparam int unsigned COL_FIRST = COL_PASS - 3 - (BUILD.cols - 1) * COL_WINDOW;
  localparam int unsigned ROW_FIRST = ROW_PASS - 3 - (BUILD.rows - 1) * ROW_WINDOW;

  localparam logic [2:0] STATE_PASS = 3'd1;
  localparam logic [2:0] STATE_BARRIER = 3'd2;

  // Size the pass from its kind
  logic                row_pass;
  logic [CREDIT_W-1:0] next_first;

  assign row_pass    = pass_i[0];
  assign codewords_o = (INDEX_W + 1)'(row_pass ? BUILD.rows : BUILD.cols);
  assign window_o    = CREDIT_W'(row_pass ? ROW_WINDOW : COL_WINDOW);

  // Take the next pass's first deadline, a row pass after a column barrier
  assign next_first  = CREDIT_W'(state_i == STATE_BARRIER && !row_pass ? ROW_FIRST : COL_FIRST);

  // Count down to the next deadline, one window later for each done
  logic [CREDIT_W-1:0] credit_q;

  always_ff @(posedge clk_i) begin
    if (state_i != STATE_PASS) begin
      credit_q <= next_first;
    end else if (done_valid_i) begin
      credit_q <= credit_q + window_o - 1'b1;
    end else if (credit_q != '0) begin
      credit_q <= credit_q - 1'b1;
    end
  end

  assign credit_o = credit_q;
  assign first_o = CREDIT_W'(row_pass ? ROW_FIRST : COL_FIRST);
  assign late_o = state_i == STATE_PASS && done_count_i < codewords_o && credit_q == '0
                  && !done_valid_i;

endmodule

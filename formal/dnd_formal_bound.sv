// Completion bound proof harness

module dnd_formal_bound (
    input logic                clk_i,
    input logic                rst_ni,
    input dnd_pkg::time_t      now_i,
    input logic                handoff_valid_i,
    input dnd_pkg::handoff_t   handoff_i,
    input dnd_pkg::syndromes_t col_rd_data_i,
    input dnd_pkg::syndromes_t row_rd_syndrome_i,
    input dnd_pkg::row_info_t  row_rd_info_i,
    input dnd_pkg::bitmap_t    row_nonzero_i,
    input dnd_pkg::bitmap_t    col_nonzero_i,
    input dnd_pkg::bitmap_t    row_lost_i,
    input logic                job_ready_i,
    input logic                done_valid_i,
    input dnd_pkg::cw_done_t   done_i,
    input logic                corrector_idle_i
);

  import dnd_pkg::*;

  localparam build_t BUILD = BUILD_SMALL;
  localparam int unsigned PASSES = max_passes(BUILD);
  localparam int unsigned TIMER_W = $clog2(decode_latency(BUILD, PASSES) + 1);

  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_PASS = 3'd1;
  localparam logic [2:0] STATE_BARRIER = 3'd2;
  localparam logic [2:0] STATE_SETTLE = 3'd3;
  localparam logic [2:0] STATE_FINISHED = 3'd4;

  // Decode latency by pass count, padded to the range of the pass counter
  localparam int LATENCY[2**PASS_W] = '{
      0,
      decode_latency(BUILD, 1),
      decode_latency(BUILD, 2),
      decode_latency(BUILD, 3),
      decode_latency(BUILD, 4),
      decode_latency(BUILD, 5),
      decode_latency(BUILD, 6),
      7 <= PASSES ? decode_latency(BUILD, 7) : 0,
      8 <= PASSES ? decode_latency(BUILD, 8) : 0,
      9 <= PASSES ? decode_latency(BUILD, 9) : 0,
      10 <= PASSES ? decode_latency(BUILD, 10) : 0,
      11 <= PASSES ? decode_latency(BUILD, 11) : 0,
      12 <= PASSES ? decode_latency(BUILD, 12) : 0,
      0,
      0,
      0
  };

  logic               decode_done;
  logic [        2:0] state;
  logic               timing;
  logic [TIMER_W-1:0] timer;
  logic               start;
  logic [ PASS_W-1:0] pass;
  logic [ PASS_W-1:0] passes;
  logic [        8:0] issue_index;
  logic [        8:0] done_count;
  logic               read_pending;
  logic               job_valid;
  logic [        1:0] finish_age;
  logic               finished;

  dnd_formal_bound_dut u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .now_i             (now_i),
      .handoff_valid_i   (handoff_valid_i),
      .handoff_i         (handoff_i),
      .col_rd_data_i     (col_rd_data_i),
      .row_rd_syndrome_i (row_rd_syndrome_i),
      .row_rd_info_i     (row_rd_info_i),
      .row_nonzero_i     (row_nonzero_i),
      .col_nonzero_i     (col_nonzero_i),
      .row_lost_i        (row_lost_i),
      .job_ready_i       (job_ready_i),
      .done_valid_i      (done_valid_i),
      .done_i            (done_i),
      .corrector_idle_i  (corrector_idle_i),
      .decode_done_o     (decode_done),
      .completion_valid_o(),
      .state_o           (state),
      .timing_o          (timing),
      .timer_o           (timer),
      .start_o           (start),
      .pass_o            (pass),
      .passes_o          (passes),
      .issue_index_o     (issue_index),
      .done_count_o      (done_count),
      .read_pending_o    (read_pending),
      .job_valid_o       (job_valid),
      .finish_age_o      (finish_age),
      .finished_o        (finished)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Hand off one block at a time with a legal pass count
  always_comb begin
    if (rst_ni && start) begin
      assume (state == STATE_IDLE && !timing);
      assume (handoff_i.passes != '0 && int'(handoff_i.passes) <= PASSES);
    end
  end

  // Track the deadline of the next done
  logic [INDEX_W:0] codewords;
  logic [      9:0] window;
  logic [      9:0] credit;
  logic             late;
  logic [INDEX_W:0] taken;

  dnd_formal_deadline #(
      .BUILD(BUILD)
  ) u_deadline (
      .clk_i       (clk_i),
      .state_i     (state),
      .pass_i      (pass),
      .done_count_i(done_count),
      .done_valid_i(done_valid_i),
      .codewords_o (codewords),
      .window_o    (window),
      .credit_o    (credit),
      .first_o     (),
      .late_o      (late)
  );

  assign taken = issue_index - 9'(read_pending) - 9'(job_valid);

  // Hold the engine and the corrector to the done deadlines
  always_comb begin
    if (rst_ni) begin
      assume (!late);
      assume (!done_valid_i || state == STATE_PASS && done_count < taken);
      assume (!(state == STATE_PASS && done_count >= codewords) || corrector_idle_i);
      assume (state == STATE_PASS || corrector_idle_i);
    end
  end

  // Cycles the timer must still cover, from the pass counters and the deadline
  int unsigned rest;
  int unsigned need;

  always_comb begin
    rest = LATENCY[passes] - LATENCY[pass];
    need = 0;
    unique case (state)
      STATE_PASS: begin
        if (done_count < codewords) begin
          need = int'(credit) + int'(codewords - done_count - 1'b1) * int'(window) + 6 + rest;
        end else begin
          need = 5 + rest;
        end
      end
      STATE_BARRIER: need = 4 + rest;
      STATE_SETTLE: need = 3;
      STATE_FINISHED: need = 2 - int'(finish_age);
      default: need = 0;
    endcase
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // Finish every pass and the counts by decode-complete
      a_finished_before_complete : assert (!decode_done || finished);

      // Keep the timer ahead of the work left
      a_timer_covers : assert (!timing || int'(timer) >= need);
      a_timing_while_busy : assert (timing == (state != STATE_IDLE));

      // Keep the pass counters in range
      a_passes_legal : assert (passes != '0 && int'(passes) <= PASSES);
      a_pass_legal :
      assert (!(state == STATE_PASS || state == STATE_BARRIER) || pass >= PASS_W'(2) && pass <= passes);
      a_issue_in_pass :
      assert (state == STATE_PASS
          ? issue_index <= codewords && issue_index >= 9'(read_pending) + 9'(job_valid)
            && done_count <= taken
          : !read_pending && !job_valid);
      a_finish_age :
      assert (finish_age <= 2'd2 && (state == STATE_FINISHED || state == STATE_IDLE || finish_age == '0));
    end
  end

endmodule

// Decode-complete timing proof harness

module dnd_formal_scheduler (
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

  localparam int unsigned D0 = handoff_delay(BUILD_SMALL);

  // Cycles from hand-off to decode-complete, by pass count
  localparam int unsigned SPAN[MAX_PASSES+1] = '{
      0,
      decode_latency(BUILD_SMALL, 1) - D0,
      decode_latency(BUILD_SMALL, 2) - D0,
      decode_latency(BUILD_SMALL, 3) - D0,
      decode_latency(BUILD_SMALL, 4) - D0,
      decode_latency(BUILD_SMALL, 5) - D0,
      decode_latency(BUILD_SMALL, 6) - D0
  };

  logic        decode_done;
  logic        completion_valid;
  logic [ 2:0] state;
  logic        timing;
  logic [19:0] timer;
  logic        start;

  dnd_formal_scheduler_dut u_dut (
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
      .completion_valid_o(completion_valid),
      .state_o           (state),
      .timing_o          (timing),
      .timer_o           (timer),
      .start_o           (start)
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
  // The ingest waits for the scheduler to release the engine, and its configuration holds one to six passes.
  always_comb begin
    if (rst_ni && start) begin
      assume (state == 3'd0 && !timing);
      assume (handoff_i.passes != '0 && int'(handoff_i.passes) <= MAX_PASSES);
    end
  end

  // Count the cycles since the hand-off
  logic        tracking_q;
  logic [19:0] elapsed_q;
  logic [19:0] span_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      elapsed_q  <= '0;
      span_q     <= '0;
    end else if (start) begin
      tracking_q <= 1'b1;
      elapsed_q  <= 20'd1;
      span_q     <= 20'(SPAN[handoff_i.passes]);
    end else if (decode_done) begin
      tracking_q <= 1'b0;
    end else if (tracking_q) begin
      elapsed_q <= elapsed_q + 1'b1;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // Complete exactly the span after the hand-off
      a_done_on_time : assert (decode_done == (tracking_q && elapsed_q == span_q));
      a_done_with_completion : assert (decode_done == completion_valid);
      a_timer_tracks :
      assert (tracking_q == timing && (!tracking_q
          || (elapsed_q + timer == span_q && elapsed_q <= span_q)));
    end
  end

endmodule

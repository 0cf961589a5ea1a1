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

  localparam build_t BUILD = BUILD_SMALL;
  localparam int unsigned PASSES = max_passes(BUILD);
  localparam int unsigned D0 = handoff_delay(BUILD);
  localparam int unsigned TIMER_W = $clog2(decode_latency(BUILD, PASSES) + 1);
  localparam int unsigned SOON_SPAN = BUILD.rows * BUILD.cols + 1;

  // Cycles from hand-off to decode-complete, by pass count
  // Counts past the build's largest only pad the table to the range of the field.
  localparam int unsigned SPAN[2**PASS_W] = '{
      0,
      decode_latency(BUILD, 1) - D0,
      decode_latency(BUILD, 2) - D0,
      decode_latency(BUILD, 3) - D0,
      decode_latency(BUILD, 4) - D0,
      decode_latency(BUILD, 5) - D0,
      decode_latency(BUILD, 6) - D0,
      7 <= PASSES ? decode_latency(BUILD, 7) - D0 : 0,
      8 <= PASSES ? decode_latency(BUILD, 8) - D0 : 0,
      9 <= PASSES ? decode_latency(BUILD, 9) - D0 : 0,
      10 <= PASSES ? decode_latency(BUILD, 10) - D0 : 0,
      11 <= PASSES ? decode_latency(BUILD, 11) - D0 : 0,
      12 <= PASSES ? decode_latency(BUILD, 12) - D0 : 0,
      0,
      0,
      0
  };

  logic                decode_done;
  logic                completion_valid;
  logic                release_now;
  logic                release_soon;
  logic [         2:0] state;
  logic                timing;
  logic [ TIMER_W-1:0] timer;
  logic [ENGINE_W-1:0] engine;

  dnd_formal_scheduler_dut u_dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .now_i                (now_i),
      .handoff_valid_i      (handoff_valid_i),
      .handoff_i            (handoff_i),
      .col_rd_data_i        (col_rd_data_i),
      .row_rd_syndrome_i    (row_rd_syndrome_i),
      .row_rd_info_i        (row_rd_info_i),
      .row_nonzero_i        (row_nonzero_i),
      .col_nonzero_i        (col_nonzero_i),
      .row_lost_i           (row_lost_i),
      .job_ready_i          (job_ready_i),
      .done_valid_i         (done_valid_i),
      .done_i               (done_i),
      .corrector_idle_i     (corrector_idle_i),
      .decode_done_o        (decode_done),
      .completion_valid_o   (completion_valid),
      .engine_release_o     (release_now),
      .engine_release_soon_o(release_soon),
      .state_o              (state),
      .timing_o             (timing),
      .timer_o              (timer),
      .engine_o             (engine)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Take the kept hand-offs of this engine
  // Hand-offs of the other engine and dropped blocks come at any time and must be ignored.
  logic taken;

  assign taken = handoff_valid_i && !handoff_i.dropped && handoff_i.engine == engine;

  // Hand off one block at a time with a legal pass count
  // The ingest chooses an engine that has released its last block, with one to twelve passes.
  always_comb begin
    if (rst_ni && taken) begin
      assume (state == 3'd0 && !timing);
      assume (handoff_i.passes != '0 && int'(handoff_i.passes) <= PASSES);
    end
  end

  // Count the cycles since the hand-off
  logic        tracking_q;
  logic [19:0] elapsed_q;
  logic [19:0] span_q;
  logic [19:0] left;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      elapsed_q  <= '0;
      span_q     <= '0;
    end else if (taken) begin
      tracking_q <= 1'b1;
      elapsed_q  <= 20'd1;
      span_q     <= 20'(SPAN[handoff_i.passes]);
    end else if (decode_done) begin
      tracking_q <= 1'b0;
    end else if (tracking_q) begin
      elapsed_q <= elapsed_q + 1'b1;
    end
  end

  assign left = span_q - elapsed_q;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // Complete exactly the span after the hand-off
      a_done_on_time : assert (decode_done == (tracking_q && elapsed_q == span_q));
      a_done_with_completion : assert (decode_done == completion_valid);
      a_timer_tracks :
      assert (tracking_q == timing && (!tracking_q
          || (elapsed_q + timer == span_q && elapsed_q <= span_q)));

      // Release the engine with decode-complete in this cycle or the next
      a_release_on_time : assert (release_now == (!taken && (!tracking_q || left <= 20'd1)));

      // Release it early with decode-complete within a block of beats
      a_release_soon_on_time :
      assert (release_soon == (taken ? SPAN[handoff_i.passes] <= SOON_SPAN
          : !tracking_q || left <= 20'(SOON_SPAN)));
    end
  end

endmodule

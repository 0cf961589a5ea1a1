// Pass scheduler proof harness

module dnd_formal_scheduler #(
    parameter int unsigned ROW_PARITY = dnd_pkg::BUILD_SMALL.row_parity,
    parameter int unsigned COL_PARITY = dnd_pkg::BUILD_SMALL.col_parity
) (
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

  localparam build_t BUILD = '{
      rows: BUILD_SMALL.rows,
      cols: BUILD_SMALL.cols,
      row_parity: ROW_PARITY,
      col_parity: COL_PARITY,
      chien_lanes: BUILD_SMALL.chien_lanes,
      streams: BUILD_SMALL.streams,
      engines: BUILD_SMALL.engines
  };
  localparam int unsigned PASSES = max_passes(BUILD);
  localparam int unsigned D0 = handoff_delay(BUILD);
  localparam int unsigned TIMER_W = $clog2(decode_latency(BUILD, PASSES) + 1);
  localparam int unsigned SOON_SPAN = BUILD.rows * BUILD.cols + 1;
  localparam int unsigned LIST_DEPTH = ROW_PARITY > COL_PARITY ? ROW_PARITY : COL_PARITY;
  localparam int unsigned LIST_COUNT_W = $clog2(LIST_DEPTH + 1);
  localparam int unsigned KEY_W = $bits(fail_key_t);
  localparam int unsigned LINES = BUILD.rows > BUILD.cols ? BUILD.rows : BUILD.cols;

  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_PASS = 3'd1;
  localparam logic [2:0] STATE_BARRIER = 3'd2;
  localparam logic [2:0] STATE_FINISHED = 3'd4;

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

  logic                                            decode_done;
  logic                                            completion_valid;
  logic                                            release_now;
  logic                                            release_soon;
  logic            [             2:0]              state;
  logic                                            timing;
  logic            [     TIMER_W-1:0]              timer;
  logic            [    ENGINE_W-1:0]              engine;

  logic            [      PASS_W-1:0]              pass;
  erasure_policy_e [  MAX_PASSES-1:0]              policy;
  logic            [       INDEX_W:0]              done_count;
  logic            [       INDEX_W:0]              current_count;
  logic            [       INDEX_W:0]              previous_count;
  positions_t                                      previous_pos;
  logic            [LIST_COUNT_W-1:0]              listed;
  logic            [  LIST_DEPTH-1:0][  KEY_W-1:0] listed_key;
  logic            [  LIST_DEPTH-1:0][INDEX_W-1:0] listed_index;
  logic                                            job_valid;
  job_t                                            job;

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
      .engine_o             (engine),
      .pass_o               (pass),
      .policy_o             (policy),
      .done_count_o         (done_count),
      .current_count_o      (current_count),
      .previous_count_o     (previous_count),
      .previous_pos_o       (previous_pos),
      .listed_o             (listed),
      .listed_key_o         (listed_key),
      .listed_index_o       (listed_index),
      .job_valid_o          (job_valid),
      .job_o                (job)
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

  // Note whether the engine and the corrector kept to their rules since reset
  // The list checks need dones in codeword order and decode-complete after the last pass. The timing
  // checks above hold without either, so the rules only guard the list checks and are not assumed.
  logic             row_pass;
  logic [INDEX_W:0] codewords;
  logic             in_pass;
  logic             orderly_q;

  assign row_pass  = pass[0];
  assign codewords = (INDEX_W + 1)'(row_pass ? BUILD.rows : BUILD.cols);
  assign in_pass   = state == STATE_PASS || state == STATE_BARRIER;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      orderly_q <= 1'b1;
    end else if (done_valid_i && state == STATE_PASS
                 && ((INDEX_W + 1)'(done_i.index) != done_count || done_count >= codewords)) begin
      orderly_q <= 1'b0;
    end else if (decode_done && state != STATE_FINISHED) begin
      orderly_q <= 1'b0;
    end
  end

  // Hold the policies and the lines that failed in this pass and the pass before
  erasure_policy_e [MAX_PASSES-1:0] policy_q;
  logic            [     LINES-1:0] failed_q;
  logic            [     LINES-1:0] previous_failed_q;

  always_ff @(posedge clk_i) begin
    if (state == STATE_IDLE && taken) begin
      policy_q <= handoff_i.policy;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_q          <= '0;
      previous_failed_q <= '0;
    end else if (state == STATE_IDLE && taken) begin
      failed_q          <= '0;
      previous_failed_q <= '0;
    end else if (state == STATE_PASS && done_valid_i && !done_i.accept) begin
      failed_q[done_i.index] <= 1'b1;
    end else if (state == STATE_BARRIER) begin
      failed_q          <= '0;
      previous_failed_q <= failed_q;
    end
  end

  // Expect the failed columns of the pass before as the erasures of a FAILED row pass
  int unsigned failed_count;
  int unsigned previous_failed;
  logic        expect_columns;
  logic        erasures_are_columns;
  logic        previous_in_order;

  always_comb begin
    failed_count = $countones(failed_q);
    previous_failed = $countones(previous_failed_q);
    expect_columns = job_valid && state == STATE_PASS && row_pass && pass >= PASS_W'(3)
                     && int'(pass) <= MAX_PASSES && policy_q[pass-1'b1] == ERASE_FAILED
                     && previous_failed <= ROW_PARITY && !job.force_fail;

    erasures_are_columns = int'(job.erasure_count) == previous_failed;
    for (int entry = 0; entry < MAX_PARITY; entry++) begin
      if (entry < previous_failed) begin
        erasures_are_columns &= int'(job.erasure_pos[entry]) < BUILD.cols
                                && previous_failed_q[job.erasure_pos[entry]];
        if (entry > 0) begin
          erasures_are_columns &= job.erasure_pos[entry-1] < job.erasure_pos[entry];
        end
      end else begin
        erasures_are_columns &= job.erasure_pos[entry] == '0;
      end
    end

    previous_in_order = int'(previous_count) == previous_failed;
    for (int entry = 0; entry < MAX_PARITY; entry++) begin
      if (entry < previous_failed && entry < LIST_DEPTH) begin
        previous_in_order &= int'(previous_pos[entry]) < BUILD.cols
                             && previous_failed_q[previous_pos[entry]];
        if (entry > 0) begin
          previous_in_order &= previous_pos[entry-1] < previous_pos[entry];
        end
      end else begin
        previous_in_order &= previous_pos[entry] == '0;
      end
    end
  end

  // Rank the listed lines and leave the rest of the list empty
  logic listed_ranked;
  logic listed_failed;
  logic listed_empty_past_count;

  always_comb begin
    listed_ranked = 1'b1;
    listed_failed = 1'b1;
    listed_empty_past_count = 1'b1;
    for (int entry = 0; entry < LIST_DEPTH; entry++) begin
      if (entry < int'(listed)) begin
        listed_failed &= listed_index[entry] < codewords && failed_q[listed_index[entry]];
        if (entry + 1 < int'(listed)) begin
          listed_ranked &= ~listed_key[entry] > ~listed_key[entry+1]
              || listed_key[entry] == listed_key[entry+1] && listed_index[entry] < listed_index[entry+1];
        end
      end else begin
        listed_empty_past_count &= listed_key[entry] == '0 && listed_index[entry] == '0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && orderly_q) begin
      // Give a FAILED row pass the columns that failed before it
      a_failed_columns_as_erasures : assert (!expect_columns || erasures_are_columns);

      // List every failure up to the depth that the next pass may take, in rank order
      a_list_counts_failures :
      assert (int'(listed) == (!in_pass ? 0
          : int'(current_count) < LIST_DEPTH ? int'(current_count) : LIST_DEPTH));
      a_failed_rows_ranked : assert (!in_pass || listed_ranked);
      a_failed_columns_in_order : assert (!(in_pass && !row_pass) || listed_key == '0);

      // Keep the list, the counts and the erasure list consistent with the failures seen
      a_list_empty_past_count : assert (listed_empty_past_count);
      a_listed_failed : assert (!in_pass || listed_failed);
      a_count_failures : assert (!in_pass || int'(current_count) == failed_count);
      a_failures_done : assert (!in_pass || (failed_q >> done_count) == '0);
      a_previous_columns :
      assert (!(in_pass && row_pass && pass >= PASS_W'(3)) || previous_in_order);
      a_policy_held : assert (state == STATE_IDLE || policy == policy_q);
    end
  end

endmodule

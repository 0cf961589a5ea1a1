// Later-pass done deadline proof harness

module dnd_formal_pass_time (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input dnd_pkg::time_t                                now_i,
    input logic                                          handoff_valid_i,
    input dnd_pkg::handoff_t                             handoff_i,
    input dnd_pkg::syndromes_t                           col_rd_data_i,
    input dnd_pkg::syndromes_t                           row_rd_syndrome_i,
    input dnd_pkg::row_info_t                            row_rd_info_i,
    input dnd_pkg::bitmap_t                              row_nonzero_i,
    input dnd_pkg::bitmap_t                              col_nonzero_i,
    input dnd_pkg::bitmap_t                              row_lost_i,
    input logic                                          first_job_valid_i,
    input dnd_pkg::job_t                                 first_job_i,
    input logic                [dnd_pkg::BUF_CODE_W-1:0] buf_rdata_i,
    input dnd_pkg::syndromes_t                           corr_col_rd_data_i,
    input dnd_pkg::syndromes_t                           corr_row_rd_syndrome_i
);

  import dnd_pkg::*;

  localparam build_t BUILD = BUILD_SMALL;

  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_PASS = 3'd1;

  logic                  first_job_ready;
  logic                  decode_done;
  logic     [       2:0] state;
  logic     [PASS_W-1:0] pass;
  logic                  timing;
  logic                  start;
  logic                  fire;
  logic                  finished;
  logic     [ INDEX_W:0] done_count;
  logic     [ INDEX_W:0] taken_count;
  logic                  done_valid;
  logic                  corrector_idle;
  logic     [       3:0] engine_later;
  logic                  engine_kinds;
  logic                  engine_counts;
  logic                  scheduler_job;
  logic                  scheduler_counts;
  logic                  result_valid;
  logic                  result_row;
  cw_kind_e              result_kind;
  logic                  result_first;
  logic                  accept;
  logic                  corrector_ready;
  logic                  corrector_running;
  logic                  first_pass;

  dnd_formal_pass_time_dut u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .now_i                 (now_i),
      .handoff_valid_i       (handoff_valid_i),
      .handoff_i             (handoff_i),
      .col_rd_data_i         (col_rd_data_i),
      .row_rd_syndrome_i     (row_rd_syndrome_i),
      .row_rd_info_i         (row_rd_info_i),
      .row_nonzero_i         (row_nonzero_i),
      .col_nonzero_i         (col_nonzero_i),
      .row_lost_i            (row_lost_i),
      .first_job_valid_i     (first_job_valid_i),
      .first_job_i           (first_job_i),
      .buf_rdata_i           (buf_rdata_i),
      .corr_col_rd_data_i    (corr_col_rd_data_i),
      .corr_row_rd_syndrome_i(corr_row_rd_syndrome_i),
      .first_job_ready_o     (first_job_ready),
      .decode_done_o         (decode_done),
      .state_o               (state),
      .pass_o                (pass),
      .timing_o              (timing),
      .start_o               (start),
      .fire_o                (fire),
      .finished_o            (finished),
      .done_count_o          (done_count),
      .taken_count_o         (taken_count),
      .done_valid_o          (done_valid),
      .corrector_idle_o      (corrector_idle),
      .engine_later_o        (engine_later),
      .engine_kinds_o        (engine_kinds),
      .engine_counts_o       (engine_counts),
      .scheduler_job_o       (scheduler_job),
      .scheduler_counts_o    (scheduler_counts),
      .result_valid_o        (result_valid),
      .result_kind_o         (result_row),
      .result_first_o        (result_first),
      .corrector_accept_o    (accept),
      .corrector_ready_o     (corrector_ready),
      .corrector_running_o   (corrector_running),
      .first_pass_o          (first_pass)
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
      assume (handoff_i.passes != '0 && int'(handoff_i.passes) <= max_passes(BUILD));
    end
  end

  // Fire decode-complete only once the block has finished, as the bound proof shows
  // The timer is cut, so fire is free. The assumption looks one cycle back, which keeps the two
  // proofs from resting on each other in the same cycle.
  logic early_fire_q;

  always_ff @(posedge clk_i) begin
    early_fire_q <= rst_ni && fire && !finished;
  end

  always_comb begin
    if (started_q) assume (!early_fire_q);
  end

  // Offer a pass-1 row of the next blocks at most once per row time, held until taken
  logic [7:0] since_offer_q;
  logic       offered_q;
  logic       offer;

  assign offer = first_job_valid_i && !offered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q     <= 1'b0;
      since_offer_q <= 8'(BUILD.cols);
    end else begin
      offered_q <= first_job_valid_i && !first_job_ready;
      if (offer) begin
        since_offer_q <= 8'd1;
      end else if (since_offer_q < 8'(BUILD.cols)) begin
        since_offer_q <= since_offer_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (offered_q) assume (first_job_valid_i);
      if (offer) assume (since_offer_q == 8'(BUILD.cols));
      assume (first_job_i.first_pass && first_job_i.kind == CW_ROW);
      assume (int'(first_job_i.erasure_count) <= BUILD.row_parity);
    end
  end

  // Offer no pass-1 rows to an engine without the port, as at the top level
  always_comb begin
    if (rst_ni && !first_pass) assume (!first_job_valid_i);
  end

  // Track the deadline of the next done
  logic [INDEX_W:0] codewords;
  logic [      9:0] window;
  logic [      9:0] credit;
  logic [      9:0] first_credit;
  logic             late;

  dnd_formal_deadline #(
      .BUILD(BUILD)
  ) u_deadline (
      .clk_i       (clk_i),
      .state_i     (state),
      .pass_i      (pass),
      .done_count_i(done_count),
      .done_valid_i(done_valid),
      .codewords_o (codewords),
      .window_o    (window),
      .credit_o    (credit),
      .first_o     (first_credit),
      .late_o      (late)
  );

  assign result_kind = cw_kind_e'(result_row);

  // Follow the corrector by its proved window and done delay
  // The corrector proof shows these for every input that meets its own constraints, which the
  // assertions below check here, and they depend only on inputs of earlier cycles.
  localparam int unsigned ROW_WINDOW = 2 * BUILD.row_parity;
  localparam int unsigned COL_WINDOW = 2 * BUILD.col_parity;
  localparam int unsigned DONE_DELAY = 4;
  localparam int unsigned HISTORY = COL_WINDOW + DONE_DELAY;

  logic     [        4:0] window_left_q;
  logic     [HISTORY-1:0] row_history_q;
  logic     [HISTORY-1:0] col_history_q;
  cw_kind_e               last_kind_q;
  logic     [HISTORY-1:0] pass_history;
  logic     [  INDEX_W:0] in_corrector;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_left_q <= '0;
      row_history_q <= '0;
      col_history_q <= '0;
    end else begin
      if (accept) begin
        window_left_q <= 5'(result_kind == CW_ROW ? ROW_WINDOW - 1 : COL_WINDOW - 1);
      end else if (window_left_q != '0) begin
        window_left_q <= window_left_q - 1'b1;
      end
      row_history_q <= {row_history_q[HISTORY-2:0], accept && result_kind == CW_ROW};
      col_history_q <= {col_history_q[HISTORY-2:0], accept && result_kind == CW_COL};
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      last_kind_q <= result_kind;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (corrector_ready == (corrector_running && window_left_q == '0));
      assume (done_valid == (row_history_q[ROW_WINDOW+DONE_DELAY-1]
          || col_history_q[COL_WINDOW+DONE_DELAY-1]));
      assume (corrector_idle == (row_history_q[ROW_WINDOW+DONE_DELAY-1:0] == '0
          && col_history_q[COL_WINDOW+DONE_DELAY-1:0] == '0));
    end
  end

  // Space the accepts of one kind a window apart, and count the window from the latest
  function automatic logic history_fits(logic [HISTORY-1:0] history, int unsigned window,
                                        int unsigned length, logic [4:0] left);
    logic fits;
    fits = 1'b1;
    for (int age = 0; age < HISTORY; age++) begin
      if (age < length && history[age]) begin
        for (int later = age + 1; later < HISTORY; later++) begin
          if (later < length && later < age + window && history[later]) fits = 1'b0;
        end
        if (age < window && left != 5'(window - 1 - age)) fits = 1'b0;
      end
    end
    return fits;
  endfunction

  assign pass_history = pass[0] ? HISTORY'(row_history_q[ROW_WINDOW+DONE_DELAY-1:0])
                                : col_history_q;
  assign in_corrector = (INDEX_W + 1)'($countones(pass_history));

  // Count the cycles in which the corrector could take a result but none comes
  // Up to the last accept of a pass, the accepts and so the dones run late by exactly this count,
  // so the deadlines hold while it stays within the first deadline less the window and done delay.
  logic [INDEX_W:0] accepted;
  logic             waiting;
  logic [      9:0] waited_q;
  int               wait_budget;

  assign accepted = done_count + in_corrector;
  assign waiting = state == STATE_PASS && window_left_q == '0 && !accept && accepted < codewords;
  assign wait_budget = int'(first_credit) - int'(window) - DONE_DELAY;

  always_ff @(posedge clk_i) begin
    if (state != STATE_PASS) begin
      waited_q <= '0;
    end else if (waiting) begin
      waited_q <= waited_q + 1'b1;
    end
  end

  // Balance the credit against the waits and the windows taken
  int credit_track;

  assign credit_track = int'(credit) + int'(waited_q) + int'(in_corrector) * int'(window)
      - int'(first_credit) - int'(window_left_q);

  // Find the cycles left to the dones of the oldest and the newest accepted result
  int oldest_left;
  int newest_left;

  always_comb begin
    oldest_left = 0;
    newest_left = 0;
    for (int age = HISTORY - 1; age >= 0; age--) begin
      if (pass_history[age]) newest_left = int'(window) + DONE_DELAY - 1 - age;
    end
    for (int age = 0; age < HISTORY; age++) begin
      if (pass_history[age]) oldest_left = int'(window) + DONE_DELAY - 1 - age;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // Report every codeword of a later pass by its deadline
      a_done_by_deadline : assert (!late);

      // Keep the corrector's waits within the budget of the pass
      a_wait_within_budget : assert (state != STATE_PASS || int'(waited_q) <= wait_budget);

      // Tie the deadline to the waits, the results in the corrector and the open window
      // After the last accept the waits are no longer counted, and the credit falls below the balance
      a_credit_follows_waits :
      assert (state != STATE_PASS || (accepted < codewords ? credit_track == 0 : credit_track <= 0));
      a_credit_covers_dones :
      assert (state != STATE_PASS || (in_corrector == '0 || int'(credit) >= oldest_left)
          && (in_corrector < 2 || int'(credit) + int'(window) >= newest_left));

      // Report only codewords of the current pass that the engine has taken
      a_done_taken : assert (!done_valid || state == STATE_PASS && done_count < taken_count);

      // Leave the corrector idle once every codeword is reported and outside the passes
      a_idle_when_done :
      assert (!(state == STATE_PASS && done_count >= codewords) || corrector_idle);
      a_idle_between_passes : assert (state == STATE_PASS || corrector_idle);

      // Give the corrector only later-pass results, of one kind while it is busy
      a_corrector_input :
      assert (!result_valid || !result_first && (corrector_idle || result_kind == last_kind_q));

      // Hold every taken codeword of the pass in exactly one engine place or corrector stage
      a_conserved :
      assert (state == STATE_PASS ? taken_count - done_count == (INDEX_W + 1)'(engine_later)
          + in_corrector : engine_later == '0 && corrector_idle);
      a_engine_kinds : assert (engine_kinds && engine_counts && scheduler_job);
      a_scheduler_counts :
      assert (scheduler_counts && (state != STATE_PASS || done_count <= taken_count));
      a_corrector_kind : assert (corrector_idle || last_kind_q == (pass[0] ? CW_ROW : CW_COL));
      a_history :
      assert ((row_history_q[ROW_WINDOW+DONE_DELAY-1:0] == '0 || col_history_q == '0)
          && history_fits(
          row_history_q, ROW_WINDOW, ROW_WINDOW + DONE_DELAY, window_left_q
      ) && history_fits(
          col_history_q, COL_WINDOW, COL_WINDOW + DONE_DELAY, window_left_q
      ) && (window_left_q == '0 || row_history_q[ROW_WINDOW-1:0] != '0 ||
            col_history_q[COL_WINDOW-1:0] != '0));
      a_other_history_empty :
      assert (pass[0] ? col_history_q == '0 : row_history_q[ROW_WINDOW+DONE_DELAY-1:0] == '0);
    end
  end

endmodule

// Pass scheduler memory-count reset equivalence

module dnd_formal_scheduler_miter (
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

  logic ports_match;
  logic completion_valid;
  logic memory_match;
  logic state_match;
  logic idle;
  logic block_start;

  dnd_formal_scheduler_miter_dut u_dut (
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
      .ports_match_o     (ports_match),
      .completion_valid_o(completion_valid),
      .memory_match_o    (memory_match),
      .state_match_o     (state_match),
      .idle_o            (idle),
      .block_start_o     (block_start)
  );

  // Start in reset, with the registers that have no reset equal in both copies
  // Each register without a reset powers up with the same free value in both copies, so that any
  // difference at the ports comes from the fault alone.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
      assume (state_match);
    end
  end

  // Note the first block start after reset, which loads the counts
  logic loaded_q;

  always_ff @(posedge clk_i) begin
    loaded_q <= rst_ni && (loaded_q || block_start);
  end

  // Hold the same state, the counts only once loaded
  always @(posedge clk_i) begin
    a_state_match : assert (state_match);
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // Drive the same ports, the counts only with the completion
      a_ports_match : assert (ports_match);
      a_memory_match : assert (!completion_valid || memory_match);

      // Keep the scheduler idle with the timer stopped until the counts are loaded
      a_loaded_match : assert (!loaded_q || memory_match);
      a_idle_until_loaded : assert (loaded_q || idle);
    end
  end

endmodule

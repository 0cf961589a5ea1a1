// Decode engine

module dnd_engine #(
    parameter dnd_pkg::build_t BUILD = dnd_pkg::BUILD_DEFAULT,
    parameter bit FIRST_PASS = 1'b1,
    parameter type job_t = dnd_pkg::job_t,
    parameter type result_t = dnd_pkg::result_t
) (
    input  logic    clk_i,
    // The assertions sample the reset synchronously, which is harmless.
    // verilator lint_off SYNCASYNCNET
    input  logic    rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Pass-1 rows of the filling block, priority everywhere. Ignored without FIRST_PASS.
    // verilator lint_off UNUSEDSIGNAL
    input  logic    first_job_valid_i,
    output logic    first_job_ready_o,
    input  job_t    first_job_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic    first_result_valid_o,  // never stalled
    output result_t first_result_o,
    input  logic    job_valid_i,           // later passes
    output logic    job_ready_o,
    input  job_t    job_i,
    output logic    result_valid_o,
    input  logic    result_ready_i,
    output result_t result_o
);

  import dnd_pkg::*;

  localparam int unsigned FIRST_PLACES = 1;
  localparam int unsigned LATER_PLACES = 2;
  localparam int unsigned RESULT_PLACES = 2;
  localparam int unsigned FIRST_COUNT_W = $clog2(FIRST_PLACES + 1);
  localparam int unsigned LATER_COUNT_W = $clog2(LATER_PLACES + 1);
  localparam int unsigned RESULT_COUNT_W = $clog2(RESULT_PLACES + 1);
  localparam int unsigned PENDING_W = 2;

  typedef logic [PENDING_W-1:0] pending_t;

  // Solver input, pass-1 first
  logic                             kes_job_valid;
  logic                             kes_job_ready;
  job_t                             kes_job;
  logic                             kes_result_valid;
  kes_result_t                      kes_result;
  logic                             first_valid;
  logic                             take_first_job;
  logic                             take_later_job;
  logic                             first_room;
  logic                             later_room;
  pending_t                         kes_later_pending_q;

  // Places between the stages
  logic                             first_place_ready;
  logic                             first_place_valid;
  logic                             first_place_pop;
  kes_result_t                      first_place;
  logic        [ FIRST_COUNT_W-1:0] first_place_count;
  logic                             later_place_ready;
  logic                             later_place_valid;
  logic                             later_place_pop;
  kes_result_t                      later_place;
  logic        [ LATER_COUNT_W-1:0] later_place_count;

  // Chien input, pass-1 first
  logic                             chien_word_valid;
  logic                             chien_word_ready;
  kes_result_t                      chien_word;
  logic                             chien_result_valid;
  result_t                          chien_result;
  logic                             take_first_word;
  logic                             take_later_word;
  logic                             result_room;
  pending_t                         chien_later_pending_q;

  // Later-pass results
  logic                             result_place_ready;
  logic                             later_result_valid;
  logic        [RESULT_COUNT_W-1:0] result_place_count;

  // Reserve a place for the solver's word before it starts
  assign later_room = int'(later_place_count) + int'(kes_later_pending_q) < LATER_PLACES;

  assign take_later_job = job_valid_i && !first_valid && later_room;
  assign kes_job_valid = take_first_job || take_later_job;
  assign job_ready_o = kes_job_ready && later_room && !first_valid;

  // The port decides the class, so a job can never be counted against the wrong place
  always_comb begin
    kes_job = take_first_job ? first_job_i : job_i;
    kes_job.first_pass = take_first_job;
  end

  dnd_kes #(
      .BUILD       (BUILD),
      .job_t       (job_t),
      .kes_result_t(kes_result_t)
  ) u_kes (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_valid_i   (kes_job_valid),
      .job_ready_o   (kes_job_ready),
      .job_i         (kes_job),
      .result_valid_o(kes_result_valid),
      .result_o      (kes_result)
  );

  // Count solver words not yet placed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kes_later_pending_q <= '0;
    end else begin
      kes_later_pending_q <= kes_later_pending_q
          + pending_t'(kes_job_valid && kes_job_ready && !take_first_job)
          - pending_t'(kes_result_valid && !kes_result.first_pass);
    end
  end

  // Pass-1 port, solver place and pending count
  if (FIRST_PASS) begin : g_first
    pending_t kes_first_pending_q;

    assign first_valid = first_job_valid_i;
    assign first_room = int'(first_place_count) + int'(kes_first_pending_q) < FIRST_PLACES;
    assign take_first_job = first_job_valid_i && first_room;
    assign first_job_ready_o = kes_job_ready && first_room;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        kes_first_pending_q <= '0;
      end else begin
        kes_first_pending_q <= kes_first_pending_q
            + pending_t'(kes_job_valid && kes_job_ready && take_first_job)
            - pending_t'(kes_result_valid && kes_result.first_pass);
      end
    end

    dnd_fifo #(
        .DEPTH (FIRST_PLACES),
        .data_t(kes_result_t)
    ) u_first_place (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(kes_result_valid && kes_result.first_pass),
        .push_ready_o(first_place_ready),
        .push_data_i (kes_result),
        .pop_valid_o (first_place_valid),
        .pop_ready_i (first_place_pop),
        .pop_data_o  (first_place),
        .count_o     (first_place_count)
    );

    // Send pass-1 results straight out
    assign first_result_valid_o = chien_result_valid && chien_result.first_pass;
    assign first_result_o = chien_result;
  end else begin : g_no_first
    assign first_valid = 1'b0;
    assign first_room = 1'b0;
    assign take_first_job = 1'b0;
    assign first_job_ready_o = 1'b0;
    assign first_place_ready = 1'b1;
    assign first_place_valid = 1'b0;
    assign first_place = '0;
    assign first_place_count = '0;
    assign first_result_valid_o = 1'b0;
    assign first_result_o = '0;
  end

  dnd_fifo #(
      .DEPTH (LATER_PLACES),
      .data_t(kes_result_t)
  ) u_later_place (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(kes_result_valid && !kes_result.first_pass),
      .push_ready_o(later_place_ready),
      .push_data_i (kes_result),
      .pop_valid_o (later_place_valid),
      .pop_ready_i (later_place_pop),
      .pop_data_o  (later_place),
      .count_o     (later_place_count)
  );

  // Start a later-pass word only with a result place reserved for it
  assign result_room = int'(result_place_count) + int'(chien_later_pending_q) < RESULT_PLACES;

  assign take_first_word = first_place_valid;
  assign take_later_word = !first_place_valid && later_place_valid && result_room;
  assign chien_word_valid = take_first_word || take_later_word;
  assign chien_word = take_first_word ? first_place : later_place;
  assign first_place_pop = chien_word_ready && take_first_word;
  assign later_place_pop = chien_word_ready && take_later_word;

  dnd_chien_forney #(
      .BUILD       (BUILD),
      .kes_result_t(kes_result_t),
      .result_t    (result_t)
  ) u_chien_forney (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .word_valid_i  (chien_word_valid),
      .word_ready_o  (chien_word_ready),
      .word_i        (chien_word),
      .result_valid_o(chien_result_valid),
      .result_o      (chien_result)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chien_later_pending_q <= '0;
    end else begin
      chien_later_pending_q <= chien_later_pending_q + pending_t'(later_place_pop)
          - pending_t'(later_result_valid);
    end
  end

  assign later_result_valid = chien_result_valid && !chien_result.first_pass;

  dnd_fifo #(
      .DEPTH (RESULT_PLACES),
      .data_t(result_t)
  ) u_result_place (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(later_result_valid),
      .push_ready_o(result_place_ready),
      .push_data_i (chien_result),
      .pop_valid_o (result_valid_o),
      .pop_ready_i (result_ready_i),
      .pop_data_o  (result_o),
      .count_o     (result_place_count)
  );

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned ROW_GROUPS = (BUILD.cols + BUILD.chien_lanes - 1) / BUILD.chien_lanes;
  localparam int unsigned COL_GROUPS = (BUILD.rows + BUILD.chien_lanes - 1) / BUILD.chien_lanes;
  localparam int unsigned KES_WAIT = BUILD.col_parity > BUILD.row_parity ?
      BUILD.col_parity : BUILD.row_parity;
  localparam int unsigned CHIEN_WAIT = COL_GROUPS > ROW_GROUPS ? COL_GROUPS : ROW_GROUPS;
  localparam int unsigned FIRST_LATENCY = KES_WAIT + BUILD.row_parity + 2 + CHIEN_WAIT
      + ROW_GROUPS + 5;

  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_i && !job_ready_o |=> job_valid_i && $stable(
      job_i
  ));

  a_result_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_o && !result_ready_i |=> result_valid_o && $stable(
      result_o
  ));

  a_later_job_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_i && job_ready_o |-> !job_i.first_pass);

  a_later_place_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kes_result_valid && !kes_result.first_pass |-> later_place_ready);

  a_result_place_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      later_result_valid |-> result_place_ready);

  // Pass-1 port
  if (FIRST_PASS) begin : g_first_checks
    int unsigned first_outstanding_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        first_outstanding_q <= 0;
      end else begin
        first_outstanding_q <= first_outstanding_q
            + 32'(first_job_valid_i && first_job_ready_o) - 32'(first_result_valid_o);
      end
    end

    a_first_job_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        first_job_valid_i && !first_job_ready_o |=> first_job_valid_i && $stable(
        first_job_i
    ));

    a_first_job_class :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        first_job_valid_i && first_job_ready_o |-> first_job_i.first_pass);

    a_first_place_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        kes_result_valid && kes_result.first_pass |-> first_place_ready);

    a_kes_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        first_job_valid_i && first_room |-> ##[0:KES_WAIT-1] first_job_ready_o);

    a_chien_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        first_place_valid |-> ##[0:CHIEN_WAIT-1] first_place_pop);

    a_first_result_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        first_result_valid_o |-> first_outstanding_q != 0);

    a_first_result_in_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        first_job_valid_i && first_job_ready_o |-> ##[1:FIRST_LATENCY] first_result_valid_o);
  end else begin : g_later_checks
    a_no_first_word :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(kes_result_valid && kes_result.first_pass) && !(chien_result_valid && chien_result.first_pass));

    a_first_port_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !first_room && !first_job_ready_o && !first_result_valid_o && first_place_ready
        && first_place_count == '0 && !first_place_pop);
  end

  a_ready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !first_job_ready_o && !job_ready_o);
`endif

endmodule

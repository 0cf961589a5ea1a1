// Key-equation solver

module dnd_kes #(
    parameter dnd_pkg::build_t BUILD = dnd_pkg::BUILD_DEFAULT,
    parameter type job_t = dnd_pkg::job_t,
    parameter type kes_result_t = dnd_pkg::kes_result_t
) (
    input  logic        clk_i,
    // The assertions sample the reset synchronously, which is harmless.
    // verilator lint_off SYNCASYNCNET
    input  logic        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic        job_valid_i,
    output logic        job_ready_o,
    input  job_t        job_i,
    output logic        result_valid_o,
    output kes_result_t result_o
);

  import dnd_pkg::*;

  localparam int unsigned CELLS = MAX_PARITY;
  localparam int unsigned ITERATION_W = $clog2(MAX_PARITY);
  localparam int unsigned SUM_W = COUNT_W + 1;
  localparam logic [COUNT_W-1:0] ROW_PARITY = COUNT_W'(BUILD.row_parity);
  localparam logic [COUNT_W-1:0] COL_PARITY = COUNT_W'(BUILD.col_parity);
  localparam symbol_t ROW_LAST = SYM_W'(BUILD.cols - 1);
  localparam symbol_t COL_LAST = SYM_W'(BUILD.rows - 1);

  typedef logic [ITERATION_W-1:0] iteration_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SUM_W-1:0] sum_t;

  function automatic count_t parity_of(input cw_kind_e kind);
    return kind == CW_ROW ? ROW_PARITY : COL_PARITY;
  endfunction

  // Erasure locator exponent n-1-position
  function automatic symbol_t erasure_exponent(input cw_kind_e kind, input symbol_t position);
    return (kind == CW_ROW ? ROW_LAST : COL_LAST) - position;
  endfunction

  // Control
  logic                          running_q;
  logic                          busy_q;
  iteration_t                    iteration_q;
  logic                          accept;
  logic                          last_iteration;

  // Word being solved
  cw_kind_e                      kind_q;
  logic                          first_pass_q;
  logic                          force_fail_q;
  logic                          cut_q;
  fail_key_t                     key_q;
  logic        [    INDEX_W-1:0] index_q;
  count_t                        erasure_count_q;
  symbol_t     [ MAX_PARITY-1:0] exponents_q;
  symbol_t                       locator_q;

  // Solver array. The evaluator and its shadow are stored rotated by the iteration count, so
  // entry 0 always holds the discrepancy and the rotation is back to zero after 2t iterations.
  symbol_t                       evaluator_q        [  CELLS];
  symbol_t                       evaluator_shadow_q [  CELLS];
  symbol_t                       locator_poly_q     [CELLS+1];
  symbol_t                       locator_shadow_q   [1:CELLS];
  symbol_t                       gamma_q;
  count_t                        length_q;

  // Next state of the array
  count_t                        two_t;
  logic                          erasure_step;
  logic                          swap;
  symbol_t                       discrepancy;
  symbol_t                       multiplier;
  logic        [ITERATION_W-1:0] zero_cell;
  symbol_t                       evaluator_next_cell[  CELLS];
  symbol_t                       evaluator_d        [  CELLS];
  symbol_t                       evaluator_shadow_d [  CELLS];
  symbol_t                       locator_poly_d     [CELLS+1];
  symbol_t                       locator_shadow_d   [1:CELLS];
  count_t                        length_d;

  // Result
  logic                          result_valid_q;
  kes_result_t                   result_q;

  assign job_ready_o = running_q && (!busy_q || last_iteration);
  assign accept = job_valid_i && job_ready_o;

  assign two_t = parity_of(kind_q);
  assign last_iteration = busy_q && {1'b0, iteration_q} == two_t - 1'b1;
  assign erasure_step = {1'b0, iteration_q} < erasure_count_q;
  assign discrepancy = evaluator_q[0];
  assign multiplier = erasure_step ? locator_q : discrepancy;
  assign swap = !erasure_step && discrepancy != '0
      && sum_t'({length_q, 1'b0}) <= sum_t'(iteration_q) + sum_t'(erasure_count_q);

  // Clear the shadow entry that would wrap past x^(2t-1)
  always_comb begin
    if ({1'b0, iteration_q} + count_t'(2) <= two_t) begin
      zero_cell = ITERATION_W'(two_t - count_t'(2) - {1'b0, iteration_q});
    end else begin
      zero_cell = ITERATION_W'(two_t - 1'b1);
    end
  end

  // Update the evaluator cells
  always_comb begin
    for (int entry = 0; entry < CELLS; entry++) begin
      if (count_t'(entry + 1) == two_t) begin
        evaluator_next_cell[entry] = evaluator_q[0];
      end else if (entry + 1 < CELLS) begin
        evaluator_next_cell[entry] = evaluator_q[entry+1];
      end else begin
        evaluator_next_cell[entry] = '0;
      end
    end

    for (int entry = 0; entry < CELLS; entry++) begin
      evaluator_d[entry] = gf_mul(gamma_q, evaluator_next_cell[entry]) ^
          gf_mul(multiplier, evaluator_shadow_q[entry]);
      if (ITERATION_W'(entry) == zero_cell) begin
        evaluator_shadow_d[entry] = '0;
      end else if (erasure_step) begin
        evaluator_shadow_d[entry] = evaluator_d[entry];
      end else if (swap) begin
        evaluator_shadow_d[entry] = evaluator_next_cell[entry];
      end else begin
        evaluator_shadow_d[entry] = evaluator_shadow_q[entry];
      end
    end
  end

  // Update the locator cells
  always_comb begin
    locator_poly_d[0] = gf_mul(gamma_q, locator_poly_q[0]);
    for (int entry = 1; entry <= CELLS; entry++) begin
      locator_poly_d[entry] = gf_mul(gamma_q, locator_poly_q[entry]) ^
          gf_mul(multiplier, locator_shadow_q[entry]);
    end

    locator_shadow_d[1] = erasure_step ? locator_poly_d[0] : swap ? locator_poly_q[0] : '0;
    for (int entry = 2; entry <= CELLS; entry++) begin
      if (erasure_step) begin
        locator_shadow_d[entry] = locator_poly_d[entry-1];
      end else if (swap) begin
        locator_shadow_d[entry] = locator_poly_q[entry-1];
      end else begin
        locator_shadow_d[entry] = locator_shadow_q[entry-1];
      end
    end
  end

  // Apply the length rule, offset by the erasures
  assign length_d = swap ? count_t'(sum_t'(iteration_q) + 1'b1 + sum_t'(erasure_count_q)
      - sum_t'(length_q)) : length_q;

  // Sequence the iterations
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q      <= 1'b0;
      busy_q         <= 1'b0;
      iteration_q    <= '0;
      result_valid_q <= 1'b0;
    end else begin
      running_q      <= 1'b1;
      result_valid_q <= last_iteration;
      if (accept) begin
        busy_q      <= 1'b1;
        iteration_q <= '0;
      end else if (last_iteration) begin
        busy_q <= 1'b0;
      end else if (busy_q) begin
        iteration_q <= iteration_q + 1'b1;
      end
    end
  end

  // Tabulate the first locator by position
  typedef logic [MAX_DIM-1:0][SYM_W-1:0] locators_t;

  function automatic locators_t locators_of(input symbol_t last);
    locators_t locators;
    for (int position = 0; position < MAX_DIM; position++) begin
      locators[position] = gf_exp(last - symbol_t'(position));
    end
    return locators;
  endfunction

  localparam locators_t ROW_LOCATORS = locators_of(ROW_LAST);
  localparam locators_t COL_LOCATORS = locators_of(COL_LAST);

  function automatic symbol_t first_locator(input cw_kind_e kind, input symbol_t position);
    return kind == CW_ROW ? ROW_LOCATORS[position] : COL_LOCATORS[position];
  endfunction

  // Load a job or run one iteration
  always_ff @(posedge clk_i) begin
    if (accept) begin
      kind_q          <= job_i.kind;
      first_pass_q    <= job_i.first_pass;
      force_fail_q    <= job_i.force_fail;
      cut_q           <= job_i.cut;
      key_q           <= job_i.key;
      index_q         <= job_i.index;
      erasure_count_q <= job_i.erasure_count;
      locator_q       <= first_locator(job_i.kind, job_i.erasure_pos[0]);
      gamma_q         <= 8'h01;
      length_q        <= job_i.erasure_count;
      // Turn the positions into exponents here, so that an iteration only looks up the antilog
      // table on a register. A subtraction in front of that lookup limits the clock.
      for (int erasure = 0; erasure < MAX_PARITY; erasure++) begin
        exponents_q[erasure] <= erasure_exponent(job_i.kind, job_i.erasure_pos[erasure]);
      end
      for (int entry = 0; entry < CELLS; entry++) begin
        evaluator_q[entry] <= count_t'(entry) < parity_of(job_i.kind) ? job_i.syndrome[entry] : '0;
        evaluator_shadow_q[entry] <= count_t'(entry + 1) < parity_of(
            job_i.kind
        ) ? job_i.syndrome[entry] : '0;
      end
      for (int entry = 0; entry <= CELLS; entry++) begin
        locator_poly_q[entry] <= entry == 0 ? 8'h01 : '0;
      end
      for (int entry = 1; entry <= CELLS; entry++) begin
        locator_shadow_q[entry] <= entry == 1 ? 8'h01 : '0;
      end
    end else if (busy_q) begin
      exponents_q        <= exponents_q >> SYM_W;
      locator_q          <= gf_exp(exponents_q[1]);
      gamma_q            <= swap ? discrepancy : gamma_q;
      length_q           <= length_d;
      evaluator_q        <= evaluator_d;
      evaluator_shadow_q <= evaluator_shadow_d;
      locator_poly_q     <= locator_poly_d;
      locator_shadow_q   <= locator_shadow_d;
    end
  end

  // Capture the solved word
  always_ff @(posedge clk_i) begin
    if (last_iteration) begin
      result_q.kind          <= kind_q;
      result_q.first_pass    <= first_pass_q;
      result_q.force_fail    <= force_fail_q;
      result_q.cut           <= cut_q;
      result_q.key           <= key_q;
      result_q.index         <= index_q;
      result_q.erasure_count <= erasure_count_q;
      result_q.reg_length    <= length_d;
      for (int entry = 0; entry <= CELLS; entry++) begin
        result_q.lambda[entry] <= locator_poly_d[entry];
      end
      for (int entry = 0; entry < CELLS; entry++) begin
        result_q.omega[entry] <= evaluator_d[entry];
      end
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_o = result_q;

  // Assertions
`ifndef SYNTHESIS
  function automatic count_t degree_of(input logic [MAX_PARITY:0][SYM_W-1:0] poly);
    count_t degree;
    degree = '0;
    for (int term = 0; term <= MAX_PARITY; term++) begin
      if (poly[term] != '0) begin
        degree = count_t'(term);
      end
    end
    return degree;
  endfunction

  function automatic logic positions_inside(input cw_kind_e kind, input count_t count,
                                            input positions_t positions);
    for (int erasure = 0; erasure < MAX_PARITY; erasure++) begin
      if (count_t'(erasure) < count
          && positions[erasure] > (kind == CW_ROW ? ROW_LAST : COL_LAST)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  initial begin
    assert (BUILD.row_parity % 2 == 0 && BUILD.col_parity % 2 == 0)
    else $fatal(1, "parity counts must be even");
    assert (BUILD.row_parity >= 2 && BUILD.row_parity <= MAX_PARITY
            && BUILD.col_parity >= 2 && BUILD.col_parity <= MAX_PARITY)
    else $fatal(1, "parity counts must lie between 2 and MAX_PARITY");
    assert (BUILD.rows <= MAX_DIM - 1 && BUILD.cols <= MAX_DIM - 1)
    else $fatal(1, "codewords are limited to 255 symbols");
  end

  a_erasures_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> job_i.erasure_count <= parity_of(
      job_i.kind
  ));

  a_erasures_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> positions_inside(
      job_i.kind, job_i.erasure_count, job_i.erasure_pos
  ));

  a_iteration_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> {1'b0, iteration_q} < two_t);

  a_row_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && job_i.kind == CW_ROW |-> ##(BUILD.row_parity + 1) result_valid_o);

  a_col_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && job_i.kind == CW_COL |-> ##(BUILD.col_parity + 1) result_valid_o);

  a_row_period :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && job_i.kind == CW_ROW |=> !job_ready_o [* BUILD.row_parity - 1] ##1 job_ready_o);

  a_col_period :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && job_i.kind == CW_COL |=> !job_ready_o [* BUILD.col_parity - 1] ##1 job_ready_o);

  a_ready_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running_q && !busy_q |-> job_ready_o);

  a_gamma_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> gamma_q != '0);

  a_length_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_o |-> result_o.reg_length <= parity_of(
      result_o.kind
  ));

  a_locator_degree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_o |-> degree_of(
      result_o.lambda
  ) <= result_o.reg_length);

  a_ready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !job_ready_o);
`endif

endmodule

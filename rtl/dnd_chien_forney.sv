// Chien search and Forney error values

module dnd_chien_forney #(
    parameter dnd_pkg::build_t BUILD = dnd_pkg::BUILD_DEFAULT,
    parameter type kes_result_t = dnd_pkg::kes_result_t,
    parameter type result_t = dnd_pkg::result_t
) (
    input  logic        clk_i,
    // The assertions sample the reset synchronously, which is harmless.
    // verilator lint_off SYNCASYNCNET
    input  logic        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic        word_valid_i,
    output logic        word_ready_o,
    input  kes_result_t word_i,
    output logic        result_valid_o,
    output result_t     result_o
);

  import dnd_pkg::*;

  localparam int unsigned LANES = BUILD.chien_lanes;
  localparam int unsigned LAMBDA_TERMS = MAX_PARITY + 1;
  localparam int unsigned OMEGA_TERMS = MAX_PARITY;
  localparam int unsigned ROW_GROUPS = (BUILD.cols + LANES - 1) / LANES;
  localparam int unsigned COL_GROUPS = (BUILD.rows + LANES - 1) / LANES;
  localparam int unsigned GROUP_W = $clog2(COL_GROUPS > ROW_GROUPS ? COL_GROUPS : ROW_GROUPS);
  localparam int unsigned RANK_W = $clog2(LANES + 1);
  localparam int unsigned SUM_W = COUNT_W + 1;

  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [RANK_W-1:0] rank_t;
  typedef symbol_t [LAMBDA_TERMS-1:0] factors_t;

  // Lane p of group g tests position g*LANES + p, whose inverse locator is alpha^(position-(n-1))
  function automatic factors_t start_factors(input int unsigned length);
    factors_t factors;
    for (int term = 0; term < LAMBDA_TERMS; term++) begin
      factors[term] = gf_pow_alpha((term * (255 - (length - 1) % 255)) % 255);
    end
    return factors;
  endfunction

  localparam factors_t ROW_START = start_factors(BUILD.cols);
  localparam factors_t COL_START = start_factors(BUILD.rows);
  localparam count_t ROW_PARITY = COUNT_W'(BUILD.row_parity);
  localparam count_t COL_PARITY = COUNT_W'(BUILD.col_parity);
  localparam group_t ROW_LAST_GROUP = GROUP_W'(ROW_GROUPS - 1);
  localparam group_t COL_LAST_GROUP = GROUP_W'(COL_GROUPS - 1);
  localparam rank_t ROW_LAST_LANES = RANK_W'(BUILD.cols - (ROW_GROUPS - 1) * LANES);
  localparam rank_t COL_LAST_LANES = RANK_W'(BUILD.rows - (COL_GROUPS - 1) * LANES);

  function automatic count_t parity_of(input cw_kind_e kind);
    return kind == CW_ROW ? ROW_PARITY : COL_PARITY;
  endfunction

  // Word context carried down the pipeline
  typedef struct packed {
    cw_kind_e           kind;
    logic               first_pass;
    logic               force_fail;
    logic               cut;
    fail_key_t          key;
    logic [INDEX_W-1:0] index;
    count_t             erasure_count;
    count_t             reg_length;
    count_t             degree;
  } context_t;

  typedef struct packed {
    logic               first;
    logic               last;
    logic [INDEX_W-1:0] base;
    context_t           word;
  } group_info_t;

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

  // Scan state
  logic                      running_q;
  logic                      busy_q;
  group_t                    group_q;
  logic        [INDEX_W-1:0] base_q;
  context_t                  context_q;
  symbol_t                   lambda_q       [LAMBDA_TERMS];
  symbol_t                   omega_q        [ OMEGA_TERMS];
  group_t                    last_group;
  logic                      final_group;
  logic                      accept;

  // Lane pipeline
  logic                      eval_valid_q;
  group_info_t               eval_info_q;
  symbol_t                   even_q         [       LANES];
  symbol_t                   odd_q          [       LANES];
  symbol_t                   omega_value_q  [       LANES];
  logic        [  LANES-1:0] lane_valid_q;

  logic                      invert_valid_q;
  group_info_t               invert_info_q;
  logic        [  LANES-1:0] root_q;
  symbol_t                   inverse_q      [       LANES];
  symbol_t                   omega_pass_q   [       LANES];

  logic                      value_valid_q;
  group_info_t               value_info_q;
  logic        [  LANES-1:0] value_root_q;
  symbol_t                   value_q        [       LANES];
  rank_t                     rank_q         [       LANES];
  rank_t                     group_roots_q;

  // Fix list
  logic                      collect_done_q;
  context_t                  collect_word_q;
  count_t                    root_count_q;
  positions_t                fix_pos_q;
  syndromes_t                fix_value_q;

  logic                      result_valid_q;
  result_t                   result_q;

  assign last_group = context_q.kind == CW_ROW ? ROW_LAST_GROUP : COL_LAST_GROUP;
  assign final_group = busy_q && group_q == last_group;
  assign word_ready_o = running_q && (!busy_q || final_group);
  assign accept = word_valid_i && word_ready_o;

  // Step through the groups
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      busy_q    <= 1'b0;
      group_q   <= '0;
    end else begin
      running_q <= 1'b1;
      if (accept) begin
        busy_q  <= 1'b1;
        group_q <= '0;
      end else if (final_group) begin
        busy_q <= 1'b0;
      end else if (busy_q) begin
        group_q <= group_q + 1'b1;
      end
    end
  end

  // Load a word scaled to position 0, then step the terms by alpha^(j*LANES)
  always_ff @(posedge clk_i) begin
    if (accept) begin
      base_q                  <= '0;
      context_q.kind          <= word_i.kind;
      context_q.first_pass    <= word_i.first_pass;
      context_q.force_fail    <= word_i.force_fail;
      context_q.cut           <= word_i.cut;
      context_q.key           <= word_i.key;
      context_q.index         <= word_i.index;
      context_q.erasure_count <= word_i.erasure_count;
      context_q.reg_length    <= word_i.reg_length;
      context_q.degree        <= degree_of(word_i.lambda);
      for (int term = 0; term < LAMBDA_TERMS; term++) begin
        lambda_q[term] <=
            gf_mul(word_i.lambda[term], word_i.kind == CW_ROW ? ROW_START[term] : COL_START[term]);
      end
      for (int term = 0; term < OMEGA_TERMS; term++) begin
        omega_q[term] <=
            gf_mul(word_i.omega[term], word_i.kind == CW_ROW ? ROW_START[term] : COL_START[term]);
      end
    end else if (busy_q) begin
      base_q <= base_q + INDEX_W'(LANES);
      for (int term = 0; term < LAMBDA_TERMS; term++) begin
        lambda_q[term] <= gf_mul(lambda_q[term], gf_pow_alpha(term * LANES));
      end
      for (int term = 0; term < OMEGA_TERMS; term++) begin
        omega_q[term] <= gf_mul(omega_q[term], gf_pow_alpha(term * LANES));
      end
    end
  end

  // Evaluate both polynomials in every lane
  symbol_t             even_d       [LANES];
  symbol_t             odd_d        [LANES];
  symbol_t             omega_value_d[LANES];
  logic    [LANES-1:0] lane_valid_d;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      even_d[lane] = '0;
      odd_d[lane] = '0;
      omega_value_d[lane] = '0;
      for (int term = 0; term < LAMBDA_TERMS; term++) begin
        if (term % 2 == 0) begin
          even_d[lane] ^= gf_mul(lambda_q[term], gf_pow_alpha(term * lane));
        end else begin
          odd_d[lane] ^= gf_mul(lambda_q[term], gf_pow_alpha(term * lane));
        end
      end
      for (int term = 0; term < OMEGA_TERMS; term++) begin
        omega_value_d[lane] ^= gf_mul(omega_q[term], gf_pow_alpha(term * lane));
      end
      lane_valid_d[lane] = !final_group
          || RANK_W'(lane) < (context_q.kind == CW_ROW ? ROW_LAST_LANES : COL_LAST_LANES);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_valid_q   <= 1'b0;
      invert_valid_q <= 1'b0;
      value_valid_q  <= 1'b0;
      collect_done_q <= 1'b0;
      result_valid_q <= 1'b0;
    end else begin
      eval_valid_q   <= busy_q;
      invert_valid_q <= eval_valid_q;
      value_valid_q  <= invert_valid_q;
      collect_done_q <= value_valid_q && value_info_q.last;
      result_valid_q <= collect_done_q;
    end
  end

  always_ff @(posedge clk_i) begin
    eval_info_q.first <= group_q == '0;
    eval_info_q.last  <= final_group;
    eval_info_q.base  <= base_q;
    eval_info_q.word  <= context_q;
    even_q            <= even_d;
    odd_q             <= odd_d;
    omega_value_q     <= omega_value_d;
    lane_valid_q      <= lane_valid_d;
  end

  // Find roots and invert the odd part, which is X times the derivative
  always_ff @(posedge clk_i) begin
    invert_info_q.first <= eval_info_q.first;
    invert_info_q.last  <= eval_info_q.last;
    invert_info_q.base  <= eval_info_q.base;
    invert_info_q.word  <= eval_info_q.word;
    for (int lane = 0; lane < LANES; lane++) begin
      root_q[lane]       <= lane_valid_q[lane] && (even_q[lane] ^ odd_q[lane]) == '0;
      inverse_q[lane]    <= gf_inv(odd_q[lane]);
      omega_pass_q[lane] <= omega_value_q[lane];
    end
  end

  // Form the error values and rank the roots within the group
  rank_t rank_d[LANES];
  rank_t group_roots_d;

  always_comb begin
    group_roots_d = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      rank_d[lane] = group_roots_d;
      group_roots_d += RANK_W'(root_q[lane]);
    end
  end

  always_ff @(posedge clk_i) begin
    value_info_q.first <= invert_info_q.first;
    value_info_q.last  <= invert_info_q.last;
    value_info_q.base  <= invert_info_q.base;
    value_info_q.word  <= invert_info_q.word;
    value_root_q       <= root_q;
    group_roots_q      <= group_roots_d;
    for (int lane = 0; lane < LANES; lane++) begin
      value_q[lane] <= gf_mul(omega_pass_q[lane], inverse_q[lane]);
      rank_q[lane]  <= rank_d[lane];
    end
  end

  // Append the group's roots to the fix list in position order
  count_t count_base;
  logic slot_hit[MAX_PARITY][LANES];

  assign count_base = value_info_q.first ? '0 : root_count_q;

  always_comb begin
    for (int slot = 0; slot < MAX_PARITY; slot++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        slot_hit[slot][lane] = value_root_q[lane]
            && sum_t'(count_base) + sum_t'(rank_q[lane]) == sum_t'(slot);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (value_valid_q) begin
      root_count_q <= count_base + count_t'(group_roots_q);
      for (int slot = 0; slot < MAX_PARITY; slot++) begin
        if (value_info_q.first) begin
          fix_pos_q[slot]   <= '0;
          fix_value_q[slot] <= '0;
        end
        for (int lane = 0; lane < LANES; lane++) begin
          if (slot_hit[slot][lane]) begin
            fix_pos_q[slot]   <= value_info_q.base + INDEX_W'(lane);
            fix_value_q[slot] <= value_q[lane];
          end
        end
      end
    end
    if (value_valid_q && value_info_q.last) begin
      collect_word_q <= value_info_q.word;
    end
  end

  // Accept only if the root count and locator degree match the register length
  // A word with a cut erasure list keeps two more parity symbols out of the correction, because with
  // only two left free a word with two errors among the suspects left out is mostly miscorrected. The
  // demand side is one bit wider than sum_t, so 2 * 31 + 2 cannot wrap.
  typedef logic [SUM_W:0] margin_t;

  logic accept_word;

  assign accept_word = !collect_word_q.force_fail
      && collect_word_q.degree == collect_word_q.reg_length
      && root_count_q == collect_word_q.reg_length
      && margin_t'({collect_word_q.reg_length, 1'b0}) + margin_t'(collect_word_q.cut ? 2 : 0)
          <= margin_t'(collect_word_q.erasure_count) + margin_t'(parity_of(
      collect_word_q.kind
  ));

  always_ff @(posedge clk_i) begin
    if (collect_done_q) begin
      result_q.kind <= collect_word_q.kind;
      result_q.first_pass <= collect_word_q.first_pass;
      result_q.force_fail <= collect_word_q.force_fail;
      result_q.key <= collect_word_q.key;
      result_q.index <= collect_word_q.index;
      result_q.accept <= accept_word;
      result_q.erasure_count <= collect_word_q.erasure_count;
      result_q.error_count   <= accept_word ?
          collect_word_q.reg_length - collect_word_q.erasure_count : '0;
      result_q.fix_count <= accept_word ? root_count_q : '0;
      result_q.fix_pos <= accept_word ? fix_pos_q : '0;
      result_q.fix_value <= accept_word ? fix_value_q : '0;
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_o = result_q;

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (LANES >= 1 && LANES <= MAX_PARITY)
    else $fatal(1, "chien_lanes must lie between 1 and MAX_PARITY");
    assert (BUILD.rows <= MAX_DIM - 1 && BUILD.cols <= MAX_DIM - 1)
    else $fatal(1, "codewords are limited to 255 symbols");
  end

  a_group_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> group_q <= last_group);

  a_row_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && word_i.kind == CW_ROW |=> !word_ready_o [* ROW_GROUPS - 1] ##1 word_ready_o);

  a_col_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && word_i.kind == CW_COL |=> !word_ready_o [* COL_GROUPS - 1] ##1 word_ready_o);

  a_ready_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running_q && !busy_q |-> word_ready_o);

  a_root_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      collect_done_q |-> root_count_q <= collect_word_q.degree);

  a_capacity :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_o && result_o.accept |->
      2 * int'(result_o.error_count) + int'(result_o.erasure_count)
          <= int'(parity_of(
      result_o.kind
  )));

  a_rejected_word_is_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_o && !result_o.accept |->
      result_o.fix_count == '0 && result_o.fix_pos == '0 && result_o.fix_value == '0
          && result_o.error_count == '0);

  a_forced_fail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_o && result_o.force_fail |-> !result_o.accept);

  a_ready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !word_ready_o);
`endif

endmodule

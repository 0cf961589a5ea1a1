// Ingest row syndromes and erasure candidates

module dnd_ingest_row_syndrome #(
    parameter dnd_pkg::build_t BUILD = dnd_pkg::BUILD_DEFAULT,
    parameter type placed_byte_t = dnd_ingest_pkg::placed_byte_t,
    parameter type row_end_t = dnd_ingest_pkg::row_end_t,
    parameter type row_event_t = dnd_ingest_pkg::row_event_t,
    parameter type syndromes_t = dnd_pkg::syndromes_t,
    parameter type row_info_t = dnd_pkg::row_info_t,
    parameter type rank_t = dnd_ingest_pkg::rank_t
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   placed_valid_i,
    // The row travels with the row ends instead.
    // verilator lint_off UNUSEDSIGNAL
    input  placed_byte_t                           placed_i,
    // verilator lint_on UNUSEDSIGNAL
    input  rank_t        [dnd_pkg::BANK_COUNT-1:0] cutoff_i,
    input  logic                                   before_valid_i,
    input  row_end_t                               before_i,
    input  logic                                   after_valid_i,
    input  row_end_t                               after_i,
    output logic                                   event_valid_o,
    output row_event_t                             event_o
);

  localparam int unsigned COLS = BUILD.cols;
  localparam int unsigned PARITY = BUILD.row_parity;
  localparam int unsigned LANES = dnd_pkg::MAX_PARITY;
  localparam int unsigned SYM_W = dnd_pkg::SYM_W;
  localparam int unsigned COUNT_W = dnd_pkg::COUNT_W;
  localparam int unsigned INDEX_W = dnd_pkg::INDEX_W;
  localparam int unsigned RANK_W = dnd_pkg::BYTE_RANK_W;
  localparam int unsigned SCORE_W = dnd_pkg::SCORE_W;
  localparam int unsigned LIST_COUNT_W = $clog2(PARITY + 1);
  localparam int unsigned SCORE_MAX = dnd_pkg::MAX_RANK * COLS;

  typedef logic [LANES-1:0][SYM_W-1:0] lanes_t;

  // Weight of column 0 is alpha^(j*(COLS-1)); each column steps by alpha^-j
  function automatic lanes_t first_weights();
    lanes_t weights = '0;
    for (int lane = 0; lane < int'(PARITY); lane++) begin
      weights[lane] = dnd_pkg::gf_pow_alpha(lane * (COLS - 1));
    end
    return weights;
  endfunction

  function automatic lanes_t step_weights();
    lanes_t weights = '0;
    for (int lane = 0; lane < int'(PARITY); lane++) begin
      weights[lane] = dnd_pkg::gf_pow_alpha(255 - lane);
    end
    return weights;
  endfunction

  localparam lanes_t FIRST_WEIGHT = first_weights();
  localparam lanes_t STEP_WEIGHT = step_weights();

  logic                                       row_start;
  lanes_t                                     weight;
  lanes_t                                     weight_next_q;
  lanes_t                                     product;
  syndromes_t                                 syndrome_q;
  syndromes_t                                 syndrome_d;
  row_info_t                                  info_q;
  row_info_t                                  info_d;

  rank_t                                      cutoff;
  logic                                       candidate;
  logic       [      PARITY-1:0][ RANK_W-1:0] list_rank;
  logic       [      PARITY-1:0][INDEX_W-1:0] list_col;
  logic       [LIST_COUNT_W-1:0]              list_count;
  logic                                       list_overflow;
  logic       [      PARITY-1:0][INDEX_W-1:0] list_col_next;
  logic       [LIST_COUNT_W-1:0]              list_count_next;
  logic                                       list_overflow_next;
  logic       [     SCORE_W-1:0]              score_q;
  logic       [     SCORE_W-1:0]              score_d;

  row_event_t                                 before_event;
  row_event_t                                 after_event;

  assign row_start = placed_valid_i && placed_i.col == '0;

  // Weight the byte by its column
  always_comb begin
    weight = row_start ? FIRST_WEIGHT : weight_next_q;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      product[lane] = lane < int'(PARITY) ? dnd_pkg::gf_mul(placed_i.data, weight[lane]) : '0;
    end
  end

  // Accumulate the syndromes of the open row
  always_comb begin
    syndrome_d = syndrome_q;
    if (placed_valid_i) begin
      if (row_start) begin
        syndrome_d = '0;
      end
      syndrome_d = syndrome_d ^ syndromes_t'(product);
    end
  end

  // Compare the byte with the cutoff of its block
  always_comb begin
    cutoff = '0;
    for (int bank = 0; bank < dnd_pkg::BANK_COUNT; bank++) begin
      if (placed_i.bank == dnd_pkg::BANK_W'(bank)) cutoff = cutoff_i[bank];
    end
  end

  assign candidate = placed_valid_i && placed_i.rank <= cutoff;

  // Keep the lowest-ranked candidates, ties to the lower column
  dnd_ranked_list #(
      .DEPTH  (PARITY),
      .KEY_W  (RANK_W),
      .VALUE_W(INDEX_W)
  ) u_candidates (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (row_start),
      .insert_i       (candidate),
      .key_i          (placed_i.rank),
      .value_i        (placed_i.col),
      .key_o          (list_rank),
      .value_o        (list_col),
      .count_o        (list_count),
      .overflow_o     (list_overflow),
      // The row info keeps the columns alone.
      // verilator lint_off PINCONNECTEMPTY
      .key_next_o     (),
      // verilator lint_on PINCONNECTEMPTY
      .value_next_o   (list_col_next),
      .count_next_o   (list_count_next),
      .overflow_next_o(list_overflow_next)
  );

  // Add the byte to the row score
  always_comb begin
    score_d = score_q;
    if (placed_valid_i) begin
      score_d = (row_start ? '0 : score_q) + SCORE_W'(dnd_pkg::MAX_RANK) - SCORE_W'(placed_i.rank);
    end
  end

  // Row info before and after this byte
  always_comb begin
    info_q            = '0;
    info_q.score      = score_q;
    info_q.overflow   = list_overflow;
    info_q.flag_count = COUNT_W'(list_count);
    info_d            = '0;
    info_d.score      = score_d;
    info_d.overflow   = list_overflow_next;
    info_d.flag_count = COUNT_W'(list_count_next);
    for (int entry = 0; entry < int'(PARITY); entry++) begin
      info_q.flag_pos[entry] = list_col[entry];
      info_d.flag_pos[entry] = list_col_next[entry];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_next_q <= '0;
      syndrome_q    <= '0;
      score_q       <= '0;
    end else if (placed_valid_i) begin
      for (int lane = 0; lane < int'(LANES); lane++) begin
        weight_next_q[lane] <= dnd_pkg::gf_mul(weight[lane], STEP_WEIGHT[lane]);
      end
      syndrome_q <= syndrome_d;
      score_q    <= score_d;
    end
  end

  // A row ended by a mark excludes this byte, a row ended by tlast includes it
  assign before_event = '{frame: before_i, syndrome: syndrome_q, info: info_q};
  assign after_event  = '{frame: after_i, syndrome: syndrome_d, info: info_d};

  // Issue the row end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_o <= 1'b0;
      event_o       <= '0;
    end else begin
      event_valid_o <= before_valid_i || after_valid_i;
      if (before_valid_i) begin
        event_o <= before_event;
      end else if (after_valid_i) begin
        event_o <= after_event;
      end
    end
  end

  // Assertions
  a_one_row_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(before_valid_i && after_valid_i));
  a_flags_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(info_q.flag_count) <= PARITY);
  a_overflow_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      list_overflow |-> int'(list_count) == PARITY);
  a_score_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(score_q) <= SCORE_MAX);
  a_cutoff_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      placed_valid_i |-> int'(cutoff) <= dnd_pkg::MAX_RANK);

  // Candidates in rank order, ties to the lower column, and zero past the count
  for (genvar entry = 0; entry < PARITY; entry++) begin : g_list_checks
    if (entry + 1 < PARITY) begin : g_order
      a_list_in_order :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          entry + 1 < int'(list_count) |->
          {list_rank[entry], list_col[entry]} < {list_rank[entry+1], list_col[entry+1]});
    end
    a_list_zero_past_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        entry >= int'(list_count) |-> list_rank[entry] == '0 && list_col[entry] == '0);
  end
  a_before_not_placed_mid_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      before_valid_i && placed_valid_i |-> row_start);

endmodule

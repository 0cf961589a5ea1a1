// Ingest block tallies and failure list

module dnd_ingest_tally #(
    parameter dnd_pkg::build_t BUILD = dnd_pkg::BUILD_DEFAULT,
    parameter int unsigned DEPTH = 4,
    parameter type row_outcome_t = dnd_ingest_pkg::row_outcome_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic bind_i,
    input logic [dnd_pkg::BANK_W-1:0] bind_bank_i,
    // Row ends
    input logic row_valid_i,
    input logic [dnd_pkg::BANK_W-1:0] row_bank_i,
    input logic [dnd_pkg::INDEX_W:0] row_first_errors_i,
    input logic [dnd_pkg::COUNT_W-1:0] row_erasures_i,
    input logic row_lost_i,
    input logic row_last_i,
    input logic [dnd_pkg::INDEX_W:0] row_received_i,
    input logic symbols_valid_i,
    input logic [dnd_pkg::BANK_W-1:0] symbols_bank_i,
    input logic [dnd_pkg::COUNT_W-1:0] symbols_i,
    input logic over_length_i,
    input logic [dnd_pkg::BANK_W-1:0] over_length_bank_i,
    // Row outcomes in row order
    input logic outcome_valid_i,
    input row_outcome_t outcome_i,
    // Per bank
    output logic [dnd_pkg::BANK_COUNT-1:0][dnd_pkg::STAT_W-1:0] first_errors_o,
    output logic [dnd_pkg::BANK_COUNT-1:0][dnd_pkg::STAT_W-1:0] symbols_o,
    output logic [dnd_pkg::BANK_COUNT-1:0][dnd_pkg::STAT_W-1:0] erasures_o,
    output logic [dnd_pkg::BANK_COUNT-1:0] lost_rows_o,
    output logic [dnd_pkg::BANK_COUNT-1:0] over_length_o,
    output logic [dnd_pkg::BANK_COUNT-1:0][dnd_pkg::INDEX_W:0] rows_received_o,
    output logic [dnd_pkg::BANK_COUNT-1:0][dnd_pkg::INDEX_W:0] fail_count_o,
    output logic [dnd_pkg::BANK_COUNT-1:0][dnd_pkg::MAX_PARITY-1:0][dnd_pkg::INDEX_W-1:0] fail_rows_o,
    output logic [dnd_pkg::BANK_COUNT-1:0] busy_o
);

  localparam int unsigned INDEX_W = dnd_pkg::INDEX_W;
  localparam int unsigned STAT_W = dnd_pkg::STAT_W;
  localparam int unsigned LIST = BUILD.col_parity;
  localparam int unsigned KEY_W = $bits(dnd_pkg::fail_key_t);
  localparam int unsigned LIST_COUNT_W = $clog2(LIST + 1);
  localparam int unsigned COUNT_W = dnd_ingest_pkg::COUNT_ROW_W;
  localparam int unsigned OUTCOME_COUNT_W = $clog2(DEPTH + 1);

  logic                                                                           push_ready;
  logic                                                                           head_valid;
  row_outcome_t                                                                   head;
  logic                                                                           head_pop;
  logic                                                                           walking_q;
  logic               [            COUNT_W-1:0]                                   walk_row_q;
  logic               [            COUNT_W-1:0]                                   walk_left_q;
  logic                                                                           list_full;
  logic                                                                           append;
  logic               [            INDEX_W-1:0]                                   append_row;
  logic               [            COUNT_W-1:0]                                   count_add;
  logic               [dnd_pkg::BANK_COUNT-1:0][OUTCOME_COUNT_W-1:0]              outcomes_q;
  logic                                                                           append_lost;
  dnd_pkg::fail_key_t                                                             append_key;
  logic               [dnd_pkg::BANK_COUNT-1:0]                                   list_clear;
  logic               [dnd_pkg::BANK_COUNT-1:0]                                   list_insert;
  logic               [dnd_pkg::BANK_COUNT-1:0][           LIST-1:0][  KEY_W-1:0] list_key;
  logic               [dnd_pkg::BANK_COUNT-1:0][           LIST-1:0][INDEX_W-1:0] list_row;
  logic               [dnd_pkg::BANK_COUNT-1:0][   LIST_COUNT_W-1:0]              list_count;
  logic               [dnd_pkg::BANK_COUNT-1:0]                                   list_lost_only;

  dnd_fifo #(
      .DEPTH (DEPTH),
      .data_t(row_outcome_t)
  ) u_outcomes (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(outcome_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (outcome_i),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (head),
      // The fill level is not needed, the push assertion guards the depth.
      // verilator lint_off PINCONNECTEMPTY
      .count_o     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // List a failed row, then its skipped rows one per cycle until the list holds only lost rows
  // Skipped and missing rows come in row order behind every lost row already listed, so once the
  // list is full of lost rows no later one can enter it and the rest are only counted.
  always_comb begin
    list_full = 1'b0;
    for (int bank = 0; bank < dnd_pkg::BANK_COUNT; bank++) begin
      list_full |= head.bank == dnd_pkg::BANK_W'(bank) && list_lost_only[bank];
    end
  end

  always_comb begin
    append      = 1'b0;
    append_row  = head.row;
    append_lost = 1'b1;
    count_add   = '0;
    head_pop    = 1'b0;
    if (head_valid && !walking_q) begin
      append      = head.failed;
      append_lost = head.lost;
      count_add   = COUNT_W'(head.failed);
      head_pop    = head.skip == '0;
    end else if (head_valid && list_full) begin
      count_add = walk_left_q;
      head_pop  = 1'b1;
    end else if (head_valid) begin
      append     = 1'b1;
      append_row = INDEX_W'(walk_row_q);
      count_add  = COUNT_W'(1);
      head_pop   = walk_left_q == COUNT_W'(1);
    end
  end

  // Rank lost rows first by row, then intact rows by higher score
  assign append_key = '{lost: append_lost, score: append_lost ? '0 : head.score};

  // Register the insertion and the count step
  // The outcome FIFO's read mux and the key select leave no time for the list compare in the same
  // cycle, so both land one cycle later. The bank stays busy until they have landed.
  logic               [dnd_pkg::BANK_COUNT-1:0] insert_q;
  dnd_pkg::fail_key_t                           insert_key_q;
  logic               [            INDEX_W-1:0] insert_row_q;
  logic               [dnd_pkg::BANK_COUNT-1:0] step_q;
  logic               [            COUNT_W-1:0] step_add_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insert_q     <= '0;
      insert_key_q <= '0;
      insert_row_q <= '0;
      step_q       <= '0;
      step_add_q   <= '0;
    end else begin
      for (int bank = 0; bank < dnd_pkg::BANK_COUNT; bank++) begin
        insert_q[bank] <= append && head.bank == dnd_pkg::BANK_W'(bank);
        step_q[bank]   <= head_valid && head.bank == dnd_pkg::BANK_W'(bank);
      end
      insert_key_q <= ~append_key;
      insert_row_q <= append_row;
      step_add_q   <= count_add;
    end
  end

  // Keep each bank's failed rows ranked
  for (genvar bank = 0; bank < dnd_pkg::BANK_COUNT; bank++) begin : g_lists
    assign list_clear[bank]  = bind_i && bind_bank_i == dnd_pkg::BANK_W'(bank);
    assign list_insert[bank] = insert_q[bank];

    dnd_ranked_list #(
        .DEPTH  (LIST),
        .KEY_W  (KEY_W),
        .VALUE_W(INDEX_W)
    ) u_failed_rows (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .clear_i        (list_clear[bank]),
        .insert_i       (list_insert[bank]),
        .key_i          (insert_key_q),
        .value_i        (insert_row_q),
        .key_o          (list_key[bank]),
        .value_o        (list_row[bank]),
        .count_o        (list_count[bank]),
        // Only the registered list is read, and the count of every failed row is kept here.
        // verilator lint_off PINCONNECTEMPTY
        .overflow_o     (),
        .key_next_o     (),
        .value_next_o   (),
        .count_next_o   (),
        .overflow_next_o()
        // verilator lint_on PINCONNECTEMPTY
    );

    // The last entry is lost when every entry is, because lost rows rank first
    assign list_lost_only[bank] = list_count[bank] == LIST_COUNT_W'(LIST)
        && !list_key[bank][LIST-1][KEY_W-1];

    for (genvar entry = 0; entry < dnd_pkg::MAX_PARITY; entry++) begin : g_rows
      if (entry < LIST) begin : g_kept
        assign fail_rows_o[bank][entry] = list_row[bank][entry];
      end else begin : g_unused
        assign fail_rows_o[bank][entry] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walking_q   <= 1'b0;
      walk_row_q  <= '0;
      walk_left_q <= '0;
    end else if (head_valid) begin
      if (head_pop) begin
        walking_q <= 1'b0;
      end else if (!walking_q) begin
        walking_q   <= 1'b1;
        walk_row_q  <= COUNT_W'(head.row) + 1'b1;
        walk_left_q <= head.skip;
      end else begin
        walk_row_q  <= walk_row_q + 1'b1;
        walk_left_q <= walk_left_q - 1'b1;
      end
    end
  end

  // Per-bank accumulators, cleared when a block binds the bank
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_errors_o  <= '0;
      symbols_o       <= '0;
      erasures_o      <= '0;
      lost_rows_o     <= '0;
      over_length_o   <= '0;
      rows_received_o <= '0;
      fail_count_o    <= '0;
    end else begin
      for (int bank = 0; bank < dnd_pkg::BANK_COUNT; bank++) begin
        if (row_valid_i && row_bank_i == dnd_pkg::BANK_W'(bank)) begin
          first_errors_o[bank] <= first_errors_o[bank] + STAT_W'(row_first_errors_i);
          erasures_o[bank]     <= erasures_o[bank] + STAT_W'(row_erasures_i);
          if (row_lost_i) begin
            lost_rows_o[bank] <= 1'b1;
          end
          if (row_last_i) begin
            rows_received_o[bank] <= row_received_i;
          end
        end
        if (symbols_valid_i && symbols_bank_i == dnd_pkg::BANK_W'(bank)) begin
          symbols_o[bank] <= symbols_o[bank] + STAT_W'(symbols_i);
        end
        if (over_length_i && over_length_bank_i == dnd_pkg::BANK_W'(bank)) begin
          over_length_o[bank] <= 1'b1;
        end
        if (step_q[bank]) begin
          fail_count_o[bank] <= fail_count_o[bank] + step_add_q;
        end
        if (bind_i && bind_bank_i == dnd_pkg::BANK_W'(bank)) begin
          first_errors_o[bank]  <= '0;
          symbols_o[bank]       <= '0;
          erasures_o[bank]      <= '0;
          lost_rows_o[bank]     <= 1'b0;
          over_length_o[bank]   <= 1'b0;
          rows_received_o[bank] <= '0;
          fail_count_o[bank]    <= '0;
        end
      end
    end
  end

  // Outcomes of each bank still to list
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outcomes_q <= '0;
    end else begin
      for (int bank = 0; bank < dnd_pkg::BANK_COUNT; bank++) begin
        outcomes_q[bank] <= outcomes_q[bank]
            + OUTCOME_COUNT_W'(outcome_valid_i && outcome_i.bank == dnd_pkg::BANK_W'(bank))
            - OUTCOME_COUNT_W'(head_pop && head.bank == dnd_pkg::BANK_W'(bank));
      end
    end
  end

  for (genvar bank = 0; bank < dnd_pkg::BANK_COUNT; bank++) begin : g_busy
    assign busy_o[bank] = outcomes_q[bank] != '0 || insert_q[bank] || step_q[bank];
  end

  // Assertions
  a_outcome_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outcome_valid_i |-> push_ready);
  logic bind_bank_busy;

  assign bind_bank_busy = dnd_ingest_pkg::bank_flag(busy_o, bind_bank_i);

  a_no_bind_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bind_i |-> !bind_bank_busy && !(row_valid_i && row_bank_i == bind_bank_i)
                 && !(symbols_valid_i && symbols_bank_i == bind_bank_i));
  a_one_insertion :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(list_insert));
  a_walk_after_intact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid && walking_q |-> append_lost);

  for (genvar bank = 0; bank < dnd_pkg::BANK_COUNT; bank++) begin : g_bounded
    a_fail_count_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        int'(fail_count_o[bank]) <= dnd_pkg::MAX_DIM);
    a_list_within_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        int'(list_count[bank]) <= LIST && int'(list_count[bank]) <= int'(fail_count_o[bank]));
    a_list_holds_first_failures :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        int'(fail_count_o[bank]) <= LIST |-> int'(list_count[bank]) == int'(fail_count_o[bank]));
    for (genvar entry = 0; entry + 1 < LIST; entry++) begin : g_order
      a_list_in_order :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          entry + 1 < int'(list_count[bank]) |->
          {list_key[bank][entry], list_row[bank][entry]}
          < {list_key[bank][entry+1], list_row[bank][entry+1]});
    end
  end

endmodule

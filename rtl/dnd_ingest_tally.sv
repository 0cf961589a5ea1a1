// Ingest block tallies and failure list

module dnd_ingest_tally #(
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
  localparam int unsigned LIST = dnd_pkg::MAX_PARITY;
  localparam int unsigned COUNT_W = dnd_ingest_pkg::COUNT_ROW_W;
  localparam int unsigned OUTCOME_COUNT_W = $clog2(DEPTH + 1);

  logic                                                        push_ready;
  logic                                                        head_valid;
  row_outcome_t                                                head;
  logic                                                        head_pop;
  logic                                                        walking_q;
  logic         [            COUNT_W-1:0]                      walk_row_q;
  logic         [            COUNT_W-1:0]                      walk_left_q;
  logic                                                        list_full;
  logic                                                        append;
  logic         [            INDEX_W-1:0]                      append_row;
  logic         [            COUNT_W-1:0]                      count_add;
  logic         [dnd_pkg::BANK_COUNT-1:0][OUTCOME_COUNT_W-1:0] outcomes_q;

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

  // List a failed row, then its skipped rows one per cycle until the list is full
  always_comb begin
    list_full = 1'b0;
    for (int bank = 0; bank < dnd_pkg::BANK_COUNT; bank++) begin
      list_full |= head.bank == dnd_pkg::BANK_W'(bank) && fail_count_o[bank] >= COUNT_W'(LIST);
    end
  end

  always_comb begin
    append     = 1'b0;
    append_row = head.row;
    count_add  = '0;
    head_pop   = 1'b0;
    if (head_valid && !walking_q) begin
      append    = head.failed;
      count_add = COUNT_W'(head.failed);
      head_pop  = head.skip == '0;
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
      fail_rows_o     <= '0;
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
        if (head.bank == dnd_pkg::BANK_W'(bank)) begin
          if (append && !list_full) begin
            fail_rows_o[bank][fail_count_o[bank][$clog2(LIST)-1:0]] <= append_row;
          end
          fail_count_o[bank] <= fail_count_o[bank] + count_add;
        end
        if (bind_i && bind_bank_i == dnd_pkg::BANK_W'(bank)) begin
          first_errors_o[bank]  <= '0;
          symbols_o[bank]       <= '0;
          erasures_o[bank]      <= '0;
          lost_rows_o[bank]     <= 1'b0;
          over_length_o[bank]   <= 1'b0;
          rows_received_o[bank] <= '0;
          fail_count_o[bank]    <= '0;
          fail_rows_o[bank]     <= '0;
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
    assign busy_o[bank] = outcomes_q[bank] != '0;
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
  for (genvar bank = 0; bank < dnd_pkg::BANK_COUNT; bank++) begin : g_bounded
    a_fail_count_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        int'(fail_count_o[bank]) <= dnd_pkg::MAX_DIM);
  end

endmodule

// Ingest lost row marking

module dnd_ingest_lost_walker #(
    parameter int unsigned DEPTH = 4,
    parameter type lost_range_t = dnd_ingest_pkg::lost_range_t
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  range_valid_i,
    input  lost_range_t                           range_i,
    output logic                                  lost_valid_o,
    output logic        [    dnd_pkg::BANK_W-1:0] lost_bank_o,
    output logic        [   dnd_pkg::INDEX_W-1:0] lost_index_o,
    output logic        [dnd_pkg::BANK_COUNT-1:0] busy_o
);

  localparam int unsigned COUNT_W = dnd_ingest_pkg::COUNT_ROW_W;
  localparam int unsigned RANGE_COUNT_W = $clog2(DEPTH + 1);

  logic                                                     push_ready;
  logic                                                     head_valid;
  lost_range_t                                              head;
  logic                                                     head_pop;
  logic                                                     started_q;
  logic        [            COUNT_W-1:0]                    next_q;
  logic        [            COUNT_W-1:0]                    row;
  logic        [dnd_pkg::BANK_COUNT-1:0][RANGE_COUNT_W-1:0] ranges_q;

  dnd_fifo #(
      .DEPTH (DEPTH),
      .data_t(lost_range_t)
  ) u_ranges (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(range_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (range_i),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (head),
      // The fill level is not needed, the push assertion guards the depth.
      // verilator lint_off PINCONNECTEMPTY
      .count_o     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Mark one row per cycle
  assign row = started_q ? next_q : head.first;
  assign head_pop = head_valid && row + 1'b1 == head.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      next_q    <= '0;
    end else if (head_valid) begin
      started_q <= !head_pop;
      next_q    <= row + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_valid_o <= 1'b0;
      lost_bank_o  <= '0;
      lost_index_o <= '0;
    end else begin
      lost_valid_o <= head_valid;
      if (head_valid) begin
        lost_bank_o  <= head.bank;
        lost_index_o <= dnd_pkg::INDEX_W'(row);
      end
    end
  end

  // Ranges of each bank still to mark
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ranges_q <= '0;
    end else begin
      for (int bank = 0; bank < dnd_pkg::BANK_COUNT; bank++) begin
        ranges_q[bank] <= ranges_q[bank]
            + RANGE_COUNT_W'(range_valid_i && range_i.bank == dnd_pkg::BANK_W'(bank))
            - RANGE_COUNT_W'(head_pop && head.bank == dnd_pkg::BANK_W'(bank));
      end
    end
  end

  for (genvar bank = 0; bank < dnd_pkg::BANK_COUNT; bank++) begin : g_busy
    assign busy_o[bank] = ranges_q[bank] != '0 || (lost_valid_o && lost_bank_o == dnd_pkg::BANK_W'(bank));
  end

  // Assertions
  a_range_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) range_valid_i |-> push_ready);
  a_range_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      range_valid_i |-> range_i.first < range_i.last);
  a_row_inside_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid |-> row >= head.first && row < head.last);

endmodule

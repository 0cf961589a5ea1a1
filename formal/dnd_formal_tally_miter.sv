// Ingest tally equivalence

module dnd_formal_tally_miter (
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input logic                                                bind_i,
    input logic                         [ dnd_pkg::BANK_W-1:0] bind_bank_i,
    input logic                                                row_valid_i,
    input logic                         [ dnd_pkg::BANK_W-1:0] row_bank_i,
    input logic                         [  dnd_pkg::INDEX_W:0] row_first_errors_i,
    input logic                         [dnd_pkg::COUNT_W-1:0] row_erasures_i,
    input logic                                                row_lost_i,
    input logic                                                row_last_i,
    input logic                         [  dnd_pkg::INDEX_W:0] row_received_i,
    input logic                                                symbols_valid_i,
    input logic                         [ dnd_pkg::BANK_W-1:0] symbols_bank_i,
    input logic                         [dnd_pkg::COUNT_W-1:0] symbols_i,
    input logic                                                over_length_i,
    input logic                         [ dnd_pkg::BANK_W-1:0] over_length_bank_i,
    input logic                                                outcome_valid_i,
    input dnd_ingest_pkg::row_outcome_t                        outcome_i
);

  logic ports_match;
  logic state_match;
  logic storage_match;

  dnd_formal_tally_miter_dut u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .bind_i            (bind_i),
      .bind_bank_i       (bind_bank_i),
      .row_valid_i       (row_valid_i),
      .row_bank_i        (row_bank_i),
      .row_first_errors_i(row_first_errors_i),
      .row_erasures_i    (row_erasures_i),
      .row_lost_i        (row_lost_i),
      .row_last_i        (row_last_i),
      .row_received_i    (row_received_i),
      .symbols_valid_i   (symbols_valid_i),
      .symbols_bank_i    (symbols_bank_i),
      .symbols_i         (symbols_i),
      .over_length_i     (over_length_i),
      .over_length_bank_i(over_length_bank_i),
      .outcome_valid_i   (outcome_valid_i),
      .outcome_i         (outcome_i),
      .ports_match_o     (ports_match),
      .state_match_o     (state_match),
      .storage_match_o   (storage_match)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Power up the outcome queue storage with the same contents in both copies
  always_comb begin
    if (!started_q) assume (storage_match);
  end

  // Drive the same ports and hold the same state, in reset as well
  always @(posedge clk_i) begin
    a_ports_match : assert (ports_match);
    a_state_match : assert (state_match);
    a_storage_match : assert (storage_match);
  end

endmodule

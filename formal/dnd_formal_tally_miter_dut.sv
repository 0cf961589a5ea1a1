// Ingest tally and its planted fault side by side

module dnd_formal_tally_miter_dut (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                bind_i,
    input  logic                         [ dnd_pkg::BANK_W-1:0] bind_bank_i,
    input  logic                                                row_valid_i,
    input  logic                         [ dnd_pkg::BANK_W-1:0] row_bank_i,
    input  logic                         [  dnd_pkg::INDEX_W:0] row_first_errors_i,
    input  logic                         [dnd_pkg::COUNT_W-1:0] row_erasures_i,
    input  logic                                                row_lost_i,
    input  logic                                                row_last_i,
    input  logic                         [  dnd_pkg::INDEX_W:0] row_received_i,
    input  logic                                                symbols_valid_i,
    input  logic                         [ dnd_pkg::BANK_W-1:0] symbols_bank_i,
    input  logic                         [dnd_pkg::COUNT_W-1:0] symbols_i,
    input  logic                                                over_length_i,
    input  logic                         [ dnd_pkg::BANK_W-1:0] over_length_bank_i,
    input  logic                                                outcome_valid_i,
    input  dnd_ingest_pkg::row_outcome_t                        outcome_i,
    output logic                                                ports_match_o,
    output logic                                                state_match_o,
    output logic                                                storage_match_o
);

  import dnd_pkg::*;

  typedef struct packed {
    logic [BANK_COUNT-1:0][STAT_W-1:0]                  first_errors;
    logic [BANK_COUNT-1:0][STAT_W-1:0]                  symbols;
    logic [BANK_COUNT-1:0][STAT_W-1:0]                  erasures;
    logic [BANK_COUNT-1:0]                              lost_rows;
    logic [BANK_COUNT-1:0]                              over_length;
    logic [BANK_COUNT-1:0][INDEX_W:0]                   rows_received;
    logic [BANK_COUNT-1:0][INDEX_W:0]                   fail_count;
    logic [BANK_COUNT-1:0][MAX_PARITY-1:0][INDEX_W-1:0] fail_rows;
    logic [BANK_COUNT-1:0]                              busy;
  } ports_t;

  ports_t reference;
  ports_t mutant;

  dnd_ingest_tally u_reference (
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
      .first_errors_o    (reference.first_errors),
      .symbols_o         (reference.symbols),
      .erasures_o        (reference.erasures),
      .lost_rows_o       (reference.lost_rows),
      .over_length_o     (reference.over_length),
      .rows_received_o   (reference.rows_received),
      .fail_count_o      (reference.fail_count),
      .fail_rows_o       (reference.fail_rows),
      .busy_o            (reference.busy)
  );

  dnd_ingest_tally_mutant u_mutant (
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
      .first_errors_o    (mutant.first_errors),
      .symbols_o         (mutant.symbols),
      .erasures_o        (mutant.erasures),
      .lost_rows_o       (mutant.lost_rows),
      .over_length_o     (mutant.over_length),
      .rows_received_o   (mutant.rows_received),
      .fail_count_o      (mutant.fail_count),
      .fail_rows_o       (mutant.fail_rows),
      .busy_o            (mutant.busy)
  );

  // Compare every output port
  assign ports_match_o   = reference == mutant;

  // Compare the outcome queue storage, which has no reset
  assign storage_match_o = u_reference.u_outcomes.storage == u_mutant.u_outcomes.storage;

  // Compare the ranked failed-row list of each bank
  logic [BANK_COUNT-1:0] list_match;

  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_lists
    assign list_match[bank] =
        u_reference.g_lists[bank].u_failed_rows.key_q == u_mutant.g_lists[bank].u_failed_rows.key_q
        && u_reference.g_lists[bank].u_failed_rows.value_q == u_mutant.g_lists[bank].u_failed_rows.value_q
        && u_reference.g_lists[bank].u_failed_rows.count_q == u_mutant.g_lists[bank].u_failed_rows.count_q
        && u_reference.g_lists[bank].u_failed_rows.overflow_q
           == u_mutant.g_lists[bank].u_failed_rows.overflow_q;
  end

  // Compare every other register
  assign state_match_o = &list_match
      && u_reference.u_outcomes.count_q == u_mutant.u_outcomes.count_q
      && u_reference.u_outcomes.read_q == u_mutant.u_outcomes.read_q
      && u_reference.u_outcomes.write_q == u_mutant.u_outcomes.write_q
      && u_reference.walking_q == u_mutant.walking_q
      && u_reference.walk_row_q == u_mutant.walk_row_q
      && u_reference.walk_left_q == u_mutant.walk_left_q
      && u_reference.outcomes_q == u_mutant.outcomes_q;

endmodule

// Framer and its planted fault side by side

module dnd_formal_framer_miter_dut (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              beat_valid_i,
    input  logic [        dnd_pkg::SYM_W-1:0] beat_data_i,
    input  logic                              beat_erasure_i,
    input  logic [dnd_pkg::RELIABILITY_W-1:0] beat_reliability_i,
    input  logic                              beat_mark_i,
    input  logic                              beat_last_i,
    input  logic                              beat_first_i,
    input  logic                              beat_store_i,
    input  logic [       dnd_pkg::BANK_W-1:0] beat_bank_i,
    output logic                              placed_match_o,
    output logic                              before_match_o,
    output logic                              after_match_o,
    output logic                              over_length_match_o,
    output logic                              beat_match_o,
    output logic                              valid_match_o,
    output logic                              mutant_reset_beat_o,
    output logic                              frame_match_o,
    output logic                              reference_legal_o,
    output logic                              mutant_legal_o,
    output logic                              open_o,
    output logic                              held_o,
    output logic                              has_previous_o,
    output logic                              accepted_match_o,
    output logic                              held_match_o,
    output logic                              previous_match_o
);

  typedef struct packed {
    logic                         placed_valid;
    dnd_ingest_pkg::placed_byte_t placed;
    logic                         before_valid;
    dnd_ingest_pkg::row_end_t     before_row;
    logic                         after_valid;
    dnd_ingest_pkg::row_end_t     after_row;
    logic                         over_length;
    logic [dnd_pkg::BANK_W-1:0]   over_length_bank;
    logic                         over_length_event;
  } framer_out_t;

  localparam int unsigned ROWS = dnd_pkg::BUILD_SMALL.rows;

  framer_out_t reference_out;
  framer_out_t mutant_out;

  dnd_ingest_framer #(
      .BUILD(dnd_pkg::BUILD_SMALL)
  ) u_reference (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .beat_valid_i       (beat_valid_i),
      .beat_data_i        (beat_data_i),
      .beat_erasure_i     (beat_erasure_i),
      .beat_reliability_i (beat_reliability_i),
      .beat_mark_i        (beat_mark_i),
      .beat_last_i        (beat_last_i),
      .beat_first_i       (beat_first_i),
      .beat_store_i       (beat_store_i),
      .beat_bank_i        (beat_bank_i),
      .placed_valid_o     (reference_out.placed_valid),
      .placed_o           (reference_out.placed),
      .before_valid_o     (reference_out.before_valid),
      .before_o           (reference_out.before_row),
      .after_valid_o      (reference_out.after_valid),
      .after_o            (reference_out.after_row),
      .over_length_o      (reference_out.over_length),
      .over_length_bank_o (reference_out.over_length_bank),
      .over_length_event_o(reference_out.over_length_event)
  );

  dnd_ingest_framer_mutant #(
      .BUILD(dnd_pkg::BUILD_SMALL)
  ) u_mutant (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .beat_valid_i       (beat_valid_i),
      .beat_data_i        (beat_data_i),
      .beat_erasure_i     (beat_erasure_i),
      .beat_reliability_i (beat_reliability_i),
      .beat_mark_i        (beat_mark_i),
      .beat_last_i        (beat_last_i),
      .beat_first_i       (beat_first_i),
      .beat_store_i       (beat_store_i),
      .beat_bank_i        (beat_bank_i),
      .placed_valid_o     (mutant_out.placed_valid),
      .placed_o           (mutant_out.placed),
      .before_valid_o     (mutant_out.before_valid),
      .before_o           (mutant_out.before_row),
      .after_valid_o      (mutant_out.after_valid),
      .after_o            (mutant_out.after_row),
      .over_length_o      (mutant_out.over_length),
      .over_length_bank_o (mutant_out.over_length_bank),
      .over_length_event_o(mutant_out.over_length_event)
  );

  // Compare each output group at the ports
  assign placed_match_o = reference_out.placed_valid == mutant_out.placed_valid
                       && reference_out.placed == mutant_out.placed;
  assign before_match_o = reference_out.before_valid == mutant_out.before_valid
                       && reference_out.before_row == mutant_out.before_row;
  assign after_match_o = reference_out.after_valid == mutant_out.after_valid
                      && reference_out.after_row == mutant_out.after_row;
  assign over_length_match_o = reference_out.over_length == mutant_out.over_length
                            && reference_out.over_length_bank == mutant_out.over_length_bank
                            && reference_out.over_length_event == mutant_out.over_length_event;

  // Tap the registered beat of both copies
  assign beat_match_o = u_reference.data_q == u_mutant.data_q
                     && u_reference.rank_q == u_mutant.rank_q
                     && u_reference.mark_q == u_mutant.mark_q
                     && u_reference.last_q == u_mutant.last_q
                     && u_reference.first_q == u_mutant.first_q
                     && u_reference.store_q == u_mutant.store_q
                     && u_reference.bank_q == u_mutant.bank_q;
  assign valid_match_o = u_reference.valid_q == u_mutant.valid_q;
  assign mutant_reset_beat_o = !u_reference.valid_q && u_mutant.valid_q && !u_reference.store_q
                            && !u_reference.first_q && !u_reference.last_q && !u_reference.mark_q;

  // Tap the framing state that never differs
  assign frame_match_o = u_reference.block_bank_q == u_mutant.block_bank_q
                      && u_reference.open_q == u_mutant.open_q
                      && u_reference.row_q == u_mutant.row_q
                      && u_reference.count_q == u_mutant.count_q
                      && u_reference.intact_q == u_mutant.intact_q
                      && u_reference.held_q == u_mutant.held_q
                      && u_reference.has_previous_q == u_mutant.has_previous_q
                      && u_reference.unanchored_q == u_mutant.unanchored_q
                      && u_reference.beats_left_q == u_mutant.beats_left_q
                      && u_reference.over_next_q == u_mutant.over_next_q;
  assign open_o = u_reference.open_q;
  assign held_o = u_reference.held_q;
  assign has_previous_o = u_reference.has_previous_q;

  // Check the state each copy keeps on its own
  assign reference_legal_o = (!u_reference.reanchor_ok_q || u_reference.has_previous_q)
                          && (!u_reference.open_q || int'(u_reference.row_q) < ROWS);
  assign mutant_legal_o = (!u_mutant.reanchor_ok_q || u_mutant.has_previous_q)
                       && (!u_mutant.open_q || int'(u_mutant.row_q) < ROWS);

  // Tap the state that differs until a row, a held mark or an accepted mark reloads it
  assign accepted_match_o = u_reference.from_accepted_q == u_mutant.from_accepted_q;
  assign held_match_o = u_reference.from_held_q == u_mutant.from_held_q
                     && u_reference.held_nearer_q == u_mutant.held_nearer_q;
  assign previous_match_o = u_reference.from_previous_q == u_mutant.from_previous_q
                         && u_reference.row_gap_q == u_mutant.row_gap_q
                         && u_reference.anchor_gap_q == u_mutant.anchor_gap_q
                         && u_reference.reanchor_ok_q == u_mutant.reanchor_ok_q;

endmodule

// Row syndrome unit and its planted fault side by side

module dnd_formal_row_syndrome_miter_dut (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         placed_valid_i,
    input  dnd_ingest_pkg::placed_byte_t placed_i,
    input  logic                         before_valid_i,
    input  dnd_ingest_pkg::row_end_t     before_i,
    input  logic                         after_valid_i,
    input  dnd_ingest_pkg::row_end_t     after_i,
    output logic                         outputs_match_o,
    output logic                         row_match_o,
    output logic                         slot_valid_match_o,
    output logic                         slot_valid_o,
    output logic                         slot_match_o
);

  logic                       reference_valid;
  dnd_ingest_pkg::row_event_t reference_event;
  logic                       mutant_valid;
  dnd_ingest_pkg::row_event_t mutant_event;

  dnd_ingest_row_syndrome #(
      .BUILD(dnd_pkg::BUILD_SMALL)
  ) u_reference (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .placed_valid_i(placed_valid_i),
      .placed_i      (placed_i),
      .before_valid_i(before_valid_i),
      .before_i      (before_i),
      .after_valid_i (after_valid_i),
      .after_i       (after_i),
      .event_valid_o (reference_valid),
      .event_o       (reference_event)
  );

  dnd_ingest_row_syndrome_mutant #(
      .BUILD(dnd_pkg::BUILD_SMALL)
  ) u_mutant (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .placed_valid_i(placed_valid_i),
      .placed_i      (placed_i),
      .before_valid_i(before_valid_i),
      .before_i      (before_i),
      .after_valid_i (after_valid_i),
      .after_i       (after_i),
      .event_valid_o (mutant_valid),
      .event_o       (mutant_event)
  );

  assign outputs_match_o = reference_valid == mutant_valid && reference_event == mutant_event;

  // Compare the open row and the slot
  assign row_match_o = u_reference.weight_next_q == u_mutant.weight_next_q
                    && u_reference.syndrome_q == u_mutant.syndrome_q
                    && u_reference.info_q == u_mutant.info_q;
  assign slot_valid_match_o = u_reference.slot_valid_q == u_mutant.slot_valid_q;
  assign slot_valid_o = u_reference.slot_valid_q;
  assign slot_match_o = u_reference.slot_q == u_mutant.slot_q;

endmodule

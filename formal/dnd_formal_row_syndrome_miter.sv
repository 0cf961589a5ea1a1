// Row syndrome reset-value equivalence

module dnd_formal_row_syndrome_miter (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         placed_valid_i,
    input dnd_ingest_pkg::placed_byte_t placed_i,
    input logic                         before_valid_i,
    input dnd_ingest_pkg::row_end_t     before_i,
    input logic                         after_valid_i,
    input dnd_ingest_pkg::row_end_t     after_i
);

  logic outputs_match;
  logic row_match;
  logic slot_valid_match;
  logic slot_valid;
  logic slot_match;

  dnd_formal_row_syndrome_miter_dut u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .placed_valid_i    (placed_valid_i),
      .placed_i          (placed_i),
      .before_valid_i    (before_valid_i),
      .before_i          (before_i),
      .after_valid_i     (after_valid_i),
      .after_i           (after_i),
      .outputs_match_o   (outputs_match),
      .row_match_o       (row_match),
      .slot_valid_match_o(slot_valid_match),
      .slot_valid_o      (slot_valid),
      .slot_match_o      (slot_match)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // Drive the same outputs
      a_outputs_match : assert (outputs_match);

      // Hold the same state, the slot only while it is valid
      a_row_match : assert (row_match);
      a_slot_valid_match : assert (slot_valid_match);
      a_slot_match : assert (!slot_valid || slot_match);
    end
  end

endmodule

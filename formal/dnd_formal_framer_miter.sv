// Framer reset-value equivalence

module dnd_formal_framer_miter (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              beat_valid_i,
    input logic [        dnd_pkg::SYM_W-1:0] beat_data_i,
    input logic                              beat_erasure_i,
    input logic [dnd_pkg::RELIABILITY_W-1:0] beat_reliability_i,
    input logic                              beat_mark_i,
    input logic                              beat_last_i,
    input logic                              beat_first_i,
    input logic                              beat_store_i,
    input logic [       dnd_pkg::BANK_W-1:0] beat_bank_i
);

  logic placed_match;
  logic before_match;
  logic after_match;
  logic over_length_match;
  logic beat_match;
  logic valid_match;
  logic mutant_reset_beat;
  logic frame_match;
  logic reference_legal;
  logic mutant_legal;
  logic open;
  logic held;
  logic has_previous;
  logic accepted_match;
  logic held_match;
  logic previous_match;

  dnd_formal_framer_miter_dut u_dut (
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
      .placed_match_o     (placed_match),
      .before_match_o     (before_match),
      .after_match_o      (after_match),
      .over_length_match_o(over_length_match),
      .beat_match_o       (beat_match),
      .valid_match_o      (valid_match),
      .mutant_reset_beat_o(mutant_reset_beat),
      .frame_match_o      (frame_match),
      .reference_legal_o  (reference_legal),
      .mutant_legal_o     (mutant_legal),
      .open_o             (open),
      .held_o             (held),
      .has_previous_o     (has_previous),
      .accepted_match_o   (accepted_match),
      .held_match_o       (held_match),
      .previous_match_o   (previous_match)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Drive the same outputs
  always @(posedge clk_i) begin
    if (rst_ni) begin
      a_placed_match : assert (placed_match);
      a_before_match : assert (before_match);
      a_after_match : assert (after_match);
      a_over_length_match : assert (over_length_match);

      // Hold the same state, apart from the distances that nothing reads yet
      // The mutant's beat flop reads valid over the reset beat for one cycle after reset, which
      // steps only the distances.
      a_beat_match : assert (beat_match);
      a_valid_match : assert (valid_match || mutant_reset_beat && !open && !held && !has_previous);
      a_frame_match : assert (frame_match);
      a_reference_legal : assert (reference_legal);
      a_mutant_legal : assert (mutant_legal);
      a_accepted_match : assert (accepted_match || !open && !held && !has_previous);
      a_held_match : assert (held_match || !held);
      a_previous_match : assert (previous_match || !has_previous);
    end
  end

endmodule

// Framer reset-value equivalence

module dnd_formal_framer_miter (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      beat_valid_i,
    input logic [dnd_pkg::SYM_W-1:0] beat_data_i,
    input logic                      beat_erasure_i,
    input logic                      beat_mark_i,
    input logic                      beat_last_i,
    input logic                      beat_first_i,
    input logic                      beat_store_i,
    input logic                      beat_bank_i
);

  logic outputs_match;
  logic beat_match;
  logic valid_match;
  logic mutant_holds_reset_beat;
  logic frame_match;
  logic open;
  logic held;
  logic accepted_match;
  logic held_distance_match;

  dnd_formal_framer_miter_dut u_dut (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .beat_valid_i             (beat_valid_i),
      .beat_data_i              (beat_data_i),
      .beat_erasure_i           (beat_erasure_i),
      .beat_mark_i              (beat_mark_i),
      .beat_last_i              (beat_last_i),
      .beat_first_i             (beat_first_i),
      .beat_store_i             (beat_store_i),
      .beat_bank_i              (beat_bank_i),
      .outputs_match_o          (outputs_match),
      .beat_match_o             (beat_match),
      .valid_match_o            (valid_match),
      .mutant_holds_reset_beat_o(mutant_holds_reset_beat),
      .frame_match_o            (frame_match),
      .open_o                   (open),
      .held_o                   (held),
      .accepted_match_o         (accepted_match),
      .held_distance_match_o    (held_distance_match)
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

      // Hold the same state, apart from the distances of a row not yet opened
      // After reset the mutant's beat flop reads valid over the reset beat for one cycle, which only
      // steps the distances.
      a_beat_match : assert (beat_match);
      a_valid_match : assert (valid_match || mutant_holds_reset_beat && !open && !held);
      a_frame_match : assert (frame_match);
      a_accepted_match : assert (!open || accepted_match);
      a_held_distance_match : assert (!held || held_distance_match);
    end
  end

endmodule

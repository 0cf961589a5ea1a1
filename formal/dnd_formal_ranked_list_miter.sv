// Ranked list equivalence

// The copies keep their own row-list geometry, 10 entries of a 4-bit rank and an 8-bit column.
module dnd_formal_ranked_list_miter (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       clear_i,
    input logic       insert_i,
    input logic [3:0] key_i,
    input logic [7:0] value_i
);

  logic ports_match;
  logic state_match;

  dnd_formal_ranked_list_miter_dut u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .insert_i     (insert_i),
      .key_i        (key_i),
      .value_i      (value_i),
      .ports_match_o(ports_match),
      .state_match_o(state_match)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Hold the same state and drive the same ports
  always @(posedge clk_i) begin
    a_state_match : assert (state_match);
    a_ports_match : assert (ports_match);
  end

endmodule

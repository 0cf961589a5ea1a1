// Output DMA queue engine reach equivalence

module dnd_formal_queue_tie_miter (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic                                            arrival_valid_i,
    input dnd_pkg::block_ctx_t                             arrival_i,
    input logic                 [dnd_pkg::MAX_ENGINES-1:0] completion_valid_i,
    input dnd_pkg::completion_t [dnd_pkg::MAX_ENGINES-1:0] completion_i,
    input logic                                            fill_drop_i,
    input logic                 [   dnd_pkg::BUF_ID_W-1:0] fill_buffer_i,
    input logic                                            pop_i,
    input logic                                            release_i,
    input logic                 [   dnd_pkg::BUF_ID_W-1:0] release_buffer_i
);

  logic ports_match;
  logic state_match;

  dnd_formal_queue_tie_miter_dut u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .arrival_valid_i   (arrival_valid_i),
      .arrival_i         (arrival_i),
      .completion_valid_i(completion_valid_i),
      .completion_i      (completion_i),
      .fill_drop_i       (fill_drop_i),
      .fill_buffer_i     (fill_buffer_i),
      .pop_i             (pop_i),
      .release_i         (release_i),
      .release_buffer_i  (release_buffer_i),
      .ports_match_o     (ports_match),
      .state_match_o     (state_match)
  );

  // Start in reset, with the registers that have no reset equal in both copies
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
      assume (state_match);
    end
  end

  // Hold the same state, in reset as well, because the arrays keep their entries through a reset
  always @(posedge clk_i) begin
    a_state_match : assert (state_match);
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      a_ports_match : assert (ports_match);
    end
  end

endmodule

// Bit synchronizer

module dnd_sync #(
    parameter int unsigned STAGES = 2,
    parameter logic RESET_VALUE = 1'b0
) (
    input  logic clk_i,
    // The assertion samples the reset synchronously, which is harmless.
    // verilator lint_off SYNCASYNCNET
    input  logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic d_i,
    output logic q_o
);

  logic [STAGES-1:0] stage_q;

  // Shift through the flop chain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= {STAGES{RESET_VALUE}};
    end else begin
      stage_q <= {stage_q[STAGES-2:0], d_i};
    end
  end

  assign q_o = stage_q[STAGES-1];

  // Elaboration checks
  initial begin
    assert (STAGES >= 2)
    else $error("dnd_sync needs at least two stages");
  end

  // Output follows the input once the chain has been out of reset
  a_delay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni [* (STAGES + 1)] |-> q_o == $past(
      d_i, STAGES
  ));

endmodule

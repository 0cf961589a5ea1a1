// Reset synchronizer

module dnd_reset_sync (
    input  logic clk_i,
    // The assertions sample the reset synchronously, which is harmless.
    // verilator lint_off SYNCASYNCNET
    input  logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    output logic rst_no
);

  // Assert at once, release after two flops
  dnd_sync #(
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (1'b1),
      .q_o   (rst_no)
  );

  // Release only two edges after the input
  a_held_in_reset :
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !rst_no);
  a_release_delay :
  assert property (@(posedge clk_i) $rose(rst_no) |-> $past(rst_ni, 1) && $past(rst_ni, 2));

endmodule

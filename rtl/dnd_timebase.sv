// Dandenong-ECC timebase

module dnd_timebase (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           sync_i,
    input  dnd_pkg::time_t load_value_i,
    output dnd_pkg::time_t now_o
);

  import dnd_pkg::*;

  logic  sync;
  logic  sync_previous_q;
  logic  sync_rise;
  time_t count_q;

  // Synchronize the sync pulse
  dnd_sync #(
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (sync_i),
      .q_o   (sync)
  );

  assign sync_rise = sync & ~sync_previous_q;

  // Count cycles and load on the rising edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_previous_q <= 1'b0;
      count_q         <= '0;
    end else begin
      sync_previous_q <= sync;
      if (sync_rise) begin
        count_q <= load_value_i;
      end else begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  assign now_o = count_q;

  // Assertions
`ifndef SYNTHESIS
  // The reset guard keeps the first edge out of reset, where the count is still held, out of the check
  count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sync_rise && $past(rst_ni) |=> now_o == $past(
      now_o
  ) + 1'b1);

  load_on_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sync_rise |=> now_o == $past(
      load_value_i
  ));

  one_rise_per_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sync_rise |=> !sync_rise);
`endif

endmodule

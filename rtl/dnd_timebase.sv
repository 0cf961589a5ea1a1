// Dandenong-ECC timebase

module dnd_timebase (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           sync_i,
    input  dnd_pkg::time_t load_value_i,
    output dnd_pkg::time_t now_o
);

  import dnd_pkg::*;

  localparam int unsigned HALF_W = TIME_W / 2;

  logic              sync;
  logic              sync_previous_q;
  logic              sync_rise;
  logic [HALF_W-1:0] low_q;
  logic [HALF_W-1:0] high_q;
  logic              low_full_q;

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

  // Count cycles and load on the rising edge. The low half's all-ones state is flagged one cycle
  // ahead, so the high half increments from a flop instead of a 64-bit carry chain.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_previous_q <= 1'b0;
      low_q           <= '0;
      high_q          <= '0;
      low_full_q      <= 1'b0;
    end else begin
      sync_previous_q <= sync;
      if (sync_rise) begin
        low_q      <= load_value_i[HALF_W-1:0];
        high_q     <= load_value_i[TIME_W-1:HALF_W];
        low_full_q <= &load_value_i[HALF_W-1:0];
      end else begin
        low_q      <= low_q + 1'b1;
        high_q     <= high_q + HALF_W'(low_full_q);
        low_full_q <= low_q == {{(HALF_W - 1) {1'b1}}, 1'b0};
      end
    end
  end

  assign now_o = {high_q, low_q};

  // Assertions
`ifndef SYNTHESIS
  // The reset guard keeps the first edge out of reset, where the count is still held, out of the check
  count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sync_rise && $past(
      rst_ni
  ) |=> now_o == $past(
      now_o
  ) + 1'b1);

  load_on_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sync_rise |=> now_o == $past(
      load_value_i
  ));

  low_full_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) low_full_q == &low_q);

  one_rise_per_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sync_rise |=> !sync_rise);
`endif

endmodule

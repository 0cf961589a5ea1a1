// Dandenong-ECC stream statistics

module dnd_stats #(
    parameter dnd_pkg::build_t BUILD = dnd_pkg::BUILD_DEFAULT,
    parameter type record_t = dnd_pkg::record_t,
    parameter type cfg_t = dnd_pkg::cfg_t
) (
    input  logic                                                        clk_i,
    // The assertions sample the reset synchronously, which is harmless.
    // verilator lint_off SYNCASYNCNET
    input  logic                                                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Only the thresholds of the configuration and a few record fields are used.
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t                                                        cfg_i,
    input  logic                                                        record_valid_i,
    input  record_t                                                     record_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic    [   dnd_pkg::STREAM_W-1:0]                          read_stream_i,
    output logic    [ dnd_pkg::STAT_COUNT-1:0][                   31:0] total_o,
    output logic    [ dnd_pkg::STAT_COUNT-1:0][                   31:0] window_o,
    output logic    [                     3:0]                          fill_o,
    output logic    [dnd_pkg::MAX_STREAMS-1:0][dnd_pkg::STAT_COUNT-1:0] crossed_o,
    input  logic    [dnd_pkg::MAX_STREAMS-1:0][dnd_pkg::STAT_COUNT-1:0] crossed_clear_i,
    output logic                                                        threshold_irq_o
);

  import dnd_pkg::*;

  localparam int unsigned WINDOW = 8;
  localparam int unsigned SLOT_W = $clog2(WINDOW);
  localparam int unsigned FILL_W = $clog2(WINDOW + 1);
  localparam int unsigned TOTAL_W = 32;
  localparam int unsigned SUM_W = THRESHOLD_W;
  localparam int unsigned HISTORY_WORDS = BUILD.streams * WINDOW;
  localparam int unsigned HISTORY_ADDR_W = $clog2(HISTORY_WORDS);
  localparam int unsigned HISTORY_W = STAT_COUNT * STAT_W;

  typedef logic [STAT_COUNT-1:0][STAT_W-1:0] counts_t;
  typedef logic [STAT_COUNT-1:0][SUM_W-1:0] sums_t;
  typedef logic [STAT_COUNT-1:0][TOTAL_W-1:0] totals_t;

  // Per-stream state
  logic    [   MAX_STREAMS-1:0][    SLOT_W-1:0] head_q;
  logic    [   MAX_STREAMS-1:0][    FILL_W-1:0] fill_q;
  sums_t   [   MAX_STREAMS-1:0]                 window_q;
  totals_t [   MAX_STREAMS-1:0]                 total_q;
  logic    [   MAX_STREAMS-1:0][STAT_COUNT-1:0] crossed_q;

  // Pipeline
  logic                                         take;
  logic    [      STREAM_W-1:0]                 stream;
  logic    [HISTORY_ADDR_W-1:0]                 read_address;
  logic                                         update_valid_q;
  logic    [      STREAM_W-1:0]                 update_stream_q;
  logic    [HISTORY_ADDR_W-1:0]                 update_address_q;
  logic                                         update_evict_q;
  counts_t                                      update_counts_q;
  sums_t                                        update_sums_q;
  totals_t                                      update_totals_q;
  logic                                         forward;
  logic    [        FILL_W-1:0]                 fill_seen;
  counts_t                                      history_data;
  counts_t                                      evicted;
  sums_t                                        old_sums;
  sums_t                                        new_sums;
  logic    [    STAT_COUNT-1:0][     TOTAL_W:0] total_sum;
  totals_t                                      new_totals;
  logic                                         compare_valid_q;
  logic    [      STREAM_W-1:0]                 compare_stream_q;
  logic                                         compare_evict_q;
  sums_t                                        compare_old_q;
  sums_t                                        compare_new_q;
  logic    [    STAT_COUNT-1:0]                 crossing;
  logic    [   MAX_STREAMS-1:0][STAT_COUNT-1:0] crossed_next;
  logic                                         threshold_irq_q;

  // Accept decoded blocks of built streams
  assign stream = record_i.stream[STREAM_W-1:0];
  assign take = record_valid_i && !record_i.flags.dropped && (32'(stream) < BUILD.streams);
  assign read_address = HISTORY_ADDR_W'({stream, head_q[stream]});

  // Window history
  dnd_ram_1r1w #(
      .WORDS(HISTORY_WORDS),
      .WIDTH(HISTORY_W)
  ) u_history (
      .clk_i       (clk_i),
      .read_i      (take),
      .read_addr_i (read_address),
      .read_data_o (history_data),
      .write_i     (update_valid_q),
      .write_addr_i(update_address_q),
      .write_data_i(update_counts_q)
  );

  // Advance the slot pointer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else if (take) begin
      head_q[stream] <= head_q[stream] + 1'b1;
    end
  end

  // Carry the block to the update stage
  // The stream's sums and totals are selected here so that the adds start from flops. A block of
  // the same stream in the update stage is forwarded, because its write-back lands too late. The
  // fill count is forwarded for the same reason.
  assign forward   = update_valid_q && update_stream_q == stream;
  assign fill_seen = fill_q[stream] + FILL_W'(forward && !update_evict_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_q   <= 1'b0;
      update_stream_q  <= '0;
      update_address_q <= '0;
      update_evict_q   <= 1'b0;
      update_counts_q  <= '0;
      update_sums_q    <= '0;
      update_totals_q  <= '0;
    end else begin
      update_valid_q <= take;
      if (take) begin
        update_stream_q  <= stream;
        update_address_q <= read_address;
        update_evict_q   <= fill_seen == FILL_W'(WINDOW);
        update_counts_q  <= record_i.stats;
        update_sums_q    <= forward ? new_sums : window_q[stream];
        update_totals_q  <= forward ? new_totals : total_q[stream];
      end
    end
  end

  // Replace the oldest entry in the window sums
  assign evicted  = update_evict_q ? history_data : '0;
  assign old_sums = update_sums_q;

  always_comb begin
    for (int k = 0; k < STAT_COUNT; k++) begin
      new_sums[k] = old_sums[k] - SUM_W'(evicted[k]) + SUM_W'(update_counts_q[k]);
    end
  end

  // Add to the totals, saturating
  always_comb begin
    for (int k = 0; k < STAT_COUNT; k++) begin
      total_sum[k]  = {1'b0, update_totals_q[k]} + (TOTAL_W + 1)'(update_counts_q[k]);
      new_totals[k] = total_sum[k][TOTAL_W] ? '1 : total_sum[k][TOTAL_W-1:0];
    end
  end

  // Update sums, totals and fill count together
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '0;
      total_q  <= '0;
      fill_q   <= '0;
    end else if (update_valid_q) begin
      window_q[update_stream_q] <= new_sums;
      total_q[update_stream_q]  <= new_totals;
      if (!update_evict_q) begin
        fill_q[update_stream_q] <= fill_q[update_stream_q] + 1'b1;
      end
    end
  end

  // Hold the sums for the threshold compare
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q  <= 1'b0;
      compare_stream_q <= '0;
      compare_evict_q  <= 1'b0;
      compare_old_q    <= '0;
      compare_new_q    <= '0;
    end else begin
      compare_valid_q <= update_valid_q;
      if (update_valid_q) begin
        compare_stream_q <= update_stream_q;
        compare_evict_q  <= update_evict_q;
        compare_old_q    <= old_sums;
        compare_new_q    <= new_sums;
      end
    end
  end

  // Detect a sum rising above its threshold
  always_comb begin
    for (int k = 0; k < STAT_COUNT; k++) begin
      crossing[k] = compare_valid_q && compare_old_q[k] <= cfg_i.threshold[k]
          && compare_new_q[k] > cfg_i.threshold[k];
    end
  end

  // Keep sticky crossing bits, a new crossing wins over a clear
  always_comb begin
    crossed_next = crossed_q & ~crossed_clear_i;
    crossed_next[compare_stream_q] = crossed_next[compare_stream_q] | crossing;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crossed_q       <= '0;
      threshold_irq_q <= 1'b0;
    end else begin
      crossed_q       <= crossed_next;
      threshold_irq_q <= |crossing;
    end
  end

  assign crossed_o       = crossed_q;
  assign threshold_irq_o = threshold_irq_q;

  // Read side
  totals_t replaced_totals_q;
  logic    read_replaced;
  logic    read_filled;

  // Keep the totals of the last update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replaced_totals_q <= '0;
    end else if (update_valid_q) begin
      replaced_totals_q <= update_totals_q;
    end
  end

  // Return the values of the setup cycle
  // The stream select is registered by the edge that ends the setup phase, and that edge can also
  // update the stream. The values it replaced are restored here from the compare stage.
  assign read_replaced = compare_valid_q && compare_stream_q == read_stream_i;
  assign read_filled   = read_replaced && !compare_evict_q;

  always_comb begin
    total_o = read_replaced ? replaced_totals_q : total_q[read_stream_i];
    for (int k = 0; k < STAT_COUNT; k++) begin
      window_o[k] = 32'(read_replaced ? compare_old_q[k] : window_q[read_stream_i][k]);
    end
    fill_o = 4'(fill_q[read_stream_i]) - 4'(read_filled);
  end

  // Assertions
`ifndef SYNTHESIS
  fill_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> fill_q[stream] <= FILL_W'(WINDOW));

  kept_stream_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid_i && !record_i.flags.dropped |-> 32'(stream) < BUILD.streams);

  record_stream_narrow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid_i |-> record_i.stream < 8'(MAX_STREAMS));

  for (genvar k = 0; k < STAT_COUNT; k++) begin : gen_sum_checks
    window_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        update_valid_q |-> 32'(new_sums[k]) <= WINDOW * (2 ** STAT_W - 1));

    window_not_below_evicted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        update_valid_q |-> old_sums[k] >= SUM_W'(evicted[k]));
  end

  fill_moves_with_sums :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $changed(fill_q) |-> $past(update_valid_q && !update_evict_q));

  fill_seen_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> fill_seen <= FILL_W'(WINDOW));

  history_no_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take && update_valid_q |-> read_address != update_address_q);

  selected_sums_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid_q |-> update_sums_q == window_q[update_stream_q]
          && update_totals_q == total_q[update_stream_q]);

  crossing_needs_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni) threshold_irq_o |-> $past(
      compare_valid_q
  ));
`endif

endmodule

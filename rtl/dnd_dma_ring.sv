// Output DMA ring state

module dnd_dma_ring #(
    parameter dnd_pkg::build_t BUILD = dnd_pkg::BUILD_DEFAULT
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    // Stream of the block in service
    input  logic               [   dnd_pkg::STREAM_W-1:0]       stream_i,
    // One-hot copy of the stream, where streams past the build's count have no ring
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               [dnd_pkg::MAX_STREAMS-1:0]       select_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output dnd_pkg::ring_cfg_t                                  ring_o,
    output logic               [                    15:0]       producer_o,
    output logic               [                    15:0]       consumer_next_o,
    output logic               [ dnd_pkg::AXI_ADDR_W-1:0]       slot_o,
    input  logic                                                switch_i,
    input  dnd_pkg::ring_cfg_t                                  switch_ring_i,
    input  logic                                                reach_i,
    input  logic                                                advance_i,
    input  logic               [                    15:0]       advance_producer_i,
    input  logic               [ dnd_pkg::AXI_ADDR_W-1:0]       advance_slot_i,
    // Software side, where streams past the build's count have no ring
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               [dnd_pkg::MAX_STREAMS-1:0]       consumer_write_i,
    input  logic               [                    15:0]       consumer_data_i,
    input  logic               [dnd_pkg::MAX_STREAMS-1:0]       switch_clear_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic               [dnd_pkg::MAX_STREAMS-1:0][15:0] producers_o,
    output logic               [dnd_pkg::MAX_STREAMS-1:0][15:0] consumers_o,
    output logic               [dnd_pkg::MAX_STREAMS-1:0]       ring_switch_o,
    output logic               [dnd_pkg::MAX_STREAMS-1:0]       ring_reached_o,
    output logic               [dnd_pkg::MAX_STREAMS-1:0][15:0] old_producers_o
);

  import dnd_pkg::*;

  ring_cfg_t [MAX_STREAMS-1:0]                 rings;
  logic      [MAX_STREAMS-1:0][AXI_ADDR_W-1:0] slots;
  logic      [MAX_STREAMS-1:0][          15:0] consumer_nexts;

  for (genvar stream = 0; stream < MAX_STREAMS; stream++) begin : g_stream
    if (stream < BUILD.streams) begin : g_used
      ring_cfg_t                  ring_q;
      logic      [          15:0] producer_q;
      logic      [          15:0] consumer_q;
      logic      [AXI_ADDR_W-1:0] slot_q;
      logic                       switch_q;
      logic      [          15:0] old_producer_q;
      logic                       selected;
      logic                       consumer_taken;

      assign selected = select_i[stream];
      assign consumer_taken = consumer_write_i[stream] && !switch_q && consumer_data_i < ring_q.slots;

      // A switch restarts the indices and wins over software in the same cycle
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          ring_q         <= '0;
          producer_q     <= '0;
          consumer_q     <= '0;
          slot_q         <= '0;
          switch_q       <= 1'b0;
          old_producer_q <= '0;
        end else if (switch_i && selected) begin
          ring_q     <= switch_ring_i;
          producer_q <= '0;
          consumer_q <= '0;
          slot_q     <= switch_ring_i.base;
          // Adopting the first ring after reset is not reported as a switch
          if (ring_q.slots != '0) begin
            switch_q       <= 1'b1;
            old_producer_q <= producer_q;
          end
        end else begin
          if (advance_i && selected) begin
            producer_q <= advance_producer_i;
            slot_q     <= advance_slot_i;
          end
          if (consumer_taken) begin
            consumer_q <= consumer_data_i;
          end
          if (switch_clear_i[stream]) begin
            switch_q <= 1'b0;
          end
        end
      end

      assign rings[stream]           = ring_q;
      assign slots[stream]           = slot_q;
      assign producers_o[stream]     = producer_q;
      assign consumers_o[stream]     = consumer_q;
      assign consumer_nexts[stream]  = consumer_taken ? consumer_data_i : consumer_q;
      assign ring_switch_o[stream]   = switch_q;
      assign ring_reached_o[stream]  = reach_i && selected;
      assign old_producers_o[stream] = old_producer_q;

`ifndef SYNTHESIS
      a_slot_matches_producer :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          slot_q == ring_q.base + AXI_ADDR_W'(producer_q) * AXI_ADDR_W'(ring_q.stride));
      a_indices_in_ring :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          ring_q.slots == '0 || (producer_q < ring_q.slots && consumer_q < ring_q.slots));
`endif
    end else begin : g_unused
      assign rings[stream]           = '0;
      assign slots[stream]           = '0;
      assign producers_o[stream]     = '0;
      assign consumers_o[stream]     = '0;
      assign consumer_nexts[stream]  = '0;
      assign ring_switch_o[stream]   = 1'b0;
      assign ring_reached_o[stream]  = 1'b0;
      assign old_producers_o[stream] = '0;
    end
  end

  // Select the stream in service
  // The consumer index is given as it will be after a software write in this cycle, because the
  // DMA captures it for the next cycle's ring-full check.
  assign ring_o          = rings[stream_i];
  assign producer_o      = producers_o[stream_i];
  assign consumer_next_o = consumer_nexts[stream_i];
  assign slot_o          = slots[stream_i];

`ifndef SYNTHESIS
  a_stream_exists :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      switch_i || advance_i || reach_i |-> int'(stream_i) < BUILD.streams);
  a_select_matches_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      switch_i || advance_i || reach_i |-> select_i == MAX_STREAMS'(1) << stream_i);
  a_reached_one_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ring_reached_o));
  a_reached_no_advance :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(reach_i && advance_i));
  a_one_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(switch_i && advance_i));
`endif

endmodule

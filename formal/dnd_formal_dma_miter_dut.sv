// Output DMA and its planted fault side by side

module dnd_formal_dma_miter_dut (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  dnd_pkg::time_t                                  now_i,
    input  logic                                            arrival_valid_i,
    input  dnd_pkg::block_ctx_t                             arrival_i,
    input  logic                 [dnd_pkg::MAX_ENGINES-1:0] completion_valid_i,
    input  dnd_pkg::completion_t [dnd_pkg::MAX_ENGINES-1:0] completion_i,
    input  logic                                            fill_drop_i,
    input  logic                 [   dnd_pkg::BUF_ID_W-1:0] fill_buffer_i,
    input  logic                 [ dnd_pkg::BUF_CODE_W-1:0] buf_rdata_i,
    input  dnd_pkg::axi_rsp_t                               axi_rsp_i,
    input  logic                 [dnd_pkg::MAX_STREAMS-1:0] consumer_write_i,
    input  logic                 [                    15:0] consumer_data_i,
    input  logic                 [dnd_pkg::MAX_STREAMS-1:0] switch_clear_i,
    output logic                                            ports_match_o,
    output logic                                            memory_valid_o,
    output logic                                            memory_match_o,
    output logic                                            state_match_o
);

  import dnd_pkg::*;

  typedef struct packed {
    logic                         drop_room;
    logic                         buf_valid;
    buf_access_t                  buffer_access;
    logic                         drain_done;
    logic [BUF_ID_W-1:0]          drain_buffer;
    axi_req_t                     axi_req;
    logic [MAX_STREAMS-1:0][15:0] producer;
    logic [MAX_STREAMS-1:0][15:0] consumer;
    logic [MAX_STREAMS-1:0]       ring_switch;
    logic [MAX_STREAMS-1:0]       ring_reached;
    logic                         ring_reached_epoch;
    logic [MAX_STREAMS-1:0][15:0] old_producer;
    logic                         record_valid;
    record_t                      record;
    dma_events_t                  events;
    logic                         memory_valid;
    memory_counts_t               memory;
  } ports_t;

  ports_t reference;
  ports_t mutant;

  dnd_dma #(
      .BUILD(BUILD_SMALL)
  ) u_reference (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .now_i               (now_i),
      .arrival_valid_i     (arrival_valid_i),
      .arrival_i           (arrival_i),
      .completion_valid_i  (completion_valid_i),
      .completion_i        (completion_i),
      .fill_drop_i         (fill_drop_i),
      .fill_buffer_i       (fill_buffer_i),
      .drop_room_o         (reference.drop_room),
      .buf_valid_o         (reference.buf_valid),
      .buf_o               (reference.buffer_access),
      .buf_rdata_i         (buf_rdata_i),
      .drain_done_o        (reference.drain_done),
      .drain_buffer_o      (reference.drain_buffer),
      .axi_req_o           (reference.axi_req),
      .axi_rsp_i           (axi_rsp_i),
      .consumer_write_i    (consumer_write_i),
      .consumer_data_i     (consumer_data_i),
      .switch_clear_i      (switch_clear_i),
      .producer_o          (reference.producer),
      .consumer_o          (reference.consumer),
      .ring_switch_o       (reference.ring_switch),
      .ring_reached_o      (reference.ring_reached),
      .ring_reached_epoch_o(reference.ring_reached_epoch),
      .old_producer_o      (reference.old_producer),
      .record_valid_o      (reference.record_valid),
      .record_o            (reference.record),
      .events_o            (reference.events),
      .memory_valid_o      (reference.memory_valid),
      .memory_o            (reference.memory)
  );

  dnd_dma_mutant #(
      .BUILD(BUILD_SMALL)
  ) u_mutant (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .now_i               (now_i),
      .arrival_valid_i     (arrival_valid_i),
      .arrival_i           (arrival_i),
      .completion_valid_i  (completion_valid_i),
      .completion_i        (completion_i),
      .fill_drop_i         (fill_drop_i),
      .fill_buffer_i       (fill_buffer_i),
      .drop_room_o         (mutant.drop_room),
      .buf_valid_o         (mutant.buf_valid),
      .buf_o               (mutant.buffer_access),
      .buf_rdata_i         (buf_rdata_i),
      .drain_done_o        (mutant.drain_done),
      .drain_buffer_o      (mutant.drain_buffer),
      .axi_req_o           (mutant.axi_req),
      .axi_rsp_i           (axi_rsp_i),
      .consumer_write_i    (consumer_write_i),
      .consumer_data_i     (consumer_data_i),
      .switch_clear_i      (switch_clear_i),
      .producer_o          (mutant.producer),
      .consumer_o          (mutant.consumer),
      .ring_switch_o       (mutant.ring_switch),
      .ring_reached_o      (mutant.ring_reached),
      .ring_reached_epoch_o(mutant.ring_reached_epoch),
      .old_producer_o      (mutant.old_producer),
      .record_valid_o      (mutant.record_valid),
      .record_o            (mutant.record),
      .events_o            (mutant.events),
      .memory_valid_o      (mutant.memory_valid),
      .memory_o            (mutant.memory)
  );

  // Compare the ports, the memory counts apart
  ports_t reference_masked;
  ports_t mutant_masked;

  always_comb begin
    reference_masked        = reference;
    mutant_masked           = mutant;
    reference_masked.memory = '0;
    mutant_masked.memory    = '0;
  end

  assign ports_match_o  = reference_masked == mutant_masked;
  assign memory_valid_o = reference.memory_valid;
  assign memory_match_o = reference.memory == mutant.memory;

  // Compare every register but the memory counts of the output
  logic dma_match;
  logic queue_match;
  logic fetch_match;
  logic words_match;
  logic packer_match;
  logic writer_match;
  logic bursts_match;
  logic slice_match;
  logic queue_array_match;
  logic fifo_array_match;

  assign dma_match = u_reference.state_q == u_mutant.state_q
                  && u_reference.ring_changed_q == u_mutant.ring_changed_q
                  && u_reference.head_change_q == u_mutant.head_change_q
                  && u_reference.head_epoch_q == u_mutant.head_epoch_q
                  && u_reference.stream_select_q == u_mutant.stream_select_q
                  && u_reference.service_ring_q == u_mutant.service_ring_q
                  && u_reference.service_producer_q == u_mutant.service_producer_q
                  && u_reference.service_consumer_q == u_mutant.service_consumer_q
                  && u_reference.service_slot_q == u_mutant.service_slot_q
                  && u_reference.next_producer_q == u_mutant.next_producer_q
                  && u_reference.wraps_q == u_mutant.wraps_q
                  && u_reference.next_low_q == u_mutant.next_low_q
                  && u_reference.next_carry_q == u_mutant.next_carry_q
                  && u_reference.record_low_q == u_mutant.record_low_q
                  && u_reference.record_carry_q == u_mutant.record_carry_q
                  && u_reference.switched_q == u_mutant.switched_q
                  && u_reference.drain_time_q == u_mutant.drain_time_q
                  && u_reference.write_error_q == u_mutant.write_error_q
                  && u_reference.record_q == u_mutant.record_q
                  && u_reference.record_valid_q == u_mutant.record_valid_q
                  && u_reference.drain_done_q == u_mutant.drain_done_q
                  && u_reference.drain_buffer_q == u_mutant.drain_buffer_q
                  && u_reference.events_q == u_mutant.events_q
                  && u_reference.memory_valid_q == u_mutant.memory_valid_q;

  assign queue_match = u_reference.u_queue.write_q == u_mutant.u_queue.write_q
                    && u_reference.u_queue.read_q == u_mutant.u_queue.read_q
                    && u_reference.u_queue.level_q == u_mutant.u_queue.level_q
                    && u_reference.u_queue.drop_level_q == u_mutant.u_queue.drop_level_q
                    && u_reference.u_queue.head_q == u_mutant.u_queue.head_q
                    && u_reference.u_queue.drop_room_q == u_mutant.u_queue.drop_room_q
                    && u_reference.u_queue.done_q == u_mutant.u_queue.done_q
                    && u_reference.u_queue.fill_dropped_q == u_mutant.u_queue.fill_dropped_q;

  assign fetch_match = u_reference.u_fetch.active_q == u_mutant.u_fetch.active_q
                    && u_reference.u_fetch.buffer_q == u_mutant.u_fetch.buffer_q
                    && u_reference.u_fetch.segment_start_q == u_mutant.u_fetch.segment_start_q
                    && u_reference.u_fetch.segment_end_q == u_mutant.u_fetch.segment_end_q
                    && u_reference.u_fetch.word_q == u_mutant.u_fetch.word_q
                    && u_reference.u_fetch.segments_q == u_mutant.u_fetch.segments_q
                    && u_reference.u_fetch.credit_q == u_mutant.u_fetch.credit_q
                    && u_reference.u_fetch.pipe_valid_q == u_mutant.u_fetch.pipe_valid_q
                    && u_reference.u_fetch.pipe_q == u_mutant.u_fetch.pipe_q
                    && u_reference.u_fetch.checked_valid_q == u_mutant.u_fetch.checked_valid_q
                    && u_reference.u_fetch.checked_data_q == u_mutant.u_fetch.checked_data_q
                    && u_reference.u_fetch.checked_slice_q == u_mutant.u_fetch.checked_slice_q
                    && u_reference.u_fetch.corrected_q == u_mutant.u_fetch.corrected_q
                    && u_reference.u_fetch.uncorrectable_q == u_mutant.u_fetch.uncorrectable_q
                    && u_reference.u_fetch.memory_q == u_mutant.u_fetch.memory_q;

  assign words_match = u_reference.u_fetch.u_words.write_q == u_mutant.u_fetch.u_words.write_q
                    && u_reference.u_fetch.u_words.read_q == u_mutant.u_fetch.u_words.read_q
                    && u_reference.u_fetch.u_words.count_q == u_mutant.u_fetch.u_words.count_q;

  assign packer_match = u_reference.u_packer.hold_q == u_mutant.u_packer.hold_q
                     && u_reference.u_packer.fill_q == u_mutant.u_packer.fill_q
                     && u_reference.u_packer.flush_q == u_mutant.u_packer.flush_q;

  assign writer_match = u_reference.u_writer.busy_q == u_mutant.u_writer.busy_q
                     && u_reference.u_writer.record_q == u_mutant.u_writer.record_q
                     && u_reference.u_writer.addr_low_q == u_mutant.u_writer.addr_low_q
                     && u_reference.u_writer.addr_high_q == u_mutant.u_writer.addr_high_q
                     && u_reference.u_writer.addr_carry_q == u_mutant.u_writer.addr_carry_q
                     && u_reference.u_writer.beats_q == u_mutant.u_writer.beats_q
                     && u_reference.u_writer.plan_valid_q == u_mutant.u_writer.plan_valid_q
                     && u_reference.u_writer.plan_beats_q == u_mutant.u_writer.plan_beats_q
                     && u_reference.u_writer.aw_valid_q == u_mutant.u_writer.aw_valid_q
                     && u_reference.u_writer.aw_q == u_mutant.u_writer.aw_q
                     && u_reference.u_writer.aw_burst_q == u_mutant.u_writer.aw_burst_q
                     && u_reference.u_writer.pending_q == u_mutant.u_writer.pending_q
                     && u_reference.u_writer.error_q == u_mutant.u_writer.error_q
                     && u_reference.u_writer.beat_q == u_mutant.u_writer.beat_q;

  assign bursts_match = u_reference.u_writer.u_bursts.write_q == u_mutant.u_writer.u_bursts.write_q
                     && u_reference.u_writer.u_bursts.read_q == u_mutant.u_writer.u_bursts.read_q
                     && u_reference.u_writer.u_bursts.count_q == u_mutant.u_writer.u_bursts.count_q;

  assign slice_match =
      u_reference.u_writer.u_w_slice.main_valid_q == u_mutant.u_writer.u_w_slice.main_valid_q
      && u_reference.u_writer.u_w_slice.main_data_q == u_mutant.u_writer.u_w_slice.main_data_q
      && u_reference.u_writer.u_w_slice.spare_valid_q == u_mutant.u_writer.u_w_slice.spare_valid_q
      && u_reference.u_writer.u_w_slice.spare_data_q == u_mutant.u_writer.u_w_slice.spare_data_q;

  // Compare the rings of the built streams
  logic [BUILD_SMALL.streams-1:0] ring_match;

  for (genvar stream = 0; stream < BUILD_SMALL.streams; stream++) begin : g_ring
    assign ring_match[stream] =
        u_reference.u_ring.g_stream[stream].g_used.ring_q
        == u_mutant.u_ring.g_stream[stream].g_used.ring_q
        && u_reference.u_ring.g_stream[stream].g_used.producer_q
        == u_mutant.u_ring.g_stream[stream].g_used.producer_q
        && u_reference.u_ring.g_stream[stream].g_used.consumer_q
        == u_mutant.u_ring.g_stream[stream].g_used.consumer_q
        && u_reference.u_ring.g_stream[stream].g_used.slot_q
        == u_mutant.u_ring.g_stream[stream].g_used.slot_q
        && u_reference.u_ring.g_stream[stream].g_used.switch_q
        == u_mutant.u_ring.g_stream[stream].g_used.switch_q
        && u_reference.u_ring.g_stream[stream].g_used.old_producer_q
        == u_mutant.u_ring.g_stream[stream].g_used.old_producer_q;
  end

  // Compare the arrays entry by entry
  always_comb begin
    queue_array_match = 1'b1;
    for (int entry = 0; entry < u_reference.u_queue.DEPTH; entry++) begin
      queue_array_match &=
          u_reference.u_queue.entries_q[entry] == u_mutant.u_queue.entries_q[entry]
          && u_reference.u_queue.settings_q[entry] == u_mutant.u_queue.settings_q[entry];
    end
    for (int buffer = 0; buffer < BUF_COUNT; buffer++) begin
      queue_array_match &=
          u_reference.u_queue.completions_q[buffer] == u_mutant.u_queue.completions_q[buffer];
    end
  end

  always_comb begin
    fifo_array_match = 1'b1;
    for (int entry = 0; entry < u_reference.u_fetch.u_words.DEPTH; entry++) begin
      fifo_array_match &=
          u_reference.u_fetch.u_words.storage[entry] == u_mutant.u_fetch.u_words.storage[entry];
    end
    for (int entry = 0; entry < u_reference.u_writer.u_bursts.DEPTH; entry++) begin
      fifo_array_match &=
          u_reference.u_writer.u_bursts.storage[entry] == u_mutant.u_writer.u_bursts.storage[entry];
    end
  end

  assign state_match_o = dma_match && queue_match && queue_array_match && ring_match == '1
                      && fetch_match && words_match && packer_match && writer_match && bursts_match
                      && slice_match && fifo_array_match;

endmodule

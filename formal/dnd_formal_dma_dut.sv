// Output DMA under proof

module dnd_formal_dma_dut (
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
    output logic                                            record_valid_o,
    output dnd_pkg::dma_events_t                            events_o,
    output logic                 [                     2:0] state_o,
    output logic                                            finish_o,
    output logic                                            discard_o,
    output logic                                            record_start_o,
    output logic                                            pop_o,
    output logic                                            overflow_o,
    output logic                                            arrival_push_o,
    output logic                                            memory_valid_o,
    output logic                                            dropped_o
);

  dnd_dma #(
      .BUILD(dnd_pkg::BUILD_SMALL)
  ) u_dma (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .now_i               (now_i),
      .arrival_valid_i     (arrival_valid_i),
      .arrival_i           (arrival_i),
      .completion_valid_i  (completion_valid_i),
      .completion_i        (completion_i),
      .fill_drop_i         (fill_drop_i),
      .fill_buffer_i       (fill_buffer_i),
      .buf_valid_o         (),
      .buf_o               (),
      .buf_rdata_i         (buf_rdata_i),
      .drain_done_o        (),
      .drain_buffer_o      (),
      .axi_req_o           (),
      .axi_rsp_i           (axi_rsp_i),
      .consumer_write_i    (consumer_write_i),
      .consumer_data_i     (consumer_data_i),
      .switch_clear_i      (switch_clear_i),
      .producer_o          (),
      .consumer_o          (),
      .ring_switch_o       (),
      .ring_reached_o      (),
      .ring_reached_epoch_o(),
      .old_producer_o      (),
      .record_valid_o      (record_valid_o),
      .record_o            (),
      .events_o            (events_o),
      .memory_valid_o      (memory_valid_o),
      .memory_o            ()
  );

  // Tap the service state and the queue
  assign state_o        = u_dma.state_q;
  assign finish_o       = u_dma.finish;
  assign discard_o      = u_dma.discard;
  assign record_start_o = u_dma.record_start;
  assign pop_o          = u_dma.u_queue.pop_i;
  assign overflow_o     = u_dma.u_queue.overflow_o;
  assign arrival_push_o = u_dma.u_queue.push;
  assign dropped_o      = u_dma.head_dropped;

endmodule

// DMA queue under proof

module dnd_formal_queue_dut (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            arrival_valid_i,
    input  dnd_pkg::block_ctx_t                             arrival_i,
    input  logic                 [dnd_pkg::MAX_ENGINES-1:0] completion_valid_i,
    input  dnd_pkg::completion_t [dnd_pkg::MAX_ENGINES-1:0] completion_i,
    input  logic                                            fill_drop_i,
    input  logic                 [   dnd_pkg::BUF_ID_W-1:0] fill_buffer_i,
    input  logic                                            pop_i,
    output logic                                            head_valid_o,
    output dnd_pkg::block_ctx_t                             head_o,
    output dnd_pkg::completion_t                            head_completion_o,
    output logic                                            head_fill_dropped_o,
    output logic                                            overflow_o,
    output logic                                            push_o,
    output logic                 [                     4:0] level_o,
    output logic                 [                     4:0] drop_level_o,
    output logic                 [                     3:0] read_o,
    output logic                 [                     3:0] write_o,
    output logic                 [  dnd_pkg::BUF_COUNT-1:0] done_o,
    output logic                 [  dnd_pkg::BUF_COUNT-1:0] fill_dropped_o,
    output dnd_pkg::completion_t [  dnd_pkg::BUF_COUNT-1:0] completions_o,
    output dnd_pkg::block_ctx_t  [                    15:0] entry_o
);

  logic head_has_buffer;

  dnd_dma_queue #(
      .BUILD(dnd_pkg::BUILD_SMALL)
  ) u_queue (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .arrival_valid_i    (arrival_valid_i),
      .arrival_i          (arrival_i),
      .completion_valid_i (completion_valid_i),
      .completion_i       (completion_i),
      .fill_drop_i        (fill_drop_i),
      .fill_buffer_i      (fill_buffer_i),
      .head_valid_o       (head_valid_o),
      .head_o             (head_o),
      .head_completion_o  (head_completion_o),
      .head_fill_dropped_o(head_fill_dropped_o),
      .pop_i              (pop_i),
      .release_i          (pop_i && head_has_buffer),
      .release_buffer_i   (head_o.buffer),
      .overflow_o         (overflow_o),
      .drop_room_o        ()
  );

  // Release the buffer of a popped block as the DMA does
  assign head_has_buffer = head_o.drop_reason == dnd_pkg::DROP_NONE;

  // Tap the pointers and levels
  assign push_o          = u_queue.push;
  assign level_o         = u_queue.level_q;
  assign drop_level_o    = u_queue.drop_level_q;
  assign read_o          = u_queue.read_q;
  assign write_o         = u_queue.write_q;
  assign done_o          = u_queue.done_q;
  assign fill_dropped_o  = u_queue.fill_dropped_q;

  for (genvar buffer = 0; buffer < dnd_pkg::BUF_COUNT; buffer++) begin : g_completion
    assign completions_o[buffer] = u_queue.completions_q[buffer];
  end

  // Show each stored entry in the form of the head
  for (genvar slot = 0; slot < 16; slot++) begin : g_entry
    always_comb begin
      entry_o[slot]              = '0;
      entry_o[slot].header       = u_queue.entries_q[slot].header;
      entry_o[slot].stream       = u_queue.entries_q[slot].stream;
      entry_o[slot].arrival_time = u_queue.entries_q[slot].arrival_time;
      entry_o[slot].buffer       = u_queue.entries_q[slot].buffer;
      entry_o[slot].raw_mode     = u_queue.entries_q[slot].raw_mode;
      entry_o[slot].passes       = u_queue.entries_q[slot].passes;
      entry_o[slot].policy       = u_queue.settings_q[slot].policy;
      entry_o[slot].confidence   = u_queue.settings_q[slot].confidence;
      entry_o[slot].ring         = u_queue.entries_q[slot].ring;
      entry_o[slot].ring_change  = u_queue.entries_q[slot].ring_change;
      entry_o[slot].ring_epoch   = u_queue.entries_q[slot].ring_epoch;
      entry_o[slot].multi_header = u_queue.entries_q[slot].multi_header;
      entry_o[slot].drop_reason  = u_queue.entries_q[slot].drop_reason;
    end
  end

endmodule

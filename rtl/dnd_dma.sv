// Output DMA

module dnd_dma #(
    parameter dnd_pkg::build_t BUILD = dnd_pkg::BUILD_DEFAULT,
    parameter int unsigned AXI_DATA_WIDTH = 128,
    parameter type axi_req_t = dnd_pkg::axi_req_t,
    parameter type axi_rsp_t = dnd_pkg::axi_rsp_t,
    parameter type buf_access_t = dnd_pkg::buf_access_t,
    parameter type block_ctx_t = dnd_pkg::block_ctx_t,
    parameter type completion_t = dnd_pkg::completion_t,
    parameter type record_t = dnd_pkg::record_t
) (
    input logic clk_i,
    input logic rst_ni,
    input dnd_pkg::time_t now_i,
    // Blocks in arrival order, and their completions by buffer
    input logic arrival_valid_i,
    input block_ctx_t arrival_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0] completion_valid_i,  // decode-complete of each engine
    input completion_t [dnd_pkg::MAX_ENGINES-1:0] completion_i,
    input logic fill_drop_i,  // dropped at its tlast (from the ingest, at T + D0)
    input logic [dnd_pkg::BUF_ID_W-1:0] fill_buffer_i,
    output logic drop_room_o,  // a drop record of a block whose first beat is now will be queued
    // Buffer reads and release
    output logic buf_valid_o,
    output buf_access_t buf_o,
    input logic [dnd_pkg::BUF_CODE_W-1:0] buf_rdata_i,  // 2 cycles after a read
    output logic drain_done_o,
    output logic [dnd_pkg::BUF_ID_W-1:0] drain_buffer_o,
    // AXI4 write master
    output axi_req_t axi_req_o,
    input axi_rsp_t axi_rsp_i,
    // Ring indices and status, per stream
    input logic [dnd_pkg::MAX_STREAMS-1:0] consumer_write_i,  // software wrote consumer_data_i
    input logic [15:0] consumer_data_i,
    input logic [dnd_pkg::MAX_STREAMS-1:0] switch_clear_i,  // write-one-to-clear of RING_SWITCH
    output logic [dnd_pkg::MAX_STREAMS-1:0][15:0] producer_o,
    output logic [dnd_pkg::MAX_STREAMS-1:0][15:0] consumer_o,
    output logic [dnd_pkg::MAX_STREAMS-1:0] ring_switch_o,
    output logic [dnd_pkg::MAX_STREAMS-1:0] ring_reached_o,  // block carrying a ring change served
    output logic ring_reached_epoch_o,
    output logic [dnd_pkg::MAX_STREAMS-1:0][15:0] old_producer_o,
    // Each record as it is issued, for the statistics
    output logic record_valid_o,
    output record_t record_o,
    output dnd_pkg::dma_events_t events_o,
    // Memory counts of each block that the output is done with
    output logic memory_valid_o,
    output dnd_pkg::memory_counts_t memory_o
);

  import dnd_pkg::*;

  localparam int unsigned BEAT_BYTES = AXI_DATA_WIDTH / 8;
  localparam int unsigned DATA_BYTES = data_rows(BUILD) * data_cols(BUILD);
  localparam int unsigned RAW_BYTES = block_bytes(BUILD);
  localparam int unsigned DATA_BEATS = (DATA_BYTES + BEAT_BYTES - 1) / BEAT_BYTES;
  localparam int unsigned RAW_BEATS = (RAW_BYTES + BEAT_BYTES - 1) / BEAT_BYTES;
  localparam int unsigned LOW_W = AXI_ADDR_W / 2;
  localparam int unsigned HIGH_W = AXI_ADDR_W - LOW_W;
  localparam logic [LOW_W:0] RECORD_OFFSET = (LOW_W + 1)'(record_offset(BUILD));

  // Register layouts of POLICY and CONFIDENCE
  // They are restated here rather than taken from the register map, because the formal runs of
  // the output DMA read its files without the map.
  localparam int unsigned POLICY_FIELD_W = 2;
  localparam int unsigned CUTOFF_LSB = 0;
  localparam int unsigned ROW_LIMIT_LSB = 8;
  localparam int unsigned COL_LIMIT_LSB = 16;

  typedef enum logic [2:0] {
    STATE_IDLE   = 3'd0,
    STATE_RING   = 3'd1,
    STATE_CHECK  = 3'd2,
    STATE_DATA   = 3'd3,
    STATE_BUILD  = 3'd4,
    STATE_RECORD = 3'd5
  } state_e;

  state_e                                    state_q;
  state_e                                    state_d;
  logic                                      head_valid;
  // The bank of a block, and the completion's own tags, are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  block_ctx_t                                head;
  completion_t                               head_completion;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      head_fill_dropped;
  logic                                      head_dropped;
  logic                                      head_has_buffer;
  drop_reason_e                              head_reason;
  logic                                      overflow;
  logic                                      finish;
  logic                                      discard;
  logic                                      ring_switch;
  logic                                      ring_advance;
  logic                                      data_start;
  logic                                      record_start;
  ring_cfg_t                                 current_ring;
  logic           [                    15:0] current_producer;
  logic           [                    15:0] current_consumer_next;
  logic           [          AXI_ADDR_W-1:0] current_slot;
  logic                                      head_stream_built;
  logic                                      ring_changed_q;
  logic                                      head_change_q;
  logic                                      head_epoch_q;
  logic                                      ring_reach;
  logic           [         MAX_STREAMS-1:0] stream_select_q;
  ring_cfg_t                                 service_ring_q;
  logic           [                    15:0] service_producer_q;
  logic           [                    15:0] service_consumer_q;
  logic           [          AXI_ADDR_W-1:0] service_slot_q;
  logic                                      wraps;
  logic           [                    15:0] next_producer;
  logic                                      ring_full;
  logic           [                    15:0] next_producer_q;
  logic                                      wraps_q;
  logic           [               LOW_W-1:0] next_low_q;
  logic                                      next_carry_q;
  logic           [          AXI_ADDR_W-1:0] next_slot;
  logic           [               LOW_W-1:0] record_low_q;
  logic                                      record_carry_q;
  logic           [          AXI_ADDR_W-1:0] record_addr;
  logic                                      switched_q;
  time_t                                     drain_time_q;
  logic                                      write_error_q;
  logic           [                    31:0] head_policy;
  logic           [                    31:0] head_confidence;
  record_t                                   record_d;
  record_t                                   record_q;
  logic                                      record_valid_q;
  logic                                      drain_done_q;
  logic           [            BUF_ID_W-1:0] drain_buffer_q;
  dma_events_t                               events_q;
  logic                                      word_valid;
  logic                                      word_ready;
  logic           [          BUF_WORD_W-1:0] word_data;
  logic           [$clog2(WORD_BYTES+1)-1:0] word_count;
  logic                                      word_last;
  logic                                      beat_valid;
  logic                                      beat_ready;
  logic           [      AXI_DATA_WIDTH-1:0] beat_data;
  logic           [    AXI_DATA_WIDTH/8-1:0] beat_strb;
  logic                                      beat_last;
  logic                                      data_done;
  logic                                      data_error;
  logic                                      record_done;
  logic                                      write_error;
  logic                                      fetch_busy;
  memory_counts_t                            drain_memory;
  memory_counts_t                            block_memory;
  logic                                      memory_valid_q;
  memory_counts_t                            memory_q;

  // Arrival queue and completions
  dnd_dma_queue #(
      .BUILD       (BUILD),
      .block_ctx_t (block_ctx_t),
      .completion_t(completion_t)
  ) u_queue (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .arrival_valid_i    (arrival_valid_i),
      .arrival_i          (arrival_i),
      .completion_valid_i (completion_valid_i),
      .completion_i       (completion_i),
      .fill_drop_i        (fill_drop_i),
      .fill_buffer_i      (fill_buffer_i),
      .head_valid_o       (head_valid),
      .head_o             (head),
      .head_completion_o  (head_completion),
      .head_fill_dropped_o(head_fill_dropped),
      .pop_i              (finish),
      .release_i          (finish && head_has_buffer),
      .release_buffer_i   (head.buffer),
      .overflow_o         (overflow),
      .drop_room_o        (drop_room_o)
  );

  assign head_has_buffer = head.drop_reason == DROP_NONE;
  assign head_dropped = !head_has_buffer || head_fill_dropped;
  assign head_reason = head_has_buffer ? DROP_ENGINE_BUSY : head.drop_reason;

  // Ring state per stream
  dnd_dma_ring #(
      .BUILD(BUILD)
  ) u_ring (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .stream_i          (head.stream),
      .select_i          (stream_select_q),
      .ring_o            (current_ring),
      .producer_o        (current_producer),
      .consumer_next_o   (current_consumer_next),
      .slot_o            (current_slot),
      .switch_i          (ring_switch),
      .switch_ring_i     (head.ring),
      .advance_i         (ring_advance),
      .advance_producer_i(next_producer_q),
      .advance_slot_i    (next_slot),
      .consumer_write_i  (consumer_write_i),
      .consumer_data_i   (consumer_data_i),
      .switch_clear_i    (switch_clear_i),
      .producers_o       (producer_o),
      .consumers_o       (consumer_o),
      .ring_switch_o     (ring_switch_o),
      .reach_i           (ring_reach),
      .ring_reached_o    (ring_reached_o),
      .old_producers_o   (old_producer_o)
  );

  // Compare the head ring one cycle ahead
  // The compare and the stream decode are registered on every cycle and used in STATE_RING, so the
  // switch command reaches the ring registers from flops. STATE_IDLE always comes first, and neither
  // the head nor the selected ring can change between the two states.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_changed_q  <= 1'b0;
      head_change_q   <= 1'b0;
      head_epoch_q    <= 1'b0;
      stream_select_q <= '0;
    end else begin
      ring_changed_q  <= head.ring != current_ring;
      head_change_q   <= head_valid && head.ring_change;
      head_epoch_q    <= head.ring_epoch;
      stream_select_q <= MAX_STREAMS'(1) << head.stream;
    end
  end

  // Report a served block that carries a ring change, switched or not
  assign ring_reach = state_q == STATE_RING && head_change_q;
  assign ring_reached_epoch_o = head_epoch_q;

  // Capture the ring of the head block
  // The copy is taken in STATE_RING as the ring will be after that cycle, with a switch or a
  // software consumer write applied. STATE_CHECK then starts from flops.
  assign head_stream_built = 32'(head.stream) < BUILD.streams;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      service_ring_q     <= '0;
      service_producer_q <= '0;
      service_consumer_q <= '0;
      service_slot_q     <= '0;
    end else if (state_q == STATE_RING) begin
      if (ring_switch && head_stream_built) begin
        service_ring_q     <= head.ring;
        service_producer_q <= '0;
        service_consumer_q <= '0;
        service_slot_q     <= head.ring.base;
      end else begin
        service_ring_q     <= current_ring;
        service_producer_q <= current_producer;
        service_consumer_q <= current_consumer_next;
        service_slot_q     <= current_slot;
      end
    end
  end

  // Find the next slot, counting an unconfigured ring as full
  assign wraps = service_producer_q + 1'b1 == service_ring_q.slots;
  assign next_producer = wraps ? '0 : service_producer_q + 1'b1;
  assign ring_full = service_ring_q.slots == '0 || next_producer == service_consumer_q;

  // Serve the head block
  always_comb begin
    state_d      = state_q;
    finish       = 1'b0;
    discard      = 1'b0;
    ring_switch  = 1'b0;
    ring_advance = 1'b0;
    data_start   = 1'b0;
    record_start = 1'b0;
    unique case (state_q)
      STATE_IDLE: begin
        if (head_valid) begin
          state_d = STATE_RING;
        end
      end
      STATE_RING: begin
        ring_switch = ring_changed_q;
        state_d = STATE_CHECK;
      end
      STATE_CHECK: begin
        if (ring_full) begin
          discard = 1'b1;
          finish  = 1'b1;
          state_d = STATE_IDLE;
        end else if (head_dropped) begin
          state_d = STATE_BUILD;
        end else begin
          data_start = 1'b1;
          state_d = STATE_DATA;
        end
      end
      STATE_DATA: begin
        if (data_done) begin
          state_d = STATE_BUILD;
        end
      end
      STATE_BUILD: begin
        record_start = 1'b1;
        state_d = STATE_RECORD;
      end
      STATE_RECORD: begin
        if (record_done) begin
          ring_advance = 1'b1;
          finish = 1'b1;
          state_d = STATE_IDLE;
        end
      end
      // The state register never holds another value, so coverage skips this arm
      // verilator coverage_off
      default: state_d = STATE_IDLE;
      // verilator coverage_on
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= STATE_IDLE;
      next_producer_q <= '0;
      wraps_q         <= 1'b0;
      next_low_q      <= '0;
      next_carry_q    <= 1'b0;
      record_low_q    <= '0;
      record_carry_q  <= 1'b0;
      switched_q      <= 1'b0;
      drain_time_q    <= '0;
      write_error_q   <= 1'b0;
    end else begin
      state_q <= state_d;

      if (state_q == STATE_RING) begin
        switched_q    <= ring_switch && current_ring.slots != '0;
        drain_time_q  <= '0;
        write_error_q <= 1'b0;
      end

      if (state_q == STATE_CHECK) begin
        next_producer_q <= next_producer;
        wraps_q <= wraps;
        {next_carry_q, next_low_q} <= {1'b0, service_slot_q[LOW_W-1:0]}
            + (LOW_W + 1)'(service_ring_q.stride);
        {record_carry_q, record_low_q} <= {1'b0, service_slot_q[LOW_W-1:0]} + RECORD_OFFSET;
      end

      if (state_q == STATE_DATA && data_done) begin
        drain_time_q  <= now_i;
        write_error_q <= data_error;
      end
    end
  end

  // Finish the slot sums from the registered low halves
  // A 64-bit add does not fit in one cycle, so the low half is added in STATE_CHECK and the carry
  // goes into the high half here. Both operands hold still until the block is finished.
  assign next_slot = wraps_q ? service_ring_q.base
      : {service_slot_q[AXI_ADDR_W-1:LOW_W] + HIGH_W'(next_carry_q), next_low_q};
  assign record_addr = {service_slot_q[AXI_ADDR_W-1:LOW_W] + HIGH_W'(record_carry_q), record_low_q};

  // Read the buffer and pack its bytes into beats
  dnd_dma_fetch #(
      .BUILD       (BUILD),
      .buf_access_t(buf_access_t)
  ) u_fetch (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (data_start),
      .raw_mode_i  (head.raw_mode),
      .buffer_i    (head.buffer),
      .busy_o      (fetch_busy),
      .buf_valid_o (buf_valid_o),
      .buf_o       (buf_o),
      .buf_rdata_i (buf_rdata_i),
      .word_valid_o(word_valid),
      .word_ready_i(word_ready),
      .word_data_o (word_data),
      .word_count_o(word_count),
      .word_last_o (word_last),
      .memory_o    (drain_memory)
  );

  dnd_dma_packer #(
      .BEAT_BYTES(BEAT_BYTES)
  ) u_packer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .word_valid_i(word_valid),
      .word_ready_o(word_ready),
      .word_data_i (word_data),
      .word_count_i(word_count),
      .word_last_i (word_last),
      .beat_valid_o(beat_valid),
      .beat_ready_i(beat_ready),
      .beat_data_o (beat_data),
      .beat_strb_o (beat_strb),
      .beat_last_o (beat_last)
  );

  // Write the data area and the record
  dnd_dma_writer #(
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
      .axi_req_t     (axi_req_t),
      .axi_rsp_t     (axi_rsp_t),
      .record_t      (record_t)
  ) u_writer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .data_start_i  (data_start),
      .record_start_i(record_start),
      .start_addr_i  (record_start ? record_addr : service_slot_q),
      .data_beats_i  (head.raw_mode ? 16'(RAW_BEATS) : 16'(DATA_BEATS)),
      .beat_valid_i  (beat_valid),
      .beat_ready_o  (beat_ready),
      .beat_data_i   (beat_data),
      .beat_strb_i   (beat_strb),
      .beat_last_i   (beat_last),
      .record_i      (record_q),
      .data_done_o   (data_done),
      .data_error_o  (data_error),
      .record_done_o (record_done),
      .write_error_o (write_error),
      .axi_req_o     (axi_req_o),
      .axi_rsp_i     (axi_rsp_i)
  );

  // Add the drain's reads to the corrector's
  // Neither count can wrap, because a block makes far fewer than 65,536 buffer reads.
  assign block_memory.corrected = head_completion.memory.corrected + drain_memory.corrected;
  assign block_memory.uncorrectable = head_completion.memory.uncorrectable
      + drain_memory.uncorrectable;

  // Lay out the settings as their registers
  function automatic logic [31:0] policy_word(erasure_policy_e [MAX_PASSES-1:0] policy);
    logic [31:0] value;
    value = '0;
    for (int pass = 0; pass < MAX_PASSES; pass++) begin
      value[pass*POLICY_FIELD_W+:POLICY_FIELD_W] = policy[pass];
    end
    return value;
  endfunction

  function automatic logic [31:0] confidence_word(confidence_cfg_t confidence);
    logic [31:0] value;
    value = '0;
    value[CUTOFF_LSB+:BYTE_RANK_W] = confidence.cutoff;
    value[ROW_LIMIT_LSB+:LIMIT_W] = confidence.row_limit;
    value[COL_LIMIT_LSB+:LIMIT_W] = confidence.col_limit;
    return value;
  endfunction

  assign head_policy = policy_word(head.policy);
  assign head_confidence = confidence_word(head.confidence);

  // Assemble the record
  always_comb begin
    record_d                    = '0;
    record_d.header             = head.header;
    record_d.arrival_time       = head.arrival_time;
    record_d.stream             = 8'(head.stream);
    record_d.mode               = 8'(head.raw_mode);
    record_d.passes             = 8'(head.passes);
    record_d.policy             = head_policy;
    record_d.confidence         = head_confidence;
    record_d.flags.multi_header = head.multi_header;
    record_d.flags.ring_switch  = switched_q;
    if (head_dropped) begin
      record_d.flags.dropped     = 1'b1;
      record_d.flags.drop_reason = head_reason;
    end else begin
      record_d.decode_time        = head_completion.decode_time;
      record_d.drain_time         = drain_time_q;
      record_d.row_failed         = head_completion.row_failed;
      record_d.col_failed         = head_completion.col_failed;
      record_d.stats              = head_completion.stats;
      record_d.rows_received      = 8'(head_completion.rows_received);
      record_d.flags.over_length  = head_completion.over_length;
      record_d.flags.lost_rows    = head_completion.lost_rows;
      record_d.flags.write_error  = write_error_q;
      record_d.memory             = block_memory;
      record_d.flags.memory_error = block_memory.uncorrectable != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_start) begin
      record_q <= record_d;
    end
  end

  // Register the pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= 1'b0;
      drain_done_q   <= 1'b0;
      drain_buffer_q <= '0;
      events_q       <= '0;
      memory_valid_q <= 1'b0;
      memory_q       <= '0;
    end else begin
      record_valid_q               <= record_start;
      drain_done_q                 <= finish && head_has_buffer;
      drain_buffer_q               <= head.buffer;
      events_q.dropped_queue_full  <= overflow;
      events_q.discarded_ring_full <= discard;
      events_q.write_error         <= write_error;
      memory_valid_q               <= finish && !head_dropped;
      memory_q                     <= discard ? head_completion.memory : record_q.memory;
    end
  end

  assign record_valid_o = record_valid_q;
  assign record_o       = record_q;
  assign drain_done_o   = drain_done_q;
  assign drain_buffer_o = drain_buffer_q;
  assign events_o       = events_q;
  assign memory_valid_o = memory_valid_q;
  assign memory_o       = memory_q;

`ifndef SYNTHESIS
  a_read_own_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      buf_valid_o |-> state_q == STATE_DATA && head_valid && !head_dropped
          && buf_o.buffer == head.buffer);
  a_fetch_done_before_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_start |-> !fetch_busy);
  a_record_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_valid_o |=> !record_valid_o);
  a_head_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != STATE_IDLE |-> head_valid);
  a_service_ring_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == STATE_CHECK |-> service_ring_q == current_ring
          && service_producer_q == current_producer && service_slot_q == current_slot
          && service_consumer_q == consumer_o[head.stream]);
  a_ring_compare_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == STATE_RING |-> ring_changed_q == (head.ring != current_ring)
          && stream_select_q == MAX_STREAMS'(1) << head.stream
          && head_change_q == head.ring_change && head_epoch_q == head.ring_epoch);
  a_reach_built_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_reach |-> head_stream_built);
  a_drain_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_done_o |=> !drain_done_o);
  a_memory_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) memory_valid_o |=> !memory_valid_o);
  a_memory_after_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      finish && !discard && !head_dropped |-> record_q.memory == block_memory);

  // One outcome per block: a ring-full discard or exactly one record
  a_finish_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      finish |-> discard != (state_q == STATE_RECORD));
  a_discard_finishes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) discard |-> finish);
  a_record_from_build :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_start |-> state_q == STATE_BUILD);

  // Every record, dropped or decoded, carries its block's settings and a zero reserved word
  a_record_settings :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid_o |-> record_o.policy == head_policy && record_o.confidence == head_confidence);
  a_record_reserved_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid_o |-> record_o.reserved == '0);
`endif

endmodule

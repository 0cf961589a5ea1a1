// Ingest block admission

module dnd_ingest_admission #(
    parameter dnd_pkg::build_t BUILD = dnd_pkg::BUILD_DEFAULT,
    parameter type header_req_t = dnd_pkg::header_req_t,
    parameter type cfg_t = dnd_pkg::cfg_t,
    parameter type block_ctx_t = dnd_pkg::block_ctx_t
) (
    input logic clk_i,
    input logic rst_ni,
    input header_req_t header_req_i,
    input logic ready_i,
    input logic first_i,
    // The thresholds of the configuration belong to the statistics.
    // verilator lint_off UNUSEDSIGNAL
    input cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [dnd_pkg::MAX_STREAMS-1:0] ring_pending_i,
    input logic [dnd_pkg::MAX_STREAMS-1:0] ring_epoch_i,
    input dnd_pkg::time_t now_i,
    input logic free_valid_i,
    input logic [dnd_pkg::BUF_ID_W-1:0] free_buffer_i,
    input logic [dnd_pkg::BANK_COUNT-1:0] bank_busy_i,  // banks not built read as busy
    input logic drop_room_i,
    output logic admit_o,
    output logic [dnd_pkg::BANK_W-1:0] free_bank_o,
    output logic record_drop_o,
    output logic header_found_o,
    output logic stream_ok_o,
    output logic header_stale_o,
    output logic arrival_valid_o,
    output block_ctx_t arrival_o,
    output logic [dnd_pkg::MAX_STREAMS-1:0] ring_capture_o
);

  localparam int unsigned STREAM_W = dnd_pkg::STREAM_W;

  logic first;
  logic header_found;
  logic [dnd_pkg::HEADER_W-1:0] header;
  logic header_multi;
  logic [dnd_pkg::HEADER_STREAM_W-1:0] stream_tag;
  logic [STREAM_W-1:0] stream;
  logic stream_ok;
  logic bank_free;
  logic [dnd_pkg::BANK_W-1:0] free_bank;
  logic admit;
  logic record_drop;
  logic record_room;

  assign first = first_i;

  // Pair headers with blocks
  dnd_ingest_header #(
      .header_req_t(header_req_t)
  ) u_header (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .header_req_i(header_req_i),
      .ready_i     (ready_i),
      .first_beat_i(first),
      .found_o     (header_found),
      .header_o    (header),
      .multi_o     (header_multi),
      .stale_o     (header_stale_o)
  );

  // Admit a block at its first beat
  assign stream_tag = header[dnd_pkg::HEADER_STREAM_LSB+:dnd_pkg::HEADER_STREAM_W];
  assign stream = STREAM_W'(stream_tag);
  assign stream_ok = int'(stream_tag) < int'(BUILD.streams) && cfg_i.ring[stream].slots != '0;
  assign bank_free = !(&bank_busy_i);

  // Take the lowest free bank
  always_comb begin
    free_bank = '0;
    for (int bank = dnd_pkg::BANK_COUNT - 1; bank >= 0; bank--) begin
      if (!bank_busy_i[bank]) free_bank = dnd_pkg::BANK_W'(bank);
    end
  end

  assign record_drop = first && cfg_i.enable && header_found && stream_ok
                    && !(free_valid_i && bank_free);
  assign admit = first && cfg_i.enable && header_found && stream_ok && free_valid_i && bank_free;

  assign admit_o = admit;
  assign free_bank_o = free_bank;
  assign record_drop_o = record_drop;
  assign header_found_o = header_found;
  assign stream_ok_o = stream_ok;

  // Record every admitted block and every drop for want of a buffer or bank
  // The context fields are loaded at every first beat, whether the block gets a record or not, to keep
  // the header pairing and the admission decision off their enable. Only arrival_valid_o and the drop
  // reason wait for the decision. The queue reads the context only with arrival_valid_o.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_valid_o <= 1'b0;
      arrival_o       <= '0;
    end else begin
      arrival_valid_o <= admit || record_drop;
      if (first) begin
        arrival_o.header <= header;
        arrival_o.stream <= stream;
        arrival_o.arrival_time <= now_i;
        arrival_o.buffer <= free_buffer_i;
        arrival_o.bank <= free_bank;
        arrival_o.raw_mode <= cfg_i.raw_mode;
        arrival_o.passes <= cfg_i.passes;
        arrival_o.policy <= cfg_i.policy;
        arrival_o.confidence <= cfg_i.confidence;
        arrival_o.ring <= cfg_i.ring[stream];
        arrival_o.ring_change <= ring_pending_i[stream];
        arrival_o.ring_epoch <= ring_epoch_i[stream];
        arrival_o.multi_header <= header_multi;
      end
      if (admit || record_drop) begin
        arrival_o.drop_reason  <= admit ? dnd_pkg::DROP_NONE
                                : !free_valid_i ? dnd_pkg::DROP_NO_BUFFER : dnd_pkg::DROP_NO_BANK;
      end
    end
  end

  // Report the blocks that carry a ring change
  // Only a block that gets a record captures the change, so a drop record also needs queue room.
  // The report is not registered, because a one-beat block ends in its first cycle and a commit can
  // take effect at its end. Each stream compares the tag itself to keep the stream multiplexers off
  // this path into the commit logic.
  assign record_room = free_valid_i && bank_free || drop_room_i;

  for (genvar s = 0; s < dnd_pkg::MAX_STREAMS; s++) begin : g_capture
    if (s < BUILD.streams) begin : g_built
      assign ring_capture_o[s] = first && cfg_i.enable && header_found
          && stream_tag == dnd_pkg::HEADER_STREAM_W'(s) && cfg_i.ring[s].slots != '0
          && record_room && ring_pending_i[s];
    end else begin : g_unbuilt
      assign ring_capture_o[s] = 1'b0;
    end
  end

  // Assertions
  a_alloc_needs_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit |-> free_valid_i);
  logic free_bank_busy;

  assign free_bank_busy = dnd_ingest_pkg::bank_flag(bank_busy_i, free_bank);

  a_bind_free_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit |-> int'(free_bank) < dnd_pkg::BANK_COUNT && !free_bank_busy);
  a_capture_with_arrival :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_capture_o != '0 |=> arrival_valid_o && arrival_o.ring_change);
  a_capture_with_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_capture_o == ((admit || record_drop && drop_room_i) && ring_pending_i[stream] ?
          dnd_pkg::MAX_STREAMS'(1) << stream : '0));

endmodule

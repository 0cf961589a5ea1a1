// Dandenong-ECC registers

module dnd_regs #(
    parameter dnd_pkg::build_t BUILD = dnd_pkg::BUILD_DEFAULT,
    parameter int unsigned AXI_DATA_WIDTH = 128,
    parameter type apb_req_t = dnd_pkg::apb_req_t,
    parameter type apb_rsp_t = dnd_pkg::apb_rsp_t,
    parameter type cfg_t = dnd_pkg::cfg_t
) (
    input logic clk_i,
    // The assertions sample the reset synchronously, which is harmless.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output logic irq_o,
    output cfg_t cfg_o,
    input logic block_open_i,
    input logic block_end_i,
    input dnd_pkg::time_t now_i,
    output dnd_pkg::time_t timebase_load_o,
    input dnd_pkg::ingest_events_t ingest_events_i,
    input dnd_pkg::dma_events_t dma_events_i,
    input logic memory_valid_i,
    input dnd_pkg::memory_counts_t memory_i,
    output logic [dnd_pkg::MAX_STREAMS-1:0] consumer_write_o,
    output logic [15:0] consumer_data_o,
    output logic [dnd_pkg::MAX_STREAMS-1:0] switch_clear_o,
    input logic [dnd_pkg::MAX_STREAMS-1:0][15:0] producer_i,
    input logic [dnd_pkg::MAX_STREAMS-1:0][15:0] consumer_i,
    input logic [dnd_pkg::MAX_STREAMS-1:0] ring_switch_i,
    input logic [dnd_pkg::MAX_STREAMS-1:0] ring_capture_i,  // from the ingest
    input logic [dnd_pkg::MAX_STREAMS-1:0] ring_reached_i,  // from the output DMA
    input logic ring_reached_epoch_i,
    output logic [dnd_pkg::MAX_STREAMS-1:0] ring_pending_o,
    output logic [dnd_pkg::MAX_STREAMS-1:0] ring_epoch_o,
    input logic [dnd_pkg::MAX_STREAMS-1:0][15:0] old_producer_i,
    output logic [dnd_pkg::STREAM_W-1:0] stats_stream_o,
    input logic [dnd_pkg::STAT_COUNT-1:0][31:0] stats_total_i,
    input logic [dnd_pkg::STAT_COUNT-1:0][31:0] stats_window_i,
    input logic [3:0] stats_fill_i,
    input logic [dnd_pkg::MAX_STREAMS-1:0][dnd_pkg::STAT_COUNT-1:0] stats_crossed_i,
    output logic [dnd_pkg::MAX_STREAMS-1:0][dnd_pkg::STAT_COUNT-1:0] stats_crossed_clear_o,
    input logic threshold_irq_i
);

  import dnd_pkg::*;
  import dnd_regs_pkg::*;

  localparam int unsigned STREAMS = BUILD.streams;
  localparam int unsigned PASS_COUNTS = 2 ** PASS_W;

  typedef logic [PASS_COUNTS-1:0][WORD_W-1:0] latency_table_t;

  // Latency per pass count
  function automatic latency_table_t latency_table();
    latency_table_t table_value;
    table_value = '0;
    for (int passes = 1; passes <= max_passes(BUILD); passes++) begin
      table_value[passes] = decode_latency(BUILD, passes);
    end
    return table_value;
  endfunction

  localparam latency_table_t LATENCY_TABLE = latency_table();

  // Add a block count, stopping at all ones
  function automatic word_t add_saturating(word_t count, logic [STAT_W-1:0] amount);
    logic [WORD_W:0] sum;
    sum = {1'b0, count} + (WORD_W + 1)'(amount);
    return sum[WORD_W] ? '1 : sum[WORD_W-1:0];
  endfunction

  // APB phases
  logic                                            pready_q;
  logic                                            setup;
  logic                                            access;
  logic                                            write_enable;
  address_t                                        address;

  // Address decode
  logic                                            hit;
  logic                                            read_only;
  read_area_e                                      read_area;
  logic                                            stats_read;
  stats_kind_e                                     stats_kind;
  logic        [COUNT_INDEX_W-1:0]                 stats_index;
  logic        [     STREAM_W-1:0]                 stats_stream;
  logic                                            target_ctrl;
  logic                                            target_policy;
  logic                                            target_confidence;
  logic                                            target_commit;
  logic                                            target_int_status;
  logic                                            target_int_enable;
  logic                                            target_inject;
  logic                                            target_load_lo;
  logic                                            target_load_hi;
  logic                                            target_time_lo;
  logic        [   STAT_COUNT-1:0]                 target_threshold;
  logic        [  MAX_STREAMS-1:0]                 target_base_lo;
  logic        [  MAX_STREAMS-1:0]                 target_base_hi;
  logic        [  MAX_STREAMS-1:0]                 target_slots;
  logic        [  MAX_STREAMS-1:0]                 target_stride;
  logic        [  MAX_STREAMS-1:0]                 target_consumer;
  logic        [  MAX_STREAMS-1:0]                 target_ring_status;
  logic        [  MAX_STREAMS-1:0]                 target_crossed;

  // Read response
  word_t                                           read_data;
  logic                                            error;

  // Configuration
  cfg_t                                            shadow;
  cfg_t                                            active;
  logic                                            commit_pending;
  logic                                            commit_done;
  logic                                            commit_error;
  logic                                            reason_passes;
  logic                                            reason_policy;
  logic                                            reason_confidence;
  logic        [  MAX_STREAMS-1:0]                 reason_layout;
  logic        [  MAX_STREAMS-1:0]                 reason_switch;
  logic        [  MAX_STREAMS-1:0]                 ring_pending;

  // Live registers
  time_t                                           load_value_q;
  logic        [  CAUSE_COUNT-1:0]                 int_status_q;
  logic        [  CAUSE_COUNT-1:0]                 int_enable_q;
  logic        [  CAUSE_COUNT-1:0]                 cause;
  logic        [  MAX_STREAMS-1:0][          15:0] producer_previous_q;
  logic        [  MAX_STREAMS-1:0]                 ring_switch_previous_q;
  logic        [  PULSE_COUNT-1:0]                 event_pulse;
  logic        [COUNTER_COUNT-1:0][    WORD_W-1:0] counter_q;
  word_t                                           memory_corrected;
  word_t                                           memory_uncorrectable;
  logic        [  MAX_STREAMS-1:0]                 consumer_write_q;
  logic        [             15:0]                 consumer_data_q;
  logic        [  MAX_STREAMS-1:0]                 switch_clear_q;
  logic        [  MAX_STREAMS-1:0][STAT_COUNT-1:0] crossed_clear_q;

  // PPROT and PSTRB are ignored, every write is a full word
  logic                                            unused_request;
  assign unused_request = ^{apb_req_i.pprot, apb_req_i.pstrb};

  // Track the APB phases
  assign address = apb_req_i.paddr;
  assign setup = apb_req_i.psel && !apb_req_i.penable;
  assign access = apb_req_i.psel && apb_req_i.penable && pready_q;
  assign write_enable = access && apb_req_i.pwrite && !error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
    end else begin
      pready_q <= 1'b1;
    end
  end

  // Decode the address
  dnd_regs_decode #(
      .BUILD(BUILD)
  ) u_decode (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .address_i           (address),
      .hit_o               (hit),
      .read_only_o         (read_only),
      .read_area_o         (read_area),
      .stats_read_o        (stats_read),
      .stats_kind_o        (stats_kind),
      .stats_index_o       (stats_index),
      .stats_stream_o      (stats_stream),
      .target_ctrl_o       (target_ctrl),
      .target_policy_o     (target_policy),
      .target_confidence_o (target_confidence),
      .target_commit_o     (target_commit),
      .target_int_status_o (target_int_status),
      .target_int_enable_o (target_int_enable),
      .target_inject_o     (target_inject),
      .target_load_lo_o    (target_load_lo),
      .target_load_hi_o    (target_load_hi),
      .target_time_lo_o    (target_time_lo),
      .target_threshold_o  (target_threshold),
      .target_base_lo_o    (target_base_lo),
      .target_base_hi_o    (target_base_hi),
      .target_slots_o      (target_slots),
      .target_stride_o     (target_stride),
      .target_consumer_o   (target_consumer),
      .target_ring_status_o(target_ring_status),
      .target_crossed_o    (target_crossed)
  );

  // Read data and errors
  dnd_regs_read #(
      .BUILD         (BUILD),
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
      .cfg_t         (cfg_t)
  ) u_read (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .setup_i            (setup),
      .write_i            (apb_req_i.pwrite),
      .word_index_i       (address[STATS_INDEX_W+1:2]),
      .hit_i              (hit),
      .read_only_i        (read_only),
      .read_area_i        (read_area),
      .stats_read_i       (stats_read),
      .stats_kind_i       (stats_kind),
      .stats_index_i      (stats_index),
      .stats_stream_i     (stats_stream),
      .time_lo_select_i   (target_time_lo),
      .shadow_i           (shadow),
      .active_i           (active),
      .commit_pending_i   (commit_pending),
      .reason_passes_i    (reason_passes),
      .reason_policy_i    (reason_policy),
      .reason_confidence_i(reason_confidence),
      .reason_layout_i    (reason_layout),
      .reason_switch_i    (reason_switch),
      .latency_i          (LATENCY_TABLE[active.passes]),
      .int_status_i       (int_status_q),
      .int_enable_i       (int_enable_q),
      .now_i              (now_i),
      .load_value_i       (load_value_q),
      .counters_i         (counter_q),
      .producer_i         (producer_i),
      .consumer_i         (consumer_i),
      .old_producer_i     (old_producer_i),
      .ring_switch_i      (ring_switch_i),
      .ring_pending_i     (ring_pending),
      .stats_stream_o     (stats_stream_o),
      .stats_total_i      (stats_total_i),
      .stats_window_i     (stats_window_i),
      .stats_fill_i       (stats_fill_i),
      .stats_crossed_i    (stats_crossed_i),
      .read_data_o        (read_data),
      .error_o            (error)
  );

  // Drive the response
  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = pready_q;
    apb_rsp_o.prdata  = read_data;
    apb_rsp_o.pslverr = access && error;
  end

  // Shadow and active configuration
  dnd_regs_config #(
      .BUILD(BUILD),
      .cfg_t(cfg_t)
  ) u_config (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .write_i             (write_enable),
      .write_data_i        (apb_req_i.pwdata),
      .ctrl_select_i       (target_ctrl),
      .policy_select_i     (target_policy),
      .confidence_select_i (target_confidence),
      .inject_select_i     (target_inject),
      .commit_select_i     (target_commit),
      .threshold_select_i  (target_threshold),
      .base_lo_select_i    (target_base_lo),
      .base_hi_select_i    (target_base_hi),
      .slots_select_i      (target_slots),
      .stride_select_i     (target_stride),
      .block_open_i        (block_open_i),
      .block_end_i         (block_end_i),
      .ring_switch_i       (ring_switch_i),
      .ring_capture_i      (ring_capture_i),
      .ring_reached_i      (ring_reached_i),
      .ring_reached_epoch_i(ring_reached_epoch_i),
      .ring_pending_o      (ring_pending),
      .ring_epoch_o        (ring_epoch_o),
      .shadow_o            (shadow),
      .active_o            (active),
      .pending_o           (commit_pending),
      .done_o              (commit_done),
      .error_o             (commit_error),
      .reason_passes_o     (reason_passes),
      .reason_policy_o     (reason_policy),
      .reason_confidence_o (reason_confidence),
      .reason_layout_o     (reason_layout),
      .reason_switch_o     (reason_switch)
  );

  assign cfg_o = active;
  assign ring_pending_o = ring_pending;

  // Timebase load value and interrupt enables
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_value_q <= '0;
      int_enable_q <= '0;
    end else if (write_enable) begin
      if (target_load_lo) load_value_q[WORD_W-1:0] <= apb_req_i.pwdata;
      if (target_load_hi) load_value_q[TIME_W-1:WORD_W] <= apb_req_i.pwdata;
      if (target_int_enable) int_enable_q <= apb_req_i.pwdata[CAUSE_COUNT-1:0];
    end
  end

  assign timebase_load_o = load_value_q;

  // Collect interrupt causes
  always_comb begin
    cause = '0;
    cause[INT_STATUS_COMMIT_DONE_LSB] = commit_done;
    cause[INT_STATUS_COMMIT_ERROR_LSB] = commit_error;
    for (int s = 0; s < STREAMS; s++) begin
      if (producer_i[s] != producer_previous_q[s]) cause[INT_STATUS_PRODUCER_LSB] = 1'b1;
      if (ring_switch_i[s] && !ring_switch_previous_q[s]) cause[INT_STATUS_RING_SWITCH_LSB] = 1'b1;
    end
    cause[INT_STATUS_THRESHOLD_LSB] = threshold_irq_i;
    cause[INT_STATUS_WRITE_ERROR_LSB] = dma_events_i.write_error;
    cause[INT_STATUS_DROP_LSB] = ingest_events_i.dropped_no_header
        || ingest_events_i.dropped_bad_stream || ingest_events_i.dropped_no_buffer
        || ingest_events_i.dropped_no_bank || ingest_events_i.dropped_engine_busy
        || dma_events_i.dropped_queue_full || dma_events_i.discarded_ring_full;
    cause[INT_STATUS_MEMORY_CORRECTED_LSB] = memory_valid_i && memory_i.corrected != '0;
    cause[INT_STATUS_MEMORY_UNCORRECTABLE_LSB] = memory_valid_i && memory_i.uncorrectable != '0;
  end

  // Keep interrupt status, a new cause wins over a clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_status_q           <= '0;
      producer_previous_q    <= '0;
      ring_switch_previous_q <= '0;
    end else begin
      producer_previous_q    <= producer_i;
      ring_switch_previous_q <= ring_switch_i;
      if (write_enable && target_int_status) begin
        int_status_q <= (int_status_q & ~apb_req_i.pwdata[CAUSE_COUNT-1:0]) | cause;
      end else begin
        int_status_q <= int_status_q | cause;
      end
    end
  end

  assign irq_o = |(int_status_q & int_enable_q);

  // Count events and memory reads, saturating
  assign memory_corrected = counter_q[MEMORY_CORRECTED_COUNTER];
  assign memory_uncorrectable = counter_q[MEMORY_UNCORRECTABLE_COUNTER];

  always_comb begin
    event_pulse     = '0;
    event_pulse[0]  = ingest_events_i.discarded_disabled;
    event_pulse[1]  = ingest_events_i.dropped_no_header;
    event_pulse[2]  = ingest_events_i.dropped_bad_stream;
    event_pulse[3]  = ingest_events_i.dropped_no_buffer;
    event_pulse[4]  = ingest_events_i.dropped_no_bank;
    event_pulse[5]  = ingest_events_i.dropped_engine_busy;
    event_pulse[6]  = ingest_events_i.stale_header;
    event_pulse[7]  = ingest_events_i.over_length;
    event_pulse[8]  = dma_events_i.dropped_queue_full;
    event_pulse[9]  = dma_events_i.discarded_ring_full;
    event_pulse[10] = dma_events_i.write_error;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else begin
      for (int index = 0; index < PULSE_COUNT; index++) begin
        if (event_pulse[index] && counter_q[index] != '1) begin
          counter_q[index] <= counter_q[index] + 1'b1;
        end
      end
      if (memory_valid_i) begin
        counter_q[MEMORY_CORRECTED_COUNTER] <= add_saturating(memory_corrected, memory_i.corrected);
        counter_q[MEMORY_UNCORRECTABLE_COUNTER] <= add_saturating(
            memory_uncorrectable, memory_i.uncorrectable
        );
      end
    end
  end

  // Pass ring and statistics writes on, one cycle after the access phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      consumer_write_q <= '0;
      consumer_data_q  <= '0;
      switch_clear_q   <= '0;
      crossed_clear_q  <= '0;
    end else begin
      consumer_write_q <= write_enable ? target_consumer : '0;
      switch_clear_q   <= '0;
      crossed_clear_q  <= '0;
      if (write_enable) begin
        consumer_data_q <= apb_req_i.pwdata[CONSUMER_INDEX_LSB+:CONSUMER_INDEX_WIDTH];
        for (int s = 0; s < STREAMS; s++) begin
          switch_clear_q[s] <= target_ring_status[s] && apb_req_i.pwdata[RING_STATUS_SWITCH_LSB];
          crossed_clear_q[s] <= target_crossed[s]
              ? apb_req_i.pwdata[STAT_CROSSED_COUNTS_LSB+:STAT_CROSSED_COUNTS_WIDTH] : '0;
        end
      end
    end
  end

  assign consumer_write_o      = consumer_write_q;
  assign consumer_data_o       = consumer_data_q;
  assign switch_clear_o        = switch_clear_q;
  assign stats_crossed_clear_o = crossed_clear_q;

  // Assertions
`ifndef SYNTHESIS
  logic at_boundary;

  assign at_boundary = !block_open_i || block_end_i;

  default clocking @(posedge clk_i);
  endclocking

  apb_enable_needs_select :
  assert property (disable iff (!rst_ni) apb_req_i.penable |-> apb_req_i.psel);

  apb_setup_then_access :
  assert property (disable iff (!rst_ni) setup |=> apb_req_i.psel && apb_req_i.penable);

  apb_address_stable :
  assert property (disable iff (!rst_ni) setup |=> $stable({apb_req_i.paddr, apb_req_i.pwrite}));

  apb_write_data_stable :
  assert property (disable iff (!rst_ni) setup && apb_req_i.pwrite |=> $stable(apb_req_i.pwdata));

  apb_wait_held :
  assert property (disable iff (!rst_ni) apb_req_i.penable && !pready_q |=> $stable(address));

  error_in_access_only :
  assert property (disable iff (!rst_ni) apb_rsp_o.pslverr |-> access);

  cfg_changes_at_boundary :
  assert property (disable iff (!rst_ni) $changed(cfg_o) |-> $past(commit_done && at_boundary));

  one_consumer_write :
  assert property (disable iff (!rst_ni) $onehot0(consumer_write_o));

  irq_matches_status :
  assert property (disable iff (!rst_ni) irq_o == |(int_status_q & int_enable_q));

  threshold_irq_has_bit :
  assert property (disable iff (!rst_ni) threshold_irq_i |-> |stats_crossed_i);

  memory_corrected_waits_for_event :
  assert property (disable iff (!rst_ni) !memory_valid_i |=> $stable(memory_corrected));

  memory_uncorrectable_waits_for_event :
  assert property (disable iff (!rst_ni) !memory_valid_i |=> $stable(memory_uncorrectable));

  memory_corrected_never_falls :
  assert property (disable iff (!rst_ni) memory_corrected >= $past(memory_corrected));

  memory_uncorrectable_never_falls :
  assert property (disable iff (!rst_ni) memory_uncorrectable >= $past(memory_uncorrectable));
`endif

endmodule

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

  // The map lists every field, and only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "dnd_regs_map.svh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned WORD_W = APB_DATA_W;
  localparam int unsigned ADDR_W = APB_ADDR_W;
  localparam int unsigned STREAMS = BUILD.streams;
  localparam int unsigned MIN_STRIDE = min_slot_stride(BUILD);
  localparam int unsigned COUNTER_COUNT = 11;
  localparam int unsigned CAUSE_COUNT = 7;
  localparam int unsigned PASS_COUNTS = 2 ** PASS_W;
  localparam int unsigned COUNT_INDEX_W = $clog2(STAT_COUNT);
  localparam int unsigned STATS_SLOTS = 2 ** COUNT_INDEX_W;
  localparam int unsigned AREA_WORDS = 64;
  localparam int unsigned STATS_WORDS = 128;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [ADDR_W-1:0] address_t;

  localparam address_t RING_AREA = RING_BASE_LO_OFFSET;
  localparam address_t STATS_AREA = STAT_TOTAL_OFFSET;
  localparam address_t STATS_END = STATS_AREA + address_t'(STATS_WORDS * 4);
  typedef logic [PASS_COUNTS-1:0][WORD_W-1:0] latency_table_t;

  typedef enum logic [1:0] {
    STATS_TOTAL  = 2'd0,
    STATS_WINDOW = 2'd1,
    STATS_FILL   = 2'd2
  } stats_kind_e;

  typedef enum logic [1:0] {
    AREA_NONE   = 2'd0,
    AREA_GLOBAL = 2'd1,
    AREA_RING   = 2'd2,
    AREA_STATS  = 2'd3
  } read_area_e;

  // Latency per pass count
  function automatic latency_table_t latency_table();
    latency_table_t table_value;
    for (int passes = 0; passes < PASS_COUNTS; passes++) begin
      table_value[passes] = passes >= 1 && passes <= MAX_PASSES ? decode_latency(BUILD, passes) : 0;
    end
    return table_value;
  endfunction

  localparam latency_table_t LATENCY_TABLE = latency_table();

  // Event counter addresses, in the order of event_pulse
  localparam address_t COUNTER_OFFSET[COUNTER_COUNT] = '{
      COUNT_DISCARDED_DISABLED_OFFSET,
      COUNT_DROPPED_NO_HEADER_OFFSET,
      COUNT_DROPPED_BAD_STREAM_OFFSET,
      COUNT_DROPPED_NO_BUFFER_OFFSET,
      COUNT_DROPPED_NO_BANK_OFFSET,
      COUNT_DROPPED_ENGINE_BUSY_OFFSET,
      COUNT_STALE_HEADER_OFFSET,
      COUNT_OVER_LENGTH_OFFSET,
      COUNT_DROPPED_QUEUE_FULL_OFFSET,
      COUNT_DISCARDED_RING_FULL_OFFSET,
      COUNT_WRITE_ERROR_OFFSET
  };

  // APB phases
  logic                                            pready_q;
  logic                                            setup;
  logic                                            access;
  logic                                            write_enable;
  address_t                                        address;

  // Address decode
  logic                                            hit;
  logic                                            read_only;
  logic                                            stats_read;
  stats_kind_e                                     stats_kind;
  logic        [COUNT_INDEX_W-1:0]                 stats_index;
  logic        [     STREAM_W-1:0]                 stats_stream;
  logic                                            target_ctrl;
  logic                                            target_policy;
  logic                                            target_commit;
  logic                                            target_int_status;
  logic                                            target_int_enable;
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

  // Read words by area
  word_t       [   AREA_WORDS-1:0]                 global_words;
  word_t       [   AREA_WORDS-1:0]                 ring_words;
  word_t       [  STATS_WORDS-1:0]                 stats_words;
  read_area_e                                      read_area;

  // Read response
  read_area_e                                      read_area_q;
  word_t                                           global_read_q;
  word_t                                           ring_read_q;
  word_t                                           stats_read_word_q;
  word_t                                           read_data;
  word_t       [  STATS_SLOTS-1:0]                 stats_totals;
  word_t       [  STATS_SLOTS-1:0]                 stats_windows;
  logic                                            error_q;
  logic                                            stats_read_q;
  stats_kind_e                                     stats_kind_q;
  logic        [COUNT_INDEX_W-1:0]                 stats_index_q;
  logic        [     STREAM_W-1:0]                 stats_stream_q;
  word_t                                           stats_value;
  logic        [       WORD_W-1:0]                 time_high_q;

  // Configuration
  cfg_t                                            shadow;
  cfg_t                                            active;
  logic                                            commit_pending;
  logic                                            commit_done;
  logic                                            commit_error;
  logic                                            reason_passes;
  logic                                            reason_policy;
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
  logic        [COUNTER_COUNT-1:0]                 event_pulse;
  logic        [COUNTER_COUNT-1:0][    WORD_W-1:0] counter_q;
  logic        [  MAX_STREAMS-1:0]                 consumer_write_q;
  logic        [             15:0]                 consumer_data_q;
  logic        [  MAX_STREAMS-1:0]                 switch_clear_q;
  logic        [  MAX_STREAMS-1:0][STAT_COUNT-1:0] crossed_clear_q;

  // Word index of an offset within its area
  function automatic int unsigned word_of(address_t offset, address_t area_base);
    return (int'(offset) - int'(area_base)) >> 2;
  endfunction

  // Field views of the configuration
  function automatic word_t ctrl_word(logic enable, logic raw_mode, logic [PASS_W-1:0] passes);
    word_t value;
    value = '0;
    value[CTRL_ENABLE_LSB] = enable;
    value[CTRL_RAW_MODE_LSB] = raw_mode;
    value[CTRL_PASSES_LSB+:CTRL_PASSES_WIDTH] = passes;
    return value;
  endfunction

  function automatic word_t policy_word(erasure_policy_e [MAX_PASSES-1:0] policy);
    word_t value;
    value = '0;
    for (int pass = 0; pass < MAX_PASSES; pass++) begin
      value[POLICY_PASS1_LSB+pass*POLICY_PASS1_WIDTH+:POLICY_PASS1_WIDTH] = policy[pass];
    end
    return value;
  endfunction

  // PPROT and PSTRB are ignored, every write is a full word
  logic unused_request;
  assign unused_request = ^{apb_req_i.pprot, apb_req_i.pstrb};

  // Track the APB phases
  assign address = apb_req_i.paddr;
  assign setup = apb_req_i.psel && !apb_req_i.penable;
  assign access = apb_req_i.psel && apb_req_i.penable && pready_q;
  assign write_enable = access && apb_req_i.pwrite && !error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
    end else begin
      pready_q <= 1'b1;
    end
  end

  // Decode the address
  always_comb begin
    hit                = 1'b0;
    read_only          = 1'b0;
    stats_read         = 1'b0;
    stats_kind         = STATS_TOTAL;
    stats_index        = '0;
    stats_stream       = '0;
    target_ctrl        = 1'b0;
    target_policy      = 1'b0;
    target_commit      = 1'b0;
    target_int_status  = 1'b0;
    target_int_enable  = 1'b0;
    target_load_lo     = 1'b0;
    target_load_hi     = 1'b0;
    target_time_lo     = 1'b0;
    target_threshold   = '0;
    target_base_lo     = '0;
    target_base_hi     = '0;
    target_slots       = '0;
    target_stride      = '0;
    target_consumer    = '0;
    target_ring_status = '0;
    target_crossed     = '0;

    // Global registers
    case (address)
      CTRL_OFFSET: begin
        hit = 1'b1;
        target_ctrl = 1'b1;
      end
      POLICY_OFFSET: begin
        hit = 1'b1;
        target_policy = 1'b1;
      end
      COMMIT_OFFSET: begin
        hit = 1'b1;
        target_commit = 1'b1;
      end
      COMMIT_STATUS_OFFSET: begin
        hit = 1'b1;
        read_only = 1'b1;
      end
      ACTIVE_CTRL_OFFSET: begin
        hit = 1'b1;
        read_only = 1'b1;
      end
      ACTIVE_POLICY_OFFSET: begin
        hit = 1'b1;
        read_only = 1'b1;
      end
      LATENCY_OFFSET: begin
        hit = 1'b1;
        read_only = 1'b1;
      end
      INT_STATUS_OFFSET: begin
        hit = 1'b1;
        target_int_status = 1'b1;
      end
      INT_ENABLE_OFFSET: begin
        hit = 1'b1;
        target_int_enable = 1'b1;
      end
      TIME_LO_OFFSET: begin
        hit = 1'b1;
        read_only = 1'b1;
        target_time_lo = 1'b1;
      end
      TIME_HI_OFFSET: begin
        hit = 1'b1;
        read_only = 1'b1;
      end
      TIME_LOAD_LO_OFFSET: begin
        hit = 1'b1;
        target_load_lo = 1'b1;
      end
      TIME_LOAD_HI_OFFSET: begin
        hit = 1'b1;
        target_load_hi = 1'b1;
      end
      BUILD_GEOMETRY_OFFSET: begin
        hit = 1'b1;
        read_only = 1'b1;
      end
      BUILD_CODE_OFFSET: begin
        hit = 1'b1;
        read_only = 1'b1;
      end
      BUILD_PORTS_OFFSET: begin
        hit = 1'b1;
        read_only = 1'b1;
      end
      RECORD_OFFSET_OFFSET: begin
        hit = 1'b1;
        read_only = 1'b1;
      end
      MIN_SLOT_STRIDE_OFFSET: begin
        hit = 1'b1;
        read_only = 1'b1;
      end
      default: ;
    endcase

    // Thresholds
    for (int k = 0; k < STAT_COUNT; k++) begin
      if (address == THRESHOLD_OFFSET + address_t'(k) * THRESHOLD_STRIDE0) begin
        hit = 1'b1;
        target_threshold[k] = 1'b1;
      end
    end

    // Event counters
    for (int index = 0; index < COUNTER_COUNT; index++) begin
      if (address == COUNTER_OFFSET[index]) begin
        hit = 1'b1;
        read_only = 1'b1;
      end
    end

    // Rings of the built streams
    for (int s = 0; s < STREAMS; s++) begin
      if (address == RING_BASE_LO_OFFSET + address_t'(s) * RING_BASE_LO_STRIDE0) begin
        hit = 1'b1;
        target_base_lo[s] = 1'b1;
      end
      if (address == RING_BASE_HI_OFFSET + address_t'(s) * RING_BASE_HI_STRIDE0) begin
        hit = 1'b1;
        target_base_hi[s] = 1'b1;
      end
      if (address == RING_SLOTS_OFFSET + address_t'(s) * RING_SLOTS_STRIDE0) begin
        hit = 1'b1;
        target_slots[s] = 1'b1;
      end
      if (address == RING_STRIDE_OFFSET + address_t'(s) * RING_STRIDE_STRIDE0) begin
        hit = 1'b1;
        target_stride[s] = 1'b1;
      end
      if (address == CONSUMER_OFFSET + address_t'(s) * CONSUMER_STRIDE0) begin
        hit = 1'b1;
        target_consumer[s] = 1'b1;
      end
      if (address == PRODUCER_OFFSET + address_t'(s) * PRODUCER_STRIDE0) begin
        hit = 1'b1;
        read_only = 1'b1;
      end
      if (address == OLD_PRODUCER_OFFSET + address_t'(s) * OLD_PRODUCER_STRIDE0) begin
        hit = 1'b1;
        read_only = 1'b1;
      end
      if (address == RING_STATUS_OFFSET + address_t'(s) * RING_STATUS_STRIDE0) begin
        hit = 1'b1;
        target_ring_status[s] = 1'b1;
      end
    end

    // Statistics of the built streams, read from the statistics unit
    for (int s = 0; s < STREAMS; s++) begin
      for (int k = 0; k < STAT_COUNT; k++) begin
        if (address == STAT_TOTAL_OFFSET + address_t'(s) * STAT_TOTAL_STRIDE0
            + address_t'(k) * STAT_TOTAL_STRIDE1) begin
          hit = 1'b1;
          read_only = 1'b1;
          stats_read = 1'b1;
          stats_kind = STATS_TOTAL;
          stats_index = COUNT_INDEX_W'(k);
          stats_stream = STREAM_W'(s);
        end
        if (address == STAT_WINDOW_OFFSET + address_t'(s) * STAT_WINDOW_STRIDE0
            + address_t'(k) * STAT_WINDOW_STRIDE1) begin
          hit = 1'b1;
          read_only = 1'b1;
          stats_read = 1'b1;
          stats_kind = STATS_WINDOW;
          stats_index = COUNT_INDEX_W'(k);
          stats_stream = STREAM_W'(s);
        end
      end
      if (address == STAT_FILL_OFFSET + address_t'(s) * STAT_FILL_STRIDE0) begin
        hit = 1'b1;
        read_only = 1'b1;
        stats_read = 1'b1;
        stats_kind = STATS_FILL;
        stats_stream = STREAM_W'(s);
      end
      if (address == STAT_CROSSED_OFFSET + address_t'(s) * STAT_CROSSED_STRIDE0) begin
        hit = 1'b1;
        target_crossed[s] = 1'b1;
      end
    end
  end

  // Gather the global words
  always_comb begin
    int unsigned word;
    global_words = '0;

    global_words[word_of(CTRL_OFFSET, '0)] =
        ctrl_word(shadow.enable, shadow.raw_mode, shadow.passes);
    global_words[word_of(POLICY_OFFSET, '0)] = policy_word(shadow.policy);
    global_words[word_of(COMMIT_OFFSET, '0)][COMMIT_REQUEST_LSB] = commit_pending;

    word = word_of(COMMIT_STATUS_OFFSET, '0);
    global_words[word][COMMIT_STATUS_PASSES_LSB] = reason_passes;
    global_words[word][COMMIT_STATUS_POLICY_LSB] = reason_policy;
    global_words[word][COMMIT_STATUS_RING_LAYOUT_LSB+:MAX_STREAMS] = reason_layout;
    global_words[word][COMMIT_STATUS_RING_SWITCH_LSB+:MAX_STREAMS] = reason_switch;

    global_words[word_of(ACTIVE_CTRL_OFFSET, '0)] =
        ctrl_word(active.enable, active.raw_mode, active.passes);
    global_words[word_of(ACTIVE_POLICY_OFFSET, '0)] = policy_word(active.policy);
    global_words[word_of(LATENCY_OFFSET, '0)] = LATENCY_TABLE[active.passes];
    global_words[word_of(INT_STATUS_OFFSET, '0)][CAUSE_COUNT-1:0] = int_status_q;
    global_words[word_of(INT_ENABLE_OFFSET, '0)][CAUSE_COUNT-1:0] = int_enable_q;
    global_words[word_of(TIME_LO_OFFSET, '0)] = now_i[WORD_W-1:0];
    global_words[word_of(TIME_HI_OFFSET, '0)] = time_high_q;
    global_words[word_of(TIME_LOAD_LO_OFFSET, '0)] = load_value_q[WORD_W-1:0];
    global_words[word_of(TIME_LOAD_HI_OFFSET, '0)] = load_value_q[TIME_W-1:WORD_W];

    word = word_of(BUILD_GEOMETRY_OFFSET, '0);
    global_words[word][BUILD_GEOMETRY_ROWS_LSB+:BUILD_GEOMETRY_ROWS_WIDTH] =
        BUILD_GEOMETRY_ROWS_WIDTH'(BUILD.rows);
    global_words[word][BUILD_GEOMETRY_COLS_LSB+:BUILD_GEOMETRY_COLS_WIDTH] =
        BUILD_GEOMETRY_COLS_WIDTH'(BUILD.cols);

    word = word_of(BUILD_CODE_OFFSET, '0);
    global_words[word][BUILD_CODE_ROW_PARITY_LSB+:BUILD_CODE_ROW_PARITY_WIDTH] =
        BUILD_CODE_ROW_PARITY_WIDTH'(BUILD.row_parity);
    global_words[word][BUILD_CODE_COL_PARITY_LSB+:BUILD_CODE_COL_PARITY_WIDTH] =
        BUILD_CODE_COL_PARITY_WIDTH'(BUILD.col_parity);
    global_words[word][BUILD_CODE_CHIEN_LANES_LSB+:BUILD_CODE_CHIEN_LANES_WIDTH] =
        BUILD_CODE_CHIEN_LANES_WIDTH'(BUILD.chien_lanes);

    word = word_of(BUILD_PORTS_OFFSET, '0);
    global_words[word][BUILD_PORTS_STREAMS_LSB+:BUILD_PORTS_STREAMS_WIDTH] =
        BUILD_PORTS_STREAMS_WIDTH'(BUILD.streams);
    global_words[word][BUILD_PORTS_AXI_DATA_WIDTH_LSB+:BUILD_PORTS_AXI_DATA_WIDTH_WIDTH] =
        BUILD_PORTS_AXI_DATA_WIDTH_WIDTH'(AXI_DATA_WIDTH);

    global_words[word_of(RECORD_OFFSET_OFFSET, '0)] = WORD_W'(record_offset(BUILD));
    global_words[word_of(MIN_SLOT_STRIDE_OFFSET, '0)] = WORD_W'(MIN_STRIDE);

    for (int k = 0; k < STAT_COUNT; k++) begin
      word = word_of(THRESHOLD_OFFSET + address_t'(k) * THRESHOLD_STRIDE0, '0);
      global_words[word][THRESHOLD_VALUE_LSB+:THRESHOLD_VALUE_WIDTH] = shadow.threshold[k];
    end

    for (int index = 0; index < COUNTER_COUNT; index++) begin
      global_words[word_of(COUNTER_OFFSET[index], '0)] = counter_q[index];
    end
  end

  // Gather the ring words of the built streams
  always_comb begin
    int unsigned word;
    ring_words = '0;
    for (int s = 0; s < STREAMS; s++) begin
      word = word_of(RING_BASE_LO_OFFSET + address_t'(s) * RING_BASE_LO_STRIDE0, RING_AREA);
      ring_words[word] = shadow.ring[s].base[WORD_W-1:0];

      word = word_of(RING_BASE_HI_OFFSET + address_t'(s) * RING_BASE_HI_STRIDE0, RING_AREA);
      ring_words[word] = shadow.ring[s].base[AXI_ADDR_W-1:WORD_W];

      word = word_of(RING_SLOTS_OFFSET + address_t'(s) * RING_SLOTS_STRIDE0, RING_AREA);
      ring_words[word][RING_SLOTS_COUNT_LSB+:RING_SLOTS_COUNT_WIDTH] = shadow.ring[s].slots;

      word = word_of(RING_STRIDE_OFFSET + address_t'(s) * RING_STRIDE_STRIDE0, RING_AREA);
      ring_words[word] = shadow.ring[s].stride;

      word = word_of(CONSUMER_OFFSET + address_t'(s) * CONSUMER_STRIDE0, RING_AREA);
      ring_words[word][CONSUMER_INDEX_LSB+:CONSUMER_INDEX_WIDTH] = consumer_i[s];

      word = word_of(PRODUCER_OFFSET + address_t'(s) * PRODUCER_STRIDE0, RING_AREA);
      ring_words[word][PRODUCER_INDEX_LSB+:PRODUCER_INDEX_WIDTH] = producer_i[s];

      word = word_of(OLD_PRODUCER_OFFSET + address_t'(s) * OLD_PRODUCER_STRIDE0, RING_AREA);
      ring_words[word][OLD_PRODUCER_INDEX_LSB+:OLD_PRODUCER_INDEX_WIDTH] = old_producer_i[s];

      word = word_of(RING_STATUS_OFFSET + address_t'(s) * RING_STATUS_STRIDE0, RING_AREA);
      ring_words[word][RING_STATUS_SWITCH_LSB] = ring_switch_i[s];
      ring_words[word][RING_STATUS_PENDING_LSB] = ring_pending[s];
    end
  end

  // Gather the crossing words, the only statistics words held here
  always_comb begin
    int unsigned word;
    stats_words = '0;
    for (int s = 0; s < STREAMS; s++) begin
      word = word_of(STAT_CROSSED_OFFSET + address_t'(s) * STAT_CROSSED_STRIDE0, STATS_AREA);
      stats_words[word][STAT_CROSSED_COUNTS_LSB+:STAT_CROSSED_COUNTS_WIDTH] = stats_crossed_i[s];
    end
  end

  // Pick the area from the upper address bits
  always_comb begin
    read_area = AREA_NONE;
    if (address[1:0] == '0) begin
      if (address < RING_AREA) begin
        read_area = AREA_GLOBAL;
      end else if (address < STATS_AREA) begin
        read_area = AREA_RING;
      end else if (address < STATS_END) begin
        read_area = AREA_STATS;
      end
    end
  end

  // Sample read data and errors in the setup phase
  // Each area's word is registered on its own and the area is picked in the access phase. The
  // paddr input delay leaves too little of the setup cycle for the whole map in one mux.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_area_q       <= AREA_NONE;
      global_read_q     <= '0;
      ring_read_q       <= '0;
      stats_read_word_q <= '0;
      error_q           <= 1'b0;
      stats_read_q      <= 1'b0;
      stats_kind_q      <= STATS_TOTAL;
      stats_index_q     <= '0;
      stats_stream_q    <= '0;
      time_high_q       <= '0;
    end else if (setup) begin
      read_area_q       <= apb_req_i.pwrite ? AREA_NONE : read_area;
      global_read_q     <= global_words[address[7:2]];
      ring_read_q       <= ring_words[address[7:2]];
      stats_read_word_q <= stats_words[address[8:2]];
      error_q           <= !hit || (apb_req_i.pwrite && read_only);
      stats_read_q      <= stats_read && !apb_req_i.pwrite;
      stats_kind_q      <= stats_kind;
      stats_index_q     <= stats_index;
      stats_stream_q    <= stats_stream;
      if (target_time_lo && !apb_req_i.pwrite) begin
        time_high_q <= now_i[TIME_W-1:WORD_W];
      end
    end
  end

  // Pad the statistics words to the index range
  always_comb begin
    stats_totals = '0;
    stats_windows = '0;
    stats_totals[STAT_COUNT-1:0] = stats_total_i;
    stats_windows[STAT_COUNT-1:0] = stats_window_i;
  end

  // Select the stream from a register
  // The statistics unit picks the stream's words in the access phase and returns their values of
  // the setup cycle. The address decode is too long to reach its registers in the setup phase.
  assign stats_stream_o = stats_stream_q;

  // Pick the statistics word, which arrives in the access phase
  always_comb begin
    stats_value = '0;
    unique case (stats_kind_q)
      STATS_TOTAL: stats_value = stats_totals[stats_index_q];
      STATS_WINDOW: stats_value = stats_windows[stats_index_q];
      default: stats_value[STAT_FILL_BLOCKS_LSB+:STAT_FILL_BLOCKS_WIDTH] = stats_fill_i;
    endcase
  end

  // Pick the area word
  always_comb begin
    unique case (read_area_q)
      AREA_GLOBAL: read_data = global_read_q;
      AREA_RING: read_data = ring_read_q;
      AREA_STATS: read_data = stats_read_word_q;
      default: read_data = '0;
    endcase
  end

  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = pready_q;
    apb_rsp_o.prdata  = stats_read_q ? stats_value : read_data;
    apb_rsp_o.pslverr = access && error_q;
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

  // Count events, saturating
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
      for (int index = 0; index < COUNTER_COUNT; index++) begin
        if (event_pulse[index] && counter_q[index] != '1) begin
          counter_q[index] <= counter_q[index] + 1'b1;
        end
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
`endif

endmodule

// Register read path

module dnd_regs_read #(
    parameter dnd_pkg::build_t BUILD = dnd_pkg::BUILD_DEFAULT,
    parameter int unsigned AXI_DATA_WIDTH = 128,
    parameter type cfg_t = dnd_pkg::cfg_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic setup_i,
    input logic write_i,
    input logic [dnd_regs_pkg::STATS_INDEX_W-1:0] word_index_i,
    input logic hit_i,
    input logic read_only_i,
    input dnd_regs_pkg::read_area_e read_area_i,
    input logic stats_read_i,
    input dnd_regs_pkg::stats_kind_e stats_kind_i,
    input logic [dnd_regs_pkg::COUNT_INDEX_W-1:0] stats_index_i,
    input logic [dnd_pkg::STREAM_W-1:0] stats_stream_i,
    input logic time_lo_select_i,
    input cfg_t shadow_i,
    // Only the control, policy and confidence fields of the active copy are read back.
    // verilator lint_off UNUSEDSIGNAL
    input cfg_t active_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic commit_pending_i,
    input logic reason_passes_i,
    input logic reason_policy_i,
    input logic reason_confidence_i,
    input logic [dnd_pkg::MAX_STREAMS-1:0] reason_layout_i,
    input logic [dnd_pkg::MAX_STREAMS-1:0] reason_switch_i,
    input dnd_regs_pkg::word_t latency_i,
    input logic [dnd_regs_pkg::CAUSE_COUNT-1:0] int_status_i,
    input logic [dnd_regs_pkg::CAUSE_COUNT-1:0] int_enable_i,
    input dnd_pkg::time_t now_i,
    input dnd_pkg::time_t load_value_i,
    input dnd_regs_pkg::word_t [dnd_regs_pkg::COUNTER_COUNT-1:0] counters_i,
    input logic [dnd_pkg::MAX_STREAMS-1:0][15:0] producer_i,
    input logic [dnd_pkg::MAX_STREAMS-1:0][15:0] consumer_i,
    input logic [dnd_pkg::MAX_STREAMS-1:0][15:0] old_producer_i,
    input logic [dnd_pkg::MAX_STREAMS-1:0] ring_switch_i,
    input logic [dnd_pkg::MAX_STREAMS-1:0] ring_pending_i,
    output logic [dnd_pkg::STREAM_W-1:0] stats_stream_o,
    input logic [dnd_pkg::STAT_COUNT-1:0][31:0] stats_total_i,
    input logic [dnd_pkg::STAT_COUNT-1:0][31:0] stats_window_i,
    input logic [3:0] stats_fill_i,
    input logic [dnd_pkg::MAX_STREAMS-1:0][dnd_pkg::STAT_COUNT-1:0] stats_crossed_i,
    output dnd_regs_pkg::word_t read_data_o,
    output logic error_o
);

  import dnd_pkg::*;
  import dnd_regs_pkg::*;

  localparam int unsigned STREAMS = BUILD.streams;
  localparam int unsigned MIN_STRIDE = min_slot_stride(BUILD);
  localparam int unsigned STATS_SLOTS = 2 ** COUNT_INDEX_W;

  // Read words by area
  word_t       [   AREA_WORDS-1:0] global_words;
  word_t       [   AREA_WORDS-1:0] ring_words;
  word_t       [  STATS_WORDS-1:0] stats_words;

  // Read response
  read_area_e                      read_area_q;
  word_t                           global_read_q;
  word_t                           ring_read_q;
  word_t                           stats_read_word_q;
  word_t                           read_data;
  word_t       [  STATS_SLOTS-1:0] stats_totals;
  word_t       [  STATS_SLOTS-1:0] stats_windows;
  logic                            error_q;
  logic                            stats_read_q;
  stats_kind_e                     stats_kind_q;
  logic        [COUNT_INDEX_W-1:0] stats_index_q;
  logic        [     STREAM_W-1:0] stats_stream_q;
  word_t                           stats_value;
  logic        [       WORD_W-1:0] time_high_q;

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

  function automatic word_t confidence_word(confidence_cfg_t confidence);
    word_t value;
    value = '0;
    value[CONFIDENCE_CUTOFF_LSB+:CONFIDENCE_CUTOFF_WIDTH] = confidence.cutoff;
    value[CONFIDENCE_ROW_LIMIT_LSB+:CONFIDENCE_ROW_LIMIT_WIDTH] = confidence.row_limit;
    value[CONFIDENCE_COL_LIMIT_LSB+:CONFIDENCE_COL_LIMIT_WIDTH] = confidence.col_limit;
    return value;
  endfunction

  function automatic word_t inject_word(inject_cfg_t inject);
    word_t value;
    value = '0;
    value[INJECT_ENABLE_LSB] = inject.enable;
    value[INJECT_WORD_LSB+:INJECT_WORD_WIDTH] = inject.word;
    value[INJECT_BIT_A_LSB+:INJECT_BIT_A_WIDTH] = inject.bit_a;
    value[INJECT_BIT_B_LSB+:INJECT_BIT_B_WIDTH] = inject.bit_b;
    return value;
  endfunction

  // Gather the global words
  always_comb begin
    int unsigned word;
    global_words = '0;

    global_words[word_of(CTRL_OFFSET, '0)] =
        ctrl_word(shadow_i.enable, shadow_i.raw_mode, shadow_i.passes);
    global_words[word_of(POLICY_OFFSET, '0)] = policy_word(shadow_i.policy);
    global_words[word_of(COMMIT_OFFSET, '0)][COMMIT_REQUEST_LSB] = commit_pending_i;

    word = word_of(COMMIT_STATUS_OFFSET, '0);
    global_words[word][COMMIT_STATUS_PASSES_LSB] = reason_passes_i;
    global_words[word][COMMIT_STATUS_POLICY_LSB] = reason_policy_i;
    global_words[word][COMMIT_STATUS_CONFIDENCE_LSB] = reason_confidence_i;
    global_words[word][COMMIT_STATUS_RING_LAYOUT_LSB+:MAX_STREAMS] = reason_layout_i;
    global_words[word][COMMIT_STATUS_RING_SWITCH_LSB+:MAX_STREAMS] = reason_switch_i;

    global_words[word_of(ACTIVE_CTRL_OFFSET, '0)] =
        ctrl_word(active_i.enable, active_i.raw_mode, active_i.passes);
    global_words[word_of(ACTIVE_POLICY_OFFSET, '0)] = policy_word(active_i.policy);
    global_words[word_of(LATENCY_OFFSET, '0)] = latency_i;
    global_words[word_of(CONFIDENCE_OFFSET, '0)] = confidence_word(shadow_i.confidence);
    global_words[word_of(ACTIVE_CONFIDENCE_OFFSET, '0)] = confidence_word(active_i.confidence);
    global_words[word_of(INT_STATUS_OFFSET, '0)][CAUSE_COUNT-1:0] = int_status_i;
    global_words[word_of(INT_ENABLE_OFFSET, '0)][CAUSE_COUNT-1:0] = int_enable_i;
    global_words[word_of(INJECT_OFFSET, '0)] = inject_word(shadow_i.inject);
    global_words[word_of(TIME_LO_OFFSET, '0)] = now_i[WORD_W-1:0];
    global_words[word_of(TIME_HI_OFFSET, '0)] = time_high_q;
    global_words[word_of(TIME_LOAD_LO_OFFSET, '0)] = load_value_i[WORD_W-1:0];
    global_words[word_of(TIME_LOAD_HI_OFFSET, '0)] = load_value_i[TIME_W-1:WORD_W];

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
    global_words[word][BUILD_PORTS_ENGINES_LSB+:BUILD_PORTS_ENGINES_WIDTH] =
        BUILD_PORTS_ENGINES_WIDTH'(BUILD.engines);
    global_words[word][BUILD_PORTS_AXI_DATA_WIDTH_LSB+:BUILD_PORTS_AXI_DATA_WIDTH_WIDTH] =
        BUILD_PORTS_AXI_DATA_WIDTH_WIDTH'(AXI_DATA_WIDTH);

    global_words[word_of(RECORD_OFFSET_OFFSET, '0)] = WORD_W'(record_offset(BUILD));
    global_words[word_of(MIN_SLOT_STRIDE_OFFSET, '0)] = WORD_W'(MIN_STRIDE);

    for (int k = 0; k < STAT_COUNT; k++) begin
      word = word_of(THRESHOLD_OFFSET + address_t'(k) * THRESHOLD_STRIDE0, '0);
      global_words[word][THRESHOLD_VALUE_LSB+:THRESHOLD_VALUE_WIDTH] = shadow_i.threshold[k];
    end

    for (int index = 0; index < COUNTER_COUNT; index++) begin
      global_words[word_of(COUNTER_OFFSET[index], '0)] = counters_i[index];
    end
  end

  // Gather the ring words of the built streams
  always_comb begin
    int unsigned word;
    ring_words = '0;
    for (int s = 0; s < STREAMS; s++) begin
      word = word_of(RING_BASE_LO_OFFSET + address_t'(s) * RING_BASE_LO_STRIDE0, RING_AREA);
      ring_words[word] = shadow_i.ring[s].base[WORD_W-1:0];

      word = word_of(RING_BASE_HI_OFFSET + address_t'(s) * RING_BASE_HI_STRIDE0, RING_AREA);
      ring_words[word] = shadow_i.ring[s].base[AXI_ADDR_W-1:WORD_W];

      word = word_of(RING_SLOTS_OFFSET + address_t'(s) * RING_SLOTS_STRIDE0, RING_AREA);
      ring_words[word][RING_SLOTS_COUNT_LSB+:RING_SLOTS_COUNT_WIDTH] = shadow_i.ring[s].slots;

      word = word_of(RING_STRIDE_OFFSET + address_t'(s) * RING_STRIDE_STRIDE0, RING_AREA);
      ring_words[word] = shadow_i.ring[s].stride;

      word = word_of(CONSUMER_OFFSET + address_t'(s) * CONSUMER_STRIDE0, RING_AREA);
      ring_words[word][CONSUMER_INDEX_LSB+:CONSUMER_INDEX_WIDTH] = consumer_i[s];

      word = word_of(PRODUCER_OFFSET + address_t'(s) * PRODUCER_STRIDE0, RING_AREA);
      ring_words[word][PRODUCER_INDEX_LSB+:PRODUCER_INDEX_WIDTH] = producer_i[s];

      word = word_of(OLD_PRODUCER_OFFSET + address_t'(s) * OLD_PRODUCER_STRIDE0, RING_AREA);
      ring_words[word][OLD_PRODUCER_INDEX_LSB+:OLD_PRODUCER_INDEX_WIDTH] = old_producer_i[s];

      word = word_of(RING_STATUS_OFFSET + address_t'(s) * RING_STATUS_STRIDE0, RING_AREA);
      ring_words[word][RING_STATUS_SWITCH_LSB] = ring_switch_i[s];
      ring_words[word][RING_STATUS_PENDING_LSB] = ring_pending_i[s];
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
    end else if (setup_i) begin
      read_area_q       <= write_i ? AREA_NONE : read_area_i;
      global_read_q     <= global_words[word_index_i[AREA_INDEX_W-1:0]];
      ring_read_q       <= ring_words[word_index_i[AREA_INDEX_W-1:0]];
      stats_read_word_q <= stats_words[word_index_i];
      error_q           <= !hit_i || (write_i && read_only_i);
      stats_read_q      <= stats_read_i && !write_i;
      stats_kind_q      <= stats_kind_i;
      stats_index_q     <= stats_index_i;
      stats_stream_q    <= stats_stream_i;
      if (time_lo_select_i && !write_i) begin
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

  // Return the statistics word or the area word
  assign read_data_o = stats_read_q ? stats_value : read_data;
  assign error_o     = error_q;

  // Assertions
`ifndef SYNTHESIS
  logic time_lo_read;

  assign time_lo_read = setup_i && time_lo_select_i && !write_i;

  default clocking @(posedge clk_i);
  endclocking

  stats_word_in_stats_area :
  assert property (disable iff (!rst_ni) stats_read_q |-> read_area_q == AREA_STATS);

  stats_select_from_setup :
  assert property (disable iff (!rst_ni) !setup_i |=> $stable(stats_stream_o));

  time_high_from_time_lo_read :
  assert property (disable iff (!rst_ni) !time_lo_read |=> $stable(time_high_q));

  write_reads_nothing :
  assert property (disable iff (!rst_ni)
      setup_i && write_i |=> read_area_q == AREA_NONE && !stats_read_q);
`endif

endmodule

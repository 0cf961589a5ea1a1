// Registers, timebase and statistics testbench

`timescale 1ns / 1ps

module tb_regs #(
    parameter int unsigned STREAMS = 8,
    parameter int unsigned ENGINES = 2
);

  import dnd_pkg::*;

  localparam build_t BUILD = '{
      rows: 208,
      cols: 182,
      row_parity: 10,
      col_parity: 16,
      chien_lanes: 8,
      streams: STREAMS,
      engines: ENGINES
  };
  localparam int unsigned AXI_DATA_WIDTH = 128;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned WINDOW = 8;
  localparam int unsigned COUNTERS = 11;
  localparam int unsigned POLICY_FIELDS = 12;
  localparam int unsigned PASS_VALUES = 16;
  localparam logic [31:0] NOT_FOUND = 32'hffff_ffff;

  // Software header lookups
  import "DPI-C" function int unsigned dnd_offset(
    input string register_name,
    input int first,
    input int second
  );
  import "DPI-C" function int dnd_field(
    input string field_name,
    output int unsigned shift,
    output int unsigned mask
  );

  // Ring-change reference
  import "DPI-C" function void dnd_ring_reset();
  import "DPI-C" function int dnd_ring_refuses(
    input int stream,
    input int switch_set
  );
  import "DPI-C" function void dnd_ring_commit(
    input int stream,
    input int slots
  );
  import "DPI-C" function int dnd_ring_admit(
    input int stream,
    input int record
  );
  import "DPI-C" function int dnd_ring_epoch(input int stream);
  import "DPI-C" function void dnd_ring_reach(
    input int stream,
    input int change
  );
  import "DPI-C" function int dnd_ring_pending(input int stream);

  // Memory counter reference
  import "DPI-C" function void dnd_memory_reset();
  import "DPI-C" function int unsigned dnd_memory_add(
    input int unsigned corrected,
    input int unsigned uncorrectable
  );
  import "DPI-C" function int unsigned dnd_memory_count(input int which);

  // Policy and confidence reference
  import "DPI-C" function int dnd_policy_legal(
    input int pass,
    input int policy
  );
  import "DPI-C" function int unsigned dnd_confidence_reset(
    input int row_parity,
    input int col_parity
  );
  import "DPI-C" function int dnd_confidence_legal(
    input int unsigned word,
    input int row_parity,
    input int col_parity
  );
  import "DPI-C" function int unsigned dnd_policy_weighted();

  // Pass count and latency reference
  import "DPI-C" function int dnd_passes_legal(
    input int passes,
    input int engines
  );
  import "DPI-C" function int unsigned dnd_latency(
    input int rows,
    input int cols,
    input int row_parity,
    input int col_parity,
    input int lanes,
    input int passes
  );

  // Clock, reset and cycle count
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    if (rst_n) cycle <= cycle + 1;
  end

  // Stimulus
  logic                                             psel = 1'b0;
  logic                                             penable = 1'b0;
  logic                                             pwrite = 1'b0;
  logic           [           11:0]                 paddr = '0;
  logic           [           31:0]                 pwdata = '0;
  logic                                             block_open = 1'b0;
  logic                                             block_end = 1'b0;
  logic                                             sync_in = 1'b0;
  ingest_events_t                                   ingest_events = '0;
  dma_events_t                                      dma_events = '0;
  logic                                             memory_valid = 1'b0;
  memory_counts_t                                   memory_counts = '0;
  logic           [MAX_STREAMS-1:0][          15:0] producer = '0;
  logic           [MAX_STREAMS-1:0][          15:0] consumer = '0;
  logic           [MAX_STREAMS-1:0]                 ring_switch = '0;
  logic           [MAX_STREAMS-1:0]                 ring_capture = '0;
  logic           [MAX_STREAMS-1:0]                 ring_reached = '0;
  logic                                             ring_reached_epoch = 1'b0;
  logic           [MAX_STREAMS-1:0][          15:0] old_producer = '0;
  logic                                             record_valid = 1'b0;
  record_t                                          record = '0;
  logic                                             dma_ring_on = 1'b0;
  logic           [   STREAM_W-1:0]                 dma_ring_stream = '0;
  logic           [MAX_STREAMS-1:0]                 dma_ring_select = '0;
  logic                                             dma_ring_switch = 1'b0;
  ring_cfg_t                                        dma_ring_fields = '0;

  // Design outputs
  apb_req_t                                         apb_req;
  apb_rsp_t                                         apb_rsp;
  logic                                             irq;
  cfg_t                                             cfg;
  time_t                                            now;
  time_t                                            timebase_load;
  logic           [MAX_STREAMS-1:0]                 consumer_write;
  logic           [           15:0]                 consumer_data;
  logic           [MAX_STREAMS-1:0]                 switch_clear;
  logic           [MAX_STREAMS-1:0]                 pending_out;
  logic           [MAX_STREAMS-1:0]                 epoch_out;
  logic           [   STREAM_W-1:0]                 stats_stream;
  logic           [ STAT_COUNT-1:0][          31:0] stats_total;
  logic           [ STAT_COUNT-1:0][          31:0] stats_window;
  logic           [            3:0]                 stats_fill;
  logic           [MAX_STREAMS-1:0][STAT_COUNT-1:0] stats_crossed;
  logic           [MAX_STREAMS-1:0][STAT_COUNT-1:0] stats_crossed_clear;
  logic                                             threshold_irq;
  logic           [MAX_STREAMS-1:0]                 switch_status;

  // Output ring state
  ring_cfg_t                                        dma_ring;
  logic           [           15:0]                 dma_producer;
  logic           [           15:0]                 dma_consumer_next;
  logic           [ AXI_ADDR_W-1:0]                 dma_slot;
  logic           [MAX_STREAMS-1:0][          15:0] dma_producers;
  logic           [MAX_STREAMS-1:0][          15:0] dma_consumers;
  logic           [MAX_STREAMS-1:0]                 dma_switch_status;
  logic           [MAX_STREAMS-1:0]                 dma_reached;
  logic           [MAX_STREAMS-1:0][          15:0] dma_old_producers;

  // The switch cases take RING_SWITCH from the output's ring state, the other tests drive it directly
  assign switch_status = dma_ring_on ? dma_switch_status : ring_switch;

  always_comb begin
    apb_req         = '0;
    apb_req.psel    = psel;
    apb_req.penable = penable;
    apb_req.pwrite  = pwrite;
    apb_req.paddr   = paddr;
    apb_req.pwdata  = pwdata;
    apb_req.pstrb   = 4'hf;
  end

  // Units under test
  dnd_timebase u_timebase (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .sync_i      (sync_in),
      .load_value_i(timebase_load),
      .now_o       (now)
  );

  dnd_stats #(
      .BUILD(BUILD)
  ) u_stats (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .record_valid_i (record_valid),
      .record_i       (record),
      .read_stream_i  (stats_stream),
      .total_o        (stats_total),
      .window_o       (stats_window),
      .fill_o         (stats_fill),
      .crossed_o      (stats_crossed),
      .crossed_clear_i(stats_crossed_clear),
      .threshold_irq_o(threshold_irq)
  );

  dnd_regs #(
      .BUILD         (BUILD),
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
  ) u_regs (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .apb_req_i            (apb_req),
      .apb_rsp_o            (apb_rsp),
      .irq_o                (irq),
      .cfg_o                (cfg),
      .block_open_i         (block_open),
      .block_end_i          (block_end),
      .now_i                (now),
      .timebase_load_o      (timebase_load),
      .ingest_events_i      (ingest_events),
      .dma_events_i         (dma_events),
      .memory_valid_i       (memory_valid),
      .memory_i             (memory_counts),
      .consumer_write_o     (consumer_write),
      .consumer_data_o      (consumer_data),
      .switch_clear_o       (switch_clear),
      .producer_i           (producer),
      .consumer_i           (consumer),
      .ring_switch_i        (switch_status),
      .ring_capture_i       (ring_capture),
      .ring_reached_i       (ring_reached),
      .ring_reached_epoch_i (ring_reached_epoch),
      .ring_pending_o       (pending_out),
      .ring_epoch_o         (epoch_out),
      .old_producer_i       (old_producer),
      .stats_stream_o       (stats_stream),
      .stats_total_i        (stats_total),
      .stats_window_i       (stats_window),
      .stats_fill_i         (stats_fill),
      .stats_crossed_i      (stats_crossed),
      .stats_crossed_clear_o(stats_crossed_clear),
      .threshold_irq_i      (threshold_irq)
  );

  dnd_dma_ring #(
      .BUILD(BUILD)
  ) u_dma_ring (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .stream_i          (dma_ring_stream),
      .select_i          (dma_ring_select),
      .ring_o            (dma_ring),
      .producer_o        (dma_producer),
      .consumer_next_o   (dma_consumer_next),
      .slot_o            (dma_slot),
      .switch_i          (dma_ring_switch),
      .switch_ring_i     (dma_ring_fields),
      .reach_i           (1'b0),
      .advance_i         (1'b0),
      .advance_producer_i(16'h0),
      .advance_slot_i    ('0),
      .consumer_write_i  (consumer_write),
      .consumer_data_i   (consumer_data),
      .switch_clear_i    (switch_clear),
      .producers_o       (dma_producers),
      .consumers_o       (dma_consumers),
      .ring_switch_o     (dma_switch_status),
      .ring_reached_o    (dma_reached),
      .old_producers_o   (dma_old_producers)
  );

  // Drive after the edge, sample just before it
  clocking cb @(posedge clk);
    default input #1step output #1;
    output psel, penable, pwrite, paddr, pwdata, block_open, block_end, ingest_events, dma_events;
    output memory_valid, memory_counts;
    output producer, consumer, ring_switch, ring_capture, ring_reached, ring_reached_epoch;
    output old_producer, record_valid, record;
    output dma_ring_on, dma_ring_stream, dma_ring_select, dma_ring_switch, dma_ring_fields;
    input apb_rsp, irq, cfg, now, cycle, consumer_write, consumer_data, switch_clear;
    input pending_out, epoch_out;
    input threshold_irq, stats_crossed, stats_crossed_clear, dma_switch_status;
  endclocking

  // Results
  int passed = 0;
  int failed = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("[%0t] FAIL %s", $time, what);
    end
  endfunction

  // Header access
  function automatic logic [11:0] offset(string name, int first = 0, int second = 0);
    int unsigned value = dnd_offset(name, first, second);
    if (value == NOT_FOUND) begin
      failed++;
      $display("FAIL %s missing from the header", name);
      return 12'hffc;
    end
    return 12'(value);
  endfunction

  function automatic logic [31:0] field_mask(string name);
    int unsigned shift;
    int unsigned mask;
    if (dnd_field(name, shift, mask) == 0) begin
      failed++;
      $display("FAIL field %s missing from the header", name);
    end
    return mask;
  endfunction

  function automatic logic [31:0] put(string name, longint unsigned value);
    int unsigned shift;
    int unsigned mask;
    void'(dnd_field(name, shift, mask));
    return 32'(value << shift) & mask;
  endfunction

  function automatic logic [31:0] get(string name, logic [31:0] word);
    int unsigned shift;
    int unsigned mask;
    void'(dnd_field(name, shift, mask));
    return (word & mask) >> shift;
  endfunction

  // APB master
  longint setup_cycle;

  task automatic apb_access(input logic write, input logic [11:0] address, input logic [31:0] data,
                            output logic [31:0] read_data, output logic error);
    cb.psel    <= 1'b1;
    cb.penable <= 1'b0;
    cb.pwrite  <= write;
    cb.paddr   <= address;
    cb.pwdata  <= write ? data : 32'($urandom);
    @(cb);
    setup_cycle = cb.cycle;
    cb.penable <= 1'b1;
    @(cb);
    while (!cb.apb_rsp.pready) @(cb);
    read_data = cb.apb_rsp.prdata;
    error     = cb.apb_rsp.pslverr;
    cb.psel    <= 1'b0;
    cb.penable <= 1'b0;
    cb.paddr   <= 12'($urandom);
    cb.pwrite  <= 1'($urandom);
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data,
                           input bit expect_error = 0);
    logic [31:0] unused;
    logic error;
    apb_access(1'b1, address, data, unused, error);
    check(error == expect_error, $sformatf(
          "write 0x%03x error %0d, expected %0d", address, error, expect_error));
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data,
                          input bit expect_error = 0);
    logic error;
    apb_access(1'b0, address, 32'h0, data, error);
    check(error == expect_error, $sformatf(
          "read 0x%03x error %0d, expected %0d", address, error, expect_error));
  endtask

  task automatic expect_read(input logic [11:0] address, input logic [31:0] expected, string what);
    logic [31:0] data;
    apb_read(address, data);
    check(data === expected, $sformatf(
          "%s at 0x%03x read 0x%08x, expected 0x%08x", what, address, data, expected));
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(cb);
  endtask

  // Reference configuration, as software wrote it
  typedef struct {
    logic [31:0] ctrl;
    logic [31:0] policy;
    logic [31:0] confidence;
    logic [31:0] inject;
    logic [STAT_COUNT-1:0][19:0] threshold;
    logic [MAX_STREAMS-1:0][63:0] base;
    logic [MAX_STREAMS-1:0][15:0] slots;
    logic [MAX_STREAMS-1:0][31:0] stride;
  } soft_cfg_t;

  soft_cfg_t shadow_model;
  soft_cfg_t active_model;
  logic [MAX_STREAMS-1:0] switch_drive = '0;

  // Blocks between the ingest and the output, and the ring each stream has at the output
  typedef struct {
    int stream;
    logic [63:0] base;
    logic [15:0] slots;
    logic [31:0] stride;
    int change;
    bit epoch;
  } flight_t;

  flight_t flight[$];
  logic [MAX_STREAMS-1:0][63:0] output_base = '0;
  logic [MAX_STREAMS-1:0][15:0] output_slots = '0;
  logic [MAX_STREAMS-1:0][31:0] output_stride = '0;

  function automatic int unsigned record_offset_bytes();
    return ((BUILD.rows * BUILD.cols + 255) / 256) * 256;
  endfunction

  function automatic int unsigned min_stride_bytes();
    return record_offset_bytes() + 128;
  endfunction

  function automatic logic [31:0] reset_ctrl();
    return put("CTRL_PASSES", 4);
  endfunction

  function automatic logic [31:0] reset_policy();
    logic [31:0] value;
    value = put("POLICY_PASS1", 1);
    for (int pass = 2; pass <= POLICY_FIELDS; pass++) begin
      value |= put($sformatf("POLICY_PASS%0d", pass), 2);
    end
    return value;
  endfunction

  function automatic logic [31:0] reset_confidence();
    return dnd_confidence_reset(BUILD.row_parity, BUILD.col_parity);
  endfunction

  function automatic logic [31:0] confidence_mask();
    return field_mask("CONFIDENCE_CUTOFF") | field_mask("CONFIDENCE_ROW_LIMIT") |
        field_mask("CONFIDENCE_COL_LIMIT");
  endfunction

  function automatic bit confidence_legal(input logic [31:0] word);
    return dnd_confidence_legal(word, BUILD.row_parity, BUILD.col_parity) != 0;
  endfunction

  function automatic logic [31:0] confidence_word(int cutoff, int row_limit, int col_limit);
    return put("CONFIDENCE_CUTOFF", cutoff) | put("CONFIDENCE_ROW_LIMIT", row_limit) |
        put("CONFIDENCE_COL_LIMIT", col_limit);
  endfunction

  // Draw cutoff and limits that a commit accepts
  function automatic logic [31:0] legal_confidence();
    return confidence_word($urandom_range(8), $urandom_range(BUILD.row_parity),
                           $urandom_range(BUILD.col_parity));
  endfunction

  function automatic bit confidence_matches(input confidence_cfg_t value, input logic [31:0] word);
    return value.cutoff == get("CONFIDENCE_CUTOFF", word)
        && value.row_limit == get("CONFIDENCE_ROW_LIMIT", word)
        && value.col_limit == get("CONFIDENCE_COL_LIMIT", word);
  endfunction

  // Largest pass count that the reference accepts in this build
  function automatic int passes_limit();
    for (int passes = PASS_VALUES - 1; passes > 0; passes--) begin
      if (dnd_passes_legal(passes, ENGINES) != 0) return passes;
    end
    return 0;
  endfunction

  function automatic logic [31:0] latency_of(int passes);
    return dnd_latency(BUILD.rows, BUILD.cols, BUILD.row_parity, BUILD.col_parity,
                       BUILD.chien_lanes, passes);
  endfunction

  function automatic soft_cfg_t reset_model();
    soft_cfg_t value;
    value.ctrl       = reset_ctrl();
    value.policy     = reset_policy();
    value.confidence = reset_confidence();
    value.inject     = '0;
    value.threshold  = '1;
    value.base       = '0;
    value.slots      = '0;
    value.stride     = '0;
    return value;
  endfunction

  function automatic logic [1:0] policy_of(logic [31:0] word, int pass);
    return 2'(get($sformatf("POLICY_PASS%0d", pass + 1), word));
  endfunction

  function automatic bit inject_matches(input inject_cfg_t value, input logic [31:0] word);
    return value.enable == get("INJECT_ENABLE", word) && value.word == get("INJECT_WORD", word)
        && value.bit_a == get("INJECT_BIT_A", word) && value.bit_b == get("INJECT_BIT_B", word);
  endfunction

  // Compare the active struct with the model
  function automatic void check_active(string what);
    bit same;
    same = cb.cfg.enable == get("CTRL_ENABLE", active_model.ctrl) &&
        cb.cfg.raw_mode == get("CTRL_RAW_MODE", active_model.ctrl) &&
        cb.cfg.passes == get("CTRL_PASSES", active_model.ctrl);
    for (int pass = 0; pass < POLICY_FIELDS; pass++) begin
      same &= cb.cfg.policy[pass] == policy_of(active_model.policy, pass);
    end
    same &= confidence_matches(cb.cfg.confidence, active_model.confidence);
    same &= inject_matches(cb.cfg.inject, active_model.inject);
    for (int k = 0; k < STAT_COUNT; k++) same &= cb.cfg.threshold[k] == active_model.threshold[k];
    for (int s = 0; s < MAX_STREAMS; s++) begin
      same &= cb.cfg.ring[s].base == active_model.base[s];
      same &= cb.cfg.ring[s].slots == active_model.slots[s];
      same &= cb.cfg.ring[s].stride == active_model.stride[s];
    end
    check(same, {what, ": active configuration differs from the model"});
  endfunction

  function automatic bit cfg_matches(input cfg_t value, input soft_cfg_t model);
    bit same;
    same = value.enable == get("CTRL_ENABLE", model.ctrl) && value.raw_mode ==
        get("CTRL_RAW_MODE", model.ctrl) && value.passes == get("CTRL_PASSES", model.ctrl);
    for (int pass = 0; pass < POLICY_FIELDS; pass++) begin
      same &= value.policy[pass] == policy_of(model.policy, pass);
    end
    same &= confidence_matches(value.confidence, model.confidence);
    same &= inject_matches(value.inject, model.inject);
    for (int k = 0; k < STAT_COUNT; k++) same &= value.threshold[k] == model.threshold[k];
    for (int s = 0; s < MAX_STREAMS; s++) begin
      same &= value.ring[s].base == model.base[s];
      same &= value.ring[s].slots == model.slots[s];
      same &= value.ring[s].stride == model.stride[s];
    end
    return same;
  endfunction

  task automatic write_shadow(input soft_cfg_t value);
    apb_write(offset("CTRL"), value.ctrl);
    apb_write(offset("POLICY"), value.policy);
    apb_write(offset("CONFIDENCE"), value.confidence);
    apb_write(offset("INJECT"), value.inject);
    for (int k = 0; k < STAT_COUNT; k++) apb_write(offset("THRESHOLD", k), 32'(value.threshold[k]));
    for (int s = 0; s < STREAMS; s++) begin
      apb_write(offset("RING_BASE_LO", s), value.base[s][31:0]);
      apb_write(offset("RING_BASE_HI", s), value.base[s][63:32]);
      apb_write(offset("RING_SLOTS", s), 32'(value.slots[s]));
      apb_write(offset("RING_STRIDE", s), value.stride[s]);
    end
    shadow_model = value;
  endtask

  function automatic logic [31:0] inject_mask();
    return field_mask("INJECT_ENABLE") | field_mask("INJECT_WORD") | field_mask("INJECT_BIT_A") |
        field_mask("INJECT_BIT_B");
  endfunction

  function automatic soft_cfg_t legal_cfg();
    soft_cfg_t value;
    value.ctrl = put("CTRL_ENABLE", $urandom_range(1)) | put("CTRL_RAW_MODE", $urandom_range(1)) |
        put("CTRL_PASSES", $urandom_range(passes_limit(), 1));
    value.policy = '0;
    for (int pass = 0; pass < POLICY_FIELDS; pass++) begin
      int policy;
      do policy = $urandom_range(3); while (dnd_policy_legal(pass, policy) == 0);
      value.policy |= put($sformatf("POLICY_PASS%0d", pass + 1), policy);
    end
    value.confidence = legal_confidence();
    value.inject = $urandom & inject_mask();
    for (int k = 0; k < STAT_COUNT; k++) value.threshold[k] = 20'($urandom);
    value.base   = '0;
    value.slots  = '0;
    value.stride = '0;
    for (int s = 0; s < STREAMS; s++) begin
      value.base[s]   = {32'($urandom), 32'($urandom)} & ~64'hff;
      value.slots[s]  = 16'($urandom_range(64, 1));
      value.stride[s] = min_stride_bytes() + 256 * $urandom_range(16);
      value.stride[s] = (value.stride[s] + 255) & ~32'hff;
    end
    return value;
  endfunction

  // Reference of the commit instants
  // The active copy may change only in the cycle after an instant.
  bit            shadow_address           [logic [11:0]];
  logic   [11:0] commit_address;
  logic   [31:0] commit_request_mask;
  bit            monitor_on = 1'b0;
  bit            commit_waiting = 1'b0;
  bit            shadow_written = 1'b0;
  bit            commit_effect = 1'b0;
  longint        commit_effect_cycle = -1;
  longint        commit_access_cycle = -1;
  int            commit_effects = 0;
  cfg_t          cfg_before;

  task automatic start_commit_monitor();
    commit_address = offset("COMMIT");
    commit_request_mask = field_mask("COMMIT_REQUEST");
    shadow_address[offset("CTRL")] = 1'b1;
    shadow_address[offset("POLICY")] = 1'b1;
    shadow_address[offset("CONFIDENCE")] = 1'b1;
    shadow_address[offset("INJECT")] = 1'b1;
    for (int k = 0; k < STAT_COUNT; k++) shadow_address[offset("THRESHOLD", k)] = 1'b1;
    for (int s = 0; s < STREAMS; s++) begin
      shadow_address[offset("RING_BASE_LO", s)] = 1'b1;
      shadow_address[offset("RING_BASE_HI", s)] = 1'b1;
      shadow_address[offset("RING_SLOTS", s)]   = 1'b1;
      shadow_address[offset("RING_STRIDE", s)]  = 1'b1;
    end
    cfg_before = cb.cfg;
    monitor_on = 1'b1;
  endtask

  always @(cb) begin
    if (monitor_on) begin
      bit access;
      bit request;
      access  = psel && penable && cb.apb_rsp.pready;
      request = access && pwrite && paddr == commit_address && (pwdata & commit_request_mask) != 0;

      // Check the active copy against the instant of the cycle before
      if (cb.cfg != cfg_before && !commit_effect) begin
        check(1'b0, $sformatf(
              "active configuration changed in cycle %0d without a commit instant", cb.cycle));
      end
      cfg_before = cb.cfg;
      commit_effect = 1'b0;

      // Step the reference
      if (request) commit_access_cycle = cb.cycle;
      if ((commit_waiting || request) && (!block_open || block_end) && !shadow_written) begin
        commit_waiting = 1'b0;
        commit_effect = 1'b1;
        commit_effect_cycle = cb.cycle;
        commit_effects++;
      end else if (request) begin
        commit_waiting = 1'b1;
      end
      shadow_written = access && pwrite && shadow_address.exists(paddr);
    end
  end

  // Blocks at the ingest, and the active copy each one saw at its first beat
  typedef struct {
    longint first_cycle;
    longint last_cycle;
    cfg_t   cfg;
  } block_seen_t;

  block_seen_t blocks_seen[$];

  task automatic send_blocks(input int beats[$], input int gap);
    foreach (beats[index]) begin
      block_seen_t seen;
      cb.block_open <= 1'b0;
      cb.block_end  <= 1'b0;
      repeat (gap) @(cb);
      for (int beat = 0; beat < beats[index]; beat++) begin
        cb.block_open <= 1'b1;
        cb.block_end  <= beat == beats[index] - 1;
        @(cb);
        if (beat == 0) begin
          seen.first_cycle = cb.cycle;
          seen.cfg = cb.cfg;
        end
      end
      seen.last_cycle = cb.cycle;
      blocks_seen.push_back(seen);
    end
    cb.block_open <= 1'b0;
    cb.block_end  <= 1'b0;
  endtask

  // Write COMMIT with its access phase in the given cycle
  task automatic commit_in_cycle(input longint access_cycle);
    while (cb.cycle < access_cycle - 2) @(cb);
    check(cb.cycle == access_cycle - 2, $sformatf("COMMIT write placed for cycle %0d", access_cycle
          ));
    apb_write(offset("COMMIT"), put("COMMIT_REQUEST", 1));
  endtask

  // Threshold pulse monitor
  int threshold_pulses = 0;

  always @(cb) begin
    if (rst_n && cb.threshold_irq) threshold_pulses++;
  end

  // Event pulses in the order of the counter names
  function automatic logic [COUNTERS-1:0] counted_pulses(input ingest_events_t ingest,
                                                         input dma_events_t dma);
    return {
      dma.write_error,
      dma.discarded_ring_full,
      dma.dropped_queue_full,
      ingest.over_length,
      ingest.stale_header,
      ingest.dropped_engine_busy,
      ingest.dropped_no_bank,
      ingest.dropped_no_buffer,
      ingest.dropped_bad_stream,
      ingest.dropped_no_header,
      ingest.discarded_disabled
    };
  endfunction

  // Cycles of the accesses and events seen at the ports
  longint read_access_cycle = -1;
  longint write_access_cycle = -1;
  longint event_cycle[COUNTERS] = '{default: -1};
  longint record_cycle = -1;
  longint crossed_clear_cycle = -1;
  longint switch_cycle = -1;
  longint switch_clear_cycle = -1;
  longint memory_event_cycle = -1;
  logic [MAX_STREAMS-1:0][STAT_COUNT-1:0] crossed_clear_seen = '0;
  logic [MAX_STREAMS-1:0] switch_clear_seen = '0;

  always @(cb) begin
    if (rst_n) begin
      logic [COUNTERS-1:0] pulses;
      pulses = counted_pulses(ingest_events, dma_events);
      if (psel && penable && cb.apb_rsp.pready) begin
        if (pwrite) write_access_cycle = cb.cycle;
        else read_access_cycle = cb.cycle;
      end
      for (int index = 0; index < COUNTERS; index++) begin
        if (pulses[index]) event_cycle[index] = cb.cycle;
      end
      if (record_valid) record_cycle = cb.cycle;
      if (cb.stats_crossed_clear != '0) begin
        crossed_clear_cycle = cb.cycle;
        crossed_clear_seen  = cb.stats_crossed_clear;
      end
      if (dma_ring_switch) switch_cycle = cb.cycle;
      if (memory_valid) memory_event_cycle = cb.cycle;
      if (cb.switch_clear != '0) begin
        switch_clear_cycle = cb.cycle;
        switch_clear_seen  = cb.switch_clear;
      end
    end
  end

  // Place of a cycle against an access phase, for the log
  function automatic string cycle_place(input longint distance);
    if (distance == 0) return "in the access phase";
    if (distance == -1) return "in the setup cycle";
    if (distance < 0) return $sformatf("%0d cycles before the access phase", -distance);
    if (distance == 1) return "1 cycle after the access phase";
    return $sformatf("%0d cycles after the access phase", distance);
  endfunction

  function automatic string meeting_note(input longint distance);
    string note = "";
    if (distance == 1) note = ", the cycle of the clear";
    return note;
  endfunction

  // Bit by cycle from the setup cycle to four cycles after the access phase, for the log
  function automatic string bit_trace(input bit trace[longint], input longint access);
    string text = "";
    for (longint at = access - 1; at <= access + 4; at++) begin
      text = {text, trace.exists(at) ? (trace[at] ? "1" : "0") : "-"};
    end
    return text;
  endfunction

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  // Register names
  string counter_names[COUNTERS] = '{
      "COUNT_DISCARDED_DISABLED",
      "COUNT_DROPPED_NO_HEADER",
      "COUNT_DROPPED_BAD_STREAM",
      "COUNT_DROPPED_NO_BUFFER",
      "COUNT_DROPPED_NO_BANK",
      "COUNT_DROPPED_ENGINE_BUSY",
      "COUNT_STALE_HEADER",
      "COUNT_OVER_LENGTH",
      "COUNT_DROPPED_QUEUE_FULL",
      "COUNT_DISCARDED_RING_FULL",
      "COUNT_WRITE_ERROR"
  };

  string memory_counter_names[2] = '{"COUNT_MEMORY_CORRECTED", "COUNT_MEMORY_UNCORRECTABLE"};

  string ring_names[8] = '{
      "RING_BASE_LO",
      "RING_BASE_HI",
      "RING_SLOTS",
      "RING_STRIDE",
      "CONSUMER",
      "PRODUCER",
      "OLD_PRODUCER",
      "RING_STATUS"
  };

  string read_only_names[12] = '{
      "COMMIT_STATUS",
      "ACTIVE_CTRL",
      "ACTIVE_POLICY",
      "ACTIVE_CONFIDENCE",
      "LATENCY",
      "TIME_LO",
      "TIME_HI",
      "BUILD_GEOMETRY",
      "BUILD_CODE",
      "BUILD_PORTS",
      "RECORD_OFFSET",
      "MIN_SLOT_STRIDE"
  };

  // ---------------------------------------------------------------------------------------------
  // Reset state and the address map

  task automatic test_reset();
    logic [31:0] data;
    $display("[regs] reset values");
    shadow_model = reset_model();
    active_model = reset_model();
    check_active("reset");

    expect_read(offset("CTRL"), reset_ctrl(), "CTRL reset");
    expect_read(offset("POLICY"), reset_policy(), "POLICY reset");
    expect_read(offset("COMMIT"), 0, "COMMIT reset");
    expect_read(offset("COMMIT_STATUS"), 0, "COMMIT_STATUS reset");
    expect_read(offset("ACTIVE_CTRL"), reset_ctrl(), "ACTIVE_CTRL reset");
    expect_read(offset("ACTIVE_POLICY"), reset_policy(), "ACTIVE_POLICY reset");
    expect_read(offset("CONFIDENCE"), reset_confidence(), "CONFIDENCE reset");
    expect_read(offset("ACTIVE_CONFIDENCE"), reset_confidence(), "ACTIVE_CONFIDENCE reset");
    expect_read(offset("LATENCY"), latency_of(4), "LATENCY reset");
    expect_read(offset("INT_STATUS"), 0, "INT_STATUS reset");
    expect_read(offset("INT_ENABLE"), 0, "INT_ENABLE reset");
    expect_read(offset("INJECT"), 0, "INJECT reset");
    expect_read(offset("TIME_HI"), 0, "TIME_HI reset");
    expect_read(offset("TIME_LOAD_LO"), 0, "TIME_LOAD_LO reset");
    expect_read(offset("TIME_LOAD_HI"), 0, "TIME_LOAD_HI reset");
    for (int k = 0; k < STAT_COUNT; k++)
      expect_read(offset("THRESHOLD", k), 32'hfffff, "THRESHOLD");
    expect_read(offset("BUILD_GEOMETRY"), put("BUILD_GEOMETRY_ROWS", BUILD.rows) | put(
                "BUILD_GEOMETRY_COLS", BUILD.cols), "BUILD_GEOMETRY");
    expect_read(offset("BUILD_CODE"), put("BUILD_CODE_ROW_PARITY", BUILD.row_parity) | put(
                "BUILD_CODE_COL_PARITY", BUILD.col_parity) | put(
                "BUILD_CODE_CHIEN_LANES", BUILD.chien_lanes), "BUILD_CODE");
    expect_read(offset("BUILD_PORTS"), put("BUILD_PORTS_STREAMS", STREAMS) | put(
                "BUILD_PORTS_ENGINES", ENGINES) | put(
                "BUILD_PORTS_AXI_DATA_WIDTH", AXI_DATA_WIDTH), "BUILD_PORTS");

    // Check the engine count field on its own
    apb_read(offset("BUILD_PORTS"), data);
    check(field_mask("BUILD_PORTS_ENGINES") == 32'h300 && get("BUILD_PORTS_ENGINES", data) == ENGINES,
          $sformatf("BUILD_PORTS.ENGINES read %0d, expected %0d", get("BUILD_PORTS_ENGINES", data),
                    ENGINES));
    expect_read(offset("RECORD_OFFSET"), record_offset_bytes(), "RECORD_OFFSET");
    expect_read(offset("MIN_SLOT_STRIDE"), min_stride_bytes(), "MIN_SLOT_STRIDE");
    foreach (counter_names[index]) expect_read(offset(counter_names[index]), 0, "counter reset");
    foreach (memory_counter_names[index]) begin
      expect_read(offset(memory_counter_names[index]), 0, "memory counter reset");
    end
    for (int s = 0; s < STREAMS; s++) begin
      foreach (ring_names[index]) expect_read(offset(ring_names[index], s), 0, "ring reset");
      for (int k = 0; k < STAT_COUNT; k++) begin
        expect_read(offset("STAT_TOTAL", s, k), 0, "STAT_TOTAL reset");
        expect_read(offset("STAT_WINDOW", s, k), 0, "STAT_WINDOW reset");
      end
      expect_read(offset("STAT_FILL", s), 0, "STAT_FILL reset");
      expect_read(offset("STAT_CROSSED", s), 0, "STAT_CROSSED reset");
    end

    // Timebase counts from reset
    apb_read(offset("TIME_LO"), data);
    check(data == 32'(setup_cycle), $sformatf("TIME_LO read %0d, expected %0d", data, setup_cycle));
  endtask

  // Every word of the map answers, every other word errs
  task automatic test_map();
    bit mapped[int];
    bit read_only[int];
    logic [31:0] data;
    $display("[regs] address map sweep");
    mapped[offset("CTRL")] = 1;
    mapped[offset("POLICY")] = 1;
    mapped[offset("CONFIDENCE")] = 1;
    mapped[offset("COMMIT")] = 1;
    mapped[offset("INT_STATUS")] = 1;
    mapped[offset("INT_ENABLE")] = 1;
    mapped[offset("INJECT")] = 1;
    mapped[offset("TIME_LOAD_LO")] = 1;
    mapped[offset("TIME_LOAD_HI")] = 1;
    foreach (read_only_names[index]) begin
      mapped[offset(read_only_names[index])] = 1;
      read_only[offset(read_only_names[index])] = 1;
    end
    foreach (counter_names[index]) begin
      mapped[offset(counter_names[index])] = 1;
      read_only[offset(counter_names[index])] = 1;
    end
    foreach (memory_counter_names[index]) begin
      mapped[offset(memory_counter_names[index])] = 1;
      read_only[offset(memory_counter_names[index])] = 1;
    end
    for (int k = 0; k < STAT_COUNT; k++) mapped[offset("THRESHOLD", k)] = 1;
    for (int s = 0; s < STREAMS; s++) begin
      foreach (ring_names[index]) mapped[offset(ring_names[index], s)] = 1;
      read_only[offset("PRODUCER", s)] = 1;
      read_only[offset("OLD_PRODUCER", s)] = 1;
      for (int k = 0; k < STAT_COUNT; k++) begin
        mapped[offset("STAT_TOTAL", s, k)] = 1;
        mapped[offset("STAT_WINDOW", s, k)] = 1;
        read_only[offset("STAT_TOTAL", s, k)] = 1;
        read_only[offset("STAT_WINDOW", s, k)] = 1;
      end
      mapped[offset("STAT_FILL", s)] = 1;
      read_only[offset("STAT_FILL", s)] = 1;
      mapped[offset("STAT_CROSSED", s)] = 1;
    end

    // Read every word
    for (int address = 0; address < 4096; address += 4) begin
      bit expect_error = !mapped.exists(address);
      apb_read(12'(address), data, expect_error);
      if (expect_error) check(data == 0, $sformatf("unmapped 0x%03x read nonzero", address));
    end

    // Writes to read-only words fail and change nothing
    foreach (read_only[address]) begin
      logic [31:0] read_before;
      logic [31:0] read_after;
      if (address == offset("TIME_LO")) continue;
      apb_read(12'(address), read_before);
      apb_write(12'(address), 32'($urandom), 1);
      apb_read(12'(address), read_after);
      check(read_before == read_after, $sformatf("read-only 0x%03x changed by a write", address));
    end
    apb_write(offset("TIME_LO"), 32'($urandom), 1);

    // Writes to unmapped words fail
    repeat (40) begin
      int address = 4 * $urandom_range(1023);
      if (!mapped.exists(address)) apb_write(12'(address), 32'($urandom), 1);
    end
    expect_read(offset("CTRL"), shadow_model.ctrl, "CTRL after error writes");
  endtask

  // Shadow and live read-write registers keep what was written
  task automatic test_read_write();
    logic [31:0] ctrl_mask;
    logic [31:0] policy_mask;
    logic [31:0] interrupt_mask;
    $display("[regs] read-write registers");
    ctrl_mask = field_mask("CTRL_ENABLE") | field_mask("CTRL_RAW_MODE") | field_mask("CTRL_PASSES");
    policy_mask = '0;
    for (int pass = 1; pass <= POLICY_FIELDS; pass++) begin
      policy_mask |= field_mask($sformatf("POLICY_PASS%0d", pass));
    end
    interrupt_mask = field_mask("INT_STATUS_COMMIT_DONE") | field_mask("INT_STATUS_COMMIT_ERROR") |
        field_mask("INT_STATUS_PRODUCER") | field_mask("INT_STATUS_RING_SWITCH") |
        field_mask("INT_STATUS_THRESHOLD") | field_mask("INT_STATUS_WRITE_ERROR") |
        field_mask("INT_STATUS_DROP") | field_mask("INT_STATUS_MEMORY_CORRECTED") |
        field_mask("INT_STATUS_MEMORY_UNCORRECTABLE");

    repeat (4) begin
      logic [31:0] value;
      value = $urandom;
      apb_write(offset("CTRL"), value);
      expect_read(offset("CTRL"), value & ctrl_mask, "CTRL");
      value = $urandom;
      apb_write(offset("POLICY"), value);
      expect_read(offset("POLICY"), value & policy_mask, "POLICY");
      value = $urandom;
      apb_write(offset("CONFIDENCE"), value);
      expect_read(offset("CONFIDENCE"), value & confidence_mask(), "CONFIDENCE");
      expect_read(offset("ACTIVE_CONFIDENCE"), active_model.confidence,
                  "ACTIVE_CONFIDENCE after a shadow write");
      value = $urandom;
      apb_write(offset("INT_ENABLE"), value);
      expect_read(offset("INT_ENABLE"), value & interrupt_mask, "INT_ENABLE");
      value = $urandom;
      apb_write(offset("INJECT"), value);
      expect_read(offset("INJECT"), value & inject_mask(), "INJECT");
      value = $urandom;
      apb_write(offset("TIME_LOAD_LO"), value);
      expect_read(offset("TIME_LOAD_LO"), value, "TIME_LOAD_LO");
      value = $urandom;
      apb_write(offset("TIME_LOAD_HI"), value);
      expect_read(offset("TIME_LOAD_HI"), value, "TIME_LOAD_HI");
      for (int k = 0; k < STAT_COUNT; k++) begin
        value = $urandom;
        apb_write(offset("THRESHOLD", k), value);
        expect_read(offset("THRESHOLD", k), value & field_mask("THRESHOLD_VALUE"), "THRESHOLD");
      end
      for (int s = 0; s < STREAMS; s++) begin
        value = $urandom;
        apb_write(offset("RING_BASE_LO", s), value);
        expect_read(offset("RING_BASE_LO", s), value, "RING_BASE_LO");
        value = $urandom;
        apb_write(offset("RING_BASE_HI", s), value);
        expect_read(offset("RING_BASE_HI", s), value, "RING_BASE_HI");
        value = $urandom;
        apb_write(offset("RING_SLOTS", s), value);
        expect_read(offset("RING_SLOTS", s), value & field_mask("RING_SLOTS_COUNT"), "RING_SLOTS");
        value = $urandom;
        apb_write(offset("RING_STRIDE", s), value);
        expect_read(offset("RING_STRIDE", s), value, "RING_STRIDE");
      end
    end
    check_active("shadow writes alone");
    apb_write(offset("INT_ENABLE"), 0);
    apb_write(offset("TIME_LOAD_LO"), 0);
    apb_write(offset("TIME_LOAD_HI"), 0);
    write_shadow(reset_model());
  endtask

  // ---------------------------------------------------------------------------------------------
  // Commit

  task automatic clear_interrupts();
    apb_write(offset("INT_STATUS"), 32'hffff_ffff);
  endtask

  // Ring changes: which streams a commit changes, and the output side of a change
  function automatic logic [MAX_STREAMS-1:0] ring_changes(input soft_cfg_t value);
    logic [MAX_STREAMS-1:0] changed = '0;
    for (int s = 0; s < STREAMS; s++) begin
      changed[s] = value.base[s] != active_model.base[s] || value.slots[s] != active_model.slots[s]
          || value.stride[s] != active_model.stride[s];
    end
    return changed;
  endfunction

  function automatic void commit_taken(input soft_cfg_t value);
    logic [MAX_STREAMS-1:0] changed = ring_changes(value);
    for (int s = 0; s < STREAMS; s++) begin
      if (changed[s]) dnd_ring_commit(s, int'(value.slots[s]));
    end
    active_model = value;
  endfunction

  task automatic check_ring_status(string what);
    for (int s = 0; s < STREAMS; s++) begin
      expect_read(offset("RING_STATUS", s), put("RING_STATUS_SWITCH", switch_drive[s]) | put(
                  "RING_STATUS_PENDING", dnd_ring_pending(s)), {what, ": RING_STATUS"});
    end
  endtask

  // Start a one-beat block at the ingest. A block that gets a record carries the change pending at
  // its first beat and reports the capture in that cycle. A block whose drop record is refused
  // captures nothing and never reaches the output.
  task automatic admit_block(input int stream, input bit record = 1'b1);
    flight_t block;
    block.stream = stream;
    block.base   = active_model.base[stream];
    block.slots  = active_model.slots[stream];
    block.stride = active_model.stride[stream];
    block.epoch  = 1'(dnd_ring_epoch(stream));
    check(cb.pending_out[stream] == 1'(dnd_ring_pending(stream
          )) && (!cb.pending_out[stream] || cb.epoch_out[stream] == block.epoch), $sformatf(
          "stream %0d pending %0d epoch %0d at the first beat",
          stream,
          cb.pending_out[stream],
          cb.epoch_out[stream]
          ));
    block.change = dnd_ring_admit(stream, int'(record));
    cb.block_open <= 1'b1;
    cb.block_end  <= 1'b1;
    if (block.change >= 0) cb.ring_capture <= MAX_STREAMS'(1) << stream;
    @(cb);
    cb.block_open   <= 1'b0;
    cb.block_end    <= 1'b0;
    cb.ring_capture <= '0;
    if (record) flight.push_back(block);
    @(cb);
  endtask

  // Serve the oldest block at the output, switching or adopting its ring as the DMA does
  task automatic serve_block();
    flight_t block = flight.pop_front();
    int stream = block.stream;
    bit differs = block.base != output_base[stream] || block.slots != output_slots[stream]
        || block.stride != output_stride[stream];
    bit switches = differs && output_slots[stream] != 0;
    if (switches) check(!switch_drive[stream], "a second switch before software cleared the first");
    if (block.change >= 0) begin
      cb.ring_reached <= MAX_STREAMS'(1) << stream;
      cb.ring_reached_epoch <= block.epoch;
    end
    @(cb);
    cb.ring_reached <= '0;
    if (block.change >= 0) dnd_ring_reach(stream, block.change);
    if (switches) begin
      switch_drive[stream] = 1'b1;
      cb.ring_switch <= switch_drive;
    end
    output_base[stream]   = block.base;
    output_slots[stream]  = block.slots;
    output_stride[stream] = block.stride;
    idle(2);
    if (switches) clear_interrupts();
  endtask

  // Apply a change at the output with a switch, and clear the interrupt it raises
  task automatic output_switches(input int stream);
    switch_drive[stream] = 1'b1;
    cb.ring_switch <= switch_drive;
    idle(2);
    clear_interrupts();
  endtask

  // Write one to SWITCH, and drop the bit in the cycle the output takes the clear
  task automatic clear_switch(input int stream);
    apb_write(offset("RING_STATUS", stream), put("RING_STATUS_SWITCH", 1));
    @(cb);
    check(cb.switch_clear == MAX_STREAMS'(1) << stream, "switch clear pulse");
    switch_drive[stream] = 1'b0;
    cb.ring_switch <= switch_drive;
    @(cb);
  endtask

  // Close the block right after a shadow write, which delays the commit by one cycle
  task automatic close_after_late_write(input soft_cfg_t value, string what);
    cb.block_open <= 1'b0;
    @(cb);
    check_active({"cycle after ", what});
    @(cb);
    check_active({"second cycle after ", what});
    @(cb);
    commit_taken(value);
    check_active({"commit after ", what});
    clear_interrupts();
  endtask

  // INJECT is shadowed and reaches cfg_o.inject at a commit
  task automatic test_inject();
    soft_cfg_t value;
    logic [31:0] written;
    $display("[regs] INJECT write, read and commit");
    cb.block_open <= 1'b0;
    cb.block_end  <= 1'b0;
    clear_interrupts();

    // Write every field, read it back and commit it
    repeat (8) begin
      value   = shadow_model;
      written = $urandom;
      apb_write(offset("INJECT"), written);
      value.inject = written & inject_mask();
      shadow_model = value;
      expect_read(offset("INJECT"), value.inject, "INJECT read back");
      idle(2);
      check_active("INJECT written, not committed");
      apb_write(offset("COMMIT"), put("COMMIT_REQUEST", 1));
      @(cb);
      commit_taken(value);
      check_active("INJECT committed");
      check(inject_matches(cb.cfg.inject, value.inject), $sformatf(
            "cfg_o.inject enable %0d word 0x%03x bits %0d and %0d, written 0x%08x",
            cb.cfg.inject.enable,
            cb.cfg.inject.word,
            cb.cfg.inject.bit_a,
            cb.cfg.inject.bit_b,
            value.inject
            ));
      expect_read(offset("INT_STATUS"), put("INT_STATUS_COMMIT_DONE", 1), "INJECT commit cause");
      clear_interrupts();
    end

    // A commit waits for the tlast before it applies INJECT
    value = shadow_model;
    value.inject = $urandom & inject_mask();
    apb_write(offset("INJECT"), value.inject);
    shadow_model = value;
    cb.block_open <= 1'b1;
    @(cb);
    apb_write(offset("COMMIT"), put("COMMIT_REQUEST", 1));
    idle(3);
    check_active("INJECT commit while the block is open");
    cb.block_end <= 1'b1;
    @(cb);
    cb.block_open <= 1'b0;
    cb.block_end  <= 1'b0;
    @(cb);
    commit_taken(value);
    check_active("INJECT commit after the tlast");
    clear_interrupts();

    // An INJECT write right before the boundary delays the commit by one cycle
    value = shadow_model;
    cb.block_open <= 1'b1;
    apb_write(offset("COMMIT"), put("COMMIT_REQUEST", 1));
    idle(3);
    value.inject = $urandom & inject_mask();
    apb_write(offset("INJECT"), value.inject);
    shadow_model = value;
    close_after_late_write(value, "an INJECT write");
  endtask

  // CONFIDENCE is shadowed and reaches cfg_o.confidence at a commit
  task automatic test_confidence();
    soft_cfg_t value;
    $display("[regs] CONFIDENCE write, read and commit");
    cb.block_open <= 1'b0;
    cb.block_end  <= 1'b0;
    clear_interrupts();

    // Write legal settings, read them back and commit them
    repeat (8) begin
      value = shadow_model;
      value.confidence = legal_confidence();
      apb_write(offset("CONFIDENCE"), value.confidence);
      shadow_model = value;
      expect_read(offset("CONFIDENCE"), value.confidence, "CONFIDENCE read back");
      idle(2);
      check_active("CONFIDENCE written, not committed");
      expect_read(offset("ACTIVE_CONFIDENCE"), active_model.confidence,
                  "ACTIVE_CONFIDENCE before the commit");
      apb_write(offset("COMMIT"), put("COMMIT_REQUEST", 1));
      @(cb);
      commit_taken(value);
      check_active("CONFIDENCE committed");
      check(confidence_matches(cb.cfg.confidence, value.confidence), $sformatf(
            "cfg_o.confidence cutoff %0d, limits %0d and %0d, written 0x%08x",
            cb.cfg.confidence.cutoff,
            cb.cfg.confidence.row_limit,
            cb.cfg.confidence.col_limit,
            value.confidence
            ));
      expect_read(offset("ACTIVE_CONFIDENCE"), value.confidence, "ACTIVE_CONFIDENCE committed");
      expect_read(offset("INT_STATUS"), put("INT_STATUS_COMMIT_DONE", 1),
                  "CONFIDENCE commit cause");
      clear_interrupts();
    end

    // A commit waits for the tlast before it applies CONFIDENCE
    value = shadow_model;
    value.confidence = legal_confidence();
    apb_write(offset("CONFIDENCE"), value.confidence);
    shadow_model = value;
    cb.block_open <= 1'b1;
    @(cb);
    apb_write(offset("COMMIT"), put("COMMIT_REQUEST", 1));
    idle(3);
    check_active("CONFIDENCE commit while the block is open");
    expect_read(offset("ACTIVE_CONFIDENCE"), active_model.confidence,
                "ACTIVE_CONFIDENCE while the block is open");
    cb.block_end <= 1'b1;
    @(cb);
    cb.block_open <= 1'b0;
    cb.block_end  <= 1'b0;
    @(cb);
    commit_taken(value);
    check_active("CONFIDENCE commit after the tlast");
    expect_read(offset("ACTIVE_CONFIDENCE"), value.confidence,
                "ACTIVE_CONFIDENCE after the tlast");
    clear_interrupts();

    // A CONFIDENCE write right before the boundary delays the commit by one cycle
    value = shadow_model;
    cb.block_open <= 1'b1;
    apb_write(offset("COMMIT"), put("COMMIT_REQUEST", 1));
    idle(3);
    value.confidence = legal_confidence();
    apb_write(offset("CONFIDENCE"), value.confidence);
    shadow_model = value;
    close_after_late_write(value, "a CONFIDENCE write");
  endtask

  task automatic test_commit_timing();
    soft_cfg_t value;
    $display("[regs] commit at block boundaries");

    // Commit with no block open takes effect after the access phase
    cb.block_open <= 1'b0;
    clear_interrupts();
    value = legal_cfg();
    write_shadow(value);
    check_active("before the commit");
    apb_write(offset("COMMIT"), put("COMMIT_REQUEST", 1));
    check_active("in the access phase");
    @(cb);
    commit_taken(value);
    check_active("after an immediate commit");
    check_ring_status("after an immediate commit");
    expect_read(offset("COMMIT"), 0, "COMMIT after an immediate commit");
    expect_read(offset("ACTIVE_CTRL"), value.ctrl, "ACTIVE_CTRL");
    expect_read(offset("ACTIVE_POLICY"), value.policy, "ACTIVE_POLICY");
    expect_read(offset("ACTIVE_CONFIDENCE"), value.confidence, "ACTIVE_CONFIDENCE");
    expect_read(offset("LATENCY"), latency_of(get("CTRL_PASSES", value.ctrl)), "LATENCY");
    expect_read(offset("INT_STATUS"), put("INT_STATUS_COMMIT_DONE", 1), "COMMIT_DONE cause");
    clear_interrupts();

    // Writing zero to COMMIT requests nothing
    write_shadow(legal_cfg());
    apb_write(offset("COMMIT"), 0);
    idle(3);
    check_active("after a zero write to COMMIT");
    expect_read(offset("INT_STATUS"), 0, "no cause after a zero write to COMMIT");

    // A commit waits for the tlast of an open block
    repeat (6) begin
      int hold = $urandom_range(12, 1);
      value = legal_cfg();
      write_shadow(value);
      cb.block_open <= 1'b1;
      @(cb);
      apb_write(offset("COMMIT"), put("COMMIT_REQUEST", 1));
      repeat (hold) begin
        @(cb);
        check_active("while the block is open");
      end
      expect_read(offset("COMMIT"), put("COMMIT_REQUEST", 1), "COMMIT pending");
      cb.block_end <= 1'b1;
      @(cb);
      check_active("in the tlast cycle");
      cb.block_open <= 1'b0;
      cb.block_end  <= 1'b0;
      @(cb);
      commit_taken(value);
      check_active("after the tlast");
      expect_read(offset("COMMIT"), 0, "COMMIT after the block closed");
      expect_read(offset("ACTIVE_CONFIDENCE"), value.confidence,
                  "ACTIVE_CONFIDENCE after the block closed");
    end

    // A pulse of block_open between blocks only delays it
    value = legal_cfg();
    write_shadow(value);
    cb.block_open <= 1'b1;
    apb_write(offset("COMMIT"), put("COMMIT_REQUEST", 1));
    cb.block_open <= 1'b0;
    @(cb);
    cb.block_open <= 1'b1;
    @(cb);
    commit_taken(value);
    check_active("one cycle without a block");
    idle(4);
    check_active("block open again");
    cb.block_open <= 1'b0;

    // A shadow write right before the boundary delays the commit by one cycle
    value = legal_cfg();
    write_shadow(value);
    cb.block_open <= 1'b1;
    apb_write(offset("COMMIT"), put("COMMIT_REQUEST", 1));
    idle(3);
    value.ctrl = put("CTRL_ENABLE", 1) | put("CTRL_PASSES", 5);
    apb_write(offset("CTRL"), value.ctrl);
    close_after_late_write(value, "a shadow write");
    expect_read(offset("INT_STATUS"), 0, "interrupt status cleared");
  endtask

  // Commits under back-to-back blocks
  function automatic longint first_beat_cycle(input longint start, input int beats[$],
                                              input int index);
    longint cycle_at = start + 1;
    for (int earlier = 0; earlier < index; earlier++) cycle_at += beats[earlier];
    return cycle_at;
  endfunction

  function automatic void check_blocks(input soft_cfg_t prior, input soft_cfg_t after, string what);
    foreach (blocks_seen[index]) begin
      bit late = blocks_seen[index].first_cycle > commit_effect_cycle;
      check(cfg_matches(blocks_seen[index].cfg, late ? after : prior), $sformatf(
            "%s: block %0d, first beat in cycle %0d and commit instant %0d, should run with the %s configuration",
            what,
            index,
            blocks_seen[index].first_cycle,
            commit_effect_cycle,
            late ? "new" : "old"
            ));
    end
  endfunction

  // Draw six blocks and the one among them that a commit meets
  function automatic void draw_blocks(output int beats[$], output int target);
    beats.delete();
    repeat (6) beats.push_back($urandom_range(24, 4));
    target = $urandom_range(4, 1);
  endfunction

  // Send the blocks, write COMMIT with its access phase in the given cycle, and check the outcome
  task automatic commit_during_blocks(input int beats[$], input longint start, input longint access,
                                      input longint expected_instant, input soft_cfg_t value,
                                      string what);
    soft_cfg_t prior = active_model;
    int effects = commit_effects;
    blocks_seen.delete();
    fork
      send_blocks(beats, 0);
      begin
        commit_in_cycle(access);
        if (expected_instant >= access + 3) begin
          expect_read(offset("COMMIT"), put("COMMIT_REQUEST", 1), {what, ": COMMIT while waiting"});
        end
      end
    join
    idle(2);
    check(
        commit_access_cycle == access && commit_effect_cycle == expected_instant
          && commit_effects == effects + 1,
        $sformatf(
        "%s: access phase %0d and instant %0d, expected %0d and %0d",
        what,
        commit_access_cycle,
        commit_effect_cycle,
        access,
        expected_instant
        ));
    commit_taken(value);
    check_blocks(prior, value, what);
    check_active(what);
    expect_read(offset("COMMIT"), 0, {what, ": COMMIT after the instant"});
    expect_read(offset("INT_STATUS"), put("INT_STATUS_COMMIT_DONE", 1), {what, ": cause"});
    clear_interrupts();
  endtask

  task automatic test_commit_boundaries();
    soft_cfg_t prior;
    soft_cfg_t value;
    int beats[$];
    int target;
    longint start;
    longint first;
    longint last;
    int effects;
    $display("[regs] commits under back-to-back blocks");
    cb.block_open <= 1'b0;
    cb.block_end  <= 1'b0;
    clear_interrupts();

    // Requested in mid-block, taken at that block's tlast
    for (int round = 0; round < 6; round++) begin
      value = legal_cfg();
      write_shadow(value);
      draw_blocks(beats, target);
      start = cb.cycle;
      first = first_beat_cycle(start, beats, target);
      last  = first + beats[target] - 1;
      commit_during_blocks(beats, start, first + $urandom_range(beats[target] - 2, 0), last, value,
                           $sformatf("commit in mid-block, round %0d", round));
    end

    // Written in the tlast cycle, taken at its end
    for (int round = 0; round < 4; round++) begin
      value = legal_cfg();
      write_shadow(value);
      draw_blocks(beats, target);
      start = cb.cycle;
      last  = first_beat_cycle(start, beats, target) + beats[target] - 1;
      commit_during_blocks(beats, start, last, last, value, $sformatf(
                           "commit in the tlast cycle, round %0d", round));
    end

    // One-beat blocks at the boundary
    value = legal_cfg();
    write_shadow(value);
    beats = '{10, 1, 1, 1, 1, 1};
    start = cb.cycle;
    commit_during_blocks(beats, start, start + 4, start + 10, value,
                         "commit taken before a one-beat block");
    value = legal_cfg();
    write_shadow(value);
    start = cb.cycle;
    first = first_beat_cycle(start, beats, 3);
    commit_during_blocks(beats, start, first, first, value, "commit written in a one-beat block");

    // A shadow write in the cycle before the tlast holds the commit to the next block's tlast
    value = legal_cfg();
    write_shadow(value);
    prior = active_model;
    beats = '{12, 12, 12};
    blocks_seen.delete();
    effects = commit_effects;
    start   = cb.cycle;
    fork
      send_blocks(beats, 0);
      begin
        commit_in_cycle(start + 4);
        while (cb.cycle < start + 12 - 3) @(cb);
        value.ctrl = put("CTRL_ENABLE", 1) | put("CTRL_PASSES", $urandom_range(passes_limit(), 1));
        apb_write(offset("CTRL"), value.ctrl);
        shadow_model = value;
      end
    join
    idle(2);
    check(commit_effect_cycle == start + 24 && commit_effects == effects + 1, $sformatf(
          "commit after a shadow write before the tlast: instant %0d, expected %0d",
          commit_effect_cycle,
          start + 24
          ));
    commit_taken(value);
    check_blocks(prior, value, "commit after a shadow write before the tlast");
    check_active("commit after a shadow write before the tlast");
    clear_interrupts();

    // A second request in the same block is merged
    value = legal_cfg();
    write_shadow(value);
    prior = active_model;
    beats = '{20, 6};
    blocks_seen.delete();
    effects = commit_effects;
    start   = cb.cycle;
    fork
      send_blocks(beats, 0);
      begin
        commit_in_cycle(start + 3);
        commit_in_cycle(start + 8);
        expect_read(offset("COMMIT"), put("COMMIT_REQUEST", 1), "COMMIT after a second request");
      end
    join
    idle(2);
    check(commit_effect_cycle == start + 20 && commit_effects == effects + 1, $sformatf(
          "two requests in one block: instant %0d and %0d instants, expected %0d and one",
          commit_effect_cycle,
          commit_effects - effects,
          start + 20
          ));
    commit_taken(value);
    check_blocks(prior, value, "two requests in one block");
    expect_read(offset("INT_STATUS"), put("INT_STATUS_COMMIT_DONE", 1), "merged commit cause");
    clear_interrupts();
  endtask

  // Refused commits keep the active copy and the shadow
  task automatic refused_commit(input soft_cfg_t value, input logic [31:0] reasons, string what);
    write_shadow(value);
    apb_write(offset("COMMIT"), put("COMMIT_REQUEST", 1));
    @(cb);
    check_active(what);
    expect_read(offset("COMMIT_STATUS"), reasons, {what, ": COMMIT_STATUS"});
    expect_read(offset("COMMIT"), 0, {what, ": COMMIT"});
    expect_read(offset("INT_STATUS"), put("INT_STATUS_COMMIT_ERROR", 1), {what, ": cause"});
    expect_read(offset("CTRL"), value.ctrl, {what, ": shadow CTRL kept"});
    expect_read(offset("POLICY"), value.policy, {what, ": shadow POLICY kept"});
    expect_read(offset("CONFIDENCE"), value.confidence, {what, ": shadow CONFIDENCE kept"});
    expect_read(offset("ACTIVE_CONFIDENCE"), active_model.confidence, {
                what, ": ACTIVE_CONFIDENCE kept"});
    expect_read(offset("INJECT"), value.inject, {what, ": shadow INJECT kept"});
    clear_interrupts();
  endtask

  task automatic accepted_commit(input soft_cfg_t value, string what);
    logic [MAX_STREAMS-1:0] changed = ring_changes(value);
    write_shadow(value);
    apb_write(offset("COMMIT"), put("COMMIT_REQUEST", 1));
    @(cb);
    commit_taken(value);
    check_active(what);
    expect_read(offset("COMMIT_STATUS"), 0, {what, ": COMMIT_STATUS"});
    expect_read(offset("ACTIVE_CONFIDENCE"), value.confidence, {what, ": ACTIVE_CONFIDENCE"});
    expect_read(offset("INT_STATUS"), put("INT_STATUS_COMMIT_DONE", 1), {what, ": cause"});
    clear_interrupts();
    if (changed != '0) check_ring_status({what, ", ring changed"});
  endtask

  // Commit a ring change that the case expects to be taken or refused, and ask the reference
  task automatic ring_commit(input soft_cfg_t value, input bit accept, string what);
    logic [MAX_STREAMS-1:0] changed = ring_changes(value);
    logic [MAX_STREAMS-1:0] refusals = '0;
    for (int s = 0; s < STREAMS; s++) begin
      if (changed[s] && dnd_ring_refuses(s, int'(switch_drive[s])) != 0) refusals[s] = 1'b1;
    end
    check((refusals == '0) == accept, {what, ": the reference agrees with the case"});
    if (refusals == '0) begin
      accepted_commit(value, what);
    end else begin
      refused_commit(value, put("COMMIT_STATUS_RING_SWITCH", 32'(refusals)), what);
    end
    check_ring_status(what);
  endtask

  // Carry every pending change to the output and clear the switches
  task automatic settle_rings();
    for (int s = 0; s < STREAMS; s++) begin
      if (dnd_ring_pending(s) != 0) admit_block(s);
    end
    while (flight.size() > 0) serve_block();
    for (int s = 0; s < STREAMS; s++) begin
      if (switch_drive[s]) clear_switch(s);
    end
    check_ring_status("rings settled");
  endtask

  task automatic test_commit_refused();
    soft_cfg_t base;
    soft_cfg_t value;
    int stream;
    int pass_values[$];
    $display("[regs] refused commits");
    cb.block_open <= 1'b0;
    base = legal_cfg();
    accepted_commit(base, "legal configuration");

    // Every value of the pass count field, in random order
    pass_values.delete();
    for (int passes = 0; passes < PASS_VALUES; passes++) pass_values.push_back(passes);
    pass_values.shuffle();
    foreach (pass_values[index]) begin
      int passes = pass_values[index];
      bit legal = dnd_passes_legal(passes, ENGINES) != 0;
      string what;
      string outcome;
      logic [31:0] latency;
      what = $sformatf("pass count %0d, %0d decode engines", passes, ENGINES);
      value = base;
      value.ctrl = (value.ctrl & ~field_mask("CTRL_PASSES")) | put("CTRL_PASSES", passes);
      check(get("CTRL_PASSES", value.ctrl) == passes, {what, ": the field holds the count"});
      if (legal) begin
        accepted_commit(value, what);
        base = value;
      end else begin
        refused_commit(value, put("COMMIT_STATUS_PASSES", 1), what);
      end
      expect_read(offset("ACTIVE_CTRL"), base.ctrl, {what, ": ACTIVE_CTRL"});
      latency = latency_of(get("CTRL_PASSES", base.ctrl));
      expect_read(offset("LATENCY"), latency, {what, ": LATENCY"});
      if (legal) outcome = "taken";
      else outcome = "refused";
      $display("[regs] %s: commit %s, LATENCY %0d", what, outcome, latency);
    end

    // Pass count and policy refused together
    value = base;
    value.ctrl = (value.ctrl & ~field_mask("CTRL_PASSES")) | put("CTRL_PASSES", passes_limit() + 1);
    value.policy = (value.policy & ~field_mask("POLICY_PASS1")) | put("POLICY_PASS1", 2);
    refused_commit(value, put("COMMIT_STATUS_PASSES", 1) | put("COMMIT_STATUS_POLICY", 1),
                   "pass count and policy");

    // Policy per pass
    for (int pass = 0; pass < POLICY_FIELDS; pass++) begin
      for (int policy = 0; policy < 4; policy++) begin
        bit legal;
        string name = $sformatf("POLICY_PASS%0d", pass + 1);
        legal = dnd_policy_legal(pass, policy) != 0;
        value = base;
        value.policy = (value.policy & ~field_mask(name)) | put(name, policy);
        if (legal) begin
          accepted_commit(value, $sformatf("pass %0d policy %0d", pass + 1, policy));
          base = value;
        end else begin
          refused_commit(value, put("COMMIT_STATUS_POLICY", 1), $sformatf(
                         "pass %0d policy %0d", pass + 1, policy));
        end
      end
    end

    // WEIGHTED in every pass at once
    check(dnd_policy_weighted() == 3, "POLICY_WEIGHTED is 3 in the header");
    value = base;
    value.policy = '0;
    for (int pass = 1; pass <= POLICY_FIELDS; pass++) begin
      value.policy |= put($sformatf("POLICY_PASS%0d", pass), dnd_policy_weighted());
    end
    accepted_commit(value, "WEIGHTED in every pass");
    expect_read(offset("ACTIVE_POLICY"), value.policy, "WEIGHTED in every pass: ACTIVE_POLICY");
    base = value;

    // Every cutoff, then every value of each limit
    for (int field = 0; field < 3; field++) begin
      string name;
      int values;
      int taken = 0;
      name   = field == 0 ? "CONFIDENCE_CUTOFF" : field == 1 ? "CONFIDENCE_ROW_LIMIT"
          : "CONFIDENCE_COL_LIMIT";
      values = field == 0 ? 16 : 32;
      for (int number = 0; number < values; number++) begin
        string what;
        what = $sformatf("%s %0d", name, number);
        value = base;
        value.confidence = (value.confidence & ~field_mask(name)) | put(name, number);
        check(get(name, value.confidence) == number, {what, ": the field holds the value"});
        if (confidence_legal(value.confidence)) begin
          accepted_commit(value, what);
          base = value;
          taken++;
        end else begin
          refused_commit(value, put("COMMIT_STATUS_CONFIDENCE", 1), what);
        end
      end
      $display("[regs] %s: %0d of %0d values taken, ACTIVE_CONFIDENCE 0x%08x", name, taken, values,
               base.confidence);
    end

    // Two and three reasons at once, each cleared by the next commit that takes effect
    value = base;
    value.confidence = confidence_word(9, BUILD.row_parity, BUILD.col_parity);
    value.policy = (value.policy & ~field_mask("POLICY_PASS2")) | put("POLICY_PASS2", 1);
    refused_commit(value, put("COMMIT_STATUS_POLICY", 1) | put("COMMIT_STATUS_CONFIDENCE", 1),
                   "cutoff and policy");
    value = base;
    value.confidence = confidence_word(0, BUILD.row_parity + 1, BUILD.col_parity + 1);
    value.ctrl = (value.ctrl & ~field_mask("CTRL_PASSES")) | put("CTRL_PASSES", 0);
    refused_commit(value, put("COMMIT_STATUS_PASSES", 1) | put("COMMIT_STATUS_CONFIDENCE", 1),
                   "both limits and pass count");
    value.policy = (value.policy & ~field_mask("POLICY_PASS1")) | put("POLICY_PASS1", 2);
    refused_commit(value, put("COMMIT_STATUS_PASSES", 1) | put("COMMIT_STATUS_POLICY", 1) | put(
                   "COMMIT_STATUS_CONFIDENCE", 1), "limits, pass count and policy");
    value = base;
    value.confidence = legal_confidence();
    accepted_commit(value, "legal settings after three reasons");
    base = value;

    // Ring layout
    stream = $urandom_range(STREAMS - 1);
    value = base;
    value.base[stream][7:0] = 8'($urandom_range(255, 1));
    refused_commit(value, put("COMMIT_STATUS_RING_LAYOUT", 1 << stream), "unaligned base");
    value.slots[stream] = 0;
    accepted_commit(value, "unaligned base without slots");
    base = value;
    value.slots[stream] = 1;
    value.base[stream][7:0] = 0;
    value.stride[stream] = min_stride_bytes() + 256 + 32'($urandom_range(255, 1));
    refused_commit(value, put("COMMIT_STATUS_RING_LAYOUT", 1 << stream), "unaligned stride");
    value.stride[stream] = (min_stride_bytes() - 1) & ~32'hff;
    refused_commit(value, put("COMMIT_STATUS_RING_LAYOUT", 1 << stream), "short stride");
    value.stride[stream] = (min_stride_bytes() + 255) & ~32'hff;
    accepted_commit(value, "smallest stride");
    base   = value;

    // Ring change while the stream's switch is pending
    stream = $urandom_range(STREAMS - 1);
    output_switches(stream);
    value = base;
    value.slots[stream] = value.slots[stream] + 1;
    refused_commit(value, put("COMMIT_STATUS_RING_SWITCH", 1 << stream), "ring change in a switch");
    value = base;
    value.ctrl = value.ctrl ^ put("CTRL_RAW_MODE", 1);
    accepted_commit(value, "other fields in a switch");
    base = value;
    if (STREAMS > 1) begin
      int other = (stream + 1) % STREAMS;
      value = base;
      value.base[other] = value.base[other] + 64'h100;
      accepted_commit(value, "ring change of another stream");
      base = value;
    end
    switch_drive = '0;
    cb.ring_switch <= switch_drive;
    @(cb);
    value = base;
    value.slots[stream] = value.slots[stream] + 1;
    accepted_commit(value, "ring change after the switch cleared");
  endtask

  // Ring changes carried by blocks from the commit to the output
  task automatic test_ring_pending();
    soft_cfg_t first;
    soft_cfg_t second;
    soft_cfg_t third;
    int stream = $urandom_range(STREAMS - 1);
    $display("[regs] ring changes carried to the output, stream %0d", stream);
    cb.block_open <= 1'b0;
    settle_rings();

    // Make two ring commits within a block period, with a slow clear and then an early one
    for (int early_clear = 0; early_clear < 2; early_clear++) begin
      if (early_clear != 0) $display("[regs] two ring commits in a block period, early clear");
      else $display("[regs] two ring commits in a block period, slow clear");
      first = active_model;
      first.base[stream] = first.base[stream] + 64'h1_0000;
      second = first;
      second.slots[stream] = second.slots[stream] + 1;
      ring_commit(first, 1'b1, "first ring change");
      if (early_clear != 0) begin
        clear_switch(stream);
        check_ring_status("clear written before the switch");
      end
      admit_block(stream);
      check_ring_status("first change captured");
      idle(20);
      ring_commit(second, 1'b0, "second change while the first is captured");
      serve_block();
      check(switch_drive[stream], "first change switched the output");
      check_ring_status("first change switched");
      ring_commit(second, 1'b0, "second change while RING_SWITCH is set");
      if (early_clear == 0) idle(500);
      clear_switch(stream);
      ring_commit(second, 1'b1, "second change after the clear");
      admit_block(stream);
      serve_block();
      check(switch_drive[stream], "second change switched the output");
      clear_switch(stream);
      check_ring_status("second change switched and cleared");
    end

    // Replace the change of an idle stream
    $display("[regs] change of an idle stream replaced");
    first = active_model;
    first.base[stream] = first.base[stream] + 64'h2_0000;
    second = first;
    second.stride[stream] = second.stride[stream] + 256;
    ring_commit(first, 1'b1, "change of an idle stream");
    idle(50);
    ring_commit(second, 1'b1, "second change of the idle stream");
    admit_block(stream);
    serve_block();
    check(output_stride[stream] == second.stride[stream] && switch_drive[stream],
          "the output switched to the replacing ring");
    clear_switch(stream);
    check_ring_status("replacing change switched and cleared");

    // Change to a ring without slots, once alone and once over a pending change
    $display("[regs] changes to a ring without slots");
    first = active_model;
    first.slots[stream] = 0;
    ring_commit(first, 1'b1, "change to a ring without slots");
    second = first;
    second.slots[stream] = 16'd4;
    second.base[stream] = second.base[stream] + 64'h3_0000;
    ring_commit(second, 1'b1, "change back to a ring with slots");
    third = second;
    third.slots[stream] = 0;
    ring_commit(third, 1'b1, "change without slots over a pending change");
    ring_commit(second, 1'b1, "change to a ring with slots again");
    admit_block(stream);
    serve_block();
    clear_switch(stream);
    check_ring_status("ring with slots switched and cleared");

    // Change back to the ring at the output, carried by two blocks
    $display("[regs] change back to the output's ring");
    first = active_model;
    first.base[stream] = first.base[stream] + 64'h4_0000;
    second = active_model;
    ring_commit(first, 1'b1, "change away from the output's ring");
    ring_commit(second, 1'b1, "change back to the output's ring");
    admit_block(stream);
    admit_block(stream);
    serve_block();
    check(!switch_drive[stream], "no switch for the output's own ring");
    check_ring_status("change back ended at the output");

    // Let a later block still carrying that change pass without ending the next change
    third = active_model;
    third.stride[stream] = third.stride[stream] + 256;
    ring_commit(third, 1'b1, "change after one that ended without a switch");
    admit_block(stream);
    serve_block();
    check_ring_status("stale carrier served");
    ring_commit(first, 1'b0, "change while the next change is captured");
    serve_block();
    check(switch_drive[stream], "the next change switched the output");
    clear_switch(stream);
    check_ring_status("next change switched and cleared");

    // A block whose drop record is refused leaves the change uncaptured
    $display("[regs] drop record refused, change left uncaptured");
    first = active_model;
    first.base[stream] = first.base[stream] + 64'h5_0000;
    second = first;
    second.slots[stream] = second.slots[stream] + 2;
    ring_commit(first, 1'b1, "change before a refused drop record");
    admit_block(stream, 1'b0);
    check_ring_status("change after a refused drop record");
    ring_commit(second, 1'b1, "change replaced after a refused drop record");
    admit_block(stream);
    check_ring_status("replacing change captured");
    serve_block();
    check(output_slots[stream] == second.slots[stream] && switch_drive[stream],
          "the output switched to the ring of the second commit");
    clear_switch(stream);
    check_ring_status("replacing change switched and cleared");

    // A one-beat block at the commit instant, first with a record and then with a refused one
    for (int record = 1; record >= 0; record--) begin
      longint start;
      logic [MAX_STREAMS-1:0] refusals;
      if (record != 0) $display("[regs] one-beat block at the commit instant, with a record");
      else $display("[regs] one-beat block at the commit instant, drop record refused");
      first = active_model;
      first.base[stream] = first.base[stream] + 64'h6_0000;
      ring_commit(first, 1'b1, "change before a one-beat block");
      second = first;
      second.stride[stream] = second.stride[stream] + 256;
      write_shadow(second);
      idle(2);
      blocks_seen.delete();
      start = cb.cycle;
      fork
        commit_in_cycle(start + 3);
        begin
          while (cb.cycle < start + 2) @(cb);
          admit_block(stream, 1'(record));
        end
      join
      check(commit_effect_cycle == start + 3, $sformatf(
            "commit instant %0d, expected the one-beat block's cycle %0d",
            commit_effect_cycle,
            start + 3
            ));
      refusals = '0;
      refusals[stream] = dnd_ring_refuses(stream, int'(switch_drive[stream])) != 0;
      check(refusals[stream] == 1'(record), "the reference refuses only a captured change");
      if (refusals != '0) begin
        check_active("change captured at the commit instant");
        expect_read(offset("COMMIT_STATUS"), put("COMMIT_STATUS_RING_SWITCH", 32'(refusals)),
                    "change captured at the commit instant: COMMIT_STATUS");
        expect_read(offset("INT_STATUS"), put("INT_STATUS_COMMIT_ERROR", 1),
                    "change captured at the commit instant: cause");
      end else begin
        commit_taken(second);
        check_active("change replaced at the instant of a refused drop record");
        expect_read(offset("COMMIT_STATUS"), 0,
                    "refused drop at the commit instant: COMMIT_STATUS");
        expect_read(offset("INT_STATUS"), put("INT_STATUS_COMMIT_DONE", 1),
                    "refused drop at the commit instant: cause");
      end
      clear_interrupts();
      check_ring_status("one-beat block at the commit instant");
      settle_rings();
    end
    settle_rings();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Live ring registers and interrupts

  task automatic test_live();
    logic [31:0] data;
    logic [MAX_STREAMS-1:0][15:0] producer_value;
    logic [MAX_STREAMS-1:0][15:0] consumer_value;
    logic [MAX_STREAMS-1:0][15:0] old_producer_value;
    $display("[regs] ring indices and interrupts");
    clear_interrupts();

    // Indices come from the DMA
    for (int s = 0; s < MAX_STREAMS; s++) begin
      producer_value[s] = 16'($urandom);
      consumer_value[s] = 16'($urandom);
      old_producer_value[s] = 16'($urandom);
    end
    cb.producer <= producer_value;
    cb.consumer <= consumer_value;
    cb.old_producer <= old_producer_value;
    idle(2);
    for (int s = 0; s < STREAMS; s++) begin
      expect_read(offset("PRODUCER", s), 32'(producer_value[s]), "PRODUCER");
      expect_read(offset("CONSUMER", s), 32'(consumer_value[s]), "CONSUMER");
      expect_read(offset("OLD_PRODUCER", s), 32'(old_producer_value[s]), "OLD_PRODUCER");
    end
    expect_read(offset("INT_STATUS"), put("INT_STATUS_PRODUCER", 1), "PRODUCER cause");
    clear_interrupts();

    // Consumer writes go to the DMA one cycle after the access phase
    for (int s = 0; s < STREAMS; s++) begin
      logic [15:0] value = 16'($urandom);
      apb_write(offset("CONSUMER", s), {16'($urandom), value});
      check(cb.consumer_write == '0, "consumer write in the access phase");
      @(cb);
      check(cb.consumer_write == MAX_STREAMS'(1) << s && cb.consumer_data == value, $sformatf(
            "consumer write of stream %0d", s));
      @(cb);
      check(cb.consumer_write == '0, "consumer write lasts one cycle");
    end

    // Switch status and its write-one-to-clear
    for (int s = 0; s < STREAMS; s++) begin
      cb.ring_switch <= MAX_STREAMS'(1) << s;
      idle(2);
      expect_read(offset("RING_STATUS", s), put("RING_STATUS_SWITCH", 1), "RING_STATUS set");
      expect_read(offset("INT_STATUS"), put("INT_STATUS_RING_SWITCH", 1), "RING_SWITCH cause");
      apb_write(offset("RING_STATUS", s), 0);
      @(cb);
      check(cb.switch_clear == '0, "a zero write cleared the switch");
      apb_write(offset("RING_STATUS", s), put("RING_STATUS_SWITCH", 1));
      @(cb);
      check(cb.switch_clear == MAX_STREAMS'(1) << s, "switch clear pulse");
      cb.ring_switch <= '0;
      clear_interrupts();
    end

    // Interrupt line follows status and enable
    cb.dma_events <= '{write_error: 1'b1, default: 1'b0};
    @(cb);
    cb.dma_events <= '0;
    cb.ingest_events <= '{dropped_no_buffer: 1'b1, default: 1'b0};
    @(cb);
    cb.ingest_events <= '0;
    idle(1);
    data = put("INT_STATUS_WRITE_ERROR", 1) | put("INT_STATUS_DROP", 1);
    expect_read(offset("INT_STATUS"), data, "WRITE_ERROR and DROP causes");
    check(!cb.irq, "irq with every cause disabled");
    apb_write(offset("INT_ENABLE"), put("INT_STATUS_DROP", 1));
    @(cb);
    check(cb.irq, "irq with DROP enabled");
    apb_write(offset("INT_STATUS"), put("INT_STATUS_DROP", 1));
    @(cb);
    check(!cb.irq, "irq after DROP cleared");
    expect_read(offset("INT_STATUS"), put("INT_STATUS_WRITE_ERROR", 1), "WRITE_ERROR kept");
    apb_write(offset("INT_ENABLE"), put("INT_STATUS_WRITE_ERROR", 1));
    @(cb);
    check(cb.irq, "irq with WRITE_ERROR enabled");

    // A cause in the access phase of its clear stays set
    apb_write(offset("INT_ENABLE"), put("INT_STATUS_DROP", 1));
    fork
      apb_write(offset("INT_STATUS"), 32'hffff_ffff);
      begin
        @(cb);
        cb.dma_events <= '{discarded_ring_full: 1'b1, default: 1'b0};
        @(cb);
        cb.dma_events <= '0;
      end
    join
    expect_read(offset("INT_STATUS"), put("INT_STATUS_DROP", 1), "cause wins over its clear");
    check(cb.irq, "irq after a cause met its clear");
    clear_interrupts();
    apb_write(offset("INT_ENABLE"), 0);
    @(cb);
    check(!cb.irq, "irq after clearing");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Event counters

  // Drive the counted events of a cycle
  task automatic drive_events(input logic [COUNTERS-1:0] pulse);
    cb.ingest_events <= '{
        discarded_disabled: pulse[0],
        dropped_no_header: pulse[1],
        dropped_bad_stream: pulse[2],
        dropped_no_buffer: pulse[3],
        dropped_no_bank: pulse[4],
        dropped_engine_busy: pulse[5],
        stale_header: pulse[6],
        over_length: pulse[7]
    };
    cb.dma_events <= '{
        dropped_queue_full: pulse[8],
        discarded_ring_full: pulse[9],
        write_error: pulse[10]
    };
  endtask

  task automatic test_counters();
    longint expected[COUNTERS];
    $display("[regs] event counters");
    foreach (expected[index]) begin
      logic [31:0] start;
      apb_read(offset(counter_names[index]), start);
      expected[index] = start;
    end
    repeat (3000) begin
      logic [COUNTERS-1:0] pulse;
      for (int index = 0; index < COUNTERS; index++) pulse[index] = $urandom_range(3) == 0;
      drive_events(pulse);
      for (int index = 0; index < COUNTERS; index++) expected[index] += pulse[index];
      @(cb);
    end
    cb.ingest_events <= '0;
    cb.dma_events <= '0;
    idle(2);
    for (int index = 0; index < COUNTERS; index++) begin
      expect_read(offset(counter_names[index]), 32'(expected[index]), counter_names[index]);
    end
    clear_interrupts();
  endtask

  // Counters stop at all ones
  task automatic test_saturation();
    $display("[regs] saturation");
    u_regs.counter_q[3] = 32'hffff_fffd;
    repeat (5) begin
      cb.ingest_events <= '{dropped_no_buffer: 1'b1, default: 1'b0};
      @(cb);
    end
    cb.ingest_events <= '0;
    idle(2);
    expect_read(offset("COUNT_DROPPED_NO_BUFFER"), 32'hffff_ffff, "saturated counter");
    clear_interrupts();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Timebase

  task automatic test_timebase();
    logic [31:0] low;
    logic [31:0] high;
    time_t load;
    time_t count;
    longint load_edge;
    $display("[regs] timebase");

    // Counting and the high-word latch
    apb_read(offset("TIME_LO"), low);
    check(low == 32'(setup_cycle), $sformatf("TIME_LO %0d, expected %0d", low, setup_cycle));
    apb_read(offset("TIME_HI"), high);
    check(high == 32'(setup_cycle >> 32), "TIME_HI after TIME_LO");

    // Sync pulses at random points in the cycle
    repeat (6) begin
      load = {32'($urandom), 32'($urandom)};
      if ($urandom_range(1))
        load = {32'($urandom_range(3)), 32'hffff_ff00 + 32'($urandom_range(64))};
      apb_write(offset("TIME_LOAD_LO"), load[31:0]);
      apb_write(offset("TIME_LOAD_HI"), load[63:32]);
      idle($urandom_range(5));
      @(negedge clk);
      #($urandom_range(4, 1));
      sync_in = 1'b1;
      @(cb);
      load_edge = cb.cycle;
      count = cb.now;
      @(cb);
      check(cb.now == count + 1, "count before the load edge");
      @(cb);
      check(cb.now == count + 2, "count at the load edge");
      @(cb);
      check(cb.now == load, $sformatf(
            "now 0x%016x in the cycle after edge E2, expected 0x%016x", cb.now, load));
      @(cb);
      check(cb.now == load + 1, "count after the load");
      idle($urandom_range(10));
      @(negedge clk);
      sync_in = 1'b0;
      idle(3);

      // Software sees the loaded count through the latch
      apb_read(offset("TIME_LO"), low);
      load = load + time_t'(setup_cycle - (load_edge + 3));
      check(low == load[31:0], $sformatf("TIME_LO 0x%08x, expected 0x%08x", low, load[31:0]));
      idle($urandom_range(300, 200));
      apb_read(offset("TIME_HI"), high);
      check(high == load[63:32], $sformatf(
            "TIME_HI 0x%08x, expected latched 0x%08x", high, load[63:32]));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Statistics

  typedef logic [STAT_COUNT-1:0][15:0] counts_t;

  counts_t                  history             [MAX_STREAMS] [         $];
  longint                   total_model         [MAX_STREAMS] [STAT_COUNT];
  logic    [STAT_COUNT-1:0] crossed_model       [MAX_STREAMS];
  int                       expected_pulses = 0;

  function automatic longint window_sum(int stream, int k);
    longint sum = 0;
    for (int index = 0; index < history[stream].size(); index++) sum += history[stream][index][k];
    return sum;
  endfunction

  // Model one decoded block of a stream
  function automatic void model_block(int stream, counts_t counts);
    longint sum_before[STAT_COUNT];
    bit crossing = 0;
    for (int k = 0; k < STAT_COUNT; k++) sum_before[k] = window_sum(stream, k);
    history[stream].push_back(counts);
    if (history[stream].size() > WINDOW) void'(history[stream].pop_front());
    for (int k = 0; k < STAT_COUNT; k++) begin
      longint sum_after = window_sum(stream, k);
      total_model[stream][k] += counts[k];
      if (total_model[stream][k] > 64'hffff_ffff) total_model[stream][k] = 64'hffff_ffff;
      if (sum_before[k] <= active_model.threshold[k] && sum_after > active_model.threshold[k]) begin
        crossed_model[stream][k] = 1'b1;
        crossing = 1;
      end
    end
    expected_pulses += crossing;
  endfunction

  // Empty the windows and totals of the reference
  function automatic void clear_stats_model();
    for (int s = 0; s < MAX_STREAMS; s++) begin
      history[s].delete();
      crossed_model[s] = '0;
      for (int k = 0; k < STAT_COUNT; k++) total_model[s][k] = 0;
    end
    threshold_pulses = 0;
    expected_pulses  = 0;
  endfunction

  function automatic void check_pulses();
    check(threshold_pulses == expected_pulses, $sformatf(
          "threshold pulses %0d, expected %0d", threshold_pulses, expected_pulses));
  endfunction

  // Issue one record for a cycle
  task automatic issue_record(input record_t value);
    cb.record_valid <= 1'b1;
    cb.record <= value;
    @(cb);
    cb.record_valid <= 1'b0;
  endtask

  // Issue a record in cycle t and start a read in cycle t + lead
  task automatic read_around_record(input record_t value, input int lead,
                                    input logic [11:0] address, output logic [31:0] data);
    fork
      begin
        repeat (lead < 0 ? -lead : 0) @(cb);
        issue_record(value);
      end
      begin
        repeat (lead > 0 ? lead : 0) @(cb);
        apb_read(address, data);
      end
    join
  endtask

  task automatic check_stream(int stream);
    for (int k = 0; k < STAT_COUNT; k++) begin
      expect_read(offset("STAT_TOTAL", stream, k), 32'(total_model[stream][k]), $sformatf(
                  "stream %0d total %0d", stream, k));
      expect_read(offset("STAT_WINDOW", stream, k), 32'(window_sum(stream, k)), $sformatf(
                  "stream %0d window %0d", stream, k));
    end
    expect_read(offset("STAT_FILL", stream), history[stream].size(), $sformatf(
                "stream %0d fill", stream));
    expect_read(offset("STAT_CROSSED", stream), 32'(crossed_model[stream]), $sformatf(
                "stream %0d crossed", stream));
  endtask

  // Feed records with random gaps, back to back included
  task automatic feed_records(int count, int largest, int focus);
    repeat (count) begin
      record_t value;
      int stream;
      counts_t counts;
      value = {
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom
      };
      stream = focus >= 0 && $urandom_range(1) ? focus : $urandom_range(STREAMS - 1);
      for (int k = 0; k < STAT_COUNT; k++) counts[k] = 16'($urandom_range(largest));
      value.stream = 8'(stream);
      value.flags.dropped = $urandom_range(4) == 0;
      value.stats = counts;
      if (!value.flags.dropped) model_block(stream, counts);
      issue_record(value);
      idle($urandom_range(3) == 0 ? $urandom_range(3) : 0);
    end
    cb.record_valid <= 1'b0;
    idle(5);
  endtask

  task automatic test_stats();
    soft_cfg_t value;
    $display("[regs] statistics windows");
    clear_stats_model();
    clear_interrupts();

    // Moderate thresholds so that sums cross both ways
    value = active_model;
    for (int k = 0; k < STAT_COUNT; k++) value.threshold[k] = 20'($urandom_range(400, 100));
    accepted_commit(value, "statistics thresholds");

    for (int round = 0; round < 40; round++) begin
      int focus = $urandom_range(STREAMS - 1);
      feed_records($urandom_range(12, 1), 100, focus);
      check_stream(focus);
      check_pulses();
      if (round % 5 == 4) begin
        logic [STAT_COUNT-1:0] clear = STAT_COUNT'($urandom);
        apb_write(offset("STAT_CROSSED", focus), 32'(clear));
        crossed_model[focus] &= ~clear;
        idle(2);
        check_stream(focus);
      end
      $display("[regs] statistics round %0d, %0d crossings", round, expected_pulses);
    end
    for (int s = 0; s < STREAMS; s++) check_stream(s);
    if (expected_pulses > 0) begin
      logic [31:0] status;
      apb_read(offset("INT_STATUS"), status);
      check(get("INT_STATUS_THRESHOLD", status) == 1, "THRESHOLD cause");
    end
    clear_interrupts();
    check(expected_pulses > 10, "too few threshold crossings to be a test");

    // Large counts with thresholds near the top of the range
    value = active_model;
    for (int k = 0; k < STAT_COUNT; k++) value.threshold[k] = 20'($urandom_range(500000, 300000));
    accepted_commit(value, "large thresholds");
    for (int round = 0; round < 10; round++) begin
      int focus = $urandom_range(STREAMS - 1);
      feed_records(10, 65535, focus);
      check_stream(focus);
    end
    check_pulses();

    // Totals saturate
    u_stats.total_q[0][2] = 32'hffff_fff0;
    total_model[0][2] = 64'hffff_fff0;
    feed_records(4, 65535, 0);
    check_stream(0);
    for (int s = 0; s < STREAMS; s++) check_stream(s);
  endtask

  // Read a statistic while a record of the same or another stream is added
  task automatic test_stats_read_timing();
    $display("[regs] statistics reads around a record");
    for (int round = 0; round < 120; round++) begin
      int read_stream = $urandom_range(STREAMS - 1);
      int record_stream = $urandom_range(2) == 0 ? $urandom_range(STREAMS - 1) : read_stream;
      int k = $urandom_range(STAT_COUNT - 1);
      int lead = int'($urandom_range(5)) - 2;
      bit window = 1'($urandom_range(1));
      string name = window ? "STAT_WINDOW" : "STAT_TOTAL";
      record_t value;
      counts_t counts;
      longint old_value;
      longint new_value;
      logic [31:0] expected;
      logic [31:0] data;

      // Model the record
      for (int j = 0; j < STAT_COUNT; j++) counts[j] = 16'($urandom_range(65535));
      value = '0;
      value.stream = 8'(record_stream);
      value.stats = counts;
      old_value = window ? window_sum(read_stream, k) : total_model[read_stream][k];
      model_block(record_stream, counts);
      new_value = window ? window_sum(read_stream, k) : total_model[read_stream][k];

      read_around_record(value, lead, offset(name, read_stream, k), data);

      // A record of cycle t is added at the end of cycle t + 1
      expected = 32'(lead >= 2 ? new_value : old_value);
      check(data === expected, $sformatf(
            "%s %0d of stream %0d, read %0d cycles after a record of stream %0d: 0x%08x, expected 0x%08x",
            name, k, read_stream, lead, record_stream, data, expected));
      idle(4);
    end
    for (int s = 0; s < STREAMS; s++) check_stream(s);
    check_pulses();
  endtask

  // Read STAT_FILL and STAT_WINDOW around a record while the windows fill and once they are full
  task automatic test_stats_fill_timing();
    int fill_checks = 0;
    $display("[regs] fill count and window sums around a record");

    // Reset the design so that every window starts empty
    // The reset returns the active copy to its reset value without a commit, so the commit monitor
    // is stopped first.
    monitor_on = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(cb);
    shadow_model = reset_model();
    active_model = reset_model();
    clear_stats_model();

    // Step through every lead for both registers, five rounds on one stream at a time
    for (int round = 0; round < 24 * STREAMS; round++) begin
      int lead = round % 6 - 2;
      bit fill = (round / 6) % 2 == 0;
      int read_stream = (round / 5) % STREAMS;
      int record_stream = round % 7 == 6 ? (read_stream + 1) % STREAMS : read_stream;
      int k = $urandom_range(STAT_COUNT - 1);
      string name = fill ? "STAT_FILL" : "STAT_WINDOW";
      record_t value;
      counts_t counts;
      longint old_value;
      longint new_value;
      logic [31:0] expected;
      logic [31:0] data;

      // Model the record
      for (int j = 0; j < STAT_COUNT; j++) counts[j] = 16'($urandom_range(1, 65535));
      value = '0;
      value.stream = 8'(record_stream);
      value.stats = counts;
      old_value = fill ? history[read_stream].size() : window_sum(read_stream, k);
      model_block(record_stream, counts);
      new_value = fill ? history[read_stream].size() : window_sum(read_stream, k);
      if (fill && new_value != old_value) fill_checks++;

      read_around_record(value, lead, offset(name, read_stream, fill ? 0 : k), data);

      // Both registers take the record at the end of cycle t + 1
      expected = 32'(lead >= 2 ? new_value : old_value);
      check(data === expected, $sformatf(
            "%s of stream %0d, read %0d cycles after a record of stream %0d: %0d, expected %0d",
            fill ? "STAT_FILL" : $sformatf("STAT_WINDOW %0d", k), read_stream, lead,
            record_stream, data, expected));
      idle(4);
    end
    for (int s = 0; s < STREAMS; s++) check_stream(s);
    check_pulses();
    check(fill_checks >= 24, $sformatf("only %0d fill reads met a rising fill count", fill_checks));
    $display("[regs] %0d fill reads met a rising fill count", fill_checks);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Requests that meet in one cycle

  localparam int unsigned CROSSING_THRESHOLD = 1000;

  // Drive one counted event for a cycle
  task automatic pulse_counter(input int index);
    drive_events(COUNTERS'(1) << index);
    @(cb);
    cb.ingest_events <= '0;
    cb.dma_events <= '0;
  endtask

  // Cycles to wait before the access and before the event, for an event at the given distance
  function automatic int access_wait(input int distance);
    return distance < -1 ? -distance - 1 : 0;
  endfunction

  function automatic int event_wait(input int distance);
    return distance > -1 ? distance + 1 : 0;
  endfunction

  // Read an event or memory counter with its event at a distance from the access phase
  task automatic read_meets_event(input bit memory, input int index, input int distance);
    string         name = memory ? memory_counter_names[index] : counter_names[index];
    string         event_name = memory ? "add" : "event";
    logic   [11:0] address = offset(name);
    logic   [31:0] old_count;
    logic   [31:0] new_count;
    logic   [31:0] data;
    logic   [31:0] expected;
    logic   [15:0] amount = '0;
    longint        event_at;
    longint        seen;
    string         place;
    string         planned;

    // Start from a settled count
    apb_read(address, old_count);
    idle(2);
    new_count = old_count == 32'hffff_ffff ? old_count : old_count + 1;
    if (memory) begin
      check(old_count == dnd_memory_count(index), {name, " before the add matches the reference"});
      amount = 16'($urandom_range(16'hffff, 1));
    end

    // Place the event against the access phase of the read
    fork
      begin
        repeat (access_wait(distance)) @(cb);
        apb_read(address, data);
      end
      begin
        repeat (event_wait(distance)) @(cb);
        if (!memory) pulse_counter(index);
        else if (index == 0) memory_event(amount, random_amount());
        else memory_event(random_amount(), amount);
      end
    join

    // Let the port monitor take the last edge before the cycles are compared
    @(cb);
    if (memory) new_count = dnd_memory_count(index);
    event_at = memory ? memory_event_cycle : event_cycle[index];
    seen = event_at - read_access_cycle;
    place = cycle_place(seen);
    planned = cycle_place(distance);

    // The counter flop holds an event from the next cycle, and the read returns the setup cycle
    expected = distance <= -2 ? new_count : old_count;
    check(seen == distance, {name, ": ", event_name, " ", place, ", planned ", planned});
    check(data === expected, $sformatf(
          "%s read with its %s %s: 0x%08x, expected 0x%08x", name, event_name, place, data, expected
          ));
    $display("[regs] %s read, %s of %0d %s (cycle %0d, access phase %0d): %0d, expected %0d", name,
             event_name, memory ? amount : 16'd1, place, event_at, read_access_cycle, data,
             expected);

    // Count the event once
    expect_read(address, new_count, {name, " after its ", event_name});
  endtask

  task automatic test_counter_read_meets_event();
    $display("[regs] counter read meets its event");
    foreach (counter_names[index]) begin
      for (int distance = -2; distance <= 1; distance++) read_meets_event(1'b0, index, distance);
    end
    clear_interrupts();
  endtask

  // Issue one record of a decoded block
  task automatic send_record(input int stream, input counts_t counts);
    record_t value = '0;
    value.stream = 8'(stream);
    value.stats  = counts;
    model_block(stream, counts);
    issue_record(value);
  endtask

  // Clear a STAT_CROSSED bit with a new crossing in the cycles around the clear
  task automatic test_crossed_clear_meets_crossing();
    soft_cfg_t value;
    $display("[regs] STAT_CROSSED clear meets a crossing");
    clear_interrupts();
    value = active_model;
    for (int k = 0; k < STAT_COUNT; k++) value.threshold[k] = 20'(CROSSING_THRESHOLD);
    accepted_commit(value, "thresholds of the crossing cases");

    for (int round = 0; round < 3; round++) begin
      for (int distance = -1; distance <= 2; distance++) begin
        int                                        stream = $urandom_range(STREAMS - 1);
        int                                        k = $urandom_range(STAT_COUNT - 1);
        int                                        lead = distance - 2;
        counts_t                                   rise = '0;
        logic    [MAX_STREAMS-1:0][STAT_COUNT-1:0] clear_bit = '0;
        bit                                        trace                                [longint];
        longint                                    crossing;
        logic    [           31:0]                 data;
        bit                                        expected;
        string                                     place;
        rise[k] = 16'(CROSSING_THRESHOLD + 1);
        clear_bit[stream][k] = 1'b1;

        // Set the bit with an earlier crossing, then let the window sum fall back
        repeat (WINDOW) send_record(stream, '0);
        send_record(stream, rise);
        repeat (WINDOW) send_record(stream, '0);
        idle(4);
        check(crossed_model[stream][k], "the earlier crossing set the bit in the model");
        expect_read(offset("STAT_CROSSED", stream), 32'(crossed_model[stream]),
                    "STAT_CROSSED before the clear");

        // Issue the crossing record in cycle t, so that the sum is compared at the end of t + 2
        fork
          begin
            repeat (access_wait(lead)) @(cb);
            apb_write(offset("STAT_CROSSED", stream), 32'(clear_bit[stream]));
          end
          begin
            repeat (event_wait(lead)) @(cb);
            send_record(stream, rise);
          end
          repeat (12) begin
            @(cb);
            trace[cb.cycle] = cb.stats_crossed[stream][k];
          end
        join
        crossing = record_cycle + 2;
        place = cycle_place(crossing - write_access_cycle);

        // The clear acts one cycle after the access phase and loses only to a crossing in that cycle
        expected = distance >= 1;
        crossed_model[stream][k] = expected;
        idle(2);
        apb_read(offset("STAT_CROSSED", stream), data);
        check(crossing - write_access_cycle == distance, {
              "crossing ", place, ", planned ", cycle_place(distance)});
        check(crossed_clear_cycle == write_access_cycle + 1 && crossed_clear_seen == clear_bit,
              "STAT_CROSSED clear reaches the statistics in the cycle after the access phase");
        check(data[k] === expected, $sformatf(
              "STAT_CROSSED %0d of stream %0d with the crossing %s: %0d, expected %0d",
              k,
              stream,
              place,
              data[k],
              expected
              ));
        check(data === 32'(crossed_model[stream]), $sformatf(
              "STAT_CROSSED of stream %0d: 0x%02x, expected 0x%02x",
              stream,
              data,
              crossed_model[stream]
              ));
        check_pulses();
        $display(
            "[regs] STAT_CROSSED %0d of stream %0d, crossing %s%s (cycle %0d, clear in %0d): %0d, expected %0d, bit from the setup cycle %s",
            k, stream, place, meeting_note(distance), crossing, crossed_clear_cycle, data[k],
            expected, bit_trace(trace, write_access_cycle));
      end
    end
    clear_interrupts();
  endtask

  // Switch the output ring of the stream in service
  task automatic pulse_switch(input ring_cfg_t fields);
    cb.dma_ring_switch <= 1'b1;
    cb.dma_ring_fields <= fields;
    @(cb);
    cb.dma_ring_switch <= 1'b0;
  endtask

  // Write one to RING_SWITCH with a new switch in the cycles around the clear
  task automatic test_switch_clear_meets_switch();
    ring_cfg_t        rings                                [2];
    int               stream = $urandom_range(STREAMS - 1);
    int               turn = 0;
    logic      [31:0] data;
    $display("[regs] RING_SWITCH clear meets a switch, stream %0d", stream);
    clear_interrupts();
    for (int index = 0; index < 2; index++) begin
      rings[index].base   = 64'h0000_0040_0000_0000 + (64'(index) << 20);
      rings[index].slots  = 16'(4 + index);
      rings[index].stride = (min_stride_bytes() + 255) & ~32'hff;
    end

    // Take RING_SWITCH from the output ring state, and adopt a first ring without a switch
    cb.ring_switch <= '0;
    cb.dma_ring_on <= 1'b1;
    cb.dma_ring_stream <= STREAM_W'(stream);
    cb.dma_ring_select <= MAX_STREAMS'(1) << stream;
    @(cb);
    pulse_switch(rings[0]);
    idle(2);
    apb_read(offset("RING_STATUS", stream), data);
    check(get("RING_STATUS_SWITCH", data) == 0, "RING_SWITCH after the first ring was adopted");
    expect_read(offset("INT_STATUS"), 0, "no cause after the first ring was adopted");

    for (int round = 0; round < 3; round++) begin
      for (int distance = -1; distance <= 2; distance++) begin
        bit     trace      [longint];
        longint seen;
        bit     expected;
        bit     switch_bit;
        string  place;
        turn = 1 - turn;

        // Switch in cycle s, with the bit clear before
        fork
          begin
            repeat (access_wait(distance)) @(cb);
            apb_write(offset("RING_STATUS", stream), put("RING_STATUS_SWITCH", 1));
          end
          begin
            repeat (event_wait(distance)) @(cb);
            pulse_switch(rings[turn]);
          end
          repeat (12) begin
            @(cb);
            trace[cb.cycle] = cb.dma_switch_status[stream];
          end
        join
        seen = switch_cycle - write_access_cycle;
        place = cycle_place(seen);

        // The clear reaches the output one cycle after the access phase and loses to a switch there
        expected = distance >= 1;
        apb_read(offset("RING_STATUS", stream), data);
        switch_bit = 1'(get("RING_STATUS_SWITCH", data));
        check(seen == distance, {"switch ", place, ", planned ", cycle_place(distance)});
        check(switch_clear_cycle == write_access_cycle + 1 && switch_clear_seen[stream],
              "switch_clear_o in the cycle after the access phase");
        check(switch_clear_seen == MAX_STREAMS'(1) << stream, "switch_clear_o of the stream only");
        check(switch_bit == expected, $sformatf(
              "RING_SWITCH with the switch %s: %0d, expected %0d", place, switch_bit, expected));
        expect_read(offset("INT_STATUS"), put("INT_STATUS_RING_SWITCH", 1), "RING_SWITCH cause");
        $display(
            "[regs] RING_SWITCH of stream %0d, switch %s%s (cycle %0d, clear in %0d): %0d, expected %0d, bit from the setup cycle %s",
            stream, place, meeting_note(seen), switch_cycle, switch_clear_cycle, switch_bit,
            expected, bit_trace(trace, write_access_cycle));
        clear_interrupts();

        // Clear a bit that the switch left set
        if (switch_bit) begin
          apb_write(offset("RING_STATUS", stream), put("RING_STATUS_SWITCH", 1));
          idle(1);
          apb_read(offset("RING_STATUS", stream), data);
          check(get("RING_STATUS_SWITCH", data) == 0, "RING_SWITCH after its clear");
        end
      end
    end
    cb.dma_ring_on <= 1'b0;
    @(cb);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Memory counters and their causes

  logic [31:0] memory_causes = '0;

  function automatic logic [31:0] memory_cause_mask();
    return field_mask("INT_STATUS_MEMORY_CORRECTED") | field_mask("INT_STATUS_MEMORY_UNCORRECTABLE");
  endfunction

  function automatic logic [15:0] random_amount();
    case ($urandom_range(2))
      0: return 16'h0;
      1: return 16'($urandom_range(8, 1));
      default: return 16'($urandom);
    endcase
  endfunction

  // Drive one memory event of the output for a cycle, and return at the edge that takes it.
  // The counts are random whenever the valid is low, because the registers must ignore them.
  task automatic memory_event(input logic [15:0] corrected, input logic [15:0] uncorrectable);
    memory_counts_t counts;
    counts.corrected = corrected;
    counts.uncorrectable = uncorrectable;
    cb.memory_valid  <= 1'b1;
    cb.memory_counts <= counts;
    @(cb);
    cb.memory_valid  <= 1'b0;
    cb.memory_counts <= memory_counts_t'($urandom);
    memory_causes |= dnd_memory_add(32'(corrected), 32'(uncorrectable));
  endtask

  task automatic check_memory_counters(string what);
    foreach (memory_counter_names[which]) begin
      expect_read(offset(memory_counter_names[which]), dnd_memory_count(which), {
                  what, ": ", memory_counter_names[which]});
    end
  endtask

  task automatic test_memory_counters();
    logic [31:0] settled[2];
    $display("[regs] memory counters and causes");
    apb_write(offset("INT_ENABLE"), 0);
    clear_interrupts();
    memory_causes = '0;

    // Random events, back to back or apart
    for (int round = 0; round < 400; round++) begin
      memory_event(random_amount(), random_amount());
      repeat ($urandom_range(2)) @(cb);
    end
    idle(2);
    check_memory_counters("random adds");
    expect_read(offset("INT_STATUS"), memory_causes, "causes of the random adds");
    $display("[regs] memory counters after 400 adds: %0d corrected, %0d uncorrectable",
             dnd_memory_count(0), dnd_memory_count(1));
    clear_interrupts();
    memory_causes = '0;

    // An add of zero changes nothing and raises nothing
    foreach (memory_counter_names[which]) apb_read(offset(memory_counter_names[which]), settled[which]);
    memory_event(16'h0, 16'h0);
    idle(2);
    foreach (memory_counter_names[which]) begin
      expect_read(offset(memory_counter_names[which]), settled[which], {
                  memory_counter_names[which], " after an add of zero"});
    end
    check_memory_counters("add of zero");
    expect_read(offset("INT_STATUS"), 0, "no cause after an add of zero");

    // Each cause alone, with its enable and its clear
    foreach (memory_counter_names[which]) begin
      string cause = which == 0 ? "INT_STATUS_MEMORY_CORRECTED" : "INT_STATUS_MEMORY_UNCORRECTABLE";
      string other = which == 0 ? "INT_STATUS_MEMORY_UNCORRECTABLE" : "INT_STATUS_MEMORY_CORRECTED";
      logic [15:0] amount = 16'($urandom_range(16'hffff, 1));
      $display("[regs] %s alone, amount %0d", cause, amount);
      apb_write(offset("INT_ENABLE"), put(cause, 1));
      @(cb);
      check(!cb.irq, {cause, ": irq before the event"});
      if (which == 0) memory_event(amount, 16'h0);
      else memory_event(16'h0, amount);
      check(!cb.irq, {cause, ": irq in the cycle of the event"});
      @(cb);
      check(cb.irq, {cause, ": irq in the cycle after the event"});
      expect_read(offset("INT_STATUS"), put(cause, 1), {cause, " alone"});
      apb_write(offset("INT_ENABLE"), put(other, 1));
      @(cb);
      check(!cb.irq, {cause, ": irq with only the other cause enabled"});
      apb_write(offset("INT_ENABLE"), put(cause, 1));
      apb_write(offset("INT_STATUS"), ~put(cause, 1));
      @(cb);
      check(cb.irq, {cause, ": irq after a clear of every other bit"});
      apb_write(offset("INT_STATUS"), put(cause, 1));
      @(cb);
      check(!cb.irq, {cause, ": irq after its clear"});
      expect_read(offset("INT_STATUS"), 0, {cause, " cleared"});
    end
    apb_write(offset("INT_ENABLE"), 0);
    check_memory_counters("single causes");
    memory_causes = '0;
  endtask

  task automatic test_memory_read_meets_add();
    $display("[regs] memory counter read meets an add");
    foreach (memory_counter_names[which]) begin
      for (int distance = -2; distance <= 1; distance++) read_meets_event(1'b1, which, distance);
    end
    clear_interrupts();
    memory_causes = '0;
  endtask

  // Clear a memory cause with an add in the cycles around the access phase
  task automatic test_memory_clear_meets_add();
    $display("[regs] memory cause clear meets an add");
    foreach (memory_counter_names[which]) begin
      string cause = which == 0 ? "INT_STATUS_MEMORY_CORRECTED" : "INT_STATUS_MEMORY_UNCORRECTABLE";
      for (int distance = -1; distance <= 1; distance++) begin
        logic [31:0] data;
        logic [15:0] amount = 16'($urandom_range(16'hffff, 1));
        longint seen;
        bit expected;
        clear_interrupts();
        fork
          apb_write(offset("INT_STATUS"), put(cause, 1));
          begin
            repeat (event_wait(distance)) @(cb);
            if (which == 0) memory_event(amount, 16'h0);
            else memory_event(16'h0, amount);
          end
        join
        @(cb);
        seen = memory_event_cycle - write_access_cycle;
        check(seen == distance, {cause, ": add ", cycle_place(seen), ", planned ",
                                 cycle_place(distance)});

        // An add up to the setup cycle is cleared, one from the access phase on keeps its bit
        expected = distance >= 0;
        apb_read(offset("INT_STATUS"), data);
        check(data == put(cause, 32'(expected)), $sformatf(
              "%s with an add %s: INT_STATUS 0x%08x, expected 0x%08x",
              cause,
              cycle_place(seen),
              data,
              put(cause, 32'(expected))
              ));
        $display("[regs] %s clear, add %s (cycle %0d, access phase %0d): bit %0d, expected %0d",
                 cause, cycle_place(seen), memory_event_cycle, write_access_cycle,
                 get(cause, data), expected);
      end
    end
    check_memory_counters("clears met adds");
    clear_interrupts();
    memory_causes = '0;
  endtask

  // Counters stop at all ones, also from an add that passes it by much
  task automatic test_memory_saturation();
    const logic [31:0] NEAR = 32'hffff_0000;
    logic [15:0] steps[4][2] = '{
        '{16'hfffe, 16'h0000},
        '{16'hffff, 16'hffff},
        '{16'h0000, 16'h0001},
        '{16'h1234, 16'hffff}
    };
    int adds = 0;
    $display("[regs] memory counter saturation");

    // Bring both counters to NEAR with real adds
    while (dnd_memory_count(0) != NEAR || dnd_memory_count(1) != NEAR) begin
      logic [15:0] amount[2];
      foreach (amount[which]) begin
        longint unsigned missing = longint'(NEAR) - longint'(dnd_memory_count(which));
        amount[which] = missing > 16'hffff ? 16'hffff : 16'(missing);
      end
      memory_event(amount[0], amount[1]);
      adds++;
    end
    idle(2);
    $display("[regs] memory counters at 0x%08x after %0d adds", NEAR, adds);
    check_memory_counters("near all ones");

    // Step across all ones
    clear_interrupts();
    memory_causes = '0;
    foreach (steps[index]) begin
      memory_event(steps[index][0], steps[index][1]);
      idle(2);
      check_memory_counters($sformatf("add of %0d and %0d near all ones", steps[index][0],
                                      steps[index][1]));
      $display("[regs] memory add of %0d and %0d: 0x%08x and 0x%08x", steps[index][0],
               steps[index][1], dnd_memory_count(0), dnd_memory_count(1));
    end
    check(dnd_memory_count(0) == 32'hffff_ffff && dnd_memory_count(1) == 32'hffff_ffff,
          "the reference saturated both counters");
    expect_read(offset("INT_STATUS"), memory_causes, "causes of adds at all ones");
    clear_interrupts();
  endtask

  // ---------------------------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    $display("[regs] seed %0d, %0d streams, %0d decode engines", seed, STREAMS, ENGINES);

    // PREADY stays low in reset
    repeat (3) @(negedge clk);
    check(!apb_rsp.pready, "PREADY in reset");

    // Read CONFIDENCE with its setup phase in the first cycle after reset
    @(cb);
    cb.psel    <= 1'b1;
    cb.penable <= 1'b0;
    cb.pwrite  <= 1'b0;
    cb.paddr   <= offset("CONFIDENCE");
    @(negedge clk);
    rst_n = 1'b1;
    dnd_ring_reset();
    dnd_memory_reset();
    @(cb);
    check(cb.cycle == 0, $sformatf("setup phase at edge %0d after reset, expected the first",
                                   cb.cycle));
    cb.penable <= 1'b1;
    @(cb);
    check(cb.apb_rsp.pready && !cb.apb_rsp.pslverr, "CONFIDENCE access in the first cycles");
    check(cb.apb_rsp.prdata == reset_confidence(), $sformatf(
          "CONFIDENCE read in the first cycles 0x%08x, expected 0x%08x", cb.apb_rsp.prdata,
          reset_confidence()));
    cb.psel    <= 1'b0;
    cb.penable <= 1'b0;
    @(cb);

    test_reset();
    test_map();
    test_read_write();
    start_commit_monitor();
    test_inject();
    test_confidence();
    test_commit_timing();
    test_commit_boundaries();
    test_commit_refused();
    test_ring_pending();
    test_live();
    test_counters();
    test_saturation();
    test_timebase();
    test_stats();
    test_stats_read_timing();
    test_stats_fill_timing();
    test_counter_read_meets_event();
    test_crossed_clear_meets_crossing();
    test_switch_clear_meets_switch();
    test_memory_counters();
    test_memory_read_meets_add();
    test_memory_clear_meets_add();
    test_memory_saturation();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "register tests failed");
    $finish;
  end

endmodule

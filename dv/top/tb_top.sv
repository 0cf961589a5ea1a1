// Top-level testbench

// Count coverage of the design only, because instrumenting the test tasks makes the testbench too
// slow to compile
/* verilator coverage_off */

`include "dnd_typedef.svh"

module tb #(
    parameter int unsigned ROWS = dnd_pkg::BUILD_DEFAULT.rows,
    parameter int unsigned COLS = dnd_pkg::BUILD_DEFAULT.cols,
    parameter int unsigned ROW_PARITY = dnd_pkg::BUILD_DEFAULT.row_parity,
    parameter int unsigned COL_PARITY = dnd_pkg::BUILD_DEFAULT.col_parity,
    parameter int unsigned CHIEN_LANES = 8,
    parameter int unsigned STREAMS = 8,
    parameter int unsigned AXI_DATA_WIDTH = 128,
    parameter int unsigned ENGINES = dnd_pkg::BUILD_DEFAULT.engines
);
  import dnd_pkg::*;
  import tb_top_pkg::*;

  localparam build_t BUILD = '{
      rows: ROWS,
      cols: COLS,
      row_parity: ROW_PARITY,
      col_parity: COL_PARITY,
      chien_lanes: CHIEN_LANES,
      streams: STREAMS,
      engines: ENGINES
  };
  localparam int unsigned BLOCK_BYTES = block_bytes(BUILD);
  localparam int unsigned RING_STRIDE = record_offset(BUILD) + 2 * RECORD_ALIGN;
  localparam longint unsigned RING_REGION = 64'h1_0000_0000;
  localparam longint unsigned RING_SPACING = 64'h0100_0000;
  localparam int unsigned RING_SLOTS = 16;
  localparam int unsigned BLOCK_PERIOD = BLOCK_BYTES + 64;
  localparam int unsigned TRAFFIC_STREAMS = STREAMS < 4 ? STREAMS : 4;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic sync = 1'b0;
  logic irq;
  longint edges_since_release;
  longint now;
  longint cycle_limit;
  longint time_offset;

  data_req_t data_req;
  stream_rsp_t data_rsp;
  header_req_t header_req;
  stream_rsp_t header_rsp;
  `DND_AXI_TYPEDEF(axi_bus, AXI_DATA_WIDTH)

  axi_bus_req_t axi_req;
  axi_bus_rsp_t axi_rsp;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;

  always #2 clk = ~clk;

  // Assert reset before the first edge so that it starts with a falling edge
  initial #1 rst_n = 1'b0;

  // Count cycles from the first cycle out of reset
  always @(posedge clk) begin
    if (!rst_n) edges_since_release <= 0;
    else edges_since_release <= edges_since_release + 1;
  end

  assign now = edges_since_release - 2 + longint'(time_offset);

`ifdef DND_GATE_LEVEL
  // The netlist is the default build and takes no parameters
  dnd_top dut (
`else
  dnd_top #(
      .ROWS(BUILD.rows),
      .COLS(BUILD.cols),
      .ROW_PARITY(BUILD.row_parity),
      .COL_PARITY(BUILD.col_parity),
      .CHIEN_LANES(BUILD.chien_lanes),
      .STREAMS(BUILD.streams),
      .ENGINES(BUILD.engines),
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
      .axi_req_t(axi_bus_req_t),
      .axi_rsp_t(axi_bus_rsp_t)
  ) dut (
`endif
      .clk_i(clk),
      .rst_ni(rst_n),
      .data_req_i(data_req),
      .data_rsp_o(data_rsp),
      .header_req_i(header_req),
      .header_rsp_o(header_rsp),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .irq_o(irq),
      .sync_i(sync)
  );

  tb_demod demod (
      .clk_i(clk),
      .rst_ni(rst_n),
      .now_i(now),
      .data_req_o(data_req),
      .data_rsp_i(data_rsp),
      .header_req_o(header_req),
      .header_rsp_i(header_rsp)
  );

  tb_axi_memory #(
      .DATA_W(AXI_DATA_WIDTH),
      .axi_req_t(axi_bus_req_t),
      .axi_rsp_t(axi_bus_rsp_t)
  ) memory (
      .clk_i(clk),
      .rst_ni(rst_n),
      .now_i(now),
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp)
  );

  tb_apb_driver apb (
      .clk_i(clk),
      .rst_ni(rst_n),
      .now_i(now),
      .apb_req_o(apb_req),
      .apb_rsp_i(apb_rsp)
  );

`ifndef DND_GATE_LEVEL
  tb_invariants #(.BUILD(BUILD)) invariants (.clk_i(clk));
`endif

  // Reset and configuration

  // Move rst_ni only at falling edges, away from the edges that sample it
  task automatic reset_assert();
    @(negedge clk);
    rst_n = 1'b0;
  endtask

  task automatic reset_release();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic apply_reset(input int cycles);
    reset_assert();
    repeat (cycles) @(posedge clk);
    tb_model_reset();
    reset_release();
    repeat (2) @(posedge clk);
  endtask

  function automatic longint ring_base(input int stream);
    return longint'(RING_REGION + RING_SPACING * longint'(stream));
  endfunction

  task automatic reg_write(input reg_select_e which, input int stream, input int data);
    apb.write(tb_reg(which, stream, 0), data);
  endtask

  task automatic reg_read(input reg_select_e which, input int stream, input int count, output int data);
    apb.read(tb_reg(which, stream, count), data);
  endtask

  // Commit timing

  // With timed_commits set, the model takes each commit at the end of the cycle in which the design must
  // apply it, found from the COMMIT write on the bus and the blocks on the data stream. Otherwise the model
  // takes it once COMMIT reads zero, which is right only while idle cycles separate the blocks.
  bit timed_commits = 1'b0;
  bit commit_waiting = 1'b0;
  bit commit_at_tlast;
  longint commit_effect = -1;
  longint shadow_access = -2;
  int commits_timed = 0;

  function automatic bit shadow_register(input int address);
    int shadow;
    int data;
    for (int index = 0; index < tb_cfg_write_count(); index++) begin
      tb_cfg_write(index, shadow, data);
      if (shadow == address) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Take effect in the first cycle from the access phase that is free of a block or is a tlast cycle,
  // but never in the cycle after the access phase of a shadow write
  always @(posedge clk) begin
    bit access;
    bit beat;
    if (!rst_n) begin
      commit_waiting = 1'b0;
    end else if (timed_commits) begin
      access = apb_req.psel && apb_req.penable && apb_rsp.pready && apb_req.pwrite;
      if (access && int'(apb_req.paddr) == tb_reg(REG_COMMIT, 0, 0)) begin
        if (apb_req.pwdata[0]) commit_waiting = 1'b1;
      end else if (access && shadow_register(int'(apb_req.paddr))) begin
        shadow_access = now;
      end
      beat = data_req.tvalid && data_rsp.tready;
      if (commit_waiting && now != shadow_access + 1 && (beat ? data_req.tlast : !demod.in_block)) begin
        commit_waiting = 1'b0;
        commit_effect = now;
        commit_at_tlast = beat;
        commits_timed++;
        tb_cfg_commit_at(now);
      end
      tb_cfg_due(now);
    end
  end

  // Program the shadow copy, commit, and wait for it to become active
  task automatic commit_config(input bit expect_refused = 1'b0, input int max_tries = 32);
    int address;
    int data;
    int active;
    int tries;
    for (int index = 0; index < tb_cfg_write_count(); index++) begin
      tb_cfg_write(index, address, data);
      apb.write(address, data);
    end
    apb.write(tb_reg(REG_COMMIT, 0, 0), 1);
    tries = 0;
    do begin
      reg_read(REG_COMMIT, 0, 0, data);
      tries++;
    end while (data[0] && tries < max_tries);
    tb_check(!data[0], "commit leaves the pending state");
    reg_read(REG_ACTIVE_CTRL, 0, 0, active);
    if (expect_refused) begin
      reg_read(REG_COMMIT_STATUS, 0, 0, data);
      tb_check(data != 0, "refused commit reports its cause");
    end else begin
      tb_check(active == tb_cfg_ctrl_value(), "commit becomes active between blocks");
      if (!timed_commits) tb_cfg_committed();
    end
  endtask

  task automatic default_config(input int streams, input int passes);
    tb_cfg_enable(1);
    tb_cfg_raw(0);
    tb_cfg_passes(passes);
    tb_cfg_policy(1, POLICY_FLAGS);
    for (int pass = 2; pass <= MAX_PASSES; pass++) tb_cfg_policy(pass, POLICY_FAILED);
    for (int stream = 0; stream < int'(BUILD.streams); stream++) begin
      tb_cfg_ring(stream, ring_base(stream), stream < streams ? RING_SLOTS : 0, RING_STRIDE);
    end
    commit_config();
  endtask

  // Free ring slots as records are checked
  initial begin
    int stream;
    int value;
    forever begin
      @(posedge clk);
      if (rst_n && tb_consumer_due(stream, value) != 0) begin
        reg_write(REG_CONSUMER, stream, value);
        tb_consumer_written(stream, value);
      end
    end
  end

  // Hand every consumer write to the model in its access phase, and let the output move on
  always @(posedge clk) begin
    if (rst_n && now >= 0) begin
      if (apb_req.psel && apb_req.penable && apb_rsp.pready && apb_req.pwrite) begin
        for (int stream = 0; stream < int'(BUILD.streams); stream++) begin
          if (int'(apb_req.paddr) == tb_reg(REG_CONSUMER, stream, 0)) begin
            tb_consumer_access(stream, int'(apb_req.pwdata[15:0]), now);
          end
        end
      end
      tb_output_due(now);
    end
  end

  // Random consumer writes, also while the output is busy and while a ring is full. A third of them
  // fill the ring on purpose, so that blocks are discarded in the middle of traffic.
  int consumer_random_gap = 0;
  int consumer_random_streams = 1;
  int consumer_random_writes = 0;

  task automatic consumer_random_start(input int streams, input int gap);
    tb_consumer_follow(0);
    consumer_random_streams = streams;
    consumer_random_gap = gap;
    $display("[test] consumer indices written at random, 1 to %0d cycles apart, a third of them filling the ring", gap);
  endtask

  task automatic consumer_random_stop();
    consumer_random_gap = 0;
    $display("[result] %0d random consumer writes, %0d blocks discarded for a full ring", consumer_random_writes,
             tb_discards());
    tb_check(tb_discards() > 0, "some blocks discarded for a full ring in the middle of traffic");
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && consumer_random_gap > 0) begin
        int stream;
        int slots;
        int producer;
        int value;
        idle($urandom_range(consumer_random_gap, 1));
        stream = $urandom_range(consumer_random_streams - 1);
        slots = tb_ring_slots(stream);
        if (slots > 2 && rst_n && consumer_random_gap > 0) begin
          producer = int'(tb_reg_expected(REG_PRODUCER, stream, 0));
          if ($urandom_range(2) == 0) value = (producer + 1) % slots;
          else value = (producer + 2 + $urandom_range(slots - 3)) % slots;
          reg_write(REG_CONSUMER, stream, value);
          consumer_random_writes++;
        end
      end
    end
  end

  // Traffic helpers

  function automatic longint header_for(input int stream, input int id);
    return {8'(stream), 24'h00d0d0, 32'(id)};
  endfunction

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic send(input int id, input int stream, input int gap);
    idle(gap);
    demod.send_header(header_for(stream, id));
    demod.send_block(id);
  endtask

  task automatic wait_records(input longint limit_cycles);
    longint start;
    idle(2);
    start = now;
    while (tb_expected_pending() > 0 && now - start < limit_cycles) @(posedge clk);
    tb_check(tb_expected_pending() == 0, "every expected record arrived in time");
    idle(300);
  endtask

  function automatic int latency_of(input int passes);
    return tb_model_latency(passes);
  endfunction

  // Scale a byte count chosen for the default block to this geometry
  function automatic int scaled(input int default_count);
    return int'(longint'(default_count) * BLOCK_BYTES / block_bytes(BUILD_DEFAULT));
  endfunction

  // Most passes kept back to back at 64-cycle gaps. One engine must be free again one cycle after the next
  // tlast. With two engines each block has two periods, but the engine it leaves must also be free by the
  // earliest tlast of a full block behind it, which is the tighter bound.
  function automatic longint sustained_bound();
    if (BUILD.engines > 1) return longint'(BLOCK_PERIOD) + longint'(BLOCK_BYTES) + 1;
    return longint'(BLOCK_PERIOD) + 1;
  endfunction

  function automatic int sustained_passes();
    int passes;
    passes = 0;
    for (int count = 1; count <= specified_most_passes(); count++) begin
      if (longint'(latency_of(count)) <= sustained_bound()) passes = count;
    end
    return passes;
  endfunction

  // Part of a split run (+part, +parts), the whole run where none is given
  function automatic void part_of_run(output int part, output int parts);
    if (!$value$plusargs("part=%d", part)) part = 1;
    if (!$value$plusargs("parts=%d", parts)) parts = 1;
    tb_check(parts >= 1 && part >= 1 && part <= parts, "the run names a part within its part count");
    if (parts < 1) parts = 1;
    if (parts > 1) $display("[test] part %0d of %0d", part, parts);
  endfunction

  // Take the pass limit from the engine count, not from the design's package
  function automatic int specified_most_passes();
    return BUILD.engines > 1 ? 12 : 6;
  endfunction

  // Twelve blocks back to back at the count the latency table gives this build
  task automatic test_sustained(input int blocks);
    int table_passes;
    if (!$value$plusargs("sustained=%d", table_passes)) table_passes = 0;
    $display("[test] sustained: %0d passes in the latency table, %0d by the rule, L %0d within %0d cycles, block period %0d",
             table_passes, sustained_passes(), latency_of(sustained_passes()), sustained_bound(), BLOCK_PERIOD);
    tb_check(table_passes > 0, "the run names the build's sustained count (+sustained)");
    tb_check(sustained_passes() == table_passes, "the rule for back-to-back blocks gives the table's sustained count");
    if (table_passes < 1) table_passes = 1;
    test_throughput(blocks, table_passes);
    if (tb_drops() == 0 && tb_records() == blocks) begin
      $display("[case] %0d blocks kept back to back at %0d passes, the most this build sustains", blocks,
               table_passes);
    end
    tb_check(tb_records() == blocks, "a record for every block sent");
  endtask

  task automatic check_counter(input reg_select_e which, input string name);
    int value;
    longint expected;
    reg_read(which, 0, 0, value);
    expected = tb_reg_expected(which, 0, 0);
    if (expected >= 0 && longint'(value) != expected) begin
      $display("ERROR counter %s reads %0d, model %0d", name, value, expected);
    end
    tb_check(expected < 0 || longint'(value) == expected, name);
  endtask

  task automatic check_counters();
    check_counter(REG_COUNT_DISABLED, "discarded-disabled counter");
    check_counter(REG_COUNT_NO_HEADER, "no-header counter");
    check_counter(REG_COUNT_BAD_STREAM, "bad-stream counter");
    check_counter(REG_COUNT_NO_BUFFER, "no-buffer counter");
    check_counter(REG_COUNT_NO_BANK, "no-bank counter");
    check_counter(REG_COUNT_ENGINE_BUSY, "engine-busy counter");
    check_counter(REG_COUNT_STALE_HEADER, "stale-header counter");
    check_counter(REG_COUNT_OVER_LENGTH, "over-length counter");
    check_counter(REG_COUNT_RING_FULL, "ring-full counter");
    check_counter(REG_COUNT_WRITE_ERROR, "write-error counter");
    check_counter(REG_COUNT_QUEUE_FULL, "queue-full counter");
    check_counter(REG_COUNT_MEMORY_CORRECTED, "memory-corrected counter");
    check_counter(REG_COUNT_MEMORY_UNCORRECTABLE, "memory-uncorrectable counter");
  endtask

  task automatic check_producers(input int streams);
    int value;
    for (int stream = 0; stream < streams; stream++) begin
      reg_read(REG_PRODUCER, stream, 0, value);
      if (longint'(value) != tb_reg_expected(REG_PRODUCER, stream, 0)) begin
        $display("ERROR producer of stream %0d reads %0d, model %0d", stream, value,
                 tb_reg_expected(REG_PRODUCER, stream, 0));
      end
      tb_check(longint'(value) == tb_reg_expected(REG_PRODUCER, stream, 0), "producer index");
    end
  endtask

  task automatic check_statistics(input int streams);
    int value;
    for (int stream = 0; stream < streams; stream++) begin
      for (int count = 0; count < int'(STAT_COUNT); count++) begin
        reg_read(REG_STAT_TOTAL, stream, count, value);
        if (longint'(value) != tb_reg_expected(REG_STAT_TOTAL, stream, count)) begin
          $display("ERROR stream %0d total %0d reads %0d, model %0d", stream, count, value,
                   tb_reg_expected(REG_STAT_TOTAL, stream, count));
        end
        tb_check(longint'(value) == tb_reg_expected(REG_STAT_TOTAL, stream, count), "statistics total");
        reg_read(REG_STAT_WINDOW, stream, count, value);
        if (longint'(value) != tb_reg_expected(REG_STAT_WINDOW, stream, count)) begin
          $display("ERROR stream %0d window %0d reads %0d, model %0d", stream, count, value,
                   tb_reg_expected(REG_STAT_WINDOW, stream, count));
        end
        tb_check(longint'(value) == tb_reg_expected(REG_STAT_WINDOW, stream, count), "statistics window");
      end
      reg_read(REG_STAT_FILL, stream, 0, value);
      tb_check(longint'(value) == tb_reg_expected(REG_STAT_FILL, stream, 0), "statistics window fill");
      reg_read(REG_STAT_CROSSED, stream, 0, value);
      if (longint'(value) != tb_reg_expected(REG_STAT_CROSSED, stream, 0)) begin
        $display("ERROR stream %0d crossed bits %b, model %b", stream, value[4:0],
                 tb_reg_expected(REG_STAT_CROSSED, stream, 0));
      end
      tb_check(longint'(value) == tb_reg_expected(REG_STAT_CROSSED, stream, 0), "threshold crossings");
    end
  endtask

  // Tests

  task automatic test_smoke();
    int id;
    int value;
    $display("[test] smoke: one clean block");
    default_config(1, 4);
    reg_read(REG_LATENCY, 0, 0, value);
    tb_check(value == latency_of(4), "latency register matches the four-pass L");
    id = tb_block_new();
    send(id, 0, 10);
    wait_records(longint'(latency_of(4)) + 20_000);
    check_producers(1);
    check_counters();
    check_statistics(1);
  endtask

  task automatic test_errors(input int blocks);
    $display("[test] random errors: %0d blocks over %0d streams", blocks, TRAFFIC_STREAMS);
    memory.aw_stall_percent = 20;
    memory.w_stall_percent = 20;
    memory.b_delay_max = 64;
    demod.pause_percent = 1;
    demod.pause_max = 5;
    for (int index = 0; index < blocks; index++) begin
      int id;
      int passes;
      passes = 1 + (index % int'(max_passes(BUILD)));
      tb_cfg_threshold(3, scaled(1500));
      tb_cfg_threshold(4, scaled(2500));
      default_config(TRAFFIC_STREAMS, passes);
      id = tb_block_new();
      tb_block_errors(id, scaled(50 + $urandom_range(1500)), $urandom_range(40));
      $display("[test] block %0d of %0d, %0d passes", index + 1, blocks, passes);
      send(id, index % TRAFFIC_STREAMS, 64);
      wait_records(longint'(latency_of(passes)) + 30_000);
    end
    check_producers(TRAFFIC_STREAMS);
    check_counters();
    check_statistics(TRAFFIC_STREAMS);
  endtask

  task automatic test_throughput(input int blocks, input int passes = 4);
    longint start;
    $display("[test] back-to-back: %0d blocks at %0d passes and 64-cycle gaps, write channel stalled half the time",
             blocks, passes);
    memory.aw_stall_percent = 50;
    memory.w_stall_percent = 50;
    memory.b_delay_max = 256;
    default_config(TRAFFIC_STREAMS, passes);
    start = now;
    for (int index = 0; index < blocks; index++) begin
      int id;
      id = tb_block_new();
      tb_block_errors(id, scaled($urandom_range(400)), 20);

      // Idle 62 cycles, since sending the header adds two more before the first beat
      send(id, index % TRAFFIC_STREAMS, 62);
      $display("[test] block %0d sent at %0d", index + 1, now);
    end
    wait_records(longint'(latency_of(passes)) + 4 * BLOCK_PERIOD);
    $display("[result] blocks in %0d, records %0d, drop records %0d, cycles %0d", tb_blocks_in(), tb_records(),
             tb_drops(), now - start);
    tb_check(tb_drops() == 0, "no block dropped at back-to-back arrival");
    check_producers(TRAFFIC_STREAMS);
    check_counters();
  endtask

  task automatic test_latency();
    $display("[test] latency for every pass count");
    for (int passes = 1; passes <= int'(max_passes(BUILD)); passes++) begin
      int id;
      int value;
      default_config(1, passes);
      reg_read(REG_LATENCY, 0, 0, value);
      tb_check(value == latency_of(passes), "latency register");
      id = tb_block_new();
      tb_block_errors(id, scaled(800), 20);
      send(id, 0, 64);
      wait_records(longint'(latency_of(passes)) + 20_000);
      $display("[result] L at %0d passes: %0d cycles (register %0d)", passes, latency_of(passes), value);
    end
  endtask

  // Header pairing after enable, late, extra and lost tlast
  task automatic test_header_pairing();
    int ids[8];
    $display("[test] header pairing after an enable, a late header, an extra header and a lost tlast");
    tb_cfg_enable(0);
    for (int stream = 0; stream < 2; stream++) tb_cfg_ring(stream, ring_base(stream), RING_SLOTS, RING_STRIDE);
    commit_config();

    $display("[test] two blocks while disabled, headers queued");
    for (int index = 0; index < 2; index++) begin
      ids[index] = tb_block_new();
      tb_block_truncate(ids[index], 2000);
      send(ids[index], 0, 64);
    end
    default_config(2, 2);
    ids[2] = tb_block_new();
    send(ids[2], 1, 64);
    wait_records(longint'(latency_of(2)) + 20_000);

    $display("[test] header one cycle late");
    ids[3] = tb_block_new();
    ids[4] = tb_block_new();
    fork
      demod.send_block(ids[3]);
      begin
        int seen;
        seen = demod.beats_seen;
        wait (demod.beats_seen > seen);
        demod.send_header(header_for(0, ids[3]));
      end
    join
    send(ids[4], 1, 64);
    wait_records(longint'(latency_of(2)) + 20_000);

    $display("[test] extra header");
    ids[5] = tb_block_new();
    idle(64);
    demod.send_header(header_for(1, 999));
    idle(5);
    send(ids[5], 0, 5);
    wait_records(longint'(latency_of(2)) + 20_000);

    $display("[test] lost tlast followed by two good blocks");
    ids[6] = tb_block_join(tb_block_new(), tb_block_new());
    send(ids[6], 0, 64);
    ids[7] = tb_block_new();
    send(ids[7], 1, 64);
    send(tb_block_new(), 0, 64);
    wait_records(longint'(latency_of(2)) + 3 * BLOCK_PERIOD);
    check_counters();
  endtask

  // Back-to-back with errors in the next block's first rows
  task automatic test_syndrome_bank_handover();
    $display("[test] banks change hands with pass-1 errors at 64- and 1-cycle gaps");
    default_config(2, 4);
    for (int gap = 64; gap >= 1; gap -= 63) begin
      int first;
      int second;
      first = tb_block_new();
      for (int row = 0; row < 12; row++) tb_block_row_errors(first, row * 15, 3, 7, 11, 0);
      second = tb_block_new();
      for (int row = 0; row < 4; row++) tb_block_row_errors(second, row, 1, 3, 17, 0);
      send(first, 0, 64);
      send(second, 1, gap - 1);
      wait_records(longint'(latency_of(4)) + 2 * BLOCK_PERIOD);
    end
  endtask

  // A truncated block dropped while the engine is busy
  task automatic test_engine_busy_truncated_block();
    int ids[5];
    $display("[test] engine-busy drop of a truncated block");
    default_config(1, 4);
    ids[0] = tb_block_new();
    tb_block_errors(ids[0], 300, 10);
    ids[1] = tb_block_new();
    tb_block_truncate(ids[1], 5_000);
    ids[2] = tb_block_new();
    ids[3] = tb_block_new();
    ids[4] = tb_block_new();
    tb_block_truncate(ids[4], tb_index(200, 0));
    for (int index = 0; index < 5; index++) send(ids[index], 0, 64);
    wait_records(longint'(latency_of(4)) + 2 * BLOCK_PERIOD);
    check_counters();
  endtask

  // Next-block rows at several start phases against the later passes
  task automatic test_start_phase_sweep(input int blocks);
    $display("[test] start phase sweep: %0d blocks, gaps stepping through a row", blocks);
    default_config(2, 4);
    for (int index = 0; index < blocks; index++) begin
      int id;
      id = tb_block_new();
      tb_block_errors(id, 600, 10);
      for (int row = 0; row < 3; row++) tb_block_row_errors(id, row, 5, 4, 9, 0);
      send(id, index % 2, 64 + (index * 23) % int'(BUILD.cols));
    end
    wait_records(longint'(latency_of(4)) + 2 * BLOCK_PERIOD);
  endtask

  // Lost rows that end while a full row's pass-1 result returns
  task automatic test_lost_row_meets_row_result();
    int id;
    $display("[test] a full row with errors followed by a run of short rows");
    default_config(1, 4);
    id = tb_block_new();
    tb_block_row_errors(id, 29, 100, 3, 20, 0);
    for (int row = 40; row >= 30; row--) tb_block_delete(id, tb_index(row, 140), int'(BUILD.cols) - 140);
    send(id, 0, 64);
    wait_records(longint'(latency_of(4)) + 20_000);
  endtask

  // Pulse sync_i and move the testbench count to the load cycle
  task automatic sync_load(input longint load, input int high_cycles);
    longint load_cycle;
    reg_write(REG_TIME_LOAD_LO, 0, int'(load[31:0]));
    reg_write(REG_TIME_LOAD_HI, 0, int'(load[63:32]));
    idle(10);

    // Change sync_i only at falling edges to keep it apart from the sampling edge
    @(negedge clk);
    sync = 1'b1;
    load_cycle = now + 3;
    repeat (3) @(posedge clk);
    @(negedge clk);
    time_offset += load - load_cycle;
    repeat (high_cycles - 3) @(negedge clk);
    sync = 1'b0;
    $display("[test] sync raised for %0d cycles, timebase loaded with %0d", high_cycles, load);
  endtask

  task automatic check_time(input string name);
    int low;
    int high;
    longint setup;
    reg_read(REG_TIME_LO, 0, 0, low);
    setup = apb.last_setup;
    reg_read(REG_TIME_HI, 0, 0, high);
    $display("[test] timebase read %h_%h, set up in cycle %0d", high, low, setup);
    tb_check(low == int'(setup[31:0]), {name, ": low word is the count of the setup cycle"});
    tb_check(high == int'(setup[63:32]), {name, ": high word latched by the low-word read"});
  endtask

  // Load the timebase through the sync input, across the 32-bit carry
  task automatic test_sync();
    $display("[test] sync pulse loads the timebase");
    default_config(1, 2);
    check_time("before the load");
    sync_load(64'h1_0000_0000 - 40_000, 5);
    check_time("after the load");
    send(tb_block_new(), 0, 64);
    wait_records(longint'(latency_of(2)) + 20_000);
    check_time("after the carry");
    tb_check(now > 64'h1_0000_0000, "timebase carried into the high word");

    $display("[test] second pulse, held high for 40 cycles");
    sync_load(64'h0123_4567_89ab_0000, 40);
    check_time("after the second load");
    idle(50);
    check_time("with sync low again");
    send(tb_block_new(), 0, 64);
    wait_records(longint'(latency_of(2)) + 20_000);
  endtask

  // Errors-only passes 2 and 3, then pass 4 corrects the whole block
  task automatic test_bitmaps_of_delivered_block();
    int id;
    $display("[test] 17 failed rows, 11 failed columns, clean after four passes");
    default_config(1, corner_pass_count(4));
    id = tb_block_new();
    for (int row = 0; row < 9; row++) tb_block_row_errors(id, 10 + 20 * row, 3, 11, 15, 0);
    for (int row = 0; row < 8; row++) tb_block_row_errors(id, 15 + 20 * row, 4 + row, 6, 15, 0);
    corner_send(id, 4);
  endtask

  // Errors in parity bytes only
  task automatic test_parity_rows_and_columns();
    int id;
    $display("[test] errors in the parity rows and parity columns");
    default_config(1, 4);
    id = tb_block_new();
    for (int row = 0; row < 30; row++) tb_block_row_errors(id, row * 6, 172, 1 + row % 7, 1, 0);
    for (int row = 192; row < 208; row++) tb_block_row_errors(id, row, row, 3, 41, 0);
    send(id, 0, 64);
    wait_records(longint'(latency_of(4)) + 20_000);
  endtask

  // Missing rows at the end of a truncated block
  task automatic test_truncated_block();
    int id;
    $display("[test] truncated after row 203 with 10 failed rows");
    default_config(1, 4);
    id = tb_block_new();
    for (int row = 0; row < 10; row++) tb_block_row_errors(id, 5 + 19 * row, 2, 8, 13, 0);
    tb_block_truncate(id, tb_index(204, 0));
    send(id, 0, 64);
    wait_records(longint'(latency_of(4)) + 20_000);

    $display("[test] one pass, truncated after row 150");
    default_config(1, 1);
    id = tb_block_new();
    tb_block_truncate(id, tb_index(150, 0));
    send(id, 0, 64);
    wait_records(longint'(latency_of(1)) + 20_000);
  endtask

  // Lost tlast with headers sent in the gaps
  task automatic test_lost_tlast_headers();
    int first;
    int second;
    int third;
    $display("[test] lost tlast, the next block keeps its own header");
    default_config(3, 2);
    first = tb_block_new();
    second = tb_block_new();
    third = tb_block_new();
    idle(64);
    demod.send_header(header_for(0, first));
    fork
      demod.send_block(tb_block_join(first, second));
      begin
        idle(int'(BUILD.rows * BUILD.cols) + 30);
        demod.send_header(header_for(1, second));
      end
    join
    send(third, 2, 64);
    wait_records(longint'(latency_of(2)) + 2 * BLOCK_PERIOD);
    check_counters();
  endtask

  // Ring change, raw mode and a refused commit
  task automatic test_ring_change();
    int id;
    int value;
    $display("[test] ring change with blocks in flight");
    default_config(1, 2);
    for (int index = 0; index < 3; index++) send(tb_block_new(), 0, 64);
    tb_cfg_ring(0, ring_base(0) + 64'h0080_0000, 4, RING_STRIDE);
    commit_config();
    for (int index = 0; index < 2; index++) send(tb_block_new(), 0, 64);
    wait_records(longint'(latency_of(2)) + 3 * BLOCK_PERIOD);
    reg_read(REG_RING_STATUS, 0, 0, value);
    tb_check(value[0] == 1'b1, "ring switch reported");
    reg_read(REG_OLD_PRODUCER, 0, 0, value);
    tb_check(value == 3, "old producer index latched");
    tb_consumer_follow(0);
    reg_write(REG_CONSUMER, 0, 1);
    reg_read(REG_CONSUMER, 0, 0, value);
    tb_check(value == 0, "consumer write ignored while the switch bit is set");
    tb_cfg_ring(0, ring_base(0), 8, RING_STRIDE);
    commit_config(1'b1);
    tb_cfg_ring(0, ring_base(0) + 64'h0080_0000, 4, RING_STRIDE);
    reg_write(REG_RING_STATUS, 0, 1);
    tb_switch_cleared(0);
    reg_write(REG_CONSUMER, 0, 2);
    tb_consumer_written(0, 2);
    tb_consumer_follow(1);

    $display("[test] raw mode switched on at a boundary");
    tb_cfg_raw(1);
    commit_config();
    id = tb_block_new();
    tb_block_errors(id, 100, 0);
    send(id, 0, 64);
    wait_records(longint'(latency_of(2)) + 20_000);
    tb_cfg_raw(0);
    commit_config();

    $display("[test] commit with a short stride is refused");
    tb_cfg_ring(1, ring_base(1), 4, 256);
    commit_config(1'b1);
    tb_cfg_ring(1, ring_base(1), 0, RING_STRIDE);
    check_producers(1);
  endtask

  // Slipped bytes and false marks
  task automatic test_slipped_bytes_and_marks();
    int ids[5];
    $display("[test] inserted byte, dropped byte, missing mark, false mark, cut row");
    default_config(1, 4);
    for (int index = 0; index < 5; index++) ids[index] = tb_block_new();
    tb_block_insert(ids[0], tb_index(50, 10));
    tb_block_delete(ids[1], tb_index(50, 10), 1);
    tb_block_mark(ids[2], tb_index(51, 0), 0);
    tb_block_mark(ids[3], tb_index(50, 100), 1);
    tb_block_delete(ids[4], tb_index(50, 100), 82);
    for (int index = 0; index < 5; index++) begin
      tb_block_errors(ids[index], 200, 10);
      send(ids[index], 0, 64);
    end
    wait_records(longint'(latency_of(4)) + 2 * BLOCK_PERIOD);
  endtask

  // Error responses to a data burst and to a record
  task automatic test_write_error();
    longint slot_base;
    $display("[test] write errors: a data burst, then a record");
    default_config(1, 2);
    slot_base = ring_base(0);
    memory.error_address = slot_base + 64'h1000;
    send(tb_block_new(), 0, 64);
    wait_records(longint'(latency_of(2)) + 20_000);
    memory.error_address = slot_base + RING_STRIDE + tb_record_offset();
    send(tb_block_new(), 0, 64);
    wait_records(longint'(latency_of(2)) + 20_000);
    memory.error_address = -1;
    tb_check(tb_write_errors() == 2, "both error responses were given");
    check_producers(1);
    check_counters();
  endtask

  // A full ring discards the block and keeps its producer index
  task automatic test_ring_full();
    $display("[test] ring full: four slots, nothing consumed");
    tb_consumer_follow(0);
    tb_cfg_enable(1);
    tb_cfg_passes(1);
    for (int stream = 0; stream < int'(BUILD.streams); stream++) begin
      tb_cfg_ring(stream, ring_base(stream), stream == 0 ? 4 : 0, RING_STRIDE);
    end
    commit_config();
    for (int index = 0; index < 4; index++) send(tb_block_new(), 0, 64);
    idle(latency_of(1) + 10_000);
    wait_records(20_000);
    check_producers(1);
    check_counter(REG_COUNT_RING_FULL, "ring-full counter");

    $display("[test] ring full: consume three slots, then one more block");
    reg_write(REG_CONSUMER, 0, 3);
    tb_consumer_written(0, 3);
    tb_consumer_follow(1);
    send(tb_block_new(), 0, 64);
    wait_records(latency_of(1) + 20_000);
    check_producers(1);
    check_counters();
  endtask

  // All four buffers wait for a stalled write channel
  task automatic test_no_buffer();
    $display("[test] no buffer: write channel stopped while five blocks arrive");
    default_config(1, 1);
    memory.aw_stall_percent = 100;
    for (int index = 0; index < 5; index++) send(tb_block_new(), 0, 64);
    idle(1000);
    memory.aw_stall_percent = 0;
    wait_records(4 * BLOCK_PERIOD);
    send(tb_block_new(), 0, 64);
    wait_records(latency_of(1) + 20_000);
    check_counters();
  endtask

  task automatic test_missing_header();
    int id;
    $display("[test] missing header: block dropped without a record");
    default_config(1, 2);
    id = tb_block_new();
    idle(64);
    demod.send_block(id);
    send(tb_block_new(), 0, 64);
    wait_records(longint'(latency_of(2)) + 2 * BLOCK_PERIOD);
    check_counters();
  endtask

  task automatic test_tvalid_pause();
    int id;
    $display("[test] tvalid pause of 200 cycles in mid-row with a pass-1 error at byte 0");
    default_config(1, 2);
    id = tb_block_new();
    tb_block_row_errors(id, 40, 0, 2, 50, 0);
    idle(64);
    demod.send_header(header_for(0, id));
    demod.send_block(id, tb_index(40, 90), 200);
    demod.pause_percent = 2;
    demod.pause_max = 40;
    id = tb_block_new();
    tb_block_errors(id, 400, 20);
    send(id, 0, 64);
    demod.pause_percent = 0;
    wait_records(longint'(latency_of(2)) + 2 * BLOCK_PERIOD);
  endtask

  // Lost rows that hold zeros still count as lost
  task automatic test_zero_lost_rows();
    int id;
    $display("[test] zero lost rows: missing rows hold zeros and stay failed");
    default_config(1, 1);
    id = tb_block_new();
    tb_block_truncate(id, tb_index(190, 0));
    send(id, 0, 64);
    wait_records(longint'(latency_of(1)) + 20_000);
    default_config(1, 3);
    id = tb_block_new();
    tb_block_truncate(id, tb_index(196, 0));
    send(id, 0, 64);
    wait_records(longint'(latency_of(3)) + 20_000);
  endtask

  task automatic test_short_row();
    int lengths[8] = '{1, 50, 90, 91, 100, 136, 137, 150};
    $display("[test] short rows under and around half a row");
    default_config(1, 4);
    foreach (lengths[index]) begin
      int id;
      id = tb_block_new();
      tb_block_delete(id, tb_index(60, lengths[index]), int'(BUILD.cols) - lengths[index]);
      $display("[test] row 60 cut to %0d bytes", lengths[index]);
      send(id, 0, 64);
    end
    wait_records(longint'(latency_of(4)) + 2 * BLOCK_PERIOD);
  endtask

  // Reset while a block is open and the next header waits
  task automatic test_reset();
    int id;
    int next;
    $display("[test] reset in mid-block while the next header is presented");
    default_config(2, 2);
    id = tb_block_new();
    next = tb_block_new();
    fork
      send(id, 0, 64);
      begin
        idle(64 + 20_000);
        demod.send_header(header_for(1, 7777));
        idle(100);
        reset_assert();
        idle(2);
        demod.hold_header(header_for(1, next));
        idle(3);
        tb_model_reset();
        reset_release();
      end
    join
    demod.wait_header_taken();
    default_config(2, 2);
    idle(CLEAR_CYCLES + 20);
    demod.send_block(next);
    wait_records(longint'(latency_of(2)) + 20_000);
    check_counters();
  endtask

  // Every port in the first cycle after reset
  task automatic test_first_cycle();
    int id;
    int value;
    $display("[test] access on every port in the first cycle after reset");
    reset_assert();
    idle(4);
    tb_model_reset();
    id = tb_block_new();
    tb_block_truncate(id, 500);
    demod.hold_header(header_for(0, id));
    reset_release();
    idle(1);
    @(negedge clk);
    fork
      apb.write(threshold_address(), 32'h1234);
      demod.send_block(id);
      demod.wait_header_taken();
    join
    tb_check(apb.last_setup == 0, "register access set up in the first cycle");
    tb_check(demod.last_header == 0, "header taken in the first cycle");
    tb_check(demod.last_arrival == 0, "data beat taken in the first cycle");
    $display("[test] first cycle: setup at %0d, header at %0d, beat at %0d", apb.last_setup, demod.last_header,
             demod.last_arrival);
    apb.read(threshold_address(), value);
    tb_check(value == 32'h1234, "register write in the first cycle took effect");
    idle(100);
    check_counter(REG_COUNT_DISABLED, "block in the first cycle discarded while disabled");
  endtask


  // Enable in mid-traffic with a header queued, then a late and an extra header
  task automatic test_enable_mid_traffic();
    int ids[6];
    $display("[test] decoder enabled while a block is open");
    tb_cfg_enable(0);
    tb_cfg_passes(2);
    for (int stream = 0; stream < 2; stream++) tb_cfg_ring(stream, ring_base(stream), RING_SLOTS, RING_STRIDE);
    commit_config();
    for (int index = 0; index < 6; index++) begin
      ids[index] = tb_block_new();
      tb_block_errors(ids[index], 200, 10);
    end

    $display("[test] block 1 takes a header queued during block 0, both discarded");
    idle(64);
    demod.send_header(header_for(0, ids[0]));
    fork
      demod.send_block(ids[0]);
      begin
        idle(5_000);
        demod.send_header(header_for(0, ids[1]));
      end
    join

    $display("[test] commit and the next header during block 1");
    idle(64);
    fork
      demod.send_block(ids[1]);
      begin
        idle(5_000);
        tb_cfg_enable(1);
        commit_config(1'b0, 20_000);
        $display("[test] enable took effect at %0d", now);
      end
      begin
        idle(10_000);
        demod.send_header(header_for(1, ids[2]));
      end
    join
    idle(64);
    demod.send_block(ids[2]);

    $display("[test] header one cycle late, then an extra header");
    idle(64);
    fork
      demod.send_block(ids[3]);
      begin
        int seen;
        seen = demod.beats_seen;
        wait (demod.beats_seen > seen);
        demod.send_header(header_for(0, ids[3]));
      end
    join
    idle(64);
    demod.send_header(header_for(1, 999));
    send(ids[4], 1, 5);
    send(ids[5], 0, 64);
    wait_records(longint'(latency_of(2)) + 3 * BLOCK_PERIOD);
    tb_check(tb_reg_expected(REG_COUNT_DISABLED, 0, 0) == 2, "two blocks discarded before the enable");
    tb_check(tb_reg_expected(REG_COUNT_NO_HEADER, 0, 0) == 1, "block with a late header dropped");
    tb_check(tb_reg_expected(REG_COUNT_STALE_HEADER, 0, 0) == 2, "late and extra headers stale");
    check_counters();
    check_producers(2);
  endtask

  // Two and three fixes in one 16-byte buffer word in the second row pass
  task automatic test_fixes_sharing_buffer_word();
    int id;
    int rows[17];
    $display("[test] 17 rows fail pass 1, columns 0 to 2 fail pass 2, pass 3 fixes them with erasures");
    default_config(1, 4);
    id = tb_block_new();

    // Rows 10 to 170 in steps of 10 all start at most 12 bytes into a buffer word, so columns 0 to 2 share it
    for (int index = 0; index < 17; index++) begin
      rows[index] = 10 * (index + 1);
      if (index < 9) tb_block_row_errors(id, rows[index], 0, 3, 1, 0);
      else tb_block_row_errors(id, rows[index], 0, 2, 1, 0);
      tb_block_row_errors(id, rows[index], 30 + 8 * index, index < 9 ? 3 : 4, 1, 0);
    end
    send(id, 0, 64);
    wait_records(longint'(latency_of(4)) + 20_000);
  endtask

  task automatic check_irq(input bit expected, input string name);
    idle(3);
    if (irq !== expected) $display("ERROR irq_o is %b, expected %b: %s", irq, expected, name);
    tb_check(irq === expected, name);
  endtask

  task automatic check_cause(input int cause, input string name);
    int value;
    reg_read(REG_INT_STATUS, 0, 0, value);
    if (!value[cause]) $display("ERROR INT_STATUS reads %h, bit %0d expected: %s", value, cause, name);
    tb_check(value[cause] == 1'b1, name);
  endtask

  task automatic clear_causes(input int bits);
    int value;
    reg_write(REG_INT_STATUS, 0, bits);
    reg_read(REG_INT_STATUS, 0, 0, value);
    tb_check((value & bits) == 0, "written ones clear their interrupt causes");
  endtask

  // Each enabled cause raises irq_o until it is written back
  task automatic test_irq();
    int id;
    int value;
    $display("[test] interrupts: COMMIT_DONE, PRODUCER, DROP and COMMIT_ERROR");
    default_config(1, 1);
    check_cause(INT_COMMIT_DONE, "commit sets COMMIT_DONE");
    check_irq(0, "irq_o low while every cause is disabled");
    reg_write(REG_INT_ENABLE, 0, 1 << INT_COMMIT_DONE);
    check_irq(1, "enabled COMMIT_DONE raises irq_o");
    clear_causes(1 << INT_COMMIT_DONE);
    check_irq(0, "irq_o falls after COMMIT_DONE is cleared");

    $display("[test] interrupts: producer index change");
    reg_write(REG_INT_ENABLE, 0, 1 << INT_PRODUCER);
    send(tb_block_new(), 0, 64);
    wait_records(longint'(latency_of(1)) + 20_000);
    check_cause(INT_PRODUCER, "record sets PRODUCER");
    check_irq(1, "producer change raises irq_o");
    reg_write(REG_INT_ENABLE, 0, 0);
    check_irq(0, "irq_o falls when the cause is disabled");
    reg_write(REG_INT_ENABLE, 0, 1 << INT_PRODUCER);
    check_irq(1, "pending cause raises irq_o again when enabled");
    clear_causes(1 << INT_PRODUCER);
    check_irq(0, "irq_o falls after PRODUCER is cleared");

    $display("[test] interrupts: block without a header");
    reg_write(REG_INT_ENABLE, 0, 1 << INT_DROP);
    id = tb_block_new();
    tb_block_truncate(id, 300);
    idle(64);
    demod.send_block(id);
    check_irq(1, "dropped block raises irq_o");
    check_cause(INT_DROP, "dropped block sets DROP");
    clear_causes(1 << INT_DROP);
    check_irq(0, "irq_o falls after DROP is cleared");

    $display("[test] interrupts: refused commit");
    reg_write(REG_INT_ENABLE, 0, 1 << INT_COMMIT_ERROR);
    tb_cfg_passes(0);
    commit_config(1'b1);
    reg_read(REG_COMMIT_STATUS, 0, 0, value);
    tb_check(value == 1 << COMMIT_STATUS_PASSES, "zero passes refused with the PASSES reason");
    check_irq(1, "refused commit raises irq_o");
    clear_causes(1 << INT_COMMIT_ERROR);
    check_irq(0, "irq_o falls after COMMIT_ERROR is cleared");
    tb_cfg_passes(1);
    commit_config();
    check_irq(0, "COMMIT_DONE stays masked");
    check_cause(INT_COMMIT_DONE, "masked COMMIT_DONE still recorded");
    reg_write(REG_INT_ENABLE, 0, 0);
    check_counters();
  endtask

  // Twelve drop records wait behind four stalled buffers, so two more drops are refused
  task automatic test_queue_full();
    int value;
    $display("[test] drop queue: four blocks hold the buffers, then fourteen drops");
    default_config(2, 1);
    reg_write(REG_INT_ENABLE, 0, 1 << INT_DROP);
    memory.aw_stall_percent = 100;
    for (int index = 0; index < 4; index++) begin
      int id;
      id = tb_block_new();
      tb_block_truncate(id, 400);
      send(id, index % 2, 64);
    end
    check_irq(0, "no drop while the buffers last");
    for (int index = 0; index < 14; index++) begin
      int id;
      id = tb_block_new();
      tb_block_truncate(id, 20);
      send(id, index % 2, 64);
    end
    idle(20);
    reg_read(REG_COUNT_QUEUE_FULL, 0, 0, value);
    $display("[test] drop queue: queue-full counter reads %0d", value);
    tb_check(value == 2, "two drops found twelve drop records waiting");
    check_irq(1, "drops raise irq_o");
    memory.aw_stall_percent = 0;
    wait_records(4 * BLOCK_PERIOD);
    reg_write(REG_INT_ENABLE, 0, 0);
    check_counters();
    check_producers(2);
  endtask

  // Reset alone while data, header, AXI and APB are busy, then every port in the first cycle
  task automatic test_reset_busy();
    int first;
    int second;
    int next;
    int late;
    int value;
    bit error;
    $display("[test] reset with every port busy");
    memory.aw_stall_percent = 50;
    memory.w_stall_percent = 50;
    memory.b_delay_max = 200;
    default_config(2, 1);
    first = tb_block_new();
    second = tb_block_new();
    next = tb_block_new();
    tb_block_truncate(next, 500);
    late = tb_block_new();
    tb_block_errors(late, 300, 10);
    fork
      begin
        send(first, 0, 64);
        send(second, 1, 64);
      end
      begin
        wait (demod.blocks_sent > 0);
        idle(latency_of(1) + 1_500);
        $display("[test] reset at %0d: block open, %0d bursts outstanding", now, memory.outstanding);
        tb_check(memory.outstanding > 0, "write bursts outstanding at reset");
        tb_check(demod.in_block, "a block is open at reset");
        @(negedge clk);
        fork
          apb.transfer(1'b0, tb_reg(REG_COUNT_DISABLED, 0, 0), 0, value, error);
        join_none
        @(negedge clk);
        tb_check(apb_req.psel == 1'b1, "register access on the bus at reset");
        rst_n = 1'b0;
        idle(2);
        demod.hold_header(header_for(1, next));
        idle(3);
        tb_model_reset();
        memory.aw_stall_percent = 0;
        memory.w_stall_percent = 0;
        memory.b_delay_max = 0;
        reset_release();
      end
    join

    $display("[test] access on every port in the first cycle after reset");
    idle(1);
    @(negedge clk);
    fork
      apb.write(threshold_address(), 32'h2345);
      demod.send_block(next);
      demod.wait_header_taken();
    join
    $display("[test] first cycle: setup at %0d, header at %0d, beat at %0d", apb.last_setup, demod.last_header,
             demod.last_arrival);
    tb_check(apb.last_setup == 0, "register access set up in the first cycle");
    tb_check(demod.last_header == 0, "header taken in the first cycle");
    tb_check(demod.last_arrival == 0, "data beat taken in the first cycle");
    apb.read(threshold_address(), value);
    tb_check(value == 32'h2345, "register write in the first cycle took effect");
    idle(100);
    check_counter(REG_COUNT_DISABLED, "block in the first cycle discarded while disabled");

    $display("[test] a clean start after the reset");
    default_config(2, 1);
    idle(CLEAR_CYCLES + 20);
    send(late, 1, 64);
    wait_records(longint'(latency_of(1)) + 20_000);
    check_counters();
    check_producers(2);
  endtask

  task automatic refused_commit(input string name);
    int value;
    int active;
    int shadow;
    int status;
    status = tb_commit_expected();
    $display("[test] model expects COMMIT_STATUS %h: %s", status, name);
    tb_check(status != 0, {"the model refuses the commit: ", name});
    reg_read(REG_ACTIVE_CTRL, 0, 0, active);
    commit_config(1'b1);
    reg_read(REG_COMMIT_STATUS, 0, 0, value);
    if (value != status) $display("ERROR COMMIT_STATUS reads %h, model %h: %s", value, status, name);
    tb_check(value == status, name);
    reg_read(REG_ACTIVE_CTRL, 0, 0, value);
    tb_check(value == active, "refused commit leaves the active copy");
    reg_read(REG_CTRL, 0, 0, shadow);
    tb_check(shadow == tb_cfg_ctrl_value(), "refused commit leaves the shadow copy");
    check_cause(INT_COMMIT_ERROR, "refused commit sets COMMIT_ERROR");
    clear_causes(1 << INT_COMMIT_ERROR);
  endtask

  // Ring layouts the commit must refuse, and a ring change while RING_SWITCH is set
  task automatic test_commit_refused();
    int value;
    int stride;
    longint moved;
    $display("[test] refused commits: ring layout of stream 1");
    default_config(2, 1);
    stride = int'(tb_record_offset());
    tb_cfg_passes(3);
    tb_cfg_ring(1, ring_base(1), 4, stride);
    refused_commit("stride below the smallest slot stride refused");
    tb_cfg_ring(1, ring_base(1), 4, RING_STRIDE + 16);
    refused_commit("stride off the 256-byte grid refused");
    tb_cfg_ring(1, ring_base(1) + 128, 4, RING_STRIDE);
    refused_commit("base off the 256-byte grid refused");

    $display("[test] refused commits: a stream without slots is not checked");
    tb_cfg_passes(1);
    tb_cfg_ring(1, ring_base(1), RING_SLOTS, RING_STRIDE);
    tb_cfg_ring(2, ring_base(2) + 16, 0, 16);
    tb_check(tb_commit_expected() == 0, "the model takes a ring without slots off the grid");
    commit_config();
    reg_read(REG_COMMIT_STATUS, 0, 0, value);
    tb_check(value == 0, "a commit that takes effect clears COMMIT_STATUS");
    tb_cfg_ring(2, ring_base(2), 0, RING_STRIDE);

    $display("[test] refused commits: ring change while RING_SWITCH is set");
    send(tb_block_new(), 0, 64);
    wait_records(longint'(latency_of(1)) + 20_000);
    moved = ring_base(0) + 64'h0080_0000;
    tb_cfg_ring(0, moved, 4, RING_STRIDE);
    tb_check(tb_commit_expected() == 0, "the model takes the move once the first ring is adopted");
    commit_config();
    send(tb_block_new(), 0, 64);
    wait_records(longint'(latency_of(1)) + 20_000);
    reg_read(REG_RING_STATUS, 0, 0, value);
    tb_check(value[0] == 1'b1, "stream 0 switched to its new ring");
    tb_cfg_passes(2);
    tb_cfg_ring(0, moved + 64'h0010_0000, 4, RING_STRIDE);
    refused_commit("ring change refused while RING_SWITCH is set");
    tb_cfg_ring(0, moved, 8, RING_STRIDE);
    refused_commit("slot count change refused while RING_SWITCH is set");

    $display("[test] refused commits: other changes go through while RING_SWITCH is set");
    tb_cfg_ring(0, moved, 4, RING_STRIDE);
    tb_check(tb_commit_expected() == 0, "the model takes a commit that keeps the ring");
    commit_config();
    send(tb_block_new(), 0, 64);
    wait_records(longint'(latency_of(2)) + 20_000);

    $display("[test] refused commits: the change is taken once RING_SWITCH is cleared");
    reg_write(REG_RING_STATUS, 0, 1);
    tb_switch_cleared(0);
    tb_cfg_ring(0, moved + 64'h0010_0000, 4, RING_STRIDE);
    tb_check(tb_commit_expected() == 0, "the model takes the change after the clear");
    commit_config();
    send(tb_block_new(), 0, 64);
    wait_records(longint'(latency_of(2)) + 20_000);
    reg_read(REG_RING_STATUS, 0, 0, value);
    tb_check(value[0] == 1'b1, "stream 0 switched again");
    check_producers(2);
    check_counters();
  endtask

  // Raw mode on and off by commits made in mid-block, back to back
  task automatic test_raw_boundary();
    int ids[4];
    int base;
    $display("[test] raw mode switched at block boundaries in back-to-back traffic");
    default_config(1, 2);
    for (int index = 0; index < 4; index++) begin
      ids[index] = tb_block_new();
      tb_block_errors(ids[index], 300, 10);
    end
    base = demod.beats_seen;
    fork
      for (int index = 0; index < 4; index++) send(ids[index], 0, 64);
      begin
        wait (demod.beats_seen >= base + 10_000);
        tb_cfg_raw(1);
        commit_config(1'b0, 20_000);
        $display("[test] raw mode on at %0d", now);
        wait (demod.beats_seen >= base + 2 * int'(BUILD.rows * BUILD.cols) + 10_000);
        tb_cfg_raw(0);
        commit_config(1'b0, 20_000);
        $display("[test] raw mode off at %0d", now);
      end
    join
    wait_records(longint'(latency_of(2)) + 2 * BLOCK_PERIOD);
  endtask

  function automatic int threshold_address();
    int address;
    int data;
    tb_cfg_write(2, address, data);
    return address;
  endfunction

  // Cases that a test has seen in the design's own records and registers, one cover point each
  typedef enum int {
    CASE_RESERVE_DROP,
    CASE_TWO_COMPLETES,
    CASE_THREE_READY,
    CASE_PASSES_REFUSED,
    CASE_OTHER_ENGINE_AT_TLAST,
    CASE_TLAST_BEFORE_HANDOFF,
    CASE_TLAST_AT_HANDOFF,
    CASE_NO_BANK,
    CASE_BANK_FIRST_FREE,
    CASE_OUT_OF_ORDER,
    CASE_BOTH_BUSY,
    CASE_RESET_BOTH_DECODING,
    CASE_CORNER_ENGINE_1,
    CASE_MEMORY_ENGINE_1,
    CASE_LATENCY_MOST_PASSES,
    CASE_SUSTAINED_MOST_PASSES,
    CASE_PREFERRED_ENGINE_AT_TLAST,
    CASE_SUSTAINED_EIGHT_PASSES
  } engine_case_e;

  localparam int ENGINE_CASES = 18;

  int engine_case_count[ENGINE_CASES] = '{default: 0};
  int engine_case_seen[ENGINE_CASES] = '{default: 0};
  bit [ENGINE_CASES-1:0] engine_case_hit;

  // Pulse a case for one cycle each time a test notes it
  always @(posedge clk) begin
    for (int index = 0; index < ENGINE_CASES; index++) begin
      engine_case_hit[index] <= engine_case_count[index] != engine_case_seen[index];
      engine_case_seen[index] <= engine_case_count[index];
    end
  end

  task automatic note_case(input engine_case_e which, input string text);
    engine_case_count[which]++;
    $display("[case] shown by the design: %s", text);
  endtask

  // Cases of the confidence-weighted erasures, one cover point each
  typedef enum int {
    CASE_WEIGHTED_ROW_LIMIT,
    CASE_WEIGHTED_COL_LIMIT,
    CASE_WEIGHTED_SCORE_ORDER,
    CASE_WEIGHTED_COMMIT_RECORDS,
    CASE_WEIGHTED_LIST_TIES,
    CASE_WEIGHTED_ROW_CAPACITY,
    CASE_WEIGHTED_CUTOFF_ENDS,
    CASE_WEIGHTED_LOST_ROW,
    CASE_WEIGHTED_MANY_FAILED_ROWS,
    CASE_WEIGHTED_CORNERS,
    CASE_WEIGHTED_MIXED_POLICIES,
    CASE_WEIGHTED_SMALL,
    CASE_WEIGHTED_RESET,
    CASE_WEIGHTED_COMMIT_REFUSED,
    CASE_WEIGHTED_INVARIANTS
  } weighted_case_e;

  localparam int WEIGHTED_CASES = 15;

  int weighted_case_count[WEIGHTED_CASES] = '{default: 0};
  int weighted_case_seen[WEIGHTED_CASES] = '{default: 0};
  bit [WEIGHTED_CASES-1:0] weighted_case_hit;

  always @(posedge clk) begin
    for (int index = 0; index < WEIGHTED_CASES; index++) begin
      weighted_case_hit[index] <= weighted_case_count[index] != weighted_case_seen[index];
      weighted_case_seen[index] <= weighted_case_count[index];
    end
  end

  task automatic note_weighted_case(input weighted_case_e which, input string text);
    weighted_case_count[which]++;
    $display("[case] shown by the design: %s", text);
  endtask

  // Erasures that an engine gives one codeword of one later pass, watched while a test asks for them.
  // A pass-1 row is decoded in the ingest and is not seen here.
  int watch_engine = -1;
  int watch_kind;
  int watch_index;
  int watch_pass;
  int watch_jobs = 0;
  int watch_positions[$];

  task automatic watch_job(input int engine, input int kind, input int index, input int pass);
    watch_engine = engine;
    watch_kind = kind;
    watch_index = index;
    watch_pass = pass;
    watch_jobs = 0;
    watch_positions.delete();
  endtask

  // Test groups kept in their own files
  `include "tb_top_framing_rings.svh"
  `include "tb_top_corner.svh"
  `include "tb_top_long.svh"
  `include "tb_top_boundary.svh"
  `include "tb_top_rules.svh"
  `include "tb_top_random.svh"
  `include "tb_top_reset.svh"
  `include "tb_top_framing_pairs.svh"
  `include "tb_top_memory.svh"
  `include "tb_top_engines.svh"
  `include "tb_top_weighted.svh"

  // Watchdog
  initial begin
    if (!$value$plusargs("max_cycles=%d", cycle_limit)) cycle_limit = 3_000_000;
    repeat (cycle_limit) @(posedge clk);
    tb_check(0, $sformatf("watchdog: %0d cycles without finishing", cycle_limit));
    finish_test();
  end

  task automatic finish_test();
    int failed;
    int distinct;

    // Give the cover points two edges to sample the cases noted last
    repeat (2) @(posedge clk);
    tb_check(memory.protocol_errors == 0, "write master kept the AXI burst rules");
    $display("[result] beats by reliability 0 to 7: %0d %0d %0d %0d %0d %0d %0d %0d", demod.reliability_beats[0],
             demod.reliability_beats[1], demod.reliability_beats[2], demod.reliability_beats[3],
             demod.reliability_beats[4], demod.reliability_beats[5], demod.reliability_beats[6],
             demod.reliability_beats[7]);
    distinct = 0;
    foreach (demod.reliability_beats[value]) distinct += int'(demod.reliability_beats[value] > 0);
    tb_check(demod.beats_seen < 100 || distinct > 1, "the data stream carried reliabilities");
`ifndef DND_GATE_LEVEL
    invariants.report();
`endif
    tb_finish();
    failed = tb_failed();
    $display("[result] blocks in %0d, records checked %0d, drop records %0d", tb_blocks_in(), tb_records(),
             tb_drops());
    $display("[result] ring-full checks %0d, %0d discarded", tb_ring_checks(0), tb_discards());
    $display("[result] consumer writes reaching the output %0d one cycle before, %0d in and %0d one cycle after the check",
             tb_ring_checks(1), tb_ring_checks(2), tb_ring_checks(3));
    if (tb_near_calls() != 0) $display("[result] %0d first beats met a buffer release within 16 cycles", tb_near_calls());
    $display("%0d passed, %0d failed", tb_passed(), failed);
    if (failed != 0) $fatal(1, "top-level test failed");
    $finish;
  endtask

  initial begin
    string test;
    int seed;
    int blocks;
    int verbose;
    if (!$value$plusargs("test=%s", test)) test = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 6;
    time_offset = 0;
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 1;
    void'($urandom(seed));
    tb_init(int'(BUILD.rows), int'(BUILD.cols), int'(BUILD.row_parity), int'(BUILD.col_parity), CHIEN_LANES, STREAMS,
            int'(BUILD.engines), seed);
    tb_set_verbose(verbose);
    $display("[test] %s, seed %0d, %0d x %0d bytes, P = %0d, %0d streams, AXI %0d bits, engines %0d, D0 %0d, L %0d to %0d",
             test, seed, ROWS, COLS, CHIEN_LANES, STREAMS, AXI_DATA_WIDTH, ENGINES, tb_model_handoff(), latency_of(1),
             latency_of(int'(max_passes(BUILD))));

    apply_reset(8);
    if (test != "first_cycle") idle(CLEAR_CYCLES + 20);
    case (test)
      "smoke": test_smoke();
      "errors": test_errors(blocks);
      "throughput": test_throughput(blocks * 2);
      "sustained": test_sustained(blocks * 2);
      "throughput_three_passes": test_throughput(blocks, 3);
      "enable_mid_traffic": test_enable_mid_traffic();
      "fixes_sharing_buffer_word": test_fixes_sharing_buffer_word();
      "irq": test_irq();
      "queue_full": test_queue_full();
      "reset_busy": test_reset_busy();
      "commit_refused": test_commit_refused();
      "raw_boundary": test_raw_boundary();
      "start_phase_sweep": test_start_phase_sweep(blocks + 2);
      "reset": test_reset();
      "first_cycle": test_first_cycle();
      default: begin
        group_test = test;
        ->group_start;
        wait (groups_done == GROUPS);
        if (!group_found) tb_check(0, {"unknown test ", test});
      end
    endcase
    finish_test();
  end

  // Tests of the first release that take no block count, in a process of their own
  task automatic run_basic_test(input string test, output bit found);
    found = 1'b1;
    case (test)
      "latency": test_latency();
      "header_pairing": test_header_pairing();
      "syndrome_bank_handover": test_syndrome_bank_handover();
      "engine_busy_truncated_block": test_engine_busy_truncated_block();
      "bitmaps_of_delivered_block": test_bitmaps_of_delivered_block();
      "lost_row_meets_row_result": test_lost_row_meets_row_result();
      "parity_rows_and_columns": test_parity_rows_and_columns();
      "truncated_block": test_truncated_block();
      "lost_tlast_headers": test_lost_tlast_headers();
      "ring_change": test_ring_change();
      "slipped_bytes_and_marks": test_slipped_bytes_and_marks();
      "write_error": test_write_error();
      "ring_full": test_ring_full();
      "no_buffer": test_no_buffer();
      "missing_header": test_missing_header();
      "tvalid_pause": test_tvalid_pause();
      "zero_lost_rows": test_zero_lost_rows();
      "short_row": test_short_row();
      "sync": test_sync();
      default: found = 1'b0;
    endcase
  endtask

  // Run the test groups from their own processes
  // Each group becomes a process of its own in the compiled testbench. One process holding every test
  // took the C++ compiler over ten minutes.
  localparam int GROUPS = 13;
  string group_test;
  event group_start;
  int groups_done = 0;
  bit group_found = 1'b0;

  initial begin
    bit found;
    @(group_start);
    run_framing_ring_test(group_test, found);
    group_found |= found;
    groups_done++;
  end

  initial begin
    bit found;
    @(group_start);
    run_corner_test(group_test, found);
    group_found |= found;
    groups_done++;
  end

  initial begin
    bit found;
    @(group_start);
    run_long_test(group_test, found);
    group_found |= found;
    groups_done++;
  end

  initial begin
    bit found;
    @(group_start);
    run_boundary_test(group_test, found);
    group_found |= found;
    groups_done++;
  end

  initial begin
    bit found;
    @(group_start);
    run_rules_test(group_test, found);
    group_found |= found;
    groups_done++;
  end

  initial begin
    bit found;
    @(group_start);
    run_random_test(group_test, found);
    group_found |= found;
    groups_done++;
  end

  initial begin
    bit found;
    @(group_start);
    run_reset_test(group_test, found);
    group_found |= found;
    groups_done++;
  end

  initial begin
    bit found;
    @(group_start);
    run_framing_pairs_test(group_test, found);
    group_found |= found;
    groups_done++;
  end

  initial begin
    bit found;
    @(group_start);
    run_memory_test(group_test, found);
    group_found |= found;
    groups_done++;
  end

  initial begin
    bit found;
    @(group_start);
    run_engines_test(group_test, found);
    group_found |= found;
    groups_done++;
  end

  initial begin
    bit found;
    @(group_start);
    run_engines_long_test(group_test, found);
    group_found |= found;
    groups_done++;
  end

  initial begin
    bit found;
    @(group_start);
    run_basic_test(group_test, found);
    group_found |= found;
    groups_done++;
  end

  initial begin
    bit found;
    @(group_start);
    run_weighted_test(group_test, found);
    group_found |= found;
    groups_done++;
  end

`ifndef DND_GATE_LEVEL
  // Classify the buffer reads at the pool's ports with the reference code
  logic [MAX_ENGINES-1:0][1:0] corr_read_q;
  logic [1:0] dma_read_q;
  logic [BUF_ID_W-1:0] corr_buffer_q[MAX_ENGINES][2];
  logic [BUF_ID_W-1:0] dma_buffer_q[2];
  logic [BUF_ADDR_W-1:0] corr_addr_q[MAX_ENGINES][2];
  logic [BUF_ADDR_W-1:0] dma_addr_q[2];
  bit poisoned_word[BUF_COUNT][2 ** BUF_ADDR_W];
  bit raw_buffer[BUF_COUNT];
  logic read_single;
  logic read_double;
  logic read_poisoned;
  logic read_raw;
  int reads_corrected_seen = 0;
  int reads_uncorrectable_seen = 0;

  always @(posedge clk) begin
    logic [BUF_CHECK_W-1:0] syndrome;
    read_single <= 1'b0;
    read_double <= 1'b0;
    read_poisoned <= 1'b0;
    read_raw <= 1'b0;
    if (!rst_n) begin
      corr_read_q <= '0;
      dma_read_q <= '0;
      reads_corrected_seen = 0;
      reads_uncorrectable_seen = 0;
    end else begin

      // Follow the two-cycle read latency of every port
      for (int engine = 0; engine < MAX_ENGINES; engine++) begin
        corr_read_q[engine] <= {corr_read_q[engine][0],
                                dut.u_buffer_pool.corr_valid_i[engine] && !dut.u_buffer_pool.corr_i[engine].write};
        corr_buffer_q[engine][1] <= corr_buffer_q[engine][0];
        corr_buffer_q[engine][0] <= dut.u_buffer_pool.corr_i[engine].buffer;
        corr_addr_q[engine][1] <= corr_addr_q[engine][0];
        corr_addr_q[engine][0] <= dut.u_buffer_pool.corr_i[engine].addr;
      end
      dma_read_q <= {dma_read_q[0], dut.u_buffer_pool.dma_valid_i};
      dma_buffer_q[1] <= dma_buffer_q[0];
      dma_buffer_q[0] <= dut.u_buffer_pool.dma_i.buffer;
      dma_addr_q[1] <= dma_addr_q[0];
      dma_addr_q[0] <= dut.u_buffer_pool.dma_i.addr;

      // Note the mode of each block at its hand-off
      if (invariants.handoff) raw_buffer[invariants.handoff_buffer] <= invariants.handoff_raw;

      // Mark a word that the corrector writes back poisoned, and forget it when the word is rewritten
      if (dut.u_buffer_pool.ingest_valid_i) poisoned_word[dut.u_buffer_pool.ingest_i.buffer][dut.u_buffer_pool.ingest_i.addr] <= 1'b0;
      for (int engine = 0; engine < MAX_ENGINES; engine++) begin
        if (dut.u_buffer_pool.corr_valid_i[engine] && dut.u_buffer_pool.corr_i[engine].write) begin
          poisoned_word[dut.u_buffer_pool.corr_i[engine].buffer][dut.u_buffer_pool.corr_i[engine].addr]
              <= tb_word_code_pkg::syndrome(dut.u_buffer_pool.corr_i[engine].data) == tb_word_code_pkg::POISON;
        end
      end
      if (dut.u_buffer_pool.drain_done_i) begin
        for (int word = 0; word < 2 ** BUF_ADDR_W; word++) poisoned_word[dut.u_buffer_pool.drain_buffer_i][word] <= 1'b0;
      end

      // Classify the word each read returns
      for (int engine = 0; engine < MAX_ENGINES; engine++) begin
        if (corr_read_q[engine][1]) begin
          syndrome = tb_word_code_pkg::syndrome(dut.u_buffer_pool.corr_rdata_o[engine]);
          if (syndrome != '0 && tb_word_code_pkg::is_column(syndrome)) read_single <= 1'b1;
          if (syndrome != '0 && poisoned_word[corr_buffer_q[engine][1]][corr_addr_q[engine][1]]) begin
            read_poisoned <= 1'b1;
          end
          if (syndrome != '0 && !tb_word_code_pkg::is_column(syndrome)
              && !poisoned_word[corr_buffer_q[engine][1]][corr_addr_q[engine][1]]) begin
            read_double <= 1'b1;
          end
          if (syndrome != '0 && raw_buffer[corr_buffer_q[engine][1]]) read_raw <= 1'b1;
          if (syndrome != '0) begin
            if (tb_word_code_pkg::is_column(syndrome)) reads_corrected_seen++;
            else reads_uncorrectable_seen++;
          end
        end
      end
      if (dma_read_q[1]) begin
        syndrome = tb_word_code_pkg::syndrome(dut.u_buffer_pool.dma_rdata_o);
        if (syndrome != '0 && tb_word_code_pkg::is_column(syndrome)) read_single <= 1'b1;
        if (syndrome != '0 && poisoned_word[dma_buffer_q[1]][dma_addr_q[1]]) read_poisoned <= 1'b1;
        if (syndrome != '0 && !tb_word_code_pkg::is_column(syndrome) && !poisoned_word[dma_buffer_q[1]][dma_addr_q[1]]) begin
          read_double <= 1'b1;
        end
        if (syndrome != '0 && raw_buffer[dma_buffer_q[1]]) read_raw <= 1'b1;
        if (syndrome != '0) begin
          if (tb_word_code_pkg::is_column(syndrome)) reads_corrected_seen++;
          else reads_uncorrectable_seen++;
        end
      end
    end
  end
`endif

  // Test plan cover points
  /* verilator coverage_on */
`ifndef DND_GATE_LEVEL
  c_drop_no_header :
  cover property (@(posedge clk) disable iff (!rst_n) dut.ingest_events.dropped_no_header);
  c_drop_bad_stream :
  cover property (@(posedge clk) disable iff (!rst_n) dut.ingest_events.dropped_bad_stream);

  // Keep the newest header's tag to tell a stream without a ring from a tag past the stream count
  logic [7:0] newest_tag;
  always @(posedge clk) if (header_req.tvalid && header_rsp.tready) newest_tag <= header_req.tdata[63:56];

  c_drop_stream_without_ring :
  cover property (@(posedge clk) disable iff (!rst_n)
      dut.ingest_events.dropped_bad_stream && int'(newest_tag) < int'(BUILD.streams));
  c_drop_no_buffer :
  cover property (@(posedge clk) disable iff (!rst_n) dut.ingest_events.dropped_no_buffer);
  c_drop_no_bank :
  cover property (@(posedge clk) disable iff (!rst_n) dut.ingest_events.dropped_no_bank);
  c_drop_engine_busy :
  cover property (@(posedge clk) disable iff (!rst_n) dut.ingest_events.dropped_engine_busy);
  c_drop_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) dut.dma_events.dropped_queue_full);
  c_discard_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) dut.ingest_events.discarded_disabled);
  c_discard_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) dut.dma_events.discarded_ring_full);
  c_stale_header :
  cover property (@(posedge clk) disable iff (!rst_n) dut.ingest_events.stale_header);
  c_over_length :
  cover property (@(posedge clk) disable iff (!rst_n) dut.ingest_events.over_length);
  c_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) dut.dma_events.write_error);

  // Later-pass jobs and lost-mark clears of every engine
  logic [MAX_ENGINES-1:0] job_row_full_erasures;
  logic [MAX_ENGINES-1:0] job_col_full_erasures;
  logic [MAX_ENGINES-1:0] job_forced_fail;
  logic [MAX_ENGINES-1:0] job_lost_row_later;
  logic [MAX_ENGINES-1:0] lost_row_cleared;

  for (genvar engine = 0; engine < MAX_ENGINES; engine++) begin : g_engine_covers
    if (engine < BUILD.engines) begin : g_built
      logic taken;
      job_t job;
      assign taken = dut.g_engine[engine].job_valid && dut.g_engine[engine].job_ready;
      assign job = dut.g_engine[engine].job;
      assign job_row_full_erasures[engine] = taken && job.kind == CW_ROW
          && int'(job.erasure_count) == int'(BUILD.row_parity);
      assign job_col_full_erasures[engine] = taken && job.kind == CW_COL
          && int'(job.erasure_count) == int'(BUILD.col_parity);
      assign job_forced_fail[engine] = taken && job.force_fail;
      assign job_lost_row_later[engine] = taken && job.kind == CW_ROW && !job.first_pass && job.force_fail;
      assign lost_row_cleared[engine] = dut.lost_clear[engine] && dut.row_lost[engine] != '0;

      always @(posedge clk) begin
        if (rst_n && taken && engine == watch_engine && int'(job.kind) == watch_kind && int'(job.index) == watch_index
            && !job.first_pass && int'(dut.g_engine[engine].u_pass_scheduler.pass_q) == watch_pass) begin
          watch_jobs++;
          watch_positions.delete();
          for (int slot = 0; slot < int'(job.erasure_count); slot++) watch_positions.push_back(int'(job.erasure_pos[slot]));
        end
      end
    end else begin : g_absent
      assign job_row_full_erasures[engine] = 1'b0;
      assign job_col_full_erasures[engine] = 1'b0;
      assign job_forced_fail[engine] = 1'b0;
      assign job_lost_row_later[engine] = 1'b0;
      assign lost_row_cleared[engine] = 1'b0;
    end
  end

  c_row_full_erasures :
  cover property (@(posedge clk) disable iff (!rst_n) |job_row_full_erasures);
  c_col_full_erasures :
  cover property (@(posedge clk) disable iff (!rst_n) |job_col_full_erasures);
  c_row_forced_fail :
  cover property (@(posedge clk) disable iff (!rst_n) |job_forced_fail);
  c_lost_row_later_pass :
  cover property (@(posedge clk) disable iff (!rst_n) |job_lost_row_later);
  c_lost_row_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) |lost_row_cleared);
  c_ring_switch :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(|dut.ring_switch));
  c_record_ring_switch :
  cover property (@(posedge clk) disable iff (!rst_n) dut.record_valid && dut.record.flags.ring_switch);
  c_record_multi_header :
  cover property (@(posedge clk) disable iff (!rst_n) dut.record_valid && dut.record.flags.multi_header);
  c_record_lost_rows :
  cover property (@(posedge clk) disable iff (!rst_n) dut.record_valid && dut.record.flags.lost_rows);
  c_commit_refused :
  cover property (@(posedge clk) disable iff (!rst_n) dut.u_regs.commit_error);

  c_memory_single_read :
  cover property (@(posedge clk) disable iff (!rst_n) read_single);
  c_memory_double_read :
  cover property (@(posedge clk) disable iff (!rst_n) read_double);
  c_memory_poisoned_read :
  cover property (@(posedge clk) disable iff (!rst_n) read_poisoned);
  c_memory_raw_read :
  cover property (@(posedge clk) disable iff (!rst_n) read_raw);

  c_engine_reserve_drop :
  cover property (@(posedge clk) disable iff (!rst_n) engine_case_hit[CASE_RESERVE_DROP]);
  c_engines_complete_together :
  cover property (@(posedge clk) disable iff (!rst_n) engine_case_hit[CASE_TWO_COMPLETES]);
  c_three_ready_one_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) engine_case_hit[CASE_THREE_READY]);
  c_commit_passes_above_most :
  cover property (@(posedge clk) disable iff (!rst_n) engine_case_hit[CASE_PASSES_REFUSED]);
  c_other_engine_at_tlast :
  cover property (@(posedge clk) disable iff (!rst_n) engine_case_hit[CASE_OTHER_ENGINE_AT_TLAST]);
  c_preferred_engine_at_tlast :
  cover property (@(posedge clk) disable iff (!rst_n) engine_case_hit[CASE_PREFERRED_ENGINE_AT_TLAST]);
  c_tlast_before_handoff :
  cover property (@(posedge clk) disable iff (!rst_n) engine_case_hit[CASE_TLAST_BEFORE_HANDOFF]);
  c_tlast_at_handoff :
  cover property (@(posedge clk) disable iff (!rst_n) engine_case_hit[CASE_TLAST_AT_HANDOFF]);
  c_no_bank_three_held :
  cover property (@(posedge clk) disable iff (!rst_n) engine_case_hit[CASE_NO_BANK]);
  c_bank_first_free_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) engine_case_hit[CASE_BANK_FIRST_FREE]);
  c_completion_out_of_order :
  cover property (@(posedge clk) disable iff (!rst_n) engine_case_hit[CASE_OUT_OF_ORDER]);
  c_engine_busy_both_busy :
  cover property (@(posedge clk) disable iff (!rst_n) engine_case_hit[CASE_BOTH_BUSY]);
  c_reset_both_engines_decoding :
  cover property (@(posedge clk) disable iff (!rst_n) engine_case_hit[CASE_RESET_BOTH_DECODING]);
  c_corner_on_engine_1 :
  cover property (@(posedge clk) disable iff (!rst_n) engine_case_hit[CASE_CORNER_ENGINE_1]);
  c_memory_on_engine_1 :
  cover property (@(posedge clk) disable iff (!rst_n) engine_case_hit[CASE_MEMORY_ENGINE_1]);
  c_latency_most_passes :
  cover property (@(posedge clk) disable iff (!rst_n) engine_case_hit[CASE_LATENCY_MOST_PASSES]);
  c_sustained_most_passes :
  cover property (@(posedge clk) disable iff (!rst_n) engine_case_hit[CASE_SUSTAINED_MOST_PASSES]);
  c_sustained_eight_passes :
  cover property (@(posedge clk) disable iff (!rst_n) engine_case_hit[CASE_SUSTAINED_EIGHT_PASSES]);

  c_weighted_row_limit :
  cover property (@(posedge clk) disable iff (!rst_n) weighted_case_hit[CASE_WEIGHTED_ROW_LIMIT]);
  c_weighted_col_limit :
  cover property (@(posedge clk) disable iff (!rst_n) weighted_case_hit[CASE_WEIGHTED_COL_LIMIT]);
  c_weighted_score_order :
  cover property (@(posedge clk) disable iff (!rst_n) weighted_case_hit[CASE_WEIGHTED_SCORE_ORDER]);
  c_weighted_commit_records :
  cover property (@(posedge clk) disable iff (!rst_n) weighted_case_hit[CASE_WEIGHTED_COMMIT_RECORDS]);
  c_weighted_list_ties :
  cover property (@(posedge clk) disable iff (!rst_n) weighted_case_hit[CASE_WEIGHTED_LIST_TIES]);
  c_weighted_row_capacity :
  cover property (@(posedge clk) disable iff (!rst_n) weighted_case_hit[CASE_WEIGHTED_ROW_CAPACITY]);
  c_weighted_cutoff_ends :
  cover property (@(posedge clk) disable iff (!rst_n) weighted_case_hit[CASE_WEIGHTED_CUTOFF_ENDS]);
  c_weighted_lost_row :
  cover property (@(posedge clk) disable iff (!rst_n) weighted_case_hit[CASE_WEIGHTED_LOST_ROW]);
  c_weighted_many_failed_rows :
  cover property (@(posedge clk) disable iff (!rst_n) weighted_case_hit[CASE_WEIGHTED_MANY_FAILED_ROWS]);
  c_weighted_corner_cases :
  cover property (@(posedge clk) disable iff (!rst_n) weighted_case_hit[CASE_WEIGHTED_CORNERS]);
  c_weighted_mixed_policies :
  cover property (@(posedge clk) disable iff (!rst_n) weighted_case_hit[CASE_WEIGHTED_MIXED_POLICIES]);
  c_weighted_small_geometry :
  cover property (@(posedge clk) disable iff (!rst_n) weighted_case_hit[CASE_WEIGHTED_SMALL]);
  c_weighted_reset_mid_block :
  cover property (@(posedge clk) disable iff (!rst_n) weighted_case_hit[CASE_WEIGHTED_RESET]);
  c_weighted_commit_refused :
  cover property (@(posedge clk) disable iff (!rst_n) weighted_case_hit[CASE_WEIGHTED_COMMIT_REFUSED]);
  c_weighted_invariants :
  cover property (@(posedge clk) disable iff (!rst_n) weighted_case_hit[CASE_WEIGHTED_INVARIANTS]);
`endif

endmodule

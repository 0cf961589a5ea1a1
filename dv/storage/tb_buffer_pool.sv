// Buffer pool testbench

module tb_buffer_pool #(
    parameter int unsigned ENGINES = 2
);

  import dnd_pkg::*;

  localparam build_t BUILD = '{
      rows: BUILD_DEFAULT.rows,
      cols: BUILD_DEFAULT.cols,
      row_parity: BUILD_DEFAULT.row_parity,
      col_parity: BUILD_DEFAULT.col_parity,
      chien_lanes: BUILD_DEFAULT.chien_lanes,
      streams: BUILD_DEFAULT.streams,
      engines: ENGINES
  };
  localparam logic [MAX_ENGINES-1:0] BUILT = MAX_ENGINES'((1 << ENGINES) - 1);
  localparam int unsigned WORDS = buffer_words(BUILD);
  localparam int unsigned MACROS = buffer_macros(BUILD);
  localparam int unsigned RANDOM_CYCLES = 200_000;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;

  typedef logic [BUF_CODE_W-1:0] word_t;
  typedef logic [BUF_ID_W-1:0] buffer_id_t;
  typedef logic [ENGINE_W-1:0] engine_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic free_valid;
  buffer_id_t free_buffer;
  logic alloc;
  logic fill_done;
  logic fill_drop;
  buffer_id_t fill_buffer;
  engine_t fill_engine;
  logic [MAX_ENGINES-1:0] decode_done;
  buffer_id_t [MAX_ENGINES-1:0] decode_buffer;
  logic drain_done;
  buffer_id_t drain_buffer;
  buf_state_e [BUF_COUNT-1:0] state;
  logic ingest_valid;
  buf_write_t ingest;
  logic [MAX_ENGINES-1:0] corr_valid;
  buf_access_t [MAX_ENGINES-1:0] corr;
  word_t [MAX_ENGINES-1:0] corr_rdata;
  logic dma_valid;
  buf_access_t dma;
  word_t dma_rdata;

  dnd_buffer_pool #(
      .BUILD(BUILD)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .free_valid_o   (free_valid),
      .free_buffer_o  (free_buffer),
      .alloc_i        (alloc),
      .fill_done_i    (fill_done),
      .fill_drop_i    (fill_drop),
      .fill_buffer_i  (fill_buffer),
      .fill_engine_i  (fill_engine),
      .decode_done_i  (decode_done),
      .decode_buffer_i(decode_buffer),
      .drain_done_i   (drain_done),
      .drain_buffer_i (drain_buffer),
      .state_o        (state),
      .ingest_valid_i (ingest_valid),
      .ingest_i       (ingest),
      .corr_valid_i   (corr_valid),
      .corr_i         (corr),
      .corr_rdata_o   (corr_rdata),
      .dma_valid_i    (dma_valid),
      .dma_i          (dma),
      .dma_rdata_o    (dma_rdata)
  );

  always #1 clk = ~clk;

  // Reference model of the port contract
  buf_state_e  model_state         [  BUF_COUNT];
  int          model_engine        [  BUF_COUNT];
  int unsigned model_clear         [  BUF_COUNT];
  word_t       model_memory        [  BUF_COUNT]                 [int unsigned];

  // Expected read data by due cycle
  word_t       corr_expect         [MAX_ENGINES]                 [int unsigned];
  word_t       dma_expect          [int unsigned];

  int unsigned cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned triple_cycles = 0;
  int unsigned all_port_cycles = 0;
  int unsigned double_done = 0;
  int unsigned engine_lifecycles   [MAX_ENGINES] = '{default: 0};
  int unsigned lifecycles = 0;
  int unsigned drops = 0;
  int unsigned zero_reads = 0;
  string       illegal = "";

  function automatic word_t random_word();
    logic [BUF_CODE_W+31:0] bits;
    for (int part = 0; part < BUF_CODE_W / 32 + 1; part++) begin
      bits[part*32+:32] = $urandom();
    end
    return word_t'(bits);
  endfunction

  function automatic word_t model_read(int buffer, int unsigned addr);
    if (model_memory[buffer].exists(addr)) begin
      return model_memory[buffer][addr];
    end
    return '0;
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("[tb_buffer_pool] cycle %0d: FAIL %s", cycle, what);
      end
    end
  endfunction

  function automatic bit model_free(output int buffer);
    for (int index = 0; index < BUF_COUNT; index++) begin
      if (model_state[index] == BUF_FREE) begin
        buffer = index;
        return 1'b1;
      end
    end
    buffer = 0;
    return 1'b0;
  endfunction

  // Pick a random buffer in a state, of one engine when decoding, -1 if none
  function automatic int pick(buf_state_e wanted, bit idle_only, int engine = -1);
    int candidates[$];
    for (int index = 0; index < BUF_COUNT; index++) begin
      if (model_state[index] == wanted && !(idle_only && model_clear[index] != 0)
          && (engine < 0 || model_engine[index] == engine)) begin
        candidates.push_back(index);
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // Drive idle ports with noise
  task automatic idle_inputs();
    alloc = 1'b0;
    fill_done = 1'b0;
    fill_drop = 1'b0;
    decode_done = '0;
    drain_done = 1'b0;
    fill_buffer = buffer_id_t'($urandom());
    fill_engine = engine_t'($urandom());
    drain_buffer = buffer_id_t'($urandom());
    ingest_valid = 1'b0;
    corr_valid = '0;
    dma_valid = 1'b0;
    ingest = '{
        buffer: buffer_id_t'($urandom()),
        addr: BUF_ADDR_W'($urandom()),
        data: random_word()
    };
    for (int engine = 0; engine < MAX_ENGINES; engine++) begin
      decode_buffer[engine] = buffer_id_t'($urandom());
      corr[engine] = '{
          buffer: buffer_id_t'($urandom()),
          write: 1'($urandom()),
          addr: BUF_ADDR_W'($urandom()),
          data: random_word()
      };

      // Drive the ports of an engine that the build leaves out, which the pool must ignore
      if (engine >= ENGINES) begin
        corr_valid[engine]  = 1'($urandom());
        decode_done[engine] = 1'($urandom());
      end
    end
    dma = '{
        buffer: buffer_id_t'($urandom()),
        write: 1'b0,
        addr: BUF_ADDR_W'($urandom()),
        data: random_word()
    };
  endtask

  // Accesses and decode-completes of an engine that the build leaves out
  int unsigned ignored_accesses = 0;

  // Owners of a buffer
  typedef enum int {
    OWNER_POOL,
    OWNER_INGEST,
    OWNER_ENGINE_0,
    OWNER_ENGINE_1,
    OWNER_OUTPUT
  } owner_e;

  function automatic owner_e model_owner(int buffer);
    case (model_state[buffer])
      BUF_FILLING: return OWNER_INGEST;
      BUF_DECODING: return model_engine[buffer] == 0 ? OWNER_ENGINE_0 : OWNER_ENGINE_1;
      BUF_DRAINING: return model_clear[buffer] != 0 ? OWNER_POOL : OWNER_OUTPUT;
      default: return OWNER_POOL;
    endcase
  endfunction

  function automatic string owner_name(int owner);
    owner_e value = owner_e'(owner);
    return value.name();
  endfunction

  // Read the owner from the pool's state, engine and clear flops
  function automatic owner_e pool_owner(int buffer);
    case (state[buffer])
      BUF_FILLING: return OWNER_INGEST;
      BUF_DECODING: return dut.engine_q[buffer] == engine_t'(0) ? OWNER_ENGINE_0 : OWNER_ENGINE_1;
      BUF_DRAINING: return dut.clearing_q[buffer] ? OWNER_POOL : OWNER_OUTPUT;
      default: return OWNER_POOL;
    endcase
  endfunction

  // Cycles in which owners held buffers side by side
  int unsigned owner_cycles            [OWNER_OUTPUT+1] = '{default: 0};
  int unsigned client_owner_cycles = 0;
  bit          client_owners = 1'b0;

  // Compare the outputs of this cycle
  task automatic check_outputs();
    int buffer;
    bit any_free;
    bit [OWNER_OUTPUT:0] owners_seen;
    owner_e expected_owner;
    owner_e found_owner;
    owners_seen = '0;
    for (int index = 0; index < BUF_COUNT; index++) begin
      check(
          state[index] == model_state[index], $sformatf(
          "buffer %0d state %s, expected %s", index, state[index].name(), model_state[index].name()
          ));
      expected_owner = model_owner(index);
      found_owner = pool_owner(index);
      check(found_owner == expected_owner, $sformatf(
            "buffer %0d owned by %s, expected %s", index, found_owner.name(), expected_owner.name()
            ));
      check(!dut.clearing_q[index] || state[index] == BUF_DRAINING, $sformatf(
            "buffer %0d clears while %s", index, state[index].name()));
      owners_seen[expected_owner] = 1'b1;
    end
    for (int owner = 0; owner <= OWNER_OUTPUT; owner++) owner_cycles[owner] += owners_seen[owner];
    client_owners = owners_seen[OWNER_INGEST] && owners_seen[OWNER_ENGINE_0]
        && (ENGINES == 1 || owners_seen[OWNER_ENGINE_1]) && owners_seen[OWNER_OUTPUT];
    if (client_owners) client_owner_cycles++;
    any_free = model_free(buffer);
    check(free_valid == any_free, $sformatf("free_valid %0b, expected %0b", free_valid, any_free));
    if (any_free) begin
      check(free_buffer == buffer_id_t'(buffer), $sformatf(
            "free_buffer %0d, expected %0d", free_buffer, buffer));
    end
    for (int engine = ENGINES; engine < MAX_ENGINES; engine++) begin
      check(corr_rdata[engine] == '0, $sformatf(
            "absent corrector %0d reads %h", engine, corr_rdata[engine]));
    end
    for (int engine = 0; engine < MAX_ENGINES; engine++) begin
      if (corr_expect[engine].exists(cycle)) begin
        check(corr_rdata[engine] == corr_expect[engine][cycle], $sformatf(
              "corrector %0d read %h, expected %h",
              engine,
              corr_rdata[engine],
              corr_expect[engine][cycle]
              ));
        corr_expect[engine].delete(cycle);
      end
    end
    if (dma_expect.exists(cycle)) begin
      check(dma_rdata == dma_expect[cycle], $sformatf(
            "drain read %h, expected %h", dma_rdata, dma_expect[cycle]));
      dma_expect.delete(cycle);
    end
  endtask

  // Apply the inputs of this cycle to the model
  task automatic update_model();
    int buffer;
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (corr_valid[engine] && !corr[engine].write) begin
        corr_expect[engine][cycle+BUF_READ_LATENCY] =
            model_read(corr[engine].buffer, corr[engine].addr);
        if (corr_expect[engine][cycle+BUF_READ_LATENCY] == '0) zero_reads++;
      end
    end
    if (dma_valid) begin
      dma_expect[cycle+BUF_READ_LATENCY] = model_read(dma.buffer, dma.addr);
    end
    if (ingest_valid) begin
      model_memory[ingest.buffer][ingest.addr] = ingest.data;
    end
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (corr_valid[engine] && corr[engine].write) begin
        model_memory[corr[engine].buffer][corr[engine].addr] = corr[engine].data;
      end
    end
    if ((corr_valid | decode_done) & ~BUILT) ignored_accesses++;
    if (ingest_valid && (corr_valid & BUILT) != '0 && dma_valid) begin
      triple_cycles++;
    end
    if (ingest_valid && (corr_valid & BUILT) == BUILT && dma_valid) begin
      all_port_cycles++;
    end

    // The offered buffer is the one before this cycle's clears finish
    if (alloc) begin
      void'(model_free(buffer));
      model_state[buffer] = BUF_FILLING;
    end

    for (int index = 0; index < BUF_COUNT; index++) begin
      if (model_clear[index] != 0) begin
        model_clear[index]--;
        if (model_clear[index] == 0) begin
          model_state[index] = BUF_FREE;
          model_memory[index].delete();
        end
      end
    end

    if (fill_done) begin
      model_state[fill_buffer]  = BUF_DECODING;
      model_engine[fill_buffer] = fill_engine;
    end
    if (fill_drop) begin
      model_state[fill_buffer] = BUF_DRAINING;
      drops++;
    end
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (decode_done[engine]) begin
        model_state[decode_buffer[engine]] = BUF_DRAINING;
        engine_lifecycles[engine]++;
      end
    end
    if (ENGINES > 1 && decode_done == '1) begin
      double_done++;
    end
    if (drain_done) begin
      model_clear[drain_buffer] = CLEAR_CYCLES;
      lifecycles++;
    end
  endtask

  // Advance one cycle: check, drive, predict
  task automatic step(bit checked = 1'b1);
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("[tb_buffer_pool] watchdog expired at cycle %0d", cycle);
      $fatal(1);
    end
    if (checked) check_outputs();
  endtask

  task automatic finish_cycle();
    update_model();
  endtask

  // Start a cycle with every port idle
  task automatic start_cycle();
    step();
    idle_inputs();
  endtask

  task automatic idle_cycles(int unsigned count);
    repeat (count) begin
      start_cycle();
      finish_cycle();
    end
  endtask

  // Take the offered buffer
  task automatic alloc_cycle();
    start_cycle();
    alloc = 1'b1;
    finish_cycle();
  endtask

  // End the fill of a buffer, with a drop or a hand-off to an engine
  task automatic fill_end_cycle(int buffer, bit drop, int engine = 0);
    start_cycle();
    fill_done   = !drop;
    fill_drop   = drop;
    fill_buffer = buffer_id_t'(buffer);

    // Keep the engine as noise on a drop, because the pool reads it only with a fill-done
    if (!drop) fill_engine = engine_t'(engine);
    finish_cycle();
  endtask

  // Raise an engine's decode-complete in the open cycle
  task automatic request_decode_done(int engine, int buffer);
    decode_done[engine]   = 1'b1;
    decode_buffer[engine] = buffer_id_t'(buffer);
  endtask

  task automatic decode_done_cycle(int engine, int buffer);
    start_cycle();
    request_decode_done(engine, buffer);
    finish_cycle();
  endtask

  task automatic drain_done_cycle(int buffer);
    start_cycle();
    drain_done   = 1'b1;
    drain_buffer = buffer_id_t'(buffer);
    finish_cycle();
  endtask

  // Put an access on an engine's corrector port in the open cycle, leaving the data as noise
  task automatic request_corrector(int engine, int buffer, int unsigned addr, bit write);
    corr_valid[engine]  = 1'b1;
    corr[engine].buffer = buffer_id_t'(buffer);
    corr[engine].write  = write;
    corr[engine].addr   = BUF_ADDR_W'(addr);
  endtask

  // Read one word through an engine's corrector, or write a random nonzero word
  task automatic corrector_cycle(int engine, int buffer, int unsigned addr, bit write);
    start_cycle();
    request_corrector(engine, buffer, addr, write);
    if (write) corr[engine].data = random_word() | word_t'(1);
    finish_cycle();
  endtask

  // Random traffic on every port
  task automatic random_cycle();
    int buffer;
    bit finish;
    idle_inputs();

    if (free_valid && $urandom_range(15) == 0) begin
      alloc = 1'b1;
    end

    buffer = pick(BUF_FILLING, 1'b0);
    if (buffer >= 0) begin
      ingest_valid  = $urandom_range(3) != 0;
      ingest.buffer = buffer_id_t'(buffer);
      ingest.addr   = BUF_ADDR_W'($urandom_range(WORDS - 1));
      if ($urandom_range(399) == 0) begin
        fill_buffer = buffer_id_t'(buffer);
        fill_engine = engine_t'($urandom_range(ENGINES - 1));
        if ($urandom_range(4) == 0) fill_drop = 1'b1;
        else fill_done = 1'b1;
      end
    end

    // Each engine works on a decoding buffer of its own, and the two finish together now and then
    for (int engine = 0; engine < ENGINES; engine++) begin
      buffer = pick(BUF_DECODING, 1'b0, engine);
      if (buffer >= 0) begin
        corr_valid[engine] = $urandom_range(3) != 0;
        corr[engine].buffer = buffer_id_t'(buffer);
        corr[engine].addr = BUF_ADDR_W'($urandom_range(WORDS - 1));
        finish = $urandom_range(299) == 0;
        if (engine == 1 && decode_done[0]) finish = finish || $urandom_range(1) == 0;
        if (finish) request_decode_done(engine, buffer);
      end
    end

    buffer = pick(BUF_DRAINING, 1'b1);
    if (buffer >= 0) begin
      dma_valid  = $urandom_range(3) != 0;
      dma.buffer = buffer_id_t'(buffer);
      dma.addr   = BUF_ADDR_W'($urandom_range(WORDS - 1));
      if ($urandom_range(299) == 0) begin
        drain_done   = 1'b1;
        drain_buffer = buffer_id_t'(buffer);
      end
    end
  endtask

  // Wait until the model sees a free buffer
  task automatic wait_free(int unsigned limit);
    int buffer;
    for (int unsigned count = 0; count < limit && !model_free(buffer); count++) idle_cycles(1);
  endtask

  // Take one buffer to decoding and read every word through an engine's corrector
  task automatic read_back_all(string label, int engine);
    int buffer;
    int unsigned mismatches_before;
    wait_free(2 * CLEAR_CYCLES);
    check(model_free(buffer), {label, ": a buffer is free"});
    alloc_cycle();
    fill_end_cycle(buffer, 1'b0, engine);
    mismatches_before = failed;
    for (int unsigned addr = 0; addr < WORDS; addr++) begin
      corrector_cycle(engine, buffer, addr, 1'b0);
    end
    idle_cycles(BUF_READ_LATENCY);
    $display("[tb_buffer_pool] %s: buffer %0d read back by engine %0d, %0d mismatches", label,
             buffer, engine, failed - mismatches_before);
  endtask

  // Release a decoding buffer straight to its clear
  task automatic release_buffer(int buffer);
    decode_done_cycle(model_engine[buffer], buffer);
    drain_done_cycle(buffer);
  endtask

  // Fill a decoding buffer with nonzero words through its engine's corrector, then release it
  task automatic dirty_and_release(int buffer);
    int engine;
    engine = model_engine[buffer];
    for (int unsigned addr = 0; addr < WORDS; addr++) begin
      corrector_cycle(engine, buffer, addr, 1'b1);
    end
    check_stored(buffer, 1'b0, "written words");
    release_buffer(buffer);
  endtask

  // Take the offered buffer in the last cycle of another buffer's clear
  task automatic alloc_at_clear_end();
    release_buffer(1);
    wait_free(2 * CLEAR_CYCLES);
    release_buffer(0);
    while (model_clear[0] != 1) idle_cycles(1);
    start_cycle();
    check(free_valid && free_buffer == 1, "buffer 1 offered while buffer 0 clears");
    alloc = 1'b1;
    finish_cycle();
    idle_cycles(1);
    check(state[0] == BUF_FREE && state[1] == BUF_FILLING, "alloc beside a finishing clear");
  endtask

  // Watch the clear of buffer 0
  // The last cycle of a clear is taken from the macro writes, because the ports show the buffer
  // only once it is free.
  int unsigned clear_writes = 0;
  int unsigned last_clear_write = 0;
  int unsigned freed_cycle = 0;
  buf_state_e  watched_state = BUF_DRAINING;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.g_buffer[0].g_macro[0].u_ram.req_i && dut.g_buffer[0].g_macro[0].u_ram.write_i
          && state[0] == BUF_DRAINING) begin
        clear_writes++;
        last_clear_write = cycle;
      end
      if (state[0] == BUF_FREE && watched_state != BUF_FREE) freed_cycle = cycle;
      watched_state = state[0];
    end
  end

  // Read one row of every macro of every buffer
  // The data bits sit in the wide macro and the check bits in bits 8:0 of the narrow one. A row is
  // sampled at every falling edge, so it is valid two steps after it is chosen.
  int unsigned probe_row = 0;
  word_t       probe_word    [BUF_COUNT][MACROS];

  for (genvar buffer = 0; buffer < BUF_COUNT; buffer++) begin : g_probe_buffer
    for (genvar macro = 0; macro < MACROS; macro++) begin : g_probe_macro
      always @(negedge clk) begin
        probe_word[buffer][macro] <= {
          dut.g_buffer[buffer].g_macro[macro].u_ram.g_macro.g_row[0].g_narrow.u_macro
              .memory[probe_row][BUF_CHECK_W-1:0],
          dut.g_buffer[buffer].g_macro[macro].u_ram.g_macro.g_row[0].g_column[0].u_macro
              .memory[probe_row]
        };
      end
    end
  end

  // Compare every macro row of a buffer with the model, or with the zero word
  task automatic check_stored(int buffer, bit zero, string label);
    int unsigned failed_before;
    int unsigned compared;
    word_t expected;
    failed_before = failed;
    compared = 0;
    for (int unsigned row = 0; row < MACRO_WORDS; row++) begin
      probe_row = row;
      idle_cycles(2);
      for (int unsigned macro = 0; macro < MACROS; macro++) begin
        if (!zero && macro * MACRO_WORDS + row >= WORDS) continue;
        expected = zero ? '0 : model_read(buffer, macro * MACRO_WORDS + row);
        compared++;
        check(probe_word[buffer][macro] == expected, $sformatf(
              "%s: buffer %0d macro %0d row %0d holds %h, expected %h",
              label,
              buffer,
              macro,
              row,
              probe_word[buffer][macro],
              expected
              ));
      end
    end
    $display("[tb_buffer_pool] %s: buffer %0d, %0d stored words compared, %0d mismatches", label,
             buffer, compared, failed - failed_before);
  endtask

  // Drop and release one filling buffer
  task automatic drop_and_release(int buffer);
    fill_end_cycle(buffer, 1'b1);
    drain_done_cycle(buffer);
  endtask

  // Release every buffer and run until all are free
  task automatic wait_all_free(int unsigned limit);
    int unsigned count;
    bit all_free;
    for (int index = 0; index < BUF_COUNT; index++) begin
      if (model_state[index] == BUF_FILLING) drop_and_release(index);
      else if (model_state[index] == BUF_DECODING) release_buffer(index);
    end
    count = 0;
    do begin
      all_free = 1'b1;
      for (int index = 0; index < BUF_COUNT; index++) begin
        if (model_state[index] != BUF_FREE) all_free = 1'b0;
      end
      if (!all_free) begin
        idle_cycles(1);
        count++;
      end
    end while (!all_free && count < limit);
    check(all_free, "every buffer free");
  endtask

  // Two buffers decode on the two engines. Both correctors write and read in the same cycles, both
  // blocks complete in one cycle, and the drain reads each buffer back.
  task automatic both_engines_at_once();
    int buffers[MAX_ENGINES];
    int unsigned mismatches_before;
    wait_all_free(4 * CLEAR_CYCLES);
    for (int engine = 0; engine < MAX_ENGINES; engine++) begin
      void'(model_free(buffers[engine]));
      alloc_cycle();
    end
    for (int engine = 0; engine < MAX_ENGINES; engine++) begin
      fill_end_cycle(buffers[engine], 1'b0, engine);
    end

    mismatches_before = failed;
    for (int pass = 0; pass < 2; pass++) begin
      for (int unsigned addr = 0; addr < WORDS; addr++) begin
        start_cycle();
        for (int engine = 0; engine < MAX_ENGINES; engine++) begin
          request_corrector(engine, buffers[engine], addr, pass == 0);
        end
        finish_cycle();
      end
    end

    start_cycle();
    for (int engine = 0; engine < MAX_ENGINES; engine++) begin
      request_decode_done(engine, buffers[engine]);
    end
    finish_cycle();

    for (int engine = 0; engine < MAX_ENGINES; engine++) begin
      for (int unsigned addr = 0; addr < WORDS; addr++) begin
        start_cycle();
        dma_valid  = 1'b1;
        dma.buffer = buffer_id_t'(buffers[engine]);
        dma.addr   = BUF_ADDR_W'(addr);
        finish_cycle();
      end
    end
    for (int engine = 0; engine < MAX_ENGINES; engine++) begin
      drain_done_cycle(buffers[engine]);
    end
    $display(
        "[tb_buffer_pool] both engines at once: buffers %0d and %0d decoded side by side and drained, %0d mismatches",
        buffers[0], buffers[1], failed - mismatches_before);
  endtask

  function automatic string buffer_name(int buffer);
    return buffer < 0 ? "no buffer" : $sformatf("buffer %0d", buffer);
  endfunction

  // A first beat one cycle before, in or one cycle after the last cycle of buffer 0's clear. The
  // first beat is modelled as the admission does it, which takes the offered buffer in that cycle if
  // there is one. Buffers 1 to 3 are held filling, except buffer 3 when a spare is wanted.
  task automatic clear_end_meets_first_beat(int offset, bit spare);
    string       name;
    int unsigned drain_cycle;
    int unsigned beat_cycle;
    int unsigned writes_before;
    int unsigned clear_end;
    int          taken;
    int          expected;

    name = offset < 0 ? "first_beat_before_clear_end"
        : offset == 0 ? "first_beat_at_clear_end" : "first_beat_after_clear_end";
    if (spare) name = {name, "_with_spare"};
    $display("[tb_buffer_pool] %s: start", name);

    // Take every buffer
    wait_all_free(4 * CLEAR_CYCLES);
    repeat (BUF_COUNT) alloc_cycle();

    // Free the spare
    if (spare) begin
      drop_and_release(BUF_COUNT - 1);
      while (model_state[BUF_COUNT-1] != BUF_FREE) idle_cycles(1);
    end

    // Start the clear of buffer 0
    drop_and_release(0);
    drain_cycle   = cycle;
    writes_before = clear_writes;

    // Run to the cycle of the first beat
    while (model_clear[0] != (offset < 0 ? 2 : 1)) idle_cycles(1);
    if (offset > 0) idle_cycles(1);

    // Take the offered buffer at the first beat
    start_cycle();
    beat_cycle = cycle;
    taken      = free_valid ? int'(free_buffer) : -1;
    alloc      = free_valid;
    finish_cycle();
    idle_cycles(3);

    // Show the alignment that was reached
    clear_end = last_clear_write;
    $display(
        "[tb_buffer_pool] %s: drain done at cycle %0d, %0d clear writes, last in cycle %0d, first beat in cycle %0d (offset %0d), buffer 0 free from cycle %0d",
        name, drain_cycle, clear_writes - writes_before, clear_end, beat_cycle,
        int'(beat_cycle) - int'(clear_end), freed_cycle);
    check(clear_writes - writes_before == CLEAR_CYCLES, $sformatf(
          "%s: %0d clear writes, expected %0d", name, clear_writes - writes_before, CLEAR_CYCLES));
    check(int'(beat_cycle) - int'(clear_end) == offset, $sformatf(
          "%s: first beat %0d cycles after the clear ended, wanted %0d",
          name,
          int'(beat_cycle) - int'(clear_end),
          offset
          ));

    // Check the buffer the block got
    expected = offset > 0 ? 0 : spare ? BUF_COUNT - 1 : -1;
    $display("[tb_buffer_pool] %s: block got %s, expected %s", name, buffer_name(taken),
             buffer_name(expected));
    check(taken == expected, $sformatf(
          "%s: block got %s, expected %s", name, buffer_name(taken), buffer_name(expected)));
    check(freed_cycle == clear_end + 1, $sformatf(
          "%s: buffer 0 free from cycle %0d, expected %0d", name, freed_cycle, clear_end + 1));
    check(state[0] == (offset > 0 ? BUF_FILLING : BUF_FREE), $sformatf(
          "%s: buffer 0 is %s after the first beat", name, state[0].name()));

    // Hand back every buffer
    wait_all_free(4 * CLEAR_CYCLES);
    $display("[tb_buffer_pool] %s: done, %0d failed so far", name, failed);
  endtask

  // One deliberate protocol error for the expected-failure runs
  task automatic illegal_action();
    int buffer;
    if (illegal != "alloc_clearing") begin
      wait_free(2 * CLEAR_CYCLES);
    end
    start_cycle();
    buffer = int'(free_buffer);
    case (illegal)
      "alloc_clearing": begin
        alloc = 1'b1;
      end
      "fill_done_free": begin
        fill_done   = 1'b1;
        fill_buffer = buffer_id_t'(buffer);
      end
      "ingest_free": begin
        ingest_valid  = 1'b1;
        ingest.buffer = buffer_id_t'(buffer);
        ingest.addr   = '0;
      end
      "drain_done_free": begin
        drain_done   = 1'b1;
        drain_buffer = buffer_id_t'(buffer);
      end
      "corr_wrong_engine": begin
        alloc = 1'b1;
        finish_cycle();
        fill_end_cycle(buffer, 1'b0, 0);
        start_cycle();
        request_corrector(1, buffer, 0, 1'b0);
      end
      "dma_clearing": begin
        alloc = 1'b1;
        finish_cycle();
        drop_and_release(buffer);
        start_cycle();
        dma_valid  = 1'b1;
        dma.buffer = buffer_id_t'(buffer);
        dma.addr   = '0;
      end
      default: begin
        $display("[tb_buffer_pool] unknown illegal action %s", illegal);
        $fatal(1);
      end
    endcase
    finish_cycle();
    repeat (4) begin
      step(1'b0);
      idle_inputs();
    end
    $display("[tb_buffer_pool] illegal action %s was not caught", illegal);
    $fatal(1);
  endtask

  initial begin
    int unsigned seed;
    int buffer;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("illegal=%s", illegal));
    void'($urandom(seed));
    $display("[tb_buffer_pool] seed %0d, %0d words per buffer, %0d macros, %0d engines", seed,
             WORDS, buffer_macros(BUILD), ENGINES);

    // Hold reset with noise on the inputs
    for (int index = 0; index < BUF_COUNT; index++) begin
      model_state[index]  = BUF_DRAINING;
      model_clear[index]  = CLEAR_CYCLES;
      model_engine[index] = 0;
    end
    idle_inputs();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    finish_cycle();

    if (illegal != "") begin
      illegal_action();
    end

    // Reset clear: every buffer draining, then free after one clear
    $display("[tb_buffer_pool] reset clear");
    idle_cycles(CLEAR_CYCLES + 2);
    check(free_valid && free_buffer == '0, "all buffers free after the reset clear");
    for (int index = 0; index < BUF_COUNT; index++) begin
      check_stored(index, 1'b1, "after reset, macros");
    end

    // Every word of every buffer reads zero after the reset clear, through both correctors
    for (int index = 0; index < BUF_COUNT; index++) begin
      read_back_all($sformatf("after reset, pass %0d", index), index % ENGINES);
    end

    // Dirty each buffer, release it and read it back as zero
    $display("[tb_buffer_pool] clear after drain");
    for (int index = 0; index < BUF_COUNT; index++) begin
      dirty_and_release(index);
    end
    wait_all_free(4 * CLEAR_CYCLES);
    for (int index = 0; index < BUF_COUNT; index++) begin
      check_stored(index, 1'b1, "after drain, macros");
    end
    for (int index = 0; index < BUF_COUNT; index++) begin
      read_back_all($sformatf("after drain, pass %0d", index), (index + 1) % ENGINES);
    end

    $display("[tb_buffer_pool] alloc beside a finishing clear");
    alloc_at_clear_end();

    // First beats around the end of a clear, with and without another free buffer
    $display("[tb_buffer_pool] clear end meeting a first beat");
    for (int spare = 0; spare < 2; spare++) begin
      for (int offset = -1; offset <= 1; offset++) begin
        clear_end_meets_first_beat(offset, spare != 0);
      end
    end

    if (ENGINES > 1) begin
      $display("[tb_buffer_pool] both engines at once");
      both_engines_at_once();
    end

    // Random ownership and traffic on all ports
    $display("[tb_buffer_pool] random traffic, %0d cycles", RANDOM_CYCLES);
    for (int unsigned count = 0; count < RANDOM_CYCLES; count++) begin
      step();
      random_cycle();
      finish_cycle();
      if (count % 50_000 == 49_999) begin
        $display("[tb_buffer_pool] cycle %0d: %0d checks, %0d lifecycles, %0d drops", cycle,
                 passed + failed, lifecycles, drops);
      end
    end
    idle_cycles(BUF_READ_LATENCY + 1);

    // Coverage of the random run
    check(triple_cycles > 100, $sformatf(
          "all three kinds of port in one cycle %0d times", triple_cycles));
    check(all_port_cycles > 100, $sformatf("all four ports in one cycle %0d times", all_port_cycles
          ));
    if (ENGINES > 1) begin
      check(double_done > 10, $sformatf("%0d cycles with two decode-completes", double_done));
    end else begin
      check(ignored_accesses > 1000, $sformatf(
            "%0d accesses and decode-completes of the absent engine ignored", ignored_accesses));
    end
    check(lifecycles > 50, $sformatf("%0d buffer lifecycles", lifecycles));
    for (int engine = 0; engine < ENGINES; engine++) begin
      check(engine_lifecycles[engine] > 20, $sformatf(
            "%0d decodes on engine %0d", engine_lifecycles[engine], engine));
    end
    check(drops > 5, $sformatf("%0d drops at tlast", drops));
    check(zero_reads > 100, $sformatf("%0d reads of cleared words", zero_reads));
    for (int owner = 0; owner <= OWNER_OUTPUT; owner++) begin
      if (owner == OWNER_ENGINE_1 && ENGINES == 1) continue;
      check(owner_cycles[owner] > 1000, $sformatf(
            "%0d cycles with a buffer owned by %s", owner_cycles[owner], owner_name(owner)));
    end
    check(client_owner_cycles > 100, $sformatf(
          "%0d cycles with buffers of the ingest, every engine and the output", client_owner_cycles
          ));
    check(corr_expect[0].size() == 0 && corr_expect[1].size() == 0 && dma_expect.size() == 0,
          "every read returned");

    $display("[tb_buffer_pool] %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

  // Two-engine cover points
  c_two_decoding_to_draining :
  cover property (@(posedge clk) disable iff (!rst_n)
      ENGINES > 1 && decode_done == '1 && decode_buffer[0] != decode_buffer[1]
      && state[decode_buffer[0]] == BUF_DECODING && state[decode_buffer[1]] == BUF_DECODING);
  c_both_correctors_one_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) ENGINES > 1 && corr_valid == '1);
  c_ingest_engines_and_output_own_buffers :
  cover property (@(posedge clk) disable iff (!rst_n) client_owners);

endmodule

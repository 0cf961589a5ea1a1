// Output DMA testbench

`include "dnd_typedef.svh"

// The models update their own state at once inside the clock edge, and wide random words and
// integer indices are only partly used.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */

module tb_dma #(
    parameter int unsigned AXI_DATA_WIDTH = 128,
    parameter int unsigned GEOMETRY = 0,
    parameter int unsigned SEED = 1
);

  import dnd_pkg::*;

  // An odd geometry gives partial last beats and streams that are not a power of two
  localparam build_t BUILD_ODD = '{
      rows: 24,
      cols: 21,
      row_parity: 4,
      col_parity: 6,
      chien_lanes: 4,
      streams: 3,
      engines: 2
  };
  localparam build_t BUILD = GEOMETRY == 0 ? BUILD_DEFAULT : BUILD_ODD;

  localparam int BEAT_BYTES = AXI_DATA_WIDTH / 8;
  localparam int ROWS = BUILD.rows;
  localparam int COLS = BUILD.cols;
  localparam int DATA_ROWS = BUILD.rows - BUILD.col_parity;
  localparam int DATA_COLS = BUILD.cols - BUILD.row_parity;
  localparam int STREAMS = BUILD.streams;
  localparam int WORDS = (ROWS * COLS + WORD_BYTES - 1) / WORD_BYTES;
  localparam int RECORD_AT = ((ROWS * COLS + 255) / 256) * 256;
  localparam int STRIDE = RECORD_AT + 256;
  localparam int MAX_CYCLES = 4_000_000;
  localparam int HANG_CYCLES = 100_000;
  localparam int NEVER = 32'h7fff_ffff;
  localparam int POLICY_BYTE = 116;
  localparam int CONFIDENCE_BYTE = 120;
  localparam int SETTINGS_BYTES = 8;

  `DND_AXI_TYPEDEF(tb_axi, AXI_DATA_WIDTH)

  typedef enum int {
    BUFFER_FREE,
    BUFFER_FILLED,
    BUFFER_DONE,
    BUFFER_CLEARING
  } buffer_state_e;

  typedef enum int {
    END_COMPLETION,
    END_FILL_DROP,
    END_COMPLETION_DROP
  } block_end_e;

  localparam int MAX_FLIPS = 3;

  // Bits of one stored word inverted after the block is loaded, one bit when the two are equal
  typedef struct {
    int word;
    int bit_a;
    int bit_b;
  } flip_t;

  typedef struct {
    block_ctx_t   ctx;
    completion_t  completion;
    int           engine;
    block_end_e   ending;
    bit           dropped;
    drop_reason_e reason;
    bit           refused;
    bit           arrived;
    bit           finished;
    flip_t        flips[MAX_FLIPS];
    int           flip_count;
  } block_t;

  typedef struct {
    memory_counts_t counts;
    bit             discard;
    int             due;
  } memory_event_t;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int                    beats;
    int                    received;
    bit                    record;
  } burst_t;

  typedef struct {
    int         due;
    logic [1:0] resp;
    bit         record;
  } response_t;

  typedef struct {
    int          due;
    int          stream;
    logic [15:0] value;
    bit          clear;
    bit          keep_switch;
  } software_t;

  // Clock, time and reset
  logic  clk;
  logic  rst_n;
  int    cycle;
  time_t now;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    now   <= now + 1;
  end

  // Device under test
  logic                                   arrival_valid;
  block_ctx_t                             arrival;
  logic           [MAX_ENGINES-1:0]       completion_valid;
  completion_t    [MAX_ENGINES-1:0]       completion;
  logic                                   fill_drop;
  logic           [   BUF_ID_W-1:0]       fill_buffer;
  logic                                   drop_room;
  logic                                   drop_room_last;
  logic                                   buf_valid;
  buf_access_t                            buf_access;
  logic           [ BUF_CODE_W-1:0]       buf_rdata;
  logic                                   drain_done;
  logic           [   BUF_ID_W-1:0]       drain_buffer;
  tb_axi_req_t                            axi_req;
  tb_axi_rsp_t                            axi_rsp;
  logic           [MAX_STREAMS-1:0]       consumer_write;
  logic           [           15:0]       consumer_data;
  logic           [MAX_STREAMS-1:0]       switch_clear;
  logic           [MAX_STREAMS-1:0][15:0] producer;
  logic           [MAX_STREAMS-1:0][15:0] consumer;
  logic           [MAX_STREAMS-1:0]       ring_switch;
  logic           [MAX_STREAMS-1:0]       ring_reached;
  logic                                   ring_reached_epoch;
  logic           [MAX_STREAMS-1:0][15:0] old_producer;
  logic                                   record_valid;
  record_t                                record;
  dma_events_t                            events;
  logic                                   memory_valid;
  memory_counts_t                         memory_counts;

  dnd_dma #(
      .BUILD         (BUILD),
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
      .axi_req_t     (tb_axi_req_t),
      .axi_rsp_t     (tb_axi_rsp_t)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .now_i               (now),
      .arrival_valid_i     (arrival_valid),
      .arrival_i           (arrival),
      .completion_valid_i  (completion_valid),
      .completion_i        (completion),
      .fill_drop_i         (fill_drop),
      .fill_buffer_i       (fill_buffer),
      .drop_room_o         (drop_room),
      .buf_valid_o         (buf_valid),
      .buf_o               (buf_access),
      .buf_rdata_i         (buf_rdata),
      .drain_done_o        (drain_done),
      .drain_buffer_o      (drain_buffer),
      .axi_req_o           (axi_req),
      .axi_rsp_i           (axi_rsp),
      .consumer_write_i    (consumer_write),
      .consumer_data_i     (consumer_data),
      .switch_clear_i      (switch_clear),
      .producer_o          (producer),
      .consumer_o          (consumer),
      .ring_switch_o       (ring_switch),
      .ring_reached_o      (ring_reached),
      .ring_reached_epoch_o(ring_reached_epoch),
      .old_producer_o      (old_producer),
      .record_valid_o      (record_valid),
      .record_o            (record),
      .events_o            (events),
      .memory_valid_o      (memory_valid),
      .memory_o            (memory_counts)
  );

  // Run-time loop bounds keep the checkers from being unrolled
  int beat_lanes;
  int stream_slots;

  initial begin
    beat_lanes   = BEAT_BYTES;
    stream_slots = MAX_STREAMS;
  end

  // Results
  int passed;
  int failed;

  function automatic void fail(string message);
    failed++;
    $display("[%0d] ERROR: %s", cycle, message);
  endfunction

  function automatic void check(bit condition, string message);
    if (condition) passed++;
    else fail(message);
  endfunction

  // Response port around reset
  // Stray responses are offered in reset, but never in the last cycle before the release, because one
  // still valid in the first cycle would be taken.
  bit stray_responses;
  bit reset_last;
  int first_cycles;
  int stray_offered;

  initial begin
    stray_responses = 1'b0;
    reset_last = 1'b1;
    first_cycles = 0;
    stray_offered = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      if (axi_rsp.b_valid) stray_offered++;
      if (axi_req.b_ready !== 1'b0) fail("b_ready high in reset");
    end else if (reset_last) begin
      first_cycles++;
      check(axi_req.b_ready === 1'b1, "b_ready low in the first cycle after reset");
      if (axi_rsp.b_valid) fail("stray response still offered in the first cycle after reset");
    end else if (axi_req.b_ready !== 1'b1) begin
      fail("b_ready low out of reset");
    end
    reset_last = !rst_n;
  end

  // Test knobs, set per phase
  int                                    aw_stall_pct;
  int                                    w_stall_pct;
  int                                    response_delay_max;
  int                                    error_pct;
  int                                    completion_delay_max;
  bit                                    follow                [ MAX_STREAMS];

  // Software's ring configuration per stream
  ring_cfg_t                             configured            [ MAX_STREAMS];

  // Blocks in arrival order
  block_t                                blocks                [           $];

  // Buffer pool stand-in
  logic          [       BUF_CODE_W-1:0] memory                [   BUF_COUNT] [WORDS];
  buffer_state_e                         buffer_state          [   BUF_COUNT];
  int                                    buffer_block          [   BUF_COUNT];
  int                                    buffer_due            [   BUF_COUNT];
  logic          [       BUF_CODE_W-1:0] read_stage;
  bit                                    read_stage_valid;

  // Reference ring state
  ring_cfg_t                             model_ring            [ MAX_STREAMS];
  logic          [                 15:0] model_producer        [ MAX_STREAMS];
  logic          [                 15:0] model_consumer        [ MAX_STREAMS];
  bit                                    model_switch          [ MAX_STREAMS];
  logic          [                 15:0] model_old_producer    [ MAX_STREAMS];
  int                                    model_reaches         [ MAX_STREAMS];
  int                                    seen_reaches          [ MAX_STREAMS];
  int                                    reach_order           [           $];

  // Block being written, as the reference sees it
  int                                    current;
  int                                    model_next;
  int                                    arrived_count;
  logic          [       AXI_ADDR_W-1:0] current_slot;
  int                                    current_data_bytes;
  bit                                    current_switched;
  logic          [                 15:0] current_next_producer;
  bit                                    data_seen             [          ];
  int                                    data_count;
  bit                                    record_seen           [RECORD_BYTES];
  int                                    record_count;
  int                                    data_responses_due;
  bit                                    data_error;
  time_t                                 drain_time;
  bit                                    record_announced;
  logic          [   RECORD_BYTES*8-1:0] record_bits;
  logic          [ SETTINGS_BYTES*8-1:0] settings_written;
  int                                    settings_checked      [           2];
  int                                    service_start;
  int                                    service_max;

  // AXI memory stand-in
  burst_t                                bursts                [           $];
  response_t                             responses             [           $];
  int                                    outstanding;
  int                                    last_due;
  bit                                    aw_hold;
  logic          [  $bits(axi_aw_t)-1:0] aw_last;
  bit                                    w_hold;
  logic          [$bits(tb_axi_w_t)-1:0] w_last;

  // Software writes and event counts
  software_t                             software              [           $];
  int                                    meet_delay;
  int                                    meet_stream;
  logic          [                 15:0] meet_value;
  bit                                    meet_clear;
  bit                                    meet_keep_switch;
  int                                    expected_discards;
  int                                    expected_refusals;
  int                                    expected_errors;
  int                                    seen_discards;
  int                                    seen_refusals;
  int                                    seen_errors;
  int                                    records_written;
  int                                    records_seen;

  // Ready marks that the two engines and the drop at T + D0 give together or out of order
  int                                    early_completions;
  int                                    paired_completions;
  int                                    three_marks;

  // Buffer word code and memory counts
  int                                    word_reads            [          ];
  memory_event_t                         memory_events         [           $];
  int                                    memory_events_seen;
  int                                    memory_discards_seen;
  flip_t                                 plan_flips            [           $];
  int                                    plan_memory;
  int                                    last_progress;

  // Pattern held in the buffers
  function automatic logic [7:0] pattern(int id, int address);
    logic [31:0] mixed;
    mixed = 32'(address) * 32'h9e37_79b1 + 32'(id) * 32'h85eb_ca6b;
    return mixed[23:16] ^ mixed[31:24] ^ 8'(id);
  endfunction

  // Times the output reads a word of the block, from the read order of the interface specification
  function automatic int drain_reads(bit raw, int word);
    int reads;
    if (raw) return word < WORDS ? 1 : 0;
    reads = 0;
    for (int row = 0; row < DATA_ROWS; row++) begin
      if (word >= row * COLS / WORD_BYTES && word <= (row * COLS + DATA_COLS - 1) / WORD_BYTES)
        reads++;
    end
    return reads;
  endfunction

  // A single flip is delivered corrected and a double flip as read
  function automatic logic [7:0] expected_data(int id, bit raw, int offset);
    int address;
    logic [7:0] value;
    address = raw ? offset : (offset / DATA_COLS) * COLS + offset % DATA_COLS;
    value   = pattern(id, address);
    for (int index = 0; index < blocks[id].flip_count; index++) begin
      flip_t flip;
      flip = blocks[id].flips[index];
      if (flip.word == address / WORD_BYTES && flip.bit_a != flip.bit_b) begin
        if (flip.bit_a / 8 == address % WORD_BYTES) value[flip.bit_a%8] = !value[flip.bit_a%8];
        if (flip.bit_b / 8 == address % WORD_BYTES) value[flip.bit_b%8] = !value[flip.bit_b%8];
      end
    end
    return value;
  endfunction

  // Corrector counts of the completion plus the output's reads of flipped words
  function automatic memory_counts_t expected_memory(int id);
    memory_counts_t counts;
    counts = blocks[id].completion.memory;
    for (int index = 0; index < blocks[id].flip_count; index++) begin
      flip_t flip;
      int    reads;
      flip  = blocks[id].flips[index];
      reads = drain_reads(blocks[id].ctx.raw_mode, flip.word);
      if (flip.bit_a == flip.bit_b) counts.corrected += STAT_W'(reads);
      else counts.uncorrectable += STAT_W'(reads);
    end
    return counts;
  endfunction

  function automatic bitmap_t low_mask(int width);
    bitmap_t mask;
    for (int index = 0; index < MAX_DIM; index++) mask[index] = index < width;
    return mask;
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic [1023:0] random_wide();
    /* verilator no_inline_task */
    logic [1023:0] bits;
    for (int index = 0; index < 32; index++) bits[index*32+:32] = $urandom();
    return bits;
  endfunction

  function automatic completion_t random_completion();
    logic [1023:0] bits;
    bits = random_wide();
    return completion_t'(bits[$bits(completion_t)-1:0]);
  endfunction

  function automatic block_ctx_t random_ctx();
    logic [1023:0] bits;
    bits = random_wide();
    return block_ctx_t'(bits[$bits(block_ctx_t)-1:0]);
  endfunction

  function automatic int random_range(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom_range(high - low, 0));
  endfunction

  // Policy word of the record: pass p in bits 2p-1 to 2p-2, bits 31 to 24 zero
  function automatic logic [31:0] record_policy(block_ctx_t ctx);
    logic [31:0] value;
    value = '0;
    for (int pass = 1; pass <= MAX_PASSES; pass++) value[2*pass-2+:2] = 2'(ctx.policy[pass-1]);
    return value;
  endfunction

  // Confidence word of the record: CUTOFF 3:0, ROW_LIMIT 12:8, COL_LIMIT 20:16
  function automatic logic [31:0] record_confidence(block_ctx_t ctx);
    logic [31:0] value;
    value = '0;
    value[3:0] = 4'(ctx.confidence.cutoff);
    value[12:8] = 5'(ctx.confidence.row_limit);
    value[20:16] = 5'(ctx.confidence.col_limit);
    return value;
  endfunction

  // Record that the block in service must produce
  function automatic record_t expected_record(int index);
    record_t expected;
    block_t  block;
    block                       = blocks[index];
    expected                    = '0;
    expected.header             = block.ctx.header;
    expected.arrival_time       = block.ctx.arrival_time;
    expected.stream             = 8'(block.ctx.stream);
    expected.mode               = 8'(block.ctx.raw_mode);
    expected.passes             = 8'(block.ctx.passes);
    expected.policy             = record_policy(block.ctx);
    expected.confidence         = record_confidence(block.ctx);
    expected.flags.multi_header = block.ctx.multi_header;
    expected.flags.ring_switch  = current_switched;
    if (block.dropped) begin
      expected.flags.dropped     = 1'b1;
      expected.flags.drop_reason = block.reason;
    end else begin
      expected.decode_time        = block.completion.decode_time;
      expected.drain_time         = drain_time;
      expected.row_failed         = block.completion.row_failed & low_mask(ROWS);
      expected.col_failed         = block.completion.col_failed & low_mask(COLS);
      expected.stats              = block.completion.stats;
      expected.rows_received      = 8'(block.completion.rows_received);
      expected.flags.over_length  = block.completion.over_length;
      expected.flags.lost_rows    = block.completion.lost_rows;
      expected.flags.write_error  = data_error;
      expected.memory             = expected_memory(index);
      expected.flags.memory_error = expected.memory.uncorrectable != '0;
    end
    return expected;
  endfunction

  // Advance the reference to the next block that will be written
  function automatic void model_step();
    while (current < 0 && model_next < blocks.size() && blocks[model_next].arrived) begin
      int index;
      int stream;
      logic [15:0] next;
      bit switched;
      index = model_next;
      model_next++;
      if (blocks[index].refused) continue;
      stream   = int'(blocks[index].ctx.stream);
      switched = 1'b0;
      if (blocks[index].ctx.ring != model_ring[stream]) begin
        if (model_ring[stream].slots != 0) begin
          model_switch[stream] = 1'b1;
          model_old_producer[stream] = model_producer[stream];
          switched = 1'b1;
        end
        model_ring[stream] = blocks[index].ctx.ring;
        model_producer[stream] = '0;
        model_consumer[stream] = '0;
      end
      next = 16'((32'(model_producer[stream]) + 1) % 32'(model_ring[stream].slots));
      if (next == model_consumer[stream]) begin
        blocks[index].finished = 1'b1;
        expected_discards++;
        if (!blocks[index].dropped) begin
          memory_events.push_back('{blocks[index].completion.memory, 1'b1, -1});
        end
        continue;
      end
      current = index;
      current_slot = model_ring[stream].base
          + AXI_ADDR_W'(model_producer[stream]) * AXI_ADDR_W'(model_ring[stream].stride);
      current_switched = switched;
      current_next_producer = next;
      current_data_bytes = blocks[index].dropped ? 0
          : blocks[index].ctx.raw_mode ? ROWS * COLS : DATA_ROWS * DATA_COLS;
      data_seen = new[current_data_bytes > 0 ? current_data_bytes : 1];
      data_count = 0;
      foreach (record_seen[byte_index]) record_seen[byte_index] = 1'b0;
      record_count = 0;
      settings_written = '0;
      data_responses_due = 0;
      data_error = 1'b0;
      drain_time = '0;
      record_announced = 1'b0;
      service_start = -1;
      word_reads = new[WORDS];
    end
  endfunction

  // Compare the reads of every word with the read order of the interface specification
  function automatic void check_word_reads();
    int expected[];
    int wrong;
    int first;
    expected = new[WORDS];
    if (blocks[current].ctx.raw_mode) begin
      foreach (expected[word]) expected[word] = 1;
    end else begin
      for (int row = 0; row < DATA_ROWS; row++) begin
        int last;
        last = (row * COLS + DATA_COLS - 1) / WORD_BYTES;
        for (int word = row * COLS / WORD_BYTES; word <= last; word++) expected[word]++;
      end
    end
    wrong = 0;
    first = -1;
    foreach (expected[word]) begin
      if (word_reads[word] != expected[word]) begin
        wrong++;
        if (first < 0) first = word;
      end
    end
    check(wrong == 0, $sformatf(
          "block %0d: %0d words read a wrong number of times, first word %0d read %0d times, expected %0d",
          current,
          wrong,
          first,
          first < 0 ? 0 : word_reads[first],
          first < 0 ? 0 : expected[first]
          ));
  endfunction

  // The block's record has landed
  function automatic void block_written();
    int stream;
    logic [31:0] policy;
    logic [31:0] confidence;
    stream = int'(blocks[current].ctx.stream);
    check(data_count == current_data_bytes, $sformatf(
          "block %0d: %0d of %0d data bytes written", current, data_count, current_data_bytes));
    check(record_count == RECORD_BYTES, $sformatf(
          "block %0d: %0d record bytes written", current, record_count));
    check(record_announced, $sformatf("block %0d: record_valid_o never pulsed", current));

    // Check the settings bytes of dropped and decoded records alike
    policy = record_policy(blocks[current].ctx);
    confidence = record_confidence(blocks[current].ctx);
    check(settings_written[31:0] == policy, $sformatf(
          "block %0d: record policy %08h, expected %08h", current, settings_written[31:0], policy));
    check(settings_written[(CONFIDENCE_BYTE-POLICY_BYTE)*8+:32] == confidence, $sformatf(
          "block %0d: record confidence %08h, expected %08h",
          current,
          settings_written[(CONFIDENCE_BYTE-POLICY_BYTE)*8+:32],
          confidence
          ));
    settings_checked[blocks[current].dropped]++;
    if (!blocks[current].dropped && service_start >= 0 && cycle - service_start > service_max) begin
      service_max = cycle - service_start;
    end
    if (!blocks[current].dropped) begin
      check_word_reads();
      memory_events.push_back('{expected_memory(current), 1'b0, cycle + 1});
    end
    model_producer[stream] = current_next_producer;
    if (follow[stream]) begin
      software.push_back('{cycle + 1, stream, current_next_producer, 1'b0, 1'b0});
    end
    blocks[current].finished = 1'b1;
    records_written++;
    current = -1;
    model_step();
  endfunction

  // Check one written byte against the block in service
  function automatic void write_byte(logic [AXI_ADDR_W-1:0] address, logic [7:0] value,
                                     bit enabled);
    logic [AXI_ADDR_W-1:0] offset;
    logic [RECORD_BYTES*8-1:0] expected_bits;
    offset = address - current_slot;
    if (offset < AXI_ADDR_W'(current_data_bytes)) begin
      if (!enabled) begin
        fail($sformatf("block %0d: strobe off for data byte %0d", current, offset));
        return;
      end
      if (data_seen[offset])
        fail($sformatf("block %0d: data byte %0d written twice", current, offset));
      data_seen[offset] = 1'b1;
      data_count++;
      if (value != expected_data(current, blocks[current].ctx.raw_mode, int'(offset))) begin
        fail($sformatf(
             "block %0d: data byte %0d is %02h, expected %02h",
             current,
             offset,
             value,
             expected_data(
                 current, blocks[current].ctx.raw_mode, int'(offset)
             )
             ));
      end
    end else if (offset >= AXI_ADDR_W'(RECORD_AT) && offset < AXI_ADDR_W'(RECORD_AT + RECORD_BYTES)) begin
      int byte_index;
      byte_index = int'(offset) - RECORD_AT;
      if (!enabled) begin
        fail($sformatf("block %0d: strobe off for record byte %0d", current, byte_index));
        return;
      end
      expected_bits = record_bits;
      if (record_seen[byte_index])
        fail($sformatf("block %0d: record byte %0d written twice", current, byte_index));
      record_seen[byte_index] = 1'b1;
      record_count++;
      if (byte_index >= POLICY_BYTE && byte_index < POLICY_BYTE + SETTINGS_BYTES) begin
        settings_written[(byte_index-POLICY_BYTE)*8+:8] = value;
      end
      if (value != expected_bits[byte_index*8+:8]) begin
        fail($sformatf(
             "block %0d: record byte %0d is %02h, expected %02h",
             current,
             byte_index,
             value,
             expected_bits[byte_index*8+:8]
             ));
      end
    end else if (enabled) begin
      fail($sformatf("block %0d: write at slot offset %0h is outside the slot", current, offset));
    end
  endfunction

  // Reference state back to reset
  function automatic void reset_model();
    for (int stream = 0; stream < MAX_STREAMS; stream++) begin
      model_ring[stream] = '0;
      model_producer[stream] = '0;
      model_consumer[stream] = '0;
      model_switch[stream] = 1'b0;
      model_old_producer[stream] = '0;
      model_reaches[stream] = seen_reaches[stream];
    end
    reach_order.delete();
    for (int buffer = 0; buffer < BUF_COUNT; buffer++) begin
      buffer_state[buffer] = BUFFER_FREE;
      buffer_due[buffer]   = NEVER;
    end
    foreach (blocks[index]) begin
      blocks[index].arrived  = 1'b1;
      blocks[index].finished = 1'b1;
    end
    model_next = blocks.size();
    arrived_count = blocks.size();
    current = -1;
    bursts.delete();
    responses.delete();
    software.delete();
    outstanding = 0;
    last_due = 0;
    aw_hold = 1'b0;
    w_hold = 1'b0;
    read_stage_valid = 1'b0;
    memory_events.delete();
    last_progress = cycle;
    expected_discards = seen_discards;
    expected_refusals = seen_refusals;
    expected_errors = seen_errors;
    records_written = records_seen;
  endfunction

  // Completion of a block while an older one still decodes
  bit   completion_early = 1'b0;

  // Arrivals in the cycle in which the only queued record leaves
  int   arrivals_at_pop = 0;
  logic arrival_at_pop;

  assign arrival_at_pop = dut.u_queue.pop_i && dut.u_queue.push && dut.u_queue.level_q == 1;

  always @(posedge clk) if (rst_n && arrival_at_pop) arrivals_at_pop++;

  // Memory, buffers, completions and monitors, in one clocked process
  always @(posedge clk) begin
    if (!rst_n) begin
      axi_rsp <= '0;
      if (stray_responses) begin
        axi_rsp.b_valid <= 1'($urandom());
        axi_rsp.b.resp  <= 2'($urandom());
      end
      completion_valid <= '0;
      fill_drop <= 1'b0;
      consumer_write <= '0;
      switch_clear <= '0;
      if (axi_req.aw_valid || axi_req.w_valid || axi_req.b_ready || buf_valid || drain_done
          || record_valid || events != '0 || memory_valid) begin
        fail("DMA is active in reset");
      end
    end else begin
      // Check that stalled AW and W hold their payloads
      if (aw_hold && (!axi_req.aw_valid || axi_req.aw != aw_last)) fail("AW changed while stalled");
      if (w_hold && (!axi_req.w_valid || axi_req.w != w_last)) fail("W changed while stalled");
      aw_hold = axi_req.aw_valid && !axi_rsp.aw_ready;
      aw_last = axi_req.aw;
      w_hold  = axi_req.w_valid && !axi_rsp.w_ready;
      w_last  = axi_req.w;

      // Take W beats, which must follow their own address
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        int head;
        head = -1;
        foreach (bursts[index])
        if (head < 0 && bursts[index].received < bursts[index].beats) head = index;
        if (head < 0) begin
          fail("W beat before its address");
        end else if (current < 0) begin
          fail("W beat with no block due");
        end else begin
          logic [AXI_ADDR_W-1:0] address;
          address = bursts[head].addr + AXI_ADDR_W'(bursts[head].received * BEAT_BYTES);
          if (bursts[head].record && data_responses_due != 0)
            fail("record written before the data responses");
          for (int lane = 0; lane < beat_lanes; lane++) begin
            write_byte(address + AXI_ADDR_W'(lane), axi_req.w.data[lane*8+:8],
                       axi_req.w.strb[lane]);
          end
          bursts[head].received++;
          if (axi_req.w.last != (bursts[head].received == bursts[head].beats))
            fail("WLAST misplaced");
          if (bursts[head].received == bursts[head].beats) begin
            int delay;
            response_t response;
            delay = random_range(0, response_delay_max);
            response.due = cycle + delay > last_due ? cycle + delay : last_due;
            last_due = response.due;
            response.resp = random_range(0, 99) < error_pct ?
                (random_range(0, 1) != 0 ? 2'b10 : 2'b11) : 2'b00;
            response.record = bursts[head].record;
            responses.push_back(response);
          end
        end
      end

      // Take AW and classify the burst
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        axi_aw_t aw;
        burst_t burst;
        logic [AXI_ADDR_W-1:0] offset;
        aw = axi_req.aw;
        burst.addr = aw.addr;
        burst.beats = int'(aw.len) + 1;
        burst.received = 0;
        burst.record = 1'b0;
        outstanding++;
        if (outstanding > AXI_MAX_OUTSTANDING) fail("more than eight bursts outstanding");
        if (aw.id != '0 || aw.burst != AXI_BURST_INCR || int'(aw.size) != $clog2(
                BEAT_BYTES
            ) || aw.lock != 1'b0 || aw.cache != 4'b0011 || aw.prot != '0 || aw.qos != '0) begin
          fail($sformatf(
               "AW attributes id %0d burst %0d size %0d cache %0d",
               aw.id,
               aw.burst,
               aw.size,
               aw.cache
               ));
        end
        if (burst.beats > AXI_BURST_BEATS) fail("burst longer than 16 beats");
        if (aw.addr[$clog2(BEAT_BYTES)-1:0] != '0) fail("unaligned burst");
        if (int'(aw.addr[11:0]) + burst.beats * BEAT_BYTES > 4096) fail("burst crosses 4 KB");
        if (current < 0) begin
          fail("burst with no block due");
        end else begin
          offset = aw.addr - current_slot;
          if (offset >= AXI_ADDR_W'(RECORD_AT)) begin
            burst.record = 1'b1;
            if (offset != AXI_ADDR_W'(RECORD_AT) || burst.beats != RECORD_BYTES / BEAT_BYTES) begin
              fail($sformatf("record burst at %0h with %0d beats", offset, burst.beats));
            end
            if (data_responses_due != 0 || data_count != current_data_bytes) begin
              fail("record address before the data has landed");
            end
            record_bits = expected_record(current);
          end else begin
            data_responses_due++;
          end
        end
        bursts.push_back(burst);
      end

      // Retire finished bursts
      while (bursts.size() > 0 && bursts[0].received == bursts[0].beats) void'(bursts.pop_front());

      // Return responses in order
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        response_t response;
        response = responses.pop_front();
        outstanding--;
        if (response.resp != 2'b00) expected_errors++;
        if (current < 0) begin
          fail("response with no block due");
        end else if (response.record) begin
          block_written();
        end else begin
          data_responses_due--;
          if (response.resp != 2'b00) data_error = 1'b1;
          if (data_responses_due == 0) drain_time = now;
        end
      end
      if (responses.size() > 0 && responses[0].due <= cycle) begin
        axi_rsp.b_valid <= 1'b1;
        axi_rsp.b.resp <= responses[0].resp;
        axi_rsp.b.id <= '0;
      end else begin
        axi_rsp.b_valid <= 1'b0;
        axi_rsp.b.resp <= 2'(random_range(0, 3));
        axi_rsp.b.id <= AXI_ID_W'(random_range(0, 15));
      end
      axi_rsp.aw_ready <= random_range(0, 99) >= aw_stall_pct;
      axi_rsp.w_ready <= random_range(0, 99) >= w_stall_pct;

      // Serve buffer reads with two cycles of latency
      buf_rdata <= read_stage_valid ? read_stage
          : {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
      read_stage_valid = 1'b0;
      if (buf_valid) begin
        int buffer;
        buffer = int'(buf_access.buffer);
        if (buf_access.write) fail("DMA wrote a buffer");
        if (buffer_state[buffer] != BUFFER_DONE)
          fail($sformatf("read of buffer %0d, which it does not own", buffer));
        if (current < 0 || buffer_block[buffer] != current || blocks[current].dropped) begin
          fail($sformatf("read of buffer %0d out of turn", buffer));
        end
        if (int'(buf_access.addr) >= WORDS) begin
          fail($sformatf("read past the block at word %0d", buf_access.addr));
        end else begin
          read_stage = memory[buffer][int'(buf_access.addr)];
          read_stage_valid = 1'b1;
          if (current >= 0 && buffer_block[buffer] == current) begin
            int word;
            word = int'(buf_access.addr);
            word_reads[word] = word_reads[word] + 1;
          end
        end
        if (current >= 0 && service_start < 0) service_start = cycle;
      end

      // Record pulse for the statistics
      if (record_valid) begin
        records_seen++;
        if (current < 0) begin
          fail("record_valid_o with no block due");
        end else begin
          if (data_responses_due != 0 || data_count != current_data_bytes) begin
            fail("record_valid_o before the data has landed");
          end
          if (record != expected_record(current)) begin
            fail($sformatf("block %0d: record_o differs from the expected record", current));
          end
          record_announced = 1'b1;
        end
      end

      // Buffer release
      if (drain_done) begin
        int buffer;
        buffer = int'(drain_buffer);
        if (buffer_state[buffer] != BUFFER_DONE) begin
          fail($sformatf("drain_done for buffer %0d, which is not draining", buffer));
        end else if (!blocks[buffer_block[buffer]].finished) begin
          fail($sformatf("drain_done for block %0d before its record landed", buffer_block[buffer]
               ));
        end
        buffer_state[buffer] = BUFFER_CLEARING;
        buffer_due[buffer]   = cycle + random_range(1, 300);
      end
      for (int buffer = 0; buffer < BUF_COUNT; buffer++) begin
        if (buffer_state[buffer] == BUFFER_CLEARING && cycle >= buffer_due[buffer]) begin
          buffer_state[buffer] = BUFFER_FREE;
        end
      end

      // Memory counts of each block the output is done with, in block order
      if (memory_valid) begin
        memory_event_t expected;
        memory_events_seen++;
        if (memory_events.size() == 0) begin
          fail("memory event with no block due");
        end else begin
          expected = memory_events.pop_front();
          check(memory_counts == expected.counts, $sformatf(
                "memory event %0d corrected, %0d uncorrectable, expected %0d and %0d",
                memory_counts.corrected,
                memory_counts.uncorrectable,
                expected.counts.corrected,
                expected.counts.uncorrectable
                ));
          if (expected.discard) begin
            memory_discards_seen++;
            check(events.discarded_ring_full, "memory event of a discard away from its discard");
          end else begin
            check(cycle == expected.due, $sformatf(
                  "memory event in cycle %0d, expected in cycle %0d", cycle, expected.due));
          end
        end
      end

      // Counted events
      if (events.discarded_ring_full) seen_discards++;
      if (events.dropped_queue_full) seen_refusals++;
      if (events.write_error) seen_errors++;
      // Ring-change pulses, in block order with the block's epoch
      if (ring_reached != '0) begin
        int expected;
        expected = reach_order.size() > 0 ? reach_order.pop_front() : -1;
        check($onehot(ring_reached
              ) && expected >= 0 && ring_reached == MAX_STREAMS'(1) << (expected / 2) &&
                  ring_reached_epoch == 1'(expected % 2),
              $sformatf(
              "ring change reached %b epoch %0d, expected stream and epoch code %0d",
              ring_reached,
              ring_reached_epoch,
              expected
              ));
        for (int stream = 0; stream < MAX_STREAMS; stream++) begin
          if (ring_reached[stream]) seen_reaches[stream]++;
        end
      end

      // New arrivals enter the reference. The room reported in the cycle before a drop arrives
      // must match the plan, because the ingest decides from it whether the block captures a
      // ring change.
      if (arrival_valid && blocks[arrived_count].ctx.drop_reason != DROP_NONE) begin
        check(drop_room_last == !blocks[arrived_count].refused, $sformatf(
              "block %0d: drop room %0d before a drop record, planned refusal %0d",
              arrived_count,
              drop_room_last,
              blocks[arrived_count].refused
              ));
      end
      drop_room_last = drop_room;
      if (arrival_valid) begin
        if (!blocks[arrived_count].refused && blocks[arrived_count].ctx.ring_change) begin
          reach_order.push_back(
              2 * int'(blocks[arrived_count].ctx.stream)
                                + int'(blocks[arrived_count].ctx.ring_epoch));
          model_reaches[int'(blocks[arrived_count].ctx.stream)]++;
        end
        blocks[arrived_count].arrived = 1'b1;
        arrived_count++;
        model_step();

        // Queue the armed software write at its offset from the arrival
        if (meet_delay >= 0) begin
          software.push_back('{cycle + meet_delay, meet_stream, meet_value, meet_clear,
                             meet_keep_switch});
          meet_delay = -1;
        end
      end

      // End blocks by completion on their engine or by a drop, one of each per cycle at most
      completion_valid <= '0;
      fill_drop <= 1'b0;
      for (int engine = 0; engine < MAX_ENGINES; engine++) begin
        completion[engine] <= random_completion();
      end
      fill_buffer <= BUF_ID_W'($urandom());
      begin
        bit [MAX_ENGINES-1:0] completed;
        bit dropped;
        bit early;
        completed = '0;
        dropped   = 1'b0;
        early     = 1'b0;
        for (int buffer = 0; buffer < BUF_COUNT; buffer++) begin
          if (buffer_state[buffer] == BUFFER_FILLED && cycle >= buffer_due[buffer]) begin
            block_t block;
            block = blocks[buffer_block[buffer]];
            if (block.ending == END_FILL_DROP && !dropped) begin
              dropped = 1'b1;
              fill_drop   <= 1'b1;
              fill_buffer <= BUF_ID_W'(buffer);
              buffer_state[buffer] = BUFFER_DONE;
            end else if (block.ending != END_FILL_DROP && !completed[block.engine]) begin
              completed[block.engine] = 1'b1;
              completion_valid[block.engine] <= 1'b1;
              completion[block.engine] <= block.completion;
              buffer_state[buffer] = BUFFER_DONE;
              for (int older = 0; older < BUF_COUNT; older++) begin
                if (buffer_state[older] == BUFFER_FILLED
                    && buffer_block[older] < buffer_block[buffer]) begin
                  early_completions++;
                  early = 1'b1;
                  break;
                end
              end
            end
          end
        end
        if (completed == '1) paired_completions++;
        if (completed == '1 && dropped) three_marks++;
        completion_early <= early;
      end

      // Software writes to the ring registers. The reference sets RING_SWITCH at the arrival and
      // not in the switch cycle, so a clear that meets a switch brings the bit it must leave.
      consumer_write <= '0;
      switch_clear   <= '0;
      consumer_data  <= 16'($urandom());
      if (software.size() > 0 && software[0].due <= cycle) begin
        software_t write;
        write = software.pop_front();
        if (write.clear) begin
          switch_clear[write.stream] <= 1'b1;
          model_switch[write.stream] = write.keep_switch;
        end else begin
          consumer_write[write.stream] <= 1'b1;
          consumer_data <= write.value;
          if (!model_switch[write.stream] && write.value < model_ring[write.stream].slots) begin
            model_consumer[write.stream] = write.value;
          end
        end
      end

      // Stop a DMA that stalls with a block due long before the watchdog would
      if (current < 0 || axi_req.aw_valid && axi_rsp.aw_ready || axi_req.w_valid && axi_rsp.w_ready
          || axi_rsp.b_valid || buf_valid || record_valid || drain_done) begin
        last_progress = cycle;
      end else if (cycle - last_progress > HANG_CYCLES) begin
        fail($sformatf("block %0d: no progress for %0d cycles", current, HANG_CYCLES));
        $display("%0d passed, %0d failed", passed, failed);
        $fatal(1, "tb_dma: DMA stalled");
      end

      if (cycle > MAX_CYCLES) begin
        fail("watchdog expired");
        $display("%0d passed, %0d failed", passed, failed);
        $fatal(1, "tb_dma: watchdog");
      end
    end
  end

  // Stimulus, one request per block, presented by a single driver
  typedef struct {
    int           gap;
    int           stream;
    bit           has_buffer;
    drop_reason_e reason;
    block_end_e   ending;
    bit           raw;
    bit           held;
    bit           refused;
    bit           carried;
    flip_t        flips[MAX_FLIPS];
    int           flip_count;
    int           memory;
  } request_t;

  request_t requests      [$];
  bit       driving;
  bit       release_reset;

  task automatic next_cycle();
    @(negedge clk);
  endtask

  // The flips and corrector counts planned last go with the request
  function automatic void request(int gap, int stream, bit has_buffer, drop_reason_e reason,
                                  block_end_e ending, bit raw, bit held, bit refused,
                                  bit carried = 1'b0);
    request_t planned;
    planned.gap        = gap;
    planned.stream     = stream;
    planned.has_buffer = has_buffer;
    planned.reason     = reason;
    planned.ending     = ending;
    planned.raw        = raw;
    planned.held       = held;
    planned.refused    = refused;
    planned.carried    = carried;
    planned.flip_count = 0;
    foreach (plan_flips[index]) begin
      if (planned.flip_count < MAX_FLIPS) begin
        planned.flips[planned.flip_count] = plan_flips[index];
        planned.flip_count++;
      end
    end
    planned.memory = plan_memory;
    plan_flips.delete();
    plan_memory = -1;
    requests.push_back(planned);
  endfunction

  // Plan a flip of one or two bits of a word for the next request
  function automatic void plan_flip(int word, int bit_a, int bit_b);
    plan_flips.push_back('{word, bit_a, bit_b});
  endfunction

  // Flip up to three distinct words, each in one bit or two
  function automatic void random_flips();
    int count;
    int words [$];
    count = random_range(0, 99) < 40 ? random_range(1, MAX_FLIPS) : 0;
    while (words.size() < count) begin
      int word;
      word = random_range(0, WORDS - 1);
      if (!(word inside {words})) words.push_back(word);
    end
    foreach (words[index]) begin
      int bit_a;
      int bit_b;
      bit_a = random_range(0, BUF_CODE_W - 1);
      bit_b = random_range(0, 1) != 0 ? bit_a : random_range(0, BUF_CODE_W - 1);
      plan_flip(words[index], bit_a, bit_b);
    end
  endfunction

  // Describe a block
  function automatic block_t describe(request_t planned);
    block_t block;
    block.ctx = '0;
    block.ctx.header = random64();
    block.ctx.header[63:56] = 8'(planned.stream);
    block.ctx.stream = STREAM_W'(planned.stream);
    block.ctx.raw_mode = planned.raw;
    block.ctx.passes = PASS_W'(random_range(1, MAX_PASSES));
    for (int pass = 0; pass < MAX_PASSES; pass++) begin
      block.ctx.policy[pass] = erasure_policy_e'(random_range(0, 3));
    end
    block.ctx.confidence.cutoff = BYTE_RANK_W'(random_range(0, 15));
    block.ctx.confidence.row_limit = LIMIT_W'(random_range(0, 31));
    block.ctx.confidence.col_limit = LIMIT_W'(random_range(0, 31));
    block.ctx.bank = BANK_W'(random_range(0, BANK_COUNT - 1));
    block.ctx.ring = configured[planned.stream];
    block.ctx.ring_change = random_range(0, 3) == 0 || planned.refused || planned.carried;
    block.ctx.ring_epoch = 1'($urandom());
    block.ctx.multi_header = random_range(0, 3) == 0;
    block.ctx.drop_reason = planned.has_buffer ? DROP_NONE : planned.reason;
    block.completion = random_completion();
    block.completion.dropped = planned.ending == END_COMPLETION_DROP;
    if (planned.memory >= 0) begin
      block.completion.memory = '{STAT_W'(planned.memory), STAT_W'(planned.memory)};
    end else begin
      block.completion.memory.corrected =
          STAT_W'(random_range(0, 1) != 0 ? 0 : random_range(1, 4095));
      block.completion.memory.uncorrectable =
          STAT_W'(random_range(0, 1) != 0 ? 0 : random_range(1, 4095));
    end
    block.flips = planned.flips;
    block.flip_count = planned.flip_count;
    block.ending = planned.ending;
    block.dropped = !planned.has_buffer || planned.ending != END_COMPLETION;
    block.reason = planned.has_buffer ? DROP_ENGINE_BUSY : planned.reason;
    block.refused = planned.refused;
    block.arrived = 1'b0;
    block.finished = planned.refused;
    return block;
  endfunction

  // Load the pattern with its check bits, then flip the planned bits
  function automatic void load_pattern(int buffer, int id, block_t block);
    for (int word = 0; word < WORDS; word++) begin
      logic [BUF_WORD_W-1:0] data;
      for (int lane = 0; lane < WORD_BYTES; lane++) begin
        data[lane*8+:8] = pattern(id, word * WORD_BYTES + lane);
      end
      memory[buffer][word] = tb_word_code_pkg::codeword(data);
    end
    for (int index = 0; index < block.flip_count; index++) begin
      flip_t flip;
      flip = block.flips[index];
      memory[buffer][flip.word][flip.bit_a] = !memory[buffer][flip.word][flip.bit_a];
      if (flip.bit_b != flip.bit_a) begin
        memory[buffer][flip.word][flip.bit_b] = !memory[buffer][flip.word][flip.bit_b];
      end
    end
  endfunction

  function automatic int free_buffer();
    for (int index = 0; index < BUF_COUNT; index++) begin
      if (buffer_state[index] == BUFFER_FREE) return index;
    end
    return -1;
  endfunction

  initial begin
    arrival_valid = 1'b0;
    arrival = '0;
    driving = 1'b0;
    release_reset = 1'b0;
    forever begin
      next_cycle();
      if (requests.size() > 0) begin
        request_t planned;
        block_t block;
        int buffer;
        driving = 1'b1;
        planned = requests.pop_front();
        repeat (planned.gap) next_cycle();
        block = describe(planned);
        if (planned.has_buffer) begin
          buffer = free_buffer();
          while (buffer < 0) begin
            next_cycle();
            buffer = free_buffer();
          end
          block.ctx.buffer = BUF_ID_W'(buffer);
          block.completion.buffer = BUF_ID_W'(buffer);
          block.engine = blocks.size() % MAX_ENGINES;
          load_pattern(buffer, blocks.size(), block);
          buffer_state[buffer] = BUFFER_FILLED;
          buffer_block[buffer] = blocks.size();
          buffer_due[buffer] = planned.held ? NEVER : cycle + random_range(1, completion_delay_max);
        end
        if (planned.refused) expected_refusals++;
        block.ctx.arrival_time = now;
        blocks.push_back(block);
        arrival_valid = 1'b1;
        arrival = block.ctx;
        if (release_reset) begin
          rst_n = 1'b1;
          release_reset = 1'b0;
        end
        next_cycle();
        arrival_valid = 1'b0;
        arrival = random_ctx();

        // Clear the flag whether or not requests remain. The sequence can delete the queue in this
        // same cycle, and a flag left set would then never clear.
        driving = 1'b0;
      end
    end
  end

  // Random traffic on every stream
  function automatic void traffic(int count, int drop_pct, int raw_pct, int gap_max);
    for (int index = 0; index < count; index++) begin
      int stream;
      int kind;
      int gap;
      stream = random_range(0, STREAMS - 1);
      kind = random_range(0, 99);
      gap = random_range(0, gap_max);
      if (kind < drop_pct / 2) begin
        request(gap, stream, 1'b0, random_range(0, 1) != 0 ? DROP_NO_BUFFER : DROP_NO_BANK,
                END_COMPLETION, 1'b0, 1'b0, 1'b0);
      end else if (kind < drop_pct) begin
        random_flips();
        request(gap, stream, 1'b1, DROP_NONE, random_range(0, 1
                ) != 0 ? END_FILL_DROP : END_COMPLETION_DROP, random_range(0, 99) < raw_pct, 1'b0,
                1'b0);
      end else begin
        random_flips();
        request(gap, stream, 1'b1, DROP_NONE, END_COMPLETION, random_range(0, 99) < raw_pct, 1'b0,
                1'b0);
      end
    end
  endfunction

  task automatic drive_all();
    while (requests.size() > 0 || driving) next_cycle();
  endtask

  // Wait until every block is out, then compare the ring registers and event counts. One process
  // does this for every phase, which keeps the build small.
  string settle_name;
  bit    settle_pending;

  task automatic settle(string name);
    settle_name = name;
    settle_pending = 1'b1;
    while (settle_pending) next_cycle();
  endtask

  initial begin
    settle_pending = 1'b0;
    forever begin
      next_cycle();
      if (settle_pending) begin
        int start;
        bit busy;
        drive_all();
        start = cycle;
        busy  = 1'b1;
        while (busy) begin
          next_cycle();
          busy = current >= 0 || model_next < blocks.size() || software.size() > 0
                || bursts.size() > 0 || responses.size() > 0;
          for (int buffer = 0; buffer < BUF_COUNT; buffer++) begin
            if (buffer_state[buffer] == BUFFER_FILLED || buffer_state[buffer] == BUFFER_DONE)
              busy = 1'b1;
          end
          if (cycle - start > MAX_CYCLES / 4) begin
            fail($sformatf("%s: traffic did not drain", settle_name));
            $display("%0d passed, %0d failed", passed, failed);
            $fatal(1, "tb_dma: phase stuck");
          end
        end
        repeat (8) next_cycle();
        for (int stream = 0; stream < stream_slots; stream++) begin
          check(
              producer[stream] == model_producer[stream] && consumer[stream] == model_consumer[stream]
                  && ring_switch[stream] == model_switch[stream]
                  && old_producer[stream] == model_old_producer[stream]
                  && seen_reaches[stream] == model_reaches[stream],
              $sformatf(
              "%s: stream %0d ring registers p %0d c %0d s %0d o %0d r %0d, expected %0d %0d %0d %0d %0d",
              settle_name,
              stream,
              producer[stream],
              consumer[stream],
              ring_switch[stream],
              old_producer[stream],
              seen_reaches[stream],
              model_producer[stream],
              model_consumer[stream],
              model_switch[stream],
              model_old_producer[stream],
              model_reaches[stream]
              ));
        end
        check(seen_discards == expected_discards, $sformatf(
              "%s: %0d ring-full discards counted, expected %0d",
              settle_name,
              seen_discards,
              expected_discards
              ));
        check(seen_refusals == expected_refusals, $sformatf(
              "%s: %0d queue-full drops counted, expected %0d",
              settle_name,
              seen_refusals,
              expected_refusals
              ));
        check(
            seen_errors == expected_errors, $sformatf(
            "%s: %0d write errors counted, expected %0d", settle_name, seen_errors, expected_errors
            ));
        check(reach_order.size() == 0, $sformatf(
              "%s: %0d ring changes never reached", settle_name, reach_order.size()));
        check(records_seen == records_written, $sformatf(
              "%s: %0d record pulses for %0d records", settle_name, records_seen, records_written));
        check(memory_events.size() == 0, $sformatf(
              "%s: %0d memory events never seen", settle_name, memory_events.size()));
        $display(
            "[%0d] %s done: %0d records, %0d discards, %0d refusals, %0d errors, %0d ring changes reached, %0d memory events, %0d passed, %0d failed",
            cycle, settle_name, records_written, seen_discards, seen_refusals, seen_errors,
            seen_reaches.sum(), memory_events_seen, passed, failed);
        settle_pending = 1'b0;
      end
    end
  end

  // Cycles of one stream's arrival, consumer write, switch clear and reached pulse, with its index
  // and switch bit
  int          watch_stream;
  int          watch_arrival;
  int          watch_write;
  int          watch_clear;
  int          watch_reached;
  logic [15:0] watch_consumer[int];
  bit          watch_switch  [int];

  function automatic void watch(int stream);
    watch_stream  = stream;
    watch_arrival = -1;
    watch_write   = -1;
    watch_clear   = -1;
    watch_reached = -1;
    watch_consumer.delete();
    watch_switch.delete();
  endfunction

  always @(posedge clk) begin
    if (rst_n && watch_stream >= 0) begin
      if (arrival_valid && int'(arrival.stream) == watch_stream && watch_arrival < 0)
        watch_arrival = cycle;
      if (consumer_write[watch_stream] && watch_write < 0) watch_write = cycle;
      if (switch_clear[watch_stream] && watch_clear < 0) watch_clear = cycle;
      if (ring_reached[watch_stream] && watch_reached < 0) watch_reached = cycle;
      watch_consumer[cycle] = consumer[watch_stream];
      watch_switch[cycle]   = ring_switch[watch_stream];
    end
  end

  // Name a case after its action and where the action lies against the switch cycle
  function automatic string meeting_name(string action, int offset);
    return {action, offset < 0 ? "_before" : offset == 0 ? "_at" : "_after", "_ring_switch"};
  endfunction

  // Move the stream to a ring of another size and send a drop record that carries the change, with
  // a software write to the ring registers timed from the arrival
  task automatic send_meeting(int stream, string name, logic [15:0] value, bit clear, bit keep,
                              int delay);
    int slots;
    $display("[%0d] %s: start", cycle, name);
    check(!ring_switch[stream], $sformatf("%s: RING_SWITCH clear before the case", name));

    // Move the stream to a ring of another size
    slots = int'(configured[stream].slots) == 3 ? 4 : 3;
    configure(stream, slots, 64'h0000_0060_0000_0000 + AXI_ADDR_W'(slots) * 64'h0100_0000);

    // Arm the write and send the block
    watch(stream);
    meet_stream      = stream;
    meet_value       = value;
    meet_clear       = clear;
    meet_keep_switch = keep;
    meet_delay       = delay;
    request(0, stream, 1'b0, DROP_NO_BANK, END_COMPLETION, 1'b0, 1'b0, 1'b0, 1'b1);
    settle(name);
    watch_stream     = -1;
    meet_clear       = 1'b0;
    meet_keep_switch = 1'b0;
  endtask

  // Check the offset that the write reached and the switch of RING_SWITCH, and return the switch
  // cycle, or -1 where the switch was not seen
  function automatic int check_meeting(string name, string action, int action_cycle, int offset);
    int switch_cycle;
    switch_cycle = watch_reached;
    $display("[%0d] %s: arrival in cycle %0d, %s in cycle %0d, switch in cycle %0d (offset %0d)",
             cycle, name, watch_arrival, action, action_cycle, switch_cycle,
             action_cycle - switch_cycle);
    check(watch_arrival >= 0 && action_cycle >= 0 && switch_cycle >= 0, $sformatf(
          "%s: arrival %0d, %s %0d or switch %0d not seen",
          name,
          watch_arrival,
          action,
          action_cycle,
          switch_cycle
          ));
    check(action_cycle - switch_cycle == offset, $sformatf(
          "%s: %s %0d cycles after the switch, wanted %0d",
          name,
          action,
          action_cycle - switch_cycle,
          offset
          ));
    if (switch_cycle < 0) return -1;
    check(!watch_switch[switch_cycle] && watch_switch[switch_cycle+1], $sformatf(
          "%s: RING_SWITCH %0d in the switch cycle and %0d after it",
          name,
          watch_switch[switch_cycle],
          watch_switch[switch_cycle+1]
          ));
    return switch_cycle;
  endfunction

  // Clear RING_SWITCH for the next case
  task automatic end_meeting(int stream, string name);
    if (ring_switch[stream]) software_write(stream, 16'd0, 1'b1);
    check(!ring_switch[stream], $sformatf("%s: RING_SWITCH still set after its clear", name));
    $display("[%0d] %s: done, %0d passed, %0d failed", cycle, name, passed, failed);
  endtask

  // A consumer write one cycle before, in or one cycle after the cycle in which a drop record that
  // carries a ring change switches the stream's ring. The switch is taken as the cycle of the reached
  // pulse, which the ring state raises when it applies the switch. The delay from the arrival to the
  // pulse is measured beforehand on a change that keeps the ring.
  task automatic consumer_write_meets_switch(int stream, int offset, int delay);
    string        name;
    int           switch_cycle;
    logic  [15:0] previous;
    logic  [15:0] value;

    // Pick a value that the old ring accepts and that differs from the index and from 0
    name     = meeting_name("consumer_write", offset);
    previous = consumer[stream];
    value    = previous == 16'd1 ? 16'd2 : 16'd1;
    send_meeting(stream, name, value, 1'b0, 1'b0, delay + offset - 1);
    switch_cycle =
        check_meeting(name, $sformatf("consumer write of %0d", value), watch_write, offset);
    if (switch_cycle < 0) return;

    // Check the index around the switch
    $display(
        "[%0d] %s: consumer index %0d, %0d, %0d and RING_SWITCH %0d, %0d, %0d in cycles %0d to %0d",
        cycle, name, watch_consumer[switch_cycle], watch_consumer[switch_cycle+1],
        watch_consumer[switch_cycle+2], watch_switch[switch_cycle], watch_switch[switch_cycle+1],
        watch_switch[switch_cycle+2], switch_cycle, switch_cycle + 2);
    check(watch_consumer[switch_cycle] == (offset < 0 ? value : previous), $sformatf(
          "%s: consumer index %0d in the switch cycle, expected %0d",
          name,
          watch_consumer[switch_cycle],
          offset < 0 ? value : previous
          ));
    check(watch_consumer[switch_cycle+1] == 16'd0 && watch_consumer[switch_cycle+2] == 16'd0,
          $sformatf(
          "%s: consumer index %0d and %0d after the switch, expected 0",
          name,
          watch_consumer[switch_cycle+1],
          watch_consumer[switch_cycle+2]
          ));
    check(consumer[stream] == 16'd0, $sformatf(
          "%s: consumer index %0d at the end, expected 0", name, consumer[stream]));
    end_meeting(stream, name);
  endtask

  // A clear of RING_SWITCH one cycle before, in or one cycle after the switch cycle, timed as for
  // the consumer writes. The clear is the pulse on switch_clear_i that the register block sends
  // after the access phase. A clear in or before the switch cycle leaves the bit set, and one after
  // it clears the bit.
  task automatic switch_clear_meets_switch(int stream, int offset, int delay);
    string name;
    int    switch_cycle;
    bit    kept;

    name = meeting_name("switch_clear", offset);
    kept = offset <= 0;
    send_meeting(stream, name, '0, 1'b1, kept, delay + offset - 1);
    switch_cycle = check_meeting(name, "clear", watch_clear, offset);
    if (switch_cycle < 0) return;

    // Check the bit two cycles after the switch and at the end
    $display("[%0d] %s: RING_SWITCH %0d, %0d, %0d in cycles %0d to %0d, %0d at the end", cycle,
             name, watch_switch[switch_cycle], watch_switch[switch_cycle+1],
             watch_switch[switch_cycle+2], switch_cycle, switch_cycle + 2, ring_switch[stream]);
    check(watch_switch[switch_cycle+2] == kept, $sformatf(
          "%s: RING_SWITCH %0d two cycles after the switch, expected %0d",
          name,
          watch_switch[switch_cycle+2],
          kept
          ));
    check(ring_switch[stream] == kept, $sformatf(
          "%s: RING_SWITCH %0d at the end, expected %0d", name, ring_switch[stream], kept));
    end_meeting(stream, name);
  endtask

  task automatic software_write(int stream, logic [15:0] value, bit clear);
    software.push_back('{cycle, stream, value, clear, 1'b0});
    while (software.size() > 0) next_cycle();
    repeat (2) next_cycle();
  endtask

  task automatic configure(int stream, int slots, logic [AXI_ADDR_W-1:0] base);
    configured[stream].base   = base;
    configured[stream].slots  = 16'(slots);
    configured[stream].stride = 32'(STRIDE + 256 * (stream % 2));
  endtask

  task automatic knobs(int aw_stall, int w_stall, int delay, int errors, int completion_delay);
    aw_stall_pct = aw_stall;
    w_stall_pct = w_stall;
    response_delay_max = delay;
    error_pct = errors;
    completion_delay_max = completion_delay;
  endtask

  // Find the nth word that the output reads a given number of times in corrected mode
  function automatic int find_word(int reads, int nth);
    int seen;
    seen = 0;
    for (int word = 0; word < WORDS; word++) begin
      if (drain_reads(1'b0, word) == reads) begin
        if (seen == nth) return word;
        seen++;
      end
    end
    return -1;
  endfunction

  // Check the memory counts that the reference gives a block with planned flips
  function automatic void check_planned_counts(int id, int corrected, int uncorrectable,
                                               string what);
    memory_counts_t counts;
    counts = expected_memory(id);
    check(counts.corrected == STAT_W'(corrected) && counts.uncorrectable == STAT_W'(uncorrectable),
          $sformatf(
          "memory flips: counts %0d and %0d for the %s, expected %0d and %0d",
          counts.corrected,
          counts.uncorrectable,
          what,
          corrected,
          uncorrectable
          ));
  endfunction

  // Flipped words in corrected and raw blocks, drops, and a discard for a full ring
  task automatic memory_flips();
    int inner;
    int inner_next;
    int shared;
    int unread;
    int first;
    int discards;

    inner      = find_word(1, 0);
    inner_next = find_word(1, 1);
    shared     = find_word(2, 0);
    unread     = find_word(0, 0);
    $display(
        "[%0d] memory flips: words %0d and %0d read once, %0d twice, %0d never in corrected mode",
        cycle, inner, inner_next, shared, unread);
    check(inner >= 0 && inner_next >= 0 && shared >= 0 && unread >= 0,
          "memory flips: a word of every read count must exist");
    if (inner < 0 || inner_next < 0 || shared < 0 || unread < 0) return;

    // Decoded blocks on a ring that software follows
    first = blocks.size();
    service_max = 0;
    plan_flip(inner, 5, 5);
    plan_flip(inner_next, 130, 130);
    plan_flip(shared, 77, 77);
    plan_memory = 100;
    request(0, 0, 1'b1, DROP_NONE, END_COMPLETION, 1'b0, 1'b0, 1'b0);
    plan_flip(inner, 3, 77);
    plan_flip(inner_next, 9, 133);
    plan_flip(shared, 128, 136);
    plan_memory = 100;
    request(0, 0, 1'b1, DROP_NONE, END_COMPLETION, 1'b0, 1'b0, 1'b0);
    plan_flip(shared, 40, 40);
    plan_flip(unread, 0, 1);
    plan_flip(inner, 136, 136);
    plan_memory = 100;
    request(0, 0, 1'b1, DROP_NONE, END_COMPLETION, 1'b1, 1'b0, 1'b0);
    plan_memory = 0;
    request(0, 0, 1'b1, DROP_NONE, END_COMPLETION, 1'b0, 1'b0, 1'b0);

    // Drops keep zero counts and make no memory event
    plan_flip(inner, 5, 5);
    plan_flip(shared, 3, 77);
    plan_memory = 100;
    request(0, 0, 1'b1, DROP_NONE, END_FILL_DROP, 1'b0, 1'b0, 1'b0);
    plan_memory = 100;
    request(0, 0, 1'b1, DROP_NONE, END_COMPLETION_DROP, 1'b0, 1'b0, 1'b0);
    request(0, 0, 1'b0, DROP_NO_BANK, END_COMPLETION, 1'b0, 1'b0, 1'b0);
    settle("memory flips");
    $display("[%0d] memory flips: longest decoded block took %0d cycles without stalls", cycle,
             service_max);

    // Check the counts the reference gave the decoded blocks
    check_planned_counts(first, 104, 100, "single flips");
    check_planned_counts(first + 1, 100, 104, "double flips");
    check_planned_counts(first + 2, 102, 101, "raw block");
    for (int index = first; index < first + 7; index++) begin
      check(blocks[index].finished, $sformatf("memory flips: block %0d not finished", index));
    end

    // Leave the consumer behind so that the third block finds the three-slot ring full
    follow[0] = 1'b0;
    discards  = memory_discards_seen;
    request(0, 0, 1'b1, DROP_NONE, END_COMPLETION, 1'b0, 1'b0, 1'b0);
    request(0, 0, 1'b1, DROP_NONE, END_COMPLETION, 1'b0, 1'b0, 1'b0);
    plan_flip(inner, 5, 5);
    plan_flip(shared, 3, 77);
    plan_memory = 300;
    request(0, 0, 1'b1, DROP_NONE, END_COMPLETION, 1'b0, 1'b0, 1'b0);
    settle("memory event of a discard");
    check(memory_discards_seen == discards + 1, $sformatf(
          "memory flips: %0d memory events of discards, expected 1", memory_discards_seen - discards
          ));
    software_write(0, model_producer[0], 1'b0);
    follow[0] = 1'b1;
    $display("[%0d] memory flips: done, %0d passed, %0d failed", cycle, passed, failed);
  endtask

  // Reset, then restart with a block in the first cycle after it
  task automatic reset_and_restart(int block_count, string name);
    rst_n = 1'b0;
    stray_responses = 1'b1;
    reset_model();
    repeat (2) next_cycle();
    stray_responses = 1'b0;
    next_cycle();
    request(0, 0, 1'b1, DROP_NONE, END_COMPLETION, 1'b0, 1'b0, 1'b0);
    release_reset = 1'b1;
    traffic(block_count, 20, 20, 10);
    settle(name);
  endtask

  // Test sequence
  initial begin
    int block_count;
    int first;
    int arrivals;
    int arrival_cycle;
    int switch_delay;
    int stream;
    int seed;
    logic [AXI_ADDR_W-1:0] base;
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_dma: AXI_DATA_WIDTH %0d, geometry %0d x %0d, %0d streams, seed %0d",
             AXI_DATA_WIDTH, ROWS, COLS, STREAMS, seed);
    passed = 0;
    failed = 0;
    cycle = 0;
    meet_delay = -1;
    meet_clear = 1'b0;
    meet_keep_switch = 1'b0;
    watch_stream = -1;
    now = 64'h0123_4567_0000_0000;
    service_max = 0;
    seen_discards = 0;
    seen_refusals = 0;
    for (int stream = 0; stream < MAX_STREAMS; stream++) seen_reaches[stream] = 0;
    seen_errors = 0;
    records_seen = 0;
    early_completions = 0;
    paired_completions = 0;
    three_marks = 0;
    memory_events_seen = 0;
    memory_discards_seen = 0;
    plan_memory = -1;
    check(
        tb_word_code_pkg::COLUMNS[0] == 9'd7 && tb_word_code_pkg::COLUMNS[1] == 9'd11
              && tb_word_code_pkg::COLUMNS[2] == 9'd13 && tb_word_code_pkg::COLUMNS[3] == 9'd14
              && tb_word_code_pkg::COLUMNS[4] == 9'd19 && tb_word_code_pkg::COLUMNS[84] == 9'd31
              && tb_word_code_pkg::COLUMNS[85] == 9'd47 && tb_word_code_pkg::COLUMNS[86] == 9'd55,
        "code columns differ from the values the specification lists");
    rst_n = 1'b0;
    stray_responses = 1'b1;
    for (int index = 0; index < MAX_STREAMS; index++) begin
      configured[index] = '0;
      follow[index] = 1'b1;
    end
    reset_model();
    knobs(0, 0, 0, 0, 50);
    block_count = GEOMETRY == 0 ? 6 : 40;

    // Rings of several sizes, with bases off the 4 KB grid
    for (int index = 0; index < STREAMS; index++) begin
      base = 64'h0000_0040_0000_0000 + AXI_ADDR_W'(index) * 64'h0100_0000
          + AXI_ADDR_W'(index + 1) * 64'd256;
      configure(index, 3 + index, base);
    end
    repeat (3) next_cycle();
    stray_responses = 1'b0;
    repeat (2) next_cycle();
    rst_n = 1'b1;

    $display("[%0d] phase basic", cycle);
    knobs(10, 10, 16, 0, 50);
    traffic(block_count, 0, 0, 20);
    settle("basic");

    $display("[%0d] phase stall", cycle);
    knobs(50, 50, 256, 0, 400);
    service_max = 0;
    traffic(block_count, 30, 0, 2000);
    settle("stall");
    $display("[%0d] longest decoded block took %0d cycles", cycle, service_max);
    if (GEOMETRY == 0 && AXI_DATA_WIDTH == 128) begin
      check(service_max <= 5200, $sformatf("decoded block took %0d cycles", service_max));
    end

    $display("[%0d] phase errors", cycle);
    knobs(30, 30, 64, 25, 100);
    traffic(block_count, 20, 20, 50);
    settle("errors");

    $display("[%0d] phase raw", cycle);
    knobs(20, 40, 32, 0, 100);
    traffic(block_count, 10, 100, 50);
    settle("raw");

    $display("[%0d] phase memory flips", cycle);
    knobs(0, 0, 0, 0, 20);
    memory_flips();

    // Two blocks on the old ring, then six on a four-slot ring that nobody consumes
    $display("[%0d] phase ring switch and ring full", cycle);
    knobs(20, 20, 32, 0, 60);
    stream = 1 % STREAMS;
    follow[stream] = 1'b0;
    request(0, stream, 1'b1, DROP_NONE, END_COMPLETION, 1'b0, 1'b0, 1'b0);
    request(0, stream, 1'b1, DROP_NONE, END_COMPLETION, 1'b0, 1'b0, 1'b0);
    drive_all();
    configure(stream, 4, 64'h0000_0050_0000_0300);
    request(0, stream, 1'b0, DROP_NO_BUFFER, END_COMPLETION, 1'b0, 1'b0, 1'b0);
    for (int index = 0; index < 5; index++) begin
      request(0, stream, 1'b1, DROP_NONE, index == 4 ? END_FILL_DROP : END_COMPLETION, index == 2,
              1'b0, 1'b0);
    end
    settle("switch");
    software_write(stream, 16'd2, 1'b0);
    settle("consumer ignored while switched");
    software_write(stream, 16'd0, 1'b1);
    software_write(stream, 16'd4, 1'b0);
    settle("consumer past the ring ignored");
    software_write(stream, 16'd3, 1'b0);
    settle("consumer accepted");
    follow[stream] = 1'b1;
    traffic(block_count, 10, 10, 20);
    settle("after switch");

    // Consumer writes around a ring switch, timed from a change that keeps the ring
    $display("[%0d] phase consumer write meeting a ring switch", cycle);
    knobs(0, 0, 8, 0, 20);
    stream = 0;
    follow[stream] = 1'b0;
    watch(stream);
    request(0, stream, 1'b0, DROP_NO_BANK, END_COMPLETION, 1'b0, 1'b0, 1'b0, 1'b1);
    settle("ring change without a switch");
    watch_stream = -1;
    switch_delay = watch_reached - watch_arrival;
    $display("[%0d] reached pulse %0d cycles after the arrival", cycle, switch_delay);
    check(watch_arrival >= 0 && watch_reached >= 0 && switch_delay >= 2, $sformatf(
          "arrival %0d and reached pulse %0d give no usable delay", watch_arrival, watch_reached));
    for (int offset = -1; offset <= 1; offset++) begin
      consumer_write_meets_switch(stream, offset, switch_delay);
    end

    // Clears of RING_SWITCH around a ring switch, with the same timing
    $display("[%0d] phase RING_SWITCH clear meeting a ring switch", cycle);
    for (int offset = -1; offset <= 1; offset++) begin
      switch_clear_meets_switch(stream, offset, switch_delay);
    end

    // Bring the consumer index up to the producer before the traffic. The reference makes the
    // ring-full check when the previous record lands, ahead of the following consumer write, so a
    // consumer left behind on a small ring would count a discard that the DMA does not make.
    software_write(stream, model_producer[stream], 1'b0);
    follow[stream] = 1'b1;
    traffic(block_count, 10, 10, 20);
    settle("after consumer writes at a switch");

    // Complete the youngest of four blocks first, so that it waits with its buffer behind the
    // others, and then end the three older blocks in one cycle: a completion from each engine and a
    // drop at T + D0
    $display("[%0d] phase ready marks out of order and in one cycle", cycle);
    knobs(0, 0, 8, 0, 20);
    for (int round = 0; round < 3; round++) begin
      first = blocks.size();
      for (int index = 0; index < BUF_COUNT; index++) begin
        request(0, index % STREAMS, 1'b1, DROP_NONE, index == 2 ? END_FILL_DROP : END_COMPLETION,
                round == 1, 1'b1, 1'b0);
      end
      drive_all();
      repeat (20) next_cycle();
      for (int buffer = 0; buffer < BUF_COUNT; buffer++) begin
        buffer_due[buffer] = buffer_block[buffer] == first + BUF_COUNT - 1 ?
            cycle + 5 + 10 * round : cycle + 40;
      end
      settle($sformatf("ready marks, round %0d", round));
    end
    $display(
        "[%0d] %0d completions out of arrival order, %0d cycles with both completions, %0d with three ready marks",
        cycle, early_completions, paired_completions, three_marks);
    check(early_completions >= 3, $sformatf(
          "%0d completions out of arrival order, expected at least 3", early_completions));
    check(paired_completions >= 3, $sformatf(
          "%0d cycles with both completions, expected at least 3", paired_completions));
    check(three_marks >= 3, $sformatf(
          "%0d cycles with three ready marks, expected at least 3", three_marks));

    // Send pairs of drop records 2 to 49 cycles apart, so that the second arrives in the cycle in
    // which the first leaves the queue. Responses come without delay, so that the first record
    // leaves at the same distance from its arrival in every pair.
    $display("[%0d] phase arrival as the only record leaves", cycle);
    knobs(0, 0, 0, 0, 20);
    for (int gap = 0; gap < 48; gap++) begin
      request(0, gap % STREAMS, 1'b0, DROP_NO_BANK, END_COMPLETION, 1'b0, 1'b0, 1'b0);
      request(gap, gap % STREAMS, 1'b0, DROP_NO_BANK, END_COMPLETION, 1'b0, 1'b0, 1'b0);
      settle($sformatf("arrival as the only record leaves, gap %0d", gap));
    end
    $display("[%0d] %0d arrivals in the cycle in which the only record left", cycle,
             arrivals_at_pop);
    check(arrivals_at_pop > 0, "no arrival in the cycle in which the only record left");

    // Hold every buffer's completion so that the drops pile up behind them
    $display("[%0d] phase queue full", cycle);
    knobs(0, 0, 8, 0, 20);
    for (int index = 0; index < BUF_COUNT; index++) begin
      request(0, index % STREAMS, 1'b1, DROP_NONE, END_COMPLETION, 1'b0, 1'b1, 1'b0);
    end
    for (int index = 0; index < 13; index++) begin
      request(0, index % STREAMS, 1'b0, DROP_NO_BANK, END_COMPLETION, 1'b0, 1'b0, index == 12);
    end
    drive_all();
    repeat (20) next_cycle();
    for (int buffer = 0; buffer < BUF_COUNT; buffer++) buffer_due[buffer] = cycle + 10 * buffer;
    settle("queue full");

    // Reset with blocks in flight, and a block in the first cycle after it
    $display("[%0d] phase reset", cycle);
    knobs(30, 30, 64, 10, 50);
    traffic(block_count, 20, 20, 10);
    repeat (GEOMETRY == 0 ? 3000 : 600) next_cycle();
    requests.delete();
    drive_all();
    reset_and_restart(block_count, "reset");

    // Cut the traffic in the cycle after a block arrives, and reset at once
    $display("[%0d] phase reset after an arrival", cycle);
    knobs(30, 30, 64, 10, 50);
    arrivals = arrived_count + block_count / 2;
    traffic(block_count, 20, 20, 10);
    while (arrived_count < arrivals) next_cycle();
    arrival_cycle = cycle;
    requests.delete();
    drive_all();
    check(cycle - arrival_cycle <= 1, $sformatf(
          "reset %0d cycles after block %0d arrived", cycle - arrival_cycle, arrivals - 1));
    reset_and_restart(block_count, "reset after an arrival");

    // Check that every release was seen and that stray responses were offered
    $display(
        "[%0d] b_ready checked in %0d first cycles after reset, %0d stray responses refused in reset",
        cycle, first_cycles, stray_offered);
    check(first_cycles == 3, $sformatf("%0d releases from reset seen, expected 3", first_cycles));
    check(stray_offered > 0, "no stray response offered in reset");

    $display("[%0d] policy and confidence bytes checked in %0d decoded and %0d dropped records",
             cycle, settings_checked[0], settings_checked[1]);
    check(settings_checked[0] > 0 && settings_checked[1] > 0,
          "policy and confidence bytes checked in both decoded and dropped records");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_dma: FAILED");
    $finish;
  end

  // Ready mark cover points
  c_two_completions_one_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) completion_valid == '1);
  c_three_ready_marks_one_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) completion_valid == '1 && fill_drop);
  c_arrival_as_only_record_leaves :
  cover property (@(posedge clk) disable iff (!rst_n) arrival_at_pop);
  c_completion_ahead_of_older_block :
  cover property (@(posedge clk) disable iff (!rst_n) completion_valid != '0 && completion_early);

endmodule

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on BLKSEQ */

// Output DMA arrival queue

module dnd_dma_queue #(
    parameter dnd_pkg::build_t BUILD = dnd_pkg::BUILD_DEFAULT,
    parameter type block_ctx_t = dnd_pkg::block_ctx_t,
    parameter type completion_t = dnd_pkg::completion_t
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Blocks and their completions
    input  logic                                   arrival_valid_i,
    // The bank is not kept
    /* verilator lint_off UNUSEDSIGNAL */
    input  block_ctx_t                             arrival_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Decode-completes of each engine, in any order. A one-engine build leaves entry 1 unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [dnd_pkg::MAX_ENGINES-1:0] completion_valid_i,
    input  completion_t [dnd_pkg::MAX_ENGINES-1:0] completion_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   fill_drop_i,
    input  logic        [   dnd_pkg::BUF_ID_W-1:0] fill_buffer_i,
    // Oldest block, valid once it can be served
    output logic                                   head_valid_o,
    output block_ctx_t                             head_o,
    output completion_t                            head_completion_o,
    output logic                                   head_fill_dropped_o,
    input  logic                                   pop_i,
    input  logic                                   release_i,
    input  logic        [   dnd_pkg::BUF_ID_W-1:0] release_buffer_i,
    output logic                                   overflow_o,
    output logic                                   drop_room_o
);

  import dnd_pkg::*;

  localparam int unsigned ENGINES = BUILD.engines;
  localparam int unsigned DROP_SLOTS = 12;
  localparam int unsigned DEPTH = BUF_COUNT + DROP_SLOTS;
  localparam int unsigned POINTER_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam logic [POINTER_W-1:0] LAST = POINTER_W'(DEPTH - 1);

  // Only the fields that the record and the ring need are kept
  typedef struct packed {
    logic [HEADER_W-1:0] header;
    logic [STREAM_W-1:0] stream;
    time_t               arrival_time;
    logic [BUF_ID_W-1:0] buffer;
    logic                raw_mode;
    logic [PASS_W-1:0]   passes;
    ring_cfg_t           ring;
    logic                ring_change;
    logic                ring_epoch;
    logic                multi_header;
    drop_reason_e        drop_reason;
  } entry_t;

  // Settings that only the record reads, kept apart so that each array stays within the flop limit
  typedef struct packed {
    erasure_policy_e [MAX_PASSES-1:0] policy;
    confidence_cfg_t                  confidence;
  } settings_t;

  typedef struct packed {
    entry_t    entry;
    settings_t settings;
  } head_t;

  // Coverage skips this function, which runs only at elaboration
  // verilator coverage_off
  function automatic bitmap_t low_mask(int unsigned width);
    bitmap_t mask;
    for (int index = 0; index < MAX_DIM; index++) begin
      mask[index] = index < int'(width);
    end
    return mask;
  endfunction
  // verilator coverage_on

  localparam bitmap_t ROW_MASK = low_mask(BUILD.rows);
  localparam bitmap_t COL_MASK = low_mask(BUILD.cols);

  entry_t                                       entries_q       [    DEPTH];
  settings_t                                    settings_q      [    DEPTH];
  logic        [  POINTER_W-1:0]                write_q;
  logic        [  POINTER_W-1:0]                read_q;
  logic        [    LEVEL_W-1:0]                level_q;
  logic        [    LEVEL_W-1:0]                drop_level_q;
  head_t                                        arrival;
  head_t                                        head_q;
  logic        [  POINTER_W-1:0]                read_following;
  logic                                         arrival_is_drop;
  logic                                         head_is_drop;
  logic                                         push;
  logic                                         drop_room_q;
  logic                                         drop_room_next;
  completion_t                                  completions_q   [BUF_COUNT];
  completion_t [MAX_ENGINES-1:0]                completion_kept;
  logic        [MAX_ENGINES-1:0][BUF_COUNT-1:0] completes;
  logic        [  BUF_COUNT-1:0]                done_q;
  logic        [  BUF_COUNT-1:0]                fill_dropped_q;

  // Admit every buffered block and drops while they have room
  // The room for a drop is settled in the cycle of the block's first beat, one cycle before it
  // arrives here, so that the ingest knows then whether the block gets a record. A drop record
  // that leaves in that cycle still counts as waiting.
  assign arrival_is_drop = arrival_i.drop_reason != DROP_NONE;
  assign drop_room_next = drop_level_q + LEVEL_W'(push && arrival_is_drop) < LEVEL_W'(DROP_SLOTS);
  assign drop_room_o = drop_room_next;
  assign push = arrival_valid_i && (!arrival_is_drop || drop_room_q);
  assign overflow_o = arrival_valid_i && arrival_is_drop && !drop_room_q;

  always_comb begin
    arrival.entry.header       = arrival_i.header;
    arrival.entry.stream       = arrival_i.stream;
    arrival.entry.arrival_time = arrival_i.arrival_time;
    arrival.entry.buffer       = arrival_i.buffer;
    arrival.entry.raw_mode     = arrival_i.raw_mode;
    arrival.entry.passes       = arrival_i.passes;
    arrival.entry.ring         = arrival_i.ring;
    arrival.entry.ring_change  = arrival_i.ring_change;
    arrival.entry.ring_epoch   = arrival_i.ring_epoch;
    arrival.entry.multi_header = arrival_i.multi_header;
    arrival.entry.drop_reason  = arrival_i.drop_reason;
    arrival.settings           = '{policy: arrival_i.policy, confidence: arrival_i.confidence};
  end

  // Store the entry
  always_ff @(posedge clk_i) begin
    if (push) begin
      entries_q[write_q]  <= arrival.entry;
      settings_q[write_q] <= arrival.settings;
    end
  end

  // Advance pointers and levels
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q      <= '0;
      read_q       <= '0;
      level_q      <= '0;
      drop_level_q <= '0;
      drop_room_q  <= 1'b1;
    end else begin
      drop_room_q <= drop_room_next;
      if (push) begin
        write_q <= write_q == LAST ? '0 : write_q + 1'b1;
      end
      if (pop_i) begin
        read_q <= read_q == LAST ? '0 : read_q + 1'b1;
      end
      level_q <= level_q + LEVEL_W'(push) - LEVEL_W'(pop_i);
      drop_level_q <= drop_level_q + LEVEL_W'(push && arrival_is_drop)
          - LEVEL_W'(pop_i && head_is_drop);
    end
  end

  // Keep the completion of each buffer
  // Up to three ready marks arrive in one cycle, one from each engine and a drop at T + D0, and
  // each names a buffer of its own, so every buffer takes at most one of them.
  for (genvar engine = 0; engine < MAX_ENGINES; engine++) begin : g_engine
    always_comb begin
      completion_kept[engine]            = completion_i[engine];
      completion_kept[engine].row_failed = completion_i[engine].row_failed & ROW_MASK;
      completion_kept[engine].col_failed = completion_i[engine].col_failed & COL_MASK;
    end

    for (genvar buffer = 0; buffer < BUF_COUNT; buffer++) begin : g_buffer
      if (engine < ENGINES) begin : g_built
        assign completes[engine][buffer] = completion_valid_i[engine]
            && completion_i[engine].buffer == BUF_ID_W'(buffer);
      end else begin : g_absent
        assign completes[engine][buffer] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int buffer = 0; buffer < BUF_COUNT; buffer++) begin
      for (int engine = 0; engine < MAX_ENGINES; engine++) begin
        if (completes[engine][buffer]) begin
          completions_q[buffer] <= completion_kept[engine];
        end
      end
    end
  end

  for (genvar buffer = 0; buffer < BUF_COUNT; buffer++) begin : g_buffer
    logic completed;
    logic completed_dropped;
    logic drops;
    logic releases;

    always_comb begin
      completed = 1'b0;
      completed_dropped = 1'b0;
      for (int engine = 0; engine < MAX_ENGINES; engine++) begin
        completed |= completes[engine][buffer];
        completed_dropped |= completes[engine][buffer] && completion_i[engine].dropped;
      end
    end

    assign drops = fill_drop_i && fill_buffer_i == BUF_ID_W'(buffer);
    assign releases = release_i && release_buffer_i == BUF_ID_W'(buffer);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        done_q[buffer]         <= 1'b0;
        fill_dropped_q[buffer] <= 1'b0;
      end else if (completed || drops) begin
        done_q[buffer]         <= 1'b1;
        fill_dropped_q[buffer] <= drops || completed_dropped;
      end else if (releases) begin
        done_q[buffer] <= 1'b0;
      end
    end
  end

  // Register the head entry
  // The copy tracks entries_q[read_q] and settings_q[read_q] through pops and through a push into the
  // head slot. The DMA selects the ring and computes the next slot from the head, which keeps the array
  // mux out of it.
  assign read_following = read_q == LAST ? '0 : read_q + 1'b1;

  always_ff @(posedge clk_i) begin
    if (pop_i && push && write_q == read_following) begin
      head_q <= arrival;
    end else if (pop_i) begin
      head_q.entry    <= entries_q[read_following];
      head_q.settings <= settings_q[read_following];
    end else if (push && write_q == read_q) begin
      head_q <= arrival;
    end
  end

  // Present the head
  assign head_is_drop = head_q.entry.drop_reason != DROP_NONE;
  assign head_valid_o = level_q != '0 && (head_is_drop || done_q[head_q.entry.buffer]);
  assign head_completion_o = completions_q[head_q.entry.buffer];
  assign head_fill_dropped_o = fill_dropped_q[head_q.entry.buffer];

  always_comb begin
    head_o              = '0;
    head_o.header       = head_q.entry.header;
    head_o.stream       = head_q.entry.stream;
    head_o.arrival_time = head_q.entry.arrival_time;
    head_o.buffer       = head_q.entry.buffer;
    head_o.raw_mode     = head_q.entry.raw_mode;
    head_o.passes       = head_q.entry.passes;
    head_o.policy       = head_q.settings.policy;
    head_o.confidence   = head_q.settings.confidence;
    head_o.ring         = head_q.entry.ring;
    head_o.ring_change  = head_q.entry.ring_change;
    head_o.ring_epoch   = head_q.entry.ring_epoch;
    head_o.multi_header = head_q.entry.multi_header;
    head_o.drop_reason  = head_q.entry.drop_reason;
  end

`ifndef SYNTHESIS
  logic [BUF_COUNT-1:0] owned_q;
  logic [  LEVEL_W-1:0] waiting_q;

  // Count the drop records of the cycle before, including one that arrived or left in it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= drop_level_q + LEVEL_W'(push && arrival_is_drop);
    end
  end

  // Track which buffers have an entry in service
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else begin
      for (int buffer = 0; buffer < BUF_COUNT; buffer++) begin
        if (push && !arrival_is_drop && arrival_i.buffer == BUF_ID_W'(buffer)) begin
          owned_q[buffer] <= 1'b1;
        end else if (release_i && release_buffer_i == BUF_ID_W'(buffer)) begin
          owned_q[buffer] <= 1'b0;
        end
      end
    end
  end

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> int'(level_q) < DEPTH);
  a_drops_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(drop_level_q) <= DROP_SLOTS);
  a_buffers_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(level_q) - int'(drop_level_q) <= BUF_COUNT);
  a_pop_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o);
  a_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arrival_valid_i && !arrival_is_drop |-> !owned_q[arrival_i.buffer]);
  a_fill_drop_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_drop_i |-> owned_q[fill_buffer_i] && !done_q[fill_buffer_i]);
  a_release_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_i |-> done_q[release_buffer_i] && owned_q[release_buffer_i]);
  a_head_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      level_q != '0 |-> head_q.entry == entries_q[read_q] && head_q.settings == settings_q[read_q]);
  a_arrival_has_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arrival_valid_i |-> arrival_i.ring.slots != '0 && int'(arrival_i.stream) < BUILD.streams);

  // Each ready mark names a buffer in service that has not completed, and no two name one buffer
  for (genvar engine = 0; engine < MAX_ENGINES; engine++) begin : g_mark_check
    if (engine < ENGINES) begin : g_built
      a_completion_owned :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          completion_valid_i[engine] |-> owned_q[completion_i[engine].buffer]
              && !done_q[completion_i[engine].buffer]);
      a_one_end_per_buffer :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(completion_valid_i[engine] && fill_drop_i
              && completion_i[engine].buffer == fill_buffer_i));
    end
  end

  if (ENGINES > 1) begin : g_two_engines
    a_completions_apart :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        completion_valid_i[0] && completion_valid_i[1]
        |-> completion_i[0].buffer != completion_i[1].buffer);
  end

  // Every mark is kept until its buffer is released
  for (genvar buffer = 0; buffer < BUF_COUNT; buffer++) begin : g_done_check
    a_mark_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_buffer[buffer].completed || g_buffer[buffer].drops |=> done_q[buffer]);
  end
`endif

`ifndef SYNTHESIS
  // Admission, one outcome per arrival
  a_admit_or_refuse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arrival_valid_i |-> push != overflow_o);
  a_nothing_unasked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !arrival_valid_i |-> !push && !overflow_o);
  a_refuse_drop_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) overflow_o |-> arrival_is_drop);
  a_refuse_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      overflow_o == (arrival_valid_i && arrival_is_drop && int'(waiting_q) >= DROP_SLOTS));
  a_drop_room_real :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drop_room_q |-> int'(drop_level_q) < DROP_SLOTS);

  // Pointers agree with the level
  a_pointers_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(write_q) == (int'(read_q) + int'(level_q) >= DEPTH ?
          int'(read_q) + int'(level_q) - DEPTH : int'(read_q) + int'(level_q)));
  a_level_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(level_q) <= DEPTH);
`endif

endmodule

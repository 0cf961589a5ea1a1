// Event record accounting proof harness

module dnd_formal_queue (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic                                            arrival_valid_i,
    input dnd_pkg::block_ctx_t                             arrival_i,
    input logic                 [dnd_pkg::MAX_ENGINES-1:0] completion_valid_i,
    input dnd_pkg::completion_t [dnd_pkg::MAX_ENGINES-1:0] completion_i,
    input logic                                            fill_drop_i,
    input logic                 [   dnd_pkg::BUF_ID_W-1:0] fill_buffer_i,
    input logic                                            pop_i,
    input logic                                            pick_i
);

  import dnd_pkg::*;

  localparam int unsigned DEPTH = 16;
  localparam int unsigned DROP_SLOTS = 12;

  logic                                       head_valid;
  block_ctx_t                                 head;
  completion_t                                head_completion;
  logic                                       head_fill_dropped;
  logic                                       overflow;
  logic                                       push;
  logic         [          4:0]               level;
  logic         [          4:0]               drop_level;
  logic         [          3:0]               read_pointer;
  logic         [          3:0]               write_pointer;
  logic         [BUF_COUNT-1:0]               done;
  logic         [BUF_COUNT-1:0]               fill_dropped;
  completion_t  [BUF_COUNT-1:0]               completions;
  block_ctx_t   [    DEPTH-1:0]               entry;
  drop_reason_e [    DEPTH-1:0]               entry_reason;
  logic         [    DEPTH-1:0][BUF_ID_W-1:0] entry_buffer;

  dnd_formal_queue_dut u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .arrival_valid_i    (arrival_valid_i),
      .arrival_i          (arrival_i),
      .completion_valid_i (completion_valid_i),
      .completion_i       (completion_i),
      .fill_drop_i        (fill_drop_i),
      .fill_buffer_i      (fill_buffer_i),
      .pop_i              (pop_i),
      .head_valid_o       (head_valid),
      .head_o             (head),
      .head_completion_o  (head_completion),
      .head_fill_dropped_o(head_fill_dropped),
      .overflow_o         (overflow),
      .push_o             (push),
      .level_o            (level),
      .drop_level_o       (drop_level),
      .read_o             (read_pointer),
      .write_o            (write_pointer),
      .done_o             (done),
      .fill_dropped_o     (fill_dropped),
      .completions_o      (completions),
      .entry_o            (entry)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Track buffer owners as the pool does
  logic [BUF_COUNT-1:0] owned_q;
  logic                 arrival_buffered;
  logic                 release_now;

  assign arrival_buffered = arrival_i.drop_reason == DROP_NONE;
  assign release_now      = pop_i && head.drop_reason == DROP_NONE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else begin
      for (int buffer = 0; buffer < BUF_COUNT; buffer++) begin
        if (push && arrival_buffered && arrival_i.buffer == BUF_ID_W'(buffer)) begin
          owned_q[buffer] <= 1'b1;
        end else if (release_now && head.buffer == BUF_ID_W'(buffer)) begin
          owned_q[buffer] <= 1'b0;
        end
      end
    end
  end

  // Constrain the neighbours
  // A buffer is handed out only when free and is freed only after its drain, so a buffered arrival
  // never names a buffer that still has an entry. Each buffered block completes on one engine or is
  // dropped once, in any order, and the three ready marks of a cycle name three buffers. The DMA
  // pops only a valid head, because it holds the head from idle to finish.
  always_comb begin
    if (rst_ni) begin
      if (arrival_valid_i && arrival_buffered) assume (!owned_q[arrival_i.buffer]);
      for (int engine = 0; engine < MAX_ENGINES; engine++) begin
        if (completion_valid_i[engine]) begin
          assume (owned_q[completion_i[engine].buffer] && !done[completion_i[engine].buffer]);
        end
        if (completion_valid_i[engine] && fill_drop_i) begin
          assume (completion_i[engine].buffer != fill_buffer_i);
        end
      end
      if (completion_valid_i[0] && completion_valid_i[1]) begin
        assume (completion_i[0].buffer != completion_i[1].buffer);
      end
      if (fill_drop_i) assume (owned_q[fill_buffer_i] && !done[fill_buffer_i]);
      if (pop_i) assume (head_valid);
    end
  end

  // Record every ready mark until its buffer is released
  logic [BUF_COUNT-1:0] marked_q;
  logic [BUF_COUNT-1:0] mark_now;

  always_comb begin
    mark_now = '0;
    for (int buffer = 0; buffer < BUF_COUNT; buffer++) begin
      mark_now[buffer] = fill_drop_i && fill_buffer_i == BUF_ID_W'(buffer);
      for (int engine = 0; engine < MAX_ENGINES; engine++) begin
        mark_now[buffer] |= completion_valid_i[engine]
            && completion_i[engine].buffer == BUF_ID_W'(buffer);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_q <= '0;
    end else begin
      for (int buffer = 0; buffer < BUF_COUNT; buffer++) begin
        if (mark_now[buffer]) begin
          marked_q[buffer] <= 1'b1;
        end else if (release_now && head.buffer == BUF_ID_W'(buffer)) begin
          marked_q[buffer] <= 1'b0;
        end
      end
    end
  end

  // Shadow the kind and the whole completion of each buffer's ready mark
  // The queue keeps only the rows and columns of the build in the failure bitmaps.
  localparam bitmap_t ROW_MASK = {{(MAX_DIM - BUILD_SMALL.rows) {1'b0}}, {BUILD_SMALL.rows{1'b1}}};
  localparam bitmap_t COL_MASK = {{(MAX_DIM - BUILD_SMALL.cols) {1'b0}}, {BUILD_SMALL.cols{1'b1}}};

  logic        [BUF_COUNT-1:0] mark_dropped_q;
  logic        [BUF_COUNT-1:0] mark_engine_q;
  completion_t [BUF_COUNT-1:0] mark_completion_q;

  always_ff @(posedge clk_i) begin
    for (int buffer = 0; buffer < BUF_COUNT; buffer++) begin
      if (fill_drop_i && fill_buffer_i == BUF_ID_W'(buffer)) begin
        mark_dropped_q[buffer] <= 1'b1;
        mark_engine_q[buffer]  <= 1'b0;
      end
      for (int engine = 0; engine < MAX_ENGINES; engine++) begin
        if (completion_valid_i[engine] && completion_i[engine].buffer == BUF_ID_W'(buffer)) begin
          mark_dropped_q[buffer]               <= completion_i[engine].dropped;
          mark_engine_q[buffer]                <= 1'b1;
          mark_completion_q[buffer]            <= completion_i[engine];
          mark_completion_q[buffer].row_failed <= completion_i[engine].row_failed & ROW_MASK;
          mark_completion_q[buffer].col_failed <= completion_i[engine].col_failed & COL_MASK;
        end
      end
    end
  end

  // Split out the fields that decide ownership
  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
    assign entry_reason[slot] = entry[slot].drop_reason;
    assign entry_buffer[slot] = entry[slot].buffer;
  end

  // Drop records waiting in the cycle before, counting one that arrived and not one that left
  logic [4:0] waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= drop_level + 5'(push && !arrival_buffered);
    end
  end

  // Count what is held and where each owned buffer sits
  logic [5:0] shadow_level_q;
  logic [BUF_COUNT-1:0][3:0] slot_of_q;
  logic [2:0] owned_count;
  logic [DEPTH-1:0] held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_level_q <= '0;
      slot_of_q      <= '0;
    end else begin
      shadow_level_q <= shadow_level_q + 6'(push) - 6'(pop_i);
      if (push && arrival_buffered) begin
        slot_of_q[arrival_i.buffer] <= write_pointer;
      end
    end
  end

  always_comb begin
    owned_count = '0;
    for (int buffer = 0; buffer < BUF_COUNT; buffer++) begin
      owned_count = owned_count + 3'(owned_q[buffer]);
    end
  end

  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_held
    assign held[slot] = 5'(4'(4'(slot) - read_pointer)) < level;
  end

  // Follow one chosen block through the queue
  logic             tracking_q;
  logic             chosen_q;
  logic       [4:0] ahead_q;
  block_ctx_t       expected_q;
  block_ctx_t       arrival_kept;
  logic             pick;

  always_comb begin
    arrival_kept              = '0;
    arrival_kept.header       = arrival_i.header;
    arrival_kept.stream       = arrival_i.stream;
    arrival_kept.arrival_time = arrival_i.arrival_time;
    arrival_kept.buffer       = arrival_i.buffer;
    arrival_kept.raw_mode     = arrival_i.raw_mode;
    arrival_kept.passes       = arrival_i.passes;
    arrival_kept.policy       = arrival_i.policy;
    arrival_kept.confidence   = arrival_i.confidence;
    arrival_kept.ring         = arrival_i.ring;
    arrival_kept.ring_change  = arrival_i.ring_change;
    arrival_kept.ring_epoch   = arrival_i.ring_epoch;
    arrival_kept.multi_header = arrival_i.multi_header;
    arrival_kept.drop_reason  = arrival_i.drop_reason;
  end

  logic [3:0] chosen_slot;

  assign pick = push && pick_i && !chosen_q;
  assign chosen_slot = 4'(read_pointer + 4'(ahead_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      chosen_q   <= 1'b0;
      ahead_q    <= '0;
      expected_q <= '0;
    end else if (pick) begin
      tracking_q <= 1'b1;
      chosen_q   <= 1'b1;
      ahead_q    <= level - 5'(pop_i);
      expected_q <= arrival_kept;
    end else if (tracking_q && pop_i) begin
      if (ahead_q == '0) begin
        tracking_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // Queue or refuse every arrival, never both
      a_admit_or_refuse :
      assert (push == (arrival_valid_i && !overflow) && (!overflow || arrival_valid_i));
      a_refuse_when_full :
      assert (overflow == (arrival_valid_i && !arrival_buffered && waiting_q >= 5'(DROP_SLOTS)));
      a_waiting_covers_level : assert (drop_level <= waiting_q);

      // Never overwrite a held entry
      a_push_room : assert (!push || level < 5'(DEPTH));
      a_level : assert (6'(level) == shadow_level_q);
      a_pointers : assert (write_pointer == 4'(read_pointer + 4'(level)));
      a_buffered_held : assert (level == drop_level + 5'(owned_count));
      a_drops_bounded : assert (drop_level <= 5'(DROP_SLOTS));
      a_head_copy : assert (level == '0 || head == entry[read_pointer]);

      // Deliver the chosen block once, in order and unchanged
      if (tracking_q) begin
        a_chosen_held : assert (ahead_q < level && entry[chosen_slot] == expected_q);
        a_chosen_head : assert (ahead_q != '0 || head == expected_q);
      end

      // Keep every ready mark, and serve the head once it is marked or a drop record, so a block
      // that completes before an older one waits with its buffer
      a_marks_kept : assert (done == marked_q);
      a_head_ready :
      assert (head_valid == (level != '0 && (head.drop_reason != DROP_NONE
          || marked_q[head.buffer])));
      a_head_completion :
      assert (!head_valid || head.drop_reason != DROP_NONE
          || (head_fill_dropped == mark_dropped_q[head.buffer] && (!mark_engine_q[head.buffer]
              || head_completion == mark_completion_q[head.buffer])));

    end
  end

  // Keep one entry per owned buffer
  for (genvar buffer = 0; buffer < BUF_COUNT; buffer++) begin : g_buffer
    always @(posedge clk_i) begin
      if (rst_ni) begin
        a_owned_entry :
        assert (!owned_q[buffer] || (held[slot_of_q[buffer]]
            && entry_reason[slot_of_q[buffer]] == DROP_NONE
            && entry_buffer[slot_of_q[buffer]] == BUF_ID_W'(buffer)));
        a_done_owned : assert (!done[buffer] || owned_q[buffer]);

        // Give each marked buffer the kind and completion of its own mark
        if (marked_q[buffer]) begin
          a_mark_stored :
          assert (fill_dropped[buffer] == mark_dropped_q[buffer]
              && (!mark_engine_q[buffer] || completions[buffer] == mark_completion_q[buffer]));
        end
      end
    end
  end

  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot_check
    always @(posedge clk_i) begin
      if (rst_ni && held[slot] && entry_reason[slot] == DROP_NONE) begin
        a_entry_owned :
        assert (owned_q[entry_buffer[slot]] && slot_of_q[entry_buffer[slot]] == 4'(slot));
      end
    end
  end

endmodule

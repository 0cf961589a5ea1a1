// Ingest row framing

module dnd_ingest_framer #(
    parameter dnd_pkg::build_t BUILD = dnd_pkg::BUILD_DEFAULT,
    parameter type placed_byte_t = dnd_ingest_pkg::placed_byte_t,
    parameter type row_end_t = dnd_ingest_pkg::row_end_t,
    parameter type reliability_t = dnd_ingest_pkg::reliability_t,
    parameter type rank_t = dnd_ingest_pkg::rank_t
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Beat as it arrives
    input  logic                               beat_valid_i,
    input  logic         [ dnd_pkg::SYM_W-1:0] beat_data_i,
    input  logic                               beat_erasure_i,
    input  reliability_t                       beat_reliability_i,
    input  logic                               beat_mark_i,
    input  logic                               beat_last_i,
    input  logic                               beat_first_i,
    input  logic                               beat_store_i,
    input  logic         [dnd_pkg::BANK_W-1:0] beat_bank_i,
    // Placed bytes and row ends, two cycles later
    output logic                               placed_valid_o,
    output placed_byte_t                       placed_o,
    output logic                               before_valid_o,
    output row_end_t                           before_o,
    output logic                               after_valid_o,
    output row_end_t                           after_o,
    output logic                               over_length_o,
    output logic         [dnd_pkg::BANK_W-1:0] over_length_bank_o,
    output logic                               over_length_event_o
);

  localparam int unsigned ROWS = BUILD.rows;
  localparam int unsigned COLS = BUILD.cols;
  localparam int unsigned HALF = COLS / 2;
  localparam int unsigned ACCEPT = dnd_pkg::mark_accept_distance(BUILD);
  localparam int unsigned INDEX_W = dnd_pkg::INDEX_W;
  localparam int unsigned COUNT_W = dnd_ingest_pkg::COUNT_ROW_W;
  localparam int unsigned CALC_W = INDEX_W + 2;
  localparam int unsigned SPAN_W = $clog2(ACCEPT + 1);
  localparam int unsigned PHASE_W = $clog2(COLS);
  localparam int unsigned ROUNDS_W = INDEX_W;
  localparam logic [ROUNDS_W-1:0] ROUNDS_MAX = '1;
  localparam int unsigned GRID_SLACK = 2;
  localparam int unsigned BLOCK_BEATS = ROWS * COLS;
  localparam int unsigned BEATS_W = $clog2(BLOCK_BEATS);

  typedef struct packed {
    logic [SPAN_W-1:0]   span;
    logic [PHASE_W-1:0]  phase;
    logic [ROUNDS_W-1:0] rounds;
  } distance_t;

  // One byte past a mark: distance 1, rounding phase (1 + HALF) mod COLS
  localparam distance_t DISTANCE_ONE = '{
      span: SPAN_W'(1),
      phase: PHASE_W'(HALF + 1),
      rounds: '0
  };

  // Distance from the mark before the accepted one, where only its row grid matters
  typedef struct packed {
    logic [PHASE_W-1:0]  phase;
    logic [ROUNDS_W-1:0] rounds;
  } grid_t;

  // Step the phase and rounds by one byte; rounds counts round-half-up of span / COLS
  function automatic grid_t step_grid(logic [PHASE_W-1:0] phase, logic [ROUNDS_W-1:0] rounds);
    grid_t result;
    if (phase == PHASE_W'(COLS - 1)) begin
      result.phase  = '0;
      result.rounds = rounds == ROUNDS_MAX ? rounds : rounds + 1'b1;
    end else begin
      result.phase  = phase + 1'b1;
      result.rounds = rounds;
    end
    return result;
  endfunction

  function automatic distance_t step(distance_t value);
    distance_t result;
    grid_t     grid;
    grid          = step_grid(value.phase, value.rounds);
    result.span   = value.span == SPAN_W'(ACCEPT) ? value.span : value.span + 1'b1;
    result.phase  = grid.phase;
    result.rounds = grid.rounds;
    return result;
  endfunction

  // Distance to the nearest multiple of COLS, read from the rounding phase
  function automatic logic [PHASE_W-1:0] edge_gap(logic [PHASE_W-1:0] phase);
    return phase >= PHASE_W'(HALF) ? phase - PHASE_W'(HALF) : PHASE_W'(HALF) - phase;
  endfunction

  function automatic logic nearer(logic [PHASE_W-1:0] first, logic [PHASE_W-1:0] second);
    return edge_gap(first) < edge_gap(second);
  endfunction

  // An early mark re-anchors the row when it lies at least as near the grid of the mark before, and
  // within GRID_SLACK bytes of it
  function automatic logic reanchor_allowed(logic valid, grid_t from_previous,
                                            logic [INDEX_W-1:0] row_gap,
                                            logic [PHASE_W-1:0] anchor_gap);
    logic [PHASE_W-1:0] gap;
    gap = edge_gap(from_previous.phase);
    return valid && anchor_gap != '0 && gap <= anchor_gap && gap <= PHASE_W'(GRID_SLACK) &&
        from_previous.rounds == ROUNDS_W'(row_gap);
  endfunction

  function automatic logic [CALC_W-1:0] at_least_one(logic [ROUNDS_W-1:0] rounds);
    return rounds == '0 ? CALC_W'(1) : CALC_W'(rounds);
  endfunction

  // A flag ranks below every reliability
  function automatic rank_t byte_rank(logic erasure, reliability_t reliability);
    return erasure ? '0 : rank_t'(reliability) + 1'b1;
  endfunction

  function automatic logic [COUNT_W-1:0] clip(logic [COUNT_W-1:0] count);
    return count > COUNT_W'(COLS) ? COUNT_W'(COLS) : count;
  endfunction

  // Registered beat
  logic                            valid_q;
  logic      [ dnd_pkg::SYM_W-1:0] data_q;
  rank_t                           rank_q;
  logic                            mark_q;
  logic                            last_q;
  logic                            first_q;
  logic                            store_q;
  logic      [dnd_pkg::BANK_W-1:0] bank_q;

  // Framing state of the current block
  logic      [dnd_pkg::BANK_W-1:0] block_bank_q;
  logic                            open_q;
  logic      [        INDEX_W-1:0] row_q;
  logic      [        COUNT_W-1:0] count_q;
  logic                            intact_q;
  distance_t                       from_accepted_q;
  logic                            held_q;
  distance_t                       from_held_q;
  logic                            held_nearer_q;
  logic                            has_previous_q;
  grid_t                           from_previous_q;
  logic      [        INDEX_W-1:0] row_gap_q;
  logic      [        PHASE_W-1:0] anchor_gap_q;
  logic                            reanchor_ok_q;
  logic                            unanchored_q;
  logic      [        BEATS_W-1:0] beats_left_q;
  logic                            over_next_q;

  logic                            open_d;
  logic      [        INDEX_W-1:0] row_d;
  logic      [        COUNT_W-1:0] count_d;
  logic                            intact_d;
  distance_t                       from_accepted_d;
  logic                            held_d;
  distance_t                       from_held_d;
  logic                            held_nearer_d;
  logic                            has_previous_d;
  grid_t                           from_previous_d;
  logic      [        INDEX_W-1:0] row_gap_d;
  logic      [        PHASE_W-1:0] anchor_gap_d;
  logic                            reanchor_ok_d;
  logic                            unanchored_d;
  logic      [        BEATS_W-1:0] beats_left_d;
  logic                            over_next_d;
  logic      [dnd_pkg::BANK_W-1:0] bank;

  // Outcome of this beat
  logic                            place;
  logic      [        INDEX_W-1:0] place_col;
  logic                            mark_end;
  row_end_t                        mark_row;
  logic                            last_end;
  row_end_t                        last_row;
  logic                            over_length;

  logic                            accept_held;
  logic                            accept_direct;
  logic                            reanchor;
  logic                            first_mark;
  logic                            first_in_row0;
  logic      [         CALC_W-1:0] new_row;
  logic                            past_end;

  // Capture the beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      data_q  <= '0;
      rank_q  <= '0;
      mark_q  <= 1'b0;
      last_q  <= 1'b0;
      first_q <= 1'b0;
      store_q <= 1'b0;
      bank_q  <= '0;
    end else begin
      valid_q <= beat_valid_i;
      if (beat_valid_i) begin
        data_q  <= beat_data_i;
        rank_q  <= byte_rank(beat_erasure_i, beat_reliability_i);
        // Disregard a mark on the tlast beat, because the row it would open can receive no byte
        mark_q  <= beat_mark_i && !beat_last_i;
        last_q  <= beat_last_i;
        first_q <= beat_first_i;
        store_q <= beat_store_i;
        bank_q  <= beat_bank_i;
      end
    end
  end

  assign bank = first_q ? bank_q : block_bank_q;

  // Place the first mark after an unmarked first beat by its rounded distance alone
  assign first_mark = mark_q && unanchored_q;
  assign first_in_row0 = first_mark && from_accepted_q.rounds == '0;

  // Take the held mark as a row start only when it lies nearer a row boundary
  assign accept_held = mark_q && held_q && held_nearer_q && from_held_q.span == SPAN_W'(ACCEPT);
  assign accept_direct = mark_q && !accept_held && !first_in_row0 &&
      (from_accepted_q.span == SPAN_W'(ACCEPT) || first_mark);
  assign reanchor = mark_q && !accept_held && !accept_direct && (reanchor_ok_q || first_in_row0);
  assign new_row = accept_held ? CALC_W'(row_q) + 1'b1 + at_least_one(
      from_held_q.rounds
  ) : CALC_W'(row_q) + at_least_one(
      from_accepted_q.rounds
  );
  assign past_end = new_row >= CALC_W'(ROWS);

  always_comb begin
    open_d          = open_q;
    row_d           = row_q;
    count_d         = count_q;
    intact_d        = intact_q;
    from_accepted_d = step(from_accepted_q);
    held_d          = held_q;
    from_held_d     = step(from_held_q);
    has_previous_d  = has_previous_q;
    from_previous_d = step_grid(from_previous_q.phase, from_previous_q.rounds);
    row_gap_d       = row_gap_q;
    anchor_gap_d    = anchor_gap_q;
    unanchored_d    = unanchored_q;
    beats_left_d    = beats_left_q;
    over_next_d     = over_next_q;
    place           = 1'b0;
    place_col       = INDEX_W'(count_q);
    mark_end        = 1'b0;
    mark_row        = '0;
    last_end        = 1'b0;
    last_row        = '0;
    over_length     = 1'b0;

    if (valid_q && store_q && first_q) begin
      // Open row 0 with the first beat
      open_d          = 1'b1;
      row_d           = '0;
      count_d         = COUNT_W'(1);
      intact_d        = mark_q;
      from_accepted_d = DISTANCE_ONE;
      held_d          = 1'b0;
      has_previous_d  = 1'b0;
      unanchored_d    = !mark_q;
      place           = 1'b1;
      place_col       = '0;
    end else if (valid_q && store_q && open_q) begin
      if (mark_q) begin
        unanchored_d = 1'b0;
      end

      if (accept_held || accept_direct) begin
        // End the current row at an accepted mark
        mark_end = 1'b1;
        mark_row.row = row_q;
        mark_row.stored = clip(count_q);
        mark_row.lost = !(intact_q && count_q == COUNT_W'(COLS));
        mark_row.skip       = past_end ? COUNT_W'(ROWS - 1) - COUNT_W'(row_q)
                                         : COUNT_W'(new_row) - COUNT_W'(row_q) - 1'b1;
        mark_row.block_last = past_end;
        mark_row.past_end = past_end;
        from_accepted_d = DISTANCE_ONE;
        held_d = 1'b0;

        // Keep the grid of the mark before, the held one if it opened a row
        has_previous_d = 1'b1;
        if (accept_held) begin
          from_previous_d = step_grid(from_held_q.phase, from_held_q.rounds);
          row_gap_d       = INDEX_W'(at_least_one(from_held_q.rounds));
          anchor_gap_d    = edge_gap(from_held_q.phase);
        end else begin
          from_previous_d = step_grid(from_accepted_q.phase, from_accepted_q.rounds);
          row_gap_d       = INDEX_W'(at_least_one(from_accepted_q.rounds));
          anchor_gap_d    = edge_gap(from_accepted_q.phase);
        end

        if (past_end) begin
          open_d = 1'b0;
        end else begin
          row_d     = INDEX_W'(new_row);
          count_d   = COUNT_W'(1);
          intact_d  = 1'b1;
          place     = 1'b1;
          place_col = '0;
        end
      end else begin
        // Store up to the last column, and re-anchor or hold an early mark
        if (reanchor) begin
          intact_d        = 1'b0;
          from_accepted_d = DISTANCE_ONE;
          held_d          = 1'b0;
          anchor_gap_d    = edge_gap(from_previous_q.phase);
        end else if (mark_q) begin
          intact_d    = 1'b0;
          held_d      = 1'b1;
          from_held_d = DISTANCE_ONE;
        end
        place   = count_q < COUNT_W'(COLS);
        count_d = count_q > COUNT_W'(COLS) ? count_q : count_q + 1'b1;
      end
    end

    // End the open row at tlast
    if (valid_q && store_q && last_q) begin
      if (open_d) begin
        last_end            = 1'b1;
        last_row.row        = row_d;
        last_row.stored     = clip(count_d);
        last_row.lost       = !(intact_d && count_d == COUNT_W'(COLS));
        last_row.skip       = COUNT_W'(ROWS - 1) - COUNT_W'(row_d);
        last_row.block_last = 1'b1;
      end
      open_d = 1'b0;
    end

    // Flag the first beat past ROWS * COLS also in a block that is not stored, because every framed
    // block is counted
    if (valid_q) begin
      if (first_q) begin
        beats_left_d = BEATS_W'(BLOCK_BEATS - 1);
        over_next_d  = 1'b0;
      end else begin
        over_length = over_next_q;
        over_next_d = beats_left_q == BEATS_W'(1);
        if (beats_left_q != '0) begin
          beats_left_d = beats_left_q - 1'b1;
        end
      end
    end

    mark_row.bank = bank;
    last_row.bank = bank;
  end

  // Compare the distances one beat ahead, so the mark decision starts from a flop
  assign held_nearer_d = nearer(from_held_d.phase, from_accepted_d.phase);
  assign reanchor_ok_d = reanchor_allowed(has_previous_d, from_previous_d, row_gap_d, anchor_gap_d);

  // Framing state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_bank_q    <= '0;
      open_q          <= 1'b0;
      row_q           <= '0;
      count_q         <= '0;
      intact_q        <= 1'b0;
      from_accepted_q <= DISTANCE_ONE;
      held_q          <= 1'b0;
      from_held_q     <= DISTANCE_ONE;
      held_nearer_q   <= 1'b0;
      has_previous_q  <= 1'b0;
      from_previous_q <= '0;
      row_gap_q       <= '0;
      anchor_gap_q    <= '0;
      reanchor_ok_q   <= 1'b0;
      unanchored_q    <= 1'b0;
      beats_left_q    <= '0;
      over_next_q     <= 1'b0;
    end else if (valid_q) begin
      if (first_q) begin
        block_bank_q <= bank_q;
      end
      open_q          <= open_d;
      row_q           <= row_d;
      count_q         <= count_d;
      intact_q        <= intact_d;
      from_accepted_q <= from_accepted_d;
      held_q          <= held_d;
      from_held_q     <= from_held_d;
      held_nearer_q   <= held_nearer_d;
      has_previous_q  <= has_previous_d;
      from_previous_q <= from_previous_d;
      row_gap_q       <= row_gap_d;
      anchor_gap_q    <= anchor_gap_d;
      reanchor_ok_q   <= reanchor_ok_d;
      unanchored_q    <= unanchored_d;
      beats_left_q    <= beats_left_d;
      over_next_q     <= over_next_d;
    end
  end

  // Outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      placed_valid_o      <= 1'b0;
      placed_o            <= '0;
      before_valid_o      <= 1'b0;
      before_o            <= '0;
      after_valid_o       <= 1'b0;
      after_o             <= '0;
      over_length_o       <= 1'b0;
      over_length_bank_o  <= '0;
      over_length_event_o <= 1'b0;
    end else begin
      placed_valid_o      <= place;
      before_valid_o      <= mark_end;
      after_valid_o       <= last_end;
      over_length_o       <= over_length && store_q;
      over_length_event_o <= over_length;
      if (over_length && store_q) begin
        over_length_bank_o <= bank;
      end
      if (place) begin
        placed_o.bank <= bank;
        placed_o.row  <= row_d;
        placed_o.col  <= place_col;
        placed_o.data <= data_q;
        placed_o.rank <= rank_q;
      end
      if (mark_end) begin
        before_o <= mark_row;
      end
      if (last_end) begin
        after_o <= last_row;
      end
    end
  end

  // Elaboration checks
  initial begin
    assert (COLS >= 4 && HALF + 1 < COLS)
    else $error("dnd_ingest_framer needs at least four columns");
    assert (ROWS <= dnd_pkg::MAX_DIM && COLS <= dnd_pkg::MAX_DIM)
    else $error("dnd_ingest_framer geometry exceeds MAX_DIM");
  end

  // Assertions
  a_row_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q |-> int'(row_q) < ROWS);
  a_place_in_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      place |-> int'(place_col) < COLS && int'(row_d) < ROWS);
  a_row_grows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mark_end |-> past_end || new_row > CALC_W'(row_q));
  a_nearer_flag_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_nearer_q == nearer(
      from_held_q.phase, from_accepted_q.phase
  ));
  a_reanchor_flag_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reanchor_ok_q == reanchor_allowed(
      has_previous_q, from_previous_q, row_gap_q, anchor_gap_q
  ));
  a_reanchor_no_farther :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q && store_q && open_q && !first_q && reanchor && !unanchored_q |->
      anchor_gap_d <= anchor_gap_q && row_d == row_q);
  a_reanchor_near_grid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q && store_q && open_q && !first_q && reanchor && !unanchored_q |->
      anchor_gap_d <= PHASE_W'(GRID_SLACK));
  a_first_mark_in_row0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q && store_q && open_q && !first_q && first_in_row0 |->
      reanchor && !mark_end && row_d == '0 && !held_d && !has_previous_d && !intact_d);
  a_first_mark_by_rounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q && store_q && open_q && !first_q && first_mark && !first_in_row0 |->
      mark_end && (past_end || new_row == CALC_W'(from_accepted_q.rounds)));
  a_rows_end_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mark_end |-> int'(mark_row.row) + int'(mark_row.skip) < ROWS);
  a_tlast_opens_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q && store_q && open_q && !first_q && last_q |->
      !mark_end && !reanchor && row_d == row_q && intact_d == intact_q && held_d == held_q);
  a_one_row_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(mark_end && last_end));
  a_rank_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      placed_valid_o |-> int'(placed_o.rank) <= dnd_pkg::MAX_RANK);
  a_stored_flag_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) over_length_o |-> over_length_event_o);

`ifndef SYNTHESIS
  // Count the beats of a block apart from the design's own counter
  int unsigned block_beats_q;
  int unsigned block_beats;

  assign block_beats = first_q ? 1 : block_beats_q + 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_beats_q <= 0;
    end else if (valid_q) begin
      block_beats_q <= block_beats;
    end
  end

  a_over_length_once_past_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q |-> over_length == (block_beats == BLOCK_BEATS + 1));
`endif

endmodule

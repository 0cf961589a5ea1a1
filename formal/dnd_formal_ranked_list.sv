// Ranked list proof harness

module dnd_formal_ranked_list #(
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned KEY_W   = 3,
    parameter int unsigned VALUE_W = 3
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               clear_i,
    input logic               insert_i,
    input logic [  KEY_W-1:0] key_i,
    input logic [VALUE_W-1:0] value_i,
    input logic [  KEY_W-1:0] watched_key_i,
    input logic [VALUE_W-1:0] watched_value_i
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned ENTRY_W = KEY_W + VALUE_W;
  localparam int unsigned TALLY_W = $clog2(DEPTH + 2);

  logic [  DEPTH-1:0][  KEY_W-1:0] key;
  logic [  DEPTH-1:0][VALUE_W-1:0] value;
  logic [COUNT_W-1:0]              count;
  logic                            overflow;
  logic [  DEPTH-1:0][  KEY_W-1:0] key_next;
  logic [  DEPTH-1:0][VALUE_W-1:0] value_next;
  logic [COUNT_W-1:0]              count_next;
  logic                            overflow_next;

  dnd_formal_ranked_list_dut u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .insert_i       (insert_i),
      .key_i          (key_i),
      .value_i        (value_i),
      .key_o          (key),
      .value_o        (value),
      .count_o        (count),
      .overflow_o     (overflow),
      .key_next_o     (key_next),
      .value_next_o   (value_next),
      .count_next_o   (count_next),
      .overflow_next_o(overflow_next)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Choose the watched entry in the first cycle and hold it
  logic [ENTRY_W-1:0] watched_q;

  always_ff @(posedge clk_i) begin
    if (!started_q) watched_q <= {watched_key_i, watched_value_i};
  end

  logic [ENTRY_W-1:0] new_entry;
  logic [DEPTH-1:0][ENTRY_W-1:0] entry;
  logic [DEPTH-1:0][ENTRY_W-1:0] entry_next;

  assign new_entry = {key_i, value_i};

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    assign entry[i]      = {key[i], value[i]};
    assign entry_next[i] = {key_next[i], value_next[i]};
  end

  // Count insertions since the clear, the smaller ones, and whether the watched one came
  logic [TALLY_W-1:0] inserted_q;
  logic [TALLY_W-1:0] smaller_q;
  logic               seen_q;
  logic [TALLY_W-1:0] inserted_base;
  logic [TALLY_W-1:0] smaller_base;
  logic               seen_base;

  assign inserted_base = clear_i ? '0 : inserted_q;
  assign smaller_base  = clear_i ? '0 : smaller_q;
  assign seen_base     = clear_i ? 1'b0 : seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inserted_q <= '0;
      smaller_q  <= '0;
      seen_q     <= 1'b0;
    end else begin
      inserted_q <= inserted_base;
      smaller_q  <= smaller_base;
      seen_q     <= seen_base;
      if (insert_i) begin
        if (int'(inserted_base) <= DEPTH) inserted_q <= inserted_base + 1'b1;
        if (new_entry < watched_q && int'(smaller_base) < DEPTH) smaller_q <= smaller_base + 1'b1;
        if (new_entry == watched_q) seen_q <= 1'b1;
      end
    end
  end

  // Keep the next outputs of the last edge to compare with the registers
  logic                            next_known_q;
  logic [  DEPTH-1:0][ENTRY_W-1:0] entry_next_q;
  logic [COUNT_W-1:0]              count_next_q;
  logic                            overflow_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_known_q    <= 1'b0;
      entry_next_q    <= '0;
      count_next_q    <= '0;
      overflow_next_q <= 1'b0;
    end else begin
      next_known_q    <= 1'b1;
      entry_next_q    <= entry_next;
      count_next_q    <= count_next;
      overflow_next_q <= overflow_next;
    end
  end

  // Constrain the caller
  // Entries of one list are distinct. Only a held entry or an earlier copy of the watched one can
  // meet a new entry in the properties, so only those repeats are excluded.
  always_comb begin
    if (rst_ni && insert_i && !clear_i) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (i < int'(count)) assume (new_entry != entry[i]);
      end
      if (seen_q) assume (new_entry != watched_q);
    end
  end

  // Properties
  logic [COUNT_W:0] held_smaller;
  logic             watched_held;

  always_comb begin
    held_smaller = '0;
    watched_held = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (i < int'(count) && entry[i] < watched_q) held_smaller = held_smaller + 1'b1;
      if (i < int'(count) && entry[i] == watched_q) watched_held = 1'b1;
    end
  end

  always_comb begin
    if (rst_ni && started_q) begin
      a_count : assert (int'(count) == (int'(inserted_q) < DEPTH ? int'(inserted_q) : DEPTH));
      a_overflow : assert (overflow == (int'(inserted_q) > DEPTH));
      a_held_smaller :
      assert (int'(held_smaller) == (smaller_q < count ? int'(smaller_q) : int'(count)));
      a_watched_in_place :
      assert (!(seen_q && int'(smaller_q) < DEPTH) ||
              (int'(smaller_q) < int'(count) && entry[smaller_q] == watched_q));
      a_watched_absent : assert ((seen_q && int'(smaller_q) < DEPTH) || !watched_held);
      if (next_known_q) begin
        a_next_entries : assert (entry == entry_next_q);
        a_next_count : assert (count == count_next_q && overflow == overflow_next_q);
      end
    end
  end

  // Order and zero padding of every slot
  for (genvar i = 0; i < DEPTH; i++) begin : g_slot
    always_comb begin
      if (rst_ni && started_q) begin
        if (i + 1 < DEPTH && i + 1 < int'(count)) begin
          a_ascending : assert (entry[i] < entry[(i+1)%DEPTH]);
        end
        if (i >= int'(count)) begin
          a_zero_past_count : assert (entry[i] == '0);
        end
      end
    end
  end

endmodule

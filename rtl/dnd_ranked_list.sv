// Ranked insertion list

module dnd_ranked_list #(
    parameter int unsigned DEPTH   = 10,
    parameter int unsigned KEY_W   = 4,
    parameter int unsigned VALUE_W = 8
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    clear_i,
    input  logic                                    insert_i,
    input  logic [          KEY_W-1:0]              key_i,
    input  logic [        VALUE_W-1:0]              value_i,
    output logic [          DEPTH-1:0][  KEY_W-1:0] key_o,
    output logic [          DEPTH-1:0][VALUE_W-1:0] value_o,
    output logic [$clog2(DEPTH+1)-1:0]              count_o,
    output logic                                    overflow_o,
    output logic [          DEPTH-1:0][  KEY_W-1:0] key_next_o,
    output logic [          DEPTH-1:0][VALUE_W-1:0] value_next_o,
    output logic [$clog2(DEPTH+1)-1:0]              count_next_o,
    output logic                                    overflow_next_o
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned ENTRY_W = KEY_W + VALUE_W;
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic [  DEPTH-1:0][  KEY_W-1:0] key_q;
  logic [  DEPTH-1:0][VALUE_W-1:0] value_q;
  logic [COUNT_W-1:0]              count_q;
  logic                            overflow_q;

  logic [  DEPTH-1:0][  KEY_W-1:0] base_key;
  logic [  DEPTH-1:0][VALUE_W-1:0] base_value;
  logic [COUNT_W-1:0]              base_count;
  logic                            base_overflow;
  logic [ENTRY_W-1:0]              new_entry;
  logic [  DEPTH-1:0]              behind;

  // Start from an empty list on clear
  always_comb begin
    if (clear_i) begin
      base_key      = '0;
      base_value    = '0;
      base_count    = '0;
      base_overflow = 1'b0;
    end else begin
      base_key      = key_q;
      base_value    = value_q;
      base_count    = count_q;
      base_overflow = overflow_q;
    end
  end

  assign new_entry = {key_i, value_i};

  // Compare the new entry with every slot
  for (genvar i = 0; i < DEPTH; i++) begin : g_compare
    assign behind[i] = COUNT_W'(i) >= base_count || new_entry < {base_key[i], base_value[i]};
  end

  // Keep, take the new entry or shift down
  always_comb begin
    key_next_o   = base_key;
    value_next_o = base_value;
    if (insert_i) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (behind[i]) begin
          if (i > 0 && behind[i-1]) begin
            key_next_o[i]   = base_key[i-1];
            value_next_o[i] = base_value[i-1];
          end else begin
            key_next_o[i]   = key_i;
            value_next_o[i] = value_i;
          end
        end
      end
    end
  end

  // Count up to full, then mark the overflow
  always_comb begin
    count_next_o    = base_count;
    overflow_next_o = base_overflow;
    if (insert_i) begin
      if (base_count == FULL) begin
        overflow_next_o = 1'b1;
      end else begin
        count_next_o = base_count + 1'b1;
      end
    end
  end

  // Register the list
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_q      <= '0;
      value_q    <= '0;
      count_q    <= '0;
      overflow_q <= 1'b0;
    end else begin
      key_q      <= key_next_o;
      value_q    <= value_next_o;
      count_q    <= count_next_o;
      overflow_q <= overflow_next_o;
    end
  end

  assign key_o      = key_q;
  assign value_o    = value_q;
  assign count_o    = count_q;
  assign overflow_o = overflow_q;

  // Elaboration checks
  initial begin
    assert (DEPTH >= 1 && KEY_W >= 1 && VALUE_W >= 1)
    else $error("dnd_ranked_list needs at least one entry and nonzero widths");
  end

  // Held entries strictly ascending, the rest zero
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry_checks
    if (i + 1 < DEPTH) begin : g_order
      a_ascending :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          COUNT_W'(i + 1) >= count_q ||
          {key_q[i], value_q[i]} < {key_q[i+1], value_q[i+1]});
    end
    a_zero_past_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        COUNT_W'(i) < count_q || (key_q[i] == '0 && value_q[i] == '0));
  end

  // Count and overflow bounds
  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(count_q) <= DEPTH);
  a_overflow_only_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !overflow_q || count_q == FULL);

  // Clear empties the list
  a_clear_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i && !insert_i |=> count_q == '0 && !overflow_q);
  a_clear_insert_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i && insert_i |=> count_q == COUNT_W'(1) && !overflow_q &&
      key_q[0] == $past(
      key_i
  ) && value_q[0] == $past(
      value_i
  ));

endmodule

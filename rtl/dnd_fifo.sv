// Flop FIFO with first-word fall-through

module dnd_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter type data_t = logic [7:0]
) (
    input  logic                        clk_i,
    // The assertions sample the reset synchronously, which is harmless.
    // verilator lint_off SYNCASYNCNET
    input  logic                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                        push_valid_i,
    output logic                        push_ready_o,
    input  data_t                       push_data_i,
    output logic                        pop_valid_o,
    input  logic                        pop_ready_i,
    output data_t                       pop_data_o,
    output logic  [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned POINTER_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [POINTER_W-1:0] LAST = POINTER_W'(DEPTH - 1);

  data_t                 storage [DEPTH];
  data_t                 head;
  logic  [POINTER_W-1:0] write_q;
  logic  [POINTER_W-1:0] read_q;
  logic  [  COUNT_W-1:0] count_q;
  logic                  push;
  logic                  pop;

  assign push_ready_o = count_q != COUNT_W'(DEPTH);
  assign pop_valid_o  = count_q != '0;
  assign push         = push_valid_i && push_ready_o;
  assign pop          = pop_valid_o && pop_ready_i;
  assign pop_data_o   = head;
  assign count_o      = count_q;

  // Store the pushed word
  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (push && write_q == POINTER_W'(entry)) begin
        storage[entry] <= push_data_i;
      end
    end
  end

  // Select the head by compares
  // A pointer is wider than the entries it counts when DEPTH is not a power of two, so it never
  // indexes the storage directly.
  always_comb begin
    head = storage[0];
    for (int entry = 1; entry < DEPTH; entry++) begin
      if (read_q == POINTER_W'(entry)) begin
        head = storage[entry];
      end
    end
  end

  // Advance pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_q <= write_q == LAST ? '0 : write_q + 1'b1;
      end
      if (pop) begin
        read_q <= read_q == LAST ? '0 : read_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Elaboration checks
  initial begin
    assert (DEPTH >= 1)
    else $error("dnd_fifo needs at least one entry");
  end

  // Count and pointers agree
  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(count_q) <= DEPTH);
  a_pointers_in_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(write_q) < DEPTH && int'(read_q) < DEPTH);
  a_pointers_meet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (count_q == '0 || count_q == COUNT_W'(DEPTH)) == (write_q == read_q));

  // No push when full, no pop when empty
  a_full_refuses_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_q == COUNT_W'(DEPTH) && !pop_ready_i |=> count_q == COUNT_W'(DEPTH));
  a_empty_refuses_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_q == '0 && !push_valid_i |=> count_q == '0 && !pop_valid_o);

  // Head stays put until popped
  a_head_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop_valid_o && !pop_ready_i |=> pop_valid_o && $stable(
      pop_data_o
  ));

endmodule

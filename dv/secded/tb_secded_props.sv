// Buffer word code properties under random flips

`include "tb_secded_properties.svh"

module tb_secded_props;

  import tb_word_code_pkg::*;

  localparam int unsigned CYCLES = 20_000;
  localparam int unsigned PROPERTIES = 8;
  localparam int unsigned POSITION_W = 8;

  logic clk = 1'b0;
  logic running = 1'b0;

  always #1 clk = ~clk;

  data_t                   data;
  logic   [POSITION_W-1:0] first;
  logic   [POSITION_W-1:0] second;
  check_t                  check;
  word_t                   original;
  word_t                   single;
  word_t                   double;

  data_t                   intact_data;
  check_t                  intact_check;
  logic                    intact_corrected;
  logic                    intact_uncorrectable;
  data_t                   single_data;
  check_t                  single_check;
  logic                    single_corrected;
  logic                    single_uncorrectable;
  data_t                   double_data;
  check_t                  double_check;
  logic                    double_corrected;
  logic                    double_uncorrectable;
  check_t                  double_encoded;

  dnd_secded_encode u_encode (
      .data_i (data),
      .check_o(check)
  );

  assign original = {check, data};
  assign single   = original ^ (word_t'(1) << first);
  assign double   = single ^ (word_t'(1) << second);

  dnd_secded_check u_intact (
      .word_i         (original),
      .data_o         (intact_data),
      .check_o        (intact_check),
      .corrected_o    (intact_corrected),
      .uncorrectable_o(intact_uncorrectable)
  );

  dnd_secded_check u_single (
      .word_i         (single),
      .data_o         (single_data),
      .check_o        (single_check),
      .corrected_o    (single_corrected),
      .uncorrectable_o(single_uncorrectable)
  );

  dnd_secded_check u_double (
      .word_i         (double),
      .data_o         (double_data),
      .check_o        (double_check),
      .corrected_o    (double_corrected),
      .uncorrectable_o(double_uncorrectable)
  );

  dnd_secded_encode u_double_encode (
      .data_i (double_data),
      .check_o(double_encoded)
  );

  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void fail(string what);
    failed++;
    if (failed <= 20) begin
      $display("[tb_secded_props] FAIL %s: data %h, bits %0d and %0d", what, data, first, second);
    end
  endfunction

  // Encode as the specification does
  a_encode_reference :
  assert property (@(posedge clk) disable iff (!running) `DND_SECDED_ENCODE_REFERENCE) passed++;
  else fail("a_encode_reference");

  // Pass an intact word unchanged
  a_intact :
  assert property (@(posedge clk) disable iff (!running) `DND_SECDED_INTACT) passed++;
  else fail("a_intact");

  // Correct one flip
  a_single_flagged :
  assert property (@(posedge clk) disable iff (!running) `DND_SECDED_SINGLE_FLAGGED) passed++;
  else fail("a_single_flagged");

  a_single_data :
  assert property (@(posedge clk) disable iff (!running) `DND_SECDED_SINGLE_DATA) passed++;
  else fail("a_single_data");

  a_single_check :
  assert property (@(posedge clk) disable iff (!running) `DND_SECDED_SINGLE_CHECK) passed++;
  else fail("a_single_check");

  // Detect two flips and pass the word as read
  a_double_flagged :
  assert property (@(posedge clk) disable iff (!running) `DND_SECDED_DOUBLE_FLAGGED) passed++;
  else fail("a_double_flagged");

  a_double_data :
  assert property (@(posedge clk) disable iff (!running) `DND_SECDED_DOUBLE_DATA) passed++;
  else fail("a_double_data");

  a_double_check :
  assert property (@(posedge clk) disable iff (!running) `DND_SECDED_DOUBLE_CHECK) passed++;
  else fail("a_double_check");

  function automatic data_t random_data();
    data_t value;
    for (int part = 0; part < DATA_BITS / 32; part++) begin
      value[part*32+:32] = $urandom();
    end
    return value;
  endfunction

  // Pick a position, often at the ends of the data and check fields
  function automatic logic [POSITION_W-1:0] random_position();
    int unsigned ends[4] = '{0, DATA_BITS - 1, DATA_BITS, CODE_BITS - 1};
    if ($urandom_range(7) == 0) return POSITION_W'(ends[$urandom_range(3)]);
    return POSITION_W'($urandom_range(CODE_BITS - 1));
  endfunction

  // Draw a word and two distinct positions
  task automatic random_stimulus(int unsigned index);
    case (index % 16)
      0: data = '0;
      1: data = '1;
      default: data = random_data();
    endcase
    first = random_position();
    do second = random_position(); while (second == first);
  endtask

  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("[tb_secded_props] seed %0d, %0d cycles", seed, CYCLES);

    random_stimulus(0);
    @(negedge clk);
    running = 1'b1;
    for (int unsigned index = 0; index < CYCLES; index++) begin
      @(negedge clk);
      random_stimulus(index + 1);
      if (index % 5_000 == 4_999) begin
        $display("[tb_secded_props] cycle %0d: %0d passed, %0d failed", index + 1, passed, failed);
      end
    end
    @(negedge clk);
    running = 1'b0;
    @(negedge clk);

    // Expect every property evaluated in every cycle
    if (passed + failed != (CYCLES + 1) * PROPERTIES) begin
      $display("[tb_secded_props] FAIL %0d property evaluations, expected %0d", passed + failed,
               (CYCLES + 1) * PROPERTIES);
      failed++;
    end

    $display("[tb_secded_props] %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule

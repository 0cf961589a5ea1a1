// Buffer word code reference

// Count coverage of the design only, because the loops below run for every buffer word a testbench reads
/* verilator coverage_off */

package tb_word_code_pkg;

  localparam int unsigned DATA_BITS = 128;
  localparam int unsigned CHECK_BITS = 9;
  localparam int unsigned CODE_BITS = DATA_BITS + CHECK_BITS;
  localparam int unsigned WEIGHT_THREE_BITS = 84;

  typedef logic [DATA_BITS-1:0] data_t;
  typedef logic [CHECK_BITS-1:0] check_t;
  typedef logic [CODE_BITS-1:0] word_t;
  typedef logic [CODE_BITS-1:0][CHECK_BITS-1:0] column_table_t;

  // Check bits inverted in a poisoned word
  localparam check_t POISON = 9'h003;

  typedef struct packed {
    data_t  data;
    check_t check;
    logic   corrected;
    logic   uncorrectable;
  } read_t;

  function automatic int unsigned weight(check_t value);
    int unsigned count = 0;
    for (int unsigned position = 0; position < CHECK_BITS; position++) begin
      count += value[position];
    end
    return count;
  endfunction

  // List the weight-3 values for the first data bits, the weight-5 values for the rest, each in
  // ascending order, and a unit column for every check bit
  function automatic column_table_t column_table();
    column_table_t columns;
    int unsigned   three;
    int unsigned   five;
    columns = '0;
    three = 0;
    five = WEIGHT_THREE_BITS;
    for (int unsigned value = 1; value < 2 ** CHECK_BITS; value++) begin
      if (weight(check_t'(value)) == 3 && three < WEIGHT_THREE_BITS) begin
        columns[three] = check_t'(value);
        three++;
      end
      if (weight(check_t'(value)) == 5 && five < DATA_BITS) begin
        columns[five] = check_t'(value);
        five++;
      end
    end
    for (int unsigned check_bit = 0; check_bit < CHECK_BITS; check_bit++) begin
      columns[DATA_BITS+check_bit] = check_t'(1 << check_bit);
    end
    return columns;
  endfunction

  localparam column_table_t COLUMNS = column_table();

  // Mark the bits whose column has each check bit set
  typedef logic [CHECK_BITS-1:0][CODE_BITS-1:0] check_mask_t;

  function automatic check_mask_t check_masks();
    check_mask_t masks;
    masks = '0;
    for (int unsigned position = 0; position < CODE_BITS; position++) begin
      for (int unsigned check_bit = 0; check_bit < CHECK_BITS; check_bit++) begin
        masks[check_bit][position] = COLUMNS[position][check_bit];
      end
    end
    return masks;
  endfunction

  localparam check_mask_t CHECK_MASKS = check_masks();

  // Sum the columns of every set bit, one check bit at a time, because a loop over the bits is slow in
  // simulation. The two-state copy counts an unknown bit as clear, as a test of the bit would.
  function automatic check_t syndrome(word_t word);
    bit [CODE_BITS-1:0] known;
    check_t sum;
    known = word;
    for (int unsigned check_bit = 0; check_bit < CHECK_BITS; check_bit++) begin
      sum[check_bit] = ^(known & CHECK_MASKS[check_bit]);
    end
    return sum;
  endfunction

  function automatic check_t encode(data_t data);
    return syndrome(word_t'(data));
  endfunction

  function automatic word_t codeword(data_t data);
    return {encode(data), data};
  endfunction

  // Find whether a syndrome is the column of one bit
  function automatic bit is_column(check_t value);
    for (int unsigned position = 0; position < CODE_BITS; position++) begin
      if (value == COLUMNS[position]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Read a stored word: flip the bit whose column equals the syndrome, or keep the word as read
  function automatic read_t read_word(word_t word);
    read_t  result;
    check_t sum;
    word_t  fixed;
    sum = syndrome(word);
    fixed = word;
    result.corrected = 1'b0;

    // Search only a nonzero syndrome, since every column is nonzero
    if (sum != '0) begin
      for (int unsigned position = 0; position < CODE_BITS; position++) begin
        if (sum == COLUMNS[position]) begin
          fixed[position]  = ~word[position];
          result.corrected = 1'b1;
        end
      end
    end
    result.uncorrectable = sum != '0 && !result.corrected;
    result.data = fixed[DATA_BITS-1:0];
    result.check = encode(result.data);
    return result;
  endfunction

endpackage

// Restore coverage for the cover points of the testbenches that follow in the file lists
/* verilator coverage_on */

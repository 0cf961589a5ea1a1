// Buffer word code reference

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

  // Sum the columns of every set bit
  function automatic check_t syndrome(word_t word);
    check_t sum = '0;
    for (int unsigned position = 0; position < CODE_BITS; position++) begin
      if (word[position]) sum ^= COLUMNS[position];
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
    for (int unsigned position = 0; position < CODE_BITS; position++) begin
      if (sum == COLUMNS[position]) begin
        fixed[position]  = ~word[position];
        result.corrected = 1'b1;
      end
    end
    result.uncorrectable = sum != '0 && !result.corrected;
    result.data = fixed[DATA_BITS-1:0];
    result.check = encode(result.data);
    return result;
  endfunction

endpackage

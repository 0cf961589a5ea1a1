// Buffer word code reference

package tb_secded_pkg;

  localparam int unsigned DATA_BITS = 128;
  localparam int unsigned CHECK_BITS = 9;
  localparam int unsigned CODE_BITS = DATA_BITS + CHECK_BITS;
  localparam int unsigned WEIGHT_THREE_BITS = 84;

  typedef logic [DATA_BITS-1:0] data_t;
  typedef logic [CHECK_BITS-1:0] check_t;
  typedef logic [CODE_BITS-1:0] word_t;
  typedef logic [CODE_BITS-1:0][CHECK_BITS-1:0] column_table_t;

  function automatic int unsigned weight(check_t value);
    int unsigned count = 0;
    for (int unsigned index = 0; index < CHECK_BITS; index++) begin
      count += value[index];
    end
    return count;
  endfunction

  // Take the weight-3 values for the first data bits and the weight-5 values after them, each in
  // ascending order, and a unit column for every check bit
  function automatic column_table_t column_table();
    column_table_t table_value;
    int unsigned   next_three = 0;
    int unsigned   next_five = WEIGHT_THREE_BITS;
    table_value = '0;
    for (int unsigned value = 1; value < 2 ** CHECK_BITS; value++) begin
      if (weight(check_t'(value)) == 3 && next_three < WEIGHT_THREE_BITS) begin
        table_value[next_three] = check_t'(value);
        next_three++;
      end
      if (weight(check_t'(value)) == 5 && next_five < DATA_BITS) begin
        table_value[next_five] = check_t'(value);
        next_five++;
      end
    end
    for (int unsigned check = 0; check < CHECK_BITS; check++) begin
      table_value[DATA_BITS+check] = check_t'(1 << check);
    end
    return table_value;
  endfunction

  localparam column_table_t COLUMNS = column_table();

  // XOR the columns of every set bit
  function automatic check_t syndrome(word_t word);
    check_t result = '0;
    for (int unsigned index = 0; index < CODE_BITS; index++) begin
      if (word[index]) result ^= COLUMNS[index];
    end
    return result;
  endfunction

  function automatic check_t encode(data_t data);
    return syndrome(word_t'(data));
  endfunction

  function automatic word_t codeword(data_t data);
    return {encode(data), data};
  endfunction

  typedef struct packed {
    data_t  data;
    check_t check;
    logic   corrected;
    logic   uncorrectable;
  } read_t;

  // Correct the bit whose column equals the syndrome, or pass the word as read
  function automatic read_t check_word(word_t word);
    read_t  result;
    check_t word_syndrome;
    word_t  fixed;
    word_syndrome = syndrome(word);
    fixed = word;
    result.corrected = 1'b0;
    for (int unsigned index = 0; index < CODE_BITS; index++) begin
      if (word_syndrome == COLUMNS[index]) begin
        fixed[index] = ~word[index];
        result.corrected = 1'b1;
      end
    end
    result.uncorrectable = word_syndrome != '0 && !result.corrected;
    result.data = fixed[DATA_BITS-1:0];
    result.check = encode(result.data);
    return result;
  endfunction

endpackage

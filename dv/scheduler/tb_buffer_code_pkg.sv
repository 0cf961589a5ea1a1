// Buffer word code for testbenches

package tb_buffer_code_pkg;

  localparam int DATA_BITS = 128;
  localparam int CHECK_BITS = 9;
  localparam int CODE_BITS = DATA_BITS + CHECK_BITS;
  localparam logic [CHECK_BITS-1:0] POISON = 9'h003;

  typedef logic [CODE_BITS-1:0] code_word_t;
  typedef logic [CHECK_BITS-1:0] check_t;

  typedef enum int {
    WORD_INTACT,
    WORD_CORRECTED,
    WORD_UNCORRECTABLE
  } outcome_e;

  check_t columns[CODE_BITS];
  bit     columns_built = 1'b0;

  // Build the columns from the code's description: weight-3 values, then weight-5 ones, then units
  function automatic void build_columns();
    int next = 0;
    if (columns_built) return;
    foreach (columns[code_bit]) columns[code_bit] = '0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int value = 1; value < 2 ** CHECK_BITS && next < DATA_BITS; value++) begin
        int ones = 0;
        for (int shift = 0; shift < CHECK_BITS; shift++) ones += (value >> shift) & 1;
        if (ones == weight) begin
          columns[next] = check_t'(value);
          next++;
        end
      end
    end
    for (int check_bit = 0; check_bit < CHECK_BITS; check_bit++) begin
      columns[DATA_BITS+check_bit] = check_t'(1 << check_bit);
    end
    columns_built = 1'b1;
  endfunction

  function automatic check_t syndrome(code_word_t word);
    check_t sum = '0;
    build_columns();
    for (int code_bit = 0; code_bit < CODE_BITS; code_bit++) begin
      if (word[code_bit]) sum ^= columns[code_bit];
    end
    return sum;
  endfunction

  function automatic code_word_t encode(logic [DATA_BITS-1:0] data);
    code_word_t word = code_word_t'(data);
    word[CODE_BITS-1:DATA_BITS] = syndrome(word);
    return word;
  endfunction

  // Decode a stored word, correcting one flipped bit in place
  function automatic outcome_e decode(inout code_word_t word);
    check_t sum = syndrome(word);
    if (sum == '0) return WORD_INTACT;
    for (int code_bit = 0; code_bit < CODE_BITS; code_bit++) begin
      if (columns[code_bit] == sum) begin
        word[code_bit] = ~word[code_bit];
        return WORD_CORRECTED;
      end
    end
    return WORD_UNCORRECTABLE;
  endfunction

endpackage

// Buffer word code testbench

module tb_secded;

  import tb_word_code_pkg::*;

  localparam int unsigned RANDOM_WORDS = 8;
  localparam int unsigned PAIRS = CODE_BITS * (CODE_BITS - 1) / 2;

  data_t  encode_data;
  check_t encode_check;
  word_t  stored;
  data_t  read_data;
  check_t read_check;
  logic   corrected;
  logic   uncorrectable;

  dnd_secded_encode u_encode (
      .data_i (encode_data),
      .check_o(encode_check)
  );

  dnd_secded_check u_check (
      .word_i         (stored),
      .data_o         (read_data),
      .check_o        (read_check),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable)
  );

  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("[tb_secded] FAIL %s", what);
    end
  endfunction

  function automatic data_t random_data();
    data_t data;
    for (int part = 0; part < DATA_BITS / 32; part++) begin
      data[part*32+:32] = $urandom();
    end
    return data;
  endfunction

  // Check the reference against the columns that the specification lists
  task automatic check_reference();
    check_t seen[check_t];
    check(
        COLUMNS[0] == 9'd7 && COLUMNS[1] == 9'd11 && COLUMNS[2] == 9'd13 && COLUMNS[3] == 9'd14
              && COLUMNS[4] == 9'd19,
        "reference columns of data bits 0 to 4");
    check(COLUMNS[84] == 9'd31 && COLUMNS[85] == 9'd47 && COLUMNS[86] == 9'd55,
          "reference columns of data bits 84 to 86");
    for (int unsigned index = 0; index < CODE_BITS; index++) begin
      check(weight(COLUMNS[index]) % 2 == 1, $sformatf("reference column %0d has odd weight", index
            ));
      check(!seen.exists(COLUMNS[index]), $sformatf("reference column %0d is unique", index));
      seen[COLUMNS[index]] = COLUMNS[index];
    end
    check(weight(COLUMNS[WEIGHT_THREE_BITS-1]) == 3 && weight(COLUMNS[WEIGHT_THREE_BITS]) == 5,
          "reference weights change after data bit 83");
  endtask

  // Put one word on the checker and let it settle
  task automatic apply(word_t word);
    stored = word;
    #1;
  endtask

  // Check one data word
  task automatic check_word(data_t data, string name);
    word_t       original;
    word_t       flipped;
    check_t      expected;
    int unsigned failed_before;
    int unsigned pairs;

    failed_before = failed;
    expected = encode(data);
    original = {expected, data};

    // Encode
    encode_data = data;
    #1;
    check(encode_check == expected, $sformatf(
          "%s: check bits %h, expected %h", name, encode_check, expected));

    // Read intact
    apply(original);
    check(read_data == data && read_check == expected && !corrected && !uncorrectable, $sformatf(
          "%s intact: data %h check %h corrected %0b uncorrectable %0b",
          name,
          read_data,
          read_check,
          corrected,
          uncorrectable
          ));

    // Flip every single bit
    for (int unsigned position = 0; position < CODE_BITS; position++) begin
      flipped = original;
      flipped[position] = ~flipped[position];
      apply(flipped);
      check(read_data == data, $sformatf("%s, bit %0d flipped: data %h", name, position, read_data
            ));
      check(read_check == expected, $sformatf(
            "%s, bit %0d flipped: check bits %h, expected %h", name, position, read_check, expected
            ));
      check(corrected && !uncorrectable, $sformatf(
            "%s, bit %0d flipped: corrected %0b uncorrectable %0b",
            name,
            position,
            corrected,
            uncorrectable
            ));
    end

    // Flip every pair of bits
    pairs = 0;
    for (int unsigned first = 0; first < CODE_BITS; first++) begin
      for (int unsigned second = first + 1; second < CODE_BITS; second++) begin
        flipped = original;
        flipped[first] = ~flipped[first];
        flipped[second] = ~flipped[second];
        apply(flipped);
        pairs++;
        check(uncorrectable && !corrected, $sformatf(
              "%s, bits %0d and %0d flipped: corrected %0b uncorrectable %0b",
              name,
              first,
              second,
              corrected,
              uncorrectable
              ));
        check(read_data == flipped[DATA_BITS-1:0], $sformatf(
              "%s, bits %0d and %0d flipped: data %h, not as read", name, first, second, read_data
              ));
        check(read_check == encode(read_data), $sformatf(
              "%s, bits %0d and %0d flipped: check bits %h, expected %h",
              name,
              first,
              second,
              read_check,
              encode(
                  read_data
              )
              ));
      end
    end
    check(pairs == PAIRS, $sformatf("%s: %0d pairs flipped, expected %0d", name, pairs, PAIRS));

    $display("[tb_secded] %s: %0d single and %0d double flips, %0d failed", name, CODE_BITS, pairs,
             failed - failed_before);
  endtask

  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("[tb_secded] seed %0d, %0d random words", seed, RANDOM_WORDS);

    check_reference();
    $display("[tb_secded] reference columns: %0d failed", failed);

    check_word('0, "zero word");
    check_word('1, "all-ones word");
    for (int unsigned index = 0; index < RANDOM_WORDS; index++) begin
      check_word(random_data(), $sformatf("random word %0d", index));
    end

    $display("[tb_secded] %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule

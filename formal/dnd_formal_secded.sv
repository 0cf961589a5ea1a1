// Buffer word code proof harnesses

`include "tb_secded_properties.svh"

// Single flips of a free data word at a free position
module dnd_formal_secded (
    input logic [dnd_pkg::BUF_WORD_W-1:0] data_i,
    input logic [dnd_pkg::CODE_BIT_W-1:0] first_i
);

  import dnd_pkg::*;

  typedef logic [BUF_WORD_W-1:0] data_t;
  typedef logic [BUF_CHECK_W-1:0] check_t;
  typedef logic [BUF_CODE_W-1:0] word_t;

  data_t  data;
  check_t check;
  word_t  original;
  word_t  single;

  data_t  intact_data;
  check_t intact_check;
  logic   intact_corrected;
  logic   intact_uncorrectable;
  data_t  single_data;
  check_t single_check;
  logic   single_corrected;
  logic   single_uncorrectable;

  assign data = data_i;

  // Encode the free word
  dnd_secded_encode u_encode (
      .data_i (data),
      .check_o(check)
  );

  // Flip one bit
  assign original = {check, data};
  assign single   = original ^ (word_t'(1) << first_i);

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

  // Check in the same step, because the code is combinational
  always_comb begin
    // Flip a bit of the stored word
    assume (first_i < CODE_BIT_W'(BUF_CODE_W));

    // Encode as the specification does
    a_encode_reference : assert (`DND_SECDED_ENCODE_REFERENCE);

    // Pass an intact word unchanged
    a_intact : assert (`DND_SECDED_INTACT);

    // Correct one flip
    a_single_flagged : assert (`DND_SECDED_SINGLE_FLAGGED);
    a_single_data : assert (`DND_SECDED_SINGLE_DATA);
    a_single_check : assert (`DND_SECDED_SINGLE_CHECK);
  end

endmodule

// Read every stored word by the syndrome rule of the specification
module dnd_formal_secded_read (
    input logic [dnd_pkg::BUF_CODE_W-1:0] word_i
);

  import dnd_pkg::*;

  tb_word_code_pkg::read_t                   expected;
  logic                    [ BUF_WORD_W-1:0] data;
  logic                    [BUF_CHECK_W-1:0] check;
  logic                                      corrected;
  logic                                      uncorrectable;

  dnd_secded_check u_check (
      .word_i         (word_i),
      .data_o         (data),
      .check_o        (check),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable)
  );

  assign expected = tb_word_code_pkg::read_word(word_i);

  always_comb begin
    a_read_flags :
    assert (corrected == expected.corrected && uncorrectable == expected.uncorrectable);
    a_read_data : assert (data == expected.data);
    a_read_check : assert (check == expected.check);
  end

endmodule

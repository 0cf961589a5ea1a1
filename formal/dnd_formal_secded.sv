// Buffer word code proof harnesses

`include "tb_secded_properties.svh"

// Flips of a free data word at free positions. The double flips are checked only where DOUBLE is set,
// because they do not close yet with a free word, and the single flips only where it is clear.
module dnd_formal_secded #(
    parameter bit DOUBLE = 1'b0
) (
    input logic [dnd_pkg::BUF_WORD_W-1:0] data_i,
    input logic [dnd_pkg::CODE_BIT_W-1:0] first_i,
    input logic [dnd_pkg::CODE_BIT_W-1:0] second_i
);

  import dnd_pkg::*;

  typedef logic [BUF_WORD_W-1:0] data_t;
  typedef logic [BUF_CHECK_W-1:0] check_t;
  typedef logic [BUF_CODE_W-1:0] word_t;

  data_t  data;
  check_t check;
  word_t  original;
  word_t  single;
  word_t  double;

  data_t  intact_data;
  check_t intact_check;
  logic   intact_corrected;
  logic   intact_uncorrectable;
  data_t  single_data;
  check_t single_check;
  logic   single_corrected;
  logic   single_uncorrectable;
  data_t  double_data;
  check_t double_check;
  logic   double_corrected;
  logic   double_uncorrectable;
  check_t double_encoded;

  assign data = data_i;

  // Encode the free word
  dnd_secded_encode u_encode (
      .data_i (data),
      .check_o(check)
  );

  // Flip one bit, then a second one
  assign original = {check, data};
  assign single   = original ^ (word_t'(1) << first_i);
  assign double   = single ^ (word_t'(1) << second_i);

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

  // Encode the data of the double flip as read
  dnd_secded_encode u_double_encode (
      .data_i (double_data),
      .check_o(double_encoded)
  );

  // Check in the same step, because the code is combinational
  always_comb begin
    // Flip two distinct bits of the stored word
    assume (first_i < CODE_BIT_W'(BUF_CODE_W));
    assume (second_i < CODE_BIT_W'(BUF_CODE_W));
    assume (first_i != second_i);

    if (!DOUBLE) begin
      // Encode as the specification does
      a_encode_reference : assert (`DND_SECDED_ENCODE_REFERENCE);

      // Pass an intact word unchanged
      a_intact : assert (`DND_SECDED_INTACT);

      // Correct one flip
      a_single_flagged : assert (`DND_SECDED_SINGLE_FLAGGED);
      a_single_data : assert (`DND_SECDED_SINGLE_DATA);
      a_single_check : assert (`DND_SECDED_SINGLE_CHECK);
    end else begin
      // Detect two flips and pass the word as read
      a_double_flagged : assert (`DND_SECDED_DOUBLE_FLAGGED);
      a_double_data : assert (`DND_SECDED_DOUBLE_DATA);
      a_double_check : assert (`DND_SECDED_DOUBLE_CHECK);
    end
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

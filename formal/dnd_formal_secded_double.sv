// Buffer word double flip proof harnesses

`include "tb_secded_properties.svh"

// Encode two free words and their XOR
module dnd_formal_secded_linear (
    input logic [dnd_pkg::BUF_WORD_W-1:0] data_i,
    input logic [dnd_pkg::BUF_WORD_W-1:0] flips_i
);

  import dnd_pkg::*;

  logic [BUF_CHECK_W-1:0] data_check;
  logic [BUF_CHECK_W-1:0] flips_check;
  logic [BUF_CHECK_W-1:0] sum_check;

  dnd_secded_encode u_data_encode (
      .data_i (data_i),
      .check_o(data_check)
  );

  dnd_secded_encode u_flips_encode (
      .data_i (flips_i),
      .check_o(flips_check)
  );

  dnd_secded_encode u_sum_encode (
      .data_i (data_i ^ flips_i),
      .check_o(sum_check)
  );

  always_comb begin
    a_linear : assert (sum_check == (data_check ^ flips_check));
  end

endmodule

// Flip two bits of an encoded free word
module dnd_formal_secded_double (
    input logic [dnd_pkg::BUF_WORD_W-1:0] data_i,
    input logic [dnd_pkg::CODE_BIT_W-1:0] first_i,
    input logic [dnd_pkg::CODE_BIT_W-1:0] second_i
);

  import dnd_pkg::*;

  logic [BUF_CHECK_W-1:0] check;
  logic [ BUF_CODE_W-1:0] flips;
  logic [ BUF_CODE_W-1:0] double;
  logic [BUF_CHECK_W-1:0] flips_check;
  logic [BUF_CHECK_W-1:0] double_encoded;
  logic [ BUF_WORD_W-1:0] double_data;
  logic [BUF_CHECK_W-1:0] double_check;
  logic                   double_corrected;
  logic                   double_uncorrectable;

  // Encode the free word
  dnd_secded_encode u_encode (
      .data_i (data_i),
      .check_o(check)
  );

  // Flip the bits at both positions
  assign flips   = (BUF_CODE_W'(1) << first_i) ^ (BUF_CODE_W'(1) << second_i);
  assign double  = {check, data_i} ^ flips;

  dnd_secded_check u_check (
      .word_i         (double),
      .data_o         (double_data),
      .check_o        (double_check),
      .corrected_o    (double_corrected),
      .uncorrectable_o(double_uncorrectable)
  );

  // Encode the flipped data bits and the stored data
  dnd_secded_encode u_flips_encode (
      .data_i (flips[BUF_WORD_W-1:0]),
      .check_o(flips_check)
  );

  dnd_secded_encode u_double_encode (
      .data_i (double[BUF_WORD_W-1:0]),
      .check_o(double_encoded)
  );

  always_comb begin
    // Pick two distinct positions
    assume (first_i < CODE_BIT_W'(BUF_CODE_W));
    assume (second_i < CODE_BIT_W'(BUF_CODE_W));
    assume (first_i != second_i);

    // The secded_linear proof shows that the encoder is linear. It is assumed here for the flipped
    // data, because no engine cancels the free data word between the two encoders within the limit.
    assume (double_encoded == (check ^ flips_check));

    // Flag the word and pass it as read
    a_double_flagged : assert (`DND_SECDED_DOUBLE_FLAGGED);
    a_double_data : assert (`DND_SECDED_DOUBLE_DATA);
    a_double_check : assert (`DND_SECDED_DOUBLE_CHECK);
  end

endmodule

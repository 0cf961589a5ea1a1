// Buffer word double flip proof harnesses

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
  logic [ BUF_CODE_W-1:0] flipped;
  logic [BUF_CHECK_W-1:0] flips_check;
  logic [BUF_CHECK_W-1:0] flipped_check;
  logic [ BUF_WORD_W-1:0] read_data;
  logic [BUF_CHECK_W-1:0] read_check;
  logic                   corrected;
  logic                   uncorrectable;

  // Encode the free word
  dnd_secded_encode u_encode (
      .data_i (data_i),
      .check_o(check)
  );

  // Flip the bits at both positions
  assign flips   = (BUF_CODE_W'(1) << first_i) ^ (BUF_CODE_W'(1) << second_i);
  assign flipped = {check, data_i} ^ flips;

  dnd_secded_check u_check (
      .word_i         (flipped),
      .data_o         (read_data),
      .check_o        (read_check),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable)
  );

  // Encode the flipped data bits and the data as read
  dnd_secded_encode u_flips_encode (
      .data_i (flips[BUF_WORD_W-1:0]),
      .check_o(flips_check)
  );

  dnd_secded_encode u_flipped_encode (
      .data_i (flipped[BUF_WORD_W-1:0]),
      .check_o(flipped_check)
  );

  always_comb begin
    // Pick two distinct positions
    assume (first_i < CODE_BIT_W'(BUF_CODE_W));
    assume (second_i < CODE_BIT_W'(BUF_CODE_W));
    assume (first_i != second_i);

    // The secded_linear proof shows that the encoder is linear. It is assumed here for the data as
    // read, because no engine cancels the free data word between the two encoders within the limit.
    assume (flipped_check == (check ^ flips_check));

    // Flag the word and pass it as read
    a_double_flagged : assert (uncorrectable && !corrected);
    a_double_data : assert (read_data == flipped[BUF_WORD_W-1:0]);
    a_double_check : assert (read_check == flipped_check);
  end

endmodule

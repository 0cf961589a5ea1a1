// Buffer word check and correction

module dnd_secded_check (
    input  logic [ dnd_pkg::BUF_CODE_W-1:0] word_i,
    output logic [ dnd_pkg::BUF_WORD_W-1:0] data_o,          // one flipped bit corrected
    output logic [dnd_pkg::BUF_CHECK_W-1:0] check_o,         // check bits of data_o
    output logic                            corrected_o,     // one bit was flipped
    output logic                            uncorrectable_o
);

  import dnd_pkg::*;

  logic [ BUF_WORD_W-1:0] data;
  logic [BUF_CHECK_W-1:0] check;
  logic [BUF_CHECK_W-1:0] stored_syndrome;
  logic [BUF_CHECK_W-1:0] syndrome;
  logic [ BUF_WORD_W-1:0] data_flip;
  logic [BUF_CHECK_W-1:0] check_flip;

  assign data  = word_i[BUF_WORD_W-1:0];
  assign check = word_i[BUF_CODE_W-1:BUF_WORD_W];

  // Recompute the check bits of the data as read
  dnd_secded_encode u_encode (
      .data_i (data),
      .check_o(stored_syndrome)
  );

  assign syndrome = stored_syndrome ^ check;

  // Match the syndrome against every column
  for (genvar data_bit = 0; data_bit < BUF_WORD_W; data_bit++) begin : g_data
    localparam logic [BUF_CHECK_W-1:0] COLUMN = secded_column(data_bit);

    assign data_flip[data_bit] = syndrome == COLUMN;
  end

  for (genvar check_bit = 0; check_bit < BUF_CHECK_W; check_bit++) begin : g_check
    assign check_flip[check_bit] = syndrome == BUF_CHECK_W'(1) << check_bit;
  end

  assign corrected_o     = |{data_flip, check_flip};
  assign uncorrectable_o = syndrome != '0 && !corrected_o;
  assign data_o          = data ^ data_flip;

  // The check bits of the data as read are the stored ones plus the syndrome, and a corrected data
  // bit takes its own column back out of them
  assign check_o         = |data_flip ? check : check ^ syndrome;

endmodule

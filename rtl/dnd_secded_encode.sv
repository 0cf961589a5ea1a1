// Buffer word check bits

module dnd_secded_encode (
    input  logic [ dnd_pkg::BUF_WORD_W-1:0] data_i,
    output logic [dnd_pkg::BUF_CHECK_W-1:0] check_o
);

  import dnd_pkg::*;

  for (genvar check_bit = 0; check_bit < BUF_CHECK_W; check_bit++) begin : g_check
    localparam logic [BUF_WORD_W-1:0] ROW = secded_row(check_bit);

    assign check_o[check_bit] = ^(data_i & ROW);
  end

endmodule

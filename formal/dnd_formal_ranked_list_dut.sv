// Ranked list under proof

module dnd_formal_ranked_list_dut #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned KEY_W   = 3,
    parameter  int unsigned VALUE_W = 3,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    input  logic                            insert_i,
    input  logic [  KEY_W-1:0]              key_i,
    input  logic [VALUE_W-1:0]              value_i,
    output logic [  DEPTH-1:0][  KEY_W-1:0] key_o,
    output logic [  DEPTH-1:0][VALUE_W-1:0] value_o,
    output logic [COUNT_W-1:0]              count_o,
    output logic                            overflow_o,
    output logic [  DEPTH-1:0][  KEY_W-1:0] key_next_o,
    output logic [  DEPTH-1:0][VALUE_W-1:0] value_next_o,
    output logic [COUNT_W-1:0]              count_next_o,
    output logic                            overflow_next_o
);

  dnd_ranked_list #(
      .DEPTH  (DEPTH),
      .KEY_W  (KEY_W),
      .VALUE_W(VALUE_W)
  ) u_list (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .insert_i       (insert_i),
      .key_i          (key_i),
      .value_i        (value_i),
      .key_o          (key_o),
      .value_o        (value_o),
      .count_o        (count_o),
      .overflow_o     (overflow_o),
      .key_next_o     (key_next_o),
      .value_next_o   (value_next_o),
      .count_next_o   (count_next_o),
      .overflow_next_o(overflow_next_o)
  );

endmodule

// Ranked list and its planted fault side by side

module dnd_formal_ranked_list_miter_dut #(
    parameter int unsigned DEPTH   = 10,
    parameter int unsigned KEY_W   = 4,
    parameter int unsigned VALUE_W = 8
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clear_i,
    input  logic               insert_i,
    input  logic [  KEY_W-1:0] key_i,
    input  logic [VALUE_W-1:0] value_i,
    output logic               ports_match_o,
    output logic               state_match_o
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic [DEPTH-1:0][KEY_W-1:0]   key;
    logic [DEPTH-1:0][VALUE_W-1:0] value;
    logic [COUNT_W-1:0]            count;
    logic                          overflow;
    logic [DEPTH-1:0][KEY_W-1:0]   key_next;
    logic [DEPTH-1:0][VALUE_W-1:0] value_next;
    logic [COUNT_W-1:0]            count_next;
    logic                          overflow_next;
  } ports_t;

  ports_t reference;
  ports_t mutant;

  dnd_ranked_list #(
      .DEPTH  (DEPTH),
      .KEY_W  (KEY_W),
      .VALUE_W(VALUE_W)
  ) u_reference (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .insert_i       (insert_i),
      .key_i          (key_i),
      .value_i        (value_i),
      .key_o          (reference.key),
      .value_o        (reference.value),
      .count_o        (reference.count),
      .overflow_o     (reference.overflow),
      .key_next_o     (reference.key_next),
      .value_next_o   (reference.value_next),
      .count_next_o   (reference.count_next),
      .overflow_next_o(reference.overflow_next)
  );

  dnd_ranked_list_mutant #(
      .DEPTH  (DEPTH),
      .KEY_W  (KEY_W),
      .VALUE_W(VALUE_W)
  ) u_mutant (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .insert_i       (insert_i),
      .key_i          (key_i),
      .value_i        (value_i),
      .key_o          (mutant.key),
      .value_o        (mutant.value),
      .count_o        (mutant.count),
      .overflow_o     (mutant.overflow),
      .key_next_o     (mutant.key_next),
      .value_next_o   (mutant.value_next),
      .count_next_o   (mutant.count_next),
      .overflow_next_o(mutant.overflow_next)
  );

  // Compare every output port
  assign ports_match_o = reference == mutant;

  // Compare every register
  assign state_match_o = u_reference.key_q == u_mutant.key_q
                      && u_reference.value_q == u_mutant.value_q
                      && u_reference.count_q == u_mutant.count_q
                      && u_reference.overflow_q == u_mutant.overflow_q;

endmodule

// Memory macro shells for the proofs

// No proof depends on stored data, so a macro keeps nothing and its read data is left undriven,
// which the proof flow turns into a free value in every cycle.
module fakeram_256x128 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [127:0] wd_in,
    output logic [127:0] rd_out
);

  logic [127:0] free_word;

  assign rd_out = free_word;

endmodule

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  logic [31:0] free_word;

  assign rd_out = free_word;

endmodule

// Model of the 256 x 32 one-port macro

module dnd_fakeram_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  logic [31:0] memory    [256];
  logic        defined_q;

  // Give X in four states and a random word in two, so that a use of it shows
  function automatic logic [31:0] unknown_word();
`ifdef VERILATOR
    return $urandom;
`else
    return 'x;
`endif
  endfunction

  // Write or read one word
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
    end
  end

  // Read data is defined only in the cycle after a read. A write or an idle cycle spoils it,
  // and an idle macro draws a new word only once to keep the simulation fast.
  always_ff @(posedge clk) begin
    defined_q <= ce_in && !we_in;
    if (ce_in && !we_in) begin
      rd_out <= memory[addr_in];
    end else if (defined_q || ce_in) begin
      rd_out <= unknown_word();
    end
  end

endmodule

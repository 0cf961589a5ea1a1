// Model of the 256-word one-port macros

module dnd_fakeram #(
    parameter int unsigned WIDTH = 128
) (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [      7:0] addr_in,
    input  logic [WIDTH-1:0] wd_in,
    output logic [WIDTH-1:0] rd_out
);

  localparam int unsigned DRAWS = (WIDTH + 31) / 32;

  logic [WIDTH-1:0] memory    [256];
  logic             defined_q;

  // Give X in four states and a random word in two, so that a use of it shows
  function automatic logic [WIDTH-1:0] unknown_word();
`ifdef VERILATOR
    // verilator lint_off UNUSEDSIGNAL
    logic [DRAWS*32-1:0] word;
    // verilator lint_on UNUSEDSIGNAL
    for (int draw = 0; draw < DRAWS; draw++) begin
      word[draw*32+:32] = $urandom;
    end
    return word[WIDTH-1:0];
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

// Model of the register file macros

module dnd_fakeregfile #(
    parameter int unsigned WORDS = 128,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     rclk,
    input  logic                     ren_in,
    input  logic [$clog2(WORDS)-1:0] raddr_in,
    output logic [        WIDTH-1:0] rdata_out,
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [$clog2(WORDS)-1:0] waddr_in,
    input  logic [        WIDTH-1:0] wdata_in,
    input  logic [        WIDTH-1:0] wmask_in
);

  localparam int unsigned DRAWS = (WIDTH + 31) / 32;

  logic [WIDTH-1:0] memory    [WORDS];
  logic             collision;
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

  // Write the masked bits
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
    end
  end

  // The libraries define no result for a read of the word being written. Both ports share one
  // clock in this design, so the collision is checked on the read clock.
  assign collision = ren_in && wen_in && raddr_in == waddr_in;

  // Read one word, unknown on a collision or with the enable low. An idle port draws a new word
  // only once to keep the simulation fast.
  always_ff @(posedge rclk) begin
    defined_q <= ren_in && !collision;
    if (ren_in && !collision) begin
      rdata_out <= memory[raddr_in];
    end else if (defined_q || ren_in) begin
      rdata_out <= unknown_word();
    end
  end

endmodule

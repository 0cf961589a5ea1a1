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

  logic [WIDTH-1:0] memory[WORDS];

  // Write the masked bits
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
    end
  end

  // Read the old word on a collision
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end
  end

endmodule

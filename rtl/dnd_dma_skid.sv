// Output DMA register slice

module dnd_dma_skid #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o
);

  logic             main_valid_q;
  logic [WIDTH-1:0] main_data_q;
  logic             spare_valid_q;
  logic [WIDTH-1:0] spare_data_q;
  logic             main_load;
  logic             spare_load;

  // Ready comes from a flop, so the output ready never reaches the source
  assign in_ready_o  = !spare_valid_q;
  assign out_valid_o = main_valid_q;
  assign out_data_o  = main_data_q;
  assign main_load   = !main_valid_q || out_ready_i;
  assign spare_load  = !main_load && in_valid_i && !spare_valid_q;

  // Track occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (main_load) begin
      main_valid_q  <= spare_valid_q || in_valid_i;
      spare_valid_q <= 1'b0;
    end else if (spare_load) begin
      spare_valid_q <= 1'b1;
    end
  end

  // Move the payload
  always_ff @(posedge clk_i) begin
    if (main_load) begin
      main_data_q <= spare_valid_q ? spare_data_q : in_data_i;
    end
    if (spare_load) begin
      spare_data_q <= in_data_i;
    end
  end

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ));
  a_spare_only_when_stalled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spare_valid_q |-> main_valid_q);
`endif

endmodule

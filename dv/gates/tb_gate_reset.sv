// Netlist reset from unknown state

`include "dnd_typedef.svh"

module tb_gate_reset;
  import dnd_pkg::*;

  localparam int unsigned AXI_DATA_WIDTH = 128;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned RESET_SETTLE = 2;
  localparam int unsigned RUN_CYCLES = 64;
  localparam int unsigned OUTPUTS = 8;

  `DND_AXI_TYPEDEF(axi_bus, AXI_DATA_WIDTH)

  logic clk = 1'b0;
  logic rst_n;
  data_req_t data_req;
  stream_rsp_t data_rsp;
  header_req_t header_req;
  stream_rsp_t header_rsp;
  axi_bus_req_t axi_req;
  axi_bus_rsp_t axi_rsp;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic irq;

  string output_names[OUTPUTS] = '{
      "data tready",
      "header tready",
      "AW valid",
      "W valid",
      "B ready",
      "PREADY",
      "PSLVERR",
      "interrupt"
  };
  logic [OUTPUTS-1:0] control_outputs;
  int unsigned unknown_count[OUTPUTS];
  int unsigned samples;

  always #2 clk = ~clk;

  // Assert reset from unknown so that the clears see a falling edge
  initial #1 rst_n = 1'b0;

  dnd_top dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .data_req_i  (data_req),
      .data_rsp_o  (data_rsp),
      .header_req_i(header_req),
      .header_rsp_o(header_rsp),
      .axi_req_o   (axi_req),
      .axi_rsp_i   (axi_rsp),
      .apb_req_i   (apb_req),
      .apb_rsp_o   (apb_rsp),
      .irq_o       (irq),
      .sync_i      (1'b0)
  );

  assign control_outputs = {
    irq,
    apb_rsp.pslverr,
    apb_rsp.pready,
    axi_req.b_ready,
    axi_req.w_valid,
    axi_req.aw_valid,
    header_rsp.tready,
    data_rsp.tready
  };

  // Sample the outputs away from the clock edge
  task automatic check_outputs(input string phase, input int unsigned cycle);
    samples++;
    for (int index = 0; index < OUTPUTS; index++) begin
      if ($isunknown(control_outputs[index])) begin
        if (unknown_count[index] == 0) begin
          $display("[gates] %s is unknown %s, cycle %0d", output_names[index], phase, cycle);
        end
        unknown_count[index]++;
      end
    end
  endtask

  initial begin
    int unsigned failed;

    // Hold the inputs idle
    data_req = '0;
    header_req = '0;
    axi_rsp = '0;
    apb_req = '0;

    // Hold reset from the first edge
    $display("[gates] reset held for %0d cycles", RESET_CYCLES);
    for (int unsigned cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle >= RESET_SETTLE) check_outputs("in reset", cycle);
    end

    // Release and watch the outputs
    rst_n = 1'b1;
    $display("[gates] reset released, watching %0d cycles", RUN_CYCLES);
    for (int unsigned cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(negedge clk);
      check_outputs("after release", cycle);
    end

    // Report each output
    failed = 0;
    for (int index = 0; index < OUTPUTS; index++) begin
      $display("[gates] %-14s unknown in %0d of %0d samples", output_names[index], unknown_count[index], samples);
      if (unknown_count[index] != 0) failed++;
    end
    $display("%0d passed, %0d failed", OUTPUTS - failed, failed);
    if (failed != 0 || samples == 0) $fatal(1, "control outputs unknown around reset");
    $finish;
  end

endmodule

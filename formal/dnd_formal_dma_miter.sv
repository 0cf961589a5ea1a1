// Output DMA memory-event reset equivalence

module dnd_formal_dma_miter (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input dnd_pkg::time_t                                  now_i,
    input logic                                            arrival_valid_i,
    input dnd_pkg::block_ctx_t                             arrival_i,
    input logic                 [dnd_pkg::MAX_ENGINES-1:0] completion_valid_i,
    input dnd_pkg::completion_t [dnd_pkg::MAX_ENGINES-1:0] completion_i,
    input logic                                            fill_drop_i,
    input logic                 [   dnd_pkg::BUF_ID_W-1:0] fill_buffer_i,
    input logic                 [ dnd_pkg::BUF_CODE_W-1:0] buf_rdata_i,
    input dnd_pkg::axi_rsp_t                               axi_rsp_i,
    input logic                 [dnd_pkg::MAX_STREAMS-1:0] consumer_write_i,
    input logic                 [                    15:0] consumer_data_i,
    input logic                 [dnd_pkg::MAX_STREAMS-1:0] switch_clear_i
);

  logic ports_match;
  logic memory_valid;
  logic memory_match;
  logic state_match;

  dnd_formal_dma_miter_dut u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .now_i             (now_i),
      .arrival_valid_i   (arrival_valid_i),
      .arrival_i         (arrival_i),
      .completion_valid_i(completion_valid_i),
      .completion_i      (completion_i),
      .fill_drop_i       (fill_drop_i),
      .fill_buffer_i     (fill_buffer_i),
      .buf_rdata_i       (buf_rdata_i),
      .axi_rsp_i         (axi_rsp_i),
      .consumer_write_i  (consumer_write_i),
      .consumer_data_i   (consumer_data_i),
      .switch_clear_i    (switch_clear_i),
      .ports_match_o     (ports_match),
      .memory_valid_o    (memory_valid),
      .memory_match_o    (memory_match),
      .state_match_o     (state_match)
  );

  // Start in reset, with the registers that have no reset equal in both copies
  // Each register without a reset powers up with the same free value in both copies, so that any
  // difference at the ports comes from the fault alone.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
      assume (state_match);
    end
  end

  // Note a clock edge out of reset, which loads the memory event register
  logic loaded_q;

  always_ff @(posedge clk_i) begin
    loaded_q <= rst_ni;
  end

  // Hold the same state, the memory event register only once loaded
  always @(posedge clk_i) begin
    a_state_match : assert (state_match);
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // Drive the same ports, the memory counts only with their valid
      // The registers add the counts only in the cycle of the valid.
      a_ports_match : assert (ports_match);
      a_memory_match : assert (!memory_valid || memory_match);
      a_loaded_match : assert (!loaded_q || memory_match);
    end
  end

endmodule

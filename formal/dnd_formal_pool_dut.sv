// Buffer pool under proof

module dnd_formal_pool_dut (
    input logic clk_i,
    input logic rst_ni,
    input logic alloc_i,
    input logic fill_done_i,
    input logic fill_drop_i,
    input logic [dnd_pkg::BUF_ID_W-1:0] fill_buffer_i,
    input logic [dnd_pkg::ENGINE_W-1:0] fill_engine_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0] decode_done_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0][dnd_pkg::BUF_ID_W-1:0] decode_buffer_i,
    input logic drain_done_i,
    input logic [dnd_pkg::BUF_ID_W-1:0] drain_buffer_i,
    input logic ingest_valid_i,
    input dnd_pkg::buf_write_t ingest_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0] corr_valid_i,
    input dnd_pkg::buf_access_t [dnd_pkg::MAX_ENGINES-1:0] corr_i,
    input logic dma_valid_i,
    input dnd_pkg::buf_access_t dma_i,
    output logic free_valid_o,
    output logic [dnd_pkg::BUF_ID_W-1:0] free_buffer_o,
    output dnd_pkg::buf_state_e [dnd_pkg::BUF_COUNT-1:0] state_o,
    output logic [dnd_pkg::BUF_COUNT-1:0][dnd_pkg::ENGINE_W-1:0] engine_o,
    output logic [dnd_pkg::BUF_COUNT-1:0] clearing_o,
    output logic [dnd_pkg::BUF_COUNT-1:0][7:0] clear_row_o,
    output logic [dnd_pkg::BUF_COUNT-1:0] ram_req_o,
    output logic [dnd_pkg::BUF_COUNT-1:0] ram_write_o,
    output logic [dnd_pkg::BUF_COUNT-1:0][7:0] ram_row_o,
    output logic [dnd_pkg::BUF_COUNT-1:0][dnd_pkg::BUF_CODE_W-1:0] ram_wdata_o,
    output logic [dnd_pkg::BUF_COUNT-1:0][dnd_pkg::BUF_CODE_W-1:0] ram_rdata_o,
    output logic [dnd_pkg::BUF_COUNT-1:0] ingest_selected_o,
    output logic [dnd_pkg::BUF_COUNT-1:0][dnd_pkg::MAX_ENGINES-1:0] corr_selected_o,
    output logic [dnd_pkg::BUF_COUNT-1:0] dma_selected_o,
    output logic [dnd_pkg::MAX_ENGINES-1:0][dnd_pkg::BUF_CODE_W-1:0] corr_rdata_o,
    output logic [dnd_pkg::BUF_CODE_W-1:0] dma_rdata_o
);

  dnd_buffer_pool #(
      .BUILD(dnd_pkg::BUILD_SMALL)
  ) u_pool (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .free_valid_o   (free_valid_o),
      .free_buffer_o  (free_buffer_o),
      .alloc_i        (alloc_i),
      .fill_done_i    (fill_done_i),
      .fill_drop_i    (fill_drop_i),
      .fill_buffer_i  (fill_buffer_i),
      .fill_engine_i  (fill_engine_i),
      .decode_done_i  (decode_done_i),
      .decode_buffer_i(decode_buffer_i),
      .drain_done_i   (drain_done_i),
      .drain_buffer_i (drain_buffer_i),
      .state_o        (state_o),
      .ingest_valid_i (ingest_valid_i),
      .ingest_i       (ingest_i),
      .corr_valid_i   (corr_valid_i),
      .corr_i         (corr_i),
      .corr_rdata_o   (corr_rdata_o),
      .dma_valid_i    (dma_valid_i),
      .dma_i          (dma_i),
      .dma_rdata_o    (dma_rdata_o)
  );

  // Tap the clear and the memory port of each buffer
  // The small build fits a buffer in one macro, so macro 0 sees every access.
  assign clearing_o  = u_pool.clearing_q;
  assign clear_row_o = u_pool.clear_row_q;
  assign engine_o    = u_pool.engine_q;

  for (genvar buffer = 0; buffer < dnd_pkg::BUF_COUNT; buffer++) begin : g_tap
    assign ram_req_o[buffer]   = u_pool.g_buffer[buffer].g_macro[0].req;
    assign ram_write_o[buffer] = u_pool.g_buffer[buffer].g_macro[0].write;
    assign ram_row_o[buffer]   = u_pool.g_buffer[buffer].g_macro[0].row;
    assign ram_wdata_o[buffer] = u_pool.g_buffer[buffer].g_macro[0].wdata;
    assign ram_rdata_o[buffer] = u_pool.macro_rdata[buffer][0];
  end

  // Tap the port that the pool selects for each buffer
  for (genvar buffer = 0; buffer < dnd_pkg::BUF_COUNT; buffer++) begin : g_select
    assign ingest_selected_o[buffer] = u_pool.g_buffer[buffer].ingest_selected;
    assign corr_selected_o[buffer]   = u_pool.g_buffer[buffer].corr_selected;
    assign dma_selected_o[buffer]    = u_pool.g_buffer[buffer].dma_selected;
  end

endmodule

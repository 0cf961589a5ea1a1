// Corrector under proof

module dnd_formal_corrector_dut (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                [  dnd_pkg::BUF_ID_W-1:0] buffer_i,
    input  logic                                          raw_mode_i,
    input  logic                                          result_valid_i,
    input  dnd_pkg::result_t                              result_i,
    input  logic                [dnd_pkg::BUF_CODE_W-1:0] buf_rdata_i,
    input  dnd_pkg::syndromes_t                           col_rd_data_i,
    input  dnd_pkg::syndromes_t                           row_rd_syndrome_i,
    output logic                                          result_ready_o,
    output logic                                          done_valid_o,
    output logic                                          idle_o,
    output logic                                          running_o
);

  dnd_corrector #(
      .BUILD(dnd_pkg::BUILD_SMALL)
  ) u_corrector (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .buffer_i         (buffer_i),
      .raw_mode_i       (raw_mode_i),
      .result_valid_i   (result_valid_i),
      .result_ready_o   (result_ready_o),
      .result_i         (result_i),
      .buf_valid_o      (),
      .buf_o            (),
      .buf_rdata_i      (buf_rdata_i),
      .col_rd_valid_o   (),
      .col_rd_index_o   (),
      .col_rd_data_i    (col_rd_data_i),
      .col_wr_valid_o   (),
      .col_wr_index_o   (),
      .col_wr_data_o    (),
      .row_rd_valid_o   (),
      .row_rd_index_o   (),
      .row_rd_syndrome_i(row_rd_syndrome_i),
      .row_wr_valid_o   (),
      .row_wr_index_o   (),
      .row_wr_syndrome_o(),
      .done_valid_o     (done_valid_o),
      .done_o           (),
      .idle_o           (idle_o)
  );

  assign running_o = u_corrector.running_q;

endmodule

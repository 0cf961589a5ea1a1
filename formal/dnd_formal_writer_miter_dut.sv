// Ingest writer and its planted fault side by side

module dnd_formal_writer_miter_dut (
    input  logic                                                                      clk_i,
    input  logic                                                                      rst_ni,
    input  logic                                                                      in_valid_i,
    input  dnd_ingest_pkg::release_t                                                  in_i,
    input  logic                     [     dnd_pkg::SYM_W-1:0]                        in_data_i,
    input  logic                     [dnd_pkg::BANK_COUNT-1:0][dnd_pkg::BUF_ID_W-1:0] buffer_i,
    input  logic                     [dnd_pkg::BANK_COUNT-1:0]                        raw_mode_i,
    input  dnd_pkg::inject_cfg_t     [dnd_pkg::BANK_COUNT-1:0]                        inject_i,
    output logic                                                                      valid_match_o,
    output logic                                                                      write_valid_o,
    output logic                                                                      write_match_o,
    output logic                                                                      busy_match_o,
    output logic                                                                      word_match_o,
    output logic                                                                      bank_match_o
);

  logic                [dnd_pkg::BANK_COUNT-1:0] reference_busy;
  logic                                          reference_valid;
  dnd_pkg::buf_write_t                           reference_write;
  logic                [dnd_pkg::BANK_COUNT-1:0] mutant_busy;
  logic                                          mutant_valid;
  dnd_pkg::buf_write_t                           mutant_write;

  dnd_ingest_writer u_reference (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (in_valid_i),
      .in_i         (in_i),
      .in_data_i    (in_data_i),
      .buffer_i     (buffer_i),
      .raw_mode_i   (raw_mode_i),
      .inject_i     (inject_i),
      .write_valid_o(reference_valid),
      .write_o      (reference_write),
      .busy_o       (reference_busy)
  );

  dnd_ingest_writer_mutant u_mutant (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (in_valid_i),
      .in_i         (in_i),
      .in_data_i    (in_data_i),
      .buffer_i     (buffer_i),
      .raw_mode_i   (raw_mode_i),
      .inject_i     (inject_i),
      .write_valid_o(mutant_valid),
      .write_o      (mutant_write),
      .busy_o       (mutant_busy)
  );

  assign valid_match_o = reference_valid == mutant_valid;
  assign write_valid_o = reference_valid;
  assign write_match_o = reference_write == mutant_write;
  assign busy_match_o = reference_busy == mutant_busy;

  // Compare the word being gathered
  assign word_match_o = u_reference.word_valid_q == u_mutant.word_valid_q
                     && u_reference.word_end_q == u_mutant.word_end_q
                     && u_reference.word_bank_q == u_mutant.word_bank_q
                     && u_reference.word_addr_q == u_mutant.word_addr_q
                     && u_reference.word_data_q == u_mutant.word_data_q;
  assign bank_match_o = u_reference.write_bank_q == u_mutant.write_bank_q;

endmodule

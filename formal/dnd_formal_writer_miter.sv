// Ingest writer reset-value equivalence

module dnd_formal_writer_miter (
    input logic                                                                      clk_i,
    input logic                                                                      rst_ni,
    input logic                                                                      in_valid_i,
    input dnd_ingest_pkg::release_t                                                  in_i,
    input logic                     [     dnd_pkg::SYM_W-1:0]                        in_data_i,
    input logic                     [dnd_pkg::BANK_COUNT-1:0][dnd_pkg::BUF_ID_W-1:0] buffer_i,
    input logic                     [dnd_pkg::BANK_COUNT-1:0]                        raw_mode_i,
    input dnd_pkg::inject_cfg_t     [dnd_pkg::BANK_COUNT-1:0]                        inject_i
);

  logic valid_match;
  logic write_valid;
  logic write_match;
  logic busy_match;
  logic word_match;
  logic bank_match;

  dnd_formal_writer_miter_dut u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (in_valid_i),
      .in_i         (in_i),
      .in_data_i    (in_data_i),
      .buffer_i     (buffer_i),
      .raw_mode_i   (raw_mode_i),
      .inject_i     (inject_i),
      .valid_match_o(valid_match),
      .write_valid_o(write_valid),
      .write_match_o(write_match),
      .busy_match_o (busy_match),
      .word_match_o (word_match),
      .bank_match_o (bank_match)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // Drive the same outputs, the payload only with its valid
      // The buffer pool and the top level read the payload only while the write is valid.
      a_valid_match : assert (valid_match);
      a_write_match : assert (!write_valid || write_match);
      a_busy_match : assert (busy_match);

      // Hold the same word and bank
      a_word_match : assert (word_match);
      a_bank_match : assert (bank_match);
    end
  end

endmodule

// Ingest reset equivalence

module dnd_formal_ingest_miter #(
    parameter bit COMPARE_ENGINE = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input dnd_pkg::data_req_t data_req_i,
    input dnd_pkg::header_req_t header_req_i,
    input dnd_pkg::cfg_t cfg_i,
    input logic [dnd_pkg::MAX_STREAMS-1:0] ring_pending_i,
    input logic [dnd_pkg::MAX_STREAMS-1:0] ring_epoch_i,
    input dnd_pkg::time_t now_i,
    input logic free_valid_i,
    input logic [dnd_pkg::BUF_ID_W-1:0] free_buffer_i,
    input dnd_pkg::syndromes_t col_rd_data_i,
    input logic first_job_ready_i,
    input logic first_result_valid_i,
    input dnd_pkg::result_t first_result_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0] engine_release_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0] engine_release_soon_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0] bank_release_valid_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0][dnd_pkg::BANK_W-1:0] bank_release_i,
    input logic drop_room_i
);

  logic out_match;
  logic storage_match;
  logic control_match;
  logic admission_match;
  logic framer_match;
  logic row_syndrome_match;
  logic first_pass_match;
  logic row_fifo_match;
  logic col_accum_match;
  logic writer_match;
  logic lost_walker_match;
  logic tally_match;
  logic admit;
  logic [dnd_pkg::BANK_W-1:0] free_bank;
  dnd_pkg::inject_cfg_t [dnd_pkg::BANK_COUNT-1:0] reference_inject;
  dnd_pkg::inject_cfg_t [dnd_pkg::BANK_COUNT-1:0] mutant_inject;
  logic [dnd_pkg::BANK_COUNT-1:0] timer_active;
  logic [dnd_pkg::BANK_COUNT-1:0] loaded_q;
  logic [dnd_pkg::BANK_COUNT-1:0][dnd_pkg::ENGINE_W-1:0] reference_engine;
  logic [dnd_pkg::BANK_COUNT-1:0][dnd_pkg::ENGINE_W-1:0] mutant_engine;

  dnd_formal_ingest_miter_dut u_dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .data_req_i           (data_req_i),
      .header_req_i         (header_req_i),
      .cfg_i                (cfg_i),
      .ring_pending_i       (ring_pending_i),
      .ring_epoch_i         (ring_epoch_i),
      .now_i                (now_i),
      .free_valid_i         (free_valid_i),
      .free_buffer_i        (free_buffer_i),
      .col_rd_data_i        (col_rd_data_i),
      .first_job_ready_i    (first_job_ready_i),
      .first_result_valid_i (first_result_valid_i),
      .first_result_i       (first_result_i),
      .engine_release_i     (engine_release_i),
      .engine_release_soon_i(engine_release_soon_i),
      .bank_release_valid_i (bank_release_valid_i),
      .bank_release_i       (bank_release_i),
      .drop_room_i          (drop_room_i),
      .out_match_o          (out_match),
      .storage_match_o      (storage_match),
      .control_match_o      (control_match),
      .admission_match_o    (admission_match),
      .framer_match_o       (framer_match),
      .row_syndrome_match_o (row_syndrome_match),
      .first_pass_match_o   (first_pass_match),
      .row_fifo_match_o     (row_fifo_match),
      .col_accum_match_o    (col_accum_match),
      .writer_match_o       (writer_match),
      .lost_walker_match_o  (lost_walker_match),
      .tally_match_o        (tally_match),
      .admit_o              (admit),
      .free_bank_o          (free_bank),
      .reference_inject_o   (reference_inject),
      .mutant_inject_o      (mutant_inject),
      .timer_active_o       (timer_active),
      .reference_engine_o   (reference_engine),
      .mutant_engine_o      (mutant_engine)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Power up the storage without reset with the same contents in both copies
  always_comb begin
    if (!started_q) assume (storage_match);
  end

  always @(posedge clk_i) begin
    // Drive the same outputs and hold the same state, in reset as well
    // The storage has no reset, so a copy that differed there during a reset would differ after it.
    a_out_match : assert (out_match);
    a_storage_match : assert (storage_match);
    a_control_match : assert (control_match);
    a_admission_match : assert (admission_match);
    a_framer_match : assert (framer_match);
    a_row_syndrome_match : assert (row_syndrome_match);
    a_first_pass_match : assert (first_pass_match);
    a_row_fifo_match : assert (row_fifo_match);
    a_col_accum_match : assert (col_accum_match);
    a_writer_match : assert (writer_match);
    a_lost_walker_match : assert (lost_walker_match);
    a_tally_match : assert (tally_match);
  end

  // Compare the engine choice or the test-flip settings
  if (COMPARE_ENGINE) begin : g_engine

    // Mark each bank once a tlast has loaded its engine choice
    // The choice is loaded in the same edge that starts the bank's hand-off timer, and it is read only
    // when the timer fires.
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        loaded_q <= '0;
      end else begin
        loaded_q <= loaded_q | timer_active;
      end
    end

    always @(posedge clk_i) begin
      a_inject_match : assert (reference_inject == mutant_inject);

      // Hold the same engine choice once loaded, and the two reset values before
      if (rst_ni) begin
        a_engine_match_0 :
        assert (loaded_q[0] || timer_active[0] ? reference_engine[0] == mutant_engine[0]
                                                  : reference_engine[0] == '0 && mutant_engine[0] == '1);
        a_engine_match_1 :
        assert (loaded_q[1] || timer_active[1] ? reference_engine[1] == mutant_engine[1]
                                                  : reference_engine[1] == '0 && mutant_engine[1] == '1);
        a_engine_match_2 :
        assert (loaded_q[2] || timer_active[2] ? reference_engine[2] == mutant_engine[2]
                                                  : reference_engine[2] == '0 && mutant_engine[2] == '1);
      end
    end

  end else begin : g_inject

    // Mark each bank once an admission has loaded its settings
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        loaded_q <= '0;
      end else if (admit) begin
        loaded_q[free_bank] <= 1'b1;
      end
    end

    always @(posedge clk_i) begin
      a_engine_match : assert (reference_engine == mutant_engine);

      // Hold the same settings once loaded, and the two reset values before
      // An all-ones setting names bit 255 twice, which lies past the 137 stored bits, so it flips
      // nothing, like the disabled all-zero setting.
      if (rst_ni) begin
        a_inject_match_0 :
        assert (loaded_q[0] ? reference_inject[0] == mutant_inject[0]
                                   : reference_inject[0] == '0 && mutant_inject[0] == '1);
        a_inject_match_1 :
        assert (loaded_q[1] ? reference_inject[1] == mutant_inject[1]
                                   : reference_inject[1] == '0 && mutant_inject[1] == '1);
        a_inject_match_2 :
        assert (loaded_q[2] ? reference_inject[2] == mutant_inject[2]
                                   : reference_inject[2] == '0 && mutant_inject[2] == '1);
      end
    end

  end

endmodule

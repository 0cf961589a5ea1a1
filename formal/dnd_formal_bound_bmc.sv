// Completion bound check from reset

module dnd_formal_bound_bmc (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input dnd_pkg::time_t                                now_i,
    input logic                                          handoff_valid_i,
    input dnd_pkg::handoff_t                             handoff_i,
    input dnd_pkg::syndromes_t                           col_rd_data_i,
    input dnd_pkg::syndromes_t                           row_rd_syndrome_i,
    input dnd_pkg::row_info_t                            row_rd_info_i,
    input dnd_pkg::bitmap_t                              row_nonzero_i,
    input dnd_pkg::bitmap_t                              col_nonzero_i,
    input dnd_pkg::bitmap_t                              row_lost_i,
    input logic                                          first_job_valid_i,
    input dnd_pkg::job_t                                 first_job_i,
    input logic                [dnd_pkg::BUF_CODE_W-1:0] buf_rdata_i,
    input dnd_pkg::syndromes_t                           corr_col_rd_data_i,
    input dnd_pkg::syndromes_t                           corr_row_rd_syndrome_i
);

  import dnd_pkg::*;

  localparam int unsigned COLS = BUILD_SMALL.cols;

  logic       first_job_ready;
  logic       decode_done;
  logic [2:0] state;
  logic       timing;
  logic       start;
  logic       finished;
  logic       first_pass;

  dnd_formal_pass_time_dut u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .now_i                 (now_i),
      .handoff_valid_i       (handoff_valid_i),
      .handoff_i             (handoff_i),
      .col_rd_data_i         (col_rd_data_i),
      .row_rd_syndrome_i     (row_rd_syndrome_i),
      .row_rd_info_i         (row_rd_info_i),
      .row_nonzero_i         (row_nonzero_i),
      .col_nonzero_i         (col_nonzero_i),
      .row_lost_i            (row_lost_i),
      .first_job_valid_i     (first_job_valid_i),
      .first_job_i           (first_job_i),
      .buf_rdata_i           (buf_rdata_i),
      .corr_col_rd_data_i    (corr_col_rd_data_i),
      .corr_row_rd_syndrome_i(corr_row_rd_syndrome_i),
      .first_job_ready_o     (first_job_ready),
      .decode_done_o         (decode_done),
      .state_o               (state),
      .timing_o              (timing),
      .start_o               (start),
      .finished_o            (finished),
      .first_pass_o          (first_pass)
  );

  // Start in reset, and hold reset released afterwards
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // Hand off one block at a time with a legal pass count
  always_comb begin
    if (rst_ni && start) begin
      assume (state == 3'd0 && !timing);
      assume (handoff_i.passes != '0 && int'(handoff_i.passes) <= max_passes(BUILD_SMALL));
    end
  end

  // Offer a pass-1 row of the next blocks at most once per row time, held until taken
  logic [7:0] since_offer_q = '0;
  logic       offered_q = 1'b0;
  logic       offer;

  assign offer = first_job_valid_i && !offered_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      offered_q     <= 1'b0;
      since_offer_q <= 8'(COLS);
    end else begin
      offered_q <= first_job_valid_i && !first_job_ready;
      if (offer) begin
        since_offer_q <= 8'd1;
      end else if (since_offer_q < 8'(COLS)) begin
        since_offer_q <= since_offer_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (offered_q) assume (first_job_valid_i);
      if (offer) assume (since_offer_q == 8'(COLS));
      assume (first_job_i.first_pass && first_job_i.kind == CW_ROW);
      assume (int'(first_job_i.erasure_count) <= BUILD_SMALL.row_parity);
    end
  end

  // Offer no pass-1 rows to an engine without the port, as at the top level
  always_comb begin
    if (rst_ni && !first_pass) assume (!first_job_valid_i);
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // Finish every pass and the counts by decode-complete
      a_finished_before_complete : assert (!decode_done || finished);
    end
  end

endmodule

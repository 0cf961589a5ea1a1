// Absent engine tie-off equivalence

module dnd_formal_top_tie_miter (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       bind_valid_i,
    input logic                [ dnd_pkg::BANK_W-1:0] bind_bank_i,
    input logic                                       fill_col_rd_valid_i,
    input logic                [ dnd_pkg::BANK_W-1:0] fill_col_rd_bank_i,
    input logic                [dnd_pkg::INDEX_W-1:0] fill_col_rd_index_i,
    input logic                                       fill_col_wr_valid_i,
    input logic                [ dnd_pkg::BANK_W-1:0] fill_col_wr_bank_i,
    input logic                [dnd_pkg::INDEX_W-1:0] fill_col_wr_index_i,
    input dnd_pkg::syndromes_t                        fill_col_wr_data_i,
    input logic                                       fill_row_wr_valid_i,
    input logic                [ dnd_pkg::BANK_W-1:0] fill_row_wr_bank_i,
    input logic                [dnd_pkg::INDEX_W-1:0] fill_row_wr_index_i,
    input dnd_pkg::syndromes_t                        fill_row_wr_syndrome_i,
    input dnd_pkg::row_info_t                         fill_row_wr_info_i,
    input logic                                       fill_lost_valid_i,
    input logic                [ dnd_pkg::BANK_W-1:0] fill_lost_bank_i,
    input logic                [dnd_pkg::INDEX_W-1:0] fill_lost_index_i,
    input logic                                       fill_missing_valid_i,
    input logic                [ dnd_pkg::BANK_W-1:0] fill_missing_bank_i,
    input logic                [  dnd_pkg::INDEX_W:0] fill_missing_from_i,
    input logic                                       decode_valid_i,
    input logic                [ dnd_pkg::BANK_W-1:0] decode_bank_i,
    input logic                                       sched_col_rd_valid_i,
    input logic                [dnd_pkg::INDEX_W-1:0] sched_col_rd_index_i,
    input logic                                       sched_row_rd_valid_i,
    input logic                [dnd_pkg::INDEX_W-1:0] sched_row_rd_index_i,
    input logic                                       corr_col_rd_valid_i,
    input logic                [dnd_pkg::INDEX_W-1:0] corr_col_rd_index_i,
    input logic                                       corr_col_wr_valid_i,
    input logic                [dnd_pkg::INDEX_W-1:0] corr_col_wr_index_i,
    input dnd_pkg::syndromes_t                        corr_col_wr_data_i,
    input logic                                       corr_row_rd_valid_i,
    input logic                [dnd_pkg::INDEX_W-1:0] corr_row_rd_index_i,
    input logic                                       corr_row_wr_valid_i,
    input logic                [dnd_pkg::INDEX_W-1:0] corr_row_wr_index_i,
    input dnd_pkg::syndromes_t                        corr_row_wr_syndrome_i,
    input logic                                       lost_clear_i
);

  logic ports_match;
  logic state_match;

  dnd_formal_top_tie_miter_dut u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .bind_valid_i          (bind_valid_i),
      .bind_bank_i           (bind_bank_i),
      .fill_col_rd_valid_i   (fill_col_rd_valid_i),
      .fill_col_rd_bank_i    (fill_col_rd_bank_i),
      .fill_col_rd_index_i   (fill_col_rd_index_i),
      .fill_col_wr_valid_i   (fill_col_wr_valid_i),
      .fill_col_wr_bank_i    (fill_col_wr_bank_i),
      .fill_col_wr_index_i   (fill_col_wr_index_i),
      .fill_col_wr_data_i    (fill_col_wr_data_i),
      .fill_row_wr_valid_i   (fill_row_wr_valid_i),
      .fill_row_wr_bank_i    (fill_row_wr_bank_i),
      .fill_row_wr_index_i   (fill_row_wr_index_i),
      .fill_row_wr_syndrome_i(fill_row_wr_syndrome_i),
      .fill_row_wr_info_i    (fill_row_wr_info_i),
      .fill_lost_valid_i     (fill_lost_valid_i),
      .fill_lost_bank_i      (fill_lost_bank_i),
      .fill_lost_index_i     (fill_lost_index_i),
      .fill_missing_valid_i  (fill_missing_valid_i),
      .fill_missing_bank_i   (fill_missing_bank_i),
      .fill_missing_from_i   (fill_missing_from_i),
      .decode_valid_i        (decode_valid_i),
      .decode_bank_i         (decode_bank_i),
      .sched_col_rd_valid_i  (sched_col_rd_valid_i),
      .sched_col_rd_index_i  (sched_col_rd_index_i),
      .sched_row_rd_valid_i  (sched_row_rd_valid_i),
      .sched_row_rd_index_i  (sched_row_rd_index_i),
      .corr_col_rd_valid_i   (corr_col_rd_valid_i),
      .corr_col_rd_index_i   (corr_col_rd_index_i),
      .corr_col_wr_valid_i   (corr_col_wr_valid_i),
      .corr_col_wr_index_i   (corr_col_wr_index_i),
      .corr_col_wr_data_i    (corr_col_wr_data_i),
      .corr_row_rd_valid_i   (corr_row_rd_valid_i),
      .corr_row_rd_index_i   (corr_row_rd_index_i),
      .corr_row_wr_valid_i   (corr_row_wr_valid_i),
      .corr_row_wr_index_i   (corr_row_wr_index_i),
      .corr_row_wr_syndrome_i(corr_row_wr_syndrome_i),
      .lost_clear_i          (lost_clear_i),
      .ports_match_o         (ports_match),
      .state_match_o         (state_match)
  );

  // Start in reset, with the memories that have no reset equal in both copies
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

  // Hold the same state, in reset as well, because the memories keep their words through a reset
  always @(posedge clk_i) begin
    a_state_match : assert (state_match);
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      a_ports_match : assert (ports_match);
    end
  end

endmodule

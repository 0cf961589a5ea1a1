// Syndrome store and its planted fault side by side

module dnd_formal_store_miter_dut (
    input logic clk_i,
    input logic rst_ni,
    input logic bind_valid_i,
    input logic [dnd_pkg::BANK_W-1:0] bind_bank_i,
    input logic fill_col_rd_valid_i,
    input logic [dnd_pkg::BANK_W-1:0] fill_col_rd_bank_i,
    input logic [dnd_pkg::INDEX_W-1:0] fill_col_rd_index_i,
    input logic fill_col_wr_valid_i,
    input logic [dnd_pkg::BANK_W-1:0] fill_col_wr_bank_i,
    input logic [dnd_pkg::INDEX_W-1:0] fill_col_wr_index_i,
    input dnd_pkg::syndromes_t fill_col_wr_data_i,
    input logic fill_row_wr_valid_i,
    input logic [dnd_pkg::BANK_W-1:0] fill_row_wr_bank_i,
    input logic [dnd_pkg::INDEX_W-1:0] fill_row_wr_index_i,
    input dnd_pkg::syndromes_t fill_row_wr_syndrome_i,
    input dnd_pkg::row_info_t fill_row_wr_info_i,
    input logic fill_lost_valid_i,
    input logic [dnd_pkg::BANK_W-1:0] fill_lost_bank_i,
    input logic [dnd_pkg::INDEX_W-1:0] fill_lost_index_i,
    input logic fill_missing_valid_i,
    input logic [dnd_pkg::BANK_W-1:0] fill_missing_bank_i,
    input logic [dnd_pkg::INDEX_W:0] fill_missing_from_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0] decode_valid_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0][dnd_pkg::BANK_W-1:0] decode_bank_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0] sched_col_rd_valid_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0][dnd_pkg::INDEX_W-1:0] sched_col_rd_index_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0] sched_row_rd_valid_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0][dnd_pkg::INDEX_W-1:0] sched_row_rd_index_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0] corr_col_rd_valid_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0][dnd_pkg::INDEX_W-1:0] corr_col_rd_index_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0] corr_col_wr_valid_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0][dnd_pkg::INDEX_W-1:0] corr_col_wr_index_i,
    input dnd_pkg::syndromes_t [dnd_pkg::MAX_ENGINES-1:0] corr_col_wr_data_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0] corr_row_rd_valid_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0][dnd_pkg::INDEX_W-1:0] corr_row_rd_index_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0] corr_row_wr_valid_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0][dnd_pkg::INDEX_W-1:0] corr_row_wr_index_i,
    input dnd_pkg::syndromes_t [dnd_pkg::MAX_ENGINES-1:0] corr_row_wr_syndrome_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0] lost_clear_i,
    output logic ports_match_o,
    output logic state_match_o,
    output logic [dnd_pkg::MAX_ENGINES-1:0] row_return_valid_o,
    output logic [dnd_pkg::MAX_ENGINES-1:0][dnd_pkg::BANK_W-1:0] reference_row_bank_o,
    output logic [dnd_pkg::MAX_ENGINES-1:0][dnd_pkg::BANK_W-1:0] mutant_row_bank_o
);

  import dnd_pkg::*;

  typedef struct packed {
    syndromes_t                   fill_col_rd_data;
    syndromes_t [MAX_ENGINES-1:0] sched_col_rd_data;
    syndromes_t [MAX_ENGINES-1:0] sched_row_rd_syndrome;
    row_info_t [MAX_ENGINES-1:0]  sched_row_rd_info;
    syndromes_t [MAX_ENGINES-1:0] corr_col_rd_data;
    syndromes_t [MAX_ENGINES-1:0] corr_row_rd_syndrome;
    bitmap_t [MAX_ENGINES-1:0]    row_nonzero;
    bitmap_t [MAX_ENGINES-1:0]    col_nonzero;
    bitmap_t [MAX_ENGINES-1:0]    row_lost;
  } ports_t;

  ports_t reference;
  ports_t mutant;

  dnd_syndrome_store #(
      .BUILD(BUILD_SMALL)
  ) u_reference (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .bind_valid_i           (bind_valid_i),
      .bind_bank_i            (bind_bank_i),
      .fill_col_rd_valid_i    (fill_col_rd_valid_i),
      .fill_col_rd_bank_i     (fill_col_rd_bank_i),
      .fill_col_rd_index_i    (fill_col_rd_index_i),
      .fill_col_rd_data_o     (reference.fill_col_rd_data),
      .fill_col_wr_valid_i    (fill_col_wr_valid_i),
      .fill_col_wr_bank_i     (fill_col_wr_bank_i),
      .fill_col_wr_index_i    (fill_col_wr_index_i),
      .fill_col_wr_data_i     (fill_col_wr_data_i),
      .fill_row_wr_valid_i    (fill_row_wr_valid_i),
      .fill_row_wr_bank_i     (fill_row_wr_bank_i),
      .fill_row_wr_index_i    (fill_row_wr_index_i),
      .fill_row_wr_syndrome_i (fill_row_wr_syndrome_i),
      .fill_row_wr_info_i     (fill_row_wr_info_i),
      .fill_lost_valid_i      (fill_lost_valid_i),
      .fill_lost_bank_i       (fill_lost_bank_i),
      .fill_lost_index_i      (fill_lost_index_i),
      .fill_missing_valid_i   (fill_missing_valid_i),
      .fill_missing_bank_i    (fill_missing_bank_i),
      .fill_missing_from_i    (fill_missing_from_i),
      .decode_valid_i         (decode_valid_i),
      .decode_bank_i          (decode_bank_i),
      .sched_col_rd_valid_i   (sched_col_rd_valid_i),
      .sched_col_rd_index_i   (sched_col_rd_index_i),
      .sched_col_rd_data_o    (reference.sched_col_rd_data),
      .sched_row_rd_valid_i   (sched_row_rd_valid_i),
      .sched_row_rd_index_i   (sched_row_rd_index_i),
      .sched_row_rd_syndrome_o(reference.sched_row_rd_syndrome),
      .sched_row_rd_info_o    (reference.sched_row_rd_info),
      .corr_col_rd_valid_i    (corr_col_rd_valid_i),
      .corr_col_rd_index_i    (corr_col_rd_index_i),
      .corr_col_rd_data_o     (reference.corr_col_rd_data),
      .corr_col_wr_valid_i    (corr_col_wr_valid_i),
      .corr_col_wr_index_i    (corr_col_wr_index_i),
      .corr_col_wr_data_i     (corr_col_wr_data_i),
      .corr_row_rd_valid_i    (corr_row_rd_valid_i),
      .corr_row_rd_index_i    (corr_row_rd_index_i),
      .corr_row_rd_syndrome_o (reference.corr_row_rd_syndrome),
      .corr_row_wr_valid_i    (corr_row_wr_valid_i),
      .corr_row_wr_index_i    (corr_row_wr_index_i),
      .corr_row_wr_syndrome_i (corr_row_wr_syndrome_i),
      .lost_clear_i           (lost_clear_i),
      .row_nonzero_o          (reference.row_nonzero),
      .col_nonzero_o          (reference.col_nonzero),
      .row_lost_o             (reference.row_lost)
  );

  dnd_syndrome_store_mutant #(
      .BUILD(BUILD_SMALL)
  ) u_mutant (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .bind_valid_i           (bind_valid_i),
      .bind_bank_i            (bind_bank_i),
      .fill_col_rd_valid_i    (fill_col_rd_valid_i),
      .fill_col_rd_bank_i     (fill_col_rd_bank_i),
      .fill_col_rd_index_i    (fill_col_rd_index_i),
      .fill_col_rd_data_o     (mutant.fill_col_rd_data),
      .fill_col_wr_valid_i    (fill_col_wr_valid_i),
      .fill_col_wr_bank_i     (fill_col_wr_bank_i),
      .fill_col_wr_index_i    (fill_col_wr_index_i),
      .fill_col_wr_data_i     (fill_col_wr_data_i),
      .fill_row_wr_valid_i    (fill_row_wr_valid_i),
      .fill_row_wr_bank_i     (fill_row_wr_bank_i),
      .fill_row_wr_index_i    (fill_row_wr_index_i),
      .fill_row_wr_syndrome_i (fill_row_wr_syndrome_i),
      .fill_row_wr_info_i     (fill_row_wr_info_i),
      .fill_lost_valid_i      (fill_lost_valid_i),
      .fill_lost_bank_i       (fill_lost_bank_i),
      .fill_lost_index_i      (fill_lost_index_i),
      .fill_missing_valid_i   (fill_missing_valid_i),
      .fill_missing_bank_i    (fill_missing_bank_i),
      .fill_missing_from_i    (fill_missing_from_i),
      .decode_valid_i         (decode_valid_i),
      .decode_bank_i          (decode_bank_i),
      .sched_col_rd_valid_i   (sched_col_rd_valid_i),
      .sched_col_rd_index_i   (sched_col_rd_index_i),
      .sched_col_rd_data_o    (mutant.sched_col_rd_data),
      .sched_row_rd_valid_i   (sched_row_rd_valid_i),
      .sched_row_rd_index_i   (sched_row_rd_index_i),
      .sched_row_rd_syndrome_o(mutant.sched_row_rd_syndrome),
      .sched_row_rd_info_o    (mutant.sched_row_rd_info),
      .corr_col_rd_valid_i    (corr_col_rd_valid_i),
      .corr_col_rd_index_i    (corr_col_rd_index_i),
      .corr_col_rd_data_o     (mutant.corr_col_rd_data),
      .corr_col_wr_valid_i    (corr_col_wr_valid_i),
      .corr_col_wr_index_i    (corr_col_wr_index_i),
      .corr_col_wr_data_i     (corr_col_wr_data_i),
      .corr_row_rd_valid_i    (corr_row_rd_valid_i),
      .corr_row_rd_index_i    (corr_row_rd_index_i),
      .corr_row_rd_syndrome_o (mutant.corr_row_rd_syndrome),
      .corr_row_wr_valid_i    (corr_row_wr_valid_i),
      .corr_row_wr_index_i    (corr_row_wr_index_i),
      .corr_row_wr_syndrome_i (corr_row_wr_syndrome_i),
      .lost_clear_i           (lost_clear_i),
      .row_nonzero_o          (mutant.row_nonzero),
      .col_nonzero_o          (mutant.col_nonzero),
      .row_lost_o             (mutant.row_lost)
  );

  assign ports_match_o = reference == mutant;

  // Compare the entry flags and the fill read return
  logic flag_match;

  assign flag_match = u_reference.col_valid_q == u_mutant.col_valid_q
                   && u_reference.col_nonzero_q == u_mutant.col_nonzero_q
                   && u_reference.row_valid_q == u_mutant.row_valid_q
                   && u_reference.row_nonzero_q == u_mutant.row_nonzero_q
                   && u_reference.info_valid_q == u_mutant.info_valid_q
                   && u_reference.lost_q == u_mutant.lost_q
                   && u_reference.fill_col_bank_q == u_mutant.fill_col_bank_q
                   && u_reference.fill_col_valid_q == u_mutant.fill_col_valid_q;

  // Compare the engine read returns, the row bank apart
  logic [MAX_ENGINES-1:0] engine_match;

  for (genvar engine = 0; engine < MAX_ENGINES; engine++) begin : g_engine
    assign engine_match[engine] =
        u_reference.g_engine[engine].g_built.sched_col_bank_q
            == u_mutant.g_engine[engine].g_built.sched_col_bank_q
        && u_reference.g_engine[engine].g_built.sched_col_valid_q
            == u_mutant.g_engine[engine].g_built.sched_col_valid_q
        && u_reference.g_engine[engine].g_built.sched_row_valid_q
            == u_mutant.g_engine[engine].g_built.sched_row_valid_q
        && u_reference.g_engine[engine].g_built.sched_info_valid_q
            == u_mutant.g_engine[engine].g_built.sched_info_valid_q
        && u_reference.g_engine[engine].g_built.corr_col_bank_q
            == u_mutant.g_engine[engine].g_built.corr_col_bank_q
        && u_reference.g_engine[engine].g_built.corr_col_valid_q
            == u_mutant.g_engine[engine].g_built.corr_col_valid_q
        && u_reference.g_engine[engine].g_built.corr_row_bank_q
            == u_mutant.g_engine[engine].g_built.corr_row_bank_q
        && u_reference.g_engine[engine].g_built.corr_row_valid_q
            == u_mutant.g_engine[engine].g_built.corr_row_valid_q;

    assign row_return_valid_o[engine] = u_reference.g_engine[engine].g_built.sched_row_valid_q
        || u_reference.g_engine[engine].g_built.sched_info_valid_q;
    assign reference_row_bank_o[engine] = u_reference.g_engine[engine].g_built.sched_row_bank_q;
    assign mutant_row_bank_o[engine] = u_mutant.g_engine[engine].g_built.sched_row_bank_q;
  end

  // Compare the bank memories word by word, with their read registers
  localparam int unsigned BANKS = syndrome_banks(BUILD_SMALL);

  logic [BANKS-1:0] memory_match;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    always_comb begin
      memory_match[bank] =
          u_reference.g_bank[bank].u_col_ram.g_flops.read_data_q
              == u_mutant.g_bank[bank].u_col_ram.g_flops.read_data_q
          && u_reference.g_bank[bank].u_row_ram.g_flops.read_data_q
              == u_mutant.g_bank[bank].u_row_ram.g_flops.read_data_q
          && u_reference.g_bank[bank].u_info_ram.g_flops.read_data_q
              == u_mutant.g_bank[bank].u_info_ram.g_flops.read_data_q;
      for (int col = 0; col < BUILD_SMALL.cols; col++) begin
        memory_match[bank] &= u_reference.g_bank[bank].u_col_ram.g_flops.memory[col]
            == u_mutant.g_bank[bank].u_col_ram.g_flops.memory[col];
      end
      for (int row = 0; row < BUILD_SMALL.rows; row++) begin
        memory_match[bank] &= u_reference.g_bank[bank].u_row_ram.g_flops.memory[row]
            == u_mutant.g_bank[bank].u_row_ram.g_flops.memory[row]
            && u_reference.g_bank[bank].u_info_ram.g_flops.memory[row]
            == u_mutant.g_bank[bank].u_info_ram.g_flops.memory[row];
      end
    end
  end

  assign state_match_o = flag_match && engine_match == '1 && memory_match == '1;

endmodule

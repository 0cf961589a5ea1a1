// Absent engine tie-off and the syndrome store

module dnd_formal_top_tie_miter_dut (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       bind_valid_i,
    input  logic                [ dnd_pkg::BANK_W-1:0] bind_bank_i,
    input  logic                                       fill_col_rd_valid_i,
    input  logic                [ dnd_pkg::BANK_W-1:0] fill_col_rd_bank_i,
    input  logic                [dnd_pkg::INDEX_W-1:0] fill_col_rd_index_i,
    input  logic                                       fill_col_wr_valid_i,
    input  logic                [ dnd_pkg::BANK_W-1:0] fill_col_wr_bank_i,
    input  logic                [dnd_pkg::INDEX_W-1:0] fill_col_wr_index_i,
    input  dnd_pkg::syndromes_t                        fill_col_wr_data_i,
    input  logic                                       fill_row_wr_valid_i,
    input  logic                [ dnd_pkg::BANK_W-1:0] fill_row_wr_bank_i,
    input  logic                [dnd_pkg::INDEX_W-1:0] fill_row_wr_index_i,
    input  dnd_pkg::syndromes_t                        fill_row_wr_syndrome_i,
    input  dnd_pkg::row_info_t                         fill_row_wr_info_i,
    input  logic                                       fill_lost_valid_i,
    input  logic                [ dnd_pkg::BANK_W-1:0] fill_lost_bank_i,
    input  logic                [dnd_pkg::INDEX_W-1:0] fill_lost_index_i,
    input  logic                                       fill_missing_valid_i,
    input  logic                [ dnd_pkg::BANK_W-1:0] fill_missing_bank_i,
    input  logic                [  dnd_pkg::INDEX_W:0] fill_missing_from_i,
    input  logic                                       decode_valid_i,
    input  logic                [ dnd_pkg::BANK_W-1:0] decode_bank_i,
    input  logic                                       sched_col_rd_valid_i,
    input  logic                [dnd_pkg::INDEX_W-1:0] sched_col_rd_index_i,
    input  logic                                       sched_row_rd_valid_i,
    input  logic                [dnd_pkg::INDEX_W-1:0] sched_row_rd_index_i,
    input  logic                                       corr_col_rd_valid_i,
    input  logic                [dnd_pkg::INDEX_W-1:0] corr_col_rd_index_i,
    input  logic                                       corr_col_wr_valid_i,
    input  logic                [dnd_pkg::INDEX_W-1:0] corr_col_wr_index_i,
    input  dnd_pkg::syndromes_t                        corr_col_wr_data_i,
    input  logic                                       corr_row_rd_valid_i,
    input  logic                [dnd_pkg::INDEX_W-1:0] corr_row_rd_index_i,
    input  logic                                       corr_row_wr_valid_i,
    input  logic                [dnd_pkg::INDEX_W-1:0] corr_row_wr_index_i,
    input  dnd_pkg::syndromes_t                        corr_row_wr_syndrome_i,
    input  logic                                       lost_clear_i,
    output logic                                       ports_match_o,
    output logic                                       state_match_o
);

  import dnd_pkg::*;

  localparam build_t BUILD = '{
      rows: BUILD_SMALL.rows,
      cols: BUILD_SMALL.cols,
      row_parity: BUILD_SMALL.row_parity,
      col_parity: BUILD_SMALL.col_parity,
      chien_lanes: BUILD_SMALL.chien_lanes,
      streams: BUILD_SMALL.streams,
      engines: 1
  };
  localparam int unsigned BANKS = syndrome_banks(BUILD);

  // Build both top levels with one engine, only for the tie-offs of the absent engine
  dnd_top #(
      .ROWS       (BUILD.rows),
      .COLS       (BUILD.cols),
      .ROW_PARITY (BUILD.row_parity),
      .COL_PARITY (BUILD.col_parity),
      .CHIEN_LANES(BUILD.chien_lanes),
      .STREAMS    (BUILD.streams),
      .ENGINES    (BUILD.engines)
  ) u_top_reference (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .data_req_i  ('0),
      .data_rsp_o  (),
      .header_req_i('0),
      .header_rsp_o(),
      .axi_req_o   (),
      .axi_rsp_i   ('0),
      .apb_req_i   ('0),
      .apb_rsp_o   (),
      .irq_o       (),
      .sync_i      (1'b0)
  );

  dnd_top_mutant #(
      .ROWS       (BUILD.rows),
      .COLS       (BUILD.cols),
      .ROW_PARITY (BUILD.row_parity),
      .COL_PARITY (BUILD.col_parity),
      .CHIEN_LANES(BUILD.chien_lanes),
      .STREAMS    (BUILD.streams),
      .ENGINES    (BUILD.engines)
  ) u_top_mutant (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .data_req_i  ('0),
      .data_rsp_o  (),
      .header_req_i('0),
      .header_rsp_o(),
      .axi_req_o   (),
      .axi_rsp_i   ('0),
      .apb_req_i   ('0),
      .apb_rsp_o   (),
      .irq_o       (),
      .sync_i      (1'b0)
  );

  // Gather the engine ports, engine 0 from the free inputs and engine 1 from each top level
  typedef struct packed {
    logic [MAX_ENGINES-1:0]              decode_valid;
    logic [MAX_ENGINES-1:0][BANK_W-1:0]  decode_bank;
    logic [MAX_ENGINES-1:0]              sched_col_rd_valid;
    logic [MAX_ENGINES-1:0][INDEX_W-1:0] sched_col_rd_index;
    logic [MAX_ENGINES-1:0]              sched_row_rd_valid;
    logic [MAX_ENGINES-1:0][INDEX_W-1:0] sched_row_rd_index;
    logic [MAX_ENGINES-1:0]              corr_col_rd_valid;
    logic [MAX_ENGINES-1:0][INDEX_W-1:0] corr_col_rd_index;
    logic [MAX_ENGINES-1:0]              corr_col_wr_valid;
    logic [MAX_ENGINES-1:0][INDEX_W-1:0] corr_col_wr_index;
    syndromes_t [MAX_ENGINES-1:0]        corr_col_wr_data;
    logic [MAX_ENGINES-1:0]              corr_row_rd_valid;
    logic [MAX_ENGINES-1:0][INDEX_W-1:0] corr_row_rd_index;
    logic [MAX_ENGINES-1:0]              corr_row_wr_valid;
    logic [MAX_ENGINES-1:0][INDEX_W-1:0] corr_row_wr_index;
    syndromes_t [MAX_ENGINES-1:0]        corr_row_wr_syndrome;
    logic [MAX_ENGINES-1:0]              lost_clear;
  } engine_ports_t;

  engine_ports_t reference_in;
  engine_ports_t mutant_in;

  always_comb begin
    reference_in = '0;
    reference_in.decode_valid[0] = decode_valid_i;
    reference_in.decode_bank[0] = decode_bank_i;
    reference_in.sched_col_rd_valid[0] = sched_col_rd_valid_i;
    reference_in.sched_col_rd_index[0] = sched_col_rd_index_i;
    reference_in.sched_row_rd_valid[0] = sched_row_rd_valid_i;
    reference_in.sched_row_rd_index[0] = sched_row_rd_index_i;
    reference_in.corr_col_rd_valid[0] = corr_col_rd_valid_i;
    reference_in.corr_col_rd_index[0] = corr_col_rd_index_i;
    reference_in.corr_col_wr_valid[0] = corr_col_wr_valid_i;
    reference_in.corr_col_wr_index[0] = corr_col_wr_index_i;
    reference_in.corr_col_wr_data[0] = corr_col_wr_data_i;
    reference_in.corr_row_rd_valid[0] = corr_row_rd_valid_i;
    reference_in.corr_row_rd_index[0] = corr_row_rd_index_i;
    reference_in.corr_row_wr_valid[0] = corr_row_wr_valid_i;
    reference_in.corr_row_wr_index[0] = corr_row_wr_index_i;
    reference_in.corr_row_wr_syndrome[0] = corr_row_wr_syndrome_i;
    reference_in.lost_clear[0] = lost_clear_i;
    mutant_in = reference_in;

    reference_in.decode_valid[1] = u_top_reference.decode_valid[1];
    reference_in.decode_bank[1] = u_top_reference.decode_bank[1];
    reference_in.sched_col_rd_valid[1] = u_top_reference.sched_col_rd_valid[1];
    reference_in.sched_col_rd_index[1] = u_top_reference.sched_col_rd_index[1];
    reference_in.sched_row_rd_valid[1] = u_top_reference.sched_row_rd_valid[1];
    reference_in.sched_row_rd_index[1] = u_top_reference.sched_row_rd_index[1];
    reference_in.corr_col_rd_valid[1] = u_top_reference.corr_col_rd_valid[1];
    reference_in.corr_col_rd_index[1] = u_top_reference.corr_col_rd_index[1];
    reference_in.corr_col_wr_valid[1] = u_top_reference.corr_col_wr_valid[1];
    reference_in.corr_col_wr_index[1] = u_top_reference.corr_col_wr_index[1];
    reference_in.corr_col_wr_data[1] = u_top_reference.corr_col_wr_data[1];
    reference_in.corr_row_rd_valid[1] = u_top_reference.corr_row_rd_valid[1];
    reference_in.corr_row_rd_index[1] = u_top_reference.corr_row_rd_index[1];
    reference_in.corr_row_wr_valid[1] = u_top_reference.corr_row_wr_valid[1];
    reference_in.corr_row_wr_index[1] = u_top_reference.corr_row_wr_index[1];
    reference_in.corr_row_wr_syndrome[1] = u_top_reference.corr_row_wr_syndrome[1];
    reference_in.lost_clear[1] = u_top_reference.lost_clear[1];

    mutant_in.decode_valid[1] = u_top_mutant.decode_valid[1];
    mutant_in.decode_bank[1] = u_top_mutant.decode_bank[1];
    mutant_in.sched_col_rd_valid[1] = u_top_mutant.sched_col_rd_valid[1];
    mutant_in.sched_col_rd_index[1] = u_top_mutant.sched_col_rd_index[1];
    mutant_in.sched_row_rd_valid[1] = u_top_mutant.sched_row_rd_valid[1];
    mutant_in.sched_row_rd_index[1] = u_top_mutant.sched_row_rd_index[1];
    mutant_in.corr_col_rd_valid[1] = u_top_mutant.corr_col_rd_valid[1];
    mutant_in.corr_col_rd_index[1] = u_top_mutant.corr_col_rd_index[1];
    mutant_in.corr_col_wr_valid[1] = u_top_mutant.corr_col_wr_valid[1];
    mutant_in.corr_col_wr_index[1] = u_top_mutant.corr_col_wr_index[1];
    mutant_in.corr_col_wr_data[1] = u_top_mutant.corr_col_wr_data[1];
    mutant_in.corr_row_rd_valid[1] = u_top_mutant.corr_row_rd_valid[1];
    mutant_in.corr_row_rd_index[1] = u_top_mutant.corr_row_rd_index[1];
    mutant_in.corr_row_wr_valid[1] = u_top_mutant.corr_row_wr_valid[1];
    mutant_in.corr_row_wr_index[1] = u_top_mutant.corr_row_wr_index[1];
    mutant_in.corr_row_wr_syndrome[1] = u_top_mutant.corr_row_wr_syndrome[1];
    mutant_in.lost_clear[1] = u_top_mutant.lost_clear[1];
  end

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
      .BUILD(BUILD)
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
      .decode_valid_i         (reference_in.decode_valid),
      .decode_bank_i          (reference_in.decode_bank),
      .sched_col_rd_valid_i   (reference_in.sched_col_rd_valid),
      .sched_col_rd_index_i   (reference_in.sched_col_rd_index),
      .sched_col_rd_data_o    (reference.sched_col_rd_data),
      .sched_row_rd_valid_i   (reference_in.sched_row_rd_valid),
      .sched_row_rd_index_i   (reference_in.sched_row_rd_index),
      .sched_row_rd_syndrome_o(reference.sched_row_rd_syndrome),
      .sched_row_rd_info_o    (reference.sched_row_rd_info),
      .corr_col_rd_valid_i    (reference_in.corr_col_rd_valid),
      .corr_col_rd_index_i    (reference_in.corr_col_rd_index),
      .corr_col_rd_data_o     (reference.corr_col_rd_data),
      .corr_col_wr_valid_i    (reference_in.corr_col_wr_valid),
      .corr_col_wr_index_i    (reference_in.corr_col_wr_index),
      .corr_col_wr_data_i     (reference_in.corr_col_wr_data),
      .corr_row_rd_valid_i    (reference_in.corr_row_rd_valid),
      .corr_row_rd_index_i    (reference_in.corr_row_rd_index),
      .corr_row_rd_syndrome_o (reference.corr_row_rd_syndrome),
      .corr_row_wr_valid_i    (reference_in.corr_row_wr_valid),
      .corr_row_wr_index_i    (reference_in.corr_row_wr_index),
      .corr_row_wr_syndrome_i (reference_in.corr_row_wr_syndrome),
      .lost_clear_i           (reference_in.lost_clear),
      .row_nonzero_o          (reference.row_nonzero),
      .col_nonzero_o          (reference.col_nonzero),
      .row_lost_o             (reference.row_lost)
  );

  dnd_syndrome_store #(
      .BUILD(BUILD)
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
      .decode_valid_i         (mutant_in.decode_valid),
      .decode_bank_i          (mutant_in.decode_bank),
      .sched_col_rd_valid_i   (mutant_in.sched_col_rd_valid),
      .sched_col_rd_index_i   (mutant_in.sched_col_rd_index),
      .sched_col_rd_data_o    (mutant.sched_col_rd_data),
      .sched_row_rd_valid_i   (mutant_in.sched_row_rd_valid),
      .sched_row_rd_index_i   (mutant_in.sched_row_rd_index),
      .sched_row_rd_syndrome_o(mutant.sched_row_rd_syndrome),
      .sched_row_rd_info_o    (mutant.sched_row_rd_info),
      .corr_col_rd_valid_i    (mutant_in.corr_col_rd_valid),
      .corr_col_rd_index_i    (mutant_in.corr_col_rd_index),
      .corr_col_rd_data_o     (mutant.corr_col_rd_data),
      .corr_col_wr_valid_i    (mutant_in.corr_col_wr_valid),
      .corr_col_wr_index_i    (mutant_in.corr_col_wr_index),
      .corr_col_wr_data_i     (mutant_in.corr_col_wr_data),
      .corr_row_rd_valid_i    (mutant_in.corr_row_rd_valid),
      .corr_row_rd_index_i    (mutant_in.corr_row_rd_index),
      .corr_row_rd_syndrome_o (mutant.corr_row_rd_syndrome),
      .corr_row_wr_valid_i    (mutant_in.corr_row_wr_valid),
      .corr_row_wr_index_i    (mutant_in.corr_row_wr_index),
      .corr_row_wr_syndrome_i (mutant_in.corr_row_wr_syndrome),
      .lost_clear_i           (mutant_in.lost_clear),
      .row_nonzero_o          (mutant.row_nonzero),
      .col_nonzero_o          (mutant.col_nonzero),
      .row_lost_o             (mutant.row_lost)
  );

  assign ports_match_o = reference == mutant;

  // Compare the entry flags, the fill read return and engine 0's read returns
  logic flag_match;
  logic engine_match;

  assign flag_match = u_reference.col_valid_q == u_mutant.col_valid_q
                   && u_reference.col_nonzero_q == u_mutant.col_nonzero_q
                   && u_reference.row_valid_q == u_mutant.row_valid_q
                   && u_reference.row_nonzero_q == u_mutant.row_nonzero_q
                   && u_reference.info_valid_q == u_mutant.info_valid_q
                   && u_reference.lost_q == u_mutant.lost_q
                   && u_reference.fill_col_bank_q == u_mutant.fill_col_bank_q
                   && u_reference.fill_col_valid_q == u_mutant.fill_col_valid_q;

  assign engine_match = u_reference.g_engine[0].g_built.sched_col_bank_q
          == u_mutant.g_engine[0].g_built.sched_col_bank_q
      && u_reference.g_engine[0].g_built.sched_col_valid_q
          == u_mutant.g_engine[0].g_built.sched_col_valid_q
      && u_reference.g_engine[0].g_built.sched_row_bank_q
          == u_mutant.g_engine[0].g_built.sched_row_bank_q
      && u_reference.g_engine[0].g_built.sched_row_valid_q
          == u_mutant.g_engine[0].g_built.sched_row_valid_q
      && u_reference.g_engine[0].g_built.sched_info_valid_q
          == u_mutant.g_engine[0].g_built.sched_info_valid_q
      && u_reference.g_engine[0].g_built.corr_col_bank_q
          == u_mutant.g_engine[0].g_built.corr_col_bank_q
      && u_reference.g_engine[0].g_built.corr_col_valid_q
          == u_mutant.g_engine[0].g_built.corr_col_valid_q
      && u_reference.g_engine[0].g_built.corr_row_bank_q
          == u_mutant.g_engine[0].g_built.corr_row_bank_q
      && u_reference.g_engine[0].g_built.corr_row_valid_q
          == u_mutant.g_engine[0].g_built.corr_row_valid_q;

  // Compare the bank memories word by word, with their read registers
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
      for (int col = 0; col < BUILD.cols; col++) begin
        memory_match[bank] &= u_reference.g_bank[bank].u_col_ram.g_flops.memory[col]
            == u_mutant.g_bank[bank].u_col_ram.g_flops.memory[col];
      end
      for (int row = 0; row < BUILD.rows; row++) begin
        memory_match[bank] &= u_reference.g_bank[bank].u_row_ram.g_flops.memory[row]
            == u_mutant.g_bank[bank].u_row_ram.g_flops.memory[row]
            && u_reference.g_bank[bank].u_info_ram.g_flops.memory[row]
            == u_mutant.g_bank[bank].u_info_ram.g_flops.memory[row];
      end
    end
  end

  assign state_match_o = flag_match && engine_match && memory_match == '1;

endmodule

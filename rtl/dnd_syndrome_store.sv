// Syndrome store

module dnd_syndrome_store #(
    parameter dnd_pkg::build_t BUILD = dnd_pkg::BUILD_DEFAULT,
    parameter type syndromes_t = dnd_pkg::syndromes_t,
    parameter type row_info_t = dnd_pkg::row_info_t
) (
    input logic clk_i,
    // The assertions sample the reset synchronously, which is harmless.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Filling side (ingest), bank named per access
    input logic bind_valid_i,  // clears its flags
    input logic [dnd_pkg::BANK_W-1:0] bind_bank_i,
    input logic fill_col_rd_valid_i,
    input logic [dnd_pkg::BANK_W-1:0] fill_col_rd_bank_i,
    input logic [dnd_pkg::INDEX_W-1:0] fill_col_rd_index_i,
    output syndromes_t fill_col_rd_data_o,  // next cycle
    input logic fill_col_wr_valid_i,
    input logic [dnd_pkg::BANK_W-1:0] fill_col_wr_bank_i,
    input logic [dnd_pkg::INDEX_W-1:0] fill_col_wr_index_i,
    input syndromes_t fill_col_wr_data_i,
    input logic fill_row_wr_valid_i,
    input logic [dnd_pkg::BANK_W-1:0] fill_row_wr_bank_i,
    input logic [dnd_pkg::INDEX_W-1:0] fill_row_wr_index_i,
    input syndromes_t fill_row_wr_syndrome_i,
    input row_info_t fill_row_wr_info_i,
    input logic fill_lost_valid_i,  // one row
    input logic [dnd_pkg::BANK_W-1:0] fill_lost_bank_i,
    input logic [dnd_pkg::INDEX_W-1:0] fill_lost_index_i,
    input logic fill_missing_valid_i,  // rows >= from
    input logic [dnd_pkg::BANK_W-1:0] fill_missing_bank_i,
    input logic [dnd_pkg::INDEX_W:0] fill_missing_from_i,
    // Decoding side, one set per engine on the bank that the engine decodes. A one-engine build
    // leaves entry 1 unused.
    // verilator lint_off UNUSEDSIGNAL
    input logic [dnd_pkg::MAX_ENGINES-1:0] decode_valid_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0][dnd_pkg::BANK_W-1:0] decode_bank_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [dnd_pkg::MAX_ENGINES-1:0] sched_col_rd_valid_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0][dnd_pkg::INDEX_W-1:0] sched_col_rd_index_i,
    output syndromes_t [dnd_pkg::MAX_ENGINES-1:0] sched_col_rd_data_o,  // next cycle
    input logic [dnd_pkg::MAX_ENGINES-1:0] sched_row_rd_valid_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0][dnd_pkg::INDEX_W-1:0] sched_row_rd_index_i,
    output syndromes_t [dnd_pkg::MAX_ENGINES-1:0] sched_row_rd_syndrome_o,  // next cycle
    output row_info_t [dnd_pkg::MAX_ENGINES-1:0] sched_row_rd_info_o,  // next cycle
    input logic [dnd_pkg::MAX_ENGINES-1:0] corr_col_rd_valid_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0][dnd_pkg::INDEX_W-1:0] corr_col_rd_index_i,
    output syndromes_t [dnd_pkg::MAX_ENGINES-1:0] corr_col_rd_data_o,  // next cycle
    input logic [dnd_pkg::MAX_ENGINES-1:0] corr_col_wr_valid_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0][dnd_pkg::INDEX_W-1:0] corr_col_wr_index_i,
    input syndromes_t [dnd_pkg::MAX_ENGINES-1:0] corr_col_wr_data_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0] corr_row_rd_valid_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0][dnd_pkg::INDEX_W-1:0] corr_row_rd_index_i,
    output syndromes_t [dnd_pkg::MAX_ENGINES-1:0] corr_row_rd_syndrome_o,  // next cycle
    input logic [dnd_pkg::MAX_ENGINES-1:0] corr_row_wr_valid_i,  // info kept
    input logic [dnd_pkg::MAX_ENGINES-1:0][dnd_pkg::INDEX_W-1:0] corr_row_wr_index_i,
    input syndromes_t [dnd_pkg::MAX_ENGINES-1:0] corr_row_wr_syndrome_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0] lost_clear_i,
    output dnd_pkg::bitmap_t [dnd_pkg::MAX_ENGINES-1:0] row_nonzero_o,
    output dnd_pkg::bitmap_t [dnd_pkg::MAX_ENGINES-1:0] col_nonzero_o,
    output dnd_pkg::bitmap_t [dnd_pkg::MAX_ENGINES-1:0] row_lost_o
);

  import dnd_pkg::*;

  localparam int unsigned ENGINES = BUILD.engines;
  localparam int unsigned BANKS = syndrome_banks(BUILD);
  localparam int unsigned BANK_CODES = 2 ** BANK_W;
  localparam int unsigned ROWS = BUILD.rows;
  localparam int unsigned COLS = BUILD.cols;
  localparam int unsigned ROW_PARITY = BUILD.row_parity;
  localparam int unsigned COL_PARITY = BUILD.col_parity;
  localparam int unsigned COL_SYNDROME_W = COL_PARITY * SYM_W;
  localparam int unsigned ROW_SYNDROME_W = ROW_PARITY * SYM_W;
  localparam int unsigned ROW_INFO_W = SCORE_W + 1 + COUNT_W + ROW_PARITY * INDEX_W;
  localparam int unsigned SYNDROMES_W = $bits(syndromes_t);
  localparam int unsigned ROW_ADDR_W = $clog2(ROWS);
  localparam int unsigned COL_ADDR_W = $clog2(COLS);

  typedef logic [COL_SYNDROME_W-1:0] col_word_t;
  typedef logic [ROW_SYNDROME_W-1:0] row_word_t;
  typedef logic [ROW_INFO_W-1:0] info_word_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [INDEX_W-1:0] index_t;

  // Keep only the lanes below the parity count
  // verilator lint_off UNUSEDSIGNAL
  function automatic col_word_t col_word(syndromes_t syndromes);
    logic [SYNDROMES_W-1:0] flat;
    flat = syndromes;
    return flat[COL_SYNDROME_W-1:0];
  endfunction

  function automatic row_word_t row_word(syndromes_t syndromes);
    logic [SYNDROMES_W-1:0] flat;
    flat = syndromes;
    return flat[ROW_SYNDROME_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic info_word_t info_word(row_info_t info);
    logic [ROW_PARITY*INDEX_W-1:0] positions;
    for (int lane = 0; lane < ROW_PARITY; lane++) begin
      positions[lane*INDEX_W+:INDEX_W] = info.flag_pos[lane];
    end
    return {info.score, info.overflow, info.flag_count, positions};
  endfunction

  function automatic row_info_t info_unpack(info_word_t word);
    row_info_t info;
    info = '0;
    info.score = word[ROW_INFO_W-1-:SCORE_W];
    info.overflow = word[ROW_INFO_W-1-SCORE_W];
    info.flag_count = word[ROW_INFO_W-2-SCORE_W-:COUNT_W];
    for (int lane = 0; lane < ROW_PARITY; lane++) begin
      info.flag_pos[lane] = word[lane*INDEX_W+:INDEX_W];
    end
    return info;
  endfunction

  // Entry flags
  logic [BANKS-1:0][COLS-1:0] col_valid_q;
  logic [BANKS-1:0][COLS-1:0] col_nonzero_q;
  logic [BANKS-1:0][ROWS-1:0] row_valid_q;
  logic [BANKS-1:0][ROWS-1:0] row_nonzero_q;
  logic [BANKS-1:0][ROWS-1:0] info_valid_q;
  logic [BANKS-1:0][ROWS-1:0] lost_q;

  // Bank memory outputs, zero for codes past the last bank
  col_word_t [BANK_CODES-1:0] col_rdata;
  row_word_t [BANK_CODES-1:0] row_rdata;
  info_word_t [BANK_CODES-1:0] info_rdata;

  // Owner of each bank
  // Engine e owns the bank that decode_bank_i[e] names while decode_valid_i[e] is high, and the
  // ingest owns every other bank. Both inputs come from the scheduler's flops, so the selects
  // settle early. They are not registered again here, because the scheduler reads its bank in the
  // cycle after the hand-off.
  logic [MAX_ENGINES-1:0][BANK_CODES-1:0] claim;
  logic [BANK_CODES-1:0] ingest_owns;

  for (genvar engine = 0; engine < MAX_ENGINES; engine++) begin : g_claim
    for (genvar bank = 0; bank < BANK_CODES; bank++) begin : g_bank
      if (engine < ENGINES && bank < BANKS) begin : g_built
        assign claim[engine][bank] = decode_valid_i[engine]
            && decode_bank_i[engine] == bank_t'(bank);
      end else begin : g_absent
        assign claim[engine][bank] = 1'b0;
      end
    end
  end

  logic [BANK_CODES-1:0][MAX_ENGINES-1:0] bank_claims;

  for (genvar bank = 0; bank < BANK_CODES; bank++) begin : g_ingest_owns
    for (genvar engine = 0; engine < MAX_ENGINES; engine++) begin : g_engine
      assign bank_claims[bank][engine] = claim[engine][bank];
    end

    assign ingest_owns[bank] = bank < BANKS && bank_claims[bank] == '0;
  end

  // Decode the requests once
  logic fill_col_rd_ok;
  logic fill_col_wr_ok;
  logic fill_row_wr_ok;

  assign fill_col_rd_ok = fill_col_rd_valid_i && int'(fill_col_rd_index_i) < COLS;
  assign fill_col_wr_ok = fill_col_wr_valid_i && int'(fill_col_wr_index_i) < COLS;
  assign fill_row_wr_ok = fill_row_wr_valid_i && int'(fill_row_wr_index_i) < ROWS;

  // Test each source's write data for zero before the owner mux, which keeps the OR trees off the
  // path from the owner select into the nonzero flags
  logic fill_col_nonzero;
  logic fill_row_nonzero;
  logic [MAX_ENGINES-1:0] engine_col_nonzero;
  logic [MAX_ENGINES-1:0] engine_row_nonzero;

  assign fill_col_nonzero = |col_word(fill_col_wr_data_i);
  assign fill_row_nonzero = |row_word(fill_row_wr_syndrome_i);

  // Merge each engine's scheduler and corrector requests, which never read one array together
  logic   [MAX_ENGINES-1:0] engine_col_read;
  index_t [MAX_ENGINES-1:0] engine_col_read_index;
  logic   [MAX_ENGINES-1:0] engine_col_write;
  logic   [MAX_ENGINES-1:0] engine_row_read;
  index_t [MAX_ENGINES-1:0] engine_row_read_index;
  logic   [MAX_ENGINES-1:0] engine_row_write;
  logic   [MAX_ENGINES-1:0] engine_info_read;

  for (genvar engine = 0; engine < MAX_ENGINES; engine++) begin : g_request
    logic sched_col_rd_ok;
    logic sched_row_rd_ok;
    logic corr_col_rd_ok;
    logic corr_row_rd_ok;

    assign sched_col_rd_ok = sched_col_rd_valid_i[engine]
        && int'(sched_col_rd_index_i[engine]) < COLS;
    assign sched_row_rd_ok = sched_row_rd_valid_i[engine]
        && int'(sched_row_rd_index_i[engine]) < ROWS;
    assign corr_col_rd_ok = corr_col_rd_valid_i[engine] && int'(corr_col_rd_index_i[engine]) < COLS;
    assign corr_row_rd_ok = corr_row_rd_valid_i[engine] && int'(corr_row_rd_index_i[engine]) < ROWS;

    assign engine_col_read[engine] = sched_col_rd_ok || corr_col_rd_ok;
    assign engine_col_read_index[engine] = sched_col_rd_ok ? sched_col_rd_index_i[engine] :
        corr_col_rd_index_i[engine];
    assign engine_col_write[engine] = corr_col_wr_valid_i[engine]
        && int'(corr_col_wr_index_i[engine]) < COLS;
    assign engine_row_read[engine] = sched_row_rd_ok || corr_row_rd_ok;
    assign engine_row_read_index[engine] = sched_row_rd_ok ? sched_row_rd_index_i[engine] :
        corr_row_rd_index_i[engine];
    assign engine_row_write[engine] = corr_row_wr_valid_i[engine]
        && int'(corr_row_wr_index_i[engine]) < ROWS;
    assign engine_info_read[engine] = sched_row_rd_ok;
    assign engine_col_nonzero[engine] = |col_word(corr_col_wr_data_i[engine]);
    assign engine_row_nonzero[engine] = |row_word(corr_row_wr_syndrome_i[engine]);
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    localparam bank_t ID = bank_t'(bank);

    // Select the owner's ports
    logic col_read;
    logic [COL_ADDR_W-1:0] col_read_index;
    logic col_write;
    logic [COL_ADDR_W-1:0] col_write_index;
    col_word_t col_write_data;
    logic col_write_nonzero;
    logic row_read;
    logic [ROW_ADDR_W-1:0] row_read_index;
    logic row_write;
    logic [ROW_ADDR_W-1:0] row_write_index;
    row_word_t row_write_data;
    logic row_write_nonzero;
    logic info_read;
    logic info_write;

    always_comb begin
      col_read          = ingest_owns[bank] && fill_col_rd_ok && fill_col_rd_bank_i == ID;
      col_read_index    = COL_ADDR_W'(fill_col_rd_index_i);
      col_write         = ingest_owns[bank] && fill_col_wr_ok && fill_col_wr_bank_i == ID;
      col_write_index   = COL_ADDR_W'(fill_col_wr_index_i);
      col_write_data    = col_word(fill_col_wr_data_i);
      col_write_nonzero = fill_col_nonzero;
      row_read          = 1'b0;
      row_read_index    = ROW_ADDR_W'(engine_row_read_index[0]);
      row_write         = ingest_owns[bank] && fill_row_wr_ok && fill_row_wr_bank_i == ID;
      row_write_index   = ROW_ADDR_W'(fill_row_wr_index_i);
      row_write_data    = row_word(fill_row_wr_syndrome_i);
      row_write_nonzero = fill_row_nonzero;
      info_read         = 1'b0;
      info_write        = row_write;
      for (int engine = 0; engine < MAX_ENGINES; engine++) begin
        if (claim[engine][bank]) begin
          col_read          = engine_col_read[engine];
          col_read_index    = COL_ADDR_W'(engine_col_read_index[engine]);
          col_write         = engine_col_write[engine];
          col_write_index   = COL_ADDR_W'(corr_col_wr_index_i[engine]);
          col_write_data    = col_word(corr_col_wr_data_i[engine]);
          col_write_nonzero = engine_col_nonzero[engine];
          row_read          = engine_row_read[engine];
          row_read_index    = ROW_ADDR_W'(engine_row_read_index[engine]);
          row_write         = engine_row_write[engine];
          row_write_index   = ROW_ADDR_W'(corr_row_wr_index_i[engine]);
          row_write_data    = row_word(corr_row_wr_syndrome_i[engine]);
          row_write_nonzero = engine_row_nonzero[engine];
          info_read         = engine_info_read[engine];
          info_write        = 1'b0;
        end
      end
    end

    // Column syndromes
    dnd_ram_1r1w #(
        .WORDS(COLS),
        .WIDTH(COL_SYNDROME_W)
    ) u_col_ram (
        .clk_i       (clk_i),
        .read_i      (col_read),
        .read_addr_i (col_read_index),
        .read_data_o (col_rdata[bank]),
        .write_i     (col_write),
        .write_addr_i(col_write_index),
        .write_data_i(col_write_data)
    );

    // Row syndromes
    dnd_ram_1r1w #(
        .WORDS(ROWS),
        .WIDTH(ROW_SYNDROME_W)
    ) u_row_ram (
        .clk_i       (clk_i),
        .read_i      (row_read),
        .read_addr_i (row_read_index),
        .read_data_o (row_rdata[bank]),
        .write_i     (row_write),
        .write_addr_i(row_write_index),
        .write_data_i(row_write_data)
    );

    // Row erasure info, written by the ingest only
    dnd_ram_1r1w #(
        .WORDS(ROWS),
        .WIDTH(ROW_INFO_W)
    ) u_info_ram (
        .clk_i       (clk_i),
        .read_i      (info_read),
        .read_addr_i (row_read_index),
        .read_data_o (info_rdata[bank]),
        .write_i     (info_write),
        .write_addr_i(ROW_ADDR_W'(fill_row_wr_index_i)),
        .write_data_i(info_word(fill_row_wr_info_i))
    );

    // Flag updates, where a set in the cycle of a clear wins
    logic clear_all;
    logic clear_lost;
    logic lost_one;
    logic missing;

    always_comb begin
      clear_all  = bind_valid_i && bind_bank_i == ID;
      clear_lost = clear_all;
      for (int engine = 0; engine < MAX_ENGINES; engine++) begin
        clear_lost |= lost_clear_i[engine] && claim[engine][bank];
      end
    end

    assign lost_one = ingest_owns[bank] && fill_lost_valid_i && fill_lost_bank_i == ID;
    assign missing  = ingest_owns[bank] && fill_missing_valid_i && fill_missing_bank_i == ID;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        col_valid_q[bank]   <= '0;
        col_nonzero_q[bank] <= '0;
        row_valid_q[bank]   <= '0;
        row_nonzero_q[bank] <= '0;
        info_valid_q[bank]  <= '0;
        lost_q[bank]        <= '0;
      end else begin
        if (clear_all) begin
          col_valid_q[bank]   <= '0;
          col_nonzero_q[bank] <= '0;
          row_valid_q[bank]   <= '0;
          row_nonzero_q[bank] <= '0;
          info_valid_q[bank]  <= '0;
        end
        if (clear_lost) begin
          lost_q[bank] <= '0;
        end

        if (col_write) begin
          col_valid_q[bank][col_write_index]   <= 1'b1;
          col_nonzero_q[bank][col_write_index] <= col_write_nonzero;
        end
        if (row_write) begin
          row_valid_q[bank][row_write_index]   <= 1'b1;
          row_nonzero_q[bank][row_write_index] <= row_write_nonzero;
        end
        if (info_write) begin
          info_valid_q[bank][ROW_ADDR_W'(fill_row_wr_index_i)] <= 1'b1;
        end

        for (int row = 0; row < ROWS; row++) begin
          if ((lost_one && int'(fill_lost_index_i) == row)
              || (missing && int'(fill_missing_from_i) <= row)) begin
            lost_q[bank][row] <= 1'b1;
          end
        end
      end
    end
  end

  // Flags widened to the index range and to every bank code, so reads past the geometry or of a
  // bank that is not built see zero
  bitmap_t [BANK_CODES-1:0] col_valid_map;
  bitmap_t [BANK_CODES-1:0] row_valid_map;
  bitmap_t [BANK_CODES-1:0] info_valid_map;
  bitmap_t [BANK_CODES-1:0] col_nonzero_map;
  bitmap_t [BANK_CODES-1:0] row_nonzero_map;
  bitmap_t [BANK_CODES-1:0] lost_map;

  for (genvar bank = 0; bank < BANK_CODES; bank++) begin : g_map
    if (bank < BANKS) begin : g_built
      assign col_valid_map[bank]   = bitmap_t'(col_valid_q[bank]);
      assign row_valid_map[bank]   = bitmap_t'(row_valid_q[bank]);
      assign info_valid_map[bank]  = bitmap_t'(info_valid_q[bank]);
      assign col_nonzero_map[bank] = bitmap_t'(col_nonzero_q[bank]);
      assign row_nonzero_map[bank] = bitmap_t'(row_nonzero_q[bank]);
      assign lost_map[bank]        = bitmap_t'(lost_q[bank]);
    end else begin : g_absent
      assign col_valid_map[bank]   = '0;
      assign row_valid_map[bank]   = '0;
      assign info_valid_map[bank]  = '0;
      assign col_nonzero_map[bank] = '0;
      assign row_nonzero_map[bank] = '0;
      assign lost_map[bank]        = '0;
      assign col_rdata[bank]       = '0;
      assign row_rdata[bank]       = '0;
      assign info_rdata[bank]      = '0;
    end
  end

  // Fill read return: bank and entry validity of the request
  bank_t fill_col_bank_q;
  logic  fill_col_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_col_bank_q  <= '0;
      fill_col_valid_q <= 1'b0;
    end else if (fill_col_rd_valid_i) begin
      fill_col_bank_q <= fill_col_rd_bank_i;
      fill_col_valid_q <= ingest_owns[fill_col_rd_bank_i]
          && col_valid_map[fill_col_rd_bank_i][fill_col_rd_index_i];
    end
  end

  // Invalid entries read as zero
  assign fill_col_rd_data_o = fill_col_valid_q ?
      syndromes_t'(SYNDROMES_W'(col_rdata[fill_col_bank_q])) : '0;

  // Engine read returns and flags of the bank each engine decodes
  for (genvar engine = 0; engine < MAX_ENGINES; engine++) begin : g_engine
    if (engine < ENGINES) begin : g_built
      bank_t sched_col_bank_q;
      logic  sched_col_valid_q;
      bank_t sched_row_bank_q;
      logic  sched_row_valid_q;
      logic  sched_info_valid_q;
      bank_t corr_col_bank_q;
      logic  corr_col_valid_q;
      bank_t corr_row_bank_q;
      logic  corr_row_valid_q;
      bank_t bank;

      assign bank = decode_bank_i[engine];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          sched_col_bank_q   <= '0;
          sched_col_valid_q  <= 1'b0;
          sched_row_bank_q   <= '0;
          sched_row_valid_q  <= 1'b0;
          sched_info_valid_q <= 1'b0;
          corr_col_bank_q    <= '0;
          corr_col_valid_q   <= 1'b0;
          corr_row_bank_q    <= '0;
          corr_row_valid_q   <= 1'b0;
        end else begin
          if (sched_col_rd_valid_i[engine]) begin
            sched_col_bank_q <= bank;
            sched_col_valid_q <= decode_valid_i[engine]
                && col_valid_map[bank][sched_col_rd_index_i[engine]];
          end
          if (sched_row_rd_valid_i[engine]) begin
            sched_row_bank_q <= bank;
            sched_row_valid_q <= decode_valid_i[engine]
                && row_valid_map[bank][sched_row_rd_index_i[engine]];
            sched_info_valid_q <= decode_valid_i[engine]
                && info_valid_map[bank][sched_row_rd_index_i[engine]];
          end
          if (corr_col_rd_valid_i[engine]) begin
            corr_col_bank_q <= bank;
            corr_col_valid_q <= decode_valid_i[engine]
                && col_valid_map[bank][corr_col_rd_index_i[engine]];
          end
          if (corr_row_rd_valid_i[engine]) begin
            corr_row_bank_q <= bank;
            corr_row_valid_q <= decode_valid_i[engine]
                && row_valid_map[bank][corr_row_rd_index_i[engine]];
          end
        end
      end

      assign sched_col_rd_data_o[engine] = sched_col_valid_q ?
          syndromes_t'(SYNDROMES_W'(col_rdata[sched_col_bank_q])) : '0;
      assign corr_col_rd_data_o[engine] = corr_col_valid_q ?
          syndromes_t'(SYNDROMES_W'(col_rdata[corr_col_bank_q])) : '0;
      assign sched_row_rd_syndrome_o[engine] = sched_row_valid_q ?
          syndromes_t'(SYNDROMES_W'(row_rdata[sched_row_bank_q])) : '0;
      assign corr_row_rd_syndrome_o[engine] = corr_row_valid_q ?
          syndromes_t'(SYNDROMES_W'(row_rdata[corr_row_bank_q])) : '0;
      assign sched_row_rd_info_o[engine] = sched_info_valid_q ? info_unpack(
          info_rdata[sched_row_bank_q]
      ) : '0;

      assign row_nonzero_o[engine] = row_nonzero_map[bank];
      assign col_nonzero_o[engine] = col_nonzero_map[bank];
      assign row_lost_o[engine] = lost_map[bank];
    end else begin : g_absent
      assign sched_col_rd_data_o[engine]     = '0;
      assign corr_col_rd_data_o[engine]      = '0;
      assign sched_row_rd_syndrome_o[engine] = '0;
      assign corr_row_rd_syndrome_o[engine]  = '0;
      assign sched_row_rd_info_o[engine]     = '0;
      assign row_nonzero_o[engine]           = '0;
      assign col_nonzero_o[engine]           = '0;
      assign row_lost_o[engine]              = '0;
    end
  end

  // Elaboration checks
  initial begin
    assert (ROWS <= MAX_DIM && COLS <= MAX_DIM)
    else $error("geometry exceeds %0d", MAX_DIM);
    assert (ROW_PARITY <= MAX_PARITY && COL_PARITY <= MAX_PARITY)
    else $error("parity count exceeds %0d", MAX_PARITY);
    assert (ENGINES >= 1 && ENGINES <= MAX_ENGINES)
    else $error("engines must be 1 to %0d", MAX_ENGINES);
    assert (BANKS <= BANK_COUNT && BANKS <= BANK_CODES)
    else $error("%0d banks exceed the bank field", BANKS);
  end

`ifndef SYNTHESIS
  // Owner of each bank as the clients report it, for the checks only
  typedef enum logic [1:0] {
    OWNER_NONE   = 2'd0,
    OWNER_INGEST = 2'd1,
    OWNER_ENGINE = 2'd2
  } owner_e;

  owner_e [BANKS-1:0] owner_q;
  logic [MAX_ENGINES-1:0][BANK_CODES-1:0] claim_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= {BANKS{OWNER_NONE}};
      claim_q <= '0;
    end else begin
      claim_q <= claim;
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int engine = 0; engine < MAX_ENGINES; engine++) begin
          if (claim[engine][bank] && !claim_q[engine][bank]) begin
            owner_q[bank] <= OWNER_ENGINE;
          end
        end
        if (bind_valid_i && bind_bank_i == bank_t'(bank)) begin
          owner_q[bank] <= OWNER_INGEST;
        end
      end
    end
  end
`endif

  // The ingest binds and fills a built bank that no engine decodes
  a_bind_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bind_valid_i |-> ingest_owns[bind_bank_i]);
  a_fill_col_read_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_col_rd_valid_i |-> ingest_owns[fill_col_rd_bank_i]);
  a_fill_col_write_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_col_wr_valid_i |-> ingest_owns[fill_col_wr_bank_i]);
  a_fill_row_write_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_row_wr_valid_i |-> ingest_owns[fill_row_wr_bank_i]);
  a_fill_lost_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_lost_valid_i |-> ingest_owns[fill_lost_bank_i]);
  a_fill_missing_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_missing_valid_i |-> ingest_owns[fill_missing_bank_i]);

  // Writes stay inside the block
  a_fill_col_write_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_col_wr_valid_i |-> int'(fill_col_wr_index_i) < COLS);
  a_fill_row_write_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_row_wr_valid_i |-> int'(fill_row_wr_index_i) < ROWS);
  a_lost_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_lost_valid_i |-> int'(fill_lost_index_i) < ROWS);

  // Legal row info
  a_info_count_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_row_wr_valid_i |-> int'(fill_row_wr_info_i.flag_count) <= ROW_PARITY
      && (!fill_row_wr_info_i.overflow || int'(fill_row_wr_info_i.flag_count) == ROW_PARITY));
  a_info_score_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_row_wr_valid_i |-> int'(fill_row_wr_info_i.score) <= MAX_RANK * COLS);

  for (genvar engine = 0; engine < MAX_ENGINES; engine++) begin : g_engine_check
    if (engine < ENGINES) begin : g_built
      logic any_access;

      assign any_access = sched_col_rd_valid_i[engine] || sched_row_rd_valid_i[engine]
          || corr_col_rd_valid_i[engine] || corr_col_wr_valid_i[engine]
          || corr_row_rd_valid_i[engine] || corr_row_wr_valid_i[engine] || lost_clear_i[engine];

      // An engine decodes a built bank and reaches only that one
      a_decode_bank_built :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          decode_valid_i[engine] |-> int'(decode_bank_i[engine]) < BANKS);
      a_access_while_decoding :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          any_access |-> decode_valid_i[engine]);

`ifndef SYNTHESIS
      // A decode starts on a bank that the ingest has bound since the last decode of it
      for (genvar bank = 0; bank < BANKS; bank++) begin : g_start
        a_decode_starts_bound :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            claim[engine][bank] && !claim_q[engine][bank] |-> owner_q[bank] == OWNER_INGEST);
      end
`endif

      // The scheduler and the corrector never read one array together
      a_col_readers_apart :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(sched_col_rd_valid_i[engine] && corr_col_rd_valid_i[engine]));
      a_row_readers_apart :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(sched_row_rd_valid_i[engine] && corr_row_rd_valid_i[engine]));

      // A scheduler read never meets the corrector's write of its entry, and the corrector forwards
      // around its own
      a_sched_col_collision :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          sched_col_rd_valid_i[engine] && corr_col_wr_valid_i[engine]
          |-> corr_col_wr_index_i[engine] != sched_col_rd_index_i[engine]);
      a_sched_row_collision :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          sched_row_rd_valid_i[engine] && corr_row_wr_valid_i[engine]
          |-> corr_row_wr_index_i[engine] != sched_row_rd_index_i[engine]);

      // Writes stay inside the block
      a_corr_col_write_range :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          corr_col_wr_valid_i[engine] |-> int'(corr_col_wr_index_i[engine]) < COLS);
      a_corr_row_write_range :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          corr_row_wr_valid_i[engine] |-> int'(corr_row_wr_index_i[engine]) < ROWS);
    end
  end

  // Two engines never decode one bank
  for (genvar bank = 0; bank < BANK_CODES; bank++) begin : g_bank_check
    a_one_engine :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bank_claims[bank]));
  end

  // A nonzero entry is a valid one
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_check
    a_col_nonzero_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (col_nonzero_q[bank] & ~col_valid_q[bank]) == '0);
    a_row_nonzero_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (row_nonzero_q[bank] & ~row_valid_q[bank]) == '0);
  end

endmodule

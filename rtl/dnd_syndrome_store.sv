// Syndrome store

module dnd_syndrome_store #(
    parameter dnd_pkg::build_t BUILD = dnd_pkg::BUILD_DEFAULT,
    parameter type syndromes_t = dnd_pkg::syndromes_t,
    parameter type row_info_t = dnd_pkg::row_info_t
) (
    input  logic                                    clk_i,
    // The assertions sample the reset synchronously, which is harmless.
    // verilator lint_off SYNCASYNCNET
    input  logic                                    rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Filling side (ingest), bank named per access
    input  logic                                    bind_valid_i,             // clears its flags
    input  logic                                    bind_bank_i,
    input  logic                                    fill_col_rd_valid_i,
    input  logic                                    fill_col_rd_bank_i,
    input  logic             [dnd_pkg::INDEX_W-1:0] fill_col_rd_index_i,
    output syndromes_t                              fill_col_rd_data_o,       // next cycle
    input  logic                                    fill_col_wr_valid_i,
    input  logic                                    fill_col_wr_bank_i,
    input  logic             [dnd_pkg::INDEX_W-1:0] fill_col_wr_index_i,
    input  syndromes_t                              fill_col_wr_data_i,
    input  logic                                    fill_row_wr_valid_i,
    input  logic                                    fill_row_wr_bank_i,
    input  logic             [dnd_pkg::INDEX_W-1:0] fill_row_wr_index_i,
    input  syndromes_t                              fill_row_wr_syndrome_i,
    input  row_info_t                               fill_row_wr_info_i,
    input  logic                                    fill_lost_valid_i,        // one row
    input  logic                                    fill_lost_bank_i,
    input  logic             [dnd_pkg::INDEX_W-1:0] fill_lost_index_i,
    input  logic                                    fill_missing_valid_i,     // rows >= from
    input  logic                                    fill_missing_bank_i,
    input  logic             [  dnd_pkg::INDEX_W:0] fill_missing_from_i,
    // Decoding side, bank chosen by the scheduler
    input  logic                                    decode_bank_i,
    input  logic                                    sched_col_rd_valid_i,
    input  logic             [dnd_pkg::INDEX_W-1:0] sched_col_rd_index_i,
    output syndromes_t                              sched_col_rd_data_o,      // next cycle
    input  logic                                    sched_row_rd_valid_i,
    input  logic             [dnd_pkg::INDEX_W-1:0] sched_row_rd_index_i,
    output syndromes_t                              sched_row_rd_syndrome_o,  // next cycle
    output row_info_t                               sched_row_rd_info_o,      // next cycle
    input  logic                                    corr_col_rd_valid_i,
    input  logic             [dnd_pkg::INDEX_W-1:0] corr_col_rd_index_i,
    output syndromes_t                              corr_col_rd_data_o,       // next cycle
    input  logic                                    corr_col_wr_valid_i,
    input  logic             [dnd_pkg::INDEX_W-1:0] corr_col_wr_index_i,
    input  syndromes_t                              corr_col_wr_data_i,
    input  logic                                    corr_row_rd_valid_i,
    input  logic             [dnd_pkg::INDEX_W-1:0] corr_row_rd_index_i,
    output syndromes_t                              corr_row_rd_syndrome_o,   // next cycle
    input  logic                                    corr_row_wr_valid_i,      // info kept
    input  logic             [dnd_pkg::INDEX_W-1:0] corr_row_wr_index_i,
    input  syndromes_t                              corr_row_wr_syndrome_i,
    input  logic                                    lost_clear_i,             // decoding bank
    output dnd_pkg::bitmap_t                        row_nonzero_o,            // decoding bank
    output dnd_pkg::bitmap_t                        col_nonzero_o,
    output dnd_pkg::bitmap_t                        row_lost_o
);

  import dnd_pkg::*;

  localparam int unsigned BANKS = 2;
  localparam int unsigned ROWS = BUILD.rows;
  localparam int unsigned COLS = BUILD.cols;
  localparam int unsigned ROW_PARITY = BUILD.row_parity;
  localparam int unsigned COL_PARITY = BUILD.col_parity;
  localparam int unsigned COL_SYNDROME_W = COL_PARITY * SYM_W;
  localparam int unsigned ROW_SYNDROME_W = ROW_PARITY * SYM_W;
  localparam int unsigned ROW_INFO_W = 1 + COUNT_W + ROW_PARITY * INDEX_W;
  localparam int unsigned SYNDROMES_W = $bits(syndromes_t);
  localparam int unsigned ROW_ADDR_W = $clog2(ROWS);
  localparam int unsigned COL_ADDR_W = $clog2(COLS);

  typedef logic [COL_SYNDROME_W-1:0] col_word_t;
  typedef logic [ROW_SYNDROME_W-1:0] row_word_t;
  typedef logic [ROW_INFO_W-1:0] info_word_t;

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
    return {info.overflow, info.flag_count, positions};
  endfunction

  function automatic row_info_t info_unpack(info_word_t word);
    row_info_t info;
    info = '0;
    info.overflow = word[ROW_INFO_W-1];
    info.flag_count = word[ROW_INFO_W-2-:COUNT_W];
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

  // Bank memory outputs
  col_word_t [BANKS-1:0] col_rdata;
  row_word_t [BANKS-1:0] row_rdata;
  info_word_t [BANKS-1:0] info_rdata;

  // Decode the requests once
  logic fill_col_rd_ok;
  logic fill_col_wr_ok;
  logic fill_row_wr_ok;
  logic sched_col_rd_ok;
  logic sched_row_rd_ok;
  logic corr_col_rd_ok;
  logic corr_col_wr_ok;
  logic corr_row_rd_ok;
  logic corr_row_wr_ok;

  assign fill_col_rd_ok  = fill_col_rd_valid_i && int'(fill_col_rd_index_i) < COLS;
  assign fill_col_wr_ok  = fill_col_wr_valid_i && int'(fill_col_wr_index_i) < COLS;
  assign fill_row_wr_ok  = fill_row_wr_valid_i && int'(fill_row_wr_index_i) < ROWS;
  assign sched_col_rd_ok = sched_col_rd_valid_i && int'(sched_col_rd_index_i) < COLS;
  assign sched_row_rd_ok = sched_row_rd_valid_i && int'(sched_row_rd_index_i) < ROWS;
  assign corr_col_rd_ok  = corr_col_rd_valid_i && int'(corr_col_rd_index_i) < COLS;
  assign corr_col_wr_ok  = corr_col_wr_valid_i && int'(corr_col_wr_index_i) < COLS;
  assign corr_row_rd_ok  = corr_row_rd_valid_i && int'(corr_row_rd_index_i) < ROWS;
  assign corr_row_wr_ok  = corr_row_wr_valid_i && int'(corr_row_wr_index_i) < ROWS;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic fill_col_rd;
    logic fill_col_wr;
    logic fill_row_wr;
    logic decode;

    assign fill_col_rd = fill_col_rd_ok && fill_col_rd_bank_i == bank[0];
    assign fill_col_wr = fill_col_wr_ok && fill_col_wr_bank_i == bank[0];
    assign fill_row_wr = fill_row_wr_ok && fill_row_wr_bank_i == bank[0];
    assign decode      = decode_bank_i == bank[0];

    // Column syndromes
    logic col_read;
    logic [COL_ADDR_W-1:0] col_read_index;
    logic col_write;
    logic [COL_ADDR_W-1:0] col_write_index;
    col_word_t col_write_data;

    assign col_read = fill_col_rd || (decode && (sched_col_rd_ok || corr_col_rd_ok));
    assign col_read_index = COL_ADDR_W'(fill_col_rd ? fill_col_rd_index_i :
        sched_col_rd_ok ? sched_col_rd_index_i : corr_col_rd_index_i);
    assign col_write = fill_col_wr || (decode && corr_col_wr_ok);
    assign col_write_index = COL_ADDR_W'(fill_col_wr ? fill_col_wr_index_i : corr_col_wr_index_i);
    assign col_write_data = fill_col_wr ? col_word(
        fill_col_wr_data_i
    ) : col_word(
        corr_col_wr_data_i
    );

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
    logic                       row_read;
    logic      [ROW_ADDR_W-1:0] row_read_index;
    logic                       row_write;
    logic      [ROW_ADDR_W-1:0] row_write_index;
    row_word_t                  row_write_data;

    assign row_read = decode && (sched_row_rd_ok || corr_row_rd_ok);
    assign row_read_index = ROW_ADDR_W'(sched_row_rd_ok ? sched_row_rd_index_i : corr_row_rd_index_i);
    assign row_write = fill_row_wr || (decode && corr_row_wr_ok);
    assign row_write_index = ROW_ADDR_W'(fill_row_wr ? fill_row_wr_index_i : corr_row_wr_index_i);
    assign row_write_data = fill_row_wr ? row_word(
        fill_row_wr_syndrome_i
    ) : row_word(
        corr_row_wr_syndrome_i
    );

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
        .read_i      (decode && sched_row_rd_ok),
        .read_addr_i (ROW_ADDR_W'(sched_row_rd_index_i)),
        .read_data_o (info_rdata[bank]),
        .write_i     (fill_row_wr),
        .write_addr_i(ROW_ADDR_W'(fill_row_wr_index_i)),
        .write_data_i(info_word(fill_row_wr_info_i))
    );

    // Flag updates, where a set in the cycle of a clear wins
    logic clear_all;
    logic clear_lost;
    logic missing;

    assign clear_all  = bind_valid_i && bind_bank_i == bank[0];
    assign clear_lost = clear_all || (lost_clear_i && decode);
    assign missing    = fill_missing_valid_i && fill_missing_bank_i == bank[0];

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
          col_nonzero_q[bank][col_write_index] <= |col_write_data;
        end
        if (row_write) begin
          row_valid_q[bank][row_write_index]   <= 1'b1;
          row_nonzero_q[bank][row_write_index] <= |row_write_data;
        end
        if (fill_row_wr) begin
          info_valid_q[bank][ROW_ADDR_W'(fill_row_wr_index_i)] <= 1'b1;
        end

        for (int row = 0; row < ROWS; row++) begin
          if ((fill_lost_valid_i && fill_lost_bank_i == bank[0] &&
               int'(fill_lost_index_i) == row) ||
              (missing && int'(fill_missing_from_i) <= row)) begin
            lost_q[bank][row] <= 1'b1;
          end
        end
      end
    end
  end

  // Valid flags widened to the index range, so reads past the geometry see zero
  bitmap_t [BANKS-1:0] col_valid_map;
  bitmap_t [BANKS-1:0] row_valid_map;
  bitmap_t [BANKS-1:0] info_valid_map;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_map
    assign col_valid_map[bank]  = bitmap_t'(col_valid_q[bank]);
    assign row_valid_map[bank]  = bitmap_t'(row_valid_q[bank]);
    assign info_valid_map[bank] = bitmap_t'(info_valid_q[bank]);
  end

  // Read returns: bank and entry validity of each request
  logic fill_col_bank_q;
  logic fill_col_valid_q;
  logic sched_col_bank_q;
  logic sched_col_valid_q;
  logic sched_row_bank_q;
  logic sched_row_valid_q;
  logic sched_info_valid_q;
  logic corr_col_bank_q;
  logic corr_col_valid_q;
  logic corr_row_bank_q;
  logic corr_row_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_col_bank_q    <= 1'b0;
      fill_col_valid_q   <= 1'b0;
      sched_col_bank_q   <= 1'b0;
      sched_col_valid_q  <= 1'b0;
      sched_row_bank_q   <= 1'b0;
      sched_row_valid_q  <= 1'b0;
      sched_info_valid_q <= 1'b0;
      corr_col_bank_q    <= 1'b0;
      corr_col_valid_q   <= 1'b0;
      corr_row_bank_q    <= 1'b0;
      corr_row_valid_q   <= 1'b0;
    end else begin
      if (fill_col_rd_valid_i) begin
        fill_col_bank_q  <= fill_col_rd_bank_i;
        fill_col_valid_q <= col_valid_map[fill_col_rd_bank_i][fill_col_rd_index_i];
      end
      if (sched_col_rd_valid_i) begin
        sched_col_bank_q  <= decode_bank_i;
        sched_col_valid_q <= col_valid_map[decode_bank_i][sched_col_rd_index_i];
      end
      if (sched_row_rd_valid_i) begin
        sched_row_bank_q   <= decode_bank_i;
        sched_row_valid_q  <= row_valid_map[decode_bank_i][sched_row_rd_index_i];
        sched_info_valid_q <= info_valid_map[decode_bank_i][sched_row_rd_index_i];
      end
      if (corr_col_rd_valid_i) begin
        corr_col_bank_q  <= decode_bank_i;
        corr_col_valid_q <= col_valid_map[decode_bank_i][corr_col_rd_index_i];
      end
      if (corr_row_rd_valid_i) begin
        corr_row_bank_q  <= decode_bank_i;
        corr_row_valid_q <= row_valid_map[decode_bank_i][corr_row_rd_index_i];
      end
    end
  end

  // Invalid entries read as zero
  assign fill_col_rd_data_o = fill_col_valid_q ?
      syndromes_t'(SYNDROMES_W'(col_rdata[fill_col_bank_q])) : '0;
  assign sched_col_rd_data_o = sched_col_valid_q ?
      syndromes_t'(SYNDROMES_W'(col_rdata[sched_col_bank_q])) : '0;
  assign corr_col_rd_data_o = corr_col_valid_q ?
      syndromes_t'(SYNDROMES_W'(col_rdata[corr_col_bank_q])) : '0;
  assign sched_row_rd_syndrome_o = sched_row_valid_q ?
      syndromes_t'(SYNDROMES_W'(row_rdata[sched_row_bank_q])) : '0;
  assign corr_row_rd_syndrome_o = corr_row_valid_q ?
      syndromes_t'(SYNDROMES_W'(row_rdata[corr_row_bank_q])) : '0;
  assign sched_row_rd_info_o = sched_info_valid_q ? info_unpack(info_rdata[sched_row_bank_q]) : '0;

  // Flags of the decoding bank
  assign row_nonzero_o = bitmap_t'(row_nonzero_q[decode_bank_i]);
  assign col_nonzero_o = bitmap_t'(col_nonzero_q[decode_bank_i]);
  assign row_lost_o = bitmap_t'(lost_q[decode_bank_i]);

  // Elaboration checks
  initial begin
    assert (ROWS <= MAX_DIM && COLS <= MAX_DIM)
    else $error("geometry exceeds %0d", MAX_DIM);
    assert (ROW_PARITY <= MAX_PARITY && COL_PARITY <= MAX_PARITY)
    else $error("parity count exceeds %0d", MAX_PARITY);
  end

  // The scheduler and the corrector never read one array together
  a_col_readers_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(sched_col_rd_valid_i && corr_col_rd_valid_i));
  a_row_readers_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(sched_row_rd_valid_i && corr_row_rd_valid_i));

  // The two sides never meet on one port of one bank
  a_col_read_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_col_rd_valid_i && (sched_col_rd_valid_i || corr_col_rd_valid_i)
      |-> fill_col_rd_bank_i != decode_bank_i);
  a_col_write_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_col_wr_valid_i && corr_col_wr_valid_i |-> fill_col_wr_bank_i != decode_bank_i);
  a_row_write_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_row_wr_valid_i && corr_row_wr_valid_i |-> fill_row_wr_bank_i != decode_bank_i);

  // A read meets a write of the same entry only from its own client, and the ingest's column
  // accumulator and the corrector forward around those
  a_fill_col_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_col_rd_valid_i && corr_col_wr_valid_i && fill_col_rd_bank_i == decode_bank_i
      |-> fill_col_rd_index_i != corr_col_wr_index_i);
  a_sched_col_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_col_rd_valid_i |->
      !(corr_col_wr_valid_i && corr_col_wr_index_i == sched_col_rd_index_i)
      && !(fill_col_wr_valid_i && fill_col_wr_bank_i == decode_bank_i
           && fill_col_wr_index_i == sched_col_rd_index_i));
  a_sched_row_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_row_rd_valid_i |->
      !(corr_row_wr_valid_i && corr_row_wr_index_i == sched_row_rd_index_i)
      && !(fill_row_wr_valid_i && fill_row_wr_bank_i == decode_bank_i
           && fill_row_wr_index_i == sched_row_rd_index_i));
  a_corr_col_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      corr_col_rd_valid_i && fill_col_wr_valid_i && fill_col_wr_bank_i == decode_bank_i
      |-> corr_col_rd_index_i != fill_col_wr_index_i);
  a_corr_row_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      corr_row_rd_valid_i && fill_row_wr_valid_i && fill_row_wr_bank_i == decode_bank_i
      |-> corr_row_rd_index_i != fill_row_wr_index_i);

  // Writes stay inside the block
  a_fill_col_write_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_col_wr_valid_i |-> int'(fill_col_wr_index_i) < COLS);
  a_corr_col_write_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      corr_col_wr_valid_i |-> int'(corr_col_wr_index_i) < COLS);
  a_fill_row_write_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_row_wr_valid_i |-> int'(fill_row_wr_index_i) < ROWS);
  a_corr_row_write_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      corr_row_wr_valid_i |-> int'(corr_row_wr_index_i) < ROWS);
  a_lost_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_lost_valid_i |-> int'(fill_lost_index_i) < ROWS);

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

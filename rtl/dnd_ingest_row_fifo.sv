// Ingest row FIFO and fix merge

module dnd_ingest_row_fifo #(
    parameter dnd_pkg::build_t BUILD = dnd_pkg::BUILD_DEFAULT,
    parameter int unsigned DEPTH = 512,
    parameter int unsigned ROW_DEPTH = 8,
    parameter type placed_byte_t = dnd_ingest_pkg::placed_byte_t,
    parameter type row_event_t = dnd_ingest_pkg::row_event_t,
    parameter type row_desc_t = dnd_ingest_pkg::row_desc_t,
    parameter type row_fix_t = dnd_ingest_pkg::row_fix_t,
    parameter type release_t = dnd_ingest_pkg::release_t,
    parameter type row_outcome_t = dnd_ingest_pkg::row_outcome_t
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Bytes and row ends in arrival order
    input  logic                                   placed_valid_i,
    // Only the data byte and the framing of a row end are queued.
    // verilator lint_off UNUSEDSIGNAL
    input  placed_byte_t                           placed_i,
    input  logic                                   event_valid_i,
    input  row_event_t                             event_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         [dnd_pkg::BANK_COUNT-1:0] squash_i,
    // Pass-1 fixes in row order
    input  logic                                   fix_valid_i,
    input  row_fix_t                               fix_i,
    output logic                                   fix_pop_o,
    // Released bytes, one cycle after the release
    output logic                                   out_valid_o,
    output release_t                               out_o,
    output logic         [     dnd_pkg::SYM_W-1:0] out_data_o,
    // Row outcomes in row order
    output logic                                   outcome_valid_o,
    output row_outcome_t                           outcome_o,
    output logic         [dnd_pkg::BANK_COUNT-1:0] busy_o
);

  localparam int unsigned COLS = BUILD.cols;
  localparam int unsigned INDEX_W = dnd_pkg::INDEX_W;
  localparam int unsigned COUNT_W = dnd_ingest_pkg::COUNT_ROW_W;
  localparam int unsigned ADDR_W = dnd_ingest_pkg::BYTE_ADDR_W;
  localparam int unsigned FIX_W = dnd_pkg::COUNT_W;
  localparam int unsigned FIX_SLOT_W = $clog2(dnd_pkg::MAX_PARITY);
  localparam int unsigned POINTER_W = $clog2(DEPTH);
  localparam int unsigned ROW_COUNT_W = $clog2(ROW_DEPTH + 1);

  logic      [          POINTER_W-1:0]                  write_q;
  logic      [          POINTER_W-1:0]                  read_q;
  logic      [            POINTER_W:0]                  fill_q;
  logic      [            POINTER_W:0]                  fill_d;

  row_desc_t                                            desc;
  logic                                                 desc_push_ready;
  logic                                                 head_valid;
  row_desc_t                                            head;
  logic                                                 head_pop;

  logic      [            COUNT_W-1:0]                  col_q;
  logic      [              FIX_W-1:0]                  fix_index_q;
  logic      [         FIX_SLOT_W-1:0]                  fix_slot;
  logic                                                 squashed;
  logic                                                 fix_match;
  logic                                                 release_byte;
  logic                                                 discard;
  logic                                                 last_byte;
  logic      [            COUNT_W-1:0]                  remaining;
  logic                                                 fix_hit;
  logic      [     dnd_pkg::SYM_W-1:0]                  fix_value;
  logic      [          POINTER_W-1:0]                  read_step;

  logic      [dnd_pkg::BANK_COUNT-1:0][ROW_COUNT_W-1:0] rows_q;

  // Queue the byte
  dnd_ram_1r1w #(
      .WORDS(DEPTH),
      .WIDTH(dnd_pkg::SYM_W)
  ) u_bytes (
      .clk_i       (clk_i),
      .read_i      (release_byte),
      .read_addr_i (read_q),
      .read_data_o (out_data_o),
      .write_i     (placed_valid_i),
      .write_addr_i(write_q),
      .write_data_i(placed_i.data)
  );

  // Queue the row behind its bytes
  assign desc = '{
          bank: event_i.frame.bank,
          row: event_i.frame.row,
          base: ADDR_W'(event_i.frame.row) * ADDR_W'(COLS),
          stored: event_i.frame.stored,
          lost: event_i.frame.lost,
          skip: event_i.frame.skip,
          block_last: event_i.frame.block_last,
          score: event_i.info.score
      };

  dnd_fifo #(
      .DEPTH (ROW_DEPTH),
      .data_t(row_desc_t)
  ) u_rows (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(event_valid_i),
      .push_ready_o(desc_push_ready),
      .push_data_i (desc),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (head),
      // The fill level is not needed, the push assertion guards the depth.
      // verilator lint_off PINCONNECTEMPTY
      .count_o     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Release an intact row only once its fixes are back; drop rows of a dropped block
  assign squashed = dnd_ingest_pkg::bank_flag(squash_i, head.bank);
  assign fix_match = fix_valid_i && fix_i.bank == head.bank && fix_i.row == head.row;
  assign discard = head_valid && squashed;
  assign release_byte = head_valid && !squashed && (head.lost || fix_valid_i);
  assign last_byte = col_q == head.stored - 1'b1;
  assign remaining = head.stored - col_q;
  assign head_pop = discard || (release_byte && last_byte);
  assign fix_pop_o = head_pop && !head.lost && fix_match;

  // Merge the next fix of the row
  // The slot drops the top bit of the index, which is set only once every fix has been merged.
  assign fix_slot = fix_index_q[FIX_SLOT_W-1:0];
  assign fix_hit = !head.lost && fix_index_q < fix_i.fix_count
                && fix_i.fix_pos[fix_slot] == INDEX_W'(col_q);
  assign fix_value = fix_hit ? fix_i.fix_value[fix_slot] : '0;

  assign read_step = discard ? POINTER_W'(remaining) : POINTER_W'(release_byte);
  assign fill_d = fill_q + (POINTER_W + 1)'(placed_valid_i) - (POINTER_W + 1)'(read_step);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q     <= '0;
      read_q      <= '0;
      fill_q      <= '0;
      col_q       <= '0;
      fix_index_q <= '0;
    end else begin
      if (placed_valid_i) begin
        write_q <= write_q + 1'b1;
      end
      read_q <= read_q + read_step;
      fill_q <= fill_d;
      if (head_pop) begin
        col_q       <= '0;
        fix_index_q <= '0;
      end else if (release_byte) begin
        col_q       <= col_q + 1'b1;
        fix_index_q <= fix_index_q + FIX_W'(fix_hit);
      end
    end
  end

  // Released byte and row outcome
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o     <= 1'b0;
      out_o           <= '0;
      outcome_valid_o <= 1'b0;
      outcome_o       <= '0;
    end else begin
      out_valid_o     <= release_byte || (discard && head.block_last);
      outcome_valid_o <= release_byte && last_byte;
      if (release_byte || discard) begin
        out_o.has_byte  <= release_byte;
        out_o.block_end <= head.block_last && (discard || last_byte);
        out_o.bank      <= head.bank;
        out_o.row       <= head.row;
        out_o.col       <= INDEX_W'(col_q);
        out_o.addr      <= head.base + ADDR_W'(col_q);
        out_o.fix       <= fix_value;
      end
      if (release_byte && last_byte) begin
        outcome_o.bank   <= head.bank;
        outcome_o.row    <= head.row;
        outcome_o.failed <= head.lost || !fix_i.accept;
        outcome_o.lost   <= head.lost;
        outcome_o.score  <= head.score;
        outcome_o.skip   <= head.skip;
      end
    end
  end

  // Rows of each bank still queued
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_q <= '0;
    end else begin
      for (int bank = 0; bank < dnd_pkg::BANK_COUNT; bank++) begin
        rows_q[bank] <= rows_q[bank]
            + ROW_COUNT_W'(event_valid_i && event_i.frame.bank == dnd_pkg::BANK_W'(bank))
            - ROW_COUNT_W'(head_pop && head.bank == dnd_pkg::BANK_W'(bank));
      end
    end
  end

  for (genvar bank = 0; bank < dnd_pkg::BANK_COUNT; bank++) begin : g_busy
    assign busy_o[bank] = rows_q[bank] != '0 || (out_valid_o && out_o.bank == dnd_pkg::BANK_W'(bank));
  end

  // Elaboration checks
  initial begin
    assert (DEPTH == 2 ** POINTER_W)
    else $error("dnd_ingest_row_fifo depth must be a power of two");
  end

  // Assertions
  a_bytes_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(fill_q) <= DEPTH);
  a_bytes_no_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_byte && placed_valid_i |-> read_q != write_q);
  a_rows_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_valid_i |-> desc_push_ready);
  a_release_has_bytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_byte |-> fill_q != '0 && head.stored != '0);
  a_discard_has_bytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      discard |-> int'(fill_q) >= int'(remaining));
  a_fix_for_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_byte && !head.lost |-> fix_match);
  a_fixes_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_byte && last_byte && !head.lost && fix_i.accept |->
      fix_index_q + FIX_W'(fix_hit) == fix_i.fix_count);

endmodule

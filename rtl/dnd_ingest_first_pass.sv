// Ingest first row pass

module dnd_ingest_first_pass #(
    parameter dnd_pkg::build_t BUILD = dnd_pkg::BUILD_DEFAULT,
    parameter type job_t = dnd_pkg::job_t,
    parameter type result_t = dnd_pkg::result_t,
    parameter type syndromes_t = dnd_pkg::syndromes_t,
    parameter type row_info_t = dnd_pkg::row_info_t,
    parameter type row_event_t = dnd_ingest_pkg::row_event_t,
    parameter type row_fix_t = dnd_ingest_pkg::row_fix_t,
    parameter type pending_row_t = dnd_ingest_pkg::pending_row_t,
    parameter type lost_range_t = dnd_ingest_pkg::lost_range_t,
    parameter type policy_e = dnd_pkg::erasure_policy_e,
    parameter type limit_t = dnd_ingest_pkg::limit_t,
    parameter type take_t = dnd_pkg::weighted_take_t,
    parameter int unsigned JOB_DEPTH = 2,
    parameter int unsigned PENDING_DEPTH = 4,
    parameter int unsigned FIX_DEPTH = 4
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Row ends and block state per bank
    input  logic                                  event_valid_i,
    input  row_event_t                            event_i,
    input  logic        [dnd_pkg::BANK_COUNT-1:0] squash_i,
    input  policy_e     [dnd_pkg::BANK_COUNT-1:0] policy_i,
    input  limit_t      [dnd_pkg::BANK_COUNT-1:0] row_limit_i,
    // Engine
    output logic                                  job_valid_o,
    input  logic                                  job_ready_i,
    output job_t                                  job_o,
    input  logic                                  result_valid_i,
    input  result_t                               result_i,
    // Fixes toward the row FIFO
    output logic                                  fix_valid_o,
    input  logic                                  fix_pop_i,
    output row_fix_t                              fix_o,
    // Syndrome store
    output logic                                  row_wr_valid_o,
    output logic        [    dnd_pkg::BANK_W-1:0] row_wr_bank_o,
    output logic        [   dnd_pkg::INDEX_W-1:0] row_wr_index_o,
    output syndromes_t                            row_wr_syndrome_o,
    output row_info_t                             row_wr_info_o,
    output logic                                  missing_valid_o,
    output logic        [    dnd_pkg::BANK_W-1:0] missing_bank_o,
    output logic        [     dnd_pkg::INDEX_W:0] missing_from_o,
    output logic                                  range_valid_o,
    output lost_range_t                           range_o,
    // Block tallies
    output logic                                  tally_valid_o,
    output logic        [    dnd_pkg::BANK_W-1:0] tally_bank_o,
    output logic        [     dnd_pkg::INDEX_W:0] tally_first_errors_o,
    output logic        [   dnd_pkg::COUNT_W-1:0] tally_erasures_o,
    output logic                                  tally_lost_o,
    output logic                                  tally_last_o,
    output logic        [     dnd_pkg::INDEX_W:0] tally_rows_received_o,
    output logic                                  symbols_valid_o,
    output logic        [    dnd_pkg::BANK_W-1:0] symbols_bank_o,
    output logic        [   dnd_pkg::COUNT_W-1:0] symbols_o,
    // Rows of each bank still in the engine or waiting to be written
    output logic        [dnd_pkg::BANK_COUNT-1:0] busy_o
);

  localparam int unsigned ROWS = BUILD.rows;
  localparam int unsigned INDEX_W = dnd_pkg::INDEX_W;
  localparam int unsigned COUNT_W = dnd_ingest_pkg::COUNT_ROW_W;
  localparam int unsigned FIX_W = dnd_pkg::COUNT_W;
  localparam int unsigned PENDING_COUNT_W = $clog2(PENDING_DEPTH + 1);
  localparam int unsigned PARITY = BUILD.row_parity;

  logic                                                        live;
  logic                                                        intact;
  logic                                                        nonzero;
  logic         [              FIX_W-1:0]                      erasures;
  job_t                                                        job;
  pending_row_t                                                pending;
  logic                                                        job_push_ready;
  logic                                                        pending_push_ready;
  logic                                                        pending_valid;
  pending_row_t                                                pending_head;
  logic         [              INDEX_W:0]                      next_row;

  logic                                                        result_valid_q;
  result_t                                                     result_q;
  logic                                                        result_live;
  logic                                                        fix_push_ready;
  row_fix_t                                                    fix;
  logic         [              FIX_W-1:0]                      nonzero_fixes;

  logic                                                        lost_write;
  logic                                                        hold_valid_q;
  pending_row_t                                                hold_q;

  logic         [dnd_pkg::BANK_COUNT-1:0][PENDING_COUNT_W-1:0] pending_count_q;
  logic                                                        event_squashed;
  policy_e                                                     event_policy;
  limit_t                                                      event_limit;
  logic         [              FIX_W-1:0]                      all_or_none;
  take_t                                                       weighted;
  logic                                                        result_squashed;

  assign event_squashed = dnd_ingest_pkg::bank_flag(squash_i, event_i.frame.bank);

  // Read the pass-1 policy and row limit of the event's block
  always_comb begin
    event_policy = dnd_pkg::ERASE_NONE;
    event_limit  = '0;
    for (int bank = 0; bank < dnd_pkg::BANK_COUNT; bank++) begin
      if (event_i.frame.bank == dnd_pkg::BANK_W'(bank)) begin
        event_policy = policy_i[bank];
        event_limit  = row_limit_i[bank];
      end
    end
  end

  assign live = event_valid_i && !event_squashed;
  assign intact = !event_i.frame.lost;
  assign nonzero = event_i.syndrome != '0;

  // Choose the erasures of the pass-1 job
  assign all_or_none = event_i.info.overflow ? '0 : event_i.info.flag_count;

  assign weighted = dnd_pkg::weighted_take(
      (INDEX_W + 1)'(event_i.info.flag_count), event_i.info.overflow, event_limit, PARITY
  );

  always_comb begin
    case (event_policy)
      dnd_pkg::ERASE_FLAGS:    erasures = all_or_none;
      dnd_pkg::ERASE_WEIGHTED: erasures = weighted.count;
      default:                 erasures = '0;
    endcase
  end

  assign next_row = (INDEX_W + 1)'(event_i.frame.row) + 1'b1;

  // Build the pass-1 job of an intact row
  always_comb begin
    job = '0;
    job.kind = dnd_pkg::CW_ROW;
    job.first_pass = 1'b1;
    job.force_fail = 1'b0;
    job.cut = event_policy == dnd_pkg::ERASE_WEIGHTED && weighted.cut;
    job.index = event_i.frame.row;
    job.erasure_count = erasures;
    for (int lane = 0; lane < dnd_pkg::MAX_PARITY; lane++) begin
      job.erasure_pos[lane] = lane < int'(erasures) ? event_i.info.flag_pos[lane] : '0;
    end
    job.syndrome = event_i.syndrome;
  end

  assign pending = '{
          bank: event_i.frame.bank,
          row: event_i.frame.row,
          syndrome: event_i.syndrome,
          info: event_i.info
      };

  dnd_fifo #(
      .DEPTH (JOB_DEPTH),
      .data_t(job_t)
  ) u_job_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(live && intact),
      .push_ready_o(job_push_ready),
      .push_data_i (job),
      .pop_valid_o (job_valid_o),
      .pop_ready_i (job_ready_i),
      .pop_data_o  (job_o),
      // The fill level is not needed, the push assertion guards the depth.
      // verilator lint_off PINCONNECTEMPTY
      .count_o     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  dnd_fifo #(
      .DEPTH (PENDING_DEPTH),
      .data_t(pending_row_t)
  ) u_pending (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(live && intact),
      .push_ready_o(pending_push_ready),
      .push_data_i (pending),
      .pop_valid_o (pending_valid),
      .pop_ready_i (result_valid_q),
      .pop_data_o  (pending_head),
      // The fill level is not needed, the push assertion guards the depth.
      // verilator lint_off PINCONNECTEMPTY
      .count_o     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Register the result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      result_q       <= '0;
    end else begin
      result_valid_q <= result_valid_i;
      if (result_valid_i) begin
        result_q <= result_i;
      end
    end
  end

  assign result_squashed = dnd_ingest_pkg::bank_flag(squash_i, pending_head.bank);
  assign result_live = result_valid_q && !result_squashed;

  // Count the nonzero fixes of an accepted word
  always_comb begin
    nonzero_fixes = '0;
    for (int fix_index = 0; fix_index < dnd_pkg::MAX_PARITY; fix_index++) begin
      if (fix_index < int'(result_q.fix_count) && result_q.fix_value[fix_index] != '0) begin
        nonzero_fixes = nonzero_fixes + 1'b1;
      end
    end
  end

  assign fix = '{
          bank: pending_head.bank,
          row: pending_head.row,
          accept: result_q.accept,
          fix_count: result_q.accept ? result_q.fix_count : '0,
          fix_pos: result_q.fix_pos,
          fix_value: result_q.fix_value
      };

  dnd_fifo #(
      .DEPTH (FIX_DEPTH),
      .data_t(row_fix_t)
  ) u_fixes (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(result_live),
      .push_ready_o(fix_push_ready),
      .push_data_i (fix),
      .pop_valid_o (fix_valid_o),
      .pop_ready_i (fix_pop_i),
      .pop_data_o  (fix_o),
      // The fill level is not needed, the push assertion guards the depth.
      // verilator lint_off PINCONNECTEMPTY
      .count_o     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Lost rows are written when they end; a result waits one cycle in a holding register
  assign lost_write = live && event_i.frame.lost;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_q       <= '0;
    end else begin
      if (hold_valid_q && !lost_write) begin
        hold_valid_q <= 1'b0;
      end
      if (result_live) begin
        hold_valid_q    <= 1'b1;
        hold_q          <= pending_head;
        hold_q.syndrome <= result_q.accept ? '0 : pending_head.syndrome;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_wr_valid_o    <= 1'b0;
      row_wr_bank_o     <= '0;
      row_wr_index_o    <= '0;
      row_wr_syndrome_o <= '0;
      row_wr_info_o     <= '0;
    end else begin
      row_wr_valid_o <= lost_write || hold_valid_q;
      if (lost_write) begin
        row_wr_bank_o     <= event_i.frame.bank;
        row_wr_index_o    <= event_i.frame.row;
        row_wr_syndrome_o <= event_i.syndrome;
        row_wr_info_o     <= event_i.info;
      end else if (hold_valid_q) begin
        row_wr_bank_o     <= hold_q.bank;
        row_wr_index_o    <= hold_q.row;
        row_wr_syndrome_o <= hold_q.syndrome;
        row_wr_info_o     <= hold_q.info;
      end
    end
  end

  // Mark lost and skipped rows; rows after the last one are missing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_valid_o   <= 1'b0;
      range_o         <= '0;
      missing_valid_o <= 1'b0;
      missing_bank_o  <= '0;
      missing_from_o  <= '0;
    end else begin
      range_valid_o   <= 1'b0;
      missing_valid_o <= 1'b0;
      if (live) begin
        range_o.bank <= event_i.frame.bank;
        range_o.first <= event_i.frame.lost ? COUNT_W'(event_i.frame.row) : COUNT_W'(next_row);
        range_o.last  <= event_i.frame.block_last ? COUNT_W'(next_row)
                                                  : COUNT_W'(next_row) + event_i.frame.skip;
        range_valid_o <= event_i.frame.lost || (!event_i.frame.block_last
                                                && event_i.frame.skip != '0);
        missing_bank_o <= event_i.frame.bank;
        missing_from_o <= next_row;
        missing_valid_o <= event_i.frame.block_last && int'(next_row) < ROWS;
      end
    end
  end

  // Tallies of each row end and each result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tally_valid_o         <= 1'b0;
      tally_bank_o          <= '0;
      tally_first_errors_o  <= '0;
      tally_erasures_o      <= '0;
      tally_lost_o          <= 1'b0;
      tally_last_o          <= 1'b0;
      tally_rows_received_o <= '0;
      symbols_valid_o       <= 1'b0;
      symbols_bank_o        <= '0;
      symbols_o             <= '0;
    end else begin
      tally_valid_o   <= event_valid_i;
      symbols_valid_o <= result_live;
      if (event_valid_i) begin
        tally_bank_o          <= event_i.frame.bank;
        tally_first_errors_o  <= (INDEX_W + 1)'(event_i.frame.lost || nonzero) + event_i.frame.skip;
        tally_erasures_o      <= intact ? erasures : '0;
        tally_lost_o          <= event_i.frame.lost || event_i.frame.skip != '0;
        tally_last_o          <= event_i.frame.block_last;
        tally_rows_received_o <= event_i.frame.past_end ? (INDEX_W + 1)'(ROWS) : next_row;
      end
      if (result_live) begin
        symbols_bank_o <= pending_head.bank;
        symbols_o      <= result_q.accept ? nonzero_fixes : '0;
      end
    end
  end

  // Rows of each bank not yet written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_count_q <= '0;
    end else begin
      for (int bank = 0; bank < dnd_pkg::BANK_COUNT; bank++) begin
        pending_count_q[bank] <= pending_count_q[bank]
            + PENDING_COUNT_W'(live && intact && event_i.frame.bank == dnd_pkg::BANK_W'(bank))
            - PENDING_COUNT_W'(result_valid_q && pending_head.bank == dnd_pkg::BANK_W'(bank));
      end
    end
  end

  for (genvar bank = 0; bank < dnd_pkg::BANK_COUNT; bank++) begin : g_busy
    assign busy_o[bank] = pending_count_q[bank] != '0
                       || (hold_valid_q && hold_q.bank == dnd_pkg::BANK_W'(bank))
                       || (row_wr_valid_o && row_wr_bank_o == dnd_pkg::BANK_W'(bank))
                       || (range_valid_o && range_o.bank == dnd_pkg::BANK_W'(bank));
  end

  // Assertions
  a_job_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live && intact |-> job_push_ready);
  a_pending_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live && intact |-> pending_push_ready);
  a_fix_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_live |-> fix_push_ready);
  a_result_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_q |-> pending_valid);
  a_result_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_q |-> result_q.index == pending_head.row && result_q.kind == dnd_pkg::CW_ROW
                         && result_q.first_pass);
  a_result_without_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_q |-> result_q.key == '0);
  a_result_within_parity :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_q && result_q.accept |->
      !result_q.force_fail
      && 2 * int'(result_q.error_count) + int'(result_q.erasure_count) <= int'(BUILD.row_parity));
  a_hold_not_overwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_live |-> !(hold_valid_q && lost_write));
  a_erasures_within_list :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      live && intact |-> erasures <= event_i.info.flag_count && int'(erasures) <= PARITY);
  a_weighted_within_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      live && intact && event_policy == dnd_pkg::ERASE_WEIGHTED |->
      erasures == event_i.info.flag_count && !event_i.info.overflow
      || int'(erasures) <= int'(event_limit) && int'(erasures) + 2 <= int'(PARITY));
  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_o && !job_ready_i |=> job_valid_o && $stable(
      job_o
  ));

endmodule

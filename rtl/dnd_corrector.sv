// Later-pass corrector

module dnd_corrector #(
    parameter dnd_pkg::build_t BUILD = dnd_pkg::BUILD_DEFAULT,
    parameter type result_t = dnd_pkg::result_t,
    parameter type buf_access_t = dnd_pkg::buf_access_t,
    parameter type syndromes_t = dnd_pkg::syndromes_t,
    parameter type cw_done_t = dnd_pkg::cw_done_t
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic        [  dnd_pkg::BUF_ID_W-1:0] buffer_i,
    input  logic                                  raw_mode_i,
    input  logic                                  result_valid_i,
    output logic                                  result_ready_o,
    input  result_t                               result_i,
    output logic                                  buf_valid_o,
    output buf_access_t                           buf_o,
    input  logic        [dnd_pkg::BUF_CODE_W-1:0] buf_rdata_i,        // 2 cycles after a read
    output logic                                  col_rd_valid_o,
    output logic        [   dnd_pkg::INDEX_W-1:0] col_rd_index_o,
    input  syndromes_t                            col_rd_data_i,      // next cycle
    output logic                                  col_wr_valid_o,
    output logic        [   dnd_pkg::INDEX_W-1:0] col_wr_index_o,
    output syndromes_t                            col_wr_data_o,
    output logic                                  row_rd_valid_o,
    output logic        [   dnd_pkg::INDEX_W-1:0] row_rd_index_o,
    input  syndromes_t                            row_rd_syndrome_i,  // next cycle
    output logic                                  row_wr_valid_o,
    output logic        [   dnd_pkg::INDEX_W-1:0] row_wr_index_o,
    output syndromes_t                            row_wr_syndrome_o,
    output logic                                  done_valid_o,
    output cw_done_t                              done_o,
    output logic                                  idle_o
);

  import dnd_pkg::*;

  localparam int unsigned LANE_W = $clog2(WORD_BYTES);
  localparam int unsigned BYTE_ADDR_W = BUF_ADDR_W + LANE_W;
  localparam int unsigned FIX_W = $clog2(MAX_PARITY);
  localparam int unsigned SLOT_W = FIX_W + 1;
  localparam int unsigned ROW_SLOTS = 2 * BUILD.row_parity;
  localparam int unsigned COL_SLOTS = 2 * BUILD.col_parity;

  typedef logic [BYTE_ADDR_W-1:0] byte_addr_t;
  typedef logic [BUF_ADDR_W-1:0] word_addr_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [FIX_W-1:0] fix_t;
  typedef logic [MAX_PARITY-1:0] fix_mask_t;
  typedef logic [MAX_PARITY-1:0][SYM_W-1:0] symbols_t;

  // Reduce a 12-bit exponent modulo 255. A result of 255 is kept because alpha^255 is 1.
  function automatic symbol_t fold_exponent(input logic [11:0] exponent);
    logic [8:0] partial;
    partial = 9'(exponent[7:0]) + 9'(exponent[11:8]);
    return partial[7:0] + SYM_W'(partial[8]);
  endfunction

  // Accept one result per window
  logic  running_q;
  slot_t gap_q;
  logic  accept;

  assign result_ready_o = running_q && gap_q == '0;
  assign accept = result_valid_i && result_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      gap_q     <= '0;
    end else begin
      running_q <= 1'b1;
      if (accept) begin
        gap_q <= slot_t'((result_i.kind == CW_ROW ? ROW_SLOTS : COL_SLOTS) - 1);
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end
    end
  end

  // Capture the result
  logic                   s0_valid_q;
  // The error count, pass marker and forced-fail bit are not needed after the engine
  /* verilator lint_off UNUSEDSIGNAL */
  result_t                s0_result_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   s0_raw_q;
  logic    [BUF_ID_W-1:0] s0_buffer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      s0_result_q <= result_i;
      s0_raw_q    <= raw_mode_i;
      s0_buffer_q <= buffer_i;
    end
  end

  // Mark valid fixes and count the nonzero ones
  logic                        s1_valid_q;
  cw_kind_e                    s1_kind_q;
  fail_key_t                   s1_key_q;
  logic       [   INDEX_W-1:0] s1_index_q;
  logic                        s1_accept_q;
  logic       [   COUNT_W-1:0] s1_erasures_q;
  logic                        s1_raw_q;
  logic       [  BUF_ID_W-1:0] s1_buffer_q;
  fix_mask_t                   s1_fix_valid_q;
  symbols_t                    s1_value_q;
  positions_t                  s1_pos_q;
  byte_addr_t [MAX_PARITY-1:0] s1_product_q;
  symbol_t                     s1_distance_q;
  logic       [   COUNT_W-1:0] s1_corrected_q;

  fix_mask_t                   s0_fix_valid;
  logic       [   COUNT_W-1:0] s0_corrected;
  byte_addr_t [MAX_PARITY-1:0] s0_product;
  symbol_t                     s0_distance;

  always_comb begin
    s0_corrected = '0;
    for (int fix = 0; fix < MAX_PARITY; fix++) begin
      s0_fix_valid[fix] = s0_result_q.accept && COUNT_W'(fix) < s0_result_q.fix_count;
      if (s0_fix_valid[fix] && s0_result_q.fix_value[fix] != '0) begin
        s0_corrected = s0_corrected + 1'b1;
      end
    end
  end

  // Multiply by the column count here and add the offset one stage later to keep both stages short
  always_comb begin
    for (int fix = 0; fix < MAX_PARITY; fix++) begin
      if (s0_result_q.kind == CW_ROW) begin
        s0_product[fix] = byte_addr_t'(s0_result_q.index) * byte_addr_t'(BUILD.cols);
      end else begin
        s0_product[fix] = byte_addr_t'(s0_result_q.fix_pos[fix]) * byte_addr_t'(BUILD.cols);
      end
    end
    if (s0_result_q.kind == CW_ROW) begin
      s0_distance = SYM_W'(BUILD.rows - 1) - s0_result_q.index;
    end else begin
      s0_distance = SYM_W'(BUILD.cols - 1) - s0_result_q.index;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_valid_q) begin
      s1_kind_q      <= s0_result_q.kind;
      s1_key_q       <= s0_result_q.key;
      s1_index_q     <= s0_result_q.index;
      s1_accept_q    <= s0_result_q.accept;
      s1_erasures_q  <= s0_result_q.erasure_count;
      s1_raw_q       <= s0_raw_q;
      s1_buffer_q    <= s0_buffer_q;
      s1_fix_valid_q <= s0_fix_valid;
      s1_value_q     <= s0_result_q.fix_value;
      s1_pos_q       <= s0_result_q.fix_pos;
      s1_product_q   <= s0_product;
      s1_distance_q  <= s0_distance;
      s1_corrected_q <= s0_corrected;
    end
  end

  // Add the address offsets and fold the multiplier exponents
  logic                        s2_valid_q;
  cw_kind_e                    s2_kind_q;
  fail_key_t                   s2_key_q;
  logic       [   INDEX_W-1:0] s2_index_q;
  logic                        s2_accept_q;
  logic       [   COUNT_W-1:0] s2_erasures_q;
  logic                        s2_raw_q;
  logic       [  BUF_ID_W-1:0] s2_buffer_q;
  fix_mask_t                   s2_fix_valid_q;
  symbols_t                    s2_value_q;
  positions_t                  s2_pos_q;
  byte_addr_t [MAX_PARITY-1:0] s2_address_q;
  symbols_t                    s2_exponent_q;
  logic       [   COUNT_W-1:0] s2_corrected_q;

  byte_addr_t [MAX_PARITY-1:0] s1_address;
  symbols_t                    s1_exponent;

  always_comb begin
    for (int fix = 0; fix < MAX_PARITY; fix++) begin
      if (s1_kind_q == CW_ROW) begin
        s1_address[fix] = s1_product_q[fix] + byte_addr_t'(s1_pos_q[fix]);
      end else begin
        s1_address[fix] = s1_product_q[fix] + byte_addr_t'(s1_index_q);
      end
    end
    for (int lane = 0; lane < MAX_PARITY; lane++) begin
      s1_exponent[lane] = fold_exponent(12'(lane) * 12'(s1_distance_q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_kind_q      <= s1_kind_q;
      s2_key_q       <= s1_key_q;
      s2_index_q     <= s1_index_q;
      s2_accept_q    <= s1_accept_q;
      s2_erasures_q  <= s1_erasures_q;
      s2_raw_q       <= s1_raw_q;
      s2_buffer_q    <= s1_buffer_q;
      s2_fix_valid_q <= s1_fix_valid_q;
      s2_value_q     <= s1_value_q;
      s2_pos_q       <= s1_pos_q;
      s2_address_q   <= s1_address;
      s2_exponent_q  <= s1_exponent;
      s2_corrected_q <= s1_corrected_q;
    end
  end

  // Split addresses, find word leaders and look up the cross multipliers
  word_addr_t  [MAX_PARITY-1:0] s2_word;
  lane_t       [MAX_PARITY-1:0] s2_lane;
  fix_mask_t                    s2_leader;
  symbols_t                     s2_multiplier;
  int unsigned                  s2_cross_parity;

  assign s2_cross_parity = s2_kind_q == CW_ROW ? BUILD.col_parity : BUILD.row_parity;

  always_comb begin
    for (int fix = 0; fix < MAX_PARITY; fix++) begin
      s2_word[fix] = s2_address_q[fix][BYTE_ADDR_W-1:LANE_W];
      s2_lane[fix] = s2_address_q[fix][LANE_W-1:0];
    end
    s2_leader[0] = s2_fix_valid_q[0];
    for (int fix = 1; fix < MAX_PARITY; fix++) begin
      s2_leader[fix] = s2_fix_valid_q[fix] && s2_word[fix] != s2_word[fix-1];
    end
    for (int lane = 0; lane < MAX_PARITY; lane++) begin
      if (lane < s2_cross_parity) begin
        s2_multiplier[lane] = gf_exp(s2_exponent_q[lane]);
      end else begin
        s2_multiplier[lane] = '0;
      end
    end
  end

  // Encode each fix value in its lane with the word encoder. The check bits are formed two stages
  // ahead of the write so that the write cycle holds only the word check and an XOR.
  typedef logic [BUF_CHECK_W-1:0] check_bits_t;

  check_bits_t [MAX_PARITY-1:0] s2_fix_check;

  for (genvar fix = 0; fix < MAX_PARITY; fix++) begin : g_fix_check
    logic [BUF_WORD_W-1:0] fix_word;

    assign fix_word = BUF_WORD_W'(s2_value_q[fix]) << (SYM_W * int'(s2_lane[fix]));

    dnd_secded_encode u_encode (
        .data_i (fix_word),
        .check_o(s2_fix_check[fix])
    );
  end

  // Hold the active codeword for two cycles per parity symbol
  logic                         active_q;
  slot_t                        slot_q;
  slot_t                        last_slot_q;
  cw_kind_e                     active_kind_q;
  fail_key_t                    active_key_q;
  logic        [   INDEX_W-1:0] active_index_q;
  logic                         active_accept_q;
  logic        [   COUNT_W-1:0] active_erasures_q;
  logic                         active_raw_q;
  logic        [  BUF_ID_W-1:0] active_buffer_q;
  fix_mask_t                    active_fix_valid_q;
  fix_mask_t                    active_leader_q;
  word_addr_t  [MAX_PARITY-1:0] active_word_q;
  lane_t       [MAX_PARITY-1:0] active_lane_q;
  symbols_t                     active_value_q;
  check_bits_t [MAX_PARITY-1:0] active_fix_check_q;
  positions_t                   active_pos_q;
  symbols_t                     active_multiplier_q;
  logic        [   COUNT_W-1:0] active_corrected_q;
  logic                         active_last;

  assign active_last = active_q && slot_q == last_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      slot_q   <= '0;
    end else if (s2_valid_q) begin
      active_q <= 1'b1;
      slot_q   <= '0;
    end else if (active_last) begin
      active_q <= 1'b0;
    end else if (active_q) begin
      slot_q <= slot_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      last_slot_q         <= slot_t'((s2_kind_q == CW_ROW ? ROW_SLOTS : COL_SLOTS) - 1);
      active_kind_q       <= s2_kind_q;
      active_key_q        <= s2_key_q;
      active_index_q      <= s2_index_q;
      active_accept_q     <= s2_accept_q;
      active_erasures_q   <= s2_erasures_q;
      active_raw_q        <= s2_raw_q;
      active_buffer_q     <= s2_buffer_q;
      active_fix_valid_q  <= s2_fix_valid_q;
      active_leader_q     <= s2_leader;
      active_word_q       <= s2_word;
      active_lane_q       <= s2_lane;
      active_value_q      <= s2_value_q;
      active_fix_check_q  <= s2_fix_check;
      active_pos_q        <= s2_pos_q;
      active_multiplier_q <= s2_multiplier;
      active_corrected_q  <= s2_corrected_q;
    end
  end

  // Zero the own syndromes of an accepted word
  logic                   own_write_q;
  cw_kind_e               own_kind_q;
  logic     [INDEX_W-1:0] own_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_write_q <= 1'b0;
    end else begin
      own_write_q <= s2_valid_q && s2_accept_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      own_kind_q  <= s2_kind_q;
      own_index_q <= s2_index_q;
    end
  end

  // Pair the buffer accesses as read, read, write, write for fixes 2p and 2p+1
  fix_t                  access_fix;
  fix_t                  mask_fix;
  logic                  access_write;
  logic [BUF_WORD_W-1:0] mask_next;
  logic [BUF_WORD_W-1:0] mask_q;

  assign access_fix   = {slot_q[SLOT_W-1:2], slot_q[0]};
  assign mask_fix     = {slot_q[SLOT_W-1:2], slot_q[1]};
  assign access_write = slot_q[1];

  // Merge every fix of the leader's word into its write mask
  always_comb begin
    mask_next = '0;
    for (int lane = 0; lane < WORD_BYTES; lane++) begin
      for (int fix = 0; fix < MAX_PARITY; fix++) begin
        if (active_fix_valid_q[fix] && active_word_q[fix] == active_word_q[mask_fix]
            && active_lane_q[fix] == lane_t'(lane)) begin
          mask_next[lane*SYM_W+:SYM_W] = mask_next[lane*SYM_W+:SYM_W] ^ active_value_q[fix];
        end
      end
    end
  end

  // Merge the check bits of the same fixes, which the linear code allows
  check_bits_t mask_check_next;
  check_bits_t mask_check_q;

  always_comb begin
    mask_check_next = '0;
    for (int fix = 0; fix < MAX_PARITY; fix++) begin
      if (active_fix_valid_q[fix] && active_word_q[fix] == active_word_q[mask_fix]) begin
        mask_check_next = mask_check_next ^ active_fix_check_q[fix];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    mask_q       <= mask_next;
    mask_check_q <= mask_check_next;
  end

  // Check the word as read
  logic        [BUF_WORD_W-1:0] read_data;
  check_bits_t                  read_check;
  logic                         read_corrected;
  logic                         read_uncorrectable;
  check_bits_t                  write_check;

  dnd_secded_check u_check (
      .word_i         (buf_rdata_i),
      .data_o         (read_data),
      .check_o        (read_check),
      .corrected_o    (read_corrected),
      .uncorrectable_o(read_uncorrectable)
  );

  // Poison an uncorrectable word so that every later read finds it uncorrectable again
  assign write_check = read_check ^ mask_check_q ^ (read_uncorrectable ? BUF_POISON : '0);

  // Check and fix the registered read data in the write cycle itself to keep two cycles per fix
  always_comb begin
    buf_valid_o = active_q && active_leader_q[access_fix] && !(access_write && active_raw_q);
    buf_o = '0;
    buf_o.buffer = active_buffer_q;
    buf_o.write = access_write;
    buf_o.addr = active_word_q[access_fix];
    buf_o.data = access_write ? {write_check, read_data ^ mask_q} : '0;
  end

  // Count the checked reads of the codeword, raw mode included
  logic               read_returned;
  logic [COUNT_W-1:0] memory_corrected_q;
  logic [COUNT_W-1:0] memory_uncorrectable_q;
  logic [COUNT_W-1:0] memory_corrected_next;
  logic [COUNT_W-1:0] memory_uncorrectable_next;

  assign read_returned = active_q && access_write && active_leader_q[access_fix];
  assign memory_corrected_next = memory_corrected_q + COUNT_W'(read_returned && read_corrected);
  assign memory_uncorrectable_next = memory_uncorrectable_q
                                     + COUNT_W'(read_returned && read_uncorrectable);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      memory_corrected_q     <= '0;
      memory_uncorrectable_q <= '0;
    end else if (s2_valid_q) begin
      memory_corrected_q     <= '0;
      memory_uncorrectable_q <= '0;
    end else begin
      memory_corrected_q     <= memory_corrected_next;
      memory_uncorrectable_q <= memory_uncorrectable_next;
    end
  end

  // Read a cross entry on every even slot and write it back two cycles later
  fix_t                     cross_fix;
  logic                     cross_read;
  logic       [INDEX_W-1:0] cross_index;
  syndromes_t               cross_term;

  assign cross_fix   = slot_q[SLOT_W-1:1];
  assign cross_read  = active_q && !slot_q[0] && active_fix_valid_q[cross_fix];
  assign cross_index = active_pos_q[cross_fix];

  always_comb begin
    cross_term = '0;
    for (int lane = 0; lane < MAX_PARITY; lane++) begin
      cross_term[lane] = gf_mul(active_value_q[cross_fix], active_multiplier_q[lane]);
    end
  end

  logic                     pending_q;
  cw_kind_e                 pending_kind_q;
  logic       [INDEX_W-1:0] pending_index_q;
  syndromes_t               pending_term_q;
  logic                     forward_q;
  syndromes_t               forward_data_q;
  logic                     cross_write_q;
  cw_kind_e                 cross_write_kind_q;
  logic       [INDEX_W-1:0] cross_write_index_q;
  syndromes_t               cross_write_data_q;
  syndromes_t               cross_read_data;
  syndromes_t               cross_base;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q     <= 1'b0;
      forward_q     <= 1'b0;
      cross_write_q <= 1'b0;
    end else begin
      pending_q     <= cross_read;
      forward_q     <= cross_read && cross_write_q && cross_write_index_q == cross_index;
      cross_write_q <= pending_q;
    end
  end

  // A read that meets the previous codeword's write of the same entry returns old data, so forward it
  always_ff @(posedge clk_i) begin
    if (cross_read) begin
      pending_kind_q  <= active_kind_q;
      pending_index_q <= cross_index;
      pending_term_q  <= cross_term;
      forward_data_q  <= cross_write_data_q;
    end
    if (pending_q) begin
      cross_write_kind_q  <= pending_kind_q;
      cross_write_index_q <= pending_index_q;
      cross_write_data_q  <= cross_base ^ pending_term_q;
    end
  end

  assign cross_read_data = pending_kind_q == CW_ROW ? col_rd_data_i : row_rd_syndrome_i;
  assign cross_base      = forward_q ? forward_data_q : cross_read_data;

  // Drive the store ports
  logic own_col_write;
  logic own_row_write;
  logic cross_col_write;
  logic cross_row_write;

  assign own_col_write     = own_write_q && own_kind_q == CW_COL;
  assign own_row_write     = own_write_q && own_kind_q == CW_ROW;
  assign cross_col_write   = cross_write_q && cross_write_kind_q == CW_ROW;
  assign cross_row_write   = cross_write_q && cross_write_kind_q == CW_COL;

  assign col_rd_valid_o    = cross_read && active_kind_q == CW_ROW;
  assign col_rd_index_o    = cross_index;
  assign row_rd_valid_o    = cross_read && active_kind_q == CW_COL;
  assign row_rd_index_o    = cross_index;

  assign col_wr_valid_o    = own_col_write || cross_col_write;
  assign col_wr_index_o    = own_col_write ? own_index_q : cross_write_index_q;
  assign col_wr_data_o     = own_col_write ? '0 : cross_write_data_q;
  assign row_wr_valid_o    = own_row_write || cross_row_write;
  assign row_wr_index_o    = own_row_write ? own_index_q : cross_write_index_q;
  assign row_wr_syndrome_o = own_row_write ? '0 : cross_write_data_q;

  // Report each codeword
  logic done_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= active_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (active_last) begin
      done_o.kind                 <= active_kind_q;
      done_o.key                  <= active_key_q;
      done_o.index                <= active_index_q;
      done_o.accept               <= active_accept_q;
      done_o.erasure_count        <= active_erasures_q;
      done_o.symbols_corrected    <= active_corrected_q;
      done_o.memory_corrected     <= memory_corrected_next;
      done_o.memory_uncorrectable <= memory_uncorrectable_next;
    end
  end

  assign done_valid_o = done_valid_q;

  assign idle_o = !(s0_valid_q || s1_valid_q || s2_valid_q || active_q || own_write_q
                    || pending_q || cross_write_q || done_valid_q);

  // Assertions
`ifndef SYNTHESIS
  logic     in_reset;
  cw_kind_e last_kind_q;
  logic     s0_positions_legal;

  assign in_reset = !rst_ni;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      last_kind_q <= result_i.kind;
    end
  end

  // Check that fixes ascend and stay inside the codeword
  always_comb begin
    s0_positions_legal = 1'b1;
    for (int fix = 0; fix < MAX_PARITY; fix++) begin
      if (s0_fix_valid[fix] && int'(s0_result_q.fix_pos[fix])
          >= (s0_result_q.kind == CW_ROW ? BUILD.cols : BUILD.rows)) begin
        s0_positions_legal = 1'b0;
      end
    end
    for (int fix = 1; fix < MAX_PARITY; fix++) begin
      if (s0_fix_valid[fix] && s0_result_q.fix_pos[fix] <= s0_result_q.fix_pos[fix-1]) begin
        s0_positions_legal = 1'b0;
      end
    end
  end

  initial begin
    assert (BUILD.row_parity % 2 == 0 && BUILD.col_parity % 2 == 0)
    else $fatal(1, "parity counts must be even");
    assert (BUILD.cols >= WORD_BYTES)
    else $fatal(1, "a row must span at least one buffer word");
  end

  // verilog_format: off
  a_result_stable :
  assert property (@(posedge clk_i) disable iff (in_reset)
    result_valid_i && !result_ready_o |=> result_valid_i && $stable(result_i));

  a_fix_count :
  assert property (@(posedge clk_i) disable iff (in_reset)
    accept && result_i.accept |->
      int'(result_i.fix_count) <= (result_i.kind == CW_ROW ? BUILD.row_parity : BUILD.col_parity));

  a_failed_word_has_no_fix :
  assert property (@(posedge clk_i) disable iff (in_reset)
    accept && !result_i.accept |-> result_i.fix_count == '0);

  a_no_overlap :
  assert property (@(posedge clk_i) disable iff (in_reset)
    s2_valid_q |-> !active_q || active_last);

  a_kind_held :
  assert property (@(posedge clk_i) disable iff (in_reset)
    accept && !idle_o |-> result_i.kind == last_kind_q);

  a_positions :
  assert property (@(posedge clk_i) disable iff (in_reset)
    s0_valid_q |-> s0_positions_legal);

  a_one_writer_per_array :
  assert property (@(posedge clk_i) disable iff (in_reset)
    !(own_col_write && cross_col_write) && !(own_row_write && cross_row_write));

  a_one_cross_read_per_two_cycles :
  assert property (@(posedge clk_i) disable iff (in_reset)
    pending_q |-> !cross_read);

  a_cross_collision_forwarded :
  assert property (@(posedge clk_i) disable iff (in_reset)
    cross_read && cross_write_q && cross_write_index_q == cross_index |=> forward_q);

  a_own_write_apart_from_cross_read :
  assert property (@(posedge clk_i) disable iff (in_reset)
    !(own_col_write && col_rd_valid_o) && !(own_row_write && row_rd_valid_o));

  int unsigned outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= 0;
    end else begin
      outstanding_q <= outstanding_q + 32'(accept) - 32'(done_valid_o);
    end
  end

  a_row_window :
  assert property (@(posedge clk_i) disable iff (in_reset)
    accept && result_i.kind == CW_ROW |=> !result_ready_o [* ROW_SLOTS - 1] ##1 result_ready_o);

  a_col_window :
  assert property (@(posedge clk_i) disable iff (in_reset)
    accept && result_i.kind == CW_COL |=> !result_ready_o [* COL_SLOTS - 1] ##1 result_ready_o);

  a_row_done_delay :
  assert property (@(posedge clk_i) disable iff (in_reset)
    accept && result_i.kind == CW_ROW |=> !idle_o [* ROW_SLOTS + 3] ##1 done_valid_o);

  a_col_done_delay :
  assert property (@(posedge clk_i) disable iff (in_reset)
    accept && result_i.kind == CW_COL |=> !idle_o [* COL_SLOTS + 3] ##1 done_valid_o);

  a_ready_when_free :
  assert property (@(posedge clk_i) disable iff (in_reset)
    running_q && gap_q == '0 |-> result_ready_o);

  a_done_expected :
  assert property (@(posedge clk_i) disable iff (in_reset) done_valid_o |-> outstanding_q != 0);

  a_ready_low_in_reset :
  assert property (@(posedge clk_i) in_reset |-> !result_ready_o);

  a_write_two_cycles_after_read :
  assert property (@(posedge clk_i) disable iff (in_reset)
    buf_valid_o && buf_o.write |->
      $past(buf_valid_o && !buf_o.write, 2) && $past(buf_o.addr, 2) == buf_o.addr);

  a_no_write_in_raw_mode :
  assert property (@(posedge clk_i) disable iff (in_reset)
    buf_valid_o && buf_o.write |-> !active_raw_q);

  a_memory_counts_within_reads :
  assert property (@(posedge clk_i) disable iff (in_reset)
    active_last |->
      int'(memory_corrected_next) + int'(memory_uncorrectable_next) <= $countones(active_leader_q));
  // verilog_format: on
`endif

endmodule

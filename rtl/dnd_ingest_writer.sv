// Ingest buffer word writer

module dnd_ingest_writer #(
    parameter type release_t    = dnd_ingest_pkg::release_t,
    parameter type inject_cfg_t = dnd_pkg::inject_cfg_t,
    parameter type buf_write_t  = dnd_pkg::buf_write_t
) (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic                                                         in_valid_i,
    // Row and column are the accumulator's.
    // verilator lint_off UNUSEDSIGNAL
    input  release_t                                                     in_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [     dnd_pkg::SYM_W-1:0]                        in_data_i,
    input  logic        [dnd_pkg::BANK_COUNT-1:0][dnd_pkg::BUF_ID_W-1:0] buffer_i,
    input  logic        [dnd_pkg::BANK_COUNT-1:0]                        raw_mode_i,
    input  inject_cfg_t [dnd_pkg::BANK_COUNT-1:0]                        inject_i,
    output logic                                                         write_valid_o,
    output buf_write_t                                                   write_o,
    output logic        [dnd_pkg::BANK_COUNT-1:0]                        busy_o
);

  localparam int unsigned LANE_W = dnd_ingest_pkg::LANE_W;
  localparam int unsigned ADDR_W = dnd_ingest_pkg::BYTE_ADDR_W;
  localparam int unsigned WORD_ADDR_W = dnd_pkg::BUF_ADDR_W;
  localparam int unsigned SYM_W = dnd_pkg::SYM_W;
  localparam int unsigned CODE_W = dnd_pkg::BUF_CODE_W;
  localparam int unsigned CODE_BIT_W = dnd_pkg::CODE_BIT_W;

  logic                                              word_valid_q;
  logic                                              word_end_q;
  logic        [     dnd_pkg::BANK_W-1:0]            word_bank_q;
  logic        [         WORD_ADDR_W-1:0]            word_addr_q;
  logic        [ dnd_pkg::WORD_BYTES-1:0][SYM_W-1:0] word_data_q;

  logic                                              has_byte;
  logic        [         WORD_ADDR_W-1:0]            addr;
  logic        [              LANE_W-1:0]            lane;
  logic        [               SYM_W-1:0]            value;
  logic                                              raw_mode;
  logic                                              emit;
  logic        [     dnd_pkg::BANK_W-1:0]            write_bank_q;
  logic        [   dnd_pkg::BUF_ID_W-1:0]            buffer;
  logic        [dnd_pkg::BUF_CHECK_W-1:0]            check;
  inject_cfg_t                                       inject;
  logic                                              inject_hit;
  logic        [              CODE_W-1:0]            flip;

  assign has_byte = in_valid_i && in_i.has_byte;
  assign addr = in_i.addr[ADDR_W-1:LANE_W];
  assign lane = in_i.addr[LANE_W-1:0];
  assign raw_mode = dnd_ingest_pkg::bank_flag(raw_mode_i, in_i.bank);
  assign value = raw_mode ? in_data_i : in_data_i ^ in_i.fix;

  // Write the word once the address moves on or its block ends
  assign emit = word_valid_q
             && (word_end_q || (has_byte && (addr != word_addr_q || in_i.bank != word_bank_q)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_end_q   <= 1'b0;
      word_bank_q  <= '0;
      word_addr_q  <= '0;
      word_data_q  <= '0;
    end else begin
      if (emit) begin
        word_valid_q <= 1'b0;
        word_end_q   <= 1'b0;
        word_data_q  <= '0;
      end
      if (has_byte) begin
        word_valid_q <= 1'b1;
        word_bank_q  <= in_i.bank;
        word_addr_q  <= addr;
        word_end_q   <= in_i.block_end;
        if (emit || !word_valid_q) begin
          word_data_q       <= '0;
          word_data_q[lane] <= value;
        end else begin
          word_data_q[lane] <= value;
        end
      end else if (in_valid_i && in_i.block_end && word_valid_q && word_bank_q == in_i.bank) begin
        word_end_q <= 1'b1;
      end
    end
  end

  // Encode the gathered word
  dnd_secded_encode u_encode (
      .data_i (word_data_q),
      .check_o(check)
  );

  // Look up the context of the word's bank
  always_comb begin
    buffer = '0;
    inject = '0;
    for (int bank = 0; bank < dnd_pkg::BANK_COUNT; bank++) begin
      if (word_bank_q == dnd_pkg::BANK_W'(bank)) begin
        buffer = buffer_i[bank];
        inject = inject_i[bank];
      end
    end
  end

  // Flip the test bits of the named word
  // A position is compared with each bit index, so equal positions flip one bit and a position of
  // 137 or more flips nothing.
  assign inject_hit = inject.enable && inject.word == word_addr_q;

  for (genvar code_bit = 0; code_bit < CODE_W; code_bit++) begin : g_flip
    assign flip[code_bit] = inject_hit && (inject.bit_a == CODE_BIT_W'(code_bit)
                                        || inject.bit_b == CODE_BIT_W'(code_bit));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_o <= 1'b0;
      write_o       <= '0;
      write_bank_q  <= '0;
    end else begin
      write_valid_o <= emit;
      if (emit) begin
        write_bank_q   <= word_bank_q;
        write_o.buffer <= buffer;
        write_o.addr   <= word_addr_q;
        write_o.data   <= {check, word_data_q} ^ flip;
      end
    end
  end

  for (genvar bank = 0; bank < dnd_pkg::BANK_COUNT; bank++) begin : g_busy
    assign busy_o[bank] = (word_valid_q && word_bank_q == dnd_pkg::BANK_W'(bank))
                       || (write_valid_o && write_bank_q == dnd_pkg::BANK_W'(bank));
  end

  // Assertions
  a_marker_has_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_i.has_byte |-> in_i.block_end);
  a_addresses_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      has_byte && word_valid_q && !word_end_q && in_i.bank == word_bank_q
      |-> addr >= word_addr_q);
  a_context_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) word_valid_q && !emit |=> $stable(
      {buffer, inject}
  ));

endmodule

// Output DMA byte packer

module dnd_dma_packer #(
    parameter int unsigned BEAT_BYTES = 16
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Words with their used bytes in the low lanes
    input  logic                                       word_valid_i,
    output logic                                       word_ready_o,
    input  logic [            dnd_pkg::BUF_WORD_W-1:0] word_data_i,
    input  logic [$clog2(dnd_pkg::WORD_BYTES + 1)-1:0] word_count_i,
    input  logic                                       word_last_i,
    // Write beats
    output logic                                       beat_valid_o,
    input  logic                                       beat_ready_i,
    output logic [                   BEAT_BYTES*8-1:0] beat_data_o,
    output logic [                     BEAT_BYTES-1:0] beat_strb_o,
    output logic                                       beat_last_o
);

  import dnd_pkg::*;

  localparam int unsigned BEAT_BITS = BEAT_BYTES * SYM_W;
  localparam int unsigned HOLD_BYTES = BEAT_BYTES + WORD_BYTES;
  localparam int unsigned HOLD_BITS = HOLD_BYTES * SYM_W;
  localparam int unsigned FILL_W = $clog2(HOLD_BYTES + 1);

  logic [HOLD_BITS-1:0] hold_q;
  logic [   FILL_W-1:0] fill_q;
  logic                 flush_q;
  logic                 full_beat;
  logic                 emit;
  logic                 take;
  logic [   FILL_W-1:0] fill_after;
  logic [HOLD_BITS-1:0] hold_base;
  logic [HOLD_BITS-1:0] hold_in;

  // Offer a full beat, or the rest of the block once its last word is in
  assign full_beat = fill_q >= FILL_W'(BEAT_BYTES);
  assign beat_valid_o = full_beat || (flush_q && fill_q != '0);
  assign beat_last_o = flush_q && fill_q <= FILL_W'(BEAT_BYTES);
  assign beat_data_o = hold_q[BEAT_BITS-1:0];

  always_comb begin
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      beat_strb_o[lane] = full_beat || FILL_W'(lane) < fill_q;
    end
  end

  // Take a word whenever it fits behind what stays after this beat
  assign emit = beat_valid_o && beat_ready_i;
  assign fill_after = !emit ? fill_q : full_beat ? fill_q - FILL_W'(BEAT_BYTES) : '0;
  assign word_ready_o = !flush_q && fill_after <= FILL_W'(BEAT_BYTES);
  assign take = word_valid_i && word_ready_o;

  // Bytes above the fill level are always zero, so a word is merged with an OR
  assign hold_base = emit ? hold_q >> BEAT_BITS : hold_q;
  assign hold_in = HOLD_BITS'(word_data_i) << {fill_after, 3'b000};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q  <= '0;
      fill_q  <= '0;
      flush_q <= 1'b0;
    end else begin
      hold_q  <= take ? hold_base | hold_in : hold_base;
      fill_q  <= fill_after + (take ? FILL_W'(word_count_i) : '0);
      flush_q <= (flush_q && !(emit && beat_last_o)) || (take && word_last_i);
    end
  end

`ifndef SYNTHESIS
  a_fill_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(fill_q) <= HOLD_BYTES);
  a_clear_above_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (hold_q >> {fill_q, 3'b000}) == '0);
  a_beat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(
      beat_data_o
  ));
`endif

endmodule

// Output DMA buffer reader

module dnd_dma_fetch #(
    parameter dnd_pkg::build_t BUILD = dnd_pkg::BUILD_DEFAULT,
    parameter type buf_access_t = dnd_pkg::buf_access_t
) (
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    input  logic                                                          start_i,
    input  logic                                                          raw_mode_i,
    input  logic                    [              dnd_pkg::BUF_ID_W-1:0] buffer_i,
    output logic                                                          busy_o,
    // Buffer reads
    output logic                                                          buf_valid_o,
    output buf_access_t                                                   buf_o,
    input  logic                    [            dnd_pkg::BUF_CODE_W-1:0] buf_rdata_i,
    // Words with their used bytes moved to lane 0
    output logic                                                          word_valid_o,
    input  logic                                                          word_ready_i,
    output logic                    [            dnd_pkg::BUF_WORD_W-1:0] word_data_o,
    output logic                    [$clog2(dnd_pkg::WORD_BYTES + 1)-1:0] word_count_o,
    output logic                                                          word_last_o,
    // Reads of this block that found a flipped bit
    output dnd_pkg::memory_counts_t                                       memory_o
);

  import dnd_pkg::*;

  localparam int unsigned LANE_W = $clog2(WORD_BYTES);
  localparam int unsigned LANE_COUNT_W = $clog2(WORD_BYTES + 1);
  localparam int unsigned BYTE_ADDR_W = BUF_ADDR_W + LANE_W;
  localparam int unsigned SEGMENT_W = $clog2(MAX_DIM + 1);
  localparam int unsigned FIFO_DEPTH = 5;
  localparam int unsigned CREDIT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned DATA_ROWS = data_rows(BUILD);
  localparam int unsigned DATA_COLS = data_cols(BUILD);
  localparam int unsigned RAW_BYTES = block_bytes(BUILD);

  typedef struct packed {
    logic [LANE_W-1:0]       low;
    logic [LANE_COUNT_W-1:0] count;
    logic                    last;
  } slice_t;

  typedef struct packed {
    logic [BUF_WORD_W-1:0]   data;
    logic [LANE_COUNT_W-1:0] count;
    logic                    last;
  } word_t;

  logic                                  active_q;
  logic           [        BUF_ID_W-1:0] buffer_q;
  logic           [     BYTE_ADDR_W-1:0] segment_start_q;
  logic           [     BYTE_ADDR_W-1:0] segment_end_q;
  logic           [      BUF_ADDR_W-1:0] word_q;
  logic           [       SEGMENT_W-1:0] segments_q;
  logic           [        CREDIT_W-1:0] credit_q;
  logic                                  issue;
  logic                                  first_word;
  logic                                  last_word;
  logic                                  last_segment;
  logic           [     BYTE_ADDR_W-1:0] next_start;
  slice_t                                slice;
  logic           [BUF_READ_LATENCY-1:0] pipe_valid_q;
  slice_t         [BUF_READ_LATENCY-1:0] pipe_q;
  logic           [      BUF_WORD_W-1:0] checked_data;
  logic                                  corrected;
  logic                                  uncorrectable;
  logic                                  checked_valid_q;
  logic           [      BUF_WORD_W-1:0] checked_data_q;
  slice_t                                checked_slice_q;
  logic                                  corrected_q;
  logic                                  uncorrectable_q;
  memory_counts_t                        memory_q;
  slice_t                                landing;
  logic           [      BUF_WORD_W-1:0] shifted;
  word_t                                 landed;
  word_t                                 popped;
  logic                                  pop;

  // Issue while the word FIFO has room for every read in flight
  // Five words keep one read per cycle, because the check stage makes the loop from issue to pop
  // five cycles long.
  assign issue = active_q && credit_q < CREDIT_W'(FIFO_DEPTH);
  assign first_word = word_q == segment_start_q[BYTE_ADDR_W-1:LANE_W];
  assign last_word = word_q == segment_end_q[BYTE_ADDR_W-1:LANE_W];
  assign last_segment = segments_q == SEGMENT_W'(1);
  assign next_start = segment_start_q + BYTE_ADDR_W'(BUILD.cols);

  // Name the bytes of this word
  always_comb begin
    logic [LANE_W-1:0] high;
    slice.low   = first_word ? segment_start_q[LANE_W-1:0] : '0;
    high        = last_word ? segment_end_q[LANE_W-1:0] : LANE_W'(WORD_BYTES - 1);
    slice.count = LANE_COUNT_W'(high) - LANE_COUNT_W'(slice.low) + 1'b1;
    slice.last  = last_word && last_segment;
  end

  // Walk the rows of the data area, or the whole block in raw mode
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q        <= 1'b0;
      buffer_q        <= '0;
      segment_start_q <= '0;
      segment_end_q   <= '0;
      word_q          <= '0;
      segments_q      <= '0;
    end else if (start_i) begin
      active_q        <= 1'b1;
      buffer_q        <= buffer_i;
      segment_start_q <= '0;
      segment_end_q   <= raw_mode_i ? BYTE_ADDR_W'(RAW_BYTES - 1) : BYTE_ADDR_W'(DATA_COLS - 1);
      word_q          <= '0;
      segments_q      <= raw_mode_i ? SEGMENT_W'(1) : SEGMENT_W'(DATA_ROWS);
    end else if (issue) begin
      if (!last_word) begin
        word_q <= word_q + 1'b1;
      end else if (last_segment) begin
        active_q <= 1'b0;
      end else begin
        segment_start_q <= next_start;
        segment_end_q   <= segment_end_q + BYTE_ADDR_W'(BUILD.cols);
        word_q          <= next_start[BYTE_ADDR_W-1:LANE_W];
        segments_q      <= segments_q - 1'b1;
      end
    end
  end

  assign busy_o = active_q;

  // Read the buffer
  always_comb begin
    buf_o        = '0;
    buf_o.buffer = buffer_q;
    buf_o.write  = 1'b0;
    buf_o.addr   = word_q;
  end

  assign buf_valid_o = issue;

  // Carry the slice alongside the read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[BUF_READ_LATENCY-2:0], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_q <= {pipe_q[BUF_READ_LATENCY-2:0], slice};
  end

  // Check the word as read
  // An uncorrectable word comes out as read, and its check bits are not needed here.
  /* verilator lint_off PINCONNECTEMPTY */
  dnd_secded_check u_check (
      .word_i         (buf_rdata_i),
      .data_o         (checked_data),
      .check_o        (),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Register the checked word
  // The syndrome and the lane shift do not fit one cycle together, so the check has its own stage.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_valid_q <= 1'b0;
      corrected_q     <= 1'b0;
      uncorrectable_q <= 1'b0;
    end else begin
      checked_valid_q <= pipe_valid_q[BUF_READ_LATENCY-1];
      corrected_q     <= pipe_valid_q[BUF_READ_LATENCY-1] && corrected;
      uncorrectable_q <= pipe_valid_q[BUF_READ_LATENCY-1] && uncorrectable;
    end
  end

  always_ff @(posedge clk_i) begin
    checked_data_q  <= checked_data;
    checked_slice_q <= pipe_q[BUF_READ_LATENCY-1];
  end

  // Count the flipped reads of the block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      memory_q <= '0;
    end else if (start_i) begin
      memory_q <= '0;
    end else begin
      memory_q.corrected     <= memory_q.corrected + STAT_W'(corrected_q);
      memory_q.uncorrectable <= memory_q.uncorrectable + STAT_W'(uncorrectable_q);
    end
  end

  assign memory_o = memory_q;

  // Move the used bytes to lane 0 and clear the rest
  assign landing  = checked_slice_q;
  assign shifted  = checked_data_q >> {landing.low, 3'b000};

  always_comb begin
    landed.data  = shifted;
    landed.count = landing.count;
    landed.last  = landing.last;
    for (int lane = 0; lane < WORD_BYTES; lane++) begin
      if (LANE_COUNT_W'(lane) >= landing.count) begin
        landed.data[lane*SYM_W+:SYM_W] = '0;
      end
    end
  end

  // The credit count keeps the FIFO from filling, so its ready and count stay open
  /* verilator lint_off PINCONNECTEMPTY */
  dnd_fifo #(
      .DEPTH (FIFO_DEPTH),
      .data_t(word_t)
  ) u_words (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(checked_valid_q),
      .push_ready_o(),
      .push_data_i (landed),
      .pop_valid_o (word_valid_o),
      .pop_ready_i (word_ready_i),
      .pop_data_o  (popped),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign word_data_o = popped.data;
  assign word_count_o = popped.count;
  assign word_last_o = popped.last;

  // Count reads issued and not yet popped
  assign pop = word_valid_o && word_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q + CREDIT_W'(issue) - CREDIT_W'(pop);
    end
  end

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !active_q);
  a_credit_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(credit_q) <= FIFO_DEPTH);
  a_address_in_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      buf_valid_o |-> int'(buf_o.addr) < buffer_words(
      BUILD
  ));
  a_word_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_valid_o |-> word_count_o != '0 && int'(word_count_o) <= WORD_BYTES);
  a_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) checked_valid_q |-> u_words.push_ready_o);
  a_start_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> pipe_valid_q == '0 && !checked_valid_q && !corrected_q && !uncorrectable_q);
`endif

endmodule

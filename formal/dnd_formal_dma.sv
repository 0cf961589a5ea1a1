// Record issue proof harness

module dnd_formal_dma (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input dnd_pkg::time_t                                  now_i,
    input logic                                            arrival_valid_i,
    input dnd_pkg::block_ctx_t                             arrival_i,
    input logic                 [dnd_pkg::MAX_ENGINES-1:0] completion_valid_i,
    input dnd_pkg::completion_t [dnd_pkg::MAX_ENGINES-1:0] completion_i,
    input logic                                            fill_drop_i,
    input logic                 [   dnd_pkg::BUF_ID_W-1:0] fill_buffer_i,
    input logic                 [ dnd_pkg::BUF_CODE_W-1:0] buf_rdata_i,
    input dnd_pkg::axi_rsp_t                               axi_rsp_i,
    input logic                 [dnd_pkg::MAX_STREAMS-1:0] consumer_write_i,
    input logic                 [                    15:0] consumer_data_i,
    input logic                 [dnd_pkg::MAX_STREAMS-1:0] switch_clear_i
);

  import dnd_pkg::*;

  localparam logic [2:0] STATE_BUILD = 3'd4;
  localparam logic [2:0] STATE_RECORD = 3'd5;

  logic              record_valid;
  dma_events_t       events;
  logic        [2:0] state;
  logic              finish;
  logic              discard;
  logic              record_start;
  logic              pop;
  logic              overflow;
  logic              push;
  logic              memory_valid;
  logic              dropped;

  dnd_formal_dma_dut u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .now_i             (now_i),
      .arrival_valid_i   (arrival_valid_i),
      .arrival_i         (arrival_i),
      .completion_valid_i(completion_valid_i),
      .completion_i      (completion_i),
      .fill_drop_i       (fill_drop_i),
      .fill_buffer_i     (fill_buffer_i),
      .buf_rdata_i       (buf_rdata_i),
      .axi_rsp_i         (axi_rsp_i),
      .consumer_write_i  (consumer_write_i),
      .consumer_data_i   (consumer_data_i),
      .switch_clear_i    (switch_clear_i),
      .record_valid_o    (record_valid),
      .events_o          (events),
      .state_o           (state),
      .finish_o          (finish),
      .discard_o         (discard),
      .record_start_o    (record_start),
      .pop_o             (pop),
      .overflow_o        (overflow),
      .arrival_push_o    (push),
      .memory_valid_o    (memory_valid),
      .dropped_o         (dropped)
  );

  // Start in reset
  // Every other input is free, because the property holds for any traffic and any bus response.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Follow the record of the block in service
  logic built_q;
  logic finish_q;
  logic discard_q;
  logic record_start_q;
  logic overflow_q;
  logic decoded_finish_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      built_q          <= 1'b0;
      finish_q         <= 1'b0;
      discard_q        <= 1'b0;
      record_start_q   <= 1'b0;
      overflow_q       <= 1'b0;
      decoded_finish_q <= 1'b0;
    end else begin
      if (record_start) begin
        built_q <= 1'b1;
      end else if (finish) begin
        built_q <= 1'b0;
      end
      finish_q         <= finish;
      discard_q        <= discard;
      record_start_q   <= record_start;
      overflow_q       <= overflow;
      decoded_finish_q <= finish && !dropped;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // End every served block with one record or one discard
      a_pop_is_finish : assert (pop == finish);
      a_finish_one_outcome : assert (!finish || (discard != built_q));
      a_discard_finishes : assert (!discard || finish);
      a_one_record : assert (!record_start || !built_q);
      a_built_state : assert (built_q == (state == STATE_RECORD));
      a_record_state : assert (record_start == (state == STATE_BUILD));

      // Count each outcome one cycle later
      a_record_counted : assert (record_valid == record_start_q);
      a_discard_counted : assert (events.discarded_ring_full == discard_q);
      a_refusal_counted : assert (events.dropped_queue_full == overflow_q);
      a_memory_counted : assert (memory_valid == decoded_finish_q);
    end
  end

endmodule

// Buffer ownership proof harness

module dnd_formal_pool (
    input logic                                                                   clk_i,
    input logic                                                                   rst_ni,
    input logic                                                                   alloc_i,
    input logic                                                                   fill_done_i,
    input logic                                                                   fill_drop_i,
    input logic                 [   dnd_pkg::BUF_ID_W-1:0]                        fill_buffer_i,
    input logic                 [   dnd_pkg::ENGINE_W-1:0]                        fill_engine_i,
    input logic                 [dnd_pkg::MAX_ENGINES-1:0]                        decode_done_i,
    input logic                 [dnd_pkg::MAX_ENGINES-1:0][dnd_pkg::BUF_ID_W-1:0] decode_buffer_i,
    input logic                                                                   drain_done_i,
    input logic                 [   dnd_pkg::BUF_ID_W-1:0]                        drain_buffer_i,
    input logic                                                                   ingest_valid_i,
    input dnd_pkg::buf_write_t                                                    ingest_i,
    input logic                 [dnd_pkg::MAX_ENGINES-1:0]                        corr_valid_i,
    input dnd_pkg::buf_access_t [dnd_pkg::MAX_ENGINES-1:0]                        corr_i,
    input logic                                                                   dma_valid_i,
    input dnd_pkg::buf_access_t                                                   dma_i
);

  import dnd_pkg::*;

  localparam logic [7:0] LAST_ROW = 8'(CLEAR_CYCLES - 1);

  logic                                          free_valid;
  logic       [   BUF_ID_W-1:0]                  free_buffer;
  buf_state_e [  BUF_COUNT-1:0]                  state;
  logic       [  BUF_COUNT-1:0][   ENGINE_W-1:0] engine;
  logic       [  BUF_COUNT-1:0]                  clearing_now;
  logic       [  BUF_COUNT-1:0][            7:0] clear_row;
  logic       [  BUF_COUNT-1:0]                  ram_req_all;
  logic       [  BUF_COUNT-1:0]                  ram_write_all;
  logic       [  BUF_COUNT-1:0][            7:0] ram_row_all;
  logic       [  BUF_COUNT-1:0][ BUF_CODE_W-1:0] ram_wdata_all;
  logic       [  BUF_COUNT-1:0][ BUF_CODE_W-1:0] ram_rdata_all;
  logic       [  BUF_COUNT-1:0]                  ingest_selected;
  logic       [  BUF_COUNT-1:0][MAX_ENGINES-1:0] corr_selected;
  logic       [  BUF_COUNT-1:0]                  dma_selected;
  logic       [MAX_ENGINES-1:0][ BUF_CODE_W-1:0] corr_rdata;
  logic       [ BUF_CODE_W-1:0]                  dma_rdata;

  dnd_formal_pool_dut u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_i          (alloc_i),
      .fill_done_i      (fill_done_i),
      .fill_drop_i      (fill_drop_i),
      .fill_buffer_i    (fill_buffer_i),
      .fill_engine_i    (fill_engine_i),
      .decode_done_i    (decode_done_i),
      .decode_buffer_i  (decode_buffer_i),
      .drain_done_i     (drain_done_i),
      .drain_buffer_i   (drain_buffer_i),
      .ingest_valid_i   (ingest_valid_i),
      .ingest_i         (ingest_i),
      .corr_valid_i     (corr_valid_i),
      .corr_i           (corr_i),
      .dma_valid_i      (dma_valid_i),
      .dma_i            (dma_i),
      .free_valid_o     (free_valid),
      .free_buffer_o    (free_buffer),
      .state_o          (state),
      .engine_o         (engine),
      .clearing_o       (clearing_now),
      .clear_row_o      (clear_row),
      .ram_req_o        (ram_req_all),
      .ram_write_o      (ram_write_all),
      .ram_row_o        (ram_row_all),
      .ram_wdata_o      (ram_wdata_all),
      .ram_rdata_o      (ram_rdata_all),
      .ingest_selected_o(ingest_selected),
      .corr_selected_o  (corr_selected),
      .dma_selected_o   (dma_selected),
      .corr_rdata_o     (corr_rdata),
      .dma_rdata_o      (dma_rdata)
  );

  // Start in reset
  // The inputs are otherwise left free, so the pool must keep ownership whatever its neighbours do.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Remember the previous cycle
  logic                                     checked_q = 1'b0;
  buf_state_e [BUF_COUNT-1:0]               state_past_q;
  logic       [BUF_COUNT-1:0][ENGINE_W-1:0] engine_past_q;
  logic       [BUF_COUNT-1:0]               clearing_past_q;
  logic       [BUF_COUNT-1:0]               drain_past_q;
  logic       [BUF_COUNT-1:0]               fill_done_past_q;
  logic       [ ENGINE_W-1:0]               fill_engine_past_q;
  logic       [BUF_COUNT-1:0]               own_done_past_q;
  logic       [BUF_COUNT-1:0][         7:0] clear_row_past_q;

  always_ff @(posedge clk_i) begin
    checked_q          <= rst_ni;
    state_past_q       <= state;
    engine_past_q      <= engine;
    clearing_past_q    <= clearing_now;
    clear_row_past_q   <= clear_row;
    fill_engine_past_q <= fill_engine_i;
    for (int buffer = 0; buffer < BUF_COUNT; buffer++) begin
      drain_past_q[buffer] <= drain_done_i && drain_buffer_i == BUF_ID_W'(buffer)
          && state[buffer] == BUF_DRAINING && !clearing_now[buffer];
      fill_done_past_q[buffer] <= fill_done_i && fill_buffer_i == BUF_ID_W'(buffer);
      own_done_past_q[buffer] <= decode_done_i[engine[buffer]]
          && decode_buffer_i[engine[buffer]] == BUF_ID_W'(buffer);
    end
  end

  // Check every buffer
  for (genvar buffer = 0; buffer < BUF_COUNT; buffer++) begin : g_buffer
    localparam logic [BUF_ID_W-1:0] ID = BUF_ID_W'(buffer);

    buf_state_e state_now;
    buf_state_e state_before;
    logic clearing;
    logic ram_req;
    logic ram_write;
    logic [7:0] ram_row;
    logic [BUF_CODE_W-1:0] ram_wdata;
    logic ingest_owns;
    logic [MAX_ENGINES-1:0] corr_owns;
    logic dma_owns;
    logic ingest_lands;
    logic [MAX_ENGINES-1:0] corr_lands;
    logic dma_lands;
    logic pool_owns;

    assign state_now = state[buffer];
    assign state_before = state_past_q[buffer];
    assign clearing = clearing_now[buffer];
    assign ram_req = ram_req_all[buffer];
    assign ram_write = ram_write_all[buffer];
    assign ram_row = ram_row_all[buffer];
    assign ram_wdata = ram_wdata_all[buffer];

    // A decoding buffer belongs to the corrector of its own engine alone
    assign ingest_owns = state_now == BUF_FILLING && ingest_valid_i && ingest_i.buffer == ID;
    assign dma_owns = state_now == BUF_DRAINING && !clearing && dma_valid_i && dma_i.buffer == ID;

    for (genvar index = 0; index < MAX_ENGINES; index++) begin : g_engine
      assign corr_owns[index] = state_now == BUF_DECODING && engine[buffer] == ENGINE_W'(index)
          && corr_valid_i[index] && corr_i[index].buffer == ID;
      assign corr_lands[index] = corr_owns[index] && corr_i[index].addr[BUF_ADDR_W-1:8] == '0;
    end

    // Own the buffer in the pool while it is free or being cleared
    assign pool_owns = state_now == BUF_FREE || clearing;

    // Reach the single macro only with an address inside the buffer
    assign ingest_lands = ingest_owns && ingest_i.addr[BUF_ADDR_W-1:8] == '0;
    assign dma_lands = dma_owns && dma_i.addr[BUF_ADDR_W-1:8] == '0;

    always @(posedge clk_i) begin
      if (rst_ni) begin
        // Clear only while draining
        a_clear_draining : assert (!clearing || state_now == BUF_DRAINING);

        // Give the buffer exactly one owner among the pool, the ingest, each engine and the output,
        // and route its memory to that owner alone
        a_one_owner :
        assert (3'(pool_owns) + 3'(ingest_selected[buffer]) + 3'(corr_selected[buffer][0])
            + 3'(corr_selected[buffer][1]) + 3'(dma_selected[buffer]) == 3'd1);
        a_owner_from_state :
        assert (ingest_selected[buffer] == (state_now == BUF_FILLING)
            && corr_selected[buffer][0] == (state_now == BUF_DECODING && engine[buffer] == 1'b0)
            && corr_selected[buffer][1] == (state_now == BUF_DECODING && engine[buffer] == 1'b1)
            && dma_selected[buffer] == (state_now == BUF_DRAINING && !clearing));

        // Reach the memory only from the owner or the clear
        a_ram_owner : assert (!ram_req || clearing || ingest_owns || corr_owns != '0 || dma_owns);
        a_ram_clear_zero : assert (!clearing || (ram_req && ram_write && ram_wdata == '0));
        a_ram_ingest_data :
        assert (!ingest_lands || (ram_req && ram_write
            && ram_wdata == ingest_i.data && ram_row == ingest_i.addr[7:0]));
        a_ram_corr0_data :
        assert (!corr_lands[0] || (ram_req && ram_write == corr_i[0].write
            && ram_wdata == corr_i[0].data && ram_row == corr_i[0].addr[7:0]));
        a_ram_corr1_data :
        assert (!corr_lands[1] || (ram_req && ram_write == corr_i[1].write
            && ram_wdata == corr_i[1].data && ram_row == corr_i[1].addr[7:0]));
        a_ram_dma_read :
        assert (!dma_lands || (ram_req && !ram_write && ram_row == dma_i.addr[7:0]));
      end

      if (rst_ni && checked_q) begin
        // Move only along the lifecycle edges
        a_legal_edge :
        assert (state_now == state_before
            || (state_before == BUF_FREE && state_now == BUF_FILLING)
            || (state_before == BUF_FILLING && state_now == BUF_DECODING)
            || (state_before == BUF_FILLING && state_now == BUF_DRAINING)
            || (state_before == BUF_DECODING && state_now == BUF_DRAINING)
            || (state_before == BUF_DRAINING && state_now == BUF_FREE));

        // Keep the engine of a decoding buffer, taken from the hand-off that started it
        a_engine_from_fill :
        assert (!(state_before == BUF_FILLING && state_now == BUF_DECODING)
            || (fill_done_past_q[buffer] && engine[buffer] == fill_engine_past_q));
        a_engine_held :
        assert (!(state_before == BUF_DECODING && state_now == BUF_DECODING)
            || engine[buffer] == engine_past_q[buffer]);

        // Leave decoding exactly on a decode-complete of the buffer's own engine, whatever the other
        // engine does in that cycle
        a_decode_done_own :
        assert (!(state_before == BUF_DECODING)
            || ((state_now == BUF_DRAINING) == own_done_past_q[buffer]));

        // Free a buffer only at the end of its clear
        a_free_after_clear :
        assert (!(state_before == BUF_DRAINING && state_now == BUF_FREE)
            || clearing_past_q[buffer]);

        // Start the clear on the drain port only
        a_clear_on_drain : assert (!(clearing && !clearing_past_q[buffer]) || drain_past_q[buffer]);
      end

      // Run the clear over one macro depth
      if (rst_ni && clearing_past_q[buffer] && !clearing && checked_q) begin
        a_clear_length : assert (clear_row_past_q[buffer] == LAST_ROW && state_now == BUF_FREE);
      end
    end
  end

  // Follow each read by an owner to its return two cycles later
  // The memory is a black box, so its read data is free and the return must carry exactly the word
  // that the buffer's macro gave in the cycle after the read.
  logic [MAX_ENGINES-1:0]                 corr_read_q;
  logic [MAX_ENGINES-1:0]                 corr_return_q;
  logic [MAX_ENGINES-1:0][  BUF_ID_W-1:0] corr_read_buffer_q;
  logic [MAX_ENGINES-1:0][BUF_CODE_W-1:0] corr_expected_q;
  logic                                   dma_read_q;
  logic                                   dma_return_q;
  logic [   BUF_ID_W-1:0]                 dma_read_buffer_q;
  logic [ BUF_CODE_W-1:0]                 dma_expected_q;

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < MAX_ENGINES; index++) begin
      corr_read_q[index] <= rst_ni && corr_valid_i[index] && !corr_i[index].write
          && state[corr_i[index].buffer] == BUF_DECODING
          && engine[corr_i[index].buffer] == ENGINE_W'(index)
          && corr_i[index].addr[BUF_ADDR_W-1:8] == '0;
      corr_read_buffer_q[index] <= corr_i[index].buffer;
      corr_return_q[index] <= rst_ni && corr_read_q[index];
      corr_expected_q[index] <= ram_rdata_all[corr_read_buffer_q[index]];
    end
    dma_read_q <= rst_ni && dma_valid_i && state[dma_i.buffer] == BUF_DRAINING
        && !clearing_now[dma_i.buffer] && dma_i.addr[BUF_ADDR_W-1:8] == '0;
    dma_read_buffer_q <= dma_i.buffer;
    dma_return_q <= rst_ni && dma_read_q;
    dma_expected_q <= ram_rdata_all[dma_read_buffer_q];
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // Return to each corrector and to the drain the word of the buffer it read
      a_corr0_read_own : assert (!corr_return_q[0] || corr_rdata[0] == corr_expected_q[0]);
      a_corr1_read_own : assert (!corr_return_q[1] || corr_rdata[1] == corr_expected_q[1]);
      a_dma_read_own : assert (!dma_return_q || dma_rdata == dma_expected_q);
    end
  end

  // Offer only a free buffer
  always @(posedge clk_i) begin
    if (rst_ni) begin
      a_offer_free : assert (!free_valid || state[free_buffer] == BUF_FREE);
    end
  end

endmodule

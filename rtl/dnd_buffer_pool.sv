// Block buffer pool

module dnd_buffer_pool #(
    parameter dnd_pkg::build_t BUILD = dnd_pkg::BUILD_DEFAULT,
    parameter type buf_write_t = dnd_pkg::buf_write_t,
    parameter type buf_access_t = dnd_pkg::buf_access_t
) (
    input logic clk_i,
    // The assertions sample the reset synchronously, which is harmless.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Ownership
    output logic free_valid_o,  // not clearing
    output logic [dnd_pkg::BUF_ID_W-1:0] free_buffer_o,  // lowest free buffer
    input logic alloc_i,  // free -> filling
    input logic fill_done_i,  // filling -> decoding
    input logic fill_drop_i,  // filling -> draining
    input logic [dnd_pkg::BUF_ID_W-1:0] fill_buffer_i,
    input logic [dnd_pkg::ENGINE_W-1:0] fill_engine_i,  // with fill_done_i
    // Decode-complete of each engine, decoding -> draining. A one-engine build leaves entry 1 of
    // this and of the corrector ports unused.
    // verilator lint_off UNUSEDSIGNAL
    input logic [dnd_pkg::MAX_ENGINES-1:0] decode_done_i,
    input logic [dnd_pkg::MAX_ENGINES-1:0][dnd_pkg::BUF_ID_W-1:0] decode_buffer_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic drain_done_i,  // clear, then free
    input logic [dnd_pkg::BUF_ID_W-1:0] drain_buffer_i,
    output dnd_pkg::buf_state_e [dnd_pkg::BUF_COUNT-1:0] state_o,
    // Ingest writes into its filling buffer
    input logic ingest_valid_i,
    input buf_write_t ingest_i,
    // Each engine's corrector read-modify-writes in a decoding buffer of that engine, read data two
    // cycles later
    // verilator lint_off UNUSEDSIGNAL
    input logic [dnd_pkg::MAX_ENGINES-1:0] corr_valid_i,
    input buf_access_t [dnd_pkg::MAX_ENGINES-1:0] corr_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic [dnd_pkg::MAX_ENGINES-1:0][dnd_pkg::BUF_CODE_W-1:0] corr_rdata_o,
    // Drain reads of a draining buffer
    input logic dma_valid_i,
    // The drain port only reads, so its data field is left unused.
    // verilator lint_off UNUSEDSIGNAL
    input buf_access_t dma_i,  // reads only
    // verilator lint_on UNUSEDSIGNAL
    output logic [dnd_pkg::BUF_CODE_W-1:0] dma_rdata_o  // two cycles later
);

  import dnd_pkg::*;

  localparam int unsigned ENGINES = BUILD.engines;
  localparam int unsigned WORDS = buffer_words(BUILD);
  localparam int unsigned MACROS = buffer_macros(BUILD);
  localparam int unsigned ROW_W = $clog2(MACRO_WORDS);
  localparam int unsigned MACRO_W = BUF_ADDR_W - ROW_W;
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(CLEAR_CYCLES - 1);

  typedef logic [BUF_ID_W-1:0] buffer_id_t;
  typedef logic [MACRO_W-1:0] macro_id_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [BUF_CODE_W-1:0] word_t;
  typedef logic [ENGINE_W-1:0] engine_t;

  buf_state_e [BUF_COUNT-1:0]                 state_q;
  buf_state_e [BUF_COUNT-1:0]                 state_d;
  logic       [BUF_COUNT-1:0]                 clearing_q;
  logic       [BUF_COUNT-1:0]                 clearing_d;
  row_t       [BUF_COUNT-1:0]                 clear_row_q;
  engine_t    [BUF_COUNT-1:0]                 engine_q;
  logic                                       free_valid_q;
  buffer_id_t                                 free_buffer_q;

  word_t      [BUF_COUNT-1:0][2**MACRO_W-1:0] macro_rdata;
  logic       [BUF_COUNT-1:0][2**MACRO_W-1:0] macro_read;

  // Ownership state
  always_comb begin
    state_d    = state_q;
    clearing_d = clearing_q;
    for (int buffer = 0; buffer < BUF_COUNT; buffer++) begin
      unique case (state_q[buffer])
        BUF_FREE: begin
          if (alloc_i && free_valid_o && free_buffer_o == BUF_ID_W'(buffer)) begin
            state_d[buffer] = BUF_FILLING;
          end
        end
        BUF_FILLING: begin
          if (fill_done_i && fill_buffer_i == BUF_ID_W'(buffer)) begin
            state_d[buffer] = BUF_DECODING;
          end else if (fill_drop_i && fill_buffer_i == BUF_ID_W'(buffer)) begin
            state_d[buffer] = BUF_DRAINING;
          end
        end
        BUF_DECODING: begin
          for (int engine = 0; engine < ENGINES; engine++) begin
            if (engine_q[buffer] == engine_t'(engine) && decode_done_i[engine]
                && decode_buffer_i[engine] == BUF_ID_W'(buffer)) begin
              state_d[buffer] = BUF_DRAINING;
            end
          end
        end
        BUF_DRAINING: begin
          if (clearing_q[buffer]) begin
            if (clear_row_q[buffer] == LAST_ROW) begin
              state_d[buffer]    = BUF_FREE;
              clearing_d[buffer] = 1'b0;
            end
          end else if (drain_done_i && drain_buffer_i == BUF_ID_W'(buffer)) begin
            clearing_d[buffer] = 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  // Every buffer is cleared after reset before it can be taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= {BUF_COUNT{BUF_DRAINING}};
      clearing_q  <= '1;
      clear_row_q <= '0;
    end else begin
      state_q    <= state_d;
      clearing_q <= clearing_d;
      for (int buffer = 0; buffer < BUF_COUNT; buffer++) begin
        if (clearing_q[buffer]) begin
          clear_row_q[buffer] <= clear_row_q[buffer] + 1'b1;
        end else begin
          clear_row_q[buffer] <= '0;
        end
      end
    end
  end

  assign state_o = state_q;

  // Record the engine that decodes each buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_q <= '0;
    end else begin
      for (int buffer = 0; buffer < BUF_COUNT; buffer++) begin
        if (state_q[buffer] == BUF_FILLING && fill_done_i
            && fill_buffer_i == BUF_ID_W'(buffer)) begin
          engine_q[buffer] <= ENGINES > 1 ? fill_engine_i : '0;
        end
      end
    end
  end

  // Offer the lowest free buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q  <= 1'b0;
      free_buffer_q <= '0;
    end else begin
      free_valid_q  <= 1'b0;
      free_buffer_q <= '0;
      for (int buffer = BUF_COUNT - 1; buffer >= 0; buffer--) begin
        if (state_d[buffer] == BUF_FREE) begin
          free_valid_q  <= 1'b1;
          free_buffer_q <= BUF_ID_W'(buffer);
        end
      end
    end
  end

  assign free_valid_o  = free_valid_q;
  assign free_buffer_o = free_buffer_q;

  // Route each buffer to the port that owns it
  // The owner selects are decoded from the state and engine flops alone, so they settle early and
  // the address and data pass one AND-OR level.
  for (genvar buffer = 0; buffer < BUF_COUNT; buffer++) begin : g_buffer
    localparam logic [BUF_ID_W-1:0] ID = BUF_ID_W'(buffer);

    logic                    ingest_selected;
    logic  [MAX_ENGINES-1:0] corr_selected;
    logic                    dma_selected;
    logic                    port_req;
    logic                    port_write;
    logic  [ BUF_ADDR_W-1:0] port_addr;
    word_t                   port_data;

    assign ingest_selected = state_q[buffer] == BUF_FILLING;
    assign dma_selected    = state_q[buffer] == BUF_DRAINING && !clearing_q[buffer];

    for (genvar engine = 0; engine < MAX_ENGINES; engine++) begin : g_engine
      if (engine < ENGINES) begin : g_built
        assign corr_selected[engine] = state_q[buffer] == BUF_DECODING
            && engine_q[buffer] == engine_t'(engine);
      end else begin : g_absent
        assign corr_selected[engine] = 1'b0;
      end
    end

    always_comb begin
      port_req = (ingest_selected && ingest_valid_i && ingest_i.buffer == ID)
          || (dma_selected && dma_valid_i && dma_i.buffer == ID);
      port_write = ingest_selected;
      port_addr = ({BUF_ADDR_W{ingest_selected}} & ingest_i.addr)
          | ({BUF_ADDR_W{dma_selected}} & dma_i.addr);
      port_data = {BUF_CODE_W{ingest_selected}} & ingest_i.data;
      for (int engine = 0; engine < MAX_ENGINES; engine++) begin
        port_req |= corr_selected[engine] && corr_valid_i[engine] && corr_i[engine].buffer == ID;
        port_write |= corr_selected[engine] && corr_i[engine].write;
        port_addr |= {BUF_ADDR_W{corr_selected[engine]}} & corr_i[engine].addr;
        port_data |= {BUF_CODE_W{corr_selected[engine]}} & corr_i[engine].data;
      end
    end

    // Clear writes every macro of the buffer at once. The zero word has zero check bits.
    for (genvar macro = 0; macro < MACROS; macro++) begin : g_macro
      logic  req;
      logic  write;
      row_t  row;
      word_t wdata;

      assign req   = clearing_q[buffer] || (port_req && port_addr[BUF_ADDR_W-1:ROW_W] == MACRO_W'(macro));
      assign write = clearing_q[buffer] || port_write;
      assign row = clearing_q[buffer] ? clear_row_q[buffer] : port_addr[ROW_W-1:0];
      assign wdata = clearing_q[buffer] ? '0 : port_data;
      assign macro_read[buffer][macro] = req && !write;

      dnd_ram_1rw #(
          .WORDS(MACRO_WORDS),
          .WIDTH(BUF_CODE_W)
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (req),
          .write_i(write),
          .addr_i (row),
          .wdata_i(wdata),
          .rdata_o(macro_rdata[buffer][macro])
      );
    end
  end

  // Tie off the macro codes past the end of a buffer
  for (genvar buffer = 0; buffer < BUF_COUNT; buffer++) begin : g_spare_buffer
    for (genvar spare = MACROS; spare < 2 ** MACRO_W; spare++) begin : g_spare
      assign macro_rdata[buffer][spare] = '0;
      assign macro_read[buffer][spare]  = 1'b0;
    end
  end

  // Read returns, registered after the macro output
  // The read taps serve the checks only, and an absent engine leaves its entry unused.
  // verilator lint_off UNUSEDSIGNAL
  logic       [MAX_ENGINES-1:0] corr_read;
  buffer_id_t [MAX_ENGINES-1:0] corr_read_buffer;
  macro_id_t  [MAX_ENGINES-1:0] corr_read_macro;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar engine = 0; engine < MAX_ENGINES; engine++) begin : g_corr_read
    if (engine < ENGINES) begin : g_built
      logic       corr_read_q;
      buffer_id_t corr_buffer_q;
      macro_id_t  corr_macro_q;
      word_t      corr_rdata_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          corr_read_q   <= 1'b0;
          corr_buffer_q <= '0;
          corr_macro_q  <= '0;
        end else begin
          corr_read_q   <= corr_valid_i[engine] && !corr_i[engine].write;
          corr_buffer_q <= corr_i[engine].buffer;
          corr_macro_q  <= corr_i[engine].addr[BUF_ADDR_W-1:ROW_W];
        end
      end

      always_ff @(posedge clk_i) begin
        if (corr_read_q) begin
          corr_rdata_q <= macro_rdata[corr_buffer_q][corr_macro_q];
        end
      end

      assign corr_rdata_o[engine]     = corr_rdata_q;
      assign corr_read[engine]        = corr_read_q;
      assign corr_read_buffer[engine] = corr_buffer_q;
      assign corr_read_macro[engine]  = corr_macro_q;
    end else begin : g_absent
      assign corr_rdata_o[engine]     = '0;
      assign corr_read[engine]        = 1'b0;
      assign corr_read_buffer[engine] = '0;
      assign corr_read_macro[engine]  = '0;
    end
  end

  logic       dma_read_q;
  buffer_id_t dma_buffer_q;
  macro_id_t  dma_macro_q;
  word_t      dma_rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dma_read_q   <= 1'b0;
      dma_buffer_q <= '0;
      dma_macro_q  <= '0;
    end else begin
      dma_read_q   <= dma_valid_i;
      dma_buffer_q <= dma_i.buffer;
      dma_macro_q  <= dma_i.addr[BUF_ADDR_W-1:ROW_W];
    end
  end

  always_ff @(posedge clk_i) begin
    if (dma_read_q) begin
      dma_rdata_q <= macro_rdata[dma_buffer_q][dma_macro_q];
    end
  end

  assign dma_rdata_o = dma_rdata_q;

  // Elaboration checks
  initial begin
    assert (MACROS <= 2 ** MACRO_W)
    else $error("a buffer of %0d words does not fit the buffer address", WORDS);
    assert (CLEAR_CYCLES == MACRO_WORDS)
    else $error("a clear must cover one macro");
    assert (ENGINES >= 1 && ENGINES <= MAX_ENGINES)
    else $error("engines must be 1 to %0d", MAX_ENGINES);
  end

  // Transitions name a buffer in the right state
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_i |-> free_valid_o && state_q[free_buffer_o] == BUF_FREE);
  a_fill_done_filling :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_done_i |-> state_q[fill_buffer_i] == BUF_FILLING && !fill_drop_i);
  a_fill_engine_built :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_done_i |-> int'(fill_engine_i) < ENGINES);
  a_fill_drop_filling :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_drop_i |-> state_q[fill_buffer_i] == BUF_FILLING);
  a_drain_done_draining :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_done_i |-> state_q[drain_buffer_i] == BUF_DRAINING && !clearing_q[drain_buffer_i]);

  // Accesses come from the owner of the buffer
  a_ingest_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ingest_valid_i |-> state_q[ingest_i.buffer] == BUF_FILLING);
  a_dma_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_valid_i |-> state_q[dma_i.buffer] == BUF_DRAINING && !clearing_q[dma_i.buffer]);
  a_dma_reads_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dma_valid_i |-> !dma_i.write);

  // Ports never share a buffer
  a_ingest_dma_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ingest_valid_i && dma_valid_i |-> ingest_i.buffer != dma_i.buffer);

  // Addresses stay inside the block
  a_ingest_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ingest_valid_i |-> int'(ingest_i.addr) < WORDS);
  a_dma_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dma_valid_i |-> int'(dma_i.addr) < WORDS);

  for (genvar buffer = 0; buffer < BUF_COUNT; buffer++) begin : g_check
    // Exactly one known state, clearing only while draining
    a_one_state :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        state_q[buffer]
    ) && (!clearing_q[buffer] || state_q[buffer] == BUF_DRAINING));

    // Only the lifecycle edges
    a_legal_transition :
    assert property (@(posedge clk_i) disable iff (!rst_ni) state_q[buffer] != $past(
        state_q[buffer]
    ) |-> ($past(
        state_q[buffer]
    ) == BUF_FREE && state_q[buffer] == BUF_FILLING) || ($past(
        state_q[buffer]
    ) == BUF_FILLING && state_q[buffer] == BUF_DECODING) || ($past(
        state_q[buffer]
    ) == BUF_FILLING && state_q[buffer] == BUF_DRAINING) || ($past(
        state_q[buffer]
    ) == BUF_DECODING && state_q[buffer] == BUF_DRAINING) || ($past(
        state_q[buffer]
    ) == BUF_DRAINING && state_q[buffer] == BUF_FREE));

    // A clear runs for exactly one macro depth
    a_clear_length :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
        clearing_q[buffer]
    ) |-> $past(
        clear_row_q[buffer]
    ) == LAST_ROW);
    a_free_after_clear :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        state_q[buffer]
    ) == BUF_DRAINING && state_q[buffer] == BUF_FREE |-> $past(
        clearing_q[buffer]
    ));
  end

  // Read data is sampled only in the cycle after a read of that macro
`ifndef SYNTHESIS
  logic [BUF_COUNT-1:0][2**MACRO_W-1:0] macro_read_q;

  always_ff @(posedge clk_i) begin
    macro_read_q <= macro_read;
  end

  a_dma_data_defined :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_read_q |-> macro_read_q[dma_buffer_q][dma_macro_q]);
`endif

  // Free offer, memory access by owner
  a_offer_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_o |-> state_q[free_buffer_o] == BUF_FREE);

  for (genvar buffer = 0; buffer < BUF_COUNT; buffer++) begin : g_owner_check
    logic corr_request;

    always_comb begin
      corr_request = 1'b0;
      for (int engine = 0; engine < ENGINES; engine++) begin
        corr_request |= state_q[buffer] == BUF_DECODING && engine_q[buffer] == engine_t'(engine)
            && corr_valid_i[engine] && corr_i[engine].buffer == BUF_ID_W'(buffer);
      end
    end

    a_port_from_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_buffer[buffer].port_req |->
            (state_q[buffer] == BUF_FILLING && ingest_valid_i
                && ingest_i.buffer == BUF_ID_W'(buffer))
            || corr_request
            || (state_q[buffer] == BUF_DRAINING && !clearing_q[buffer] && dma_valid_i
                && dma_i.buffer == BUF_ID_W'(buffer)));
    a_one_owner_selected :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {
          g_buffer[buffer].ingest_selected,
          g_buffer[buffer].corr_selected,
          g_buffer[buffer].dma_selected
        }
    ));
    a_engine_built :
    assert property (@(posedge clk_i) disable iff (!rst_ni) int'(engine_q[buffer]) < ENGINES);
    a_drain_port_reads :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_buffer[buffer].port_req && state_q[buffer] == BUF_DRAINING |->
            !g_buffer[buffer].port_write);
    a_clear_from_drain :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
        clearing_q[buffer]
    ) |-> $past(
        drain_done_i && drain_buffer_i == BUF_ID_W'(buffer)
    ));
  end

  // Each corrector and decode-complete reaches only a buffer that its own engine decodes
  for (genvar engine = 0; engine < MAX_ENGINES; engine++) begin : g_engine_check
    if (engine < ENGINES) begin : g_built
      a_decode_done_decoding :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          decode_done_i[engine] |-> state_q[decode_buffer_i[engine]] == BUF_DECODING
              && engine_q[decode_buffer_i[engine]] == engine_t'(engine));
      a_corr_owner :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          corr_valid_i[engine] |-> state_q[corr_i[engine].buffer] == BUF_DECODING);
      a_corr_engine :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          corr_valid_i[engine] |-> engine_q[corr_i[engine].buffer] == engine_t'(engine));
      a_ingest_corr_apart :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          ingest_valid_i && corr_valid_i[engine] |-> ingest_i.buffer != corr_i[engine].buffer);
      a_corr_dma_apart :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          corr_valid_i[engine] && dma_valid_i |-> corr_i[engine].buffer != dma_i.buffer);
      a_corr_address :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          corr_valid_i[engine] |-> int'(corr_i[engine].addr) < WORDS);
`ifndef SYNTHESIS
      a_corr_data_defined :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          corr_read[engine] |->
              macro_read_q[corr_read_buffer[engine]][corr_read_macro[engine]]);
`endif
    end
  end

  // Two engines can finish in one cycle, each on a buffer of its own
  a_decode_done_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decode_done_i[0] && decode_done_i[1] && ENGINES > 1
      |-> decode_buffer_i[0] != decode_buffer_i[1]);
  a_corr_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      corr_valid_i[0] && corr_valid_i[1] && ENGINES > 1 |-> corr_i[0].buffer != corr_i[1].buffer);

endmodule

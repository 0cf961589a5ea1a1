// Output DMA burst writer

module dnd_dma_writer #(
    parameter int unsigned AXI_DATA_WIDTH = 128,
    parameter type axi_req_t = dnd_pkg::axi_req_t,
    parameter type axi_rsp_t = dnd_pkg::axi_rsp_t,
    parameter type record_t = dnd_pkg::record_t
) (
    input  logic                               clk_i,
    // b_ready is the reset itself, so no response is taken while the counters behind it are in
    // reset, and one can be taken in the first cycle after it.
    input  logic                               rst_ni,
    // One data area and then one record per block
    input  logic                               data_start_i,
    input  logic                               record_start_i,
    input  logic     [dnd_pkg::AXI_ADDR_W-1:0] start_addr_i,
    input  logic     [                   15:0] data_beats_i,
    // Data beats from the packer
    input  logic                               beat_valid_i,
    output logic                               beat_ready_o,
    input  logic     [     AXI_DATA_WIDTH-1:0] beat_data_i,
    input  logic     [   AXI_DATA_WIDTH/8-1:0] beat_strb_i,
    input  logic                               beat_last_i,
    input  record_t                            record_i,
    // Job ends
    output logic                               data_done_o,
    output logic                               data_error_o,
    output logic                               record_done_o,
    output logic                               write_error_o,
    // AXI4 write master
    output axi_req_t                           axi_req_o,
    input  axi_rsp_t                           axi_rsp_i
);

  import dnd_pkg::*;

  localparam int unsigned BEAT_BYTES = AXI_DATA_WIDTH / 8;
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned RECORD_BEATS = RECORD_BYTES / BEAT_BYTES;
  localparam int unsigned RECORD_INDEX_W = $clog2(RECORD_BEATS);
  localparam int unsigned PAGE_W = 12;
  localparam int unsigned LOW_W = AXI_ADDR_W / 2;
  localparam int unsigned HIGH_W = AXI_ADDR_W - LOW_W;
  localparam int unsigned LEN_W = $clog2(AXI_BURST_BEATS + 1);
  localparam int unsigned PENDING_W = $clog2(AXI_MAX_OUTSTANDING + 1);
  localparam int unsigned W_WIDTH = AXI_DATA_WIDTH + AXI_DATA_WIDTH / 8 + 1;

  typedef struct packed {
    logic [LEN_W-1:0] beats;
    logic             record;
  } burst_t;

  typedef struct packed {
    logic [AXI_DATA_WIDTH-1:0]   data;
    logic [AXI_DATA_WIDTH/8-1:0] strb;
    logic                        last;
  } beat_t;

  logic                                           busy_q;
  logic                                           record_q;
  logic    [       LOW_W-1:0]                     addr_low_q;
  logic    [      HIGH_W-1:0]                     addr_high_q;
  logic                                           addr_carry_q;
  logic    [  AXI_ADDR_W-1:0]                     addr;
  logic    [            15:0]                     beats_q;
  logic                                           plan_valid_q;
  logic    [       LEN_W-1:0]                     plan_beats_q;
  logic                                           aw_valid_q;
  axi_aw_t                                        aw_q;
  burst_t                                         aw_burst_q;
  logic    [   PENDING_W-1:0]                     pending_q;
  logic                                           error_q;
  logic                                           b_ready;
  logic    [        PAGE_W:0]                     page_room;
  logic    [            15:0]                     page_beats;
  logic    [       LEN_W-1:0]                     plan_beats;
  logic                                           aw_load;
  logic                                           aw_fire;
  logic                                           b_fire;
  logic                                           bad_response;
  logic                                           issued;
  logic                                           last_response;
  burst_t                                         burst;
  logic                                           burst_valid;
  logic                                           burst_pop;
  logic    [       LEN_W-1:0]                     beat_q;
  logic    [RECORD_BEATS-1:0][AXI_DATA_WIDTH-1:0] record_beats;
  beat_t                                          source;
  logic                                           source_valid;
  logic                                           source_ready;
  logic                                           push;
  beat_t                                          w_out;
  logic                                           w_valid;

  // Join the address halves
  // A burst advances the low half, and its carry reaches the high half one cycle later. No burst is
  // planned in that cycle, so a 64-bit add never has to fit in one cycle.
  assign addr = {addr_high_q, addr_low_q};

  // Cut each burst at 16 beats, at the end of the job and at a 4 KB page
  assign page_room = (PAGE_W + 1)'(1 << PAGE_W) - {1'b0, addr[PAGE_W-1:0]};
  assign page_beats = 16'(page_room >> BEAT_SHIFT);

  always_comb begin
    logic [15:0] limit;
    limit = 16'(AXI_BURST_BEATS);
    if (beats_q < limit) limit = beats_q;
    if (page_beats < limit) limit = page_beats;
    plan_beats = LEN_W'(limit);
  end

  assign aw_load = plan_valid_q && !aw_valid_q && pending_q < PENDING_W'(AXI_MAX_OUTSTANDING);
  assign aw_fire = aw_valid_q && axi_rsp_i.aw_ready;
  assign b_ready = rst_ni;
  assign b_fire = axi_rsp_i.b_valid && b_ready;
  assign bad_response = b_fire && axi_rsp_i.b.resp != AXI_RESP_OKAY;
  assign issued = beats_q == '0 && !plan_valid_q && !aw_valid_q;
  assign last_response = busy_q && issued && b_fire && pending_q == PENDING_W'(1);

  // Plan a burst, then present it on AW
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      record_q     <= 1'b0;
      addr_low_q   <= '0;
      addr_high_q  <= '0;
      addr_carry_q <= 1'b0;
      beats_q      <= '0;
      plan_valid_q <= 1'b0;
      plan_beats_q <= '0;
      aw_valid_q   <= 1'b0;
      pending_q    <= '0;
      error_q      <= 1'b0;
    end else begin
      if (addr_carry_q) begin
        addr_high_q  <= addr_high_q + 1'b1;
        addr_carry_q <= 1'b0;
      end

      if (data_start_i || record_start_i) begin
        busy_q       <= 1'b1;
        record_q     <= record_start_i;
        addr_low_q   <= start_addr_i[LOW_W-1:0];
        addr_high_q  <= start_addr_i[AXI_ADDR_W-1:LOW_W];
        addr_carry_q <= 1'b0;
        beats_q      <= record_start_i ? 16'(RECORD_BEATS) : data_beats_i;
        error_q      <= 1'b0;
      end else if (aw_load) begin
        {addr_carry_q, addr_low_q} <= {1'b0, addr_low_q}
            + ((LOW_W + 1)'(plan_beats_q) << BEAT_SHIFT);
        beats_q <= beats_q - 16'(plan_beats_q);
        plan_valid_q <= 1'b0;
      end else if (!plan_valid_q && beats_q != '0) begin
        plan_valid_q <= 1'b1;
        plan_beats_q <= plan_beats;
      end

      if (aw_load) begin
        aw_valid_q <= 1'b1;
      end else if (aw_fire) begin
        aw_valid_q <= 1'b0;
      end

      pending_q <= pending_q + PENDING_W'(aw_load) - PENDING_W'(b_fire);

      if (bad_response) begin
        error_q <= 1'b1;
      end
      if (last_response) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load) begin
      aw_q              <= '0;
      aw_q.id           <= '0;
      aw_q.addr         <= addr;
      aw_q.len          <= 8'(plan_beats_q - 1'b1);
      aw_q.size         <= 3'(BEAT_SHIFT);
      aw_q.burst        <= AXI_BURST_INCR;
      aw_q.cache        <= 4'b0011;
      aw_burst_q.beats  <= plan_beats_q;
      aw_burst_q.record <= record_q;
    end
  end

  assign data_done_o   = last_response && !record_q;
  assign data_error_o  = error_q || bad_response;
  assign record_done_o = last_response && record_q;
  assign write_error_o = bad_response;

  // Hand each accepted address to the W side, so W never runs ahead of AW. At most eight bursts are
  // outstanding, so the FIFO never fills.
  /* verilator lint_off PINCONNECTEMPTY */
  dnd_fifo #(
      .DEPTH (AXI_MAX_OUTSTANDING),
      .data_t(burst_t)
  ) u_bursts (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(aw_fire),
      .push_ready_o(),
      .push_data_i (aw_burst_q),
      .pop_valid_o (burst_valid),
      .pop_ready_i (burst_pop),
      .pop_data_o  (burst),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Pick the beat source of the burst at the head
  assign record_beats = record_i;
  assign source_valid = burst_valid && (burst.record || beat_valid_i);
  assign source.data = burst.record ? record_beats[beat_q[RECORD_INDEX_W-1:0]] : beat_data_i;
  assign source.strb = burst.record ? '1 : beat_strb_i;
  assign source.last = beat_q == burst.beats - 1'b1;
  assign push = source_valid && source_ready;
  assign burst_pop = push && source.last;
  assign beat_ready_o = burst_valid && !burst.record && source_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (push) begin
      beat_q <= source.last ? '0 : beat_q + 1'b1;
    end
  end

  dnd_dma_skid #(
      .WIDTH(W_WIDTH)
  ) u_w_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (source_valid),
      .in_ready_o (source_ready),
      .in_data_i  (source),
      .out_valid_o(w_valid),
      .out_ready_i(axi_rsp_i.w_ready),
      .out_data_o (w_out)
  );

  // Drive the AXI request
  always_comb begin
    axi_req_o          = '0;
    axi_req_o.aw       = aw_q;
    axi_req_o.aw_valid = aw_valid_q;
    axi_req_o.w.data   = w_out.data;
    axi_req_o.w.strb   = w_out.strb;
    axi_req_o.w.last   = w_out.last;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.b_ready  = b_ready;
  end

`ifndef SYNTHESIS
  logic [15:0] data_left_q;

  // Count the data beats still owed by the packer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_left_q <= '0;
    end else if (data_start_i) begin
      data_left_q <= data_beats_i;
    end else if (beat_valid_i && beat_ready_o) begin
      data_left_q <= data_left_q - 1'b1;
    end
  end

  initial begin
    assert ($bits(record_t) == RECORD_BYTES * 8)
    else $error("record_t must be %0d bytes", RECORD_BYTES);
    assert (AXI_DATA_WIDTH >= 64 && AXI_DATA_WIDTH <= 256 && 2 ** BEAT_SHIFT == BEAT_BYTES)
    else $error("AXI_DATA_WIDTH must be 64, 128 or 256");
    assert ($bits(axi_req_o.w.data) == AXI_DATA_WIDTH)
    else $error("axi_req_t does not match AXI_DATA_WIDTH");
  end

  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_start_i || record_start_i |-> !busy_q && pending_q == '0);
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.w_valid && !axi_rsp_i.w_ready |=> axi_req_o.w_valid && $stable(
      axi_req_o.w
  ));
  a_address_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_load |-> !addr_carry_q);
  a_within_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.aw_valid |-> int'(axi_req_o.aw.addr[PAGE_W-1:0])
          + (int'(axi_req_o.aw.len) + 1) * BEAT_BYTES <= 2 ** PAGE_W);
  a_beat_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.aw_valid |-> axi_req_o.aw.addr[BEAT_SHIFT-1:0] == '0);
  a_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(pending_q) <= AXI_MAX_OUTSTANDING);
  a_no_response_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !axi_req_o.b_ready);
  // Sample the reset with b_ready rather than through disable iff, which takes the reset's current
  // value and so would check the edge at which the synchronizer releases it against the old b_ready.
  a_response_ready :
  assert property (@(posedge clk_i) rst_ni |-> axi_req_o.b_ready);
  a_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_fire |-> pending_q != '0);
  a_response_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_fire |-> axi_rsp_i.b.id == '0);
  a_packer_ends_with_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_i && beat_ready_o |-> data_left_q != '0 && beat_last_i == (data_left_q == 16'd1));
`endif

endmodule

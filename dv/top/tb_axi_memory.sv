// AXI4 write memory model

/* verilator coverage_off */

module tb_axi_memory #(
    parameter int unsigned DATA_W = 128,
    parameter type axi_req_t = dnd_pkg::axi_req_t,
    parameter type axi_rsp_t = dnd_pkg::axi_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  longint   now_i,
    input  axi_req_t axi_req_i,
    output axi_rsp_t axi_rsp_o
);
  import tb_top_pkg::*;

  localparam int unsigned BEAT_BYTES = DATA_W / 8;

  typedef struct {
    longint unsigned address;
    int              beats;
    int              id;
  } burst_t;

  typedef struct {
    longint unsigned address;
    int              bytes;
    int              id;
    longint          due;
    int              response;
  } response_t;

  // Stall and delay knobs, set by the test
  int aw_stall_percent = 0;
  int w_stall_percent = 0;
  int b_delay_max = 0;
  int b_delay_fixed = -1;
  int error_next = 0;
  longint error_address = -1;

  burst_t bursts[$];
  response_t responses[$];
  int beat_in_burst;
  longint last_due;
  int outstanding;
  int max_outstanding;
  int protocol_errors;
  int responses_late;
  int responses_returned;
  int addresses_accepted;
  int responses_accepted;

  // Randomize the ready signals
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_rsp_o.aw_ready <= 1'b0;
      axi_rsp_o.w_ready <= 1'b0;
    end else begin
      axi_rsp_o.aw_ready <= ($urandom_range(99) >= aw_stall_percent);
      axi_rsp_o.w_ready <= ($urandom_range(99) >= w_stall_percent);
    end
  end

  // Accept addresses and data
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (axi_req_i.aw_valid && axi_rsp_o.aw_ready) begin
        burst_t burst;
        longint unsigned last_byte;
        burst.address = axi_req_i.aw.addr;
        burst.beats = int'(axi_req_i.aw.len) + 1;
        burst.id = int'(axi_req_i.aw.id);
        last_byte = burst.address + longint'(burst.beats * BEAT_BYTES) - 1;
        if (axi_req_i.aw.burst != dnd_pkg::AXI_BURST_INCR) begin
          $error("AXI burst type %0d is not INCR", axi_req_i.aw.burst);
          protocol_errors++;
        end
        if (axi_req_i.aw.id != '0 || axi_req_i.aw.cache != 4'b0011 || axi_req_i.aw.lock != 1'b0 ||
            axi_req_i.aw.prot != '0 || axi_req_i.aw.qos != '0) begin
          $error("AXI burst at %h has unexpected id, cache, lock, prot or qos", axi_req_i.aw.addr);
          protocol_errors++;
        end
        if ((1 << axi_req_i.aw.size) != BEAT_BYTES) begin
          $error("AXI size %0d does not match the bus width", axi_req_i.aw.size);
          protocol_errors++;
        end
        if (burst.beats > dnd_pkg::AXI_BURST_BEATS) begin
          $error("AXI burst of %0d beats is too long", burst.beats);
          protocol_errors++;
        end
        if ((burst.address >> 12) != (last_byte >> 12)) begin
          $error("AXI burst at %h crosses a 4 KB boundary", burst.address);
          protocol_errors++;
        end
        if (burst.address % BEAT_BYTES != 0) begin
          $error("AXI burst at %h is not aligned to the bus width", burst.address);
          protocol_errors++;
        end
        bursts.push_back(burst);
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
      end

      if (axi_req_i.w_valid && axi_rsp_o.w_ready) begin
        bit [255:0] data;
        bit [31:0] strobe;
        if (bursts.size() == 0) begin
          $error("AXI write data ahead of its address is not modelled");
          protocol_errors++;
        end else begin
          data = 256'(axi_req_i.w.data);
          strobe = 32'(axi_req_i.w.strb);
          tb_mem_write(longint'(bursts[0].address) + longint'(beat_in_burst * BEAT_BYTES), data, strobe,
                       BEAT_BYTES);
          beat_in_burst++;
          if (axi_req_i.w.last != (beat_in_burst == bursts[0].beats)) begin
            $error("AXI WLAST at beat %0d of a %0d-beat burst", beat_in_burst, bursts[0].beats);
            protocol_errors++;
          end
          if (beat_in_burst == bursts[0].beats) begin
            response_t response;
            longint delay;
            if (b_delay_fixed >= 0) delay = longint'(b_delay_fixed);
            else delay = (b_delay_max > 0) ? longint'($urandom_range(b_delay_max)) : 0;
            response.address = bursts[0].address;
            response.bytes = bursts[0].beats * BEAT_BYTES;
            response.id = bursts[0].id;
            response.due = (now_i + delay > last_due) ? now_i + delay : last_due;
            response.response = (error_next != 0 || longint'(bursts[0].address) == error_address) ? 2 : 0;
            error_next = 0;
            last_due = response.due;
            responses.push_back(response);
            void'(bursts.pop_front());
            beat_in_burst = 0;
          end
        end
      end
    end
  end

  // Return write responses in order
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_rsp_o.b_valid <= 1'b0;
      axi_rsp_o.b <= '0;
      bursts.delete();
      responses.delete();
      beat_in_burst = 0;
      last_due = 0;
      outstanding = 0;
    end else begin
      if (axi_rsp_o.b_valid && axi_req_i.b_ready) begin
        tb_mem_response(longint'(responses[0].address), responses[0].bytes, now_i, responses[0].response);
        responses_returned++;

        // A fixed delay promises the response in exactly its due cycle, so a later one is counted
        if (b_delay_fixed >= 0 && now_i != responses[0].due) begin
          $error("AXI response for %h accepted at %0d, due at %0d", responses[0].address, now_i,
                 responses[0].due);
          responses_late++;
        end
        void'(responses.pop_front());
        outstanding--;
      end
      if (responses.size() > 0 && responses[0].due <= now_i + 1 &&
          !(axi_rsp_o.b_valid && !axi_req_i.b_ready)) begin
        axi_rsp_o.b_valid <= 1'b1;
        axi_rsp_o.b.id <= responses[0].id[dnd_pkg::AXI_ID_W-1:0];
        axi_rsp_o.b.resp <= responses[0].response[1:0];
      end else if (axi_rsp_o.b_valid && axi_req_i.b_ready) begin
        axi_rsp_o.b_valid <= 1'b0;
      end
    end
  end

  // Count a burst from the cycle its address is presented until its response is accepted
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addresses_accepted = 0;
      responses_accepted = 0;
    end else begin
      int in_flight;
      in_flight = addresses_accepted - responses_accepted + int'(axi_req_i.aw_valid);
      if (in_flight > int'(dnd_pkg::AXI_MAX_OUTSTANDING)) begin
        $error("AXI write master has %0d bursts outstanding", in_flight);
        protocol_errors++;
      end
      if (axi_req_i.aw_valid && axi_rsp_o.aw_ready) addresses_accepted++;
      if (axi_rsp_o.b_valid && axi_req_i.b_ready) responses_accepted++;
    end
  end

  // Write requests hold still while stalled
  property stable_aw;
    @(posedge clk_i) disable iff (!rst_ni)
    axi_req_i.aw_valid && !axi_rsp_o.aw_ready |=> axi_req_i.aw_valid && $stable(axi_req_i.aw);
  endproperty

  property stable_w;
    @(posedge clk_i) disable iff (!rst_ni)
    axi_req_i.w_valid && !axi_rsp_o.w_ready |=> axi_req_i.w_valid && $stable(axi_req_i.w);
  endproperty

  assert property (stable_aw)
  else $error("AW changed while stalled");
  assert property (stable_w)
  else $error("W changed while stalled");

endmodule

// Demodulator model

/* verilator coverage_off */

module tb_demod #(
    parameter type data_req_t = dnd_pkg::data_req_t,
    parameter type header_req_t = dnd_pkg::header_req_t,
    parameter type stream_rsp_t = dnd_pkg::stream_rsp_t
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  longint      now_i,
    output data_req_t   data_req_o,
    input  stream_rsp_t data_rsp_i,
    output header_req_t header_req_o,
    input  stream_rsp_t header_rsp_i
);
  import tb_top_pkg::*;

  // A queued beat, or a cycle with tvalid low
  typedef struct {
    bit       valid;
    bit [7:0] data;
    bit [4:0] user;
    bit       last;
  } slot_t;

  // Pause knobs, set by the test
  int pause_percent = 0;
  int pause_max = 0;

  slot_t beats[$];
  longint headers[$];
  bit beat_shown;
  bit header_shown;
  int sending[$];
  bit in_block;
  longint last_tlast;
  longint last_arrival;
  longint last_header;
  int beats_seen;
  int headers_accepted;
  int blocks_sent;
  int blocks_started = 0;
  longint largest_gap = -1;
  int reliability_beats[8] = '{default: 0};

  initial begin
    data_req_o = '0;
    header_req_o = '0;
  end

  // Present queued beats, each until taken, and drop the queue at reset
  always @(posedge clk_i or negedge rst_ni) begin
    data_req_t drive;
    if (!rst_ni) begin
      beats.delete();
      beat_shown = 1'b0;
      data_req_o <= '0;
    end else begin
      if (beat_shown && (!data_req_o.tvalid || data_rsp_i.tready)) begin
        void'(beats.pop_front());
        beat_shown = 1'b0;
      end
      drive = '0;
      if (beats.size() > 0) begin
        drive.tvalid = beats[0].valid;
        drive.tdata = beats[0].data;
        drive.tuser = beats[0].user;
        drive.tlast = beats[0].last;
        beat_shown = 1'b1;
      end
      data_req_o <= drive;
    end
  end

  // Present queued headers, each until taken, also through a reset
  always @(posedge clk_i) begin
    header_req_t drive;
    if (header_shown && header_rsp_i.tready && rst_ni) begin
      void'(headers.pop_front());
      header_shown = 1'b0;
    end
    drive = '0;
    if (headers.size() > 0) begin
      drive.tvalid = 1'b1;
      drive.tdata = headers[0];
      header_shown = 1'b1;
    end
    header_req_o <= drive;
  end

  // Queue a header without waiting
  task automatic hold_header(input longint value);
    headers.push_back(value);
  endtask

  task automatic wait_header_taken();
    wait (headers.size() == 0);
  endtask

  task automatic send_header(input longint value);
    hold_header(value);
    wait_header_taken();
  endtask

  // Queue the beats of one block behind any queued before, pausing tvalid at random
  task automatic queue_block(input int id, input int pause_index = -1, input int pause_cycles = 0);
    int count;
    int packed_beat;
    slot_t slot;
    count = tb_block_beats(id);
    sending.push_back(id);
    for (int index = 0; index < count; index++) begin
      slot = '{valid: 1'b0, data: 8'h00, user: 5'b00000, last: 1'b0};
      if (index == pause_index) begin
        repeat (pause_cycles) beats.push_back(slot);
      end else if (pause_percent > 0 && index > 0 && $urandom_range(99) < pause_percent) begin
        repeat ($urandom_range(pause_max, 1)) beats.push_back(slot);
      end
      packed_beat = tb_block_beat(id, index);
      slot.valid = 1'b1;
      slot.data = packed_beat[7:0];
      slot.user = packed_beat[12:8];
      slot.last = packed_beat[13];
      beats.push_back(slot);
    end
  endtask

  // Queue one block and wait until all its beats are taken
  task automatic send_block(input int id, input int pause_index = -1, input int pause_cycles = 0);
    queue_block(id, pause_index, pause_cycles);
    wait (beats.size() == 0);
  endtask

  // Watch both streams and tell the model
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_block <= 1'b0;
      sending.delete();
    end else begin
      if (header_req_o.tvalid && header_rsp_i.tready) begin
        tb_header(now_i, header_req_o.tdata);
        last_header <= now_i;
        headers_accepted++;
      end
      if (data_req_o.tvalid && data_rsp_i.tready) begin
        if (!in_block) begin
          void'(tb_block_start(sending.size() > 0 ? sending[0] : -1, now_i));
          if (blocks_started > 0 && now_i - last_tlast - 1 > largest_gap) largest_gap = now_i - last_tlast - 1;
          last_arrival <= now_i;
          blocks_started++;
        end
        beats_seen++;
        reliability_beats[data_req_o.tuser[4:2]]++;
        if (data_req_o.tlast) begin
          if (sending.size() == 0) begin
            $error("a block ended that the testbench did not send");
          end else begin
            void'(tb_block_sent(sending.pop_front(), now_i));
            blocks_sent++;
          end
          last_tlast <= now_i;
          in_block <= 1'b0;
        end else begin
          in_block <= 1'b1;
        end
      end
    end
  end

  // The source never takes back a beat
  property beat_held;
    @(posedge clk_i) disable iff (!rst_ni)
    data_req_o.tvalid && !data_rsp_i.tready |=> data_req_o.tvalid && $stable(data_req_o.tdata);
  endproperty

  assert property (beat_held)
  else $error("data beat changed before it was taken");

endmodule

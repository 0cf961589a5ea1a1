// Resets under traffic

/* verilator coverage_off */

typedef enum int {
  RESET_MID_BLOCK,
  RESET_HEADER_SHOWN,
  RESET_AFTER_HEADER,
  RESET_DECODE,
  RESET_DRAIN,
  RESET_TLAST
} reset_instant_e;

localparam int RESET_INSTANTS = 6;

function automatic string reset_instant_name(input reset_instant_e instant);
  case (instant)
    RESET_MID_BLOCK: return "mid-block";
    RESET_HEADER_SHOWN: return "header presented";
    RESET_AFTER_HEADER: return "header taken, first beat not yet";
    RESET_DECODE: return "during decode";
    RESET_DRAIN: return "during a drain";
    default: return "tlast cycle";
  endcase
endfunction

// Port outputs in reset and after it

bit reset_watch = 1'b0;
longint reset_cycles_watched = 0;
longint reset_cycles_after = 0;
int reset_errors_in = 0;
int reset_errors_after = 0;

function automatic void reset_output_error(input string text);
  if (reset_errors_in + reset_errors_after <= 20) begin
    $display("ERROR cycle %0d, %0d edges after release: %s", now, edges_since_release, text);
  end
endfunction

// The logic is in reset from the fall of rst_ni up to the second rising edge after it rises
always @(posedge clk) begin
  if (reset_watch) begin
    if (!rst_n || edges_since_release < 2) begin
      reset_cycles_watched++;
      if (data_rsp.tready !== 1'b0 || header_rsp.tready !== 1'b0 || apb_rsp.pready !== 1'b0 ||
          axi_req.aw_valid !== 1'b0 || axi_req.w_valid !== 1'b0 || axi_req.b_ready !== 1'b0) begin
        reset_errors_in++;
        reset_output_error($sformatf("in reset: data tready %b, header tready %b, PREADY %b, aw_valid %b, w_valid %b, b_ready %b",
                                     data_rsp.tready, header_rsp.tready, apb_rsp.pready, axi_req.aw_valid,
                                     axi_req.w_valid, axi_req.b_ready));
      end
    end else begin
      reset_cycles_after++;
      if (data_rsp.tready !== 1'b1 || header_rsp.tready !== 1'b1 || axi_req.b_ready !== 1'b1 ||
          apb_rsp.pready !== 1'(edges_since_release > 2)) begin
        reset_errors_after++;
        reset_output_error($sformatf("out of reset: data tready %b, header tready %b, b_ready %b, PREADY %b",
                                     data_rsp.tready, header_rsp.tready, axi_req.b_ready, apb_rsp.pready));
      end
    end
  end
end

// Traffic between resets

bit reset_traffic_stop = 1'b0;
bit reset_traffic_running = 1'b0;
int reset_next_stream = 0;

// Send blocks with errors until stopped or until the limit, the first without a header when one is
// already taken for it
task automatic reset_traffic(input bit header_taken, input int limit);
  int sent;
  sent = 0;
  reset_traffic_running = 1'b1;
  while (!reset_traffic_stop && (limit < 0 || sent < limit)) begin
    int id;
    id = tb_block_new();
    tb_block_errors(id, scaled(50 + $urandom_range(1500)), $urandom_range(40));
    if (sent == 0 && header_taken) begin
      demod.send_block(id);
    end else begin
      idle($urandom_range(64, 2));
      if (reset_traffic_stop) break;
      demod.send_header(header_for(reset_next_stream, id));
      if (reset_traffic_stop) break;
      demod.send_block(id);
    end
    reset_next_stream = (reset_next_stream + 1) % TRAFFIC_STREAMS;
    sent++;
  end
  reset_traffic_running = 1'b0;
endtask

// Wait for the reset instant on block `target` of the round, counted from 0, and return at a falling edge
task automatic wait_reset_instant(input reset_instant_e instant, input int target, input int started,
                                  input int ended, input int passes);
  int beats;
  int headers;
  longint limit;
  case (instant)
    RESET_MID_BLOCK: begin
      wait (demod.blocks_started >= started + target + 1);
      beats = demod.beats_seen + $urandom_range(BLOCK_BYTES - 8, 1);
      wait (demod.beats_seen >= beats);
      @(negedge clk);
    end
    RESET_HEADER_SHOWN: begin
      wait (demod.blocks_sent >= ended + target);
      do @(negedge clk); while (!header_req.tvalid);
    end
    RESET_AFTER_HEADER: begin
      wait (demod.blocks_sent >= ended + target);
      headers = demod.headers_accepted;
      wait (demod.headers_accepted > headers);
      @(negedge clk);
    end
    RESET_DECODE: begin
      wait (demod.blocks_sent >= ended + target + 1);
      idle($urandom_range(latency_of(passes) - 4, 1));
      @(negedge clk);
    end
    RESET_DRAIN: begin
      wait (demod.blocks_sent >= ended + target + 1);
      idle(latency_of(passes) + $urandom_range(1500));

      // Take the first falling edge with a burst and a response both outstanding
      limit = now + 20_000;
      do @(negedge clk); while (!(memory.outstanding > 1 && memory.responses.size() > 0) && now < limit);
      tb_check(now < limit, "a drain with bursts and responses in flight found");
    end
    default: begin
      wait (demod.blocks_started >= started + target + 1);
      do @(negedge clk); while (!(data_req.tvalid && data_req.tlast));
    end
  endcase
endtask

// Reset at the instant reached, with the register and header accesses of the first cycles after it
task automatic reset_under_traffic(input int round, input reset_instant_e instant, input int duration,
                                   input bit cut_access, input bit beat_in_first_cycle);
  int value;
  int expected;
  int address;
  int written;
  int headers;
  int ended;
  bit error;
  longint watched;
  longint first_setup;
  int short_block;
  string bus;
  string first_access;

  reset_traffic_stop = 1'b1;

  // Start a register write that the reset will cut in its access phase
  if (cut_access) begin
    fork
      apb.transfer(1'b1, threshold_address(), 32'h5a5a5, value, error);
    join_none
    repeat (2) @(negedge clk);
  end

  // Show that the instant was reached, then assert reset in the same falling edge
  bus = "idle";
  if (apb_req.psel && apb_req.penable) bus = "access";
  else if (apb_req.psel) bus = "setup";
  $display("[case] reset %0d at cycle %0d, %s, for %0d cycles: block open %0d, header presented %0d, %0d bursts and %0d responses outstanding, APB %s",
           round + 1, now, reset_instant_name(instant), duration, demod.in_block, header_req.tvalid,
           memory.outstanding, memory.responses.size(), bus);
  case (instant)
    RESET_MID_BLOCK: tb_check(demod.in_block, "reset in mid-block finds a block open");
    RESET_HEADER_SHOWN: tb_check(header_req.tvalid, "reset in mid-header finds a header presented");
    RESET_AFTER_HEADER: tb_check(!demod.in_block && demod.headers.size() == 0, "reset between a header and its first beat");
    RESET_DRAIN: tb_check(memory.outstanding > 0, "reset during a drain finds bursts outstanding");
    RESET_TLAST: tb_check(data_req.tvalid && data_req.tlast, "reset in the tlast cycle");
    default: ;
  endcase
  if (cut_access) tb_check(apb_req.psel && apb_req.penable, "reset cuts a register write in its access phase");
  headers = demod.headers_accepted;
  ended = demod.blocks_sent;
  watched = reset_cycles_watched;
  rst_n = 1'b0;

  repeat (duration) @(posedge clk);
  tb_model_reset();

  // Present the next block's header through the end of reset, unless one is presented already
  if (demod.headers.size() == 0) demod.hold_header(header_for(reset_next_stream, 50_000 + round));
  reset_release();
  idle(1);
  tb_check(demod.headers_accepted == headers, "no header taken in reset");
  if (instant == RESET_TLAST) tb_check(demod.blocks_sent == ended, "tlast beat presented at reset not taken");

  // Access every port in the first cycle, with a read or a write first
  @(negedge clk);
  short_block = -1;
  if (beat_in_first_cycle) begin
    short_block = tb_block_new();
    tb_block_truncate(short_block, 1 + $urandom_range(40));
  end
  address = threshold_address();
  tb_cfg_write(2, address, expected);
  written = int'($urandom_range(20'hfffff));
  first_access = "write";
  if (round % 2 == 0) first_access = "read";
  fork
    if (round % 2 == 0) begin
      apb.read(address, value);
      first_setup = apb.last_setup;
      tb_check(first_setup == 0, "register read set up in the first cycle after reset");
      if (value != expected) $display("ERROR threshold reads %h after reset, expected %h", value, expected);
      tb_check(value == expected, "threshold reads its reset value, also after a cut write");
      apb.write(address, written);
    end else begin
      apb.write(address, written);
      first_setup = apb.last_setup;
      tb_check(first_setup == 0, "register write set up in the first cycle after reset");
    end
    if (short_block >= 0) demod.send_block(short_block);
    demod.wait_header_taken();
  join
  tb_check(demod.last_header == 0, "header presented as reset ends is taken in the first cycle");
  if (short_block >= 0) tb_check(demod.last_arrival == 0, "data beat taken in the first cycle");
  $display("[case] first cycle after reset %0d: %s set up at %0d, header at %0d, beat at %0d", round + 1,
           first_access, first_setup, demod.last_header, short_block >= 0 ? demod.last_arrival : -1);
  apb.read(address, value);
  tb_check(value == written, "register write after reset took effect");
  tb_check(reset_cycles_watched - watched == longint'(duration + 2), "port outputs watched in every reset cycle");

  // Registers against the reset model
  reg_read(REG_CTRL, 0, 0, value);
  tb_check(value == tb_cfg_ctrl_value(), "CTRL reads its reset value");
  reg_read(REG_ACTIVE_CTRL, 0, 0, value);
  tb_check(longint'(value) == tb_reg_expected(REG_ACTIVE_CTRL, 0, 0), "ACTIVE_CTRL reads its reset value");
  reg_read(REG_COMMIT, 0, 0, value);
  tb_check(value == 0, "COMMIT reads zero after reset");
  if (short_block < 0) begin
    reg_read(REG_INT_STATUS, 0, 0, value);
    tb_check(value == 0, "INT_STATUS reads zero after reset");
  end
  for (int stream = 0; stream < TRAFFIC_STREAMS; stream++) begin
    reg_read(REG_RING_STATUS, stream, 0, value);
    tb_check(longint'(value) == tb_reg_expected(REG_RING_STATUS, stream, 0), "RING_STATUS reads its reset value");
  end
  check_time("after reset");
  check_counters();
  check_producers(TRAFFIC_STREAMS);
  check_statistics(TRAFFIC_STREAMS);
endtask

task automatic test_random_resets_under_traffic();
  localparam int RESETS = 8;
  reset_instant_e plan[RESETS];
  int durations[RESETS];
  int targets[RESETS];
  int passes;
  int started;
  int ended;
  bit header_taken;
  $display("[test] random resets under traffic: %0d resets, %0d streams, errors in every block", RESETS,
           TRAFFIC_STREAMS);

  // Plan every instant once and the rest at random, shuffled
  for (int index = 0; index < RESETS; index++) begin
    plan[index] = reset_instant_e'(index < RESET_INSTANTS ? index : $urandom_range(RESET_INSTANTS - 1));
    targets[index] = $urandom_range(3, 1);
  end
  for (int index = RESETS - 1; index > 0; index--) begin
    int other;
    reset_instant_e swap;
    other = $urandom_range(index);
    swap = plan[index];
    plan[index] = plan[other];
    plan[other] = swap;
  end
  for (int index = 0; index < RESETS; index++) begin
    durations[index] = index % 3 == 0 ? 1 : index == 4 ? 3000 : $urandom_range(300, 2);
  end

  // Leave the consumer indices alone, so that no register access of the testbench meets a reset by chance.
  // A ring of 16 slots takes the few blocks of a stream between two resets.
  tb_consumer_follow(0);
  memory.aw_stall_percent = 30;
  memory.w_stall_percent = 30;
  memory.b_delay_max = 200;
  demod.pause_percent = 1;
  demod.pause_max = 5;
  reset_watch = 1'b1;

  passes = 1 + $urandom_range(3);
  default_config(TRAFFIC_STREAMS, passes);
  header_taken = 1'b0;
  for (int round = 0; round <= RESETS; round++) begin
    started = demod.blocks_started;
    ended = demod.blocks_sent;
    reset_traffic_stop = 1'b0;
    if (round == RESETS) begin
      $display("[test] last round: four blocks at %0d passes", passes);
      reset_traffic(header_taken, 4);
      wait_records(longint'(latency_of(passes)) + 3 * BLOCK_PERIOD);
      break;
    end
    $display("[test] round %0d: %0d passes, reset %s on block %0d", round + 1, passes,
             reset_instant_name(plan[round]), targets[round] + 1);
    fork
      reset_traffic(header_taken, -1);
    join_none

    // Now and then an error response to a burst of the round
    if ($urandom_range(1)) begin
      fork
        begin
          idle($urandom_range(60_000, 20_000));
          if (!reset_traffic_stop) memory.error_next = 1;
        end
      join_none
    end
    wait_reset_instant(plan[round], targets[round], started, ended, passes);
    reset_under_traffic(round, plan[round], durations[round],
                        plan[round] inside {RESET_MID_BLOCK, RESET_DECODE}, round % 3 == 2);

    // A block in the first cycle takes the header presented through the reset
    header_taken = round % 3 != 2;
    wait (!reset_traffic_running);

    // Configure and wait out the buffer clear before the source resumes at a block boundary
    passes = 1 + $urandom_range(3);
    default_config(TRAFFIC_STREAMS, passes);
    while (now < longint'(CLEAR_CYCLES) + 20) @(posedge clk);
  end

  check_counters();
  check_producers(TRAFFIC_STREAMS);
  check_statistics(TRAFFIC_STREAMS);
  reset_watch = 1'b0;
  $display("[result] %0d resets, %0d cycles watched in reset with %0d wrong, %0d out of reset with %0d wrong", RESETS,
           reset_cycles_watched, reset_errors_in, reset_cycles_after, reset_errors_after);
  tb_check(reset_errors_in == 0, "tready, PREADY, aw_valid, w_valid and b_ready low in reset");
  tb_check(reset_errors_after == 0, "tready and b_ready high out of reset, PREADY from the second cycle");
endtask

task automatic run_reset_test(input string test, output bit found);
  found = 1'b1;
  case (test)
    "random_resets_under_traffic": test_random_resets_under_traffic();
    default: found = 1'b0;
  endcase
endtask

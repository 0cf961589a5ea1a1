// Long runs, included in the top-level testbench

/* verilator coverage_off */

localparam int unsigned LONG_BLOCKS = 40;
localparam int unsigned LONG_RESPONSE_DELAY = 256;
localparam int LONG_CONSUMER_GAP = 3000;

int long_gap_min = -1;
int long_gap_max = -1;
bit long_watch = 1'b0;

// Measure the idle cycles from each tlast to the next first beat
always @(posedge clk) begin
  if (rst_n && long_watch && data_req.tvalid && data_rsp.tready && !demod.in_block && demod.blocks_sent > 0) begin
    int gap;
    gap = int'(now - demod.last_tlast - 1);
    if (long_gap_min < 0 || gap < long_gap_min) long_gap_min = gap;
    if (gap > long_gap_max) long_gap_max = gap;
  end
end

// Add one of ten error patterns, from clean blocks to blocks left uncorrectable
task automatic long_errors(input int id, input int kind);
  int rows;
  int cols;
  rows = int'(BUILD.rows);
  cols = int'(BUILD.cols);
  case (kind)
    0: ;
    1: tb_block_errors(id, scaled($urandom_range(400)), 20);

    // Rows at the error capacity of the row code
    2: begin
      for (int row = 0; row < rows; row += 5) begin
        tb_block_row_errors(id, row, $urandom_range(cols - 1), int'(BUILD.row_parity) / 2, 1 + $urandom_range(3), 0);
      end
    end

    // Rows with as many flagged errors as parity bytes, and rows with one more that fail the first pass
    3: begin
      for (int row = 0; row < rows; row += 8) begin
        tb_block_row_errors(id, row, $urandom_range(cols - 1), int'(BUILD.row_parity), 2, 1);
      end
      for (int row = 5; row < rows; row += 16) begin
        tb_block_row_errors(id, row, $urandom_range(cols - 1), int'(BUILD.row_parity) + 1, 3, 1);
      end
    end

    // Exactly as many failed rows as column parity bytes, in the same columns
    4: begin
      int first;
      first = $urandom_range(cols - 8);
      for (int index = 0; index < int'(BUILD.col_parity); index++) begin
        tb_block_row_errors(id, (7 + index * 11) % rows, first, int'(BUILD.row_parity) / 2 + 1, 1, 0);
      end
    end

    // Two rows more than the column parity, in one run of columns. A run as wide as the row parity is erased
    // and corrected in the third pass, and one column more leaves the block failed.
    5, 6: begin
      int width;
      int first;
      width = int'(BUILD.row_parity) + kind - 5;
      first = $urandom_range(cols - width);
      for (int index = 0; index < int'(BUILD.col_parity) + 2; index++) begin
        tb_block_row_errors(id, (3 + index * 10) % rows, first, width, 1, 0);
      end
    end

    // Far beyond both codes
    7: tb_block_errors(id, scaled(6000), 10);

    // Random errors at a density that most blocks need five or six passes to clear
    8: tb_block_errors(id, scaled(1800), 10);
    default: tb_block_errors(id, scaled(50 + $urandom_range(1500)), $urandom_range(40));
  endcase
endtask

// Read a drop or discard counter and expect zero
task automatic check_counter_zero(input reg_select_e which, input string name);
  int value;
  reg_read(which, 0, 0, value);
  if (value != 0) $display("ERROR %s reads %0d in a run without drops", name, value);
  tb_check(value == 0, {name, " stays at zero"});
endtask

// Back-to-back blocks over every stream, write channel stalled and responses at the limit
task automatic test_long_b2b(input int passes, input int blocks = LONG_BLOCKS, input int stream_count = 0,
                             input int first_kind = 0);
  longint start;
  longint uncorrected;
  longint corrected;
  int streams;
  streams = stream_count > 0 && stream_count < int'(BUILD.streams) ? stream_count : int'(BUILD.streams);
  $display("[test] long back-to-back: %0d blocks at %0d passes over %0d streams, 64-cycle gaps", blocks, passes,
           streams);
  $display("[test] AW and W stalled half the time, every response %0d cycles after its last W beat",
           LONG_RESPONSE_DELAY);
  tb_check(passes <= sustained_passes(), "pass count sustained at back-to-back arrival");
  memory.aw_stall_percent = 50;
  memory.w_stall_percent = 50;
  memory.b_delay_fixed = LONG_RESPONSE_DELAY;
  default_config(streams, passes);
  consumer_random_start(streams, LONG_CONSUMER_GAP);

  start = now;
  long_watch = 1'b1;
  for (int index = 0; index < blocks; index++) begin
    int id;
    int kind;
    int stream;
    kind = (index + first_kind) % 10;
    stream = index % streams;
    id = tb_block_new();
    long_errors(id, kind);

    // Idle 62 cycles, since sending the header adds two more before the first beat
    send(id, stream, 62);
    if ((index + 1) % 8 == 0 || index + 1 == blocks) begin
      $display("[test] %0d of %0d blocks sent at %0d, %0d records checked", index + 1, blocks, now, tb_records());
    end
  end
  long_watch = 1'b0;
  wait_records(longint'(latency_of(passes)) + 4 * BLOCK_PERIOD);
  consumer_random_stop();

  // Totals of the delivered records, from the model
  uncorrected = 0;
  corrected   = 0;
  for (int stream = 0; stream < streams; stream++) begin
    uncorrected += tb_reg_expected(REG_STAT_TOTAL, stream, 1);
    corrected += tb_reg_expected(REG_STAT_TOTAL, stream, 3);
  end
  $display("[result] blocks in %0d, records %0d, drop records %0d, cycles %0d", tb_blocks_in(), tb_records(),
           tb_drops(), now - start);
  $display("[result] idle cycles between blocks %0d to %0d, responses %0d, %0d late, most bursts outstanding %0d",
           long_gap_min, long_gap_max, memory.responses_returned, memory.responses_late, memory.max_outstanding);
  $display("[result] symbols corrected %0d, rows left uncorrectable %0d", corrected, uncorrected);

  tb_check(tb_blocks_in() == blocks, "every block arrived");
  tb_check(tb_records() + tb_discards() == blocks, "every block left a checked record or was discarded");
  tb_check(tb_drops() == 0, "no drop record");
  tb_check(long_gap_min == 64 && long_gap_max == 64, "blocks arrived 64 idle cycles apart");
  tb_check(memory.responses_returned > 0 && memory.responses_late == 0, "every response returned on its cycle");
  tb_check(uncorrected > 0, "some blocks stayed uncorrectable");
  check_counter_zero(REG_COUNT_NO_BUFFER, "no-buffer counter");
  check_counter_zero(REG_COUNT_NO_BANK, "no-bank counter");
  check_counter_zero(REG_COUNT_ENGINE_BUSY, "engine-busy counter");
  check_counter_zero(REG_COUNT_QUEUE_FULL, "queue-full counter");
  check_counter_zero(REG_COUNT_NO_HEADER, "no-header counter");
  check_counter_zero(REG_COUNT_BAD_STREAM, "bad-stream counter");
  check_producers(streams);
  check_counters();
  check_statistics(streams);
  if (passes == int'(max_passes(BUILD)) && tb_drops() == 0 && tb_records() + tb_discards() == blocks) begin
    note_case(CASE_SUSTAINED_MOST_PASSES, $sformatf("%0d blocks kept back to back at %0d passes", blocks, passes));
  end
  if (passes == 8 && tb_drops() == 0 && tb_records() + tb_discards() == blocks && uncorrected > 0) begin
    note_case(CASE_SUSTAINED_EIGHT_PASSES,
              $sformatf("%0d blocks kept back to back at eight passes, %0d rows left failed", blocks, uncorrected));
  end
endtask

task automatic run_long_test(input string test, output bit found);
  found = 1'b1;
  case (test)
    "long_b2b4": test_long_b2b(4);
    "long_b2b6": test_long_b2b(6);
    default: found = 1'b0;
  endcase
endtask

// Random framing faults and block lengths

/* verilator coverage_off */

import "DPI-C" function int tb_mem_read(input longint address);

localparam int RANDOM_BLOCKS = 12;
localparam int RANDOM_TRAIN_BLOCKS = 8;
localparam int RANDOM_ERROR_ROWS = 40;
localparam int RANDOM_FIRST_CUT_ROW = 10;
localparam int RANDOM_CONSUMER_GAP = 3000;
localparam int FAULT_SPACING = 3;
localparam int MARK_ACCEPT_DISTANCE = (3 * int'(BUILD.cols) + 3) / 4;
localparam int DATA_ROWS = int'(BUILD.rows) - int'(BUILD.col_parity);
localparam int DATA_COLS = int'(BUILD.cols) - int'(BUILD.row_parity);
localparam int DATA_BYTES = DATA_ROWS * DATA_COLS;

typedef enum int {
  FAULT_INSERTED_BYTE,
  FAULT_DROPPED_BYTE,
  FAULT_MISSING_MARK,
  FAULT_FALSE_MARK,
  FAULT_CUT_ROW
} fault_kind_e;

typedef enum int {
  LENGTH_FULL,
  LENGTH_CUT_AT_ROW,
  LENGTH_CUT_IN_ROW,
  LENGTH_EXTENDED,
  LENGTH_EXTENDED_UNMARKED
} length_kind_e;

typedef bit [255:0] row_set_t;

// What the testbench knows of a block before it is sent
typedef struct {
  int id;
  int stream;
  int beats;
  int rows_received;
  row_set_t lost;
  row_set_t allowed;
  row_set_t error_rows;
} sent_block_t;

sent_block_t random_blocks[$];
string random_stimulus[$];
bit [7:0] random_sent_data[$];
int random_mismatches = 0;

// List rows, with each run of three or more as a range
function automatic string row_list(input row_set_t rows);
  string text;
  int first;
  text = "";
  for (int row = 0; row < int'(BUILD.rows); row++) begin
    if (!rows[row] || (row > 0 && rows[row-1])) continue;
    first = row;
    while (row + 1 < int'(BUILD.rows) && rows[row+1]) row++;
    if (text != "") text = {text, " "};
    if (row - first >= 2) text = {text, $sformatf("%0d to %0d", first, row)};
    else if (row > first) text = {text, $sformatf("%0d %0d", first, row)};
    else text = {text, $sformatf("%0d", row)};
  end
  if (text == "") text = "none";
  return text;
endfunction

function automatic string passes_text(input int passes);
  string text;
  text = $sformatf("%0d passes", passes);
  if (passes == 1) text = "1 pass";
  return text;
endfunction

function automatic row_set_t rows_from(input int first);
  row_set_t rows;
  rows = '0;
  for (int row = first; row < int'(BUILD.rows); row++) rows[row] = 1'b1;
  return rows;
endfunction

// Keep the data bytes of a fresh block as the transmitter sent them
function automatic void keep_sent_data(input int id);
  for (int row = 0; row < DATA_ROWS; row++) begin
    for (int col = 0; col < DATA_COLS; col++) random_sent_data.push_back(8'(tb_block_beat(id, tb_index(row, col))));
  end
endfunction

// Put errors and flagged errors in random rows, each row within the row code's capacity (2e + f <= parity)
function automatic row_set_t add_row_errors(input int id, input int row_count);
  row_set_t rows_hit;
  rows_hit = '0;
  for (int index = 0; index < row_count; index++) begin
    int row;
    int errors;
    int erasures;
    bit [255:0] cols_used;
    row = $urandom_range(int'(BUILD.rows) - 1);
    if (rows_hit[row]) continue;
    rows_hit[row] = 1'b1;
    errors = $urandom_range(int'(BUILD.row_parity) / 2);
    erasures = $urandom_range(int'(BUILD.row_parity) - 2 * errors);
    if (errors + erasures == 0) errors = 1;
    cols_used = '0;
    for (int count = 0; count < errors + erasures; count++) begin
      int col;
      do col = $urandom_range(int'(BUILD.cols) - 1); while (cols_used[col]);
      cols_used[col] = 1'b1;
      tb_block_row_errors(id, row, col, 1, 1, count >= errors ? 1 : 0);
    end
  end
  return rows_hit;
endfunction

// Pick rows at least FAULT_SPACING apart and as far from both ends of the block
function automatic row_set_t pick_fault_rows(input int count);
  row_set_t rows;
  int picked;
  rows = '0;
  picked = 0;
  for (int tries = 0; tries < 1000 && picked < count; tries++) begin
    int row;
    bit clear;
    row = $urandom_range(int'(BUILD.rows) - 1 - FAULT_SPACING, FAULT_SPACING);
    clear = 1'b1;
    for (int other = row - FAULT_SPACING + 1; other < row + FAULT_SPACING; other++) begin
      if (rows[other]) clear = 1'b0;
    end
    if (clear) begin
      rows[row] = 1'b1;
      picked++;
    end
  end
  return rows;
endfunction

// Rows lost by one fault, from the table of common faults in section Framing
function automatic row_set_t fault_cost(input fault_kind_e kind, input int row, input int offset);
  row_set_t rows;
  bit next_row;
  case (kind)
    FAULT_MISSING_MARK: next_row = 1'b1;
    FAULT_FALSE_MARK: next_row = offset >= MARK_ACCEPT_DISTANCE;
    FAULT_CUT_ROW: next_row = offset < MARK_ACCEPT_DISTANCE;
    default: next_row = 1'b0;
  endcase
  rows = '0;
  rows[row] = 1'b1;
  if (next_row) rows[row+1] = 1'b1;
  return rows;
endfunction

function automatic string fault_text(input fault_kind_e kind, input int row, input int offset);
  case (kind)
    FAULT_INSERTED_BYTE: return $sformatf("byte inserted before byte %0d of row %0d", offset, row);
    FAULT_DROPPED_BYTE: return $sformatf("byte %0d of row %0d dropped", offset, row);
    FAULT_MISSING_MARK: return $sformatf("mark of row %0d missing", row + 1);
    FAULT_FALSE_MARK: return $sformatf("false mark %0d bytes into row %0d", offset, row);
    default: return $sformatf("row %0d cut to %0d bytes", row, offset);
  endcase
endfunction

// A missing mark is counted as a fault of the row before it, which runs on into the next
function automatic void apply_fault(input int id, input fault_kind_e kind, input int row, input int offset);
  case (kind)
    FAULT_INSERTED_BYTE: tb_block_insert(id, tb_index(row, offset));
    FAULT_DROPPED_BYTE: tb_block_delete(id, tb_index(row, offset), 1);
    FAULT_MISSING_MARK: tb_block_mark(id, tb_index(row + 1, 0), 0);
    FAULT_FALSE_MARK: tb_block_mark(id, tb_index(row, offset), 1);
    default: tb_block_delete(id, tb_index(row, offset), int'(BUILD.cols) - offset);
  endcase
endfunction

// Compare the model's framing with the testbench's own before the block is sent
function automatic void check_model_framing(input int index);
  sent_block_t block;
  row_set_t model_lost;
  int over_length;
  block = random_blocks[index];
  over_length = block.beats > int'(BUILD.rows * BUILD.cols) ? 1 : 0;
  void'(tb_trace_block(block.id));
  model_lost = '0;
  for (int row = 0; row < int'(BUILD.rows); row++) model_lost[row] = tb_trace_row_lost(row) != 0;
  if (model_lost != block.lost || tb_trace_rows_received() != block.rows_received) begin
    $display("[case] block %0d (%s): the model loses rows %s and receives %0d, section Framing gives %s and %0d",
             index, random_stimulus[index], row_list(model_lost), tb_trace_rows_received(), row_list(block.lost),
             block.rows_received);
  end
  tb_check(model_lost == block.lost, "the model loses the rows that section Framing gives");
  tb_check(tb_trace_rows_received() == block.rows_received, "the model receives the rows that section Framing gives");
  tb_check(tb_trace_over_length() == over_length, "the model flags the block over-length by its beat count");
endfunction

function automatic longint unsigned memory_field(input longint address, input int bytes);
  longint unsigned value;
  value = 0;
  for (int index = bytes - 1; index >= 0; index--) value = (value << 8) | longint'(tb_mem_read(address + index) & 'hff);
  return value;
endfunction

// Find the slot of a block in its ring by the header in the record
function automatic longint find_slot(input sent_block_t block);
  for (int slot = 0; slot < int'(RING_SLOTS); slot++) begin
    longint address;
    address = ring_base(block.stream) + longint'(slot) * longint'(RING_STRIDE);
    if (memory_field(address + tb_record_offset(), 8) == longint'(header_for(block.stream, block.id))) begin
      return address;
    end
  end
  return -1;
endfunction

function automatic void expect_value(input string name, input string what, input longint observed,
                                     input longint expected);
  if (observed != expected) begin
    $display("[case] %s: %s %0d, expected %0d", name, what, observed, expected);
    random_mismatches++;
  end
  tb_check(observed == expected, what);
endfunction

function automatic void expect_rows(input string name, input string what, input row_set_t observed,
                                    input row_set_t expected);
  if (observed != expected) begin
    $display("[case] %s: %s are %s, expected %s", name, what, row_list(observed), row_list(expected));
    random_mismatches++;
  end
  tb_check(observed == expected, what);
endfunction

// Check a delivered block against what the testbench sent, without the model's framing
task automatic check_sent_block(input int index, input bit drop_allowed, input bit single_faults);
  sent_block_t block;
  longint slot;
  longint record;
  int flags;
  int passes;
  bit corrects;
  bit decoded;
  row_set_t failed;
  row_set_t wrong;
  string name;
  block = random_blocks[index];
  name = $sformatf("block %0d (id %0d, stream %0d, %s)", index, block.id, block.stream, random_stimulus[index]);

  // Locate the record
  if (tb_block_discarded(block.id)) begin
    $display("[test] %s: discarded for a full ring", name);
    return;
  end
  slot = find_slot(block);
  if (slot < 0) $display("[case] %s: no record in the ring of stream %0d", name, block.stream);
  tb_check(slot >= 0, "the record of every block lies in its ring");
  if (slot < 0) return;
  record = slot + tb_record_offset();
  flags = int'(memory_field(record + 108, 2));
  if (flags[0]) begin
    $display("[test] %s: dropped, reason %0d", name, flags[3:1]);
    if (!drop_allowed) random_mismatches++;
    tb_check(drop_allowed, "no block is dropped");
    return;
  end
  passes = int'(memory_field(record + 106, 1));
  for (int byte_index = 0; byte_index < 32; byte_index++) begin
    failed[8*byte_index+:8] = 8'(memory_field(record + 32 + byte_index, 1));
  end

  // Framing fields of the record
  expect_value(name, "rows received", longint'(memory_field(record + 111, 1)), block.rows_received);
  expect_value(name, "lost-rows flag", flags[4], block.lost != '0);
  expect_value(name, "over-length flag", flags[5], block.beats > int'(BUILD.rows * BUILD.cols));
  expect_value(name, "rows with first-pass errors", longint'(memory_field(record + 96, 2)),
               $countones(block.lost | block.error_rows));

  // Failed rows
  if (single_faults || passes == 1) begin
    if ((failed & ~block.allowed) != '0) begin
      $display("[case] %s: rows %s failed, outside the faulted rows and the row after each (%s)", name,
               row_list(failed & ~block.allowed), row_list(block.allowed));
      random_mismatches++;
    end
    tb_check((failed & ~block.allowed) == '0, "failed rows lie among the faulted rows and the row after each");
  end
  if (passes == 1) expect_rows(name, "failed rows after one pass", failed, block.lost);

  // Delivered data rows
  corrects = tb_block_corrects(block.id, passes) != 0;
  decoded = memory_field(record + 98, 2) == 0 && memory_field(record + 100, 2) == 0;
  expect_value(name, "block corrected", decoded, corrects);
  wrong = '0;
  for (int row = 0; row < DATA_ROWS; row++) begin
    for (int col = 0; col < DATA_COLS; col++) begin
      if (8'(tb_mem_read(slot + longint'(row * DATA_COLS + col))) != random_sent_data[index * DATA_BYTES + row *
          DATA_COLS + col]) begin
        wrong[row] = 1'b1;
      end
    end
  end
  if (corrects) begin
    expect_rows(name, "data rows that differ from the sent block in a corrected block", wrong, '0);
  end else if (single_faults || passes == 1) begin
    expect_rows(name, "data rows outside the faulted rows and the row after each that differ", wrong &
                ~block.allowed, '0);
    expect_rows(name, "data rows outside the lost rows that differ", wrong & ~block.lost, '0);
  end
  if (corrects) $display("[test] %s: %s, corrected", name, passes_text(passes));
  else $display("[test] %s: %s, rows failed %s", name, passes_text(passes), row_list(failed));
endtask

task automatic check_over_length_count();
  int value;
  int expected;
  expected = 0;
  foreach (random_blocks[index]) if (random_blocks[index].beats > int'(BUILD.rows * BUILD.cols)) expected++;
  reg_read(REG_COUNT_OVER_LENGTH, 0, 0, value);
  expect_value("over-length blocks", "COUNT_OVER_LENGTH", value, expected);
endtask

// Blocks with zero to three single framing faults, sent with short gaps while the pass count changes
task automatic test_random_single_framing_faults();
  int passes[$];
  int gaps[$];
  int started;
  int faults;
  int next_case;
  $display("[test] random single framing faults: %0d blocks over %0d streams, gaps of 3 to 64 cycles", RANDOM_BLOCKS,
           TRAFFIC_STREAMS);
  $display("[test] AW and W stalled half the time, responses within 256 cycles");
  memory.aw_stall_percent = 50;
  memory.w_stall_percent = 50;
  memory.b_delay_max = 256;
  timed_commits = 1'b1;

  // Build every block before the first is sent
  faults = 0;
  next_case = $urandom_range(6);
  for (int index = 0; index < RANDOM_BLOCKS; index++) begin
    sent_block_t block;
    row_set_t fault_rows;
    string text;
    block.id = tb_block_new();
    block.stream = $urandom_range(TRAFFIC_STREAMS - 1);
    keep_sent_data(block.id);
    block.error_rows = add_row_errors(block.id, $urandom_range(RANDOM_ERROR_ROWS));

    // One pass leaves the lost rows in the bitmap, so those blocks get one fault or more
    passes.push_back(index % 3 == 0 ? 1 : $urandom_range(MAX_PASSES_ONE_ENGINE, 2));
    gaps.push_back($urandom_range(62, 1));
    fault_rows = pick_fault_rows(passes[index] == 1 ? $urandom_range(3, 1) : $urandom_range(3));

    // Apply the faults from the last row back, so the stream indices of earlier rows stay valid. The
    // faults take turns over the cases of the table, each at a random offset within its case.
    block.lost = '0;
    block.allowed = '0;
    text = "";
    for (int row = int'(BUILD.rows) - 1; row >= 0; row--) begin
      fault_kind_e kind;
      int offset;
      if (!fault_rows[row]) continue;
      case (next_case)
        0: kind = FAULT_INSERTED_BYTE;
        1: kind = FAULT_DROPPED_BYTE;
        2: kind = FAULT_MISSING_MARK;
        3, 4: kind = FAULT_FALSE_MARK;
        default: kind = FAULT_CUT_ROW;
      endcase
      case (next_case)
        2: offset = int'(BUILD.cols);
        3, 5: offset = $urandom_range(MARK_ACCEPT_DISTANCE - 1, 1);
        4, 6: offset = $urandom_range(int'(BUILD.cols) - 1, MARK_ACCEPT_DISTANCE);
        default: offset = $urandom_range(int'(BUILD.cols) - 1, 1);
      endcase
      next_case = (next_case + 1) % 7;
      apply_fault(block.id, kind, row, offset);
      block.lost |= fault_cost(kind, row, offset);
      block.allowed[row] = 1'b1;
      block.allowed[row+1] = 1'b1;
      text = text == "" ? fault_text(kind, row, offset) : {fault_text(kind, row, offset), ", ", text};
      faults++;
    end
    block.beats = tb_block_beats(block.id);
    block.rows_received = int'(BUILD.rows);
    random_blocks.push_back(block);
    random_stimulus.push_back(text == "" ? "no fault" : text);
    $display("[case] block %0d: stream %0d, %s, %0d beats, %0d rows with errors, %s, rows lost %s", index,
             block.stream, passes_text(passes[index]), block.beats, $countones(block.error_rows),
             random_stimulus[index], row_list(block.lost));
    check_model_framing(index);
    tb_check((tb_block_corrects(block.id, passes[index]) != 0) == (passes[index] > 1 || block.lost == '0),
             "the model corrects every block but those with lost rows at one pass");
  end

  // Commit each pass count while the block before is open, so it applies from its tlast
  default_config(TRAFFIC_STREAMS, passes[0]);
  consumer_random_start(TRAFFIC_STREAMS, RANDOM_CONSUMER_GAP);
  started = demod.blocks_started;
  fork
    for (int index = 0; index < RANDOM_BLOCKS; index++) begin
      send(random_blocks[index].id, random_blocks[index].stream, gaps[index]);
    end
    for (int index = 1; index < RANDOM_BLOCKS; index++) begin
      if (passes[index] != passes[index-1]) begin
        wait (demod.blocks_started >= started + index);
        idle(1_000);
        tb_check(demod.blocks_started == started + index && demod.in_block,
                 "pass count written while the block before is open");
        tb_cfg_passes(passes[index]);
        commit_config(1'b0, 20_000);
        $display("[test] %s from block %0d on, in effect at %0d", passes_text(passes[index]), index, commit_effect);
      end
    end
  join
  wait_records(longint'(latency_of(MAX_PASSES_ONE_ENGINE)) + 4 * BLOCK_PERIOD);
  consumer_random_stop();

  // Check every block without the model
  $display("[result] blocks in %0d, records %0d, drop records %0d, faults %0d, responses %0d", tb_blocks_in(),
           tb_records(), tb_drops(), faults, memory.responses_returned);
  tb_check(tb_blocks_in() == RANDOM_BLOCKS, "every block arrived");
  tb_check(tb_records() + tb_discards() == RANDOM_BLOCKS, "every block left a checked record or was discarded");
  tb_check(tb_drops() == 0, "no drop record");
  foreach (random_blocks[index]) check_sent_block(index, 1'b0, 1'b1);
  $display("[result] %0d blocks checked against the sent data, %0d mismatches", RANDOM_BLOCKS, random_mismatches);
  check_over_length_count();
  check_producers(TRAFFIC_STREAMS);
  check_counters();
  check_statistics(TRAFFIC_STREAMS);
endtask

// Blocks cut short or run past the last row, each followed by the next in the cycle after its tlast
task automatic test_random_truncated_and_long_blocks();
  int rows;
  int cols;
  rows = int'(BUILD.rows);
  cols = int'(BUILD.cols);
  $display("[test] random truncated and long blocks: two trains of %0d back-to-back blocks, at one and three passes",
           RANDOM_TRAIN_BLOCKS);
  for (int train = 0; train < 2; train++) begin
    int passes;
    int first;
    int kind_start;
    passes = train == 0 ? 1 : 3;
    default_config(TRAFFIC_STREAMS, passes);
    consumer_random_start(TRAFFIC_STREAMS, RANDOM_CONSUMER_GAP / 4);
    train_clear();
    first = random_blocks.size();
    kind_start = $urandom_range(4);
    for (int index = 0; index < RANDOM_TRAIN_BLOCKS; index++) begin
      sent_block_t block;
      length_kind_e kind;
      string text;
      int row;
      int col;
      int extra;
      kind = length_kind_e'((kind_start + index) % 5);
      block.id = tb_block_new();
      block.stream = $urandom_range(TRAFFIC_STREAMS - 1);
      keep_sent_data(block.id);
      block.error_rows = add_row_errors(block.id, $urandom_range(RANDOM_ERROR_ROWS / 2));
      block.lost = '0;
      block.rows_received = rows;
      case (kind)
        LENGTH_CUT_AT_ROW: begin
          row = $urandom_range(rows - 1, RANDOM_FIRST_CUT_ROW);
          tb_block_truncate(block.id, tb_index(row, 0));
          block.rows_received = row;
          block.lost = rows_from(row);
          text = $sformatf("cut after row %0d", row - 1);
        end

        // A row cut to one byte ends on its own mark, which is disregarded on the tlast beat, so the byte
        // overfills the row before
        LENGTH_CUT_IN_ROW: begin
          row = $urandom_range(rows - 1, RANDOM_FIRST_CUT_ROW);
          col = $urandom_range(cols - 1, 1);
          tb_block_truncate(block.id, tb_index(row, col));
          block.rows_received = col == 1 ? row : row + 1;
          block.lost = rows_from(col == 1 ? row - 1 : row);
          text = $sformatf("cut after %0d bytes of row %0d", col, row);
        end

        // The first extra byte carries a mark that opens a row past the last, unless it is the tlast beat
        LENGTH_EXTENDED, LENGTH_EXTENDED_UNMARKED: begin
          extra = $urandom_range(3 * cols, 1);
          tb_block_extend(block.id, extra);
          if (kind == LENGTH_EXTENDED_UNMARKED) tb_block_mark(block.id, rows * cols, 0);
          if (kind == LENGTH_EXTENDED_UNMARKED || extra == 1) block.lost[rows-1] = 1'b1;
          text = $sformatf("%0d bytes after row %0d, the first marked", extra, rows - 1);
          if (kind == LENGTH_EXTENDED_UNMARKED) text = $sformatf("%0d bytes after row %0d, the first unmarked", extra,
                                                                 rows - 1);
        end
        default: text = "full length";
      endcase
      block.allowed = block.lost;
      block.beats = tb_block_beats(block.id);
      random_blocks.push_back(block);
      random_stimulus.push_back(text);
      $display("[case] block %0d: stream %0d, %s, %0d beats, %0d rows with errors, %s, rows lost %s",
               first + index, block.stream, passes_text(passes), block.beats, $countones(block.error_rows), text,
               row_list(block.lost));
      check_model_framing(first + index);
      train_add(block.id, block.stream);
    end
    send_train();
    wait_records(longint'(latency_of(passes)) + 2 * BLOCK_PERIOD);
    consumer_random_gap = 0;
    for (int index = first; index < random_blocks.size(); index++) check_sent_block(index, 1'b1, 1'b0);
  end
  consumer_random_stop();

  $display("[result] blocks in %0d, records %0d, drop records %0d, %0d mismatches with the sent data", tb_blocks_in(),
           tb_records(), tb_drops(), random_mismatches);
  tb_check(tb_blocks_in() == 2 * RANDOM_TRAIN_BLOCKS, "every block arrived");
  check_over_length_count();
  check_producers(TRAFFIC_STREAMS);
  check_counters();
  check_statistics(TRAFFIC_STREAMS);
endtask

task automatic run_random_test(input string test, output bit found);
  found = 1'b1;
  case (test)
    "random_single_framing_faults": test_random_single_framing_faults();
    "random_truncated_and_long_blocks": test_random_truncated_and_long_blocks();
    default: found = 1'b0;
  endcase
endtask

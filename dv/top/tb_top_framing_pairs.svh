// Random framing double faults

/* verilator coverage_off */

localparam int PAIR_BLOCKS = 12;
localparam int PAIR_PASSES = 4;
localparam int PAIR_RAW_EVERY = 4;
localparam int PAIR_ERROR_ROWS = 40;
localparam int PAIR_MAX_TRIES = 1000;

typedef enum int {
  PAIR_INSERTED_BYTE,
  PAIR_DROPPED_BYTE,
  PAIR_MISSING_MARK,
  PAIR_FALSE_MARK,
  PAIR_CUT_ROW,
  PAIR_REPEATED_MARK
} pair_kind_e;

localparam int PAIR_KINDS = 6;

typedef struct {
  int id;
  int stream;
  int row;
  int pair;
  bit raw;
  pair_kind_e kinds[2];
  int offsets[2];
  int beats;
  string text;
  row_set_t model_lost;
  row_set_t misplaced;
  int sources[256];
} pair_block_t;

pair_block_t pair_blocks[$];
pair_kind_e pair_first_kind[$];
pair_kind_e pair_second_kind[$];
int pair_mismatches = 0;
int pair_handoff_blocks = 0;
int pair_misplaced_blocks = 0;

function automatic string pair_kind_name(input pair_kind_e kind);
  case (kind)
    PAIR_INSERTED_BYTE: return "inserted byte";
    PAIR_DROPPED_BYTE: return "dropped byte";
    PAIR_MISSING_MARK: return "missing mark";
    PAIR_FALSE_MARK: return "false mark";
    PAIR_CUT_ROW: return "cut row";
    default: return "repeated mark";
  endcase
endfunction

function automatic string mode_text(input bit raw);
  if (raw) return "raw";
  return "corrected";
endfunction

function automatic string pair_name(input int pair);
  return {pair_kind_name(pair_first_kind[pair]), " + ", pair_kind_name(pair_second_kind[pair])};
endfunction

// List the unordered pairs, with a kind twice where a row can hold it twice
function automatic void list_pairs();
  pair_first_kind.delete();
  pair_second_kind.delete();
  for (int first = 0; first < PAIR_KINDS; first++) begin
    for (int second = first; second < PAIR_KINDS; second++) begin
      if (first == second && (pair_kind_e'(first) == PAIR_MISSING_MARK || pair_kind_e'(first) == PAIR_CUT_ROW)) begin
        continue;
      end
      pair_first_kind.push_back(pair_kind_e'(first));
      pair_second_kind.push_back(pair_kind_e'(second));
    end
  end
endfunction

function automatic string pair_fault_text(input pair_kind_e kind, input int row, input int offset);
  case (kind)
    PAIR_INSERTED_BYTE: return $sformatf("byte inserted before byte %0d", offset);
    PAIR_DROPPED_BYTE: return $sformatf("byte %0d dropped", offset);
    PAIR_MISSING_MARK: return $sformatf("mark of row %0d missing", row);
    PAIR_FALSE_MARK: return $sformatf("false mark on byte %0d", offset);
    PAIR_CUT_ROW: return $sformatf("row cut to %0d bytes", offset);
    default: return $sformatf("start mark repeated on byte %0d", offset);
  endcase
endfunction

// Offset of a fault in the row as sent, with early and late cases about as often
function automatic int draw_offset(input pair_kind_e kind);
  bit early;
  early = $urandom_range(1);
  case (kind)
    PAIR_MISSING_MARK: return 0;
    PAIR_FALSE_MARK: return early ? $urandom_range(MARK_ACCEPT_DISTANCE - 1, 2) :
        $urandom_range(int'(BUILD.cols) - 2, MARK_ACCEPT_DISTANCE);
    PAIR_CUT_ROW: return early ? $urandom_range(MARK_ACCEPT_DISTANCE - 1, 1) :
        $urandom_range(int'(BUILD.cols) - 1, MARK_ACCEPT_DISTANCE);
    PAIR_REPEATED_MARK: return early ? 1 : int'(BUILD.cols) - 1;
    default: return $urandom_range(int'(BUILD.cols) - 1, 1);
  endcase
endfunction

// A cut row must keep the other fault, and two faults that are not insertions need bytes of their own
function automatic bit offsets_fit(input pair_kind_e kinds[2], input int offsets[2]);
  for (int index = 0; index < 2; index++) begin
    int other;
    other = 1 - index;
    if (kinds[index] == PAIR_CUT_ROW && kinds[other] != PAIR_MISSING_MARK && offsets[other] >= offsets[index]) begin
      return 1'b0;
    end
  end
  if (kinds[0] != PAIR_INSERTED_BYTE && kinds[1] != PAIR_INSERTED_BYTE && offsets[0] == offsets[1]) return 1'b0;
  return 1'b1;
endfunction

// Apply one fault to the block as it stands
function automatic void apply_pair_fault(input int id, input pair_kind_e kind, input int row, input int offset);
  case (kind)
    PAIR_INSERTED_BYTE: tb_block_insert(id, tb_index(row, offset));
    PAIR_DROPPED_BYTE: tb_block_delete(id, tb_index(row, offset), 1);
    PAIR_MISSING_MARK: tb_block_mark(id, tb_index(row, 0), 0);
    PAIR_CUT_ROW: tb_block_delete(id, tb_index(row, offset), int'(BUILD.cols) - offset);
    default: tb_block_mark(id, tb_index(row, offset), 1);
  endcase
endfunction

// Marks and beat count near the faulted row, as offsets from where its mark was sent
function automatic string marks_near(input int id, input int row);
  string text;
  int start;
  int first;
  int last;
  start = tb_index(row, 0);
  first = start - int'(BUILD.cols) < 0 ? 0 : start - int'(BUILD.cols);
  last = start + 3 * int'(BUILD.cols);
  if (last > tb_block_beats(id)) last = tb_block_beats(id);
  text = "";
  for (int index = first; index < last; index++) begin
    int beat;
    beat = tb_block_beat(id, index);
    if (beat[9] || beat[13]) begin
      if (text != "") text = {text, " "};
      if (index == start) text = {text, "A"};
      else if (index > start) text = {text, $sformatf("A+%0d", index - start)};
      else text = {text, $sformatf("A-%0d", start - index)};
      if (beat[13] && beat[9]) text = {text, "(marked tlast)"};
      else if (beat[13]) text = {text, "(tlast)"};
    end
  end
  if (text == "") text = "none";
  return $sformatf("marks at %s, %0d beats", text, tb_block_beats(id));
endfunction

// Runs of rows with the same shift, as the sent row each holds
function automatic string placement_text(input row_set_t rows, input int sources[256]);
  string text;
  text = "";
  for (int row = 0; row < int'(BUILD.rows); row++) begin
    int first;
    if (!rows[row]) continue;
    first = row;
    while (row + 1 < int'(BUILD.rows) && rows[row+1] && (sources[row] < 0 ? sources[row+1] < 0 :
           sources[row+1] - row - 1 == sources[row] - row)) begin
      row++;
    end
    if (text != "") text = {text, ", "};
    text = {text, first == row ? $sformatf("row %0d", row) : $sformatf("rows %0d to %0d", first, row)};
    if (sources[row] < 0) text = {text, " hold no sent row"};
    else if (sources[row] == row) text = {text, " in place"};
    else if (sources[row] < row) text = {text, $sformatf(" hold the row %0d before", row - sources[row])};
    else text = {text, $sformatf(" hold the row %0d after", sources[row] - row)};
  end
  if (text == "") text = "none";
  return text;
endfunction

function automatic row_set_t bitmap_at(input longint address);
  row_set_t bits;
  for (int byte_index = 0; byte_index < 32; byte_index++) begin
    bits[8*byte_index+:8] = 8'(memory_field(address + byte_index, 1));
  end
  return bits;
endfunction

// Model framing of a block with its pair, before it is sent
function automatic void frame_pair_block(inout pair_block_t block);
  void'(tb_place_frame(block.id, block.raw, PAIR_PASSES));
  block.model_lost = '0;
  block.misplaced = '0;
  for (int row = 0; row < int'(BUILD.rows); row++) begin
    block.sources[row] = tb_place_stored_source(block.id, row);
    block.model_lost[row] = tb_place_row_lost(row) != 0;
    if (!block.model_lost[row] && block.sources[row] != row) block.misplaced[row] = 1'b1;
  end

  // No fault in row r reaches back past row r - 1
  for (int row = 0; row < block.row - 1; row++) begin
    if (block.model_lost[row] || block.misplaced[row]) begin
      $display("[case] %s: the model loses or misplaces row %0d, ahead of the faulted row", block.text, row);
      pair_mismatches++;
    end
    tb_check(!block.model_lost[row] && !block.misplaced[row], "rows ahead of the faulted row are kept in place");
  end
endfunction

// Compare what the design delivered with the model, row by row
task automatic check_pair_block(input int index);
  pair_block_t block;
  sent_block_t probe;
  longint slot;
  longint record;
  int flags;
  int data_rows;
  int received;
  bit raw_handoff;
  bit differs;
  row_set_t rows_final;
  row_set_t rows_handoff;
  row_set_t cols_final;
  row_set_t cols_handoff;
  row_set_t rows_got;
  row_set_t cols_got;
  row_set_t placed_apart;
  row_set_t design_misplaced;
  int model_sources[256];
  int design_sources[256];
  string name;
  block = pair_blocks[index];
  name = $sformatf("block %0d (%s)", index, block.text);

  // Locate the record
  probe.id = block.id;
  probe.stream = block.stream;
  slot = find_slot(probe);
  if (slot < 0) $display("[case] %s: no record in the ring of stream %0d", name, block.stream);
  tb_check(slot >= 0, "the record of every block lies in its ring");
  if (slot < 0) return;
  record = slot + tb_record_offset();
  flags = int'(memory_field(record + 108, 2));
  if (flags[0]) $display("[case] %s: dropped, reason %0d", name, flags[3:1]);
  tb_check(!flags[0], "no block is dropped");
  if (flags[0]) return;

  // Model outcome for the mode and pass count the block captured
  data_rows = tb_place_frame(block.id, block.raw, PAIR_PASSES);
  received = int'(memory_field(record + 111, 1));
  rows_got = bitmap_at(record + 32);
  cols_got = bitmap_at(record + 64);
  rows_final = '0;
  rows_handoff = '0;
  cols_final = '0;
  cols_handoff = '0;
  for (int row = 0; row < int'(BUILD.rows); row++) begin
    rows_final[row] = tb_place_row_failed(0, row) != 0;
    rows_handoff[row] = tb_place_row_failed(1, row) != 0;
  end
  for (int col = 0; col < int'(BUILD.cols); col++) begin
    cols_final[col] = tb_place_col_failed(0, col) != 0;
    cols_handoff[col] = tb_place_col_failed(1, col) != 0;
  end

  // Rows that the design and the model deliver from different sent rows
  placed_apart = '0;
  design_misplaced = '0;
  for (int row = 0; row < data_rows; row++) begin
    model_sources[row] = tb_place_model_source(block.id, row);
    design_sources[row] = tb_place_delivered_source(block.id, slot, row);
    if (model_sources[row] != design_sources[row]) placed_apart[row] = 1'b1;
    if (design_sources[row] >= 0 && design_sources[row] != row) design_misplaced[row] = 1'b1;
  end

  // Bitmaps of a raw block that differ only in rows and columns failed at the hand-off are no placement
  raw_handoff = block.raw && (rows_got != rows_final || cols_got != cols_final) &&
      ((rows_got ^ rows_final) & ~rows_handoff) == '0 && ((cols_got ^ cols_final) & ~cols_handoff) == '0;
  differs = received != tb_place_rows_received() || flags[4] != (block.model_lost != '0) || placed_apart != '0 ||
      (!raw_handoff && (rows_got != rows_final || cols_got != cols_final));
  if (differs) begin
    $display("[case] %s: placed apart from the model, %s", name, marks_near(block.id, block.row));
    $display("[case]   rows received %0d, model %0d, lost-rows flag %0d, model %0d", received,
             tb_place_rows_received(), flags[4], block.model_lost != '0);
    $display("[case]   model loses rows %s", row_list(block.model_lost));
    $display("[case]   failed rows %s, model %s", row_list(rows_got), row_list(rows_final));
    $display("[case]   failed columns %s, model %s", row_list(cols_got), row_list(cols_final));
    $display("[case]   design delivers %s", placement_text(placed_apart | design_misplaced, design_sources));
    $display("[case]   model delivers %s", placement_text(placed_apart | design_misplaced, model_sources));
    pair_mismatches++;
  end
  tb_check(!differs, "the design places rows as the model does");

  // Over-length flag by the beat count alone
  if (flags[5] != (block.beats > int'(BUILD.rows * BUILD.cols))) begin
    $display("[case] %s: over-length flag %0d with %0d beats", name, flags[5], block.beats);
    pair_mismatches++;
  end
  tb_check(flags[5] == (block.beats > int'(BUILD.rows * BUILD.cols)), "over-length flag set by the beat count");
  if (raw_handoff) begin
    $display("[test] %s: raw block bitmaps differ from the model in rows %s and columns %s, failed at the hand-off",
             name, row_list(rows_got ^ rows_final), row_list(cols_got ^ cols_final));
    pair_handoff_blocks++;
  end
  if (block.misplaced != '0 && !differs) begin
    $display("[test] %s: design and model both misplace %s", name, placement_text(block.misplaced, block.sources));
  end
  if (!differs) begin
    $display("[test] %s: placed as the model places it, rows received %0d, failed rows %s, %0d failed columns", name,
             received, row_list(rows_got), $countones(cols_got));
  end
endtask

// Blocks with two framing faults in one row each, sent with short gaps while raw mode comes and goes
task automatic test_random_double_framing_faults();
  int seed;
  int blocks;
  int forced_pair;
  int forced_row;
  int forced_offsets[2];
  int errors_on;
  int forced_raw;
  int started;
  int first_pair;
  bit raw[$];
  int gaps[$];
  int pair_runs[$];
  string missing_pairs;

  // Defaults and the directed reruns
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  if (!$value$plusargs("pair_blocks=%d", blocks)) blocks = PAIR_BLOCKS;
  if (!$value$plusargs("pair=%d", forced_pair)) forced_pair = -1;
  if (!$value$plusargs("pair_row=%d", forced_row)) forced_row = -1;
  if (!$value$plusargs("pair_first_offset=%d", forced_offsets[0])) forced_offsets[0] = -1;
  if (!$value$plusargs("pair_second_offset=%d", forced_offsets[1])) forced_offsets[1] = -1;
  if (!$value$plusargs("pair_errors=%d", errors_on)) errors_on = 1;
  if (!$value$plusargs("pair_raw=%d", forced_raw)) forced_raw = -1;
  list_pairs();
  pair_runs = {};
  foreach (pair_first_kind[pair]) pair_runs.push_back(0);

  // Each seed goes on where the seed before stopped, so two seeds cover every pair
  first_pair = ((seed - 1) * PAIR_BLOCKS) % pair_first_kind.size();
  $display("[test] random double framing faults: %0d blocks over %0d streams at %s, %0d pairs from pair %0d",
           blocks, TRAFFIC_STREAMS, passes_text(PAIR_PASSES), pair_first_kind.size(), first_pair);
  $display("[test] AW and W stalled half the time, responses within 256 cycles, every %0dth block raw",
           PAIR_RAW_EVERY);
  memory.aw_stall_percent = 50;
  memory.w_stall_percent = 50;
  memory.b_delay_max = 256;
  timed_commits = 1'b1;

  // Build every block before the first is sent
  for (int index = 0; index < blocks; index++) begin
    pair_block_t block;
    int order[2];
    int tries;
    block.id = tb_block_new();
    block.stream = $urandom_range(TRAFFIC_STREAMS - 1);
    if (errors_on != 0) void'(add_row_errors(block.id, $urandom_range(PAIR_ERROR_ROWS)));
    tb_place_keep(block.id);
    block.pair = forced_pair >= 0 ? forced_pair : (first_pair + index) % pair_first_kind.size();
    block.kinds[0] = pair_first_kind[block.pair];
    block.kinds[1] = pair_second_kind[block.pair];
    block.raw = forced_raw >= 0 ? forced_raw != 0 : index % PAIR_RAW_EVERY == PAIR_RAW_EVERY - 1;
    raw.push_back(block.raw);
    gaps.push_back($urandom_range(62, 1));
    pair_runs[block.pair]++;

    // Rows 0, 206 and 207 once each in twelve blocks, random rows otherwise
    case (index % PAIR_BLOCKS)
      1: block.row = 0;
      6: block.row = int'(BUILD.rows) - 2;
      11: block.row = int'(BUILD.rows) - 1;
      default: block.row = $urandom_range(int'(BUILD.rows) - 3, 1);
    endcase
    if (forced_row >= 0) block.row = forced_row;

    // Draw offsets until both faults fit in the row
    tries = 0;
    do begin
      for (int fault = 0; fault < 2; fault++) begin
        block.offsets[fault] = forced_offsets[fault] >= 0 ? forced_offsets[fault] : draw_offset(block.kinds[fault]);
      end
      tries++;
    end while (!offsets_fit(block.kinds, block.offsets) && tries < PAIR_MAX_TRIES);
    tb_check(offsets_fit(block.kinds, block.offsets), "both faults of the pair fit in the row");

    // Apply the later fault first, and an insertion after a fault on the same byte, so the indices hold
    order[0] = 0;
    order[1] = 1;
    if (block.offsets[1] * 2 + (block.kinds[1] == PAIR_INSERTED_BYTE ? 0 : 1) >
        block.offsets[0] * 2 + (block.kinds[0] == PAIR_INSERTED_BYTE ? 0 : 1)) begin
      order[0] = 1;
      order[1] = 0;
    end
    foreach (order[step]) apply_pair_fault(block.id, block.kinds[order[step]], block.row, block.offsets[order[step]]);
    block.beats = tb_block_beats(block.id);
    block.text = $sformatf("pair %0d, %s in row %0d: %s, %s", block.pair, pair_name(block.pair), block.row,
                           pair_fault_text(block.kinds[0], block.row, block.offsets[0]),
                           pair_fault_text(block.kinds[1], block.row, block.offsets[1]));
    frame_pair_block(block);
    pair_blocks.push_back(block);
    $display("[case] block %0d: stream %0d, %s, %s, %s", index, block.stream, mode_text(block.raw),
             block.text, marks_near(block.id, block.row));
    $display("[case] block %0d: model loses rows %s, receives %0d, misplaces %s", index, row_list(block.model_lost),
             tb_place_rows_received(), placement_text(block.misplaced, block.sources));
    if (block.misplaced != '0) pair_misplaced_blocks++;
  end

  // Commit each mode change while the block before is open, so it applies from its tlast
  default_config(TRAFFIC_STREAMS, PAIR_PASSES);
  if (raw[0]) begin
    tb_cfg_raw(1);
    commit_config();
  end
  started = demod.blocks_started;
  fork
    for (int index = 0; index < blocks; index++) send(pair_blocks[index].id, pair_blocks[index].stream, gaps[index]);
    for (int index = 1; index < blocks; index++) begin
      if (raw[index] != raw[index-1]) begin
        wait (demod.blocks_started >= started + index);
        idle(1_000);
        tb_check(demod.blocks_started == started + index && demod.in_block,
                 "mode written while the block before is open");
        tb_cfg_raw(raw[index]);
        commit_config(1'b0, 20_000);
        $display("[test] %s from block %0d on, in effect at %0d", {mode_text(raw[index]), " mode"}, index,
                 commit_effect);
      end
    end
  join
  wait_records(longint'(latency_of(PAIR_PASSES)) + 4 * BLOCK_PERIOD);

  // Check every block against the model's placement
  $display("[result] blocks in %0d, records %0d, drop records %0d, responses %0d", tb_blocks_in(), tb_records(),
           tb_drops(), memory.responses_returned);
  tb_check(tb_blocks_in() == blocks, "every block arrived");
  tb_check(tb_records() == blocks, "every block left a checked record");
  tb_check(tb_drops() == 0, "no drop record");
  foreach (pair_blocks[index]) check_pair_block(index);

  // Pairs that ran in this seed
  missing_pairs = "";
  foreach (pair_runs[pair]) begin
    if (pair_runs[pair] > 0) $display("[result] pair %0d, %s: %0d blocks", pair, pair_name(pair), pair_runs[pair]);
    else if (missing_pairs == "") missing_pairs = $sformatf("%0d", pair);
    else missing_pairs = {missing_pairs, $sformatf(" %0d", pair)};
  end
  if (missing_pairs != "") $display("[result] pairs left to the other seed: %s", missing_pairs);
  $display("[result] %0d blocks, %0d placed apart from the model, %0d misplaced by the model", blocks,
           pair_mismatches, pair_misplaced_blocks);
  $display("[result] %0d raw blocks with bitmaps apart from the model only at the hand-off", pair_handoff_blocks);
  check_producers(TRAFFIC_STREAMS);
  check_counters();
  check_statistics(TRAFFIC_STREAMS);
endtask

task automatic run_framing_pairs_test(input string test, output bit found);
  found = 1'b1;
  case (test)
    "random_double_framing_faults": test_random_double_framing_faults();
    default: found = 1'b0;
  endcase
endtask

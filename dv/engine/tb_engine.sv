// Decode engine testbench

`ifndef DND_TB_LANES
`define DND_TB_LANES 8
`endif

module tb_engine;
  import dnd_pkg::*;

  parameter int unsigned CHIEN_LANES = `DND_TB_LANES;

  function automatic build_t with_lanes(build_t base, int unsigned lanes);
    build_t build = base;
    build.chien_lanes = lanes;
    return build;
  endfunction

  localparam build_t BUILD = with_lanes(BUILD_DEFAULT, CHIEN_LANES);
  localparam int unsigned ROW_N = BUILD.cols;
  localparam int unsigned COL_N = BUILD.rows;
  localparam int unsigned ROW_PARITY = BUILD.row_parity;
  localparam int unsigned COL_PARITY = BUILD.col_parity;

  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam longint unsigned RESULT_TIMEOUT = 50_000;
  localparam int unsigned MIXED_JOBS = 3000;

  // Case shapes and expected fields of the C side
  localparam int SHAPE_ANYWHERE = 0;
  localparam int SHAPE_PARITY = 1;
  localparam int SHAPE_SHORTENED = 2;
  localparam int SHAPE_CLEAN = 3;

  localparam int FIELD_ACCEPT = 0;
  localparam int FIELD_ERRORS = 1;
  localparam int FIELD_ERASURES = 2;
  localparam int FIELD_FIXES = 3;
  localparam int FIELD_REG_LENGTH = 4;
  localparam int FIELD_MODEL_OK = 5;
  localparam int FIELD_DEPTH = 6;

  import "DPI-C" function void dnd_engine_seed(input int seed);
  import "DPI-C" function int dnd_engine_random(input int bound);
  import "DPI-C" function void dnd_engine_depth(input int depth);
  import "DPI-C" function int dnd_engine_case(
    input int n,
    input int parity,
    input int errors,
    input int erasures,
    input int shape
  );
  import "DPI-C" function void dnd_engine_cut(input int cut);
  import "DPI-C" function int dnd_engine_syndrome(input int lane);
  import "DPI-C" function int dnd_engine_erasure(input int lane);
  import "DPI-C" function int dnd_engine_expected(input int field);
  import "DPI-C" function int dnd_engine_fix_pos(input int lane);
  import "DPI-C" function int dnd_engine_fix_value(input int lane);

  typedef struct {
    result_t         expected;
    job_t            job;
    string           name;
    string           note;
    longint unsigned offered;
    longint unsigned accepted;
  } pending_t;

  typedef enum int {
    TIMING_FIRST_ROW,
    TIMING_LATER_ROW,
    TIMING_LATER_COL
  } timing_e;

  logic            clk;
  logic            rst_n;
  logic            first_job_valid;
  logic            first_job_ready;
  job_t            first_job;
  logic            first_result_valid;
  result_t         first_result;
  logic            job_valid;
  logic            job_ready;
  job_t            job;
  logic            result_valid;
  logic            result_ready;
  result_t         result;

  longint unsigned cycle;
  int unsigned     passed;
  int unsigned     failed;
  int unsigned     next_index;
  bit              checking;
  pending_t        first_queue[$];
  pending_t        later_queue[$];

  // Measured timing per kind, -1 until seen
  int              latency[3];
  int              spacing[3];
  int              first_offer_worst;
  longint unsigned result_times[$];

  dnd_engine #(
    .BUILD(BUILD),
    .job_t(job_t),
    .result_t(result_t)
  ) dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .first_job_valid_i(first_job_valid),
    .first_job_ready_o(first_job_ready),
    .first_job_i(first_job),
    .first_result_valid_o(first_result_valid),
    .first_result_o(first_result),
    .job_valid_i(job_valid),
    .job_ready_o(job_ready),
    .job_i(job),
    .result_valid_o(result_valid),
    .result_ready_i(result_ready),
    .result_o(result)
  );

  initial clk = 1'b0;
  always #2 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // Count checks

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL [%0d]: %s", cycle, message);
    end
  endfunction

  function automatic int code_length(cw_kind_e kind);
    return kind == CW_ROW ? ROW_N : COL_N;
  endfunction

  function automatic int code_parity(cw_kind_e kind);
    return kind == CW_ROW ? ROW_PARITY : COL_PARITY;
  endfunction

  function automatic string describe_job(job_t word);
    string text;
    string kind_name;
    if (word.kind == CW_ROW) kind_name = "row";
    else kind_name = "column";
    text = $sformatf("%s index %0d first_pass %0b force_fail %0b cut %0b key %0b/%0d f=%0d",
                     kind_name, word.index, word.first_pass, word.force_fail, word.cut,
                     word.key.lost, word.key.score, word.erasure_count);
    text = {text, "\n    syndromes"};
    for (int lane = 0; lane < code_parity(word.kind); lane++)
      text = {text, $sformatf(" %02h", word.syndrome[lane])};
    if (word.erasure_count != 0) begin
      text = {text, "\n    erasures"};
      for (int lane = 0; lane < word.erasure_count; lane++)
        text = {text, $sformatf(" %0d", word.erasure_pos[lane])};
    end
    return text;
  endfunction

  function automatic string describe_result(result_t word);
    string text;
    text = $sformatf("accept %0b key %0b/%0d e=%0d f=%0d fixes %0d:", word.accept, word.key.lost,
                     word.key.score, word.error_count, word.erasure_count, word.fix_count);
    for (int lane = 0; lane < MAX_PARITY; lane++)
      if (lane < word.fix_count || word.fix_pos[lane] != 0 || word.fix_value[lane] != 0)
        text = {text, $sformatf(" %0d:%02h", word.fix_pos[lane], word.fix_value[lane])};
    return text;
  endfunction

  // Compare fixes up to the count, and all sixteen lanes of a refused word
  function automatic bit same_result(result_t got, result_t want);
    bit same;
    same = got.kind == want.kind && got.first_pass == want.first_pass &&
        got.force_fail == want.force_fail && got.key == want.key && got.index == want.index &&
        got.accept == want.accept && got.error_count == want.error_count &&
        got.erasure_count == want.erasure_count && got.fix_count == want.fix_count;
    for (int lane = 0; lane < MAX_PARITY; lane++) begin
      if (lane < want.fix_count || !want.accept) begin
        same &= got.fix_pos[lane] == want.fix_pos[lane];
        same &= got.fix_value[lane] == want.fix_value[lane];
      end
    end
    return same;
  endfunction

  function automatic void note_timing(timing_e slot, int value, bit is_spacing);
    string names[3] = '{"pass-1 row", "later row", "later column"};
    int known = is_spacing ? spacing[slot] : latency[slot];
    if (known < 0) begin
      if (is_spacing) spacing[slot] = value;
      else latency[slot] = value;
    end else begin
      check(value == known, $sformatf("%s %s %0d, earlier %0d", names[slot],
                                      is_spacing ? "spacing" : "latency", value, known));
    end
  endfunction

  // Build jobs from the C codec

  function automatic pending_t make_cut_job(cw_kind_e kind, bit first_pass, bit force_fail,
                                            bit cut, int errors, int erasures, int shape);
    pending_t item;
    if (dnd_engine_case(code_length(kind), code_parity(kind), errors, erasures, shape) != 0)
      $fatal(1, "case refused: e=%0d f=%0d shape %0d", errors, erasures, shape);
    check(dnd_engine_expected(FIELD_MODEL_OK) != 0,
          $sformatf("codec missed its own injected damage: e=%0d f=%0d shape %0d", errors,
                    erasures, shape));
    dnd_engine_cut(int'(cut));

    item.job = '0;
    item.job.kind = kind;
    item.job.first_pass = first_pass;
    item.job.force_fail = force_fail;
    item.job.cut = cut;
    item.job.key.lost = force_fail;
    // Give each job its own key, a fixed mix of its index
    item.job.key.score = SCORE_W'(next_index * 1103 + 611);
    item.job.index = INDEX_W'(next_index);
    item.job.erasure_count = COUNT_W'(erasures);
    for (int lane = 0; lane < MAX_PARITY; lane++) begin
      item.job.erasure_pos[lane] = INDEX_W'(dnd_engine_erasure(lane));
      item.job.syndrome[lane] = SYM_W'(dnd_engine_syndrome(lane));
    end
    next_index++;

    item.note = $sformatf("codec Lr %0d%s", dnd_engine_expected(FIELD_REG_LENGTH),
                          cut ? ", cut list" : "");
    if (shape == SHAPE_SHORTENED)
      item.note = {item.note, $sformatf(", shortened root at -%0d", dnd_engine_expected(FIELD_DEPTH))};

    item.expected = '0;
    item.expected.kind = kind;
    item.expected.first_pass = first_pass;
    item.expected.force_fail = force_fail;
    item.expected.key = item.job.key;
    item.expected.index = item.job.index;
    item.expected.erasure_count = COUNT_W'(dnd_engine_expected(FIELD_ERASURES));
    if (!force_fail && dnd_engine_expected(FIELD_ACCEPT) != 0) begin
      item.expected.accept = 1'b1;
      item.expected.error_count = COUNT_W'(dnd_engine_expected(FIELD_ERRORS));
      item.expected.fix_count = COUNT_W'(dnd_engine_expected(FIELD_FIXES));
      for (int lane = 0; lane < MAX_PARITY; lane++) begin
        item.expected.fix_pos[lane] = INDEX_W'(dnd_engine_fix_pos(lane));
        item.expected.fix_value[lane] = SYM_W'(dnd_engine_fix_value(lane));
      end
    end
    return item;
  endfunction

  function automatic pending_t make_job(cw_kind_e kind, bit first_pass, bit force_fail,
                                        int errors, int erasures, int shape);
    return make_cut_job(kind, first_pass, force_fail, 1'b0, errors, erasures, shape);
  endfunction

  // Draw damage on both sides of capacity, a third of the words with a cut list
  function automatic pending_t random_job(cw_kind_e kind, bit first_pass);
    int parity = code_parity(kind);
    bit cut = dnd_engine_random(3) == 0;
    int erasures = dnd_engine_random(cut ? parity - 1 : parity + 1);
    int errors = dnd_engine_random((parity - erasures) / 2 + 3);
    int draw = dnd_engine_random(20);
    if (draw == 0) return make_cut_job(kind, first_pass, 1'b0, cut, 0, erasures, SHAPE_CLEAN);
    if (draw == 1)
      return make_cut_job(kind, first_pass, 1'b0, cut,
                          1 + dnd_engine_random((parity - erasures) / 2 + 1), erasures,
                          SHAPE_SHORTENED);
    if (draw == 2 && errors + erasures <= parity)
      return make_cut_job(kind, first_pass, 1'b0, cut, errors, erasures, SHAPE_PARITY);

    // Lost rows are never cut
    if (draw == 3 && !first_pass && !cut)
      return make_cut_job(kind, first_pass, 1'b1, 1'b0, errors, erasures, SHAPE_ANYWHERE);
    return make_cut_job(kind, first_pass, 1'b0, cut, errors, erasures, SHAPE_ANYWHERE);
  endfunction

  // Drive inputs at the falling edge. A job can then follow a handshake with no gap, and no
  // nonblocking drives of one signal meet in a time step.

  task automatic send(pending_t item, string name);
    item.name = name;
    item.offered = cycle;
    if (item.job.first_pass) begin
      first_job_valid = 1'b1;
      first_job = item.job;
      do @(posedge clk); while (!first_job_ready);
      item.accepted = cycle;
      first_queue.push_back(item);
      @(negedge clk);
      first_job_valid = 1'b0;
    end else begin
      job_valid = 1'b1;
      job = item.job;
      do @(posedge clk); while (!job_ready);
      item.accepted = cycle;
      later_queue.push_back(item);
      @(negedge clk);
      job_valid = 1'b0;
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic drain(int quiet_cycles);
    while (first_queue.size() != 0 || later_queue.size() != 0) @(negedge clk);
    idle(quiet_cycles);
  endtask

  // Time one job in an empty engine
  task automatic isolated(pending_t item);
    send(item, "isolated");
    drain(8);
  endtask

  // Check results

  function automatic void take_first_result();
    pending_t item;
    int taken;
    int offered;
    if (first_queue.size() == 0) begin
      check(1'b0, {"unexpected pass-1 result: ", describe_result(first_result)});
      return;
    end
    item = first_queue.pop_front();
    taken = int'(cycle - item.accepted);
    offered = int'(cycle - item.offered);
    check(same_result(first_result, item.expected),
          $sformatf("%s: %s (%s)\n    expected %s\n    got      %s", item.name,
                    describe_job(item.job), item.note, describe_result(item.expected),
                    describe_result(first_result)));
    if (offered > first_offer_worst) first_offer_worst = offered;
    result_times.push_back(cycle);
    if (item.name == "isolated") note_timing(TIMING_FIRST_ROW, taken, 1'b0);
  endfunction

  function automatic void take_later_result();
    pending_t item;
    int taken;
    if (later_queue.size() == 0) begin
      check(1'b0, {"unexpected result: ", describe_result(result)});
      return;
    end
    item = later_queue.pop_front();
    taken = int'(cycle - item.accepted);
    check(same_result(result, item.expected),
          $sformatf("%s: %s (%s)\n    expected %s\n    got      %s", item.name,
                    describe_job(item.job), item.note, describe_result(item.expected),
                    describe_result(result)));
    result_times.push_back(cycle);
    if (item.name == "isolated")
      note_timing(item.job.kind == CW_ROW ? TIMING_LATER_ROW : TIMING_LATER_COL, taken, 1'b0);
  endfunction

  always @(posedge clk) begin
    if (rst_n && checking) begin
      if (first_result_valid) take_first_result();
      if (result_valid && result_ready) take_later_result();
      if (first_queue.size() != 0 && cycle - first_queue[0].accepted > RESULT_TIMEOUT)
        $fatal(1, "pass-1 result missing for %s", describe_job(first_queue[0].job));
      if (later_queue.size() != 0 && cycle - later_queue[0].accepted > RESULT_TIMEOUT)
        $fatal(1, "result missing for %s", describe_job(later_queue[0].job));
    end
  end

  // Reset with random inputs

  task automatic reset_phase(int cycles);
    checking = 1'b0;
    rst_n = 1'b0;
    for (int step = 0; step < cycles; step++) begin
      first_job_valid = dnd_engine_random(2) != 0;
      job_valid = dnd_engine_random(2) != 0;
      result_ready = dnd_engine_random(2) != 0;
      @(posedge clk);
      check(!first_job_ready && !job_ready, "a ready output is high in reset");
      check(!first_result_valid && !result_valid, "a result is valid in reset");
      @(negedge clk);
    end
    first_job_valid = 1'b0;
    job_valid = 1'b0;
    result_ready = 1'b1;
    first_queue.delete();
    later_queue.delete();
    rst_n = 1'b1;
    checking = 1'b1;
  endtask

  // Run the directed words of one kind
  task automatic directed_phase(cw_kind_e kind, bit first_pass);
    int parity = code_parity(kind);
    int t = parity / 2;

    // Send clean and erasure-only words
    isolated(make_job(kind, first_pass, 0, 0, 0, SHAPE_CLEAN));
    isolated(make_job(kind, first_pass, 0, 0, t, SHAPE_CLEAN));
    isolated(make_job(kind, first_pass, 0, 0, parity, SHAPE_CLEAN));

    // Fill capacity exactly, then go one symbol past it
    isolated(make_job(kind, first_pass, 0, 0, parity, SHAPE_ANYWHERE));
    isolated(make_job(kind, first_pass, 0, t, 0, SHAPE_ANYWHERE));
    isolated(make_job(kind, first_pass, 0, t / 2, parity - 2 * (t / 2), SHAPE_ANYWHERE));
    isolated(make_job(kind, first_pass, 0, 1, parity - 2, SHAPE_ANYWHERE));
    isolated(make_job(kind, first_pass, 0, 1, parity - 1, SHAPE_ANYWHERE));
    isolated(make_job(kind, first_pass, 0, t + 1, 0, SHAPE_ANYWHERE));
    isolated(make_job(kind, first_pass, 0, t, 1, SHAPE_ANYWHERE));
    isolated(make_job(kind, first_pass, 0, 1, parity, SHAPE_ANYWHERE));
    isolated(make_job(kind, first_pass, 0, parity + 1, 0, SHAPE_ANYWHERE));
    for (int f = 0; f <= parity; f += 3)
      isolated(make_job(kind, first_pass, 0, (parity - f) / 2 + 1, f, SHAPE_ANYWHERE));

    // Damage only the parity bytes
    isolated(make_job(kind, first_pass, 0, t, 0, SHAPE_PARITY));
    isolated(make_job(kind, first_pass, 0, 2, parity - 4, SHAPE_PARITY));
    isolated(make_job(kind, first_pass, 0, 0, parity, SHAPE_PARITY));

    // Put a root in the shortened region, alone and with real damage
    dnd_engine_depth(1);
    isolated(make_job(kind, first_pass, 0, 1, 0, SHAPE_SHORTENED));
    dnd_engine_depth(255 - code_length(kind));
    isolated(make_job(kind, first_pass, 0, 1, 0, SHAPE_SHORTENED));
    dnd_engine_depth(255 - code_length(kind));
    isolated(make_job(kind, first_pass, 0, t, 0, SHAPE_SHORTENED));
    isolated(make_job(kind, first_pass, 0, t, 0, SHAPE_SHORTENED));
    isolated(make_job(kind, first_pass, 0, 2, parity - 4, SHAPE_SHORTENED));
    isolated(make_job(kind, first_pass, 0, 1, parity - 2, SHAPE_SHORTENED));

    // Force failures outside pass 1
    if (!first_pass) begin
      isolated(make_job(kind, first_pass, 1, 2, 2, SHAPE_ANYWHERE));
      isolated(make_job(kind, first_pass, 1, 0, 0, SHAPE_CLEAN));
      isolated(make_job(kind, first_pass, 1, 0, parity, SHAPE_CLEAN));
    end

    // Keep two parity symbols free in cut words
    isolated(make_cut_job(kind, first_pass, 0, 1, 0, 0, SHAPE_CLEAN));
    isolated(make_cut_job(kind, first_pass, 0, 1, 0, parity - 2, SHAPE_ANYWHERE));
    isolated(make_cut_job(kind, first_pass, 0, 1, 1, parity - 4, SHAPE_ANYWHERE));
    isolated(make_cut_job(kind, first_pass, 0, 1, 1, parity - 3, SHAPE_ANYWHERE));
    isolated(make_cut_job(kind, first_pass, 0, 1, 1, parity - 2, SHAPE_ANYWHERE));
    isolated(make_cut_job(kind, first_pass, 0, 1, t - 1, 0, SHAPE_ANYWHERE));
    isolated(make_cut_job(kind, first_pass, 0, 1, t, 0, SHAPE_ANYWHERE));
    isolated(make_cut_job(kind, first_pass, 0, 1, t - 1, 1, SHAPE_ANYWHERE));
    isolated(make_cut_job(kind, first_pass, 0, 1, 2, parity - 6, SHAPE_PARITY));
    isolated(make_cut_job(kind, first_pass, 0, 1, 2, parity - 5, SHAPE_PARITY));

    // Draw random damage, one word at a time
    repeat (40) isolated(random_job(kind, first_pass));
  endtask

  // Send back-to-back jobs of one kind and check the spacing of results and issue
  task automatic throughput_phase(cw_kind_e kind, bit first_pass, timing_e slot, int count);
    longint unsigned accepted[$];
    int gap;
    result_times.delete();
    repeat (count) begin
      send(random_job(kind, first_pass), "back-to-back");
      accepted.push_back(cycle);
    end
    drain(8);

    gap = int'(result_times[1] - result_times[0]);
    for (int step = 2; step < result_times.size(); step++)
      check(int'(result_times[step] - result_times[step-1]) == gap,
            $sformatf("result spacing %0d after %0d", result_times[step] - result_times[step-1],
                      gap));
    for (int step = count / 2; step < count; step++)
      check(int'(accepted[step] - accepted[step-1]) == gap,
            $sformatf("issue spacing %0d, results every %0d", accepted[step] - accepted[step-1],
                      gap));
    note_timing(slot, gap, 1'b1);
  endtask

  // Mix pass-1 rows at line rate into later-pass jobs under backpressure
  task automatic mixed_phase(int jobs, int ready_percent);
    bit done = 1'b0;
    fork
      begin
        repeat (jobs) begin
          send(random_job(dnd_engine_random(2) != 0 ? CW_COL : CW_ROW, 1'b0), "mixed");
          idle(dnd_engine_random(4) == 0 ? dnd_engine_random(20) : 0);
        end
        done = 1'b1;
      end
      begin
        while (!done) begin
          idle(ROW_N + dnd_engine_random(ROW_N));
          if (!done) send(random_job(CW_ROW, 1'b1), "mixed");
        end
      end
      begin
        while (!done) begin
          result_ready = dnd_engine_random(100) < ready_percent;
          @(negedge clk);
        end
        result_ready = 1'b1;
      end
    join
    drain(8);
  endtask

  // Reset with jobs in flight, then send from the first cycle after reset
  task automatic reset_under_traffic();
    fork
      begin
        for (int count = 0; count < 12; count++)
          send(random_job((count % 2) != 0 ? CW_COL : CW_ROW, 1'b0), "before reset");
      end
      begin
        idle(80);
      end
    join_any
    disable fork;
    reset_phase(5);
    send(random_job(CW_ROW, 1'b1), "after reset");
    send(random_job(CW_COL, 1'b0), "after reset");
    drain(40);
  endtask

  initial begin
    int seed;
    int bound;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    dnd_engine_seed(seed);
    $display("engine testbench: P = %0d, seed %0d", CHIEN_LANES, seed);

    latency = '{-1, -1, -1};
    spacing = '{-1, -1, -1};
    first_offer_worst = 0;
    passed = 0;
    failed = 0;
    next_index = 0;
    cycle = 0;
    checking = 1'b0;
    first_job = '0;
    job = '0;

    // Pull reset before the first edge, whatever state the simulator starts from
    rst_n = 1'b1;
    #1 rst_n = 1'b0;

    $display("reset with random inputs");
    reset_phase(10);
    idle(4);

    $display("directed rows, later pass");
    directed_phase(CW_ROW, 1'b0);
    $display("directed columns, later pass");
    directed_phase(CW_COL, 1'b0);
    $display("directed rows, pass 1");
    directed_phase(CW_ROW, 1'b1);
    $display("  latency: pass-1 row %0d, later row %0d, later column %0d", latency[0],
             latency[1], latency[2]);

    $display("back-to-back jobs");
    throughput_phase(CW_ROW, 1'b0, TIMING_LATER_ROW, 40);
    throughput_phase(CW_COL, 1'b0, TIMING_LATER_COL, 40);
    throughput_phase(CW_ROW, 1'b1, TIMING_FIRST_ROW, 40);
    $display("  spacing: pass-1 row %0d, later row %0d, later column %0d", spacing[0], spacing[1],
             spacing[2]);

    $display("mixed traffic, result_ready 100%%");
    first_offer_worst = 0;
    mixed_phase(MIXED_JOBS / 3, 100);
    $display("mixed traffic, result_ready 50%%");
    mixed_phase(MIXED_JOBS / 3, 50);
    $display("mixed traffic, result_ready 10%%");
    mixed_phase(MIXED_JOBS / 3, 10);

    // Bound the pass-1 wait by one codeword in each of the two stages
    bound = latency[TIMING_FIRST_ROW] + 2 * (spacing[TIMING_LATER_ROW] > spacing[TIMING_LATER_COL] ?
        spacing[TIMING_LATER_ROW] : spacing[TIMING_LATER_COL]);
    $display("  worst pass-1 latency under contention %0d, bound %0d", first_offer_worst, bound);
    check(first_offer_worst <= bound,
          $sformatf("pass-1 latency %0d over %0d", first_offer_worst, bound));

    $display("reset under traffic");
    reset_under_traffic();

    $display("P = %0d: latency %0d/%0d/%0d, spacing %0d/%0d/%0d (pass-1 row/row/column)",
             CHIEN_LANES, latency[0], latency[1], latency[2], spacing[0], spacing[1], spacing[2]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "engine testbench failed");
    $finish;
  end

  // Check the result ports

  property result_held;
    @(posedge clk) disable iff (!rst_n) result_valid && !result_ready |=>
        result_valid && $stable(result);
  endproperty

  property within_radius(logic valid, result_t word);
    @(posedge clk) disable iff (!rst_n)
        valid && word.accept |-> 2 * int'(word.error_count) + int'(word.erasure_count) <=
        int'(word.kind == CW_ROW ? ROW_PARITY : COL_PARITY);
  endproperty

  assert property (result_held)
  else $error("result changed while stalled");

  assert property (within_radius(first_result_valid, first_result))
  else $error("pass-1 word accepted past 2e + f");

  assert property (within_radius(result_valid, result))
  else $error("word accepted past 2e + f");

  assert property (@(posedge clk) disable iff (!rst_n)
      first_result_valid |-> first_result.first_pass && first_result.kind == CW_ROW)
  else $error("pass-1 port returned another kind of word");

  assert property (@(posedge clk) !rst_n |-> !first_job_ready && !job_ready)
  else $error("ready in reset");

endmodule

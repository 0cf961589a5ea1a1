// Two decode engines, included in the top-level testbench

/* verilator coverage_off */

function automatic bit record_dropped(input int id, input int reason);
  longint flags;
  flags = tb_block_record(id, RECORD_FLAGS);
  return flags >= 0 && flags[0] && int'(flags[3:1]) == reason;
endfunction

function automatic bit record_decoded(input int id);
  longint flags;
  flags = tb_block_record(id, RECORD_FLAGS);
  return flags >= 0 && !flags[0];
endfunction

function automatic string busy_name(input int busy);
  case (busy)
    BUSY_HANDOFF: return "the last kept block's hand-off is still to come";
    BUSY_ENGINES: return "neither engine is free";
    BUSY_RESERVE: return "an engine is free, but the other one is not free soon";
    default: return "kept";
  endcase
endfunction

// Outcome of a block in the model, relative to a reference tlast
function automatic string model_text(input int id, input longint base);
  string text;
  if (tb_block_model(id, MODEL_ENGINE) >= 0) begin
    text = $sformatf("engine %0d, decode-complete at %0d", tb_block_model(id, MODEL_ENGINE),
                     tb_block_cycle(id, CYCLE_READY) - base);
  end else if (tb_block_model(id, MODEL_DROP_REASON) == int'(DROP_ENGINE_BUSY)) begin
    text = $sformatf("dropped for ENGINE_BUSY (%s), ready at %0d", busy_name(tb_block_model(id, MODEL_BUSY)),
                     tb_block_cycle(id, CYCLE_READY) - base);
  end else if (tb_block_model(id, MODEL_DROP_REASON) == int'(DROP_NO_BANK)) begin
    text = "dropped for NO_BANK";
  end else begin
    text = $sformatf("outcome %0d, drop reason %0d", tb_block_model(id, MODEL_OUTCOME),
                     tb_block_model(id, MODEL_DROP_REASON));
  end
  return text;
endfunction

task automatic show_block(input string name, input int id, input longint base);
  $display("[case] %s (block %0d): first beat %0d, tlast %0d, bank %0d, %s", name, id,
           tb_block_cycle(id, CYCLE_ARRIVAL) - base, tb_block_cycle(id, CYCLE_TLAST) - base,
           tb_block_model(id, MODEL_BANK), model_text(id, base));
endtask

// Blocks queued at once, each after a given number of idle cycles, so that every first beat and tlast falls
// in a cycle planned ahead. Each header is presented in the first-beat cycle of its own block.
int plan_ids[$];
int plan_streams[$];
int plan_gaps[$];
longint plan_arrival[$];
longint plan_tlast[$];
bit plan_ready = 1'b0;

task automatic plan_clear();
  plan_ids.delete();
  plan_streams.delete();
  plan_gaps.delete();
  plan_arrival.delete();
  plan_tlast.delete();
  plan_ready = 1'b0;
endtask

task automatic plan_add(input int id, input int stream, input int gap);
  tb_check(gap >= 0, "a planned block follows the one before it");
  plan_ids.push_back(id);
  plan_streams.push_back(stream);
  plan_gaps.push_back(gap < 0 ? 0 : gap);
endtask

// Idle cycles that end a block of the given beats in cycle tlast, after a block that ends in cycle previous
function automatic int gap_to(input longint previous, input longint tlast, input int beats);
  return int'(tlast - previous) - beats;
endfunction

task automatic plan_send();
  longint cycle;
  int sent;
  idle(64);
  demod.send_header(header_for(plan_streams[0], plan_ids[0]));
  idle(4);
  sent = demod.blocks_sent;

  // Plan the cycles
  @(negedge clk);
  cycle = now + 1;
  foreach (plan_ids[index]) begin
    if (index > 0) cycle += longint'(plan_gaps[index]);
    plan_arrival.push_back(cycle);
    cycle += longint'(tb_block_beats(plan_ids[index]));
    plan_tlast.push_back(cycle - 1);
  end
  foreach (plan_ids[index]) demod.queue_block(plan_ids[index], 0, index > 0 ? plan_gaps[index] : 0);
  plan_ready = 1'b1;
  $display("[test] %0d blocks planned from cycle %0d to %0d", plan_ids.size(), plan_arrival[0],
           plan_tlast[plan_tlast.size()-1]);

  // Present the headers
  for (int index = 1; index < plan_ids.size(); index++) begin
    wait_until(plan_arrival[index] - 1);
    demod.hold_header(header_for(plan_streams[index], plan_ids[index]));
  end
  wait (demod.blocks_sent == sent + plan_ids.size());
  @(negedge clk);
  tb_check(demod.last_tlast == plan_tlast[plan_tlast.size()-1], "the planned blocks took the cycles planned for them");
  foreach (plan_ids[index]) begin
    tb_check(tb_block_cycle(plan_ids[index], CYCLE_ARRIVAL) == plan_arrival[index] &&
             tb_block_cycle(plan_ids[index], CYCLE_TLAST) == plan_tlast[index],
             "a planned block started and ended in its planned cycles");
  end
endtask

// Make the next kept block prefer the given engine, with a short one-pass block on the other one
task automatic steer_engine(input int engine);
  int passes;
  int id;
  if (tb_engine_preferred() == engine) return;
  passes = tb_cfg_passes_active();
  tb_cfg_passes(1);
  commit_config();
  id = tb_block_new();
  tb_block_truncate(id, 300);
  send(id, 0, 64);
  wait_records(longint'(latency_of(1)) + 20_000);
  $display("[test] block %0d takes engine %0d, so the next block prefers engine %0d", id,
           tb_block_model(id, MODEL_ENGINE), engine);
  tb_check(tb_block_model(id, MODEL_ENGINE) == 1 - engine, "the block sent ahead takes the other engine");
  tb_cfg_passes(passes);
  commit_config();
endtask

// Commit a pass count while the given planned block is open, so that it applies from the block after it
task automatic commit_passes_in_block(input int index, input int passes);
  wait (plan_ready);
  wait_until(plan_arrival[index] + 1_000);
  tb_check(demod.in_block, "pass count written while the block before is open");
  tb_cfg_passes(passes);
  commit_config(1'b0, 40_000);
  $display("[test] %0d passes from the block after block %0d, in effect at %0d", passes, plan_ids[index],
           commit_effect);
endtask

// G1: a truncated block at twelve, eight and six passes

task automatic test_truncated_block_leaves_engine_for_full_blocks();
  int counts[3] = '{12, 8, 6};
  $display("[test] a truncated block between full blocks, with engine 1 idle");
  default_config(TRAFFIC_STREAMS, 1);
  foreach (counts[round]) begin
    int passes;
    int ids[4];
    string names[4] = '{"A, full length", "B, truncated", "C, full length", "D, full length"};
    longint base;
    bit keeps_b;
    string outcome;
    int no_bank;
    passes = counts[round];
    $display("[test] %0d passes", passes);
    tb_cfg_passes(passes);
    commit_config();
    steer_engine(0);
    no_bank = int'(tb_reg_expected(REG_COUNT_NO_BANK, 0, 0));

    foreach (ids[index]) begin
      ids[index] = tb_block_new();
      tb_block_errors(ids[index], scaled(200), 10);
    end
    tb_block_truncate(ids[1], scaled(1_000));
    plan_clear();
    foreach (ids[index]) plan_add(ids[index], index % TRAFFIC_STREAMS, 64);
    plan_send();
    wait_until(plan_tlast[3] + 2);

    // Outcomes against the engine rules
    base = plan_tlast[0];
    foreach (ids[index]) show_block(names[index], ids[index], base);
    keeps_b = longint'(latency_of(passes)) <= plan_tlast[1] - base + longint'(BLOCK_BYTES) + 1;
    if (keeps_b) outcome = "kept";
    else outcome = "dropped";
    $display("[case] A completes at %0d, B must leave engine 0 free by %0d, so B is %s", latency_of(passes),
             plan_tlast[1] - base + longint'(BLOCK_BYTES) + 1, outcome);
    tb_check(tb_block_model(ids[0], MODEL_ENGINE) == 0, "A takes engine 0");
    if (keeps_b) begin
      tb_check(tb_block_model(ids[1], MODEL_ENGINE) == 1, "B takes engine 1, as engine 0 is free soon");
      tb_check(tb_block_model(ids[2], MODEL_ENGINE) == 0 && tb_block_model(ids[3], MODEL_ENGINE) == 1,
               "C and D alternate from engine 0");
    end else begin
      tb_check(tb_block_model(ids[1], MODEL_DROP_REASON) == int'(DROP_ENGINE_BUSY) &&
               tb_block_model(ids[1], MODEL_BUSY) == BUSY_RESERVE,
               "B is dropped for ENGINE_BUSY because engine 0 is not free soon");
      tb_check(tb_block_model(ids[2], MODEL_ENGINE) == 1 && tb_block_model(ids[3], MODEL_ENGINE) == 0,
               "C takes engine 1 and D engine 0");
    end
    tb_check(int'(tb_reg_expected(REG_COUNT_NO_BANK, 0, 0)) == no_bank, "no block dropped for NO_BANK");

    // The design's records
    wait_records(longint'(latency_of(passes)) + 2 * BLOCK_PERIOD);
    if (!keeps_b) begin
      tb_check(record_dropped(ids[1], int'(DROP_ENGINE_BUSY)), "the design drops B for ENGINE_BUSY");
      tb_check(record_decoded(ids[2]) && record_decoded(ids[3]), "the design keeps C and D");
      if (record_dropped(ids[1], int'(DROP_ENGINE_BUSY)) && record_decoded(ids[2]) && record_decoded(ids[3])) begin
        note_case(CASE_RESERVE_DROP, $sformatf("B dropped at %0d passes with engine 1 idle, C and D kept", passes));
      end
    end else begin
      tb_check(record_decoded(ids[1]), "the design keeps B");
    end
    check_counters();
  end
  check_producers(TRAFFIC_STREAMS);
endtask

// G2: two decode-completes and a block dropped for ENGINE_BUSY reaching T + D0, all in one cycle

task automatic test_three_blocks_ready_in_one_cycle();
  int ids[5];
  string names[5] = '{"A, twelve passes", "B, four passes", "C, truncated", "D, four passes", "E, four passes"};
  longint base;
  longint ready;
  longint tlast_b;
  longint tlast_c;
  int handoff;
  int most;
  $display("[test] three blocks ready in one cycle");
  most = int'(max_passes(BUILD));
  handoff = tb_model_handoff();
  timed_commits = 1'b1;
  default_config(TRAFFIC_STREAMS, most);
  foreach (ids[index]) begin
    ids[index] = tb_block_new();
    tb_block_errors(ids[index], scaled(300), 10);
  end

  // B completes with A, and C ends so that T + D0 falls in that cycle. Cycles are counted from A's tlast.
  ready = longint'(latency_of(most));
  tlast_b = ready - longint'(latency_of(4));
  tlast_c = ready - longint'(handoff);
  if (tlast_c - tlast_b - 64 < longint'(BLOCK_BYTES)) tb_block_truncate(ids[2], int'(tlast_c - tlast_b) - 64);
  plan_clear();
  plan_add(ids[0], 0, 0);
  plan_add(ids[1], 1, gap_to(0, tlast_b, int'(BLOCK_BYTES)));
  plan_add(ids[2], 2, gap_to(tlast_b, tlast_c, tb_block_beats(ids[2])));

  // Start D once C has freed its bank, since A and B hold the two others up to the same cycle
  plan_add(ids[3], 3 % TRAFFIC_STREAMS, handoff + 64);
  plan_add(ids[4], 0, 64);
  fork
    plan_send();
    commit_passes_in_block(0, 4);
  join
  timed_commits = 1'b0;

  base = plan_tlast[0];
  foreach (ids[index]) show_block(names[index], ids[index], base);
  tb_check(plan_tlast[2] + longint'(handoff) == base + ready, "C reaches T + D0 in the cycle of A's decode-complete");
  tb_check(tb_block_cycle(ids[0], CYCLE_READY) == base + ready && tb_block_cycle(ids[1], CYCLE_READY) == base + ready
           && tb_block_cycle(ids[2], CYCLE_READY) == base + ready, "the model makes A, B and C ready in one cycle");
  tb_check(tb_block_model(ids[0], MODEL_ENGINE) >= 0 && tb_block_model(ids[1], MODEL_ENGINE) >= 0 &&
           tb_block_model(ids[0], MODEL_ENGINE) != tb_block_model(ids[1], MODEL_ENGINE),
           "A and B decode on the two engines");
  tb_check(tb_block_model(ids[2], MODEL_BUSY) == BUSY_ENGINES, "C is dropped for ENGINE_BUSY with both engines busy");
  tb_check(tb_block_model(ids[3], MODEL_ENGINE) >= 0 && tb_block_model(ids[4], MODEL_ENGINE) >= 0,
           "D and E are kept");

  // The design's records, in arrival order
  wait_records(longint'(latency_of(4)) + 3 * BLOCK_PERIOD);
  for (int index = 1; index < 5; index++) begin
    tb_check(tb_block_record(ids[index], RECORD_ORDER) > tb_block_record(ids[index-1], RECORD_ORDER) &&
             tb_block_record(ids[index-1], RECORD_ORDER) > 0, "records in arrival order");
  end
  $display("[case] design decode times: A %0d, B %0d, C dropped %0d",
           tb_block_record(ids[0], RECORD_DECODE_TIME) - base, tb_block_record(ids[1], RECORD_DECODE_TIME) - base,
           record_dropped(ids[2], int'(DROP_ENGINE_BUSY)));
  if (tb_block_record(ids[0], RECORD_DECODE_TIME) == tb_block_record(ids[1], RECORD_DECODE_TIME)) begin
    note_case(CASE_TWO_COMPLETES, "A and B completed in the same cycle");
    if (record_dropped(ids[2], int'(DROP_ENGINE_BUSY)) &&
        tb_block_record(ids[0], RECORD_DECODE_TIME) == plan_tlast[2] + longint'(handoff)) begin
      note_case(CASE_THREE_READY, "C reached T + D0 in that cycle, and its record and every later one landed");
    end
  end
  check_counters();
  check_producers(TRAFFIC_STREAMS);
endtask

// G3: commits of every value of the pass count field

task automatic test_commit_refuses_pass_counts_out_of_range();
  int most;
  int base;
  most = int'(max_passes(BUILD));
  base = 4;
  $display("[test] commits of pass counts 0 to 15, %0d passes the most in this build", most);
  default_config(1, base);
  for (int passes = 0; passes < 16; passes++) begin
    int id;
    int active;
    int value;
    bit refused;
    string name;
    string outcome;
    tb_cfg_passes(base);
    commit_config();
    tb_cfg_passes(passes);
    refused = passes == 0 || passes > most;
    active = refused ? base : passes;
    name = $sformatf("commit of %0d passes", passes);
    tb_check((tb_commit_expected() != 0) == refused, {"the model refuses exactly the counts out of range: ", name});
    if (refused) begin
      refused_commit(name);
      reg_read(REG_COMMIT_STATUS, 0, 0, value);
      tb_check(value[COMMIT_STATUS_PASSES], {name, ": COMMIT_STATUS.PASSES set"});
      if (passes > most && value[COMMIT_STATUS_PASSES]) begin
        note_case(CASE_PASSES_REFUSED, $sformatf("%0d passes refused, %0d kept", passes, base));
      end
    end else begin
      commit_config();
    end
    reg_read(REG_ACTIVE_CTRL, 0, 0, value);
    tb_check(value[7:4] == 4'(active), {name, ": ACTIVE_CTRL.PASSES"});
    reg_read(REG_LATENCY, 0, 0, value);
    if (value != latency_of(active)) $display("ERROR %s: LATENCY reads %0d, L is %0d", name, value, latency_of(active));
    tb_check(value == latency_of(active), {name, ": LATENCY reads L of the active count"});

    // A block runs the active count
    id = tb_block_new();
    tb_block_truncate(id, scaled(2_000));
    send(id, 0, 64);
    wait_records(longint'(latency_of(active)) + 20_000);
    if (refused) outcome = "refused";
    else outcome = "taken";
    $display("[case] %s %s: ACTIVE_CTRL.PASSES %0d, LATENCY %0d, record passes %0d, decode-complete %0d after tlast",
             name, outcome, active, value, tb_block_record(id, RECORD_PASSES),
             tb_block_record(id, RECORD_DECODE_TIME) - tb_block_cycle(id, CYCLE_TLAST));
    tb_check(tb_block_record(id, RECORD_PASSES) == longint'(active), {name, ": the record's pass count"});
    tb_check(tb_block_record(id, RECORD_DECODE_TIME) - tb_block_cycle(id, CYCLE_TLAST) == longint'(value),
             {name, ": decode-complete LATENCY cycles after tlast"});
  end
  check_counters();
endtask

// A decode-complete at T or T + 1 on the engine that the block does not prefer

task automatic test_block_takes_other_engine_completing_at_tlast();
  int offsets[5] = '{0, 1, 0, 1, 2};
  int first_engines[5] = '{0, 0, 1, 1, 0};
  int most;
  int fewer;
  $display("[test] a block whose tlast meets the decode-complete of the engine it does not prefer");
  most = int'(max_passes(BUILD));
  fewer = 2;
  default_config(TRAFFIC_STREAMS, most);
  foreach (offsets[round]) begin
    int ids[3];
    string names[3] = '{"X, the most passes", "Y, fewer passes", "Z, truncated"};
    longint base;
    longint complete;
    int preferred;
    tb_cfg_passes(most);
    commit_config();
    steer_engine(first_engines[round]);
    timed_commits = 1'b1;
    foreach (ids[index]) begin
      ids[index] = tb_block_new();
      tb_block_errors(ids[index], scaled(200), 10);
    end
    tb_block_truncate(ids[2], scaled(3_000));

    // Y completes at Z's tlast plus the offset, while X still holds the engine that Z prefers
    plan_clear();
    plan_add(ids[0], 0, 0);
    plan_add(ids[1], 1, 64);
    plan_add(ids[2], 2, gap_to(0, longint'(latency_of(fewer) - offsets[round]), tb_block_beats(ids[2])));
    fork
      plan_send();
      commit_passes_in_block(0, fewer);
    join
    timed_commits = 1'b0;

    base = plan_tlast[0];
    foreach (ids[index]) show_block(names[index], ids[index], base);
    complete = tb_block_cycle(ids[1], CYCLE_READY);
    preferred = tb_block_model(ids[0], MODEL_ENGINE);
    $display("[case] Y completes %0d cycles after Z's tlast, Z prefers engine %0d, which completes at %0d",
             complete - plan_tlast[2], preferred, tb_block_cycle(ids[0], CYCLE_READY) - base);
    tb_check(complete - plan_tlast[2] == longint'(offsets[round]), "Y completes at the planned offset from Z's tlast");
    tb_check(preferred == first_engines[round], "X takes the engine it was steered to");
    tb_check(tb_block_model(ids[1], MODEL_ENGINE) == 1 - preferred, "Y takes the other engine");
    tb_check(tb_block_cycle(ids[0], CYCLE_READY) > plan_tlast[2] + 1, "X's engine is busy at Z's tlast");
    if (offsets[round] <= 1) begin
      tb_check(tb_block_model(ids[2], MODEL_ENGINE) == 1 - preferred, "Z takes the engine of Y, which is free");
    end else begin
      tb_check(tb_block_model(ids[2], MODEL_BUSY) == BUSY_ENGINES, "Z is dropped, as neither engine is free");
    end

    wait_records(longint'(latency_of(most)) + 2 * BLOCK_PERIOD);
    if (offsets[round] <= 1) begin
      tb_check(record_decoded(ids[2]), "the design keeps Z");
      if (record_decoded(ids[2]) && tb_block_record(ids[1], RECORD_DECODE_TIME) - plan_tlast[2] == offsets[round]) begin
        note_case(CASE_OTHER_ENGINE_AT_TLAST, $sformatf("Z kept with Y's decode-complete at T + %0d", offsets[round]));
      end
    end else begin
      tb_check(record_dropped(ids[2], int'(DROP_ENGINE_BUSY)), "the design drops Z for ENGINE_BUSY");
    end
    check_counters();
  end
  check_producers(TRAFFIC_STREAMS);
endtask

// A decode-complete at T or T + 1 on the engine that the block prefers

task automatic test_block_takes_preferred_engine_completing_at_tlast();
  int offsets[5] = '{0, 1, 0, 1, 2};
  int first_engines[5] = '{0, 0, 1, 1, 0};
  int most;
  int fewer;
  $display("[test] a block whose tlast meets the decode-complete of the engine it prefers");
  most = int'(max_passes(BUILD));
  fewer = 8;
  default_config(TRAFFIC_STREAMS, most);
  foreach (offsets[round]) begin
    int ids[3];
    string names[3] = '{"X, the most passes", "Y, eight passes", "Z, truncated"};
    longint base;
    longint complete;
    longint other_complete;
    int preferred;
    tb_cfg_passes(most);
    commit_config();
    steer_engine(first_engines[round]);
    timed_commits = 1'b1;
    foreach (ids[index]) begin
      ids[index] = tb_block_new();
      tb_block_errors(ids[index], scaled(200), 10);
    end
    tb_block_truncate(ids[2], scaled(3_000));

    // X completes at Z's tlast plus the offset, while Y still decodes but completes within a block's beats
    plan_clear();
    plan_add(ids[0], 0, 0);
    plan_add(ids[1], 1, 64);
    plan_add(ids[2], 2, gap_to(longint'(BLOCK_PERIOD), longint'(latency_of(most) - offsets[round]),
                               tb_block_beats(ids[2])));
    fork
      plan_send();
      commit_passes_in_block(0, fewer);
    join
    timed_commits = 1'b0;

    base = plan_tlast[0];
    foreach (ids[index]) show_block(names[index], ids[index], base);
    complete = tb_block_cycle(ids[0], CYCLE_READY);
    other_complete = tb_block_cycle(ids[1], CYCLE_READY);
    preferred = tb_block_model(ids[0], MODEL_ENGINE);
    $display("[case] X completes %0d cycles after Z's tlast on engine %0d, which Z prefers, and Y at %0d", complete -
             plan_tlast[2], preferred, other_complete - base);
    tb_check(complete - plan_tlast[2] == longint'(offsets[round]), "X completes at the planned offset from Z's tlast");
    tb_check(preferred == first_engines[round], "X takes the engine it was steered to");
    tb_check(tb_block_model(ids[1], MODEL_ENGINE) == 1 - preferred, "Y takes the other engine");
    tb_check(other_complete > plan_tlast[2] + 1 && other_complete <= plan_tlast[2] + longint'(BLOCK_BYTES) + 1,
             "Y's engine is busy at Z's tlast and free soon");
    if (offsets[round] <= 1) begin
      tb_check(tb_block_model(ids[2], MODEL_ENGINE) == preferred, "Z takes the engine of X, which is free");
    end else begin
      tb_check(tb_block_model(ids[2], MODEL_BUSY) == BUSY_ENGINES, "Z is dropped, as neither engine is free");
    end

    wait_records(longint'(latency_of(fewer)) + 2 * BLOCK_PERIOD);
    if (offsets[round] <= 1) begin
      tb_check(record_decoded(ids[2]), "the design keeps Z");
      if (record_decoded(ids[2]) && tb_block_record(ids[0], RECORD_DECODE_TIME) - plan_tlast[2] == offsets[round]) begin
        note_case(CASE_PREFERRED_ENGINE_AT_TLAST, $sformatf("Z kept with X's decode-complete at T + %0d",
                                                            offsets[round]));
      end
    end else begin
      tb_check(record_dropped(ids[2], int'(DROP_ENGINE_BUSY)), "the design drops Z for ENGINE_BUSY");
    end
    check_counters();
  end
  check_producers(TRAFFIC_STREAMS);
endtask

// A tlast one cycle before the last kept block's hand-off, and in its cycle

task automatic test_block_ends_in_previous_handoff();
  int offsets[2] = '{-1, 0};
  int handoff;
  $display("[test] a short block ending one cycle before and in the cycle of the hand-off of the block ahead");
  handoff = tb_model_handoff();
  default_config(TRAFFIC_STREAMS, 4);
  foreach (offsets[round]) begin
    int ids[2];
    string names[2] = '{"P", "Q"};
    longint base;
    ids[0] = tb_block_new();
    tb_block_truncate(ids[0], scaled(1_000));
    ids[1] = tb_block_new();
    tb_block_truncate(ids[1], handoff / 2);
    plan_clear();
    plan_add(ids[0], 0, 0);
    plan_add(ids[1], 1, gap_to(0, longint'(handoff + offsets[round]), tb_block_beats(ids[1])));
    plan_send();
    wait_until(plan_tlast[1] + 2);
    base = plan_tlast[0];
    foreach (ids[index]) show_block(names[index], ids[index], base);
    tb_check(plan_tlast[1] - base == longint'(handoff + offsets[round]),
             "Q ends at the planned offset from P's hand-off");
    if (offsets[round] < 0) begin
      tb_check(tb_block_model(ids[1], MODEL_BUSY) == BUSY_HANDOFF, "Q is dropped before P's hand-off");
    end else begin
      tb_check(tb_block_model(ids[1], MODEL_ENGINE) == 1 - tb_block_model(ids[0], MODEL_ENGINE),
               "Q takes the engine that P left");
    end

    wait_records(longint'(latency_of(4)) + 20_000);
    if (offsets[round] < 0) begin
      tb_check(record_dropped(ids[1], int'(DROP_ENGINE_BUSY)), "the design drops Q for ENGINE_BUSY");
      if (record_dropped(ids[1], int'(DROP_ENGINE_BUSY))) begin
        note_case(CASE_TLAST_BEFORE_HANDOFF, "Q dropped one cycle before P's hand-off");
      end
    end else begin
      tb_check(record_decoded(ids[1]), "the design keeps Q");
      if (record_decoded(ids[1])) begin
        note_case(CASE_TLAST_AT_HANDOFF, "Q kept with its tlast in the cycle of P's hand-off");
      end
    end
    check_counters();
  end
  check_producers(2);
endtask

// A block whose first beat falls in the last held cycle or the first free cycle of a bank, while the two
// other banks are held. A kept block holds its bank through its decode-complete, and a block dropped for
// ENGINE_BUSY through T + D0. Cycles are counted from A's tlast.
task automatic bank_sequence(input bit after_drop, input bit first_free);
  int ids[4];
  string names[4] = '{"A", "B", "C, dropped", "D"};
  longint held[3];
  longint base;
  longint tlast_b;
  longint tlast_c;
  longint free_at;
  longint start;
  int handoff;
  int latency;
  int holder;
  handoff = tb_model_handoff();
  latency = latency_of(2);
  foreach (ids[index]) begin
    ids[index] = tb_block_new();
    tb_block_errors(ids[index], scaled(100), 10);
  end
  tb_block_truncate(ids[0], scaled(2_000));
  tb_block_truncate(ids[1], scaled(2_000));
  tb_block_truncate(ids[2], handoff / 2);

  // C ends after B's hand-off while both engines decode. Either C's own bank frees first, or A's bank
  // frees while C still holds its own.
  tlast_b = longint'(64 + tb_block_beats(ids[1]));
  if (after_drop) begin
    holder = 2;
    tlast_c = tlast_b + longint'(handoff + 64 + tb_block_beats(ids[2]));
    free_at = tlast_c + longint'(handoff) + 1;
  end else begin
    holder = 0;
    tlast_c = longint'(latency - handoff / 4);
    free_at = longint'(latency) + 1;
  end
  start = free_at - longint'(!first_free);
  plan_clear();
  plan_add(ids[0], 0, 0);
  plan_add(ids[1], 1, 64);
  plan_add(ids[2], 2, gap_to(tlast_b, tlast_c, tb_block_beats(ids[2])));
  plan_add(ids[3], 3 % TRAFFIC_STREAMS, int'(start - tlast_c) - 1);
  plan_send();

  base = plan_tlast[0];
  foreach (ids[index]) show_block(names[index], ids[index], base);
  held[0] = longint'(latency);
  held[1] = tlast_b + longint'(latency);
  held[2] = tlast_c + longint'(handoff);
  $display("[case] banks held through %0d (A), %0d (B) and %0d (C), D starts at %0d", held[0], held[1], held[2],
           plan_arrival[3] - base);
  tb_check(plan_arrival[3] - base == start, "D starts in the planned cycle");
  tb_check(tb_block_model(ids[2], MODEL_BUSY) == BUSY_ENGINES, "C is dropped with both engines busy");
  foreach (held[index]) begin
    if (index != holder) tb_check(held[index] >= start, "the two other banks are held when D starts");
  end
  if (first_free) begin
    tb_check(tb_block_model(ids[3], MODEL_BANK) == tb_block_model(ids[holder], MODEL_BANK),
             "D takes the bank in its first free cycle");
  end else begin
    tb_check(tb_block_model(ids[3], MODEL_DROP_REASON) == int'(DROP_NO_BANK), "D finds all three banks held");
  end

  wait_records(longint'(latency) + 2 * BLOCK_PERIOD);
  if (first_free) begin
    tb_check(tb_block_record(ids[3], RECORD_ORDER) > 0 && !record_dropped(ids[3], int'(DROP_NO_BANK)),
             "the design gives D the bank");
    if (tb_block_record(ids[3], RECORD_ORDER) > 0 && !record_dropped(ids[3], int'(DROP_NO_BANK))) begin
      note_case(CASE_BANK_FIRST_FREE, $sformatf("D took the bank of %s in its first free cycle", names[holder]));
    end
  end else begin
    tb_check(record_dropped(ids[3], int'(DROP_NO_BANK)), "the design drops D for NO_BANK");
    if (record_dropped(ids[3], int'(DROP_NO_BANK))) begin
      note_case(CASE_NO_BANK, $sformatf("D dropped for NO_BANK in the last cycle that %s held its bank", names[holder]));
    end
  end
  check_counters();
endtask

task automatic test_no_bank_with_three_banks_held();
  $display("[test] a first beat in the last cycle that a bank is held, with the two other banks held");
  default_config(TRAFFIC_STREAMS, 2);
  $display("[test] the bank of a block that decodes");
  bank_sequence(1'b0, 1'b0);
  $display("[test] the bank of a block dropped for ENGINE_BUSY");
  bank_sequence(1'b1, 1'b0);
  check_producers(TRAFFIC_STREAMS);
endtask

task automatic test_bank_taken_in_its_first_free_cycle();
  $display("[test] a first beat in the first free cycle of a bank, with the two other banks held");
  default_config(TRAFFIC_STREAMS, 2);
  $display("[test] the bank of a block that decodes");
  bank_sequence(1'b0, 1'b1);
  $display("[test] the bank of a block dropped for ENGINE_BUSY");
  bank_sequence(1'b1, 1'b1);
  check_producers(TRAFFIC_STREAMS);
endtask

// Address and response cycles of the output's write bursts, and whether each burst is a record
bit burst_watch = 1'b0;
longint burst_address_cycle[$];
bit burst_is_record[$];
longint burst_response_cycle[$];

always @(posedge clk) begin
  if (rst_n && burst_watch) begin
    if (axi_req.aw_valid && axi_rsp.aw_ready) begin
      longint offset;
      offset = longint'((longint'(axi_req.aw.addr) - longint'(RING_REGION)) % longint'(RING_SPACING))
          % longint'(RING_STRIDE);
      burst_address_cycle.push_back(now);
      burst_is_record.push_back(offset >= tb_record_offset());
    end
    if (axi_rsp.b_valid && axi_req.b_ready) burst_response_cycle.push_back(now);
  end
end

task automatic burst_watch_start();
  burst_address_cycle.delete();
  burst_is_record.delete();
  burst_response_cycle.delete();
  burst_watch = 1'b1;
endtask

// Each block's first burst comes no earlier than the model's cycle for the block to reach the output, and
// after the response to the record of the block before it. The blocks must leave one record each, in order.
task automatic check_drain_order(input int ids[8]);
  int block;
  int record_burst;
  bit first;
  burst_watch = 1'b0;
  block = 0;
  record_burst = -1;
  first = 1'b1;
  foreach (burst_address_cycle[index]) begin
    if (block >= 8) begin
      tb_check(0, "no burst after the last block's record");
      break;
    end
    if (first) begin
      $display("[case] block %0d: ready %0d, reaches the output at %0d in the model, first burst at %0d%s", ids[block],
               tb_block_cycle(ids[block], CYCLE_READY), tb_block_check_cycle(ids[block]), burst_address_cycle[index],
               record_burst >= 0 ? $sformatf(", previous record's response at %0d",
                                             burst_response_cycle[record_burst]) : "");
      tb_check(tb_block_check_cycle(ids[block]) >= 0 && burst_address_cycle[index] >= tb_block_check_cycle(ids[block]),
               "a block's first burst comes once it has reached the output in the model");
      if (record_burst >= 0) begin
        tb_check(record_burst < burst_response_cycle.size() &&
                 burst_address_cycle[index] > burst_response_cycle[record_burst],
                 "a block's first burst comes after the response to the previous block's record");
      end
      first = 1'b0;
    end
    if (burst_is_record[index]) begin
      record_burst = index;
      block++;
      first = 1'b1;
    end
  end
  tb_check(block == 8 && burst_response_cycle.size() == burst_address_cycle.size(),
           "every block drained, one record each, and every burst answered");
endtask

// Pass-count changes under back-to-back traffic, so that later blocks complete first

task automatic test_later_block_completes_first_waits_in_order();
  int counts[8] = '{12, 4, 12, 12, 1, 12, 4, 4};
  int ids[8];
  int out_of_order;
  int started;
  $display("[test] pass counts 12, 4, 12 and 12, 1, 12 back to back, write channel stalled half the time");
  memory.aw_stall_percent = 50;
  memory.w_stall_percent = 50;
  memory.b_delay_max = 256;
  timed_commits = 1'b1;
  default_config(TRAFFIC_STREAMS, counts[0]);
  foreach (ids[index]) begin
    ids[index] = tb_block_new();
    tb_block_errors(ids[index], scaled($urandom_range(600)), 20);
  end
  started = demod.blocks_started;
  burst_watch_start();
  fork
    foreach (ids[index]) send(ids[index], index % TRAFFIC_STREAMS, 62);
    for (int index = 1; index < 8; index++) begin
      if (counts[index] != counts[index-1]) begin
        wait (demod.blocks_started >= started + index);
        idle(1_000);
        tb_check(demod.blocks_started == started + index && demod.in_block,
                 "pass count written while the block before is open");
        tb_cfg_passes(counts[index]);
        commit_config(1'b0, 40_000);
        $display("[test] %0d passes from block %0d on, in effect at %0d", counts[index], index, commit_effect);
      end
    end
  join
  timed_commits = 1'b0;
  wait_records(longint'(latency_of(12)) + 4 * BLOCK_PERIOD);
  tb_check(tb_drops() == 0, "no drop record");

  // Completions out of order, records, drain times and producer indices in arrival order
  out_of_order = 0;
  foreach (ids[index]) begin
    $display("[case] block %0d at %0d passes: decode-complete %0d (model %0d), drain %0d, record %0d", ids[index],
             counts[index], tb_block_record(ids[index], RECORD_DECODE_TIME), tb_block_cycle(ids[index], CYCLE_READY),
             tb_block_record(ids[index], RECORD_DRAIN_TIME), tb_block_record(ids[index], RECORD_ORDER));
    if (index > 0) begin
      tb_check(tb_block_record(ids[index], RECORD_ORDER) > tb_block_record(ids[index-1], RECORD_ORDER) &&
               tb_block_record(ids[index-1], RECORD_ORDER) > 0, "records in arrival order");
      tb_check(tb_block_record(ids[index], RECORD_DRAIN_TIME) > tb_block_record(ids[index-1], RECORD_DRAIN_TIME),
               "drain times in arrival order");
      if (counts[index] < counts[index-1]) begin
        tb_check(tb_block_cycle(ids[index], CYCLE_READY) < tb_block_cycle(ids[index-1], CYCLE_READY),
                 "the model completes the later block first");
        if (tb_block_record(ids[index], RECORD_DECODE_TIME) < tb_block_record(ids[index-1], RECORD_DECODE_TIME) &&
            tb_block_record(ids[index], RECORD_DRAIN_TIME) > tb_block_record(ids[index-1], RECORD_DRAIN_TIME)) begin
          out_of_order++;
        end
      end
    end
  end
  check_drain_order(ids);
  tb_check(out_of_order == 3, "three later blocks complete first and drain after the block ahead");
  if (out_of_order == 3) note_case(CASE_OUT_OF_ORDER, "later blocks completed first and waited for the older ones");
  check_producers(TRAFFIC_STREAMS);
  check_counters();
  check_statistics(TRAFFIC_STREAMS);
endtask

// ENGINE_BUSY with both engines decoding

task automatic test_engine_busy_with_both_engines_busy();
  int ids[4];
  string names[4] = '{"A", "B", "C, truncated", "D"};
  longint base;
  int handoff;
  int most;
  $display("[test] a truncated block while both engines decode");
  most = int'(max_passes(BUILD));
  handoff = tb_model_handoff();
  default_config(TRAFFIC_STREAMS, most);
  foreach (ids[index]) begin
    ids[index] = tb_block_new();
    tb_block_errors(ids[index], scaled(200), 10);
  end
  tb_block_truncate(ids[2], scaled(1_000));

  // Send D once C has freed its bank. C keeps its buffer until the output has passed A and B, so D takes
  // the last buffer.
  plan_clear();
  plan_add(ids[0], 0, 0);
  plan_add(ids[1], 1, 64);
  plan_add(ids[2], 2, 64);
  plan_add(ids[3], 3 % TRAFFIC_STREAMS, handoff + 64);
  plan_send();
  base = plan_tlast[0];
  foreach (ids[index]) show_block(names[index], ids[index], base);
  tb_check(tb_block_model(ids[0], MODEL_ENGINE) >= 0 && tb_block_model(ids[1], MODEL_ENGINE) >= 0,
           "A and B decode");
  tb_check(tb_block_model(ids[2], MODEL_BUSY) == BUSY_ENGINES, "C is dropped with both engines busy");
  tb_check(tb_block_model(ids[3], MODEL_ENGINE) == tb_block_model(ids[0], MODEL_ENGINE), "D takes the engine of A");

  wait_records(longint'(latency_of(most)) + 2 * BLOCK_PERIOD);
  tb_check(record_dropped(ids[2], int'(DROP_ENGINE_BUSY)), "the design drops C for ENGINE_BUSY");
  tb_check(record_decoded(ids[3]), "the design keeps D");
  if (record_dropped(ids[2], int'(DROP_ENGINE_BUSY)) && record_decoded(ids[3])) begin
    note_case(CASE_BOTH_BUSY, "a truncated block dropped while both engines decoded, and the next one kept");
  end
  check_counters();
  check_producers(TRAFFIC_STREAMS);
endtask

// Reset in mid-block with both engines decoding and the next stream's header arriving

task automatic test_reset_with_both_engines_decoding();
  int ids[3];
  int next;
  int after[2];
  int value;
  int most;
  int started;
  bit both;
  $display("[test] reset in mid-block with both engines decoding and the next header presented");
  most = int'(max_passes(BUILD));
  default_config(2, most);
  foreach (ids[index]) begin
    ids[index] = tb_block_new();
    tb_block_errors(ids[index], scaled(200), 10);
  end
  next = tb_block_new();
  tb_block_truncate(next, 500);
  started = demod.blocks_started;
  both = 1'b0;
  fork
    foreach (ids[index]) send(ids[index], index % 2, 62);
    begin
      wait (demod.blocks_started >= started + 3);
      idle(scaled(20_000));
      demod.send_header(header_for(1, 7777));
      idle(100);
      $display("[case] reset at %0d: block %0d open, engine 0 completes at %0d, engine 1 at %0d", now, ids[2],
               tb_engine_complete(0), tb_engine_complete(1));
      both = tb_engine_complete(0) > now && tb_engine_complete(1) > now;
      tb_check(both, "both engines decode at reset");
      tb_check(demod.in_block, "a block is open at reset");
      tb_check(demod.last_header > demod.last_arrival, "the next block's header arrived before the reset");
      reset_assert();
      idle(2);
      demod.hold_header(header_for(0, next));
      idle(3);
      tb_model_reset();
      reset_release();
    end
  join

  $display("[test] access on every port in the first cycle after reset");
  idle(1);
  @(negedge clk);
  fork
    apb.write(threshold_address(), 32'h3456);
    demod.send_block(next);
    demod.wait_header_taken();
  join
  $display("[test] first cycle: setup at %0d, header at %0d, beat at %0d", apb.last_setup, demod.last_header,
           demod.last_arrival);
  tb_check(apb.last_setup == 0, "register access set up in the first cycle");
  tb_check(demod.last_header == 0, "header taken in the first cycle");
  tb_check(demod.last_arrival == 0, "data beat taken in the first cycle");
  apb.read(threshold_address(), value);
  tb_check(value == 32'h3456, "register write in the first cycle took effect");
  idle(100);
  check_counter(REG_COUNT_DISABLED, "block in the first cycle discarded while disabled");

  $display("[test] two blocks after the reset take engines 0 and 1");
  default_config(2, most);
  idle(CLEAR_CYCLES + 20);
  foreach (after[index]) begin
    after[index] = tb_block_new();
    tb_block_errors(after[index], scaled(200), 10);
    send(after[index], index, 62);
  end
  wait_records(longint'(latency_of(most)) + 2 * BLOCK_PERIOD);
  tb_check(tb_block_model(after[0], MODEL_ENGINE) == 0 && tb_block_model(after[1], MODEL_ENGINE) == 1,
           "the blocks after reset take engines 0 and 1");
  tb_check(record_decoded(after[0]) && record_decoded(after[1]), "the design decodes both blocks");
  if (both && record_decoded(after[0]) && record_decoded(after[1])) begin
    note_case(CASE_RESET_BOTH_DECODING, "reset with both engines decoding, then both engines decoded again");
  end
  check_counters();
  check_producers(2);
endtask

// Corner cases of the requirements on each engine at the most passes

task automatic test_corner_cases_on_engine_1();
  int boundaries;
  int decoded;
  int part;
  int parts;
  $display("[test] corner cases at %0d passes, each decoded on engine 0 and on engine 1", max_passes(BUILD));
  corner_passes = int'(max_passes(BUILD));
`ifndef DND_GATE_LEVEL
  boundaries = invariants.boundaries;
`endif
  decoded = tb_records() - tb_drops();

  // A split run takes its share of the two rounds
  part_of_run(part, parts);
  for (int round = 0; round < 2; round++) begin
    if (round % parts != part - 1) continue;
    corner_engine = round;
    $display("[test] round %0d, from engine %0d", round + 1, round);
    test_row_10_erasures();
    test_row_11_erasures();
    test_col_2e_f_16();
    test_col_2e_f_17();
    test_lost_row_third_pass();
    test_parity_errors();
    test_shortened_root();
    test_17_failed_rows();
  end
  corner_engine = -1;
  corner_passes = 0;
  decoded = tb_records() - tb_drops() - decoded;
  tb_check(decoded > 0, "the part decoded corner blocks");
`ifndef DND_GATE_LEVEL
  boundaries = invariants.boundaries - boundaries;
  $display("[result] %0d decoded blocks, %0d pass boundaries checked", decoded, boundaries);
  tb_check(boundaries == decoded * int'(max_passes(BUILD)), "the invariants were checked at every pass boundary");
`endif
endtask

// Flips through INJECT and upsets in blocks on both engines

task automatic test_memory_flips_on_both_engines();
  int flipped[2];
  int most;
  $display("[test] memory flips in blocks on engine 0 and engine 1");
  most = int'(max_passes(BUILD));
  flipped = '{0, 0};
  for (int raw = 0; raw < 2; raw++) begin
    int ids[4];
    if (raw != 0) tb_cfg_inject(1, buffer_word(0, 178), 3, 70);
    else tb_cfg_inject(1, buffer_word(20, 40), 37, 255);
    default_config(2, most);
    tb_cfg_raw(raw);
    commit_config();
    $display("[test] %s mode, INJECT %h, four blocks back to back", mode_name(raw != 0), tb_cfg_inject_value());
    foreach (ids[index]) begin
      ids[index] = tb_block_new();
      memory_fix_pattern(ids[index]);

      // A single and a double flip in words that the column pass fixes, and a check bit elsewhere
      tb_block_upset(ids[index], buffer_word(20, 29), 11 + index);
      tb_block_upset(ids[index], buffer_word(30, 32), 5);
      tb_block_upset(ids[index], buffer_word(30, 32), 70 + index);
      tb_block_upset(ids[index], buffer_word(100 + index, 90), 131);
      send(ids[index], index % 2, 62);
    end
    idle(3);
    foreach (ids[index]) begin
      $display("[case] block %0d on engine %0d: model reads corrected %0d, uncorrectable %0d, invariants %s", ids[index],
               tb_block_model(ids[index], MODEL_ENGINE), tb_block_memory(ids[index], 0), tb_block_memory(ids[index], 1),
               invariants_state(ids[index]));
      tb_check(tb_block_memory(ids[index], 0) > 0 && tb_block_memory(ids[index], 1) > 0, "flips read in both classes");
    end
    wait_records(longint'(latency_of(most)) + 2 * BLOCK_PERIOD);
    foreach (ids[index]) begin
      int engine;
      engine = tb_block_model(ids[index], MODEL_ENGINE);
      if (engine >= 0 && tb_block_record(ids[index], RECORD_MEMORY_CORRECTED) > 0 &&
          tb_block_record(ids[index], RECORD_MEMORY_UNCORRECTABLE) > 0) begin
        flipped[engine]++;
      end
    end
  end
  $display("[result] blocks with flips read in both classes: %0d on engine 0, %0d on engine 1", flipped[0], flipped[1]);
  tb_check(flipped[0] > 0 && flipped[1] > 0, "the design reads flips in blocks on both engines");
  if (flipped[1] > 0) note_case(CASE_MEMORY_ENGINE_1, "flips read and counted in blocks on engine 1");
  tb_check(tb_upsets(1) == tb_upsets(0), "every planned upset made at its block's hand-off");
  check_counters();
  check_memory_causes();
  tb_cfg_inject(0, 0, 0, 0);
  tb_cfg_raw(0);
  commit_config();
endtask

// Gap ahead of the second block of a pass count in the latency test
// Above the count that the build sustains, the second block would find the first one's engine not free
// soon and be dropped for ENGINE_BUSY, so it starts late enough to end within R * C cycles of the first
// one's completion.
function automatic int second_block_gap(input int passes);
  if (BUILD.engines == 1) return latency_of(passes);
  if (passes > sustained_passes()) return latency_of(passes) - 2 * int'(BLOCK_BYTES) + 64;
  return 62;
endfunction

// Simulated cycles of one pass count in the latency test
function automatic longint count_cycles(input int passes);
  return longint'(second_block_gap(passes)) + longint'(latency_of(passes)) + 2 * longint'(BLOCK_PERIOD);
endfunction

// L at every pass count, from the register and from every block's record

task automatic test_latency_every_pass_count();
  int most;
  int part;
  int parts;
  longint total;
  longint preceding;
  int counts;
  most = specified_most_passes();
  $display("[test] L at 1 to %0d passes, two blocks each", most);
  default_config(TRAFFIC_STREAMS, 1);

  // Give each part of a split run the pass counts of about an equal share of the simulated cycles
  part_of_run(part, parts);
  total = 0;
  for (int passes = 1; passes <= most; passes++) total += count_cycles(passes);
  preceding = 0;
  counts = 0;
  for (int passes = 1; passes <= most; passes++) begin
    int ids[2];
    int value;
    bit exact;
    int owner;
    owner = int'((2 * preceding + count_cycles(passes)) * parts / (2 * total)) + 1;
    preceding += count_cycles(passes);
    if (owner != part) continue;
    counts++;
    tb_cfg_passes(passes);
    commit_config();
    reg_read(REG_LATENCY, 0, 0, value);
    if (value != latency_of(passes)) $display("ERROR LATENCY reads %0d at %0d passes, L is %0d", value, passes,
                                              latency_of(passes));
    tb_check(value == latency_of(passes), "LATENCY reads L of the active count");

    // Send back to back on both engines where the build sustains the count
    foreach (ids[index]) begin
      int gap;
      gap = index > 0 ? second_block_gap(passes) : 62;
      ids[index] = tb_block_new();
      tb_block_errors(ids[index], scaled(400), 20);
      send(ids[index], index % TRAFFIC_STREAMS, gap);
    end
    wait_records(longint'(latency_of(passes)) + 2 * BLOCK_PERIOD);
    exact = 1'b1;
    foreach (ids[index]) begin
      longint taken;
      taken = tb_block_record(ids[index], RECORD_DECODE_TIME) - tb_block_cycle(ids[index], CYCLE_TLAST);
      $display("[case] %0d passes, block %0d on engine %0d: decode-complete %0d cycles after tlast, LATENCY %0d",
               passes, ids[index], tb_block_model(ids[index], MODEL_ENGINE), taken, value);
      exact &= taken == longint'(value) && record_decoded(ids[index]);
    end
    tb_check(exact, "every block completes L cycles after its tlast");
    if (BUILD.engines > 1) begin
      tb_check(tb_block_model(ids[0], MODEL_ENGINE) != tb_block_model(ids[1], MODEL_ENGINE),
               "the two blocks decode on both engines");
    end
    if (passes == most && exact) note_case(CASE_LATENCY_MOST_PASSES, $sformatf("L exact at %0d passes", passes));
  end
  tb_check(counts > 0, "the part holds at least one pass count");
  check_counters();
endtask

task automatic run_engines_test(input string test, output bit found);
  found = 1'b1;
  case (test)
    "truncated_block_leaves_engine_for_full_blocks": test_truncated_block_leaves_engine_for_full_blocks();
    "three_blocks_ready_in_one_cycle": test_three_blocks_ready_in_one_cycle();
    "commit_refuses_pass_counts_out_of_range": test_commit_refuses_pass_counts_out_of_range();
    "block_takes_other_engine_completing_at_tlast": test_block_takes_other_engine_completing_at_tlast();
    "block_takes_preferred_engine_completing_at_tlast": test_block_takes_preferred_engine_completing_at_tlast();
    "block_ends_in_previous_handoff": test_block_ends_in_previous_handoff();
    "no_bank_with_three_banks_held": test_no_bank_with_three_banks_held();
    "bank_taken_in_its_first_free_cycle": test_bank_taken_in_its_first_free_cycle();
    "later_block_completes_first_waits_in_order": test_later_block_completes_first_waits_in_order();
    "engine_busy_with_both_engines_busy": test_engine_busy_with_both_engines_busy();
    "reset_with_both_engines_decoding": test_reset_with_both_engines_decoding();
    "memory_flips_on_both_engines": test_memory_flips_on_both_engines();
    "latency_every_pass_count": test_latency_every_pass_count();
    default: found = 1'b0;
  endcase
endtask

// The corner cases and the long runs take a process of their own, because inlined beside the other engine
// tests they made the slowest compile of the testbench build.
task automatic run_engines_long_test(input string test, output bit found);
  found = 1'b1;
  case (test)
    "corner_cases_on_engine_1": test_corner_cases_on_engine_1();
    "long_b2b12": test_long_b2b(12);

    // Keep the twelve blocks on two streams, so that the random consumer writes can fill an adopted ring.
    // The first block of each stream, which no full ring can discard, takes an error pattern that eight
    // passes leave uncorrectable.
    "long_b2b8": test_long_b2b(8, 12, 2, 6);
    default: found = 1'b0;
  endcase
endtask

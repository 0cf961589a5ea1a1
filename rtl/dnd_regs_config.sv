// Dandenong-ECC configuration shadow and commit

module dnd_regs_config #(
    parameter dnd_pkg::build_t BUILD = dnd_pkg::BUILD_DEFAULT,
    parameter type cfg_t = dnd_pkg::cfg_t
) (
    input logic clk_i,
    // The assertions sample the reset synchronously, which is harmless.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic write_i,
    input logic [dnd_pkg::APB_DATA_W-1:0] write_data_i,
    input logic ctrl_select_i,
    input logic policy_select_i,
    input logic confidence_select_i,
    input logic inject_select_i,
    input logic commit_select_i,
    input logic [dnd_pkg::STAT_COUNT-1:0] threshold_select_i,
    input logic [dnd_pkg::MAX_STREAMS-1:0] base_lo_select_i,
    input logic [dnd_pkg::MAX_STREAMS-1:0] base_hi_select_i,
    input logic [dnd_pkg::MAX_STREAMS-1:0] slots_select_i,
    input logic [dnd_pkg::MAX_STREAMS-1:0] stride_select_i,
    input logic block_open_i,
    input logic block_end_i,
    input logic [dnd_pkg::MAX_STREAMS-1:0] ring_switch_i,
    input logic [dnd_pkg::MAX_STREAMS-1:0] ring_capture_i,
    input logic [dnd_pkg::MAX_STREAMS-1:0] ring_reached_i,
    input logic ring_reached_epoch_i,
    output logic [dnd_pkg::MAX_STREAMS-1:0] ring_pending_o,
    output logic [dnd_pkg::MAX_STREAMS-1:0] ring_epoch_o,
    output cfg_t shadow_o,
    output cfg_t active_o,
    output logic pending_o,
    output logic done_o,
    output logic error_o,
    output logic reason_passes_o,
    output logic reason_policy_o,
    output logic reason_confidence_o,
    output logic [dnd_pkg::MAX_STREAMS-1:0] reason_layout_o,
    output logic [dnd_pkg::MAX_STREAMS-1:0] reason_switch_o
);

  import dnd_pkg::*;

  // The map lists every field, and only some are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "dnd_regs_map.svh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned WORD_W = APB_DATA_W;
  localparam int unsigned STREAMS = BUILD.streams;
  localparam int unsigned MIN_STRIDE = min_slot_stride(BUILD);
  localparam int unsigned SLOT_ALIGN_BITS = 8;
  localparam int unsigned PASSES_LIMIT = max_passes(BUILD);
  localparam int unsigned ROW_LIMIT_MAX = BUILD.row_parity;
  localparam int unsigned COL_LIMIT_MAX = BUILD.col_parity;

  // Reset configuration
  function automatic cfg_t reset_cfg();
    cfg_t value;
    value           = '0;
    value.enable    = 1'b0;
    value.raw_mode  = 1'b0;
    value.passes    = PASS_W'(4);
    value.policy[0] = ERASE_FLAGS;
    for (int pass = 1; pass < MAX_PASSES; pass++) begin
      value.policy[pass] = ERASE_FAILED;
    end
    value.confidence.cutoff = '0;
    value.confidence.row_limit = LIMIT_W'(ROW_LIMIT_MAX);
    value.confidence.col_limit = LIMIT_W'(COL_LIMIT_MAX);
    value.threshold = '1;
    return value;
  endfunction

  // Cutoff and limits outside their ranges
  function automatic logic confidence_bad(confidence_cfg_t confidence);
    return 32'(confidence.cutoff) > MAX_RANK || 32'(confidence.row_limit) > ROW_LIMIT_MAX
        || 32'(confidence.col_limit) > COL_LIMIT_MAX;
  endfunction

  cfg_t                   shadow_q;
  cfg_t                   active_q;
  logic                   shadow_write;
  logic                   shadow_written_q;
  logic                   request;
  logic                   boundary;
  logic                   pending_q;
  logic                   apply;
  logic                   refuse;
  logic                   passes_bad_q;
  logic                   policy_bad_q;
  logic                   confidence_bad_q;
  logic [MAX_STREAMS-1:0] layout_bad_q;
  logic [MAX_STREAMS-1:0] ring_changed_q;
  logic [MAX_STREAMS-1:0] ring_slotted_q;
  logic [MAX_STREAMS-1:0] switch_conflict;
  logic [MAX_STREAMS-1:0] ring_pending_q;
  logic [MAX_STREAMS-1:0] ring_captured_q;
  logic [MAX_STREAMS-1:0] ring_epoch_q;
  logic [MAX_STREAMS-1:0] ring_reached;
  logic                   reason_passes_q;
  logic                   reason_policy_q;
  logic                   reason_confidence_q;
  logic [MAX_STREAMS-1:0] reason_layout_q;
  logic [MAX_STREAMS-1:0] reason_switch_q;

  // Write the shadow copy
  assign shadow_write = write_i && (ctrl_select_i || policy_select_i || confidence_select_i
      || inject_select_i || |threshold_select_i || |base_lo_select_i || |base_hi_select_i
      || |slots_select_i || |stride_select_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= reset_cfg();
    end else if (write_i) begin
      if (ctrl_select_i) begin
        shadow_q.enable   <= write_data_i[CTRL_ENABLE_LSB];
        shadow_q.raw_mode <= write_data_i[CTRL_RAW_MODE_LSB];
        shadow_q.passes   <= write_data_i[CTRL_PASSES_LSB+:CTRL_PASSES_WIDTH];
      end
      if (policy_select_i) begin
        for (int pass = 0; pass < MAX_PASSES; pass++) begin
          shadow_q.policy[pass] <= erasure_policy_e'(
              write_data_i[POLICY_PASS1_LSB+pass*POLICY_PASS1_WIDTH+:POLICY_PASS1_WIDTH]);
        end
      end
      if (confidence_select_i) begin
        shadow_q.confidence.cutoff <= write_data_i[CONFIDENCE_CUTOFF_LSB+:CONFIDENCE_CUTOFF_WIDTH];
        shadow_q.confidence.row_limit <=
            write_data_i[CONFIDENCE_ROW_LIMIT_LSB+:CONFIDENCE_ROW_LIMIT_WIDTH];
        shadow_q.confidence.col_limit <=
            write_data_i[CONFIDENCE_COL_LIMIT_LSB+:CONFIDENCE_COL_LIMIT_WIDTH];
      end
      if (inject_select_i) begin
        shadow_q.inject.enable <= write_data_i[INJECT_ENABLE_LSB];
        shadow_q.inject.word   <= write_data_i[INJECT_WORD_LSB+:INJECT_WORD_WIDTH];
        shadow_q.inject.bit_a  <= write_data_i[INJECT_BIT_A_LSB+:INJECT_BIT_A_WIDTH];
        shadow_q.inject.bit_b  <= write_data_i[INJECT_BIT_B_LSB+:INJECT_BIT_B_WIDTH];
      end
      for (int k = 0; k < STAT_COUNT; k++) begin
        if (threshold_select_i[k]) begin
          shadow_q.threshold[k] <= write_data_i[THRESHOLD_VALUE_LSB+:THRESHOLD_VALUE_WIDTH];
        end
      end
      for (int s = 0; s < STREAMS; s++) begin
        if (base_lo_select_i[s]) shadow_q.ring[s].base[WORD_W-1:0] <= write_data_i;
        if (base_hi_select_i[s]) shadow_q.ring[s].base[AXI_ADDR_W-1:WORD_W] <= write_data_i;
        if (slots_select_i[s]) begin
          shadow_q.ring[s].slots <= write_data_i[RING_SLOTS_COUNT_LSB+:RING_SLOTS_COUNT_WIDTH];
        end
        if (stride_select_i[s]) shadow_q.ring[s].stride <= write_data_i;
      end
    end
  end

  // Check the shadow one cycle ahead of a commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_written_q <= 1'b0;
      passes_bad_q     <= 1'b0;
      policy_bad_q     <= 1'b0;
      confidence_bad_q <= 1'b0;
      layout_bad_q     <= '0;
      ring_changed_q   <= '0;
      ring_slotted_q   <= '0;
    end else begin
      shadow_written_q <= shadow_write;
      passes_bad_q <= shadow_q.passes == '0 || 32'(shadow_q.passes) > PASSES_LIMIT;
      policy_bad_q <= 1'b0;
      for (int pass = 0; pass < MAX_PASSES; pass++) begin
        if (pass == 0) begin
          if (shadow_q.policy[pass] == ERASE_FAILED) policy_bad_q <= 1'b1;
        end else if (pass % 2 == 1) begin
          if (shadow_q.policy[pass] == ERASE_FLAGS) policy_bad_q <= 1'b1;
        end
      end
      confidence_bad_q <= confidence_bad(shadow_q.confidence);
      for (int s = 0; s < MAX_STREAMS; s++) begin
        layout_bad_q[s] <= shadow_q.ring[s].slots != '0
            && (shadow_q.ring[s].base[SLOT_ALIGN_BITS-1:0] != '0
                || shadow_q.ring[s].stride[SLOT_ALIGN_BITS-1:0] != '0
                || shadow_q.ring[s].stride < 32'(MIN_STRIDE));
        ring_changed_q[s] <= shadow_q.ring[s] != active_q.ring[s];
        ring_slotted_q[s] <= shadow_q.ring[s].slots != '0;
      end
    end
  end

  // Apply or refuse a commit at a block boundary
  assign request = write_i && commit_select_i && write_data_i[COMMIT_REQUEST_LSB];
  assign boundary = !block_open_i || block_end_i;
  assign apply = (pending_q || request) && boundary && !shadow_written_q;
  assign switch_conflict = ring_changed_q & (ring_switch_i | ring_captured_q | ring_capture_i);
  assign refuse = passes_bad_q || policy_bad_q || confidence_bad_q || |layout_bad_q
      || |switch_conflict;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q            <= reset_cfg();
      pending_q           <= 1'b0;
      reason_passes_q     <= 1'b0;
      reason_policy_q     <= 1'b0;
      reason_confidence_q <= 1'b0;
      reason_layout_q     <= '0;
      reason_switch_q     <= '0;
    end else if (apply) begin
      pending_q           <= 1'b0;
      reason_passes_q     <= passes_bad_q;
      reason_policy_q     <= policy_bad_q;
      reason_confidence_q <= confidence_bad_q;
      reason_layout_q     <= layout_bad_q;
      reason_switch_q     <= switch_conflict;
      if (!refuse) begin
        active_q <= shadow_q;
      end
    end else if (request) begin
      pending_q <= 1'b1;
    end
  end

  // Track one ring change per stream from the commit to the output
  // A capture in this cycle refuses a commit as a captured change does, because a one-beat block
  // captures at the boundary where the commit takes effect. The epoch toggles at each change that
  // ends at the output, so a later block still carrying that change cannot end the next one.
  for (genvar s = 0; s < MAX_STREAMS; s++) begin : gen_reached
    assign ring_reached[s] = ring_reached_i[s] && ring_reached_epoch_i == ring_epoch_q[s]
        && ring_pending_q[s];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_pending_q  <= '0;
      ring_captured_q <= '0;
      ring_epoch_q    <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        if (apply && !refuse && ring_changed_q[s]) begin
          ring_pending_q[s]  <= ring_slotted_q[s];
          ring_captured_q[s] <= 1'b0;
        end else if (ring_reached[s]) begin
          ring_pending_q[s]  <= 1'b0;
          ring_captured_q[s] <= 1'b0;
          ring_epoch_q[s]    <= !ring_epoch_q[s];
        end else if (ring_capture_i[s] && ring_pending_q[s]) begin
          ring_captured_q[s] <= 1'b1;
        end
      end
    end
  end

  assign ring_pending_o      = ring_pending_q;
  assign ring_epoch_o        = ring_epoch_q;
  assign shadow_o            = shadow_q;
  assign active_o            = active_q;
  assign pending_o           = pending_q;
  assign done_o              = apply && !refuse;
  assign error_o             = apply && refuse;
  assign reason_passes_o     = reason_passes_q;
  assign reason_policy_o     = reason_policy_q;
  assign reason_confidence_o = reason_confidence_q;
  assign reason_layout_o     = reason_layout_q;
  assign reason_switch_o     = reason_switch_q;

  // Assertions
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  apply_at_boundary :
  assert property (disable iff (!rst_ni) apply |-> !block_open_i || block_end_i);

  end_inside_block :
  assert property (disable iff (!rst_ni) block_end_i |-> block_open_i);

  active_changes_on_commit :
  assert property (disable iff (!rst_ni) $changed(active_q) |-> $past(done_o));

  active_passes_legal :
  assert property (disable iff (!rst_ni)
      active_q.passes != '0 && 32'(active_q.passes) <= PASSES_LIMIT);

  pending_cleared :
  assert property (disable iff (!rst_ni) apply |=> !pending_q);

  active_confidence_legal :
  assert property (disable iff (!rst_ni) !confidence_bad(active_q.confidence));

  confidence_refused :
  assert property (disable iff (!rst_ni) apply && confidence_bad_q |-> error_o);

  confidence_reason_kept :
  assert property (disable iff (!rst_ni) apply |=> reason_confidence_q == $past(confidence_bad_q));

  confidence_reason_steady :
  assert property (disable iff (!rst_ni) !apply |=> $stable(reason_confidence_q));

  active_policy_legal :
  assert property (disable iff (!rst_ni) active_q.policy[0] != ERASE_FAILED);

  for (genvar pass = 1; pass < MAX_PASSES; pass += 2) begin : gen_column_policy_checks
    column_policy_legal :
    assert property (disable iff (!rst_ni) active_q.policy[pass] != ERASE_FLAGS);
  end

  for (genvar s = 0; s < MAX_STREAMS; s++) begin : gen_ring_checks
    ring_change_sets_pending :
    assert property (disable iff (!rst_ni) done_o && ring_changed_q[s] && ring_slotted_q[s]
        |=> ring_pending_q[s] && !ring_captured_q[s]);

    unslotted_change_ends :
    assert property (disable iff (!rst_ni) done_o && ring_changed_q[s] && !ring_slotted_q[s]
        |=> !ring_pending_q[s]);

    captured_change_refused :
    assert property (disable iff (!rst_ni) apply && ring_changed_q[s]
        && (ring_captured_q[s] || ring_capture_i[s] || ring_switch_i[s]) |-> error_o);

    captured_only_pending :
    assert property (disable iff (!rst_ni) ring_captured_q[s] |-> ring_pending_q[s]);

    reached_after_capture :
    assert property (disable iff (!rst_ni) ring_reached[s] |-> ring_captured_q[s]);

    reached_not_with_commit :
    assert property (disable iff (!rst_ni) ring_reached[s] |-> !(done_o && ring_changed_q[s]));

    unbuilt_ring_idle :
    assert property (disable iff (!rst_ni) s < STREAMS
        || !(ring_pending_q[s] || ring_captured_q[s] || ring_epoch_q[s]));

    active_ring_aligned :
    assert property (disable iff (!rst_ni) active_q.ring[s].slots == '0
        || active_q.ring[s].base[SLOT_ALIGN_BITS-1:0] == '0);

    active_stride_large :
    assert property (disable iff (!rst_ni) active_q.ring[s].slots == '0
        || active_q.ring[s].stride >= 32'(MIN_STRIDE));

    unbuilt_ring_zero :
    assert property (disable iff (!rst_ni) s < STREAMS || shadow_q.ring[s] == '0);
  end
`endif

endmodule

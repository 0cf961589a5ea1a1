// Register address decode

module dnd_regs_decode #(
    parameter dnd_pkg::build_t BUILD = dnd_pkg::BUILD_DEFAULT
) (
    // Only the assertions use the clock and reset
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    input  dnd_regs_pkg::address_t                                      address_i,
    output logic                                                        hit_o,
    output logic                                                        read_only_o,
    output dnd_regs_pkg::read_area_e                                    read_area_o,
    output logic                                                        stats_read_o,
    output dnd_regs_pkg::stats_kind_e                                   stats_kind_o,
    output logic                      [dnd_regs_pkg::COUNT_INDEX_W-1:0] stats_index_o,
    output logic                      [          dnd_pkg::STREAM_W-1:0] stats_stream_o,
    output logic                                                        target_ctrl_o,
    output logic                                                        target_policy_o,
    output logic                                                        target_confidence_o,
    output logic                                                        target_commit_o,
    output logic                                                        target_int_status_o,
    output logic                                                        target_int_enable_o,
    output logic                                                        target_inject_o,
    output logic                                                        target_load_lo_o,
    output logic                                                        target_load_hi_o,
    output logic                                                        target_time_lo_o,
    output logic                      [        dnd_pkg::STAT_COUNT-1:0] target_threshold_o,
    output logic                      [       dnd_pkg::MAX_STREAMS-1:0] target_base_lo_o,
    output logic                      [       dnd_pkg::MAX_STREAMS-1:0] target_base_hi_o,
    output logic                      [       dnd_pkg::MAX_STREAMS-1:0] target_slots_o,
    output logic                      [       dnd_pkg::MAX_STREAMS-1:0] target_stride_o,
    output logic                      [       dnd_pkg::MAX_STREAMS-1:0] target_consumer_o,
    output logic                      [       dnd_pkg::MAX_STREAMS-1:0] target_ring_status_o,
    output logic                      [       dnd_pkg::MAX_STREAMS-1:0] target_crossed_o
);

  import dnd_pkg::*;
  import dnd_regs_pkg::*;

  localparam int unsigned STREAMS = BUILD.streams;

  address_t                        address;
  logic                            hit;
  logic                            read_only;
  logic                            stats_read;
  stats_kind_e                     stats_kind;
  logic        [COUNT_INDEX_W-1:0] stats_index;
  logic        [     STREAM_W-1:0] stats_stream;
  logic                            target_ctrl;
  logic                            target_policy;
  logic                            target_confidence;
  logic                            target_commit;
  logic                            target_int_status;
  logic                            target_int_enable;
  logic                            target_inject;
  logic                            target_load_lo;
  logic                            target_load_hi;
  logic                            target_time_lo;
  logic        [   STAT_COUNT-1:0] target_threshold;
  logic        [  MAX_STREAMS-1:0] target_base_lo;
  logic        [  MAX_STREAMS-1:0] target_base_hi;
  logic        [  MAX_STREAMS-1:0] target_slots;
  logic        [  MAX_STREAMS-1:0] target_stride;
  logic        [  MAX_STREAMS-1:0] target_consumer;
  logic        [  MAX_STREAMS-1:0] target_ring_status;
  logic        [  MAX_STREAMS-1:0] target_crossed;

  assign address = address_i;

  // Decode the address
  always_comb begin
    hit                = 1'b0;
    read_only          = 1'b0;
    stats_read         = 1'b0;
    stats_kind         = STATS_TOTAL;
    stats_index        = '0;
    stats_stream       = '0;
    target_ctrl        = 1'b0;
    target_policy      = 1'b0;
    target_confidence  = 1'b0;
    target_commit      = 1'b0;
    target_int_status  = 1'b0;
    target_int_enable  = 1'b0;
    target_inject      = 1'b0;
    target_load_lo     = 1'b0;
    target_load_hi     = 1'b0;
    target_time_lo     = 1'b0;
    target_threshold   = '0;
    target_base_lo     = '0;
    target_base_hi     = '0;
    target_slots       = '0;
    target_stride      = '0;
    target_consumer    = '0;
    target_ring_status = '0;
    target_crossed     = '0;

    // Global registers
    case (address)
      CTRL_OFFSET: begin
        hit = 1'b1;
        target_ctrl = 1'b1;
      end
      POLICY_OFFSET: begin
        hit = 1'b1;
        target_policy = 1'b1;
      end
      COMMIT_OFFSET: begin
        hit = 1'b1;
        target_commit = 1'b1;
      end
      COMMIT_STATUS_OFFSET: begin
        hit = 1'b1;
        read_only = 1'b1;
      end
      ACTIVE_CTRL_OFFSET: begin
        hit = 1'b1;
        read_only = 1'b1;
      end
      ACTIVE_POLICY_OFFSET: begin
        hit = 1'b1;
        read_only = 1'b1;
      end
      LATENCY_OFFSET: begin
        hit = 1'b1;
        read_only = 1'b1;
      end
      CONFIDENCE_OFFSET: begin
        hit = 1'b1;
        target_confidence = 1'b1;
      end
      ACTIVE_CONFIDENCE_OFFSET: begin
        hit = 1'b1;
        read_only = 1'b1;
      end
      INT_STATUS_OFFSET: begin
        hit = 1'b1;
        target_int_status = 1'b1;
      end
      INT_ENABLE_OFFSET: begin
        hit = 1'b1;
        target_int_enable = 1'b1;
      end
      TIME_LO_OFFSET: begin
        hit = 1'b1;
        read_only = 1'b1;
        target_time_lo = 1'b1;
      end
      TIME_HI_OFFSET: begin
        hit = 1'b1;
        read_only = 1'b1;
      end
      TIME_LOAD_LO_OFFSET: begin
        hit = 1'b1;
        target_load_lo = 1'b1;
      end
      TIME_LOAD_HI_OFFSET: begin
        hit = 1'b1;
        target_load_hi = 1'b1;
      end
      BUILD_GEOMETRY_OFFSET: begin
        hit = 1'b1;
        read_only = 1'b1;
      end
      BUILD_CODE_OFFSET: begin
        hit = 1'b1;
        read_only = 1'b1;
      end
      BUILD_PORTS_OFFSET: begin
        hit = 1'b1;
        read_only = 1'b1;
      end
      RECORD_OFFSET_OFFSET: begin
        hit = 1'b1;
        read_only = 1'b1;
      end
      MIN_SLOT_STRIDE_OFFSET: begin
        hit = 1'b1;
        read_only = 1'b1;
      end
      INJECT_OFFSET: begin
        hit = 1'b1;
        target_inject = 1'b1;
      end
      default: ;
    endcase

    // Thresholds
    for (int k = 0; k < STAT_COUNT; k++) begin
      if (address == THRESHOLD_OFFSET + address_t'(k) * THRESHOLD_STRIDE0) begin
        hit = 1'b1;
        target_threshold[k] = 1'b1;
      end
    end

    // Event counters
    for (int index = 0; index < COUNTER_COUNT; index++) begin
      if (address == COUNTER_OFFSET[index]) begin
        hit = 1'b1;
        read_only = 1'b1;
      end
    end

    // Rings of the built streams
    for (int s = 0; s < STREAMS; s++) begin
      if (address == RING_BASE_LO_OFFSET + address_t'(s) * RING_BASE_LO_STRIDE0) begin
        hit = 1'b1;
        target_base_lo[s] = 1'b1;
      end
      if (address == RING_BASE_HI_OFFSET + address_t'(s) * RING_BASE_HI_STRIDE0) begin
        hit = 1'b1;
        target_base_hi[s] = 1'b1;
      end
      if (address == RING_SLOTS_OFFSET + address_t'(s) * RING_SLOTS_STRIDE0) begin
        hit = 1'b1;
        target_slots[s] = 1'b1;
      end
      if (address == RING_STRIDE_OFFSET + address_t'(s) * RING_STRIDE_STRIDE0) begin
        hit = 1'b1;
        target_stride[s] = 1'b1;
      end
      if (address == CONSUMER_OFFSET + address_t'(s) * CONSUMER_STRIDE0) begin
        hit = 1'b1;
        target_consumer[s] = 1'b1;
      end
      if (address == PRODUCER_OFFSET + address_t'(s) * PRODUCER_STRIDE0) begin
        hit = 1'b1;
        read_only = 1'b1;
      end
      if (address == OLD_PRODUCER_OFFSET + address_t'(s) * OLD_PRODUCER_STRIDE0) begin
        hit = 1'b1;
        read_only = 1'b1;
      end
      if (address == RING_STATUS_OFFSET + address_t'(s) * RING_STATUS_STRIDE0) begin
        hit = 1'b1;
        target_ring_status[s] = 1'b1;
      end
    end

    // Statistics of the built streams, read from the statistics unit
    for (int s = 0; s < STREAMS; s++) begin
      for (int k = 0; k < STAT_COUNT; k++) begin
        if (address == STAT_TOTAL_OFFSET + address_t'(s) * STAT_TOTAL_STRIDE0
            + address_t'(k) * STAT_TOTAL_STRIDE1) begin
          hit = 1'b1;
          read_only = 1'b1;
          stats_read = 1'b1;
          stats_kind = STATS_TOTAL;
          stats_index = COUNT_INDEX_W'(k);
          stats_stream = STREAM_W'(s);
        end
        if (address == STAT_WINDOW_OFFSET + address_t'(s) * STAT_WINDOW_STRIDE0
            + address_t'(k) * STAT_WINDOW_STRIDE1) begin
          hit = 1'b1;
          read_only = 1'b1;
          stats_read = 1'b1;
          stats_kind = STATS_WINDOW;
          stats_index = COUNT_INDEX_W'(k);
          stats_stream = STREAM_W'(s);
        end
      end
      if (address == STAT_FILL_OFFSET + address_t'(s) * STAT_FILL_STRIDE0) begin
        hit = 1'b1;
        read_only = 1'b1;
        stats_read = 1'b1;
        stats_kind = STATS_FILL;
        stats_stream = STREAM_W'(s);
      end
      if (address == STAT_CROSSED_OFFSET + address_t'(s) * STAT_CROSSED_STRIDE0) begin
        hit = 1'b1;
        target_crossed[s] = 1'b1;
      end
    end
  end

  // Pick the area from the upper address bits
  always_comb begin
    read_area_o = AREA_NONE;
    if (address[1:0] == '0) begin
      if (address < RING_AREA) begin
        read_area_o = AREA_GLOBAL;
      end else if (address < STATS_AREA) begin
        read_area_o = AREA_RING;
      end else if (address < STATS_END) begin
        read_area_o = AREA_STATS;
      end
    end
  end

  // Drive the decoded selects
  assign hit_o                = hit;
  assign read_only_o          = read_only;
  assign stats_read_o         = stats_read;
  assign stats_kind_o         = stats_kind;
  assign stats_index_o        = stats_index;
  assign stats_stream_o       = stats_stream;
  assign target_ctrl_o        = target_ctrl;
  assign target_policy_o      = target_policy;
  assign target_confidence_o  = target_confidence;
  assign target_commit_o      = target_commit;
  assign target_int_status_o  = target_int_status;
  assign target_int_enable_o  = target_int_enable;
  assign target_inject_o      = target_inject;
  assign target_load_lo_o     = target_load_lo;
  assign target_load_hi_o     = target_load_hi;
  assign target_time_lo_o     = target_time_lo;
  assign target_threshold_o   = target_threshold;
  assign target_base_lo_o     = target_base_lo;
  assign target_base_hi_o     = target_base_hi;
  assign target_slots_o       = target_slots;
  assign target_stride_o      = target_stride;
  assign target_consumer_o    = target_consumer;
  assign target_ring_status_o = target_ring_status;
  assign target_crossed_o     = target_crossed;

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned WRITE_TARGETS = 9 + STAT_COUNT + 7 * MAX_STREAMS;

  logic [WRITE_TARGETS-1:0] write_targets;

  assign write_targets = {
    target_ctrl,
    target_policy,
    target_confidence,
    target_commit,
    target_int_status,
    target_int_enable,
    target_inject,
    target_load_lo,
    target_load_hi,
    target_threshold,
    target_base_lo,
    target_base_hi,
    target_slots,
    target_stride,
    target_consumer,
    target_ring_status,
    target_crossed
  };

  default clocking @(posedge clk_i);
  endclocking

  one_write_target :
  assert property (disable iff (!rst_ni) $onehot0(write_targets));

  write_target_is_writable :
  assert property (disable iff (!rst_ni) |write_targets |-> hit && !read_only);

  read_only_is_hit :
  assert property (disable iff (!rst_ni) read_only |-> hit);

  time_lo_is_read_only :
  assert property (disable iff (!rst_ni) target_time_lo |-> hit && read_only);

  stats_read_in_stats_area :
  assert property (disable iff (!rst_ni)
      stats_read |-> hit && read_only && read_area_o == AREA_STATS);

  confidence_at_its_offset :
  assert property (disable iff (!rst_ni) target_confidence |-> address == CONFIDENCE_OFFSET);

  active_confidence_read_only :
  assert property (disable iff (!rst_ni)
      address == ACTIVE_CONFIDENCE_OFFSET |-> hit && read_only && read_area_o == AREA_GLOBAL);
`endif

endmodule

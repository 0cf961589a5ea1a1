// Output DMA queue and its planted fault at one and two engines

module dnd_formal_queue_tie_miter_dut (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            arrival_valid_i,
    input  dnd_pkg::block_ctx_t                             arrival_i,
    input  logic                 [dnd_pkg::MAX_ENGINES-1:0] completion_valid_i,
    input  dnd_pkg::completion_t [dnd_pkg::MAX_ENGINES-1:0] completion_i,
    input  logic                                            fill_drop_i,
    input  logic                 [   dnd_pkg::BUF_ID_W-1:0] fill_buffer_i,
    input  logic                                            pop_i,
    input  logic                                            release_i,
    input  logic                 [   dnd_pkg::BUF_ID_W-1:0] release_buffer_i,
    output logic                                            ports_match_o,
    output logic                                            state_match_o
);

  import dnd_pkg::*;

  localparam build_t BUILD_ONE = '{
      rows: BUILD_SMALL.rows,
      cols: BUILD_SMALL.cols,
      row_parity: BUILD_SMALL.row_parity,
      col_parity: BUILD_SMALL.col_parity,
      chien_lanes: BUILD_SMALL.chien_lanes,
      streams: BUILD_SMALL.streams,
      engines: 1
  };

  // Build the top level with one engine, only for the tie-offs of the absent engine
  dnd_top #(
      .ROWS       (BUILD_ONE.rows),
      .COLS       (BUILD_ONE.cols),
      .ROW_PARITY (BUILD_ONE.row_parity),
      .COL_PARITY (BUILD_ONE.col_parity),
      .CHIEN_LANES(BUILD_ONE.chien_lanes),
      .STREAMS    (BUILD_ONE.streams),
      .ENGINES    (BUILD_ONE.engines)
  ) u_top (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .data_req_i  ('0),
      .data_rsp_o  (),
      .header_req_i('0),
      .header_rsp_o(),
      .axi_req_o   (),
      .axi_rsp_i   ('0),
      .apb_req_i   ('0),
      .apb_rsp_o   (),
      .irq_o       (),
      .sync_i      (1'b0)
  );

  // Take engine 0 from the free inputs and engine 1 from the top level's tie-off
  logic        [MAX_ENGINES-1:0] one_valid;
  completion_t [MAX_ENGINES-1:0] one_completion;

  assign one_valid = {u_top.completion_valid[1], completion_valid_i[0]};
  assign one_completion = {u_top.completion[1], completion_i[0]};

  typedef struct packed {
    logic        head_valid;
    block_ctx_t  head;
    completion_t head_completion;
    logic        head_fill_dropped;
    logic        overflow;
    logic        drop_room;
  } ports_t;

  ports_t one_reference;
  ports_t one_mutant;
  ports_t two_reference;
  ports_t two_mutant;

  dnd_dma_queue #(
      .BUILD(BUILD_ONE)
  ) u_one_reference (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .arrival_valid_i    (arrival_valid_i),
      .arrival_i          (arrival_i),
      .completion_valid_i (one_valid),
      .completion_i       (one_completion),
      .fill_drop_i        (fill_drop_i),
      .fill_buffer_i      (fill_buffer_i),
      .head_valid_o       (one_reference.head_valid),
      .head_o             (one_reference.head),
      .head_completion_o  (one_reference.head_completion),
      .head_fill_dropped_o(one_reference.head_fill_dropped),
      .pop_i              (pop_i),
      .release_i          (release_i),
      .release_buffer_i   (release_buffer_i),
      .overflow_o         (one_reference.overflow),
      .drop_room_o        (one_reference.drop_room)
  );

  dnd_dma_queue_mutant #(
      .BUILD(BUILD_ONE)
  ) u_one_mutant (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .arrival_valid_i    (arrival_valid_i),
      .arrival_i          (arrival_i),
      .completion_valid_i (one_valid),
      .completion_i       (one_completion),
      .fill_drop_i        (fill_drop_i),
      .fill_buffer_i      (fill_buffer_i),
      .head_valid_o       (one_mutant.head_valid),
      .head_o             (one_mutant.head),
      .head_completion_o  (one_mutant.head_completion),
      .head_fill_dropped_o(one_mutant.head_fill_dropped),
      .pop_i              (pop_i),
      .release_i          (release_i),
      .release_buffer_i   (release_buffer_i),
      .overflow_o         (one_mutant.overflow),
      .drop_room_o        (one_mutant.drop_room)
  );

  dnd_dma_queue #(
      .BUILD(BUILD_SMALL)
  ) u_two_reference (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .arrival_valid_i    (arrival_valid_i),
      .arrival_i          (arrival_i),
      .completion_valid_i (completion_valid_i),
      .completion_i       (completion_i),
      .fill_drop_i        (fill_drop_i),
      .fill_buffer_i      (fill_buffer_i),
      .head_valid_o       (two_reference.head_valid),
      .head_o             (two_reference.head),
      .head_completion_o  (two_reference.head_completion),
      .head_fill_dropped_o(two_reference.head_fill_dropped),
      .pop_i              (pop_i),
      .release_i          (release_i),
      .release_buffer_i   (release_buffer_i),
      .overflow_o         (two_reference.overflow),
      .drop_room_o        (two_reference.drop_room)
  );

  dnd_dma_queue_mutant #(
      .BUILD(BUILD_SMALL)
  ) u_two_mutant (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .arrival_valid_i    (arrival_valid_i),
      .arrival_i          (arrival_i),
      .completion_valid_i (completion_valid_i),
      .completion_i       (completion_i),
      .fill_drop_i        (fill_drop_i),
      .fill_buffer_i      (fill_buffer_i),
      .head_valid_o       (two_mutant.head_valid),
      .head_o             (two_mutant.head),
      .head_completion_o  (two_mutant.head_completion),
      .head_fill_dropped_o(two_mutant.head_fill_dropped),
      .pop_i              (pop_i),
      .release_i          (release_i),
      .release_buffer_i   (release_buffer_i),
      .overflow_o         (two_mutant.overflow),
      .drop_room_o        (two_mutant.drop_room)
  );

  assign ports_match_o = one_reference == one_mutant && two_reference == two_mutant;

  // Compare the registers of each pair
  logic one_match;
  logic two_match;

  assign one_match = u_one_reference.write_q == u_one_mutant.write_q
                  && u_one_reference.read_q == u_one_mutant.read_q
                  && u_one_reference.level_q == u_one_mutant.level_q
                  && u_one_reference.drop_level_q == u_one_mutant.drop_level_q
                  && u_one_reference.drop_room_q == u_one_mutant.drop_room_q
                  && u_one_reference.head_q == u_one_mutant.head_q
                  && u_one_reference.done_q == u_one_mutant.done_q
                  && u_one_reference.fill_dropped_q == u_one_mutant.fill_dropped_q;

  assign two_match = u_two_reference.write_q == u_two_mutant.write_q
                  && u_two_reference.read_q == u_two_mutant.read_q
                  && u_two_reference.level_q == u_two_mutant.level_q
                  && u_two_reference.drop_level_q == u_two_mutant.drop_level_q
                  && u_two_reference.drop_room_q == u_two_mutant.drop_room_q
                  && u_two_reference.head_q == u_two_mutant.head_q
                  && u_two_reference.done_q == u_two_mutant.done_q
                  && u_two_reference.fill_dropped_q == u_two_mutant.fill_dropped_q;

  // Compare the arrays entry by entry
  logic array_match;

  always_comb begin
    array_match = 1'b1;
    for (int entry = 0; entry < u_one_reference.DEPTH; entry++) begin
      array_match &= u_one_reference.entries_q[entry] == u_one_mutant.entries_q[entry]
          && u_two_reference.entries_q[entry] == u_two_mutant.entries_q[entry]
          && u_one_reference.settings_q[entry] == u_one_mutant.settings_q[entry]
          && u_two_reference.settings_q[entry] == u_two_mutant.settings_q[entry];
    end
    for (int buffer = 0; buffer < BUF_COUNT; buffer++) begin
      array_match &= u_one_reference.completions_q[buffer] == u_one_mutant.completions_q[buffer]
          && u_two_reference.completions_q[buffer] == u_two_mutant.completions_q[buffer];
    end
  end

  assign state_match_o = one_match && two_match && array_match;

endmodule

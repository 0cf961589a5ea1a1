// Engine occupancy and pass-1 wait proof harness

module dnd_formal_engine (
    input logic          clk_i,
    input logic          rst_ni,
    input logic          first_job_valid_i,
    input dnd_pkg::job_t first_job_i,
    input logic          job_valid_i,
    input dnd_pkg::job_t job_i,
    input logic          result_ready_i
);

  import dnd_pkg::*;

  localparam int unsigned LANES = BUILD_SMALL.chien_lanes;
  localparam int unsigned ROW_GROUPS = (BUILD_SMALL.cols + LANES - 1) / LANES;
  localparam int unsigned COL_GROUPS = (BUILD_SMALL.rows + LANES - 1) / LANES;
  localparam int unsigned KES_WAIT = BUILD_SMALL.col_parity > BUILD_SMALL.row_parity ?
      BUILD_SMALL.col_parity : BUILD_SMALL.row_parity;
  localparam int unsigned CHIEN_WAIT = COL_GROUPS > ROW_GROUPS ? COL_GROUPS : ROW_GROUPS;

  logic first_job_ready;
  logic job_ready;
  logic first_room;
  logic first_place_valid;
  logic first_place_pop;
  logic solver_running;
  logic solver_accept;
  logic solver_ready;
  logic solver_row;
  logic chien_running;
  logic chien_accept;
  logic chien_ready;
  logic chien_row;

  dnd_formal_engine_dut u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .first_job_valid_i   (first_job_valid_i),
      .first_job_i         (first_job_i),
      .job_valid_i         (job_valid_i),
      .job_i               (job_i),
      .result_ready_i      (result_ready_i),
      .first_job_ready_o   (first_job_ready),
      .job_ready_o         (job_ready),
      .first_result_valid_o(),
      .result_valid_o      (),
      .first_room_o        (first_room),
      .first_place_valid_o (first_place_valid),
      .first_place_pop_o   (first_place_pop),
      .solver_running_o    (solver_running),
      .solver_accept_o     (solver_accept),
      .solver_ready_o      (solver_ready),
      .solver_row_o        (solver_row),
      .chien_running_o     (chien_running),
      .chien_accept_o      (chien_accept),
      .chien_ready_o       (chien_ready),
      .chien_row_o         (chien_row)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Hold each offered job until it is taken
  logic first_held_q;
  logic later_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_held_q <= 1'b0;
      later_held_q <= 1'b0;
    end else begin
      first_held_q <= first_job_valid_i && !first_job_ready;
      later_held_q <= job_valid_i && !job_ready;
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (first_held_q) assume (first_job_valid_i);
      if (later_held_q) assume (job_valid_i);
      assume (first_job_i.kind == CW_ROW);
    end
  end

  // Count the cycles each stage has left on its word
  logic [3:0] solver_left_q;
  logic [3:0] chien_left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      solver_left_q <= '0;
      chien_left_q  <= '0;
    end else begin
      if (solver_accept) begin
        solver_left_q <= 4'(solver_row ? BUILD_SMALL.row_parity - 1 : BUILD_SMALL.col_parity - 1);
      end else if (solver_left_q != '0) begin
        solver_left_q <= solver_left_q - 1'b1;
      end
      if (chien_accept) begin
        chien_left_q <= 4'(chien_row ? ROW_GROUPS - 1 : COL_GROUPS - 1);
      end else if (chien_left_q != '0) begin
        chien_left_q <= chien_left_q - 1'b1;
      end
    end
  end

  // Count the cycles a pass-1 word has waited at each stage
  logic [3:0] solver_wait_q;
  logic [3:0] chien_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      solver_wait_q <= '0;
      chien_wait_q  <= '0;
    end else begin
      solver_wait_q <= first_job_valid_i && first_room && !first_job_ready ?
          solver_wait_q + 1'b1 : '0;
      chien_wait_q <= first_place_valid && !first_place_pop ? chien_wait_q + 1'b1 : '0;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // Occupy the solver for exactly the parity count and the Chien search for its lane groups
      a_solver_occupancy : assert (solver_ready == (solver_running && solver_left_q == '0));
      a_chien_occupancy : assert (chien_ready == (chien_running && chien_left_q == '0));

      // Take a pass-1 word into each stage within one word of the other class
      a_solver_wait : assert (solver_wait_q < 4'(KES_WAIT));
      a_chien_wait : assert (chien_wait_q < 4'(CHIEN_WAIT));
    end
  end

endmodule

// Ingest row syndromes and flags

module dnd_ingest_row_syndrome #(
    parameter dnd_pkg::build_t BUILD = dnd_pkg::BUILD_DEFAULT,
    parameter type placed_byte_t = dnd_ingest_pkg::placed_byte_t,
    parameter type row_end_t = dnd_ingest_pkg::row_end_t,
    parameter type row_event_t = dnd_ingest_pkg::row_event_t,
    parameter type syndromes_t = dnd_pkg::syndromes_t,
    parameter type row_info_t = dnd_pkg::row_info_t
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         placed_valid_i,
    // Row and bank travel with the row ends instead.
    // verilator lint_off UNUSEDSIGNAL
    input  placed_byte_t placed_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         before_valid_i,
    input  row_end_t     before_i,
    input  logic         after_valid_i,
    input  row_end_t     after_i,
    output logic         event_valid_o,
    output row_event_t   event_o
);

  localparam int unsigned COLS = BUILD.cols;
  localparam int unsigned PARITY = BUILD.row_parity;
  localparam int unsigned LANES = dnd_pkg::MAX_PARITY;
  localparam int unsigned SYM_W = dnd_pkg::SYM_W;
  localparam int unsigned COUNT_W = dnd_pkg::COUNT_W;

  typedef logic [LANES-1:0][SYM_W-1:0] lanes_t;

  // Weight of column 0 is alpha^(j*(COLS-1)); each column steps by alpha^-j
  function automatic lanes_t first_weights();
    lanes_t weights = '0;
    for (int lane = 0; lane < int'(PARITY); lane++) begin
      weights[lane] = dnd_pkg::gf_pow_alpha(lane * (COLS - 1));
    end
    return weights;
  endfunction

  function automatic lanes_t step_weights();
    lanes_t weights = '0;
    for (int lane = 0; lane < int'(PARITY); lane++) begin
      weights[lane] = dnd_pkg::gf_pow_alpha(255 - lane);
    end
    return weights;
  endfunction

  localparam lanes_t FIRST_WEIGHT = first_weights();
  localparam lanes_t STEP_WEIGHT = step_weights();

  logic       row_start;
  lanes_t     weight;
  lanes_t     weight_next_q;
  lanes_t     product;
  syndromes_t syndrome_q;
  syndromes_t syndrome_d;
  row_info_t  info_q;
  row_info_t  info_d;

  row_event_t before_event;
  row_event_t after_event;

  assign row_start = placed_valid_i && placed_i.col == '0;

  // Weight the byte by its column
  always_comb begin
    weight = row_start ? FIRST_WEIGHT : weight_next_q;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      product[lane] = lane < int'(PARITY) ? dnd_pkg::gf_mul(placed_i.data, weight[lane]) : '0;
    end
  end

  // Accumulate syndromes and flags of the open row
  always_comb begin
    syndrome_d = syndrome_q;
    info_d     = info_q;
    if (placed_valid_i) begin
      if (row_start) begin
        syndrome_d = '0;
        info_d     = '0;
      end
      syndrome_d = syndrome_d ^ syndromes_t'(product);
      if (placed_i.erasure) begin
        if (info_d.flag_count < COUNT_W'(PARITY)) begin
          info_d.flag_pos[info_d.flag_count] = placed_i.col;
          info_d.flag_count = info_d.flag_count + 1'b1;
        end else begin
          info_d.overflow = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_next_q <= '0;
      syndrome_q    <= '0;
      info_q        <= '0;
    end else if (placed_valid_i) begin
      for (int lane = 0; lane < int'(LANES); lane++) begin
        weight_next_q[lane] <= dnd_pkg::gf_mul(weight[lane], STEP_WEIGHT[lane]);
      end
      syndrome_q <= syndrome_d;
      info_q     <= info_d;
    end
  end

  // A row ended by a mark excludes this byte, a row ended by tlast includes it
  assign before_event = '{frame: before_i, syndrome: syndrome_q, info: info_q};
  assign after_event  = '{frame: after_i, syndrome: syndrome_d, info: info_d};

  // Issue the row end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_o <= 1'b0;
      event_o       <= '0;
    end else begin
      event_valid_o <= before_valid_i || after_valid_i;
      if (before_valid_i) begin
        event_o <= before_event;
      end else if (after_valid_i) begin
        event_o <= after_event;
      end
    end
  end

  // Assertions
  a_one_row_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(before_valid_i && after_valid_i));
  a_flags_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(info_q.flag_count) <= PARITY);
  a_before_not_placed_mid_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      before_valid_i && placed_valid_i |-> row_start);

endmodule

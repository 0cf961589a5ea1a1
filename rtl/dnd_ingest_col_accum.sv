// Ingest column syndrome accumulator

module dnd_ingest_col_accum #(
    parameter dnd_pkg::build_t BUILD = dnd_pkg::BUILD_DEFAULT,
    parameter type release_t = dnd_ingest_pkg::release_t,
    parameter type syndromes_t = dnd_pkg::syndromes_t
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Released bytes with their fixes
    input  logic                                 in_valid_i,
    // Buffer address and block end are the writer's.
    // verilator lint_off UNUSEDSIGNAL
    input  release_t                             in_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       [     dnd_pkg::SYM_W-1:0] in_data_i,
    // Filling bank of the syndrome store
    output logic                                 col_rd_valid_o,
    output logic       [    dnd_pkg::BANK_W-1:0] col_rd_bank_o,
    output logic       [   dnd_pkg::INDEX_W-1:0] col_rd_index_o,
    input  syndromes_t                           col_rd_data_i,
    output logic                                 col_wr_valid_o,
    output logic       [    dnd_pkg::BANK_W-1:0] col_wr_bank_o,
    output logic       [   dnd_pkg::INDEX_W-1:0] col_wr_index_o,
    output syndromes_t                           col_wr_data_o,
    output logic       [dnd_pkg::BANK_COUNT-1:0] busy_o
);

  localparam int unsigned ROWS = BUILD.rows;
  localparam int unsigned PARITY = BUILD.col_parity;
  localparam int unsigned LANES = dnd_pkg::MAX_PARITY;
  localparam int unsigned SYM_W = dnd_pkg::SYM_W;
  localparam int unsigned INDEX_W = dnd_pkg::INDEX_W;
  localparam int unsigned PRODUCT_W = 2 * SYM_W;

  typedef logic [LANES-1:0][SYM_W-1:0] lanes_t;

  typedef struct packed {
    logic                       valid;
    logic [dnd_pkg::BANK_W-1:0] bank;
    logic [INDEX_W-1:0]         col;
    logic [SYM_W-1:0]           data;
    lanes_t                     lanes;
  } stage_t;

  // Reduce an exponent modulo 255; 256 is congruent to 1
  function automatic logic [SYM_W-1:0] mod255(logic [PRODUCT_W-1:0] value);
    logic [SYM_W:0] folded;
    folded = (SYM_W + 1)'(value[SYM_W-1:0]) + (SYM_W + 1)'(value[PRODUCT_W-1:SYM_W]);
    if (folded >= (SYM_W + 1)'(255)) begin
      folded = folded - (SYM_W + 1)'(255);
    end
    return folded[SYM_W-1:0];
  endfunction

  logic       [          SYM_W-1:0] distance;
  lanes_t                           exponent;
  stage_t                           exponent_q;
  stage_t                           weight_q;
  logic                             product_valid_q;
  logic       [dnd_pkg::BANK_W-1:0] product_bank_q;
  logic       [        INDEX_W-1:0] product_col_q;
  lanes_t                           product_lanes_q;
  lanes_t                           weight;
  lanes_t                           product;
  syndromes_t                       previous;
  logic                             last_valid_q;
  logic       [dnd_pkg::BANK_W-1:0] last_bank_q;
  logic       [        INDEX_W-1:0] last_col_q;
  syndromes_t                       last_data_q;

  // Weight of row r for lane j is alpha^(j*(ROWS-1-r))
  assign distance = SYM_W'(ROWS - 1) - in_i.row;

  always_comb begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      exponent[lane] = lane < int'(PARITY) ? mod255(PRODUCT_W'(distance) * PRODUCT_W'(lane)) : '0;
    end
  end

  always_comb begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      weight[lane] = lane < int'(PARITY) ? dnd_pkg::gf_exp(exponent_q.lanes[lane]) : '0;
    end
  end

  always_comb begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      product[lane] = dnd_pkg::gf_mul(weight_q.data, weight_q.lanes[lane]);
    end
  end

  // Exponent, weight and product stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exponent_q      <= '0;
      weight_q        <= '0;
      product_valid_q <= 1'b0;
      product_bank_q  <= '0;
      product_col_q   <= '0;
      product_lanes_q <= '0;
    end else begin
      exponent_q.valid <= in_valid_i && in_i.has_byte;
      weight_q.valid   <= exponent_q.valid;
      product_valid_q  <= weight_q.valid;
      if (in_valid_i && in_i.has_byte) begin
        exponent_q.bank  <= in_i.bank;
        exponent_q.col   <= in_i.col;
        exponent_q.data  <= in_data_i ^ in_i.fix;
        exponent_q.lanes <= exponent;
      end
      if (exponent_q.valid) begin
        weight_q.bank  <= exponent_q.bank;
        weight_q.col   <= exponent_q.col;
        weight_q.data  <= exponent_q.data;
        weight_q.lanes <= weight;
      end
      if (weight_q.valid) begin
        product_bank_q  <= weight_q.bank;
        product_col_q   <= weight_q.col;
        product_lanes_q <= product;
      end
    end
  end

  // Read the column entry while the product is formed
  assign col_rd_valid_o = weight_q.valid;
  assign col_rd_bank_o = weight_q.bank;
  assign col_rd_index_o = weight_q.col;

  // The entry written last cycle reads stale, so take it from the write register
  assign previous = last_valid_q && last_bank_q == product_bank_q && last_col_q == product_col_q
                  ? last_data_q : col_rd_data_i;

  assign col_wr_valid_o = product_valid_q;
  assign col_wr_bank_o = product_bank_q;
  assign col_wr_index_o = product_col_q;
  assign col_wr_data_o = previous ^ syndromes_t'(product_lanes_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_bank_q  <= '0;
      last_col_q   <= '0;
      last_data_q  <= '0;
    end else begin
      last_valid_q <= product_valid_q;
      if (product_valid_q) begin
        last_bank_q <= product_bank_q;
        last_col_q  <= product_col_q;
        last_data_q <= col_wr_data_o;
      end
    end
  end

  for (genvar bank = 0; bank < dnd_pkg::BANK_COUNT; bank++) begin : g_busy
    assign busy_o[bank] = (exponent_q.valid && exponent_q.bank == dnd_pkg::BANK_W'(bank))
                       || (weight_q.valid && weight_q.bank == dnd_pkg::BANK_W'(bank))
                       || (product_valid_q && product_bank_q == dnd_pkg::BANK_W'(bank));
  end

  // Assertions
  a_row_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_i.has_byte |-> int'(in_i.row) < ROWS);
  a_collision_forwarded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      col_rd_valid_o && col_wr_valid_o && col_rd_bank_o == col_wr_bank_o
      && col_rd_index_o == col_wr_index_o
      |=> last_valid_q && last_bank_q == product_bank_q && last_col_q == product_col_q);
  if (PARITY < LANES) begin : g_unused_lanes
    a_unused_lanes_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        col_wr_valid_o |-> col_wr_data_o[LANES-1:PARITY] == '0);
  end

endmodule

// Two-port RAM wrapper

module dnd_ram_1r1w #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk_i,
    input  logic                     read_i,
    input  logic [$clog2(WORDS)-1:0] read_addr_i,
    output logic [        WIDTH-1:0] read_data_o,   // the cycle after a read only
    input  logic                     write_i,
    input  logic [$clog2(WORDS)-1:0] write_addr_i,
    input  logic [        WIDTH-1:0] write_data_i
);

  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam bit USE_MACRO = WORDS * WIDTH > FLOP_LIMIT_BITS;

  // Macro shapes: 128x64, 64x64 and 32x46 (area in square microns)
  localparam int unsigned SHAPES = 3;
  localparam int unsigned SHAPE_WORDS[SHAPES] = '{128, 64, 32};
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{64, 64, 46};
  localparam int unsigned SHAPE_AREA[SHAPES] = '{275, 229, 82};

  function automatic int unsigned tile_area(int unsigned tile_words, int unsigned tile_width,
                                            int unsigned area);
    return ((WORDS + tile_words - 1) / tile_words) * ((WIDTH + tile_width - 1) / tile_width) * area;
  endfunction

  // Pick the shape with the least total macro area
  function automatic int unsigned best_shape();
    int unsigned best = 0;
    int unsigned best_area = tile_area(SHAPE_WORDS[0], SHAPE_WIDTH[0], SHAPE_AREA[0]);
    for (int shape = 1; shape < SHAPES; shape++) begin
      if (tile_area(SHAPE_WORDS[shape], SHAPE_WIDTH[shape], SHAPE_AREA[shape]) < best_area) begin
        best = shape;
        best_area = tile_area(SHAPE_WORDS[shape], SHAPE_WIDTH[shape], SHAPE_AREA[shape]);
      end
    end
    return best;
  endfunction

  localparam int unsigned SHAPE = best_shape();
  localparam int unsigned TILE_WORDS = SHAPE_WORDS[SHAPE];
  localparam int unsigned TILE_WIDTH = SHAPE_WIDTH[SHAPE];
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_WORDS);
  localparam int unsigned TILE_ROWS = (WORDS + TILE_WORDS - 1) / TILE_WORDS;
  localparam int unsigned TILE_COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned SELECT_W = TILE_ROWS > 1 ? $clog2(TILE_ROWS) : 1;
  localparam int unsigned PADDED_WIDTH = TILE_COLUMNS * TILE_WIDTH;

  if (USE_MACRO) begin : g_macro

    logic [2**SELECT_W-1:0][PADDED_WIDTH-1:0] tile_rdata;
    logic [PADDED_WIDTH-1:0] padded_wdata;
    logic [SELECT_W-1:0] read_select;
    logic [SELECT_W-1:0] write_select;
    logic [SELECT_W-1:0] read_select_q;
    logic [TILE_ADDR_W-1:0] read_row;
    logic [TILE_ADDR_W-1:0] write_row;
    logic collision;

    // Split the addresses into tile row and word
    if (TILE_ROWS > 1) begin : g_split
      assign read_select  = SELECT_W'(read_addr_i >> TILE_ADDR_W);
      assign write_select = SELECT_W'(write_addr_i >> TILE_ADDR_W);
      assign read_row     = read_addr_i[TILE_ADDR_W-1:0];
      assign write_row    = write_addr_i[TILE_ADDR_W-1:0];
    end else begin : g_single
      assign read_select  = '0;
      assign write_select = '0;
      assign read_row     = TILE_ADDR_W'(read_addr_i);
      assign write_row    = TILE_ADDR_W'(write_addr_i);
    end

    assign padded_wdata = PADDED_WIDTH'(write_data_i);

    // The libraries define neither the read data nor the write when a read meets a write of the
    // same word. Drop such a read so that the macro never sees one, which leaves its data unknown.
    // The write mask is assumed active high, which the libraries do not state either.
    assign collision = read_i && write_i && read_addr_i == write_addr_i;

    for (genvar tile_row = 0; tile_row < TILE_ROWS; tile_row++) begin : g_row
      logic read_enable;
      logic write_enable;

      assign read_enable  = read_i && !collision && read_select == SELECT_W'(tile_row);
      assign write_enable = write_i && write_select == SELECT_W'(tile_row);

      for (genvar tile_column = 0; tile_column < TILE_COLUMNS; tile_column++) begin : g_column
        localparam int unsigned LSB = tile_column * TILE_WIDTH;

        logic [TILE_WIDTH-1:0] rdata;

`ifdef SYNTHESIS
        if (SHAPE == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (read_row),
              .rdata_out(rdata),
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (write_row),
              .wdata_in (padded_wdata[LSB+:TILE_WIDTH]),
              .wmask_in ('1)
          );
        end else if (SHAPE == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (read_row),
              .rdata_out(rdata),
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (write_row),
              .wdata_in (padded_wdata[LSB+:TILE_WIDTH]),
              .wmask_in ('1)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (read_row),
              .rdata_out(rdata),
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (write_row),
              .wdata_in (padded_wdata[LSB+:TILE_WIDTH]),
              .wmask_in ('1)
          );
        end
`else
        dnd_fakeregfile #(
            .WORDS(TILE_WORDS),
            .WIDTH(TILE_WIDTH)
        ) u_macro (
            .rclk     (clk_i),
            .ren_in   (read_enable),
            .raddr_in (read_row),
            .rdata_out(rdata),
            .wclk     (clk_i),
            .wen_in   (write_enable),
            .waddr_in (write_row),
            .wdata_in (padded_wdata[LSB+:TILE_WIDTH]),
            .wmask_in ('1)
        );
`endif

        assign tile_rdata[tile_row][LSB+:TILE_WIDTH] = rdata;
      end
    end

    // Tie off the select codes past the last tile row
    for (genvar spare = TILE_ROWS; spare < 2 ** SELECT_W; spare++) begin : g_spare
      assign tile_rdata[spare] = '0;
    end

    // Remember which tile row answers the last read
    always_ff @(posedge clk_i) begin
      if (read_i) begin
        read_select_q <= read_select;
      end
    end

    assign read_data_o = tile_rdata[read_select_q][WIDTH-1:0];

  end else begin : g_flops

    logic [WIDTH-1:0] memory[WORDS];
    logic [WIDTH-1:0] read_word;
    logic [WIDTH-1:0] read_data_q;

    // Write one word, read the old contents
    always_ff @(posedge clk_i) begin
      for (int word = 0; word < WORDS; word++) begin
        if (write_i && write_addr_i == ADDR_W'(word)) begin
          memory[word] <= write_data_i;
        end
      end
    end

    // Select the read word by compares
    // WORDS need not be a power of two, so an address never indexes the array directly.
    always_comb begin
      read_word = '0;
      for (int word = 0; word < WORDS; word++) begin
        read_word |= {WIDTH{read_addr_i == ADDR_W'(word)}} & memory[word];
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_i) begin
        read_data_q <= read_word;
      end
    end

    assign read_data_o = read_data_q;

  end

  // Elaboration checks
  initial begin
    assert (WORDS >= 2)
    else $error("dnd_ram_1r1w needs at least two words");
  end

  // Accesses stay inside the array
  a_read_in_range :
  assert property (@(posedge clk_i) read_i |-> int'(read_addr_i) < WORDS);
  a_write_in_range :
  assert property (@(posedge clk_i) write_i |-> int'(write_addr_i) < WORDS);

endmodule

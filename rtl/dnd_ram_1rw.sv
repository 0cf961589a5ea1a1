// One-port RAM wrapper

module dnd_ram_1rw #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned WIDTH = 128
) (
    input  logic                     clk_i,
    input  logic                     req_i,    // one access per cycle
    input  logic                     write_i,
    input  logic [$clog2(WORDS)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o   // the cycle after a read only
);

  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam int unsigned MACRO_WORDS = 256;
  localparam int unsigned MACRO_WIDTH = 128;
  localparam int unsigned NARROW_WIDTH = 32;
  localparam int unsigned MACRO_ADDR_W = 8;
  localparam bit USE_MACRO = WORDS * WIDTH > FLOP_LIMIT_BITS;
  localparam int unsigned MACRO_ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int unsigned REMAINDER = WIDTH % MACRO_WIDTH;
  // A remainder of up to 32 bits, such as the check bits of a buffer word, takes a narrow macro
  localparam bit USE_NARROW = REMAINDER != 0 && REMAINDER <= NARROW_WIDTH;
  localparam int unsigned MACRO_COLUMNS = USE_NARROW ? WIDTH / MACRO_WIDTH
                                                     : (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned SELECT_W = MACRO_ROWS > 1 ? $clog2(MACRO_ROWS) : 1;
  localparam int unsigned PADDED_WIDTH = MACRO_COLUMNS * MACRO_WIDTH + (USE_NARROW ? NARROW_WIDTH : 0);

  if (USE_MACRO) begin : g_macro

    logic [2**SELECT_W-1:0][PADDED_WIDTH-1:0] macro_rdata;
    logic [PADDED_WIDTH-1:0] padded_wdata;
    logic [SELECT_W-1:0] select;
    logic [SELECT_W-1:0] read_select_q;
    logic [MACRO_ADDR_W-1:0] row;

    // Split the address into macro row and word
    if (MACRO_ROWS > 1) begin : g_split
      assign select = SELECT_W'(addr_i >> MACRO_ADDR_W);
      assign row    = addr_i[MACRO_ADDR_W-1:0];
    end else begin : g_single
      assign select = '0;
      assign row    = MACRO_ADDR_W'(addr_i);
    end

    assign padded_wdata = PADDED_WIDTH'(wdata_i);

    for (genvar macro_row = 0; macro_row < MACRO_ROWS; macro_row++) begin : g_row
      logic enable;

      assign enable = req_i && select == SELECT_W'(macro_row);

      for (genvar macro_column = 0; macro_column < MACRO_COLUMNS; macro_column++) begin : g_column
        localparam int unsigned LSB = macro_column * MACRO_WIDTH;

`ifdef SYNTHESIS
        fakeram_256x128 u_macro (
            .clk    (clk_i),
            .ce_in  (enable),
            .we_in  (write_i),
            .addr_in(row),
            .wd_in  (padded_wdata[LSB+:MACRO_WIDTH]),
            .rd_out (macro_rdata[macro_row][LSB+:MACRO_WIDTH])
        );
`else
        dnd_fakeram #(
            .WIDTH(MACRO_WIDTH)
        ) u_macro (
            .clk    (clk_i),
            .ce_in  (enable),
            .we_in  (write_i),
            .addr_in(row),
            .wd_in  (padded_wdata[LSB+:MACRO_WIDTH]),
            .rd_out (macro_rdata[macro_row][LSB+:MACRO_WIDTH])
        );
`endif
      end

      if (USE_NARROW) begin : g_narrow
        localparam int unsigned LSB = MACRO_COLUMNS * MACRO_WIDTH;

`ifdef SYNTHESIS
        fakeram7_256x32 u_macro (
            .clk    (clk_i),
            .ce_in  (enable),
            .we_in  (write_i),
            .addr_in(row),
            .wd_in  (padded_wdata[LSB+:NARROW_WIDTH]),
            .rd_out (macro_rdata[macro_row][LSB+:NARROW_WIDTH])
        );
`else
        dnd_fakeram #(
            .WIDTH(NARROW_WIDTH)
        ) u_macro (
            .clk    (clk_i),
            .ce_in  (enable),
            .we_in  (write_i),
            .addr_in(row),
            .wd_in  (padded_wdata[LSB+:NARROW_WIDTH]),
            .rd_out (macro_rdata[macro_row][LSB+:NARROW_WIDTH])
        );
`endif
      end
    end

    // Tie off the select codes past the last macro row
    for (genvar spare = MACRO_ROWS; spare < 2 ** SELECT_W; spare++) begin : g_spare
      assign macro_rdata[spare] = '0;
    end

    // Remember which macro row answers the last read
    always_ff @(posedge clk_i) begin
      if (req_i && !write_i) begin
        read_select_q <= select;
      end
    end

    assign rdata_o = macro_rdata[read_select_q][WIDTH-1:0];

  end else begin : g_flops

    logic [WIDTH-1:0] memory  [WORDS];
    logic [WIDTH-1:0] rdata_q;

    // Write or read one word
    always_ff @(posedge clk_i) begin
      if (req_i && write_i) begin
        memory[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !write_i) begin
        rdata_q <= memory[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end

  // Elaboration checks
  initial begin
    assert (WORDS >= 2)
    else $error("dnd_ram_1rw needs at least two words");
  end

  // Accesses stay inside the array
  a_address_in_range :
  assert property (@(posedge clk_i) req_i |-> int'(addr_i) < WORDS);

endmodule

// Memory wrapper, FIFO and synchronizer testbench

module tb_storage_parts;

  localparam int unsigned CYCLES = 50_000;
  localparam int unsigned WATCHDOG_CYCLES = 60_000;

  // Shapes: macro rows with a padded word, flops, buffer words with check bits, and macro tiles
  localparam int unsigned WIDE_WORDS = 600;
  localparam int unsigned WIDE_WIDTH = 80;
  localparam int unsigned SMALL_WORDS = 64;
  localparam int unsigned SMALL_WIDTH = 16;
  localparam int unsigned CODE_WORDS = 512;
  localparam int unsigned CODE_WIDTH = dnd_pkg::BUF_CODE_W;
  localparam int unsigned MACRO_WORDS = 256;
  localparam int unsigned FILE_WORDS = 182;
  localparam int unsigned FILE_WIDTH = 128;
  localparam int unsigned FLOP_FILE_WORDS = 100;
  localparam int unsigned FLOP_FILE_WIDTH = 20;
  localparam int unsigned FIFO_DEPTH = 5;

  typedef logic [15:0] fifo_data_t;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // One-port RAMs
  logic                           wide_req;
  logic                           wide_write;
  logic [ $clog2(WIDE_WORDS)-1:0] wide_addr;
  logic [         WIDE_WIDTH-1:0] wide_wdata;
  logic [         WIDE_WIDTH-1:0] wide_rdata;
  logic                           small_req;
  logic                           small_write;
  logic [$clog2(SMALL_WORDS)-1:0] small_addr;
  logic [        SMALL_WIDTH-1:0] small_wdata;
  logic [        SMALL_WIDTH-1:0] small_rdata;
  logic                           code_req;
  logic                           code_write;
  logic [ $clog2(CODE_WORDS)-1:0] code_addr;
  logic [         CODE_WIDTH-1:0] code_wdata;
  logic [         CODE_WIDTH-1:0] code_rdata;

  dnd_ram_1rw #(
      .WORDS(WIDE_WORDS),
      .WIDTH(WIDE_WIDTH)
  ) u_wide (
      .clk_i  (clk),
      .req_i  (wide_req),
      .write_i(wide_write),
      .addr_i (wide_addr),
      .wdata_i(wide_wdata),
      .rdata_o(wide_rdata)
  );

  dnd_ram_1rw #(
      .WORDS(SMALL_WORDS),
      .WIDTH(SMALL_WIDTH)
  ) u_small (
      .clk_i  (clk),
      .req_i  (small_req),
      .write_i(small_write),
      .addr_i (small_addr),
      .wdata_i(small_wdata),
      .rdata_o(small_rdata)
  );

  // Buffer words with check bits, two macro rows deep
  dnd_ram_1rw #(
      .WORDS(CODE_WORDS),
      .WIDTH(CODE_WIDTH)
  ) u_code (
      .clk_i  (clk),
      .req_i  (code_req),
      .write_i(code_write),
      .addr_i (code_addr),
      .wdata_i(code_wdata),
      .rdata_o(code_rdata)
  );

  // Read a buffer word back from its data and check-bit macros
  function automatic logic [CODE_WIDTH-1:0] stored_code(int unsigned addr);
    int unsigned row = addr % MACRO_WORDS;
    if (addr < MACRO_WORDS) begin
      return {
        u_code.g_macro.g_row[0].g_narrow.u_macro.memory[row][dnd_pkg::BUF_CHECK_W-1:0],
        u_code.g_macro.g_row[0].g_column[0].u_macro.memory[row]
      };
    end
    return {
      u_code.g_macro.g_row[1].g_narrow.u_macro.memory[row][dnd_pkg::BUF_CHECK_W-1:0],
      u_code.g_macro.g_row[1].g_column[0].u_macro.memory[row]
    };
  endfunction

  // Two-port RAMs
  logic                               file_read;
  logic [     $clog2(FILE_WORDS)-1:0] file_read_addr;
  logic [             FILE_WIDTH-1:0] file_read_data;
  logic                               file_write;
  logic [     $clog2(FILE_WORDS)-1:0] file_write_addr;
  logic [             FILE_WIDTH-1:0] file_write_data;
  logic                               flop_read;
  logic [$clog2(FLOP_FILE_WORDS)-1:0] flop_read_addr;
  logic [        FLOP_FILE_WIDTH-1:0] flop_read_data;
  logic                               flop_write;
  logic [$clog2(FLOP_FILE_WORDS)-1:0] flop_write_addr;
  logic [        FLOP_FILE_WIDTH-1:0] flop_write_data;

  dnd_ram_1r1w #(
      .WORDS(FILE_WORDS),
      .WIDTH(FILE_WIDTH)
  ) u_file (
      .clk_i       (clk),
      .read_i      (file_read),
      .read_addr_i (file_read_addr),
      .read_data_o (file_read_data),
      .write_i     (file_write),
      .write_addr_i(file_write_addr),
      .write_data_i(file_write_data)
  );

  dnd_ram_1r1w #(
      .WORDS(FLOP_FILE_WORDS),
      .WIDTH(FLOP_FILE_WIDTH)
  ) u_flop_file (
      .clk_i       (clk),
      .read_i      (flop_read),
      .read_addr_i (flop_read_addr),
      .read_data_o (flop_read_data),
      .write_i     (flop_write),
      .write_addr_i(flop_write_addr),
      .write_data_i(flop_write_data)
  );

  // FIFO
  logic                                  push_valid;
  logic                                  push_ready;
  fifo_data_t                            push_data;
  logic                                  pop_valid;
  logic                                  pop_ready;
  fifo_data_t                            pop_data;
  logic       [$clog2(FIFO_DEPTH+1)-1:0] count;

  dnd_fifo #(
      .DEPTH (FIFO_DEPTH),
      .data_t(fifo_data_t)
  ) u_fifo (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  // Synchronizers
  logic async_in;
  logic synced;
  logic async_reset_n;
  logic synced_reset_n;

  dnd_sync #(
      .STAGES     (3),
      .RESET_VALUE(1'b1)
  ) u_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (async_in),
      .q_o   (synced)
  );

  dnd_reset_sync u_reset_sync (
      .clk_i (clk),
      .rst_ni(async_reset_n),
      .rst_no(synced_reset_n)
  );

  // Reference state
  logic        [     WIDE_WIDTH-1:0] wide_model        [int unsigned];
  logic        [    SMALL_WIDTH-1:0] small_model       [int unsigned];
  logic        [     CODE_WIDTH-1:0] code_model        [int unsigned];
  logic        [     FILE_WIDTH-1:0] file_model        [int unsigned];
  logic        [FLOP_FILE_WIDTH-1:0] flop_model        [int unsigned];
  fifo_data_t                        fifo_model        [$];
  logic                              sync_history      [$];
  logic                              reset_history     [$];

  logic        [     WIDE_WIDTH-1:0] wide_expected;
  logic        [    SMALL_WIDTH-1:0] small_expected;
  logic        [     CODE_WIDTH-1:0] code_expected;
  logic        [     CODE_WIDTH-1:0] code_stored;
  int unsigned                       code_stored_addr;
  logic        [     FILE_WIDTH-1:0] file_expected;
  logic        [FLOP_FILE_WIDTH-1:0] flop_expected;
  logic        [     FILE_WIDTH-1:0] file_written;
  bit                                wide_known;
  bit                                wide_spoilt;
  bit                                small_known;
  bit                                code_known;
  bit                                code_spoilt;
  bit                                code_check_stored;
  bit                                file_expect;
  bit                                file_spoilt;
  bit                                file_collision;
  bit                                flop_expect;

  int unsigned                       cycle = 0;
  int unsigned                       passed = 0;
  int unsigned                       failed = 0;
  int unsigned                       full_cycles = 0;
  int unsigned                       collisions = 0;
  int unsigned                       spoilt_checks = 0;
  int unsigned                       reset_pulses = 0;
  int unsigned                       code_macro_checks [2];

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("[tb_storage_parts] cycle %0d: FAIL %s", cycle, what);
      end
    end
  endfunction

  function automatic logic [159:0] random_bits();
    return {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // Compare the outputs of this cycle
  task automatic check_outputs();
    if (wide_known) begin
      check(wide_rdata == wide_expected, $sformatf(
            "wide read %h, expected %h", wide_rdata, wide_expected));
    end
    if (wide_spoilt) begin
      spoilt_checks++;
      check(wide_rdata !== wide_expected, $sformatf(
            "wide read data %h kept after a write or idle cycle", wide_rdata));
    end
    if (small_known) begin
      check(small_rdata == small_expected, $sformatf(
            "small read %h, expected %h", small_rdata, small_expected));
    end
    if (code_known) begin
      check(code_rdata == code_expected, $sformatf(
            "buffer word read %h, expected %h", code_rdata, code_expected));
    end
    if (code_spoilt) begin
      spoilt_checks++;
      check(code_rdata !== code_expected, $sformatf(
            "buffer word read data %h kept after a write or idle cycle", code_rdata));
    end
    if (code_check_stored) begin
      code_macro_checks[code_stored_addr/MACRO_WORDS]++;
      check(stored_code(code_stored_addr) == code_stored, $sformatf(
            "buffer word %0d stored as %h in its macros, written %h",
            code_stored_addr,
            stored_code(
                code_stored_addr
            ),
            code_stored
            ));
    end
    if (file_expect) begin
      check(file_read_data == file_expected, $sformatf(
            "register file read %h, expected %h", file_read_data, file_expected));
    end
    if (file_spoilt) begin
      spoilt_checks++;
      check(file_read_data !== file_expected, $sformatf(
            "register file read data %h kept without a read", file_read_data));
    end
    if (file_collision) begin
      spoilt_checks++;
      check(file_read_data !== file_written && file_read_data !== file_expected, $sformatf(
            "register file collision read %h, a stored or written word", file_read_data));
    end
    if (flop_expect) begin
      check(flop_read_data == flop_expected, $sformatf(
            "flop file read %h, expected %h", flop_read_data, flop_expected));
    end
    check(pop_valid == (fifo_model.size() != 0), "FIFO pop_valid");
    check(push_ready == (fifo_model.size() < FIFO_DEPTH), "FIFO push_ready");
    check(int'(count) == fifo_model.size(), $sformatf(
          "FIFO count %0d, expected %0d", count, fifo_model.size()));
    if (fifo_model.size() != 0) begin
      check(pop_data == fifo_model[0], $sformatf(
            "FIFO head %h, expected %h", pop_data, fifo_model[0]));
    end
    if (sync_history.size() > 3) begin
      check(synced == sync_history[$-2], "synchronizer output three edges late");
    end
    check(async_reset_n || !synced_reset_n, "reset asserted at once");
    if (reset_history.size() > 2) begin
      check(synced_reset_n == (reset_history[$] && reset_history[$-1]),
            "reset released after two edges");
    end
  endtask

  // Drive random inputs and predict the next cycle
  task automatic random_cycle();
    wide_req = $urandom_range(1);
    wide_write = $urandom_range(1);
    wide_addr = $urandom_range(WIDE_WORDS - 1);
    wide_wdata = WIDE_WIDTH'(random_bits());
    small_req = $urandom_range(1);
    small_write = $urandom_range(1);
    small_addr = $urandom_range(SMALL_WORDS - 1);
    small_wdata = SMALL_WIDTH'(random_bits());
    code_req = $urandom_range(1);
    code_write = $urandom_range(1);
    code_addr = $urandom_range(CODE_WORDS - 1);
    code_wdata = CODE_WIDTH'(random_bits());
    file_read = $urandom_range(1);
    file_read_addr = $urandom_range(FILE_WORDS - 1);
    file_write = $urandom_range(1);
    file_write_addr = $urandom_range(3) == 0 ? file_read_addr : $urandom_range(FILE_WORDS - 1);
    file_write_data = FILE_WIDTH'(random_bits());
    flop_read = $urandom_range(1);
    flop_read_addr = $urandom_range(FLOP_FILE_WORDS - 1);
    flop_write = $urandom_range(1);
    flop_write_addr = $urandom_range(3) == 0 ? flop_read_addr : $urandom_range(FLOP_FILE_WORDS - 1);
    flop_write_data = FLOP_FILE_WIDTH'(random_bits());
    push_valid = $urandom_range(2) != 0;
    push_data = 16'($urandom());
    pop_ready = $urandom_range(2) == 0;
    async_in = $urandom_range(1);
    if ($urandom_range(99) == 0) begin
      async_reset_n = 1'b0;
      reset_pulses++;
    end else begin
      async_reset_n = 1'b1;
    end
  endtask

  // Macros define read data only in the cycle after a read that meets no write of its word.
  // Flops hold it until the next read and return the old word on a collision.
  task automatic update_model();
    if (wide_req && !wide_write) begin
      wide_known    = wide_model.exists(wide_addr);
      wide_expected = wide_known ? wide_model[wide_addr] : '0;
      wide_spoilt   = 1'b0;
    end else begin
      wide_spoilt = wide_known || wide_spoilt;
      wide_known  = 1'b0;
    end
    if (wide_req && wide_write) wide_model[wide_addr] = wide_wdata;
    if (small_req && !small_write) begin
      small_known    = small_model.exists(small_addr);
      small_expected = small_known ? small_model[small_addr] : '0;
    end
    if (small_req && small_write) small_model[small_addr] = small_wdata;
    if (code_req && !code_write) begin
      code_known    = code_model.exists(code_addr);
      code_expected = code_known ? code_model[code_addr] : '0;
      code_spoilt   = 1'b0;
    end else begin
      code_spoilt = code_known || code_spoilt;
      code_known  = 1'b0;
    end
    code_check_stored = code_req && code_write;
    if (code_check_stored) begin
      code_model[code_addr] = code_wdata;
      code_stored = code_wdata;
      code_stored_addr = code_addr;
    end

    file_collision = file_read && file_write && file_read_addr == file_write_addr;
    if (file_collision) collisions++;
    if (file_read) begin
      file_expect   = !file_collision && file_model.exists(file_read_addr);
      file_spoilt   = 1'b0;
      file_expected = file_model.exists(file_read_addr) ? file_model[file_read_addr] : '0;
      file_written  = file_write_data;
    end else begin
      file_spoilt = file_expect || file_spoilt;
      file_expect = 1'b0;
    end
    if (file_write) file_model[file_write_addr] = file_write_data;
    flop_expect = flop_read && flop_model.exists(flop_read_addr);
    if (flop_expect) flop_expected = flop_model[flop_read_addr];
    if (flop_write) flop_model[flop_write_addr] = flop_write_data;

    if (fifo_model.size() == FIFO_DEPTH) full_cycles++;
    if (pop_valid && pop_ready) void'(fifo_model.pop_front());
    if (push_valid && push_ready) fifo_model.push_back(push_data);

    sync_history.push_back(async_in);
    reset_history.push_back(async_reset_n);
  endtask

  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("[tb_storage_parts] seed %0d", seed);

    rst_n = 1'b0;
    async_reset_n = 1'b0;
    random_cycle();
    async_reset_n = 1'b0;
    wide_known = 1'b0;
    wide_spoilt = 1'b0;
    small_known = 1'b0;
    code_known = 1'b0;
    code_spoilt = 1'b0;
    code_check_stored = 1'b0;
    file_expect = 1'b0;
    file_spoilt = 1'b0;
    file_collision = 1'b0;
    flop_expect = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    update_model();

    // Random traffic on every part
    for (int unsigned count_cycles = 0; count_cycles < CYCLES; count_cycles++) begin
      @(negedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $display("[tb_storage_parts] watchdog expired at cycle %0d", cycle);
        $fatal(1);
      end
      check_outputs();
      random_cycle();
      update_model();
      if (count_cycles % 10_000 == 9_999) begin
        $display("[tb_storage_parts] cycle %0d: %0d checks", cycle, passed + failed);
      end
    end

    // Coverage of the run
    check(full_cycles > 100, $sformatf("FIFO full in %0d cycles", full_cycles));
    check(collisions > 100, $sformatf("%0d register file collisions", collisions));
    check(spoilt_checks > 1000, $sformatf("%0d checks of undefined read data", spoilt_checks));
    check(reset_pulses > 100, $sformatf("%0d reset pulses", reset_pulses));
    check(code_macro_checks[0] > 1000 && code_macro_checks[1] > 1000, $sformatf(
          "buffer words checked in their macros %0d and %0d times",
          code_macro_checks[0],
          code_macro_checks[1]
          ));

    $display("[tb_storage_parts] %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule

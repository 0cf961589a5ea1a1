// Corrector window proof harness

module dnd_formal_corrector (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                [  dnd_pkg::BUF_ID_W-1:0] buffer_i,
    input logic                                          raw_mode_i,
    input logic                                          result_valid_i,
    input dnd_pkg::result_t                              result_i,
    input logic                [dnd_pkg::BUF_CODE_W-1:0] buf_rdata_i,
    input dnd_pkg::syndromes_t                           col_rd_data_i,
    input dnd_pkg::syndromes_t                           row_rd_syndrome_i
);

  import dnd_pkg::*;

  localparam int unsigned ROW_WINDOW = 2 * BUILD_SMALL.row_parity;
  localparam int unsigned COL_WINDOW = 2 * BUILD_SMALL.col_parity;
  localparam int unsigned DONE_DELAY = 4;
  localparam int unsigned HISTORY = COL_WINDOW + DONE_DELAY;

  logic result_ready;
  logic done_valid;
  logic idle;
  logic running;
  logic accept;

  dnd_formal_corrector_dut u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .buffer_i         (buffer_i),
      .raw_mode_i       (raw_mode_i),
      .result_valid_i   (result_valid_i),
      .result_i         (result_i),
      .buf_rdata_i      (buf_rdata_i),
      .col_rd_data_i    (col_rd_data_i),
      .row_rd_syndrome_i(row_rd_syndrome_i),
      .result_ready_o   (result_ready),
      .done_valid_o     (done_valid),
      .idle_o           (idle),
      .running_o        (running)
  );

  assign accept = result_valid_i && result_ready;

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Take later-pass results only, of one kind while the corrector is busy
  cw_kind_e last_kind_q;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      last_kind_q <= result_i.kind;
    end
  end

  always_comb begin
    if (rst_ni && result_valid_i) begin
      assume (!result_i.first_pass);
      assume (idle || result_i.kind == last_kind_q);
    end
  end

  // Count the window left and keep the accepts by kind
  logic [        4:0] window_left_q;
  logic [HISTORY-1:0] row_history_q;
  logic [HISTORY-1:0] col_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_left_q <= '0;
      row_history_q <= '0;
      col_history_q <= '0;
    end else begin
      if (accept) begin
        window_left_q <= 5'(result_i.kind == CW_ROW ? ROW_WINDOW - 1 : COL_WINDOW - 1);
      end else if (window_left_q != '0) begin
        window_left_q <= window_left_q - 1'b1;
      end
      row_history_q <= {row_history_q[HISTORY-2:0], accept && result_i.kind == CW_ROW};
      col_history_q <= {col_history_q[HISTORY-2:0], accept && result_i.kind == CW_COL};
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // Take one result per window of two cycles per parity symbol
      a_window : assert (result_ready == (running && window_left_q == '0));

      // Report each codeword a fixed delay after its window
      a_done_delay :
      assert (done_valid == (row_history_q[ROW_WINDOW+DONE_DELAY-1]
          || col_history_q[COL_WINDOW+DONE_DELAY-1]));

      // Go idle exactly when nothing is in flight
      a_idle :
      assert (!idle || (row_history_q[ROW_WINDOW+DONE_DELAY-1:0] == '0
          && col_history_q[COL_WINDOW+DONE_DELAY-1:0] == '0));
      a_idle_when_empty :
      assert (idle || row_history_q[ROW_WINDOW+DONE_DELAY-1:0] != '0
          || col_history_q[COL_WINDOW+DONE_DELAY-1:0] != '0);
    end
  end

endmodule

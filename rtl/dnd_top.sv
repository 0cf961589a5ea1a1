// Dandenong-ECC decoder top level

module dnd_top #(
    parameter int unsigned ROWS = 208,
    parameter int unsigned COLS = 182,
    parameter int unsigned ROW_PARITY = 10,
    parameter int unsigned COL_PARITY = 16,
    parameter int unsigned CHIEN_LANES = 8,
    parameter int unsigned STREAMS = 8,
    parameter int unsigned AXI_DATA_WIDTH = 128,
    parameter int unsigned ENGINES = 2,
    parameter type data_req_t = dnd_pkg::data_req_t,
    parameter type header_req_t = dnd_pkg::header_req_t,
    parameter type stream_rsp_t = dnd_pkg::stream_rsp_t,
    parameter type axi_req_t = dnd_pkg::axi_req_t,
    parameter type axi_rsp_t = dnd_pkg::axi_rsp_t,
    parameter type apb_req_t = dnd_pkg::apb_req_t,
    parameter type apb_rsp_t = dnd_pkg::apb_rsp_t
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  data_req_t   data_req_i,
    output stream_rsp_t data_rsp_o,
    input  header_req_t header_req_i,
    output stream_rsp_t header_rsp_o,
    output axi_req_t    axi_req_o,
    input  axi_rsp_t    axi_rsp_i,
    input  apb_req_t    apb_req_i,
    output apb_rsp_t    apb_rsp_o,
    output logic        irq_o,
    input  logic        sync_i
);

  import dnd_pkg::*;

  localparam build_t BUILD = '{
      rows: ROWS,
      cols: COLS,
      row_parity: ROW_PARITY,
      col_parity: COL_PARITY,
      chien_lanes: CHIEN_LANES,
      streams: STREAMS,
      engines: ENGINES
  };

  // Reset release
  logic rst_n;

  dnd_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Configuration and time
  cfg_t                                             cfg;
  time_t                                            now;
  time_t                                            timebase_load;
  logic                                             block_open;
  logic                                             block_end;
  logic                                             drop_room;

  // Buffer pool ownership
  logic                                             free_valid;
  logic           [   BUF_ID_W-1:0]                 free_buffer;
  logic                                             alloc;
  logic                                             fill_done;
  logic                                             fill_drop;
  logic           [   BUF_ID_W-1:0]                 fill_buffer;
  logic           [MAX_ENGINES-1:0]                 decode_done;
  logic           [MAX_ENGINES-1:0][  BUF_ID_W-1:0] decode_buffer;
  logic                                             drain_done;
  logic           [   BUF_ID_W-1:0]                 drain_buffer;
  buf_state_e     [  BUF_COUNT-1:0]                 buffer_state;

  // Buffer accesses
  logic                                             ingest_write_valid;
  buf_write_t                                       ingest_write;
  logic           [MAX_ENGINES-1:0]                 corr_buf_valid;
  buf_access_t    [MAX_ENGINES-1:0]                 corr_buf;
  logic                                             dma_buf_valid;
  buf_access_t                                      dma_buf;
  logic           [ BUF_CODE_W-1:0]                 dma_buf_rdata;

  // Store, filling side
  logic                                             bind_valid;
  logic           [     BANK_W-1:0]                 bind_bank;
  logic                                             fill_col_rd_valid;
  logic           [     BANK_W-1:0]                 fill_col_rd_bank;
  logic           [    INDEX_W-1:0]                 fill_col_rd_index;
  syndromes_t                                       fill_col_rd_data;
  logic                                             fill_col_wr_valid;
  logic           [     BANK_W-1:0]                 fill_col_wr_bank;
  logic           [    INDEX_W-1:0]                 fill_col_wr_index;
  syndromes_t                                       fill_col_wr_data;
  logic                                             fill_row_wr_valid;
  logic           [     BANK_W-1:0]                 fill_row_wr_bank;
  logic           [    INDEX_W-1:0]                 fill_row_wr_index;
  syndromes_t                                       fill_row_wr_syndrome;
  row_info_t                                        fill_row_wr_info;
  logic                                             fill_lost_valid;
  logic           [     BANK_W-1:0]                 fill_lost_bank;
  logic           [    INDEX_W-1:0]                 fill_lost_index;
  logic                                             fill_missing_valid;
  logic           [     BANK_W-1:0]                 fill_missing_bank;
  logic           [      INDEX_W:0]                 fill_missing_from;

  // Store, decoding side, one port set per engine
  logic           [MAX_ENGINES-1:0]                 decode_valid;
  logic           [MAX_ENGINES-1:0][    BANK_W-1:0] decode_bank;
  logic           [MAX_ENGINES-1:0]                 sched_col_rd_valid;
  logic           [MAX_ENGINES-1:0][   INDEX_W-1:0] sched_col_rd_index;
  logic           [MAX_ENGINES-1:0]                 sched_row_rd_valid;
  logic           [MAX_ENGINES-1:0][   INDEX_W-1:0] sched_row_rd_index;
  logic           [MAX_ENGINES-1:0]                 corr_col_rd_valid;
  logic           [MAX_ENGINES-1:0][   INDEX_W-1:0] corr_col_rd_index;
  logic           [MAX_ENGINES-1:0]                 corr_col_wr_valid;
  logic           [MAX_ENGINES-1:0][   INDEX_W-1:0] corr_col_wr_index;
  syndromes_t     [MAX_ENGINES-1:0]                 corr_col_wr_data;
  logic           [MAX_ENGINES-1:0]                 corr_row_rd_valid;
  logic           [MAX_ENGINES-1:0][   INDEX_W-1:0] corr_row_rd_index;
  logic           [MAX_ENGINES-1:0]                 corr_row_wr_valid;
  logic           [MAX_ENGINES-1:0][   INDEX_W-1:0] corr_row_wr_index;
  syndromes_t     [MAX_ENGINES-1:0]                 corr_row_wr_syndrome;
  logic           [MAX_ENGINES-1:0]                 lost_clear;

  // Read data and flags of each engine's buffer and bank, of which a one-engine build reads entry 0
  // verilator lint_off UNUSEDSIGNAL
  logic           [MAX_ENGINES-1:0][BUF_CODE_W-1:0] corr_buf_rdata;
  syndromes_t     [MAX_ENGINES-1:0]                 sched_col_rd_data;
  syndromes_t     [MAX_ENGINES-1:0]                 sched_row_rd_syndrome;
  row_info_t      [MAX_ENGINES-1:0]                 sched_row_rd_info;
  syndromes_t     [MAX_ENGINES-1:0]                 corr_col_rd_data;
  syndromes_t     [MAX_ENGINES-1:0]                 corr_row_rd_syndrome;
  bitmap_t        [MAX_ENGINES-1:0]                 row_nonzero;
  bitmap_t        [MAX_ENGINES-1:0]                 col_nonzero;
  bitmap_t        [MAX_ENGINES-1:0]                 row_lost;
  // verilator lint_on UNUSEDSIGNAL

  // Pass-1 rows, which only engine 0 takes
  logic                                             first_job_valid;
  logic                                             first_job_ready;
  job_t                                             first_job;
  logic                                             first_result_valid;
  result_t                                          first_result;

  // Schedulers
  logic           [MAX_ENGINES-1:0]                 engine_release;
  logic           [MAX_ENGINES-1:0]                 engine_release_soon;
  logic           [MAX_ENGINES-1:0]                 bank_release_valid;
  logic           [MAX_ENGINES-1:0][    BANK_W-1:0] bank_release;
  logic                                             handoff_valid;
  handoff_t                                         handoff;
  logic           [MAX_ENGINES-1:0]                 completion_valid;
  completion_t    [MAX_ENGINES-1:0]                 completion;

  // Output DMA
  logic                                             arrival_valid;
  block_ctx_t                                       arrival;
  logic           [MAX_STREAMS-1:0]                 consumer_write;
  logic           [           15:0]                 consumer_data;
  logic           [MAX_STREAMS-1:0]                 switch_clear;
  logic           [MAX_STREAMS-1:0][          15:0] producer;
  logic           [MAX_STREAMS-1:0][          15:0] consumer;
  logic           [MAX_STREAMS-1:0]                 ring_switch;
  logic           [MAX_STREAMS-1:0]                 ring_capture;
  logic           [MAX_STREAMS-1:0]                 ring_reached;
  logic                                             ring_reached_epoch;
  logic           [MAX_STREAMS-1:0]                 ring_pending;
  logic           [MAX_STREAMS-1:0]                 ring_epoch;
  logic           [MAX_STREAMS-1:0][          15:0] old_producer;
  logic                                             record_valid;
  record_t                                          record;
  ingest_events_t                                   ingest_events;
  dma_events_t                                      dma_events;
  logic                                             memory_valid;
  memory_counts_t                                   memory_counts;

  // Statistics read side
  logic           [   STREAM_W-1:0]                 stats_stream;
  logic           [ STAT_COUNT-1:0][          31:0] stats_total;
  logic           [ STAT_COUNT-1:0][          31:0] stats_window;
  logic           [MAX_STREAMS-1:0][STAT_COUNT-1:0] stats_crossed;
  logic           [MAX_STREAMS-1:0][STAT_COUNT-1:0] stats_crossed_clear;
  logic                                             threshold_irq;
  logic           [            3:0]                 stats_fill;

  // Ingest front end
  dnd_ingest #(
      .BUILD       (BUILD),
      .data_req_t  (data_req_t),
      .header_req_t(header_req_t),
      .stream_rsp_t(stream_rsp_t)
  ) u_ingest (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .data_req_i           (data_req_i),
      .data_rsp_o           (data_rsp_o),
      .header_req_i         (header_req_i),
      .header_rsp_o         (header_rsp_o),
      .cfg_i                (cfg),
      .ring_pending_i       (ring_pending),
      .ring_epoch_i         (ring_epoch),
      .block_open_o         (block_open),
      .block_end_o          (block_end),
      .now_i                (now),
      .free_valid_i         (free_valid),
      .free_buffer_i        (free_buffer),
      .alloc_o              (alloc),
      .buf_write_valid_o    (ingest_write_valid),
      .buf_write_o          (ingest_write),
      .fill_done_o          (fill_done),
      .fill_drop_o          (fill_drop),
      .fill_buffer_o        (fill_buffer),
      .bind_valid_o         (bind_valid),
      .bind_bank_o          (bind_bank),
      .col_rd_valid_o       (fill_col_rd_valid),
      .col_rd_bank_o        (fill_col_rd_bank),
      .col_rd_index_o       (fill_col_rd_index),
      .col_rd_data_i        (fill_col_rd_data),
      .col_wr_valid_o       (fill_col_wr_valid),
      .col_wr_bank_o        (fill_col_wr_bank),
      .col_wr_index_o       (fill_col_wr_index),
      .col_wr_data_o        (fill_col_wr_data),
      .row_wr_valid_o       (fill_row_wr_valid),
      .row_wr_bank_o        (fill_row_wr_bank),
      .row_wr_index_o       (fill_row_wr_index),
      .row_wr_syndrome_o    (fill_row_wr_syndrome),
      .row_wr_info_o        (fill_row_wr_info),
      .lost_valid_o         (fill_lost_valid),
      .lost_bank_o          (fill_lost_bank),
      .lost_index_o         (fill_lost_index),
      .missing_valid_o      (fill_missing_valid),
      .missing_bank_o       (fill_missing_bank),
      .missing_from_o       (fill_missing_from),
      .first_job_valid_o    (first_job_valid),
      .first_job_ready_i    (first_job_ready),
      .first_job_o          (first_job),
      .first_result_valid_i (first_result_valid),
      .first_result_i       (first_result),
      .engine_release_i     (engine_release),
      .engine_release_soon_i(engine_release_soon),
      .bank_release_valid_i (bank_release_valid),
      .bank_release_i       (bank_release),
      .handoff_valid_o      (handoff_valid),
      .handoff_o            (handoff),
      .drop_room_i          (drop_room),
      .arrival_valid_o      (arrival_valid),
      .arrival_o            (arrival),
      .ring_capture_o       (ring_capture),
      .events_o             (ingest_events)
  );

  // Block buffers
  dnd_buffer_pool #(
      .BUILD(BUILD)
  ) u_buffer_pool (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .free_valid_o   (free_valid),
      .free_buffer_o  (free_buffer),
      .alloc_i        (alloc),
      .fill_done_i    (fill_done),
      .fill_drop_i    (fill_drop),
      .fill_buffer_i  (fill_buffer),
      .fill_engine_i  (handoff.engine),
      .decode_done_i  (decode_done),
      .decode_buffer_i(decode_buffer),
      .drain_done_i   (drain_done),
      .drain_buffer_i (drain_buffer),
      .state_o        (buffer_state),
      .ingest_valid_i (ingest_write_valid),
      .ingest_i       (ingest_write),
      .corr_valid_i   (corr_buf_valid),
      .corr_i         (corr_buf),
      .corr_rdata_o   (corr_buf_rdata),
      .dma_valid_i    (dma_buf_valid),
      .dma_i          (dma_buf),
      .dma_rdata_o    (dma_buf_rdata)
  );

  // Syndromes of the filling and decoding blocks
  dnd_syndrome_store #(
      .BUILD(BUILD)
  ) u_syndrome_store (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .bind_valid_i           (bind_valid),
      .bind_bank_i            (bind_bank),
      .fill_col_rd_valid_i    (fill_col_rd_valid),
      .fill_col_rd_bank_i     (fill_col_rd_bank),
      .fill_col_rd_index_i    (fill_col_rd_index),
      .fill_col_rd_data_o     (fill_col_rd_data),
      .fill_col_wr_valid_i    (fill_col_wr_valid),
      .fill_col_wr_bank_i     (fill_col_wr_bank),
      .fill_col_wr_index_i    (fill_col_wr_index),
      .fill_col_wr_data_i     (fill_col_wr_data),
      .fill_row_wr_valid_i    (fill_row_wr_valid),
      .fill_row_wr_bank_i     (fill_row_wr_bank),
      .fill_row_wr_index_i    (fill_row_wr_index),
      .fill_row_wr_syndrome_i (fill_row_wr_syndrome),
      .fill_row_wr_info_i     (fill_row_wr_info),
      .fill_lost_valid_i      (fill_lost_valid),
      .fill_lost_bank_i       (fill_lost_bank),
      .fill_lost_index_i      (fill_lost_index),
      .fill_missing_valid_i   (fill_missing_valid),
      .fill_missing_bank_i    (fill_missing_bank),
      .fill_missing_from_i    (fill_missing_from),
      .decode_valid_i         (decode_valid),
      .decode_bank_i          (decode_bank),
      .sched_col_rd_valid_i   (sched_col_rd_valid),
      .sched_col_rd_index_i   (sched_col_rd_index),
      .sched_col_rd_data_o    (sched_col_rd_data),
      .sched_row_rd_valid_i   (sched_row_rd_valid),
      .sched_row_rd_index_i   (sched_row_rd_index),
      .sched_row_rd_syndrome_o(sched_row_rd_syndrome),
      .sched_row_rd_info_o    (sched_row_rd_info),
      .corr_col_rd_valid_i    (corr_col_rd_valid),
      .corr_col_rd_index_i    (corr_col_rd_index),
      .corr_col_rd_data_o     (corr_col_rd_data),
      .corr_col_wr_valid_i    (corr_col_wr_valid),
      .corr_col_wr_index_i    (corr_col_wr_index),
      .corr_col_wr_data_i     (corr_col_wr_data),
      .corr_row_rd_valid_i    (corr_row_rd_valid),
      .corr_row_rd_index_i    (corr_row_rd_index),
      .corr_row_rd_syndrome_o (corr_row_rd_syndrome),
      .corr_row_wr_valid_i    (corr_row_wr_valid),
      .corr_row_wr_index_i    (corr_row_wr_index),
      .corr_row_wr_syndrome_i (corr_row_wr_syndrome),
      .lost_clear_i           (lost_clear),
      .row_nonzero_o          (row_nonzero),
      .col_nonzero_o          (col_nonzero),
      .row_lost_o             (row_lost)
  );

  // Decode engines, each a solver and Chien stage, a pass scheduler and a corrector
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    logic     job_valid;
    logic     job_ready;
    job_t     job;
    logic     result_valid;
    logic     result_ready;
    result_t  result;
    logic     raw_mode;
    logic     done_valid;
    cw_done_t done;
    logic     corrector_idle;
    logic     first_valid;
    job_t     first;
    // Engines past the first hold their pass-1 outputs low, and nothing reads them.
    // verilator lint_off UNUSEDSIGNAL
    logic     first_ready;
    logic     first_done_valid;
    result_t  first_done;
    // verilator lint_on UNUSEDSIGNAL

    // Send pass-1 rows to engine 0 alone
    if (engine == 0) begin : g_first_pass
      assign first_valid        = first_job_valid;
      assign first              = first_job;
      assign first_job_ready    = first_ready;
      assign first_result_valid = first_done_valid;
      assign first_result       = first_done;
    end else begin : g_later_only
      assign first_valid = 1'b0;
      assign first       = '0;
    end

    dnd_engine #(
        .BUILD     (BUILD),
        .FIRST_PASS(engine == 0)
    ) u_engine (
        .clk_i               (clk_i),
        .rst_ni              (rst_n),
        .first_job_valid_i   (first_valid),
        .first_job_ready_o   (first_ready),
        .first_job_i         (first),
        .first_result_valid_o(first_done_valid),
        .first_result_o      (first_done),
        .job_valid_i         (job_valid),
        .job_ready_o         (job_ready),
        .job_i               (job),
        .result_valid_o      (result_valid),
        .result_ready_i      (result_ready),
        .result_o            (result)
    );

    // Later passes and decode-complete
    dnd_pass_scheduler #(
        .BUILD (BUILD),
        .ENGINE(engine)
    ) u_pass_scheduler (
        .clk_i                (clk_i),
        .rst_ni               (rst_n),
        .now_i                (now),
        .handoff_valid_i      (handoff_valid),
        .handoff_i            (handoff),
        .engine_release_o     (engine_release[engine]),
        .engine_release_soon_o(engine_release_soon[engine]),
        .bank_release_valid_o (bank_release_valid[engine]),
        .bank_release_o       (bank_release[engine]),
        .decode_valid_o       (decode_valid[engine]),
        .decode_bank_o        (decode_bank[engine]),
        .col_rd_valid_o       (sched_col_rd_valid[engine]),
        .col_rd_index_o       (sched_col_rd_index[engine]),
        .col_rd_data_i        (sched_col_rd_data[engine]),
        .row_rd_valid_o       (sched_row_rd_valid[engine]),
        .row_rd_index_o       (sched_row_rd_index[engine]),
        .row_rd_syndrome_i    (sched_row_rd_syndrome[engine]),
        .row_rd_info_i        (sched_row_rd_info[engine]),
        .row_nonzero_i        (row_nonzero[engine]),
        .col_nonzero_i        (col_nonzero[engine]),
        .row_lost_i           (row_lost[engine]),
        .lost_clear_o         (lost_clear[engine]),
        .job_valid_o          (job_valid),
        .job_ready_i          (job_ready),
        .job_o                (job),
        .decode_buffer_o      (decode_buffer[engine]),
        .raw_mode_o           (raw_mode),
        .done_valid_i         (done_valid),
        .done_i               (done),
        .corrector_idle_i     (corrector_idle),
        .decode_done_o        (decode_done[engine]),
        .completion_valid_o   (completion_valid[engine]),
        .completion_o         (completion[engine])
    );

    dnd_corrector #(
        .BUILD(BUILD)
    ) u_corrector (
        .clk_i            (clk_i),
        .rst_ni           (rst_n),
        .buffer_i         (decode_buffer[engine]),
        .raw_mode_i       (raw_mode),
        .result_valid_i   (result_valid),
        .result_ready_o   (result_ready),
        .result_i         (result),
        .buf_valid_o      (corr_buf_valid[engine]),
        .buf_o            (corr_buf[engine]),
        .buf_rdata_i      (corr_buf_rdata[engine]),
        .col_rd_valid_o   (corr_col_rd_valid[engine]),
        .col_rd_index_o   (corr_col_rd_index[engine]),
        .col_rd_data_i    (corr_col_rd_data[engine]),
        .col_wr_valid_o   (corr_col_wr_valid[engine]),
        .col_wr_index_o   (corr_col_wr_index[engine]),
        .col_wr_data_o    (corr_col_wr_data[engine]),
        .row_rd_valid_o   (corr_row_rd_valid[engine]),
        .row_rd_index_o   (corr_row_rd_index[engine]),
        .row_rd_syndrome_i(corr_row_rd_syndrome[engine]),
        .row_wr_valid_o   (corr_row_wr_valid[engine]),
        .row_wr_index_o   (corr_row_wr_index[engine]),
        .row_wr_syndrome_o(corr_row_wr_syndrome[engine]),
        .done_valid_o     (done_valid),
        .done_o           (done),
        .idle_o           (corrector_idle)
    );
  end

  // Tie off the engine that a one-engine build leaves out, released and with every request low
  for (genvar engine = ENGINES; engine < MAX_ENGINES; engine++) begin : g_absent
    assign engine_release[engine]       = 1'b1;
    assign engine_release_soon[engine]  = 1'b1;
    assign bank_release_valid[engine]   = 1'b0;
    assign bank_release[engine]         = '0;
    assign decode_valid[engine]         = 1'b0;
    assign decode_bank[engine]          = '0;
    assign sched_col_rd_valid[engine]   = 1'b0;
    assign sched_col_rd_index[engine]   = '0;
    assign sched_row_rd_valid[engine]   = 1'b0;
    assign sched_row_rd_index[engine]   = '0;
    assign lost_clear[engine]           = 1'b0;
    assign decode_buffer[engine]        = '0;
    assign decode_done[engine]          = 1'b0;
    assign completion_valid[engine]     = 1'b0;
    assign completion[engine]           = '0;
    assign corr_buf_valid[engine]       = 1'b0;
    assign corr_buf[engine]             = '0;
    assign corr_col_rd_valid[engine]    = 1'b0;
    assign corr_col_rd_index[engine]    = '0;
    assign corr_col_wr_valid[engine]    = 1'b0;
    assign corr_col_wr_index[engine]    = '0;
    assign corr_col_wr_data[engine]     = '0;
    assign corr_row_rd_valid[engine]    = 1'b0;
    assign corr_row_rd_index[engine]    = '0;
    assign corr_row_wr_valid[engine]    = 1'b0;
    assign corr_row_wr_index[engine]    = '0;
    assign corr_row_wr_syndrome[engine] = '0;
  end

  // Output DMA
  dnd_dma #(
      .BUILD         (BUILD),
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
      .axi_req_t     (axi_req_t),
      .axi_rsp_t     (axi_rsp_t)
  ) u_dma (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .now_i               (now),
      .arrival_valid_i     (arrival_valid),
      .arrival_i           (arrival),
      .completion_valid_i  (completion_valid),
      .completion_i        (completion),
      .fill_drop_i         (fill_drop),
      .fill_buffer_i       (fill_buffer),
      .drop_room_o         (drop_room),
      .buf_valid_o         (dma_buf_valid),
      .buf_o               (dma_buf),
      .buf_rdata_i         (dma_buf_rdata),
      .drain_done_o        (drain_done),
      .drain_buffer_o      (drain_buffer),
      .axi_req_o           (axi_req_o),
      .axi_rsp_i           (axi_rsp_i),
      .consumer_write_i    (consumer_write),
      .consumer_data_i     (consumer_data),
      .switch_clear_i      (switch_clear),
      .producer_o          (producer),
      .consumer_o          (consumer),
      .ring_switch_o       (ring_switch),
      .ring_reached_o      (ring_reached),
      .ring_reached_epoch_o(ring_reached_epoch),
      .old_producer_o      (old_producer),
      .record_valid_o      (record_valid),
      .record_o            (record),
      .events_o            (dma_events),
      .memory_valid_o      (memory_valid),
      .memory_o            (memory_counts)
  );

  // Time
  dnd_timebase u_timebase (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .sync_i      (sync_i),
      .load_value_i(timebase_load),
      .now_o       (now)
  );

  // Statistics
  dnd_stats #(
      .BUILD(BUILD)
  ) u_stats (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .record_valid_i (record_valid),
      .record_i       (record),
      .read_stream_i  (stats_stream),
      .total_o        (stats_total),
      .window_o       (stats_window),
      .crossed_o      (stats_crossed),
      .crossed_clear_i(stats_crossed_clear),
      .threshold_irq_o(threshold_irq),
      .fill_o         (stats_fill)
  );

  // Registers
  dnd_regs #(
      .BUILD         (BUILD),
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
      .apb_req_t     (apb_req_t),
      .apb_rsp_t     (apb_rsp_t)
  ) u_regs (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .apb_req_i            (apb_req_i),
      .apb_rsp_o            (apb_rsp_o),
      .irq_o                (irq_o),
      .cfg_o                (cfg),
      .block_open_i         (block_open),
      .block_end_i          (block_end),
      .now_i                (now),
      .timebase_load_o      (timebase_load),
      .ingest_events_i      (ingest_events),
      .dma_events_i         (dma_events),
      .memory_valid_i       (memory_valid),
      .memory_i             (memory_counts),
      .consumer_write_o     (consumer_write),
      .consumer_data_o      (consumer_data),
      .switch_clear_o       (switch_clear),
      .producer_i           (producer),
      .consumer_i           (consumer),
      .ring_switch_i        (ring_switch),
      .ring_capture_i       (ring_capture),
      .ring_reached_i       (ring_reached),
      .ring_reached_epoch_i (ring_reached_epoch),
      .ring_pending_o       (ring_pending),
      .ring_epoch_o         (ring_epoch),
      .old_producer_i       (old_producer),
      .stats_stream_o       (stats_stream),
      .stats_total_i        (stats_total),
      .stats_window_i       (stats_window),
      .stats_crossed_i      (stats_crossed),
      .stats_crossed_clear_o(stats_crossed_clear),
      .stats_fill_i         (stats_fill),
      .threshold_irq_i      (threshold_irq)
  );

  // Build limits
  initial begin
    assert (ROWS > COL_PARITY && ROWS <= 255 && COLS > ROW_PARITY && COLS <= 255)
    else $error("geometry out of range");
    assert (ROW_PARITY % 2 == 0 && COL_PARITY % 2 == 0 && COL_PARITY <= MAX_PARITY)
    else $error("parity counts must be even and at most 16");
    assert (CHIEN_LANES >= 4 && CHIEN_LANES <= 16)
    else $error("Chien lanes must be 4 to 16");
    assert (STREAMS >= 1 && STREAMS <= MAX_STREAMS)
    else $error("streams must be 1 to 8");
    assert (ENGINES >= 1 && ENGINES <= MAX_ENGINES)
    else $error("engines must be 1 or 2");
    assert (AXI_DATA_WIDTH inside {64, 128, 256} && AXI_DATA_WIDTH == $bits(axi_req_o.w.data))
    else $error("AXI data width must be 64, 128 or 256 and match axi_req_t");
    assert ($bits(data_req_i.tuser) == TUSER_RELIABILITY + RELIABILITY_W)
    else $error("data_req_t must carry the erasure flag, the row-start mark and the reliability");
  end

  // Buffer ownership
  for (genvar buffer_index = 0; buffer_index < BUF_COUNT; buffer_index++) begin : g_owner
    a_ingest_owns :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        ingest_write_valid && ingest_write.buffer == buffer_index
        |-> buffer_state[buffer_index] == BUF_FILLING);
    a_dma_owns :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        dma_buf_valid && dma_buf.buffer == buffer_index
        |-> buffer_state[buffer_index] == BUF_DRAINING);
  end

  // Each engine works in its own decoding buffer and bank
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine_owns
    a_corrector_owns :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        corr_buf_valid[engine] |->
        buffer_state[corr_buf[engine].buffer] == BUF_DECODING && decode_valid[engine]
        && corr_buf[engine].buffer == decode_buffer[engine]);
    a_store_access_decoding :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        sched_col_rd_valid[engine] || sched_row_rd_valid[engine] || corr_col_rd_valid[engine]
        || corr_col_wr_valid[engine] || corr_row_rd_valid[engine] || corr_row_wr_valid[engine]
        || lost_clear[engine] |-> decode_valid[engine]);
    a_fill_apart_from_decoding :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        decode_valid[engine] |->
        !(fill_col_wr_valid && fill_col_wr_bank == decode_bank[engine])
        && !(fill_row_wr_valid && fill_row_wr_bank == decode_bank[engine])
        && !(fill_lost_valid && fill_lost_bank == decode_bank[engine]));
    a_complete_while_decoding :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        decode_done[engine] |-> decode_valid[engine] && completion_valid[engine]
        && buffer_state[decode_buffer[engine]] == BUF_DECODING);
  end

  if (ENGINES > 1) begin : g_engines_apart
    a_engines_apart :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        decode_valid[0] && decode_valid[1] |->
        decode_bank[0] != decode_bank[1] && decode_buffer[0] != decode_buffer[1]);
  end

  a_no_ready_in_reset :
  assert property (@(posedge clk_i)
      !rst_n ##1 !rst_n |-> !data_rsp_o.tready && !header_rsp_o.tready && !apb_rsp_o.pready);

endmodule

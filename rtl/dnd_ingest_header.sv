// Ingest header pairing

module dnd_ingest_header #(
    parameter type header_req_t = dnd_pkg::header_req_t
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  header_req_t                         header_req_i,
    input  logic                                ready_i,
    input  logic                                first_beat_i,
    output logic                                found_o,
    output logic        [dnd_pkg::HEADER_W-1:0] header_o,
    output logic                                multi_o,
    output logic                                stale_o
);

  logic                         accept;
  logic                         held_valid_q;
  logic [dnd_pkg::HEADER_W-1:0] held_q;
  logic                         multi_q;

  assign accept   = header_req_i.tvalid && ready_i;

  // Pick the newest candidate
  assign found_o  = held_valid_q || accept;
  assign header_o = accept ? header_req_i.tdata : held_q;
  assign multi_o  = multi_q || (held_valid_q && accept);

  // A newer header makes the held one stale
  assign stale_o  = held_valid_q && accept;

  // Hold the newest header until a first beat takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      held_q       <= '0;
      multi_q      <= 1'b0;
    end else if (first_beat_i) begin
      held_valid_q <= 1'b0;
      multi_q      <= 1'b0;
    end else if (accept) begin
      held_valid_q <= 1'b1;
      held_q       <= header_req_i.tdata;
      multi_q      <= multi_q || held_valid_q;
    end
  end

  // Assertions
  a_multi_needs_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni) multi_q |-> held_valid_q);
  a_stale_counts_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stale_o |-> found_o && multi_o);

endmodule

// Simulation twin of the vc_rstgen proof in formal/: the request toggle (falling TCK) and the
// pulse width (sys_clk), as concurrent SVA bound to every vc_rstgen.
// A reset between two edges, which the proof models as one reset step, is tracked by a flag.

module vc_formal_twins_rstgen #(
    parameter int unsigned RST_CYCLES = 16
) (
    input logic tck,
    input logic por_n,
    input logic sys_clk,
    input logic sys_rst_n,
    input logic req_event,
    input logic req_pending,
    input logic req_toggle,
    input logic ack_at_tck,
    input logic req_edge,
    input logic ic_reset_n,
    input int   cycles_left
);

  // por_seen: POR since the previous falling TCK edge; tck_started: one edge since a POR.
  bit por_seen = 1'b0;
  bit tck_started = 1'b0;
  always @(negedge tck or negedge por_n) begin
    if (!por_n) por_seen <= 1'b1;
    else por_seen <= 1'b0;
  end
  always @(negedge tck) if (por_seen) tck_started <= 1'b1;

  logic por_now;
  logic in_flight;
  logic request;
  assign por_now   = !por_n || por_seen;
  assign in_flight = (req_toggle != ack_at_tck);
  assign request   = req_event || req_pending;

  // The toggle at the previous falling edge, to tell whether it flipped.
  logic prev_toggle;
  logic toggle_stable;
  always @(negedge tck) prev_toggle <= req_toggle;
  assign toggle_stable = (req_toggle == prev_toggle);

  rst_toggle_only_when_idle :
  assert property (@(negedge tck) (tck_started && in_flight) |=> (toggle_stable || por_now))
  else $fatal(1, "FAIL %m: rst_toggle_only_when_idle");

  rst_request_sent_when_idle :
  assert property (@(negedge tck) (tck_started && por_n && request && !in_flight) |=> (por_now
      || (!toggle_stable && !req_pending)))
  else $fatal(1, "FAIL %m: rst_request_sent_when_idle");

  rst_request_kept_in_flight :
  assert property (@(negedge tck) (tck_started && por_n && request && in_flight) |=> (por_now
      || (toggle_stable && req_pending)))
  else $fatal(1, "FAIL %m: rst_request_kept_in_flight");

  // sys clocks since the last request edge, saturating past the pulse width.
  localparam int unsigned NO_REQUEST = RST_CYCLES + 1;
  int unsigned since_request = NO_REQUEST;
  bit          sys_reset_seen = 1'b0;
  always @(posedge sys_clk) begin
    if (!sys_rst_n) begin
      since_request  <= NO_REQUEST;
      sys_reset_seen <= 1'b1;
    end else if (req_edge) begin
      since_request <= 1;
    end else if (since_request != NO_REQUEST) begin
      since_request <= since_request + 1;
    end
  end

  logic pulse_due;
  assign pulse_due = (since_request >= 1) && (since_request <= RST_CYCLES);

  rst_pulse_exactly_rst_cycles :
  assert property (@(posedge sys_clk) sys_reset_seen |-> (ic_reset_n == !pulse_due))
  else $fatal(1, "FAIL %m: rst_pulse_exactly_rst_cycles");

  rst_since_request_in_range :
  assert property (@(posedge sys_clk) sys_reset_seen |-> ((since_request >= 1) && (
      since_request <= NO_REQUEST)))
  else $fatal(1, "FAIL %m: rst_since_request_in_range");

  rst_counter_matches_pulse :
  assert property (@(posedge sys_clk) sys_reset_seen |-> (cycles_left == (pulse_due ? (int'(
      RST_CYCLES) - int'(since_request)) : 0)))
  else $fatal(1, "FAIL %m: rst_counter_matches_pulse");

endmodule

bind vc_rstgen vc_formal_twins_rstgen #(
    .RST_CYCLES(RST_CYCLES)
) u_vc_formal_twins_rstgen (
    .tck        (tck),
    .por_n      (por_n),
    .sys_clk    (sys_clk),
    .sys_rst_n  (sys_rst_n),
    .req_event  (req_event),
    .req_pending(req_pending),
    .req_toggle (req_toggle),
    .ack_at_tck (ack_at_tck),
    .req_edge   (req_edge),
    .ic_reset_n (ic_reset_n),
    .cycles_left(int'(cycles_left))
);

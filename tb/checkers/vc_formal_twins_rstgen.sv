// Simulation twin of the vc_rstgen proof in formal/: the request toggle (falling TCK), the
// IC_RESET latency and the pulse width (sys_clk), as concurrent SVA bound to every vc_rstgen.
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
    input logic req_at_sys,
    input logic req_seen,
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

  // sys_clk side, end to end from the TCK-side toggle, as in the proof: an edge that reads the
  // toggle different from the previous edge is the first edge after a flip (the value it reads
  // is the one the synchronizer's first stage takes); the third edge after it must leave
  // ic_reset_n low, and the pulse lasts exactly RST_CYCLES clocks from the last start. In reset
  // the edge reads the synchronizer's reset value. Each assertion samples before its edge, so it
  // checks the state that the previous edge left.
  localparam int unsigned LATENCY_EDGES = 3;
  localparam int unsigned NO_REQUEST = RST_CYCLES + 1;
  bit          sys_reset_seen = 1'b0;
  logic        toggle_at_sys;
  int unsigned sys_since_flip = 0;
  int unsigned since_start = NO_REQUEST;
  logic        flip_seen;
  logic        start_now;
  assign flip_seen = (req_toggle != toggle_at_sys);
  assign start_now = !flip_seen && (sys_since_flip == LATENCY_EDGES - 1);

  always @(posedge sys_clk) begin
    if (!sys_rst_n) begin
      toggle_at_sys  <= 1'b0;
      sys_reset_seen <= 1'b1;
      sys_since_flip <= 0;
      since_start    <= NO_REQUEST;
    end else begin
      toggle_at_sys <= req_toggle;
      if (flip_seen) sys_since_flip <= 1;
      else if (sys_since_flip != 0)
        sys_since_flip <= (sys_since_flip == LATENCY_EDGES) ? 0 : sys_since_flip + 1;
      if (start_now) since_start <= 1;
      else if (since_start != NO_REQUEST) since_start <= since_start + 1;
    end
  end

  logic pulse_due;
  assign pulse_due = (since_start >= 1) && (since_start <= RST_CYCLES);

  rst_latency_three_edges :
  assert property (@(posedge sys_clk) (sys_reset_seen && sys_rst_n
      && (sys_since_flip == LATENCY_EDGES)) |-> !ic_reset_n)
  else $fatal(1, "FAIL %m: rst_latency_three_edges");

  rst_pulse_exactly_rst_cycles :
  assert property (@(posedge sys_clk) sys_reset_seen |-> (ic_reset_n == !pulse_due))
  else $fatal(1, "FAIL %m: rst_pulse_exactly_rst_cycles");

  rst_since_start_in_range :
  assert property (@(posedge sys_clk) sys_reset_seen |-> ((since_start >= 1) && (
      since_start <= NO_REQUEST)))
  else $fatal(1, "FAIL %m: rst_since_start_in_range");

  rst_sync_matches_flip_count :
  assert property (@(posedge sys_clk) (sys_reset_seen && sys_rst_n) |-> ((sys_since_flip == 0)
      || ((sys_since_flip == 1) && (req_at_sys != toggle_at_sys) && (req_seen == req_at_sys))
      || ((sys_since_flip == 2) && (req_at_sys == toggle_at_sys) && (req_seen != req_at_sys))
      || ((sys_since_flip == 3) && (req_at_sys == toggle_at_sys) && (req_seen == req_at_sys))))
  else $fatal(1, "FAIL %m: rst_sync_matches_flip_count");

  rst_counter_matches_pulse :
  assert property (@(posedge sys_clk) sys_reset_seen |-> (cycles_left == (pulse_due ? (int'(
      RST_CYCLES) - int'(since_start)) : 0)))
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
    .req_at_sys (req_at_sys),
    .req_seen   (req_seen),
    .ic_reset_n (ic_reset_n),
    .cycles_left(int'(cycles_left))
);

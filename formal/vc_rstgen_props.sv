// Formal harness and properties of vc_rstgen: the request toggle flips only when no request is in
// flight, a request met in flight is kept and sent when the acknowledge returns, and ic_reset_n
// is low exactly RST_CYCLES sys_clk cycles from the last request the sys_clk side has seen.
module vc_rstgen_props
  import vc_pkg::*;
#(
    parameter int unsigned RST_CYCLES = RST_CYCLES_DEFAULT
) (
    input logic           tck,
    input logic           sys_clk,
    input logic           por_n,
    input tap_state_e     state,
    input decoded_instr_t cur_instr,
    input decoded_instr_t next_instr,
    input logic           pulse_req
);

  // Two clocks and both TCK edges: multiclock with clk2fflogic, so TCK, sys_clk and POR are free
  // signals that change in any order and at any step, and an asynchronous reset acts between
  // edges as in silicon. sys_rst_n comes from the block's own POR reset synchronizer. The TAP
  // state, the instructions and the engine's request are free at every step.
  vc_tap_if tap_bus ();
  vc_rst_req_if rst_req ();

  vc_free_tap u_free_tap (
      .state     (state),
      .cur_instr (cur_instr),
      .next_instr(next_instr),
      .tap       (tap_bus.tap)
  );
  assign rst_req.pulse_req = pulse_req;

  logic sys_rst_n;
  logic ic_reset_n;

  vc_reset_sync u_sys_reset_sync (
      .clk   (sys_clk),
      .arst_n(por_n),
      .rst_n (sys_rst_n)
  );

  vc_rstgen #(
      .RST_CYCLES(RST_CYCLES)
  ) u_rstgen (
      .tck       (tck),
      .por_n     (por_n),
      .sys_clk   (sys_clk),
      .sys_rst_n (sys_rst_n),
      .tap       (tap_bus.client),
      .rst_req   (rst_req.rstgen),
      .ic_reset_n(ic_reset_n)
  );

  // ------------------------------------------------------------------
  // TCK side: history of the previous falling edge. These proof-only flops take POR like the
  // request flops, so a POR between two edges is never read as a toggle.
  // ------------------------------------------------------------------
  logic in_flight;
  logic request;
  assign in_flight = (u_rstgen.req_toggle != u_rstgen.ack_at_tck);
  assign request   = u_rstgen.req_event || u_rstgen.req_pending;

  logic tck_hist_valid = 1'b0;
  logic prev_toggle;
  logic prev_in_flight;
  logic prev_request;

  always_ff @(negedge tck or negedge por_n) begin
    if (!por_n) begin
      tck_hist_valid <= 1'b0;
      prev_toggle    <= 1'b0;
      prev_in_flight <= 1'b0;
      prev_request   <= 1'b0;
    end else begin
      tck_hist_valid <= 1'b1;
      prev_toggle    <= u_rstgen.req_toggle;
      prev_in_flight <= in_flight;
      prev_request   <= request;
    end
  end

  // Every signal below changes only at a falling TCK edge or at POR, so checking at every step
  // is the same as checking after each falling edge, and stays inductive while TCK is stopped.
  always_comb begin
    rst_toggle_only_when_idle :
    assert ((tck_hist_valid && (u_rstgen.req_toggle != prev_toggle)) -> !prev_in_flight);
  end

  always_comb begin
    rst_request_sent_when_idle :
    assert ((tck_hist_valid && prev_request && !prev_in_flight)
        -> ((u_rstgen.req_toggle != prev_toggle) && !u_rstgen.req_pending));
  end

  always_comb begin
    rst_request_kept_in_flight :
    assert ((tck_hist_valid && prev_request && prev_in_flight)
        -> ((u_rstgen.req_toggle == prev_toggle) && u_rstgen.req_pending));
  end

  // ------------------------------------------------------------------
  // sys_clk side: sys clocks since the last request edge, saturating past the pulse width, and
  // whether the side has been in reset at a clock edge (its flops are reset synchronously).
  // ------------------------------------------------------------------
  localparam int unsigned SINCE_W = $clog2(RST_CYCLES + 2);
  localparam logic [SINCE_W-1:0] NO_REQUEST = SINCE_W'(RST_CYCLES + 1);

  logic [SINCE_W-1:0] since_request;
  logic               sys_reset_seen = 1'b0;

  always_ff @(posedge sys_clk) begin
    if (!sys_rst_n) begin
      since_request  <= NO_REQUEST;
      sys_reset_seen <= 1'b1;
    end else if (u_rstgen.req_edge) begin
      since_request <= SINCE_W'(1);
    end else if (since_request != NO_REQUEST) begin
      since_request <= since_request + 1'b1;
    end
  end

  logic pulse_due;
  assign pulse_due = (since_request >= SINCE_W'(1)) && (since_request <= SINCE_W'(RST_CYCLES));

  // Low exactly while one of the last RST_CYCLES sys clocks saw a request edge: never cut, never
  // longer, and extended (counted again) by a request seen while the pulse runs.
  always_comb begin
    rst_pulse_exactly_rst_cycles : assert (!sys_reset_seen || (ic_reset_n == !pulse_due));
  end

  // Auxiliary invariants for the induction: the proof counter stays in its range, and the design's
  // counter holds the cycles still to go.
  always_comb begin
    rst_since_request_in_range :
    assert (!sys_reset_seen || ((since_request >= SINCE_W'(1)) && (since_request <= NO_REQUEST)));
  end

  always_comb begin
    rst_counter_matches_pulse :
    assert (!sys_reset_seen || (32'(u_rstgen.cycles_left)
        == (pulse_due ? (RST_CYCLES - 32'(since_request)) : 32'd0)));
  end

endmodule

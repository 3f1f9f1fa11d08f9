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

  // The block starts in power-on reset: por_n is low until this proof-only flop has seen it low.
  logic por_seen = 1'b0;

  always_ff @(negedge tck or negedge por_n) begin
    if (!por_n) begin
      por_seen <= 1'b1;
    end else begin
      por_seen <= por_seen;
    end
  end

  always_comb begin
    rst_starts_in_por : assume (por_seen || !por_n);
  end

  // The TAP makes no request in its first falling TCK edges after POR: from Test-Logic-Reset the
  // earliest Update-IR of IC_RESET is at the eleventh edge. Six are assumed; two would do, since
  // after POR the acknowledge synchronizer may take the sys_clk side's acknowledge before its
  // first sys_clk edge has reset it (the sys_clk side resets synchronously).
  localparam int unsigned QUIET_TCK_FALLS = 6;
  logic [2:0] tck_falls_since_por;

  always_ff @(negedge tck or negedge por_n) begin
    if (!por_n) begin
      tck_falls_since_por <= '0;
    end else if (tck_falls_since_por != 3'(QUIET_TCK_FALLS)) begin
      tck_falls_since_por <= tck_falls_since_por + 1'b1;
    end
  end

  always_comb begin
    rst_no_request_after_por :
    assume ((tck_falls_since_por == 3'(QUIET_TCK_FALLS)) || !u_rstgen.req_event);
  end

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
  // sys_clk side, end to end from the TCK-side toggle. A sys_clk edge that sees the toggle
  // differ from what the previous edge saw is the first edge after a flip (a sys_clk edge in the
  // step of the flip samples the old value, as the synchronizer does). sys_since_flip counts the
  // edges from there; the third one must have ic_reset_n low, and the pulse then lasts exactly
  // RST_CYCLES sys clocks from the last start, counted again by each later start. Only edges in
  // the system reset's release are counted: a POR clears the count (sys_rst_n is low at the
  // next edge), the side must have been in reset at one edge, and in reset the edge sees the
  // synchronizer's reset value, so a toggle that flipped during the release counts from the
  // first edge after it.
  // ------------------------------------------------------------------
  localparam int unsigned LATENCY_EDGES = 3;
  localparam int unsigned SINCE_W = $clog2(RST_CYCLES + 2);
  localparam logic [SINCE_W-1:0] NO_REQUEST = SINCE_W'(RST_CYCLES + 1);

  logic               sys_reset_seen = 1'b0;
  logic               toggle_at_sys;
  logic [        1:0] sys_since_flip;
  logic [SINCE_W-1:0] since_start;
  logic               flip_seen;
  logic               start_now;

  // flip_seen: this edge is the first after a flip; start_now: this edge is the third after one.
  assign flip_seen = (u_rstgen.req_toggle != toggle_at_sys);
  assign start_now = !flip_seen && (sys_since_flip == 2'(LATENCY_EDGES - 1));

  always_ff @(posedge sys_clk) begin
    if (!sys_rst_n) begin
      toggle_at_sys  <= 1'b0;
      sys_reset_seen <= 1'b1;
      sys_since_flip <= 2'd0;
      since_start    <= NO_REQUEST;
    end else begin
      toggle_at_sys <= u_rstgen.req_toggle;
      if (flip_seen) begin
        sys_since_flip <= 2'd1;
      end else if (sys_since_flip != 2'd0) begin
        sys_since_flip <= (sys_since_flip == 2'(LATENCY_EDGES)) ? 2'd0 : sys_since_flip + 2'd1;
      end
      if (start_now) begin
        since_start <= SINCE_W'(1);
      end else if (since_start != NO_REQUEST) begin
        since_start <= since_start + 1'b1;
      end
    end
  end

  // IC_RESET latency: ic_reset_n is low at the third sys_clk rising edge after the request's
  // falling TCK edge (the edge that flips the toggle), in the zero-delay model.
  always_comb begin
    rst_latency_three_edges :
    assert (!(sys_reset_seen && sys_rst_n && (sys_since_flip == 2'(LATENCY_EDGES))) || !ic_reset_n);
  end

  logic pulse_due;
  assign pulse_due = (since_start >= SINCE_W'(1)) && (since_start <= SINCE_W'(RST_CYCLES));

  // Pulse width: low exactly while one of the last RST_CYCLES sys clocks was a start, so a pulse
  // lasts exactly RST_CYCLES clocks, a request that starts while it runs extends it (counted
  // again from that start) and none cuts it.
  always_comb begin
    rst_pulse_exactly_rst_cycles : assert (!sys_reset_seen || (ic_reset_n == !pulse_due));
  end

  // Auxiliary invariants for the induction: the proof counters stay in range, the pipeline from
  // the toggle to the pulse matches the flip count, and the design's counter holds the cycles
  // still to go.
  always_comb begin
    rst_since_start_in_range :
    assert (!sys_reset_seen || ((since_start >= SINCE_W'(1)) && (since_start <= NO_REQUEST)));
  end

  always_comb begin
    rst_sync_matches_flip_count :
    assert (!sys_reset_seen || !sys_rst_n || (sys_since_flip == 2'd0)
        || ((sys_since_flip == 2'd1) && (u_rstgen.req_at_sys != toggle_at_sys)
        && (u_rstgen.req_seen == u_rstgen.req_at_sys))
        || ((sys_since_flip == 2'd2) && (u_rstgen.req_at_sys == toggle_at_sys)
        && (u_rstgen.req_seen != u_rstgen.req_at_sys))
        || ((sys_since_flip == 2'd3) && (u_rstgen.req_at_sys == toggle_at_sys)
        && (u_rstgen.req_seen == u_rstgen.req_at_sys)));
  end

  always_comb begin
    rst_counter_matches_pulse :
    assert (!sys_reset_seen || (32'(u_rstgen.cycles_left)
        == (pulse_due ? (RST_CYCLES - 32'(since_start)) : 32'd0)));
  end

endmodule

// IC_RESET pulse generator: a TCK-domain request crosses into sys_clk as a
// toggle with a returned acknowledge; the sys_clk side holds ic_reset_n low
// from a flop for RST_CYCLES clocks, and pulse-in-progress returns to TCK.
module vc_rstgen
  import vc_pkg::*;
#(
    parameter int unsigned RST_CYCLES = RST_CYCLES_DEFAULT
) (
    input  logic                tck,
    input  logic                por_n,
    input  logic                sys_clk,
    input  logic                sys_rst_n,
           vc_tap_if.client     tap,
           vc_rst_req_if.rstgen rst_req,
    output logic                ic_reset_n
);

  localparam int unsigned COUNT_W = (RST_CYCLES > 1) ? $clog2(RST_CYCLES) : 1;
  // The edge that starts the pulse is its first low cycle; the counter holds
  // the cycles still to go after it.
  localparam logic [COUNT_W-1:0] COUNT_RELOAD = COUNT_W'(RST_CYCLES - 1);

  // TCK side
  logic               req_event;
  logic               req_toggle;
  logic               req_pending;
  logic               req_in_flight;
  logic               ack_at_tck;
  logic               reset_n_at_tck;
  // sys_clk side
  logic               req_at_sys;
  logic               req_seen;
  logic               req_edge;
  logic               ack_toggle;
  logic [COUNT_W-1:0] cycles_left;

  // ------------------------------------------------------------------
  // TCK side, falling edge, power-on reset only: a TRST* must neither fake
  // nor cancel a request that the sys_clk side may already have seen.
  // ------------------------------------------------------------------
  assign req_event = (tap.update_ir && (tap.next.instr == INSTR_IC_RESET)) || rst_req.pulse_req;
  assign req_in_flight = (req_toggle != ack_at_tck);

  // A toggle flips only when the previous one has been acknowledged, so two
  // requests never cancel as a double toggle; one arriving in flight waits.
  always_ff @(negedge tck or negedge por_n) begin
    if (!por_n) begin
      req_toggle  <= 1'b0;
      req_pending <= 1'b0;
    end else if (req_event || req_pending) begin
      if (req_in_flight) begin
        req_pending <= 1'b1;
      end else begin
        req_toggle  <= ~req_toggle;
        req_pending <= 1'b0;
      end
    end
  end

  // The returning synchronizers reset with POR, TCK stopped, to the values the
  // sys_clk side resets to (acknowledge 0, no pulse), so busy is defined from
  // power-up. TRST* leaves them: it touches neither a request nor a pulse.
  vc_sync_2ff_arst #(
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk   (tck),
      .arst_n(por_n),
      .d     (ack_toggle),
      .q     (ack_at_tck)
  );

  vc_sync_2ff_arst #(
      .RESET_VALUE(1'b1)
  ) u_running_sync (
      .clk   (tck),
      .arst_n(por_n),
      .d     (ic_reset_n),
      .q     (reset_n_at_tck)
  );

  assign rst_req.busy = req_pending || req_in_flight || !reset_n_at_tck;

  // ------------------------------------------------------------------
  // sys_clk side. Latency from the request's falling TCK edge: the two
  // synchronizer edges, then the edge that loads ic_reset_n low.
  // ------------------------------------------------------------------
  vc_sync_2ff #(
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .clk  (sys_clk),
      .rst_n(sys_rst_n),
      .d    (req_toggle),
      .q    (req_at_sys)
  );

  assign req_edge = (req_at_sys != req_seen);

  // The acknowledge leaves one clock after ic_reset_n falls, so the returned
  // pulse-running flag always reaches TCK no later than the acknowledge and
  // busy has no gap between the two.
  always_ff @(posedge sys_clk) begin
    if (!sys_rst_n) begin
      req_seen   <= 1'b0;
      ack_toggle <= 1'b0;
    end else begin
      req_seen   <= req_at_sys;
      ack_toggle <= req_seen;
    end
  end

  // A request seen while the pulse runs reloads the counter: the pulse
  // extends and is never cut. Reset comes from POR only, never from
  // ic_reset_n itself.
  always_ff @(posedge sys_clk) begin
    if (!sys_rst_n) begin
      cycles_left <= '0;
      ic_reset_n  <= 1'b1;
    end else if (req_edge) begin
      cycles_left <= COUNT_RELOAD;
      ic_reset_n  <= 1'b0;
    end else if (cycles_left != '0) begin
      cycles_left <= cycles_left - 1'b1;
      ic_reset_n  <= 1'b0;
    end else begin
      ic_reset_n <= 1'b1;
    end
  end

endmodule

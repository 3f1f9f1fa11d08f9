// Link controller: synchronizes the chip-side enables, applies the staged
// request at the falling edge in Run-Test/Idle (the only synchronous change of
// the chain), and holds the parking TMS value and the TDO enable window.
module vc_tap_link_ctrl
  import vc_tap_link_pkg::*;
#(
    parameter int unsigned N_TAPS = N_TAPS_DEFAULT
) (
    input logic                                    tck,
    input logic                                    tck_rst_n,
    input logic                       [N_TAPS-1:0] tap_enable,
          vc_tap_link_state_if.client              tracker,
          vc_tap_link_req_if.ctrl                  req,
          vc_tap_link_path_if.ctrl                 path
);

  logic [N_TAPS-1:0] enabled;
  logic [N_TAPS-1:0] linked;
  logic              park_tms;
  logic              oe_window;

  // The enables are chip-side levels with no relation to TCK. Reset with the
  // rest of the link state to "disabled", with TCK stopped, so the copy is
  // defined from power-up; the enable reaches it two rising edges after TCK
  // starts, long before an IR scan can load TAP_LINK.
  for (genvar tap = 0; tap < N_TAPS; tap++) begin : g_enable_sync
    vc_sync_2ff_arst #(
        .RESET_VALUE(1'b0)
    ) u_enable_sync (
        .clk   (tck),
        .arst_n(tck_rst_n),
        .d     (tap_enable[tap]),
        .q     (enabled[tap])
    );
  end

  // In Run-Test/Idle every TAP of the chain and every parked TAP stands in
  // the same state and every TDO enable is off, so the chain may change at
  // this falling edge; it changes nowhere else. Asynchronous reset: TRST*
  // and POR give the chain back to vestige_clamp with TCK stopped.
  always_ff @(negedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      linked <= '0;
    end else if (tracker.run_test_idle) begin
      linked <= req.request & enabled;
    end
  end

  // Preset by TRST*/POR: the internal TAPs see TMS high while their TRST*
  // is released, so they stay in Test-Logic-Reset whatever edge the release
  // lands near; from the first falling edge after it, parked TMS is low.
  always_ff @(negedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      park_tms <= 1'b1;
    end else begin
      park_tms <= 1'b0;
    end
  end

  // TDO enable window, as a TAP's own TDO enable flop: 1 from the falling edge
  // in Shift-IR or Shift-DR to the falling edge after it. It is 0 at every edge
  // where the chain changes, so the chip's TDO enable cannot pulse there,
  // whatever the mux gates do. Asynchronous reset: TDO driver off from
  // power-up, TCK stopped.
  always_ff @(negedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      oe_window <= 1'b0;
    end else begin
      oe_window <= tracker.shift;
    end
  end

  assign req.linked    = linked;
  assign req.enabled   = enabled;
  assign path.linked   = linked;
  assign path.park_tms = park_tms;
  assign path.oe_window = oe_window;

endmodule

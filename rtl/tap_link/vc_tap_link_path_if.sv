// Chain-path interface: the flop-driven selects of the TMS, TDI and TDO muxes
// and the parking TMS value.
interface vc_tap_link_path_if
  import vc_tap_link_pkg::*;
#(
    parameter int unsigned N_TAPS = N_TAPS_DEFAULT
);

  logic [N_TAPS-1:0] linked;  // per TAP: in the chain (chip TMS) or parked
  logic              park_tms;  // TMS of an unlinked TAP
  logic              oe_window;  // the chain is in Shift-IR or Shift-DR (falling edge)

  modport ctrl(output linked, output park_tms, output oe_window);

  modport chain(input linked, input park_tms, input oe_window);
endinterface

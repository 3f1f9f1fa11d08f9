// Link-request interface: the staged selection from the link register to the
// link controller, and what the controller linked and sees enabled, for
// Capture-DR.
interface vc_tap_link_req_if
  import vc_tap_link_pkg::*;
#(
    parameter int unsigned N_TAPS = N_TAPS_DEFAULT
);

  logic [N_TAPS-1:0] request;  // update stage of the link register
  logic [N_TAPS-1:0] linked;  // TAPs in the chain now
  logic [N_TAPS-1:0] enabled;  // chip-side enables, synchronized

  modport link_reg(output request, input linked, input enabled);

  modport ctrl(input request, output linked, output enabled);
endinterface

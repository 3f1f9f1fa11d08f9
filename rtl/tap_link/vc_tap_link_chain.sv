// Chain datapath: per-TAP TMS mux (chip TMS or the parking value) and the
// TDI/TDO ripple from vestige_clamp through the linked TAPs to chip TDO.
// Combinational; every select is a flop that changes only in Run-Test/Idle.
module vc_tap_link_chain
  import vc_tap_link_pkg::*;
#(
    parameter int unsigned N_TAPS = N_TAPS_DEFAULT
) (
    input  logic                                  tms,
    input  logic                                  vc_tdo,
    input  logic                                  vc_tdo_oe,
    input  logic                     [N_TAPS-1:0] tap_tdo,
    input  logic                     [N_TAPS-1:0] tap_tdo_oe,
           vc_tap_link_path_if.chain              path,
    output logic                     [N_TAPS-1:0] tap_tms,
    output logic                     [N_TAPS-1:0] tap_tdi,
    output logic                                  tdo,
    output logic                                  tdo_oe
);

  logic stage_tdo;
  logic stage_tdo_oe;

  // With the select stable at 0 the output is the parking flop alone: the
  // chip TMS cannot reach a parked TAP.
  for (genvar tap = 0; tap < N_TAPS; tap++) begin : g_tms
    assign tap_tms[tap] = path.linked[tap] ? tms : path.park_tms;
  end

  // Each TAP's TDI is the TDO of the nearest linked stage before it; an
  // unlinked TAP passes the stage on. Chip TDO and its enable come from the
  // last linked stage, so they follow the last linked TAP; the enable is also
  // held to the chain's shift states by the window flop, the last gate.
  always_comb begin
    stage_tdo    = vc_tdo;
    stage_tdo_oe = vc_tdo_oe;
    for (int tap = 0; tap < N_TAPS; tap++) begin
      tap_tdi[tap] = stage_tdo;
      if (path.linked[tap]) begin
        stage_tdo    = tap_tdo[tap];
        stage_tdo_oe = tap_tdo_oe[tap];
      end
    end
    tdo    = stage_tdo;
    tdo_oe = stage_tdo_oe & path.oe_window;
  end

endmodule

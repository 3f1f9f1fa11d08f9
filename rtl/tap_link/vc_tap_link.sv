// vc_tap_link top: links up to N_TAPS internal TAPs into the scan chain behind
// vestige_clamp through a link register on its extension port, parking every
// unlinked TAP in Run-Test/Idle. Flat ports; only unit wiring lives here.
module vc_tap_link
  import vc_tap_link_pkg::*;
#(
    parameter int unsigned N_TAPS = N_TAPS_DEFAULT
) (
    // Chip test access port
    input  logic              tck,
    input  logic              tms,
    input  logic              tdi,
    input  logic              trst_n,
    output logic              tdo,
    output logic              tdo_oe,
    // Power-on reset
    input  logic              por_n,
    // vestige_clamp's TDO and its enable, the first stage of the chain
    input  logic              vc_tdo,
    input  logic              vc_tdo_oe,
    // vestige_clamp's extension port, TAP_LINK instruction
    input  logic              ext_select,
    input  logic              ext_tdi,
    input  logic              ext_capture_dr,
    input  logic              ext_shift_dr,
    input  logic              ext_update_dr,
    input  logic              ext_run_test_idle,
    input  logic              ext_test_logic_reset,
    output logic              ext_tdo,
    // Internal TAPs, in chain order
    output logic [N_TAPS-1:0] tap_tms,
    output logic [N_TAPS-1:0] tap_tdi,
    output logic [N_TAPS-1:0] tap_trst_n,
    input  logic [N_TAPS-1:0] tap_tdo,
    input  logic [N_TAPS-1:0] tap_tdo_oe,
    input  logic [N_TAPS-1:0] tap_enable
);

  if (N_TAPS < 1 || N_TAPS > MAX_TAPS) begin : g_bad_n_taps
    $error("N_TAPS must be 1..%0d", MAX_TAPS);
  end

  logic tck_rst_n;
  logic unused_inputs;

  vc_tap_link_state_if tracker_bus ();
  vc_tap_link_req_if #(.N_TAPS(N_TAPS)) req_bus ();
  vc_tap_link_path_if #(.N_TAPS(N_TAPS)) path_bus ();

  // Chip TDI goes straight to vestige_clamp, the first stage; the link
  // register shifts from ext_tdi. vestige_clamp's own state decodes are for
  // the bound checker: the block times every change by its own tracker.
  assign unused_inputs = ^{tdi, ext_run_test_idle, ext_test_logic_reset};

  vc_tap_link_tracker u_tracker (
      .tck      (tck),
      .tms      (tms),
      .trst_n   (trst_n),
      .por_n    (por_n),
      .tck_rst_n(tck_rst_n),
      .tracker  (tracker_bus.tracker)
  );

  vc_tap_link_reg #(
      .N_TAPS(N_TAPS)
  ) u_link_reg (
      .tck           (tck),
      .tck_rst_n     (tck_rst_n),
      .ext_select    (ext_select),
      .ext_tdi       (ext_tdi),
      .ext_capture_dr(ext_capture_dr),
      .ext_shift_dr  (ext_shift_dr),
      .ext_update_dr (ext_update_dr),
      .ext_tdo       (ext_tdo),
      .tracker       (tracker_bus.client),
      .req           (req_bus.link_reg)
  );

  vc_tap_link_ctrl #(
      .N_TAPS(N_TAPS)
  ) u_ctrl (
      .tck       (tck),
      .tck_rst_n (tck_rst_n),
      .tap_enable(tap_enable),
      .tracker   (tracker_bus.client),
      .req       (req_bus.ctrl),
      .path      (path_bus.ctrl)
  );

  vc_tap_link_chain #(
      .N_TAPS(N_TAPS)
  ) u_chain (
      .tms       (tms),
      .vc_tdo    (vc_tdo),
      .vc_tdo_oe (vc_tdo_oe),
      .tap_tdo   (tap_tdo),
      .tap_tdo_oe(tap_tdo_oe),
      .path      (path_bus.chain),
      .tap_tms   (tap_tms),
      .tap_tdi   (tap_tdi),
      .tdo       (tdo),
      .tdo_oe    (tdo_oe)
  );

  // 1149.1 TRST* for every internal TAP: the chip's TRST* and POR, so that
  // after any reset every TAP starts in Test-Logic-Reset with the chain.
  assign tap_trst_n = {N_TAPS{tck_rst_n}};

endmodule

`timescale 1ns / 1ps
// Bound checker of vc_bsr, the pin-change rule: under boundary-scan control (Mode) pad_out, pad_oe
// and isolated core_in move only at a falling edge in Update-IR or Update-DR (BSR selected), at
// the falling edge after a DRIVE (its group), or as Mode falls; Mode and HighZ keep drivers off.
module vc_bsr_checker
  import vc_pkg::*;
#(
    parameter int unsigned NUM_PINS = NUM_PINS_DEFAULT,
    parameter int unsigned PINS_PER_CTRL = PINS_PER_CTRL_DEFAULT,
    // 1 only in the checker's own probe bench: a violation is counted and named, not fatal.
    parameter bit PROBE = 1'b0,
    localparam int unsigned NUM_GROUPS = num_groups(NUM_PINS, PINS_PER_CTRL)
) (
    input logic                         tck,
    input tap_state_e                   state,
    input dr_sel_e                      dr_sel,
    input logic                         mode,
    input logic                         highz,
    input logic                         mode_in,
    input logic                         ctrl_reset_n,
    input logic                         drive_valid,
    input logic       [GROUP_IDX_W-1:0] drive_group,
    input logic       [   NUM_PINS-1:0] pad_out,
    input logic       [   NUM_PINS-1:0] pad_oe,
    input logic       [   NUM_PINS-1:0] core_in,
    input logic       [   NUM_PINS-1:0] pad_in,
    input logic       [   NUM_PINS-1:0] core_out,
    input logic       [ NUM_GROUPS-1:0] core_oe
);

  string fail_tag;
  initial begin
    string test_name;
    string path;
    int unsigned dot;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unknown";
    path = $sformatf("%m");
    dot  = 0;
    while (dot < path.len() && path[dot] != ".") dot++;
    fail_tag = $sformatf("FAIL %s.%s: vc_bsr_checker %m", path.substr(0, dot - 1), test_name);
  end

  longint unsigned violations = 0;
  string           last_violation = "";
  function automatic void violation(input string what);
    violations++;
    last_violation = what;
    if (PROBE) begin
      $display("CHECKER-PROBE %m caught at %0t: %s", $time, what);
    end else begin
      $display("%s %s at %0t", fail_tag, what, $time);
      $fatal(1);
    end
  endfunction

  // The BSR does not see TRST*/POR; they clear Mode and ModeIn, which ends test control. Every
  // check here holds while Mode (ModeIn for core_in) stays set, where a reset cannot act unseen.
  int unsigned edges_seen = 0;
  always @(posedge tck or negedge tck) begin
    if (edges_seen < 4) edges_seen <= edges_seen + 1;
  end

  logic checked;
  assign checked = (edges_seen >= 2);

  // A falling edge at which the rule lets a pin move under Mode. Test-Logic-Reset with
  // persistence off and TRST*/POR release the pins by clearing Mode, after which they are not
  // under test control; with persistence on, Test-Logic-Reset is not an allowed edge.
  logic bsr_update;
  assign bsr_update = (state == TAP_UPDATE_DR) && (dr_sel == DR_BSR);
  logic allowed_fall;
  assign allowed_fall = (state == TAP_UPDATE_IR) || bsr_update || drive_valid;

  // Event counts, printed at the end so that a run shows what was checked.
  longint unsigned edges_checked = 0;
  longint unsigned pin_events_checked = 0;
  longint unsigned test_control_edges = 0;
  always @(posedge tck or negedge tck) begin
    if (checked) edges_checked <= edges_checked + 1;
    if (checked && mode) test_control_edges <= test_control_edges + 1;
  end

  final begin
    $display("CHECKER vc_bsr_checker %m: %0d edges, %0d under test control, %0d pin events",
             edges_checked, test_control_edges, pin_events_checked);
    if (edges_checked == 0) $display("%s checked no TCK edge", fail_tag);
  end

  // Event-level form of the rule, per pin: the falling edge is recorded in the active region,
  // before the flops it clocks settle, with the pins it may move (all of them at Update-IR and
  // at a BSR Update-DR, the DRIVE group's after a DRIVE). Any other move of a pin under test
  // control, between edges included, fails. A move in which Mode (ModeIn) falls is a return to
  // system logic, checked in vc_tpc_checker for when Mode may fall.
  realtime                fall_time = -1.0;
  logic    [NUM_PINS-1:0] fall_pad_mask = '0;
  logic    [NUM_PINS-1:0] fall_core_mask = '0;
  always @(negedge tck) begin
    fall_time = $realtime;
    fall_pad_mask = (state == TAP_UPDATE_IR || bsr_update) ? '1 : '0;
    fall_core_mask = (state == TAP_UPDATE_IR || bsr_update) ? '1 : '0;
    if (drive_valid === 1'b1) begin
      for (int unsigned pin = 0; pin < NUM_PINS; pin++) begin
        if (pin / PINS_PER_CTRL == int'(drive_group)) fall_pad_mask[pin] = 1'b1;
      end
    end
  end

  logic [NUM_PINS-1:0] pad_out_seen;
  logic [NUM_PINS-1:0] pad_oe_seen;
  logic [NUM_PINS-1:0] core_in_seen;
  always @(pad_out or pad_oe or core_in) begin
    logic [NUM_PINS-1:0] pad_moved;
    logic [NUM_PINS-1:0] core_moved;
    logic                exempt;
    pad_moved = '0;
    if (mode === 1'b1) pad_moved = pad_moved | (pad_out ^ pad_out_seen);
    if (mode === 1'b1) pad_moved = pad_moved | (pad_oe ^ pad_oe_seen);
    core_moved = (mode_in === 1'b1) ? (core_in ^ core_in_seen) : '0;
    exempt = (edges_seen < 2);
    if (!exempt && (pad_moved != '0 || core_moved != '0)) begin
      pin_events_checked++;
      if (fall_time != $realtime) begin
        violation(
            $sformatf(
            "pins %b / core inputs %b moved under test control between edges", pad_moved, core_moved
            ));
      end
      if ((pad_moved & ~fall_pad_mask) != '0 || (core_moved & ~fall_core_mask) != '0) begin
        violation($sformatf(
                  "pins %b / core inputs %b moved at a falling edge the rule forbids",
                  pad_moved & ~fall_pad_mask,
                  core_moved & ~fall_core_mask
                  ));
      end
    end
    pad_out_seen = pad_out;
    pad_oe_seen  = pad_oe;
    core_in_seen = core_in;
  end

  a_pads_move_only_at_allowed_edges :
  assert property (@(tck) (checked && $past(
      mode
  ) && mode && ($changed(
      pad_out
  ) || $changed(
      pad_oe
  ))) |-> ($past(
      tck
  ) && $past(
      allowed_fall
  )))
  else violation("pad_out/pad_oe changed under test control outside an allowed falling edge");

  a_core_in_moves_only_at_updates :
  assert property (@(tck) (checked && $past(
      mode_in
  ) && mode_in && $changed(
      core_in
  )) |-> ($past(
      tck
  ) && $past(
      bsr_update
  )))
  else violation("isolated core_in changed outside a falling edge in a BSR Update-DR");

  a_highz_drivers_off :
  assert property (@(tck) (mode && highz) |-> (pad_oe == '0))
  else violation("Mode and HighZ set but a pad driver is on");

  // Under Mode = 0 the pads follow the system, whatever HighZ and the update stage hold; likewise
  // the core inputs under ModeIn = 0.
  logic [NUM_PINS-1:0] core_oe_pins;
  always_comb begin
    for (int unsigned pin = 0; pin < NUM_PINS; pin++)
    core_oe_pins[pin] = core_oe[pin/PINS_PER_CTRL];
  end

  a_system_pads_without_mode :
  assert property (@(tck) (checked && !mode) |-> (pad_out == core_out && pad_oe == core_oe_pins))
  else violation("Mode clear but a pad does not follow core_out/core_oe");

  a_system_core_in_without_mode_in :
  assert property (@(tck) (checked && !mode_in) |-> (core_in == pad_in))
  else violation("ModeIn clear but a core input does not follow its pad");

endmodule

bind vc_bsr vc_bsr_checker #(
    .NUM_PINS     (NUM_PINS),
    .PINS_PER_CTRL(PINS_PER_CTRL)
) u_vc_bsr_checker (
    .tck         (tck),
    .state       (tap.state),
    .dr_sel      (tap.cur.dr_sel),
    .mode        (pins.mode),
    .highz       (pins.highz),
    .mode_in     (pins.mode_in),
    .ctrl_reset_n(pins.ctrl_reset_n),
    .drive_valid (drive.valid),
    .drive_group (drive.group),
    .pad_out     (pad_out),
    .pad_oe      (pad_oe),
    .core_in     (core_in),
    .pad_in      (pad_in),
    .core_out    (core_out),
    .core_oe     (core_oe)
);

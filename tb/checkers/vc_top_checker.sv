// Bound checker of vestige_clamp: the pin-change rule on the pads and core inputs, TDO and TDO_OE
// timing, and the count of Mode, HighZ, ModeIn and gated Reset* toggles in Test-Logic-Reset while
// persistence is on. At the end of every run it prints TLR_TOGGLES <n>, the number of
// Test-Logic-Reset passes with persistence on (so a zero toggle count is never vacuous) and the
// pin-change target line.
module vc_top_checker
  import vc_pkg::*;
#(
    parameter int unsigned NUM_PINS = NUM_PINS_DEFAULT,
    parameter int unsigned PINS_PER_CTRL = PINS_PER_CTRL_DEFAULT
) (
    input logic                         tck,
    input logic                         tck_rst_n,
    input tap_state_e                   state,
    input logic                         persist,
    input logic                         mode,
    input logic                         highz,
    input logic                         mode_in,
    input logic                         ctrl_reset_n,
    input logic                         drive_valid,
    input logic       [GROUP_IDX_W-1:0] drive_group,
    input logic       [   NUM_PINS-1:0] pad_out,
    input logic       [   NUM_PINS-1:0] pad_oe,
    input logic       [   NUM_PINS-1:0] core_in,
    input logic                         tdo,
    input logic                         tdo_oe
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
    fail_tag = $sformatf("FAIL %s.%s: vc_top_checker", path.substr(0, dot - 1), test_name);
  end

  // Violations are counted and each printed as a FAIL line (the first few in full), so that the
  // run fails and the end-of-run counts cover everything the run did.
  localparam int unsigned MAX_REPORTED = 10;

  longint unsigned tlr_toggles = 0;
  longint unsigned pin_change_violations = 0;
  longint unsigned tlr_passes_persist = 0;
  longint unsigned tlr_falls_persist = 0;
  longint unsigned reported = 0;
  bit              summary_printed = 1'b0;

  function automatic void report_summary();
    if (!summary_printed) begin
      $display("TLR_TOGGLES %0d", tlr_toggles);
      $display("COVER tlr_pass_persist %0d", tlr_passes_persist);
      $display("COVER tlr_fall_persist %0d", tlr_falls_persist);
      $display("TARGET pin_change_violations count=%0d limit=0", pin_change_violations);
    end
    summary_printed = 1'b1;
  endfunction

  function automatic void violation(input string reason);
    reported++;
    if (reported <= MAX_REPORTED) $display("%s %s at %0t", fail_tag, reason, $time);
    else if (reported == MAX_REPORTED + 1) $display("%s further violations not listed", fail_tag);
  endfunction

  function automatic void fail(input string reason);
    $display("%s %s at %0t", fail_tag, reason, $time);
    report_summary();
    $fatal(1);
  endfunction

  final report_summary();

  // Checks start once TRST*/POR has put every flop in a known state.
  bit reset_seen = 1'b0;
  bit checking = 1'b0;
  always @(negedge tck_rst_n) reset_seen = 1'b1;
  always @(posedge tck_rst_n) if (reset_seen) checking = 1'b1;

  // Each falling edge is recorded in the active region, before the flops it clocks settle, with
  // the pins it may change: every pin in Update-IR, Update-DR and in Test-Logic-Reset with
  // persistence off; the DRIVE group's pins after an engine DRIVE. Core inputs under isolation
  // change only with the input cells' update stage or ModeIn (Update-DR, Update-IR, and
  // Test-Logic-Reset with persistence off).
  time                       fall_time = 0;
  tap_state_e                fall_state = TAP_TEST_LOGIC_RESET;
  logic       [NUM_PINS-1:0] fall_pin_mask = '0;
  bit                        fall_core_allowed = 1'b0;
  time                       reset_time = 0;
  bit                        last_fall_in_tlr = 1'b0;
  logic                      fall_mode = 1'b0;
  // The two-stage ControlR preset request, kept from the TAP state and persistence: the gated
  // Reset* after a falling edge is the inverse of the request made two falling edges earlier.
  logic                      shadow_req = 1'b0;
  logic                      shadow_due = 1'b0;
  logic                      expected_ctrl_reset_n = 1'b1;

  always @(negedge tck) begin
    fall_time  = $time;
    fall_state = state;
    fall_mode  = mode;
    if (tck_rst_n !== 1'b1) begin
      // TCK running during TRST*/POR: the pipeline is held in its reset state.
      shadow_req = 1'b1;
      shadow_due = 1'b0;
      expected_ctrl_reset_n = 1'b1;
    end else begin
      expected_ctrl_reset_n = !shadow_due;
      shadow_due = shadow_req;
      shadow_req = (state == TAP_TEST_LOGIC_RESET) && (persist == 1'b0);
    end
    if (state == TAP_UPDATE_IR || state == TAP_UPDATE_DR ||
        (state == TAP_TEST_LOGIC_RESET && persist == 1'b0)) begin
      fall_pin_mask = '1;
      fall_core_allowed = 1'b1;
    end else begin
      fall_pin_mask = '0;
      fall_core_allowed = 1'b0;
    end
    if (drive_valid == 1'b1) begin
      for (int unsigned pin = 0; pin < NUM_PINS; pin++) begin
        if (pin / PINS_PER_CTRL == int'(drive_group)) fall_pin_mask[pin] = 1'b1;
      end
    end
    // A Test-Logic-Reset pass is a run of falling edges in that state.
    if (checking && tck_rst_n == 1'b1 && state == TAP_TEST_LOGIC_RESET && persist == 1'b1) begin
      tlr_falls_persist++;
      if (!last_fall_in_tlr) tlr_passes_persist++;
    end
    last_fall_in_tlr = (state == TAP_TEST_LOGIC_RESET);
  end

  always @(negedge tck_rst_n) begin
    reset_time = $time;
    last_fall_in_tlr = 1'b0;
    shadow_req = 1'b1;
    shadow_due = 1'b0;
    expected_ctrl_reset_n = 1'b1;
  end

  function automatic bit in_reset();
    return tck_rst_n !== 1'b1 || reset_time == $time;
  endfunction

  // Pin-change rule: while under test control a pad moves only at an allowed falling edge.
  logic [NUM_PINS-1:0] pad_out_seen;
  logic [NUM_PINS-1:0] pad_oe_seen;
  always @(pad_out or pad_oe) begin
    logic [NUM_PINS-1:0] changed;
    changed = (pad_out ^ pad_out_seen) | (pad_oe ^ pad_oe_seen);
    if (checking && !in_reset() && mode == 1'b1) begin
      for (int unsigned pin = 0; pin < NUM_PINS; pin++) begin
        if (changed[pin] != 1'b0 && !(fall_time == $time && fall_pin_mask[pin])) begin
          pin_change_violations++;
          violation($sformatf(
                    "pad %0d changed under test control outside an allowed falling edge %s",
                    pin,
                    (fall_time == $time) ? fall_state.name() : "(no TCK edge)"
                    ));
        end
      end
    end
    pad_out_seen = pad_out;
    pad_oe_seen  = pad_oe;
  end

  logic [NUM_PINS-1:0] core_in_seen;
  always @(core_in) begin
    if (checking && !in_reset() && mode_in == 1'b1 && core_in != core_in_seen &&
        !(fall_time == $time && fall_core_allowed)) begin
      pin_change_violations++;
      violation($sformatf(
                "core_in changed under isolation outside an allowed falling edge %s",
                (fall_time == $time) ? fall_state.name() : "(no TCK edge)"
                ));
    end
    core_in_seen = core_in;
  end

  // TDO and TDO_OE are falling-edge flops.
  always @(tdo or tdo_oe) begin
    if (checking && !in_reset() && fall_time != $time) begin
      fail("TDO or TDO_OE changed outside a falling TCK edge");
    end
  end

  // TDO_OE is high exactly in Shift-IR and Shift-DR (loaded at the falling edge in that state).
  a_tdo_oe_only_in_shift :
  assert property (@(posedge tck) disable iff (!tck_rst_n || !checking)
      tdo_oe == (state == TAP_SHIFT_IR || state == TAP_SHIFT_DR))
  else fail("TDO_OE does not match the shift states");

  // Mode and ModeIn move only at Update-IR, in Test-Logic-Reset with persistence off, and at
  // TRST*/POR; HighZ at Update-IR or, masked, at an edge with Mode clear before it; the gated
  // Reset* as the preset request two falling edges earlier says. Any move in Test-Logic-Reset
  // with persistence on is counted.
  logic [1:0] held_seen;
  logic       highz_seen;
  logic       ctrl_reset_n_seen;
  always @(mode or highz or mode_in or ctrl_reset_n) begin
    logic held_moved;
    logic highz_moved;
    logic reset_moved;
    held_moved  = ({mode, mode_in} != held_seen);
    highz_moved = (highz != highz_seen);
    reset_moved = (ctrl_reset_n != ctrl_reset_n_seen);
    if (checking && !in_reset() && (held_moved || highz_moved || reset_moved)) begin
      if (fall_time != $time) begin
        fail("Mode/HighZ/ModeIn/Reset* changed outside a falling TCK edge");
      end else if (fall_state == TAP_TEST_LOGIC_RESET && persist == 1'b1) begin
        tlr_toggles++;
        violation("Mode/HighZ/ModeIn/Reset* toggled in Test-Logic-Reset with persistence on");
      end else if (held_moved && fall_state != TAP_UPDATE_IR &&
                   fall_state != TAP_TEST_LOGIC_RESET) begin
        fail($sformatf("Mode/ModeIn changed at a falling edge in %s", fall_state.name()));
      end else if (highz_moved && fall_mode == 1'b1 && fall_state != TAP_UPDATE_IR) begin
        fail($sformatf("HighZ changed under Mode at a falling edge in %s", fall_state.name()));
      end else if (reset_moved && ctrl_reset_n != expected_ctrl_reset_n) begin
        fail($sformatf(
             "gated Reset* %b at a falling edge in %s, the preset request gives %b",
             ctrl_reset_n,
             fall_state.name(),
             expected_ctrl_reset_n
             ));
      end
    end
    held_seen = {mode, mode_in};
    highz_seen = highz;
    ctrl_reset_n_seen = ctrl_reset_n;
  end

  // The gated Reset* after every falling edge, also where it does not move.
  always @(posedge tck) begin
    if (checking && tck_rst_n == 1'b1 && reset_time < fall_time &&
        ctrl_reset_n != expected_ctrl_reset_n) begin
      fail($sformatf(
           "gated Reset* %b after a falling edge in %s, the preset request gives %b",
           ctrl_reset_n,
           fall_state.name(),
           expected_ctrl_reset_n
           ));
    end
  end

endmodule

bind vestige_clamp vc_top_checker #(
    .NUM_PINS     (NUM_PINS),
    .PINS_PER_CTRL(PINS_PER_CTRL)
) u_top_checker (
    .tck         (tck),
    .tck_rst_n   (tck_rst_n),
    .state       (tap_bus.state),
    .persist     (pin_ctrl.persist),
    .mode        (pin_ctrl.mode),
    .highz       (pin_ctrl.highz),
    .mode_in     (pin_ctrl.mode_in),
    .ctrl_reset_n(pin_ctrl.ctrl_reset_n),
    .drive_valid (drive.valid),
    .drive_group (drive.group),
    .pad_out     (pad_out),
    .pad_oe      (pad_oe),
    .core_in     (core_in),
    .tdo         (tdo),
    .tdo_oe      (tdo_oe)
);

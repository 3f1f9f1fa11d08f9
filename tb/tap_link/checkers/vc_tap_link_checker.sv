// Bound checker of vc_tap_link: parked TAPs get TMS low, the chain changes only at a falling edge
// in Run-Test/Idle, the TDO path select is stable elsewhere, the request follows its update and
// clear rules, the tracker agrees with vestige_clamp's state decodes, and TDO enable stays in the
// shift states and never moves with a chain change. Each violation prints a FAIL line.
module vc_tap_link_checker
  import vc_tap_link_pkg::*;
#(
    parameter int unsigned N_TAPS = N_TAPS_DEFAULT
) (
    input logic              tck,
    input logic              tck_rst_n,
    input logic              tms,
    input logic [       3:0] state,
    input logic [N_TAPS-1:0] request,
    input logic [N_TAPS-1:0] enabled,
    input logic [N_TAPS-1:0] linked,
    input logic [N_TAPS-1:0] path_linked,
    input logic              park_tms,
    input logic              oe_window,
    input logic [N_TAPS-1:0] tap_tms,
    input logic              tdo_oe,
    input logic              ext_select,
    input logic              ext_update_dr,
    input logic              ext_run_test_idle,
    input logic              ext_test_logic_reset
);
  localparam logic [3:0] RTI = 4'(TL_RUN_TEST_IDLE);
  localparam logic [3:0] TLR = 4'(TL_TEST_LOGIC_RESET);
  localparam logic [3:0] SHIFT_IR = 4'(TL_SHIFT_IR);
  localparam logic [3:0] SHIFT_DR = 4'(TL_SHIFT_DR);

  string fail_tag;
  initial begin
    string test_name;
    string path;
    int unsigned dot;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unknown";
    path = $sformatf("%m");
    dot  = 0;
    while (dot < path.len() && path[dot] != ".") dot++;
    fail_tag = $sformatf("FAIL %s.%s: vc_tap_link_checker", path.substr(0, dot - 1), test_name);
  end

  longint unsigned violations = 0;
  longint unsigned link_changes = 0;
  longint unsigned parked_rises = 0;
  longint unsigned tracker_compares = 0;
  bit              summary_printed = 1'b0;

  function automatic void violation(input string reason);
    violations++;
    if (violations <= 10) $display("%s %s at %0t", fail_tag, reason, $time);
    else if (violations == 11) $display("%s further violations not listed", fail_tag);
  endfunction

  final begin
    if (!summary_printed) begin
      $display("COVER tap_link_changes %0d", link_changes);
      $display("COVER tap_link_parked_rises %0d", parked_rises);
      $display("COVER tap_link_tracker_compares %0d", tracker_compares);
    end
    summary_printed = 1'b1;
  end

  // Checks start once TRST*/POR has put every flop in a known state.
  bit  reset_seen = 1'b0;
  bit  checking = 1'b0;
  time reset_time = 0;
  bit  fall_since_release = 1'b0;
  bit  fall_seen = 1'b0;
  always @(negedge tck_rst_n) begin
    reset_seen = 1'b1;
    reset_time = $time;
    fall_since_release = 1'b0;
    fall_seen = 1'b0;  // the last falling edge's record does not cover a reset after it
  end
  always @(posedge tck_rst_n) if (reset_seen) checking = 1'b1;

  function automatic bit in_reset();
    return tck_rst_n !== 1'b1 || reset_time == $time;
  endfunction

  // Each falling edge is recorded in the active region, before the flops it clocks update.
  time               fall_time = 0;
  logic [       3:0] fall_state;
  logic [N_TAPS-1:0] fall_link_next;
  logic [N_TAPS-1:0] fall_request;
  logic              fall_select_update;

  always @(negedge tck) begin
    fall_time = $time;
    fall_state = state;
    fall_link_next = request & enabled;
    fall_request = request;
    fall_select_update = ext_select && ext_update_dr;
    fall_seen = checking && !in_reset();
    if (checking && !in_reset()) begin
      // The tracker and vestige_clamp's decodes both come from rising-edge state flops.
      tracker_compares++;
      if (ext_run_test_idle !== (state == RTI) || ext_test_logic_reset !== (state == TLR))
        violation($sformatf(
                  "tracker state %h disagrees with ext_run_test_idle=%b ext_test_logic_reset=%b",
                  state,
                  ext_run_test_idle,
                  ext_test_logic_reset
                  ));
    end
    if (tck_rst_n === 1'b1) fall_since_release = 1'b1;
  end

  // At each rising edge: the TMS every internal TAP samples, the parking flop, and what the last
  // falling edge did to linked and request.
  always @(posedge tck) begin
    if (checking && !in_reset()) begin
      for (int unsigned index = 0; index < N_TAPS; index++) begin
        logic want_tms;
        want_tms = linked[index] ? tms : park_tms;
        if (linked[index] === 1'b0 && park_tms === 1'b0) parked_rises++;
        if (linked[index] === 1'b0 && park_tms === 1'b0 && tap_tms[index] !== 1'b0)
          violation($sformatf("parked TAP %0d sees TMS %b", index, tap_tms[index]));
        else if (tap_tms[index] !== want_tms)
          violation($sformatf(
                    "tap_tms[%0d] = %b, expected %b (linked %b, park_tms %b)",
                    index,
                    tap_tms[index],
                    want_tms,
                    linked[index],
                    park_tms
                    ));
      end
      if (fall_since_release && park_tms !== 1'b0)
        violation("park_tms is not 0 after the first falling edge since TRST*/POR");
      // The TDO window follows the tracker's shift states, like a TAP's own TDO enable flop; the
      // chip enable is never on outside them.
      if (fall_seen && oe_window !== (fall_state == SHIFT_IR || fall_state == SHIFT_DR))
        violation($sformatf("oe_window = %b after a falling edge in state %h", oe_window, fall_state
                  ));
      if (tdo_oe !== 1'b0 && state != SHIFT_IR && state != SHIFT_DR)
        violation($sformatf("tdo_oe = %b in state %h", tdo_oe, state));
      if (fall_seen && fall_state == RTI && linked !== fall_link_next)
        violation(
            $sformatf(
            "linked = %b after a falling edge in Run-Test/Idle, expected %b", linked, fall_link_next
            ));
      if (fall_seen && fall_state == TLR && request !== '0)
        violation($sformatf("request = %b after a falling edge in Test-Logic-Reset", request));
      if (fall_seen && fall_state != TLR && !fall_select_update && request !== fall_request)
        violation(
            $sformatf(
            "request changed from %b to %b outside Update-DR of TAP_LINK", fall_request, request));
    end else if (reset_seen && tck_rst_n === 1'b0) begin
      if (park_tms !== 1'b1 || linked !== '0 || request !== '0 || oe_window !== 1'b0 ||
          enabled !== '0)
        violation(
            "TRST*/POR asserted but park_tms, linked, request, oe_window or enabled not reset");
    end
  end

  // The chain and its TDO path select change only at a falling edge in Run-Test/Idle.
  function automatic bit change_allowed();
    return fall_time == $time && fall_state == RTI;
  endfunction

  // TDO enable never moves in the time step of a chain change (whichever of the two is seen first)
  // and is off whenever the chain changes.
  time link_change_time = 0;
  time tdo_oe_change_time = 0;
  always @(linked) begin
    if (checking && !in_reset()) begin
      link_changes++;
      link_change_time = $time;
      if (!change_allowed())
        violation($sformatf("linked changed to %b outside a falling edge in Run-Test/Idle", linked
                  ));
      if (tdo_oe_change_time == $time) violation("tdo_oe changed with a chain change");
      if (tdo_oe !== 1'b0) violation("chain changed while tdo_oe is 1");
    end
  end

  always @(tdo_oe) begin
    if (checking && !in_reset()) begin
      tdo_oe_change_time = $time;
      if (link_change_time == $time) violation("tdo_oe changed with a chain change");
    end
  end

  always @(path_linked) begin
    if (checking && !in_reset() && !change_allowed())
      violation($sformatf("TDO path select changed to %b outside Run-Test/Idle", path_linked));
  end

endmodule

bind vc_tap_link vc_tap_link_checker #(
    .N_TAPS(N_TAPS)
) u_tap_link_checker (
    .tck                 (tck),
    .tck_rst_n           (tck_rst_n),
    .tms                 (tms),
    .state               (u_tracker.state),
    .request             (u_link_reg.request),
    .enabled             (u_ctrl.enabled),
    .linked              (u_ctrl.linked),
    .path_linked         (path_bus.linked),
    .park_tms            (u_ctrl.park_tms),
    .oe_window           (u_ctrl.oe_window),
    .tap_tms             (tap_tms),
    .tdo_oe              (tdo_oe),
    .ext_select          (ext_select),
    .ext_update_dr       (ext_update_dr),
    .ext_run_test_idle   (ext_run_test_idle),
    .ext_test_logic_reset(ext_test_logic_reset)
);

`timescale 1ns / 1ps
// Bound checker of vc_tpc: persistence and the pin-control nets follow the persistence table at
// the falling edge in Update-IR and in Test-Logic-Reset, HighZ moves only under Mode = 0 or at a
// test Update-IR, the gated Reset* follows the two-stage preset request, nothing moves between
// edges, and TRST*/POR clear persistence, Mode and ModeIn at once. Prints its event counts.
module vc_tpc_checker
  import vc_pkg::*;
#(
    // 1 only in the checker's own probe bench: a violation is counted and named, not fatal.
    parameter bit PROBE = 1'b0
) (
    input logic           tck,
    input logic           tck_rst_n,
    input tap_state_e     state,
    input decoded_instr_t next,
    input logic           iso,
    input logic           persist,
    input logic           mode,
    input logic           highz,
    input logic           mode_in,
    input logic           ctrl_reset_n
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
    fail_tag = $sformatf("FAIL %s.%s: vc_tpc_checker %m", path.substr(0, dot - 1), test_name);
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

  // Sampling is at both TCK edges. A value that differs from the previous sample while the
  // previous edge was a falling one ($past(tck) = 1) was loaded at that falling edge, in the state
  // $past(state). A TRST*/POR between two edges suspends the comparison across it.
  int unsigned edges_seen = 0;
  bit          reset_between_edges = 1'b0;
  always @(posedge tck or negedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) reset_between_edges <= 1'b1;
    else reset_between_edges <= 1'b0;
  end
  always @(posedge tck or negedge tck) begin
    if (edges_seen < 4) edges_seen <= edges_seen + 1;
  end

  logic checked;
  assign checked = (edges_seen >= 2) && !reset_between_edges && tck_rst_n;

  logic [2:0] held_nets;
  assign held_nets = {persist, mode, mode_in};

  logic [3:0] pin_nets;
  assign pin_nets = {mode, highz, mode_in, ctrl_reset_n};

  // Event counts, printed at the end so that a run shows what was checked.
  longint unsigned edges_checked = 0;
  longint unsigned update_ir_checked = 0;
  longint unsigned hold_falls_checked = 0;
  longint unsigned net_events_checked = 0;
  always @(posedge tck or negedge tck) begin
    if (checked) edges_checked <= edges_checked + 1;
    if (checked && !tck && state == TAP_UPDATE_IR) update_ir_checked <= update_ir_checked + 1;
    if (checked && !tck && persist === 1'b1) hold_falls_checked <= hold_falls_checked + 1;
  end

  final begin
    $display("CHECKER vc_tpc_checker %m: %0d edges, %0d Update-IR, %0d hold falls, %0d net events",
             edges_checked, update_ir_checked, hold_falls_checked, net_events_checked);
    if (edges_checked == 0) $display("%s checked no TCK edge after TRST*/POR", fail_tag);
  end

  // Expected persistence after Update-IR, from the instruction being loaded.
  function automatic logic persist_after(input decoded_instr_t loaded, input logic previous);
    if (loaded.instr == INSTR_CLAMP_HOLD) return 1'b1;
    if (loaded.instr == INSTR_CLAMP_RELEASE) return 1'b0;
    return previous;
  endfunction

  // Each net is a flop output with no gate after it: it may move only in the time step of a
  // falling TCK edge or of TRST*/POR, never between edges; HighZ has no reset and does not move
  // at TRST*/POR (it would fall with Mode).
  realtime fall_time = -1.0;
  realtime reset_time = -1.0;
  logic    highz_seen;
  always @(negedge tck) fall_time = $realtime;
  always @(negedge tck_rst_n) reset_time = $realtime;
  always @(persist or mode or highz or mode_in or ctrl_reset_n) begin
    if (edges_seen >= 2 && tck_rst_n === 1'b1 && reset_time != $realtime) begin
      net_events_checked++;
      if (fall_time != $realtime) begin
        violation("persist/mode/highz/mode_in/ctrl_reset_n moved between TCK edges");
      end
    end
    if (edges_seen >= 2 && highz !== highz_seen && fall_time != $realtime &&
        (reset_time == $realtime || tck_rst_n !== 1'b1)) begin
      violation("highz moved at TRST*/POR");
    end
    highz_seen = highz;
  end

  // The two-stage ControlR preset request, kept here from the TAP state and persistence: the
  // gated Reset* after each falling edge is the inverse of the request two edges earlier; TRST*
  // and POR set the first stage, clear the second and release the gated Reset* at once.
  logic shadow_req = 1'b0;
  logic shadow_due = 1'b0;
  logic expected_ctrl_reset_n = 1'b1;
  bit   shadow_known = 1'b0;
  always @(negedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      shadow_req = 1'b1;
      shadow_due = 1'b0;
      expected_ctrl_reset_n = 1'b1;
      shadow_known = 1'b1;
    end else begin
      expected_ctrl_reset_n = !shadow_due;
      shadow_due = shadow_req;
      shadow_req = (state == TAP_TEST_LOGIC_RESET) && !persist;
    end
  end

  function automatic bit ir_exit_or_pause(input tap_state_e value);
    return value == TAP_EXIT1_IR || value == TAP_PAUSE_IR || value == TAP_EXIT2_IR;
  endfunction

  a_reset_values :
  assert property (@(tck) (!tck_rst_n || reset_between_edges) |-> ({
      persist, mode, mode_in, ctrl_reset_n} == 4'b0001))
  else violation("persist/mode/mode_in not cleared or gated Reset* not released by TRST*/POR");

  a_change_only_update_ir_or_tlr :
  assert property (@(tck) (checked && $changed(
      held_nets
  )) |-> ($past(
      tck
  ) && ($past(
      state
  ) == TAP_UPDATE_IR || $past(
      state
  ) == TAP_TEST_LOGIC_RESET)))
  else violation("persist/mode/mode_in changed outside Update-IR or TLR falling edge");

  // HighZ under Mode = 0, outside Update-IR: preloaded with the HIGHZ class of the IR decode in
  // Exit1-IR, Pause-IR and Exit2-IR, cleared elsewhere.
  a_highz_masked :
  assert property (@(tck) (checked && $past(
      tck
  ) && !$past(
      mode
  ) && $past(
      state
  ) != TAP_UPDATE_IR) |-> (highz == (ir_exit_or_pause(
      $past(state)
  ) && $past(
      next.pin_class
  ) == PIN_HIGHZ)))
  else violation("highz under mode = 0 is not the preload or 0");

  // HighZ under Mode = 1 moves only at Update-IR.
  a_highz_held_under_mode :
  assert property (@(tck) (checked && $past(
      tck
  ) && $past(
      mode
  ) && $past(
      state
  ) != TAP_UPDATE_IR) |-> $stable(
      highz
  ))
  else violation("highz moved under mode = 1 outside Update-IR");

  a_highz_only_falling :
  assert property (@(tck) (checked && !$past(tck)) |-> $stable(highz))
  else violation("highz changed at a rising edge");

  a_gated_reset_pipeline :
  assert property (@(tck) (checked && shadow_known && $past(
      tck
  )) |-> (ctrl_reset_n == expected_ctrl_reset_n))
  else violation("gated Reset* does not follow the preset request two falling edges earlier");

  // The hold rule: with persistence on, the four nets move only at Update-IR of a test-mode
  // instruction (BSR or HIGHZ class); a system-class instruction and Test-Logic-Reset keep them.
  a_hold_only_test_update_ir :
  assert property (@(tck) (checked && $past(
      persist
  ) && $changed(
      pin_nets
  )) |-> ($past(
      tck
  ) && $past(
      state
  ) == TAP_UPDATE_IR && $past(
      next.pin_class
  ) != PIN_SYSTEM))
  else violation("a pin-control net moved with persistence on other than at a test Update-IR");

  a_gated_reset_only_fall :
  assert property (@(tck) (checked && !$past(tck)) |-> $stable(ctrl_reset_n))
  else violation("gated Reset* changed at a rising edge");

  a_hold_in_tlr :
  assert property (@(tck) (checked && $past(
      tck
  ) && $past(
      state
  ) == TAP_TEST_LOGIC_RESET && $past(
      persist
  )) |-> ($stable(
      held_nets
  ) && $stable(
      ctrl_reset_n
  )))
  else violation("a pin-control net moved in Test-Logic-Reset with persistence on");

  a_release_in_tlr :
  assert property (@(tck) (checked && $past(
      tck
  ) && $past(
      state
  ) == TAP_TEST_LOGIC_RESET && !$past(
      persist
  )) |-> ({mode, mode_in} == 2'b00 && !persist))
  else violation("Test-Logic-Reset with persistence off did not return pins to system logic");

  a_persist_set_by_hold :
  assert property (@(tck) (checked && $rose(
      persist
  )) |-> ($past(
      tck
  ) && $past(
      state
  ) == TAP_UPDATE_IR && $past(
      next.instr
  ) == INSTR_CLAMP_HOLD))
  else violation("persistence set other than by CLAMP_HOLD at Update-IR");

  a_persist_cleared_by_release :
  assert property (@(tck) (checked && $fell(
      persist
  )) |-> ($past(
      tck
  ) && $past(
      state
  ) == TAP_UPDATE_IR && $past(
      next.instr
  ) == INSTR_CLAMP_RELEASE))
  else violation("persistence cleared other than by CLAMP_RELEASE or TRST*/POR");

  a_update_ir_persist :
  assert property (@(tck) (checked && $past(
      tck
  ) && $past(
      state
  ) == TAP_UPDATE_IR) |-> (persist == persist_after(
      $past(next), $past(persist)
  )))
  else violation("persistence after Update-IR does not follow the instruction");

  a_update_ir_bsr_class :
  assert property (@(tck) (checked && $past(
      tck
  ) && $past(
      state
  ) == TAP_UPDATE_IR && $past(
      next.pin_class
  ) == PIN_BSR) |-> ({mode, mode_in} == {1'b1, $past(
      iso
  )} && highz == ($past(
      mode
  ) ? 1'b0 : $past(
      highz
  ))))
  else violation("BSR-driven instruction: not mode=1 mode_in=iso, highz 0 or kept (preloaded)");

  a_update_ir_highz_class :
  assert property (@(tck) (checked && $past(
      tck
  ) && $past(
      state
  ) == TAP_UPDATE_IR && $past(
      next.pin_class
  ) == PIN_HIGHZ) |-> ({mode, mode_in} == {1'b1, $past(
      iso
  )} && highz == ($past(
      mode
  ) ? 1'b1 : $past(
      highz
  ))))
  else violation("HIGHZ-class instruction: not mode=1 mode_in=iso, highz 1 or kept (preloaded)");

  a_update_ir_system_class :
  assert property (@(tck) (checked && $past(
      tck
  ) && $past(
      state
  ) == TAP_UPDATE_IR && $past(
      next.pin_class
  ) == PIN_SYSTEM) |-> ($stable(
      highz
  ) && (persist ? $stable(
      {mode, mode_in}
  ) : ({mode, mode_in} == 2'b00))))
  else violation("system-class instruction neither held (persist) nor released the pins");

endmodule

bind vc_tpc vc_tpc_checker u_vc_tpc_checker (
    .tck         (tck),
    .tck_rst_n   (tck_rst_n),
    .state       (tap.state),
    .next        (tap.next),
    .iso         (iso),
    .persist     (pins.persist),
    .mode        (pins.mode),
    .highz       (pins.highz),
    .mode_in     (pins.mode_in),
    .ctrl_reset_n(pins.ctrl_reset_n)
);

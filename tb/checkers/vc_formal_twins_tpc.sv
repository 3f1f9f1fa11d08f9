// Simulation twin of the vc_tpc proof in formal/: persistence and the pin-control flops
// (falling TCK), as concurrent SVA bound to every vc_tpc.
// A reset between two edges, which the proof models as one reset step, is tracked by a flag.

module vc_formal_twins_tpc
  import vc_pkg::*;
(
    input logic           tck,
    input logic           tck_rst_n,
    input tap_state_e     state,
    input decoded_instr_t next,
    input logic           persist,
    input logic           mode,
    input logic           highz,
    input logic           mode_in,
    input logic           ctrl_reset_n
);

  // reset_seen: TRST*/POR since the previous falling edge; started: a reset has been seen.
  bit reset_seen = 1'b0;
  bit started = 1'b0;
  always @(negedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) reset_seen <= 1'b1;
    else reset_seen <= 1'b0;
  end
  always @(negedge tck) if (reset_seen) started <= 1'b1;

  logic [3:0] nets;
  logic       reset_now;
  logic       tlr;
  logic       update_ir;
  logic       hold_ir;
  logic       release_ir;
  logic       system_ir;
  assign nets = {mode, highz, mode_in, ctrl_reset_n};

  // The nets at the previous falling edge, to tell whether they moved.
  logic [3:0] prev_nets;
  logic       nets_stable;
  logic       pins_stable;
  always @(negedge tck) prev_nets <= nets;
  assign nets_stable = (nets == prev_nets);
  assign pins_stable = (nets[3:1] == prev_nets[3:1]);
  assign reset_now = !tck_rst_n || reset_seen;
  assign tlr = (state == TAP_TEST_LOGIC_RESET);
  assign update_ir = (state == TAP_UPDATE_IR);
  assign hold_ir = update_ir && (next.instr == INSTR_CLAMP_HOLD);
  assign release_ir = update_ir && (next.instr == INSTR_CLAMP_RELEASE);
  assign system_ir = update_ir && (next.pin_class != PIN_BSR) && (next.pin_class != PIN_HIGHZ)
      && (next.instr != INSTR_CLAMP_RELEASE);

  tpc_reset_clears_all :
  assert property (@(negedge tck) (!tck_rst_n || reset_seen) |-> ({persist, nets} == 5'b00000))
  else $fatal(1, "FAIL %m: tpc_reset_clears_all");

  // Each property below reads: what the edge after this one may show; a reset between the two
  // edges (reset_seen there) is the proofs' reset step.
  tpc_persist_set_only_by_hold :
  assert property (@(negedge tck) (started && !persist && !hold_ir) |=> !persist)
  else $fatal(1, "FAIL %m: tpc_persist_set_only_by_hold");

  tpc_persist_clear_only_by_release_or_reset :
  assert property (@(negedge tck) (started && persist && !release_ir) |=> (persist || reset_now))
  else $fatal(1, "FAIL %m: tpc_persist_clear_only_by_release_or_reset");

  tpc_hold_sets_persist :
  assert property (@(negedge tck) (started && tck_rst_n && hold_ir) |=> (persist || reset_now))
  else $fatal(1, "FAIL %m: tpc_hold_sets_persist");

  tpc_release_clears_persist :
  assert property (@(negedge tck) (started && release_ir) |=> !persist)
  else $fatal(1, "FAIL %m: tpc_release_clears_persist");

  tpc_tlr_keeps_persist :
  assert property (@(negedge tck) (started && tlr) |=> ($stable(persist) || reset_now))
  else $fatal(1, "FAIL %m: tpc_tlr_keeps_persist");

  tpc_hold_through_tlr :
  assert property (@(negedge tck) (started && persist && tlr) |=> (nets_stable || reset_now))
  else $fatal(1, "FAIL %m: tpc_hold_through_tlr");

  tpc_hold_through_system_instr :
  assert property (@(negedge tck) (started && persist && system_ir) |=> (nets_stable || reset_now))
  else $fatal(1, "FAIL %m: tpc_hold_through_system_instr");

  tpc_gated_reset_off_with_persist :
  assert property (@(negedge tck) (started && persist) |=> (ctrl_reset_n || reset_now))
  else $fatal(1, "FAIL %m: tpc_gated_reset_off_with_persist");

  // Mode, HighZ and ModeIn move only at a falling edge in Update-IR or Test-Logic-Reset.
  tpc_nets_change_only_update_ir_or_tlr :
  assert property (@(negedge tck) (started && !update_ir && !tlr) |=> (pins_stable || reset_now))
  else $fatal(1, "FAIL %m: tpc_nets_change_only_update_ir_or_tlr");

endmodule

bind vc_tpc vc_formal_twins_tpc u_vc_formal_twins_tpc (
    .tck         (tck),
    .tck_rst_n   (tck_rst_n),
    .state       (tap.state),
    .next        (tap.next),
    .persist     (pins.persist),
    .mode        (pins.mode),
    .highz       (pins.highz),
    .mode_in     (pins.mode_in),
    .ctrl_reset_n(pins.ctrl_reset_n)
);

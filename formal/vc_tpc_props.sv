// Formal harness and properties of vc_tpc: persistence changes only at the Update-IR of CLAMP_HOLD
// or CLAMP_RELEASE or at TRST*/POR, and with persistence on neither Test-Logic-Reset nor a
// system-class instruction moves the Mode, HighZ, ModeIn or gated Reset* flops.
module vc_tpc_props
  import vc_pkg::*;
(
    input logic           tck,
    input logic           tck_rst_n,
    input tap_state_e     state,
    input decoded_instr_t cur_instr,
    input decoded_instr_t next_instr,
    input logic           iso
);

  // One clock: every flop of vc_tpc is on the falling TCK edge, so each solver step is one
  // falling edge and async2sync turns TRST*/POR into a step that shows and loads the reset value
  // at once, which is what the asynchronous flops do between two edges. The TAP state and both
  // instructions are free at every edge, a superset of what vc_tap produces; the state levels
  // are the decode of the state, as the TAP-state interface defines them.
  vc_tap_if tap_bus ();
  vc_pin_ctrl_if pin_ctrl ();

  vc_free_tap u_free_tap (
      .state     (state),
      .cur_instr (cur_instr),
      .next_instr(next_instr),
      .tap       (tap_bus.tap)
  );

  vc_tpc u_tpc (
      .tck      (tck),
      .tck_rst_n(tck_rst_n),
      .tap      (tap_bus.client),
      .iso      (iso),
      .pins     (pin_ctrl.tpc)
  );

  // History of the previous falling edge. past_valid is a proof-only flop with an initial value;
  // the design itself never relies on one.
  logic                 past_valid = 1'b0;
  logic                 prev_rst_n;
  logic                 prev_tlr;
  logic                 prev_update_ir;
  decoded_instr_t       prev_next;
  logic                 prev_persist;
  logic           [3:0] prev_nets;
  logic           [3:0] nets;

  assign nets = {pin_ctrl.mode, pin_ctrl.highz, pin_ctrl.mode_in, pin_ctrl.ctrl_reset_n};

  always_ff @(negedge tck) begin
    past_valid     <= 1'b1;
    prev_rst_n     <= tck_rst_n;
    prev_tlr       <= tap_bus.test_logic_reset;
    prev_update_ir <= tap_bus.update_ir;
    prev_next      <= next_instr;
    prev_persist   <= pin_ctrl.persist;
    prev_nets      <= nets;
  end

  logic prev_hold_ir;
  logic prev_release_ir;
  logic prev_system_ir;
  assign prev_hold_ir = prev_update_ir && (prev_next.instr == INSTR_CLAMP_HOLD);
  assign prev_release_ir = prev_update_ir && (prev_next.instr == INSTR_CLAMP_RELEASE);
  // A system-class instruction other than CLAMP_RELEASE: with the hold on it must hold the pins.
  assign prev_system_ir = prev_update_ir && (prev_next.pin_class != PIN_BSR)
      && (prev_next.pin_class != PIN_HIGHZ) && (prev_next.instr != INSTR_CLAMP_RELEASE);

  // The block starts in power-on reset.
  tpc_starts_in_reset :
  assume property (@(negedge tck) past_valid || !tck_rst_n);

  tpc_reset_clears_all :
  assert property (@(negedge tck) !tck_rst_n -> ({pin_ctrl.persist, nets} == 5'b00000));

  tpc_persist_set_only_by_hold :
  assert property (@(negedge tck) (past_valid && pin_ctrl.persist && !prev_persist)
      -> prev_hold_ir);

  tpc_persist_clear_only_by_release_or_reset :
  assert property (@(negedge tck) (past_valid && !pin_ctrl.persist && prev_persist)
      -> (!tck_rst_n || prev_release_ir));

  tpc_hold_sets_persist :
  assert property (@(negedge tck) (past_valid && prev_rst_n && tck_rst_n && prev_hold_ir)
      -> pin_ctrl.persist);

  tpc_release_clears_persist :
  assert property (@(negedge tck) (past_valid && prev_release_ir) -> !pin_ctrl.persist);

  tpc_tlr_keeps_persist :
  assert property (@(negedge tck) (past_valid && tck_rst_n && prev_tlr)
      -> (pin_ctrl.persist == prev_persist));

  tpc_hold_through_tlr :
  assert property (@(negedge tck) (past_valid && tck_rst_n && prev_persist && prev_tlr)
      -> (nets == prev_nets));

  tpc_hold_through_system_instr :
  assert property (@(negedge tck) (past_valid && tck_rst_n && prev_persist && prev_system_ir)
      -> (nets == prev_nets));

  tpc_gated_reset_off_with_persist :
  assert property (@(negedge tck) (past_valid && tck_rst_n && prev_persist)
      -> pin_ctrl.ctrl_reset_n);

  // Mode, HighZ and ModeIn move only at a falling edge in Update-IR or Test-Logic-Reset.
  tpc_nets_change_only_update_ir_or_tlr :
  assert property (@(negedge tck) (past_valid && tck_rst_n && (nets[3:1] != prev_nets[3:1]))
      -> (prev_update_ir || prev_tlr));

endmodule

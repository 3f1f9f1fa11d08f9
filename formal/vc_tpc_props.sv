// Formal harness and properties of vc_tpc: persistence changes only at the Update-IR of CLAMP_HOLD
// or CLAMP_RELEASE or at TRST*/POR; with persistence on neither Test-Logic-Reset nor a
// system-class instruction moves Mode, HighZ, ModeIn or gated Reset*; and the pad cells see one
// input change per edge: Mode, HighZ and the ControlR preset never move at the same edge.
module vc_tpc_props
  import vc_pkg::*;
(
    input logic           tck,
    input logic           tck_rst_n,
    input logic           tms,
    input decoded_instr_t cur_instr,
    input decoded_instr_t next_instr,
    input logic           iso
);

  // One clock: each solver step is one TCK period, and async2sync turns TRST*/POR into a step
  // that shows and loads the reset value at once, with that step's falling edge for the flops
  // that have no reset (HighZ). The TAP state comes from the block's own state machine with a
  // free TMS, so state sequences are those of IEEE 1149.1; the instructions are free, except
  // that the IR shift stage, whose decode is next_instr, changes only at a rising edge in
  // Capture-IR or Shift-IR (or at a reset), as in vc_ir. The state levels are the decode of
  // the state, as the TAP-state interface defines them.
  tap_state_e state;
  vc_tap_if tap_bus ();
  vc_pin_ctrl_if pin_ctrl ();

  // The state machine's rising edge and the controller's falling edge of one TCK period are one
  // step here: the machine is clocked by the inverted TCK, so that both share one polarity.
  logic fsm_clk;
  assign fsm_clk = !tck;

  vc_tap_fsm u_tap_fsm (
      .tck      (fsm_clk),
      .tck_rst_n(tck_rst_n),
      .tms      (tms),
      .state    (state)
  );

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

  // History of the previous steps. past_valid is a proof-only flop with an initial value; the
  // design itself never relies on one.
  logic                 past_valid = 1'b0;
  logic                 past2_valid = 1'b0;
  logic                 past3_valid = 1'b0;
  logic                 prev_rst_n;
  logic                 prev2_rst_n;
  logic                 prev3_rst_n;
  logic                 prev_tlr;
  logic                 prev_update_ir;
  logic                 prev_shift_stage_moves;
  decoded_instr_t       prev_next;
  logic                 prev_persist;
  logic                 prev_request;
  logic                 prev2_request;
  logic                 prev3_request;
  logic                 prev_mode;
  logic                 prev_highz;
  logic                 prev_mode_in;
  logic                 prev_ctrl_reset_n;
  logic           [3:0] prev_nets;
  logic           [3:0] nets;
  logic                 request;

  assign nets = {pin_ctrl.mode, pin_ctrl.highz, pin_ctrl.mode_in, pin_ctrl.ctrl_reset_n};
  // A ControlR preset request: a falling edge in Test-Logic-Reset with persistence off.
  assign request = tap_bus.test_logic_reset && !pin_ctrl.persist;

  always_ff @(negedge tck) begin
    past_valid             <= 1'b1;
    past2_valid            <= past_valid;
    past3_valid            <= past2_valid;
    prev_rst_n             <= tck_rst_n;
    prev2_rst_n            <= prev_rst_n;
    prev3_rst_n            <= prev2_rst_n;
    prev_tlr               <= tap_bus.test_logic_reset;
    prev_update_ir         <= tap_bus.update_ir;
    prev_shift_stage_moves <= tap_bus.capture_ir || tap_bus.shift_ir;
    prev_next              <= next_instr;
    prev_persist           <= pin_ctrl.persist;
    prev_request           <= request;
    prev2_request          <= prev_request;
    prev3_request          <= prev2_request;
    prev_mode              <= pin_ctrl.mode;
    prev_highz             <= pin_ctrl.highz;
    prev_mode_in           <= pin_ctrl.mode_in;
    prev_ctrl_reset_n      <= pin_ctrl.ctrl_reset_n;
    prev_nets              <= nets;
  end

  logic prev_hold_ir;
  logic prev_release_ir;
  logic prev_system_ir;
  logic edge_only;
  logic mode_moves;
  logic highz_moves;
  logic preset_lands;
  assign prev_hold_ir = prev_update_ir && (prev_next.instr == INSTR_CLAMP_HOLD);
  assign prev_release_ir = prev_update_ir && (prev_next.instr == INSTR_CLAMP_RELEASE);
  // A system-class instruction other than CLAMP_RELEASE: with the hold on it must hold the pins.
  assign prev_system_ir = prev_update_ir && (prev_next.pin_class != PIN_BSR)
      && (prev_next.pin_class != PIN_HIGHZ) && (prev_next.instr != INSTR_CLAMP_RELEASE);
  // A step with no reset in it or before it: one falling edge and nothing else.
  assign edge_only = past_valid && prev_rst_n && tck_rst_n;
  assign mode_moves = (pin_ctrl.mode != prev_mode);
  assign highz_moves = (pin_ctrl.highz != prev_highz);
  // The gated Reset* falls: the ControlR update flops take CTRL_PRESET.
  assign preset_lands = prev_ctrl_reset_n && !pin_ctrl.ctrl_reset_n;

  // The block starts in power-on reset.
  tpc_starts_in_reset :
  assume property (@(negedge tck) past_valid || !tck_rst_n);

  // The IR shift stage moves only at a rising edge in Capture-IR or Shift-IR.
  tpc_next_from_shift_stage :
  assume property (@(negedge tck) !edge_only || prev_shift_stage_moves
      || (next_instr == prev_next));

  tpc_reset_values :
  assert property (@(negedge tck) !tck_rst_n -> ({pin_ctrl.persist, pin_ctrl.mode,
      pin_ctrl.mode_in, pin_ctrl.ctrl_reset_n} == 4'b0001));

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
  assert property (@(negedge tck) (edge_only && prev_persist && prev_tlr) -> (nets == prev_nets));

  tpc_hold_through_system_instr :
  assert property (@(negedge tck) (edge_only && prev_persist && prev_system_ir)
      -> (nets == prev_nets));

  tpc_gated_reset_off_with_persist :
  assert property (@(negedge tck) (past_valid && tck_rst_n && prev_persist)
      -> pin_ctrl.ctrl_reset_n);

  // Mode and ModeIn move only at a falling edge in Update-IR or Test-Logic-Reset (or at a reset).
  tpc_mode_changes_only_update_ir_or_tlr :
  assert property (@(negedge tck) (edge_only && (mode_moves
      || (pin_ctrl.mode_in != prev_mode_in))) -> (prev_update_ir || prev_tlr));

  // HighZ moves while Mode masks it (Mode 0 before and after), or at an Update-IR between two
  // test-class instructions.
  tpc_highz_moves_masked_or_test_to_test :
  assert property (@(negedge tck) (edge_only && highz_moves)
      -> ((!prev_mode && !pin_ctrl.mode) || (prev_update_ir && prev_mode && pin_ctrl.mode)));

  // One input change per pad cell and edge: the pad-enable mux sees Mode or its test-side
  // enable (HighZ gate: HighZ, ControlR update value) move, never both; the HighZ gate sees
  // HighZ or the preset, never both.
  tpc_oe_mux_one_input :
  assert property (@(negedge tck) edge_only -> !(mode_moves && (highz_moves || preset_lands)));

  tpc_highz_gate_one_input :
  assert property (@(negedge tck) edge_only -> !(highz_moves && preset_lands));

  // At TRST*/POR Mode and ModeIn fall and the gated Reset* is released, so no preset lands there;
  // HighZ has no reset, so it does not move with Mode.
  tpc_no_preset_at_reset :
  assert property (@(negedge tck) (past_valid && !tck_rst_n) -> pin_ctrl.ctrl_reset_n);

  // The preset lands at the second falling edge after a request (the request is made at the
  // edge three steps back, from the state and persistence shown before it), Mode already low.
  tpc_preset_two_edges_after_request :
  assert property (@(negedge tck) (past3_valid && prev3_request && prev2_rst_n && prev_rst_n
      && tck_rst_n) -> (!pin_ctrl.ctrl_reset_n && !prev_mode && !pin_ctrl.mode));

  // The pads follow the instruction table at every Update-IR with persistence off or a test
  // class: BSR class drives from the boundary register, HIGHZ class turns the drivers off.
  tpc_bsr_class_drives :
  assert property (@(negedge tck) (edge_only && prev_update_ir
      && (prev_next.pin_class == PIN_BSR)) -> (pin_ctrl.mode && !pin_ctrl.highz));

  tpc_highz_class_drivers_off :
  assert property (@(negedge tck) (edge_only && prev_update_ir
      && (prev_next.pin_class == PIN_HIGHZ)) -> (pin_ctrl.mode && pin_ctrl.highz));

endmodule

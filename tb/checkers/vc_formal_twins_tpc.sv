// Simulation twin of the vc_tpc proof in formal/: persistence, the pin-control flops and their
// sequencing (one pad-cell input change per edge), as concurrent SVA bound to every vc_tpc.
// Each assertion samples before a falling edge, so it compares what the previous edge left with
// what the edge before it left; a reset between two edges, the proof's reset step, is a flag.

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

  logic reset_now;
  logic tlr;
  logic update_ir;
  logic request;
  assign reset_now = !tck_rst_n || reset_seen;
  assign tlr       = (state == TAP_TEST_LOGIC_RESET);
  assign update_ir = (state == TAP_UPDATE_IR);
  assign request   = tlr && !persist;

  // What the previous edges saw, as the proof's history: index 1 is one edge back.
  logic           [3:0] nets;
  logic           [3:0] prev_nets;
  logic                 prev_reset;
  logic                 prev2_reset;
  logic                 prev3_valid;
  logic                 prev_tlr;
  logic                 prev_update_ir;
  decoded_instr_t       prev_next;
  logic                 prev_persist;
  logic           [3:1] request_history;
  int unsigned          edges_since_start = 0;
  assign nets = {mode, highz, mode_in, ctrl_reset_n};

  always @(negedge tck) begin
    prev_nets       <= nets;
    prev_reset      <= reset_now;
    prev2_reset     <= prev_reset;
    prev_tlr        <= tlr;
    prev_update_ir  <= update_ir;
    prev_next       <= next;
    prev_persist    <= persist;
    request_history <= {request_history[2:1], request};
    if (started && edges_since_start < 4) edges_since_start <= edges_since_start + 1;
  end
  assign prev3_valid = (edges_since_start >= 4);

  logic hold_ir;
  logic release_ir;
  logic system_ir;
  logic edge_only;
  logic mode_moves;
  logic highz_moves;
  logic preset_lands;
  assign hold_ir = prev_update_ir && (prev_next.instr == INSTR_CLAMP_HOLD);
  assign release_ir = prev_update_ir && (prev_next.instr == INSTR_CLAMP_RELEASE);
  assign system_ir = prev_update_ir && (prev_next.pin_class != PIN_BSR)
      && (prev_next.pin_class != PIN_HIGHZ) && (prev_next.instr != INSTR_CLAMP_RELEASE);
  assign edge_only = started && (edges_since_start >= 1) && !reset_now && !prev_reset;
  assign mode_moves = (mode != prev_nets[3]);
  assign highz_moves = (highz != prev_nets[2]);
  assign preset_lands = prev_nets[0] && !ctrl_reset_n;

  tpc_reset_values :
  assert property (@(negedge tck) !tck_rst_n |-> ({persist, mode, mode_in, ctrl_reset_n} == 4'b0001
      ))
  else $fatal(1, "FAIL %m: tpc_reset_values");

  tpc_persist_set_only_by_hold :
  assert property (@(negedge tck) (edge_only && persist && !prev_persist) |-> hold_ir)
  else $fatal(1, "FAIL %m: tpc_persist_set_only_by_hold");

  tpc_persist_clear_only_by_release_or_reset :
  assert property (@(negedge tck) (started && !prev_reset && !persist && prev_persist) |-> (
      reset_now || release_ir))
  else $fatal(1, "FAIL %m: tpc_persist_clear_only_by_release_or_reset");

  tpc_hold_sets_persist :
  assert property (@(negedge tck) (edge_only && hold_ir) |-> persist)
  else $fatal(1, "FAIL %m: tpc_hold_sets_persist");

  tpc_release_clears_persist :
  assert property (@(negedge tck) (edge_only && release_ir) |-> !persist)
  else $fatal(1, "FAIL %m: tpc_release_clears_persist");

  tpc_tlr_keeps_persist :
  assert property (@(negedge tck) (edge_only && prev_tlr) |-> (persist == prev_persist))
  else $fatal(1, "FAIL %m: tpc_tlr_keeps_persist");

  tpc_hold_through_tlr :
  assert property (@(negedge tck) (edge_only && prev_persist && prev_tlr) |-> (nets == prev_nets))
  else $fatal(1, "FAIL %m: tpc_hold_through_tlr");

  tpc_hold_through_system_instr :
  assert property (@(negedge tck) (edge_only && prev_persist && system_ir) |-> (nets == prev_nets))
  else $fatal(1, "FAIL %m: tpc_hold_through_system_instr");

  tpc_gated_reset_off_with_persist :
  assert property (@(negedge tck) (edge_only && prev_persist) |-> ctrl_reset_n)
  else $fatal(1, "FAIL %m: tpc_gated_reset_off_with_persist");

  tpc_mode_changes_only_update_ir_or_tlr :
  assert property (@(negedge tck) (edge_only && (mode_moves || (mode_in != prev_nets[1]))) |-> (
      prev_update_ir || prev_tlr))
  else $fatal(1, "FAIL %m: tpc_mode_changes_only_update_ir_or_tlr");

  tpc_highz_moves_masked_or_test_to_test :
  assert property (@(negedge tck) (edge_only && highz_moves) |-> ((!prev_nets[3] && !mode) || (
      prev_update_ir && prev_nets[3] && mode)))
  else $fatal(1, "FAIL %m: tpc_highz_moves_masked_or_test_to_test");

  tpc_oe_mux_one_input :
  assert property (@(negedge tck) edge_only |-> !(mode_moves && (highz_moves || preset_lands)))
  else $fatal(1, "FAIL %m: tpc_oe_mux_one_input");

  tpc_highz_gate_one_input :
  assert property (@(negedge tck) edge_only |-> !(highz_moves && preset_lands))
  else $fatal(1, "FAIL %m: tpc_highz_gate_one_input");

  tpc_no_preset_at_reset :
  assert property (@(negedge tck) (started && reset_now) |-> ctrl_reset_n)
  else $fatal(1, "FAIL %m: tpc_no_preset_at_reset");

  tpc_preset_two_edges_after_request :
  assert property (@(negedge tck) (prev3_valid && request_history[3] && !prev2_reset
      && !prev_reset && !reset_now) |-> (!ctrl_reset_n && !prev_nets[3] && !mode))
  else $fatal(1, "FAIL %m: tpc_preset_two_edges_after_request");

  // The proof assumes that the IR shift stage (next) moves only at a rising edge in Capture-IR
  // or Shift-IR; some unit benches scramble it in other states too. The two properties that
  // depend on it are checked where it held at this step and the one before.
  logic prev_capture_or_shift;
  logic next_from_shift_stage;
  logic prev_next_from_shift_stage;
  always @(negedge tck) begin
    prev_capture_or_shift      <= (state == TAP_CAPTURE_IR) || (state == TAP_SHIFT_IR);
    prev_next_from_shift_stage <= next_from_shift_stage;
  end
  assign next_from_shift_stage = reset_now || prev_reset || prev_capture_or_shift
      || (next == prev_next);

  tpc_bsr_class_drives :
  assert property (@(negedge tck) (edge_only && next_from_shift_stage && prev_next_from_shift_stage
      && prev_update_ir && (prev_next.pin_class == PIN_BSR)) |-> (mode && !highz))
  else $fatal(1, "FAIL %m: tpc_bsr_class_drives");

  tpc_highz_class_drivers_off :
  assert property (@(negedge tck) (edge_only && next_from_shift_stage && prev_next_from_shift_stage
      && prev_update_ir && (prev_next.pin_class == PIN_HIGHZ)) |-> (mode && highz))
  else $fatal(1, "FAIL %m: tpc_highz_class_drivers_off");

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

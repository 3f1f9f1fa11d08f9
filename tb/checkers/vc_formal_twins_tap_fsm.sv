// Simulation twin of the vc_tap_fsm proof in formal/: the IEEE 1149.1 state graph (rising TCK),
// as concurrent SVA bound to every vc_tap_fsm.
// A reset between two edges, which the proof models as one reset step, is tracked by a flag.

module vc_formal_twins_tap_fsm
  import vc_pkg::*;
(
    input logic       tck,
    input logic       tck_rst_n,
    input logic       tms,
    input tap_state_e state
);

  function automatic tap_state_e graph_next(input tap_state_e from, input logic tms_value);
    case (from)
      TAP_TEST_LOGIC_RESET: return tms_value ? TAP_TEST_LOGIC_RESET : TAP_RUN_TEST_IDLE;
      TAP_RUN_TEST_IDLE:    return tms_value ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      TAP_SELECT_DR_SCAN:   return tms_value ? TAP_SELECT_IR_SCAN : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR:       return tms_value ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:         return tms_value ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:         return tms_value ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:         return tms_value ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:         return tms_value ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:        return tms_value ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      TAP_SELECT_IR_SCAN:   return tms_value ? TAP_TEST_LOGIC_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR:       return tms_value ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:         return tms_value ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:         return tms_value ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:         return tms_value ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:         return tms_value ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      default:              return tms_value ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
    endcase
  endfunction

  // The proof has no reset assumption, so the checks start at the second rising edge.
  bit          reset_seen = 1'b0;
  int unsigned edges_seen = 0;
  always @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) reset_seen <= 1'b1;
    else reset_seen <= 1'b0;
  end
  always @(posedge tck) if (edges_seen < 2) edges_seen <= edges_seen + 1;

  // What the standard's graph says the next edge must reach.
  bit         prev_rst_n = 1'b0;
  tap_state_e graph_state;
  always @(posedge tck) begin
    prev_rst_n  <= tck_rst_n;
    graph_state <= graph_next(state, tms);
  end

  tap_reset_forces_tlr :
  assert property (@(posedge tck) (!tck_rst_n || reset_seen) |-> (state == TAP_TEST_LOGIC_RESET))
  else $fatal(1, "FAIL %m: tap_reset_forces_tlr");

  tap_follows_1149_graph :
  assert property (@(posedge tck) ((edges_seen == 2) && tck_rst_n && !reset_seen && prev_rst_n)
      |-> (state == graph_state))
  else $fatal(1, "FAIL %m: tap_follows_1149_graph");

  tap_five_tms_high_reach_tlr :
  assert property (@(posedge tck) tms [* 5] |=> (state == TAP_TEST_LOGIC_RESET))
  else $fatal(1, "FAIL %m: tap_five_tms_high_reach_tlr");

endmodule

bind vc_tap_fsm vc_formal_twins_tap_fsm u_vc_formal_twins_tap_fsm (
    .tck      (tck),
    .tck_rst_n(tck_rst_n),
    .tms      (tms),
    .state    (state)
);

// Formal harness and properties of vc_tap_fsm: TRST*/POR forces Test-Logic-Reset, every step
// follows the IEEE 1149.1 state graph, and five TMS-high edges reach Test-Logic-Reset.
module vc_tap_fsm_props
  import vc_pkg::*;
(
    input logic tck,
    input logic tck_rst_n,
    input logic tms
);

  // One clock: the state flops are on the rising TCK edge, so each solver step is one rising
  // edge and async2sync makes TRST*/POR a step that shows and loads Test-Logic-Reset at once.
  // There is no reset assumption: the properties hold from any power-up value of the state.
  tap_state_e state;

  vc_tap_fsm u_fsm (
      .tck      (tck),
      .tck_rst_n(tck_rst_n),
      .tms      (tms),
      .state    (state)
  );

  // The 1149.1 state graph, written out here independently of the design's table.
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

  localparam logic [2:0] TMS_RESET_EDGES = 3'd5;

  // History of the previous rising edge, and the run of consecutive TMS-high edges. Both are
  // proof-only flops; past_valid and the run start from an initial value.
  logic             past_valid = 1'b0;
  logic       [2:0] tms_high_run = 3'd0;
  logic             prev_rst_n;
  logic             prev_tms;
  tap_state_e       prev_state;

  always_ff @(posedge tck) begin
    past_valid <= 1'b1;
    prev_rst_n <= tck_rst_n;
    prev_tms   <= tms;
    prev_state <= state;
    if (!tms) begin
      tms_high_run <= 3'd0;
    end else if (tms_high_run != TMS_RESET_EDGES) begin
      tms_high_run <= tms_high_run + 3'd1;
    end
  end

  tap_reset_forces_tlr :
  assert property (@(posedge tck) !tck_rst_n -> (state == TAP_TEST_LOGIC_RESET));

  // Every edge out of reset lands on the state the standard names, so the state never leaves the
  // sixteen legal ones by a transition either.
  tap_follows_1149_graph :
  assert property (@(posedge tck) (past_valid && prev_rst_n && tck_rst_n) -> (state == graph_next(
      prev_state, prev_tms
  )));

  tap_five_tms_high_reach_tlr :
  assert property (@(posedge tck) (tms_high_run == TMS_RESET_EDGES)
      -> (state == TAP_TEST_LOGIC_RESET));

endmodule

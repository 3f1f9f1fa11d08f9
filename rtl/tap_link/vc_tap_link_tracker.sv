// TAP-state tracker: the block's own copy of the IEEE 1149.1 controller on the
// chip TMS, reset like vestige_clamp's TAP, so it knows when the chain stands
// in Run-Test/Idle or Test-Logic-Reset.
module vc_tap_link_tracker
  import vc_tap_link_pkg::*;
(
    input  logic                        tck,
    input  logic                        tms,
    input  logic                        trst_n,
    input  logic                        por_n,
    output logic                        tck_rst_n,
           vc_tap_link_state_if.tracker tracker
);

  tl_state_e state;
  tl_state_e state_next;

  // The one place TRST* and POR meet: every asynchronous reset of the block
  // and every internal TAP's TRST* is this net, as in vestige_clamp.
  assign tck_rst_n = trst_n & por_n;

  always_comb begin
    unique case (state)
      TL_TEST_LOGIC_RESET: state_next = tms ? TL_TEST_LOGIC_RESET : TL_RUN_TEST_IDLE;
      TL_RUN_TEST_IDLE:    state_next = tms ? TL_SELECT_DR_SCAN : TL_RUN_TEST_IDLE;
      TL_SELECT_DR_SCAN:   state_next = tms ? TL_SELECT_IR_SCAN : TL_CAPTURE_DR;
      TL_CAPTURE_DR:       state_next = tms ? TL_EXIT1_DR : TL_SHIFT_DR;
      TL_SHIFT_DR:         state_next = tms ? TL_EXIT1_DR : TL_SHIFT_DR;
      TL_EXIT1_DR:         state_next = tms ? TL_UPDATE_DR : TL_PAUSE_DR;
      TL_PAUSE_DR:         state_next = tms ? TL_EXIT2_DR : TL_PAUSE_DR;
      TL_EXIT2_DR:         state_next = tms ? TL_UPDATE_DR : TL_SHIFT_DR;
      TL_UPDATE_DR:        state_next = tms ? TL_SELECT_DR_SCAN : TL_RUN_TEST_IDLE;
      TL_SELECT_IR_SCAN:   state_next = tms ? TL_TEST_LOGIC_RESET : TL_CAPTURE_IR;
      TL_CAPTURE_IR:       state_next = tms ? TL_EXIT1_IR : TL_SHIFT_IR;
      TL_SHIFT_IR:         state_next = tms ? TL_EXIT1_IR : TL_SHIFT_IR;
      TL_EXIT1_IR:         state_next = tms ? TL_UPDATE_IR : TL_PAUSE_IR;
      TL_PAUSE_IR:         state_next = tms ? TL_EXIT2_IR : TL_PAUSE_IR;
      TL_EXIT2_IR:         state_next = tms ? TL_UPDATE_IR : TL_SHIFT_IR;
      TL_UPDATE_IR:        state_next = tms ? TL_SELECT_DR_SCAN : TL_RUN_TEST_IDLE;
    endcase
  end

  // Asynchronous: TRST* must reach Test-Logic-Reset with TCK stopped, as the
  // TAP it tracks does.
  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      state <= TL_TEST_LOGIC_RESET;
    end else begin
      state <= state_next;
    end
  end

  assign tracker.test_logic_reset = (state == TL_TEST_LOGIC_RESET);
  assign tracker.run_test_idle    = (state == TL_RUN_TEST_IDLE);
  assign tracker.shift            = (state == TL_SHIFT_IR) || (state == TL_SHIFT_DR);

endmodule

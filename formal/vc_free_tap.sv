// Proof-only driver of the TAP-state interface from a free state and free instructions: the
// state levels are the decode of the state, as the interface defines them. Shared by the unit
// proofs and the engine equivalence proof, whose TAP inputs are all free.
module vc_free_tap
  import vc_pkg::*;
(
    input tap_state_e     state,
    input decoded_instr_t cur_instr,
    input decoded_instr_t next_instr,
          vc_tap_if.tap   tap
);

  assign tap.state            = state;
  assign tap.tdi              = 1'b0;
  assign tap.test_logic_reset = (state == TAP_TEST_LOGIC_RESET);
  assign tap.run_test_idle    = (state == TAP_RUN_TEST_IDLE);
  assign tap.capture_dr       = (state == TAP_CAPTURE_DR);
  assign tap.shift_dr         = (state == TAP_SHIFT_DR);
  assign tap.update_dr        = (state == TAP_UPDATE_DR);
  assign tap.capture_ir       = (state == TAP_CAPTURE_IR);
  assign tap.shift_ir         = (state == TAP_SHIFT_IR);
  assign tap.update_ir        = (state == TAP_UPDATE_IR);
  assign tap.cur              = cur_instr;
  assign tap.next             = next_instr;

endmodule

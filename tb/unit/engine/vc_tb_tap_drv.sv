// Testbench stand-in for the TAP in unit benches: an IEEE 1149.1 state machine on TMS that drives
// vc_tap_if, with the IR update stage loading the testbench's decoded instruction at Update-IR.
module vc_tb_tap_drv
  import vc_pkg::*;
(
    input logic           tck,
    input logic           tms,
    input logic           tdi,
    input logic           rst_n,
    input decoded_instr_t ir_next,
          vc_tap_if.tap   tap
);

  tap_state_e     state_q;
  decoded_instr_t cur_q;

  function automatic tap_state_e next_state(input tap_state_e current, input logic tms_value);
    case (current)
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
      TAP_UPDATE_IR:        return tms_value ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      default:              return TAP_TEST_LOGIC_RESET;
    endcase
  endfunction

  always_ff @(posedge tck or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= TAP_TEST_LOGIC_RESET;
    end else begin
      state_q <= next_state(state_q, tms);
    end
  end

  // The IR update stage acts on the falling edge, as in 1149.1.
  always_ff @(negedge tck or negedge rst_n) begin
    if (!rst_n) begin
      cur_q <= DECODED_IDCODE;
    end else if (state_q == TAP_UPDATE_IR) begin
      cur_q <= ir_next;
    end else if (state_q == TAP_TEST_LOGIC_RESET) begin
      cur_q <= DECODED_IDCODE;
    end
  end

  assign tap.state = state_q;
  assign tap.tdi = tdi;
  assign tap.test_logic_reset = state_q == TAP_TEST_LOGIC_RESET;
  assign tap.run_test_idle = state_q == TAP_RUN_TEST_IDLE;
  assign tap.capture_dr = state_q == TAP_CAPTURE_DR;
  assign tap.shift_dr = state_q == TAP_SHIFT_DR;
  assign tap.update_dr = state_q == TAP_UPDATE_DR;
  assign tap.capture_ir = state_q == TAP_CAPTURE_IR;
  assign tap.shift_ir = state_q == TAP_SHIFT_IR;
  assign tap.update_ir = state_q == TAP_UPDATE_IR;
  assign tap.cur = cur_q;
  assign tap.next = ir_next;

endmodule

`timescale 1ns / 1ps
// Testbench stand-in for the TAP in the pin-control unit bench: an IEEE 1149.1 state machine on
// TMS that drives vc_tap_if. The bench supplies the decode of the IR shift stage (next); the IR
// update stage loads it at the falling edge in Update-IR and IDCODE in Test-Logic-Reset.
module tb_pins_tap_drv
  import vc_pkg::*;
  import vc_ref_tap_pkg::*;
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

  always_ff @(posedge tck or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= TAP_TEST_LOGIC_RESET;
    end else begin
      state_q <= tap_next(state_q, tms);
    end
  end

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

`timescale 1ns / 1ps
// Pin-control unit bench at a second parameter set: 13 pins in groups of four, so the last group
// has one pin, and the ControlR preset at 1 (drivers on after a Test-Logic-Reset).
module tb_pins_p2;
  tb_pins_bench #(
      .TB_NAME      ("tb_pins_p2"),
      .NUM_PINS     (13),
      .PINS_PER_CTRL(4),
      .CTRL_PRESET  (1'b1)
  ) u_bench ();
endmodule

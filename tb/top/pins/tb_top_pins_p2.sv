`timescale 1ns / 1ps
// Top-level pin-behaviour bench at the narrow parameter set: 13 pins in groups of four (the last
// group one pin), four fields (no core isolation), IR_LEN 6 with every opcode moved, extension 0
// high-Z and extension 1 BSR class, and the ControlR preset at 1.
module tb_top_pins_p2;
  import vc_top_cfg_pkg::*;
  tb_top_pins_bench #(
      .CFG    (VC_TOP_CFG_P2),
      .TB_NAME("tb_top_pins_p2")
  ) u_bench ();
endmodule

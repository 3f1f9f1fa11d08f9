`timescale 1ns / 1ps
// Top-level engine bench at the narrow parameter set: a 16-word store with its 16-word park
// program, four fields with their own reset values, 13 pins in groups of four (the last group one
// pin), IR_LEN 6 with moved opcodes, a 3-cycle IC_RESET pulse and the ControlR preset at 1.
module tb_top_engine_p2;
  import vc_top_cfg_pkg::*;
  tb_top_engine_bench #(
      .CFG         (VC_TOP_CFG_P2),
      .TB_NAME     ("tb_top_engine_p2"),
      .PROGRAM_FILE("tests/cases/engine/park_16.hex")
  ) u_bench ();
endmodule

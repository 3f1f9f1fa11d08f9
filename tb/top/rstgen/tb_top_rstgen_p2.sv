`timescale 1ns / 1ps
// Top-level IC_RESET and system-clock bench at the narrow parameter set: a 3-cycle pulse, four
// fields with their own reset values, 13 pins in groups of four and IR_LEN 6 with moved opcodes.
module tb_top_rstgen_p2;
  import vc_top_cfg_pkg::*;
  tb_top_rstgen_bench #(
      .CFG    (VC_TOP_CFG_P2),
      .TB_NAME("tb_top_rstgen_p2")
  ) u_bench ();
endmodule

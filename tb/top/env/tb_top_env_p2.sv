`timescale 1ns / 1ps
// Top-level environment bench at the narrow parameter set: 13 pins in groups of four, a 16-word
// store, four fields, IR_LEN 6 with every opcode moved, two extensions (high-Z and BSR class),
// a 3-cycle IC_RESET pulse and the ControlR preset at 1.
module tb_top_env_p2;
  import vc_top_cfg_pkg::*;
  tb_top_env_bench #(
      .CFG    (VC_TOP_CFG_P2),
      .TB_NAME("tb_top_env_p2")
  ) u_bench ();
endmodule

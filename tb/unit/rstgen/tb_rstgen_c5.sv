`timescale 1ns / 1ps
// vc_rstgen unit bench at a pulse width of five sys_clk cycles.
module tb_rstgen_c5;
  tb_rstgen_bench #(
      .TB_NAME   ("tb_rstgen_c5"),
      .RST_CYCLES(5)
  ) u_bench ();
endmodule

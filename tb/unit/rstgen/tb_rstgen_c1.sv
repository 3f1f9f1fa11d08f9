`timescale 1ns / 1ps
// vc_rstgen unit bench at the narrowest legal pulse width, one sys_clk cycle.
module tb_rstgen_c1;
  tb_rstgen_bench #(
      .TB_NAME   ("tb_rstgen_c1"),
      .RST_CYCLES(1)
  ) u_bench ();
endmodule

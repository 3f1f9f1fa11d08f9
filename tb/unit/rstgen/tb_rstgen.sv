`timescale 1ns / 1ps
// vc_rstgen unit bench at the default pulse width.
module tb_rstgen;
  tb_rstgen_bench #(.TB_NAME("tb_rstgen")) u_bench ();
endmodule

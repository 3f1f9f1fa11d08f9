`timescale 1ns / 1ps
// TRST* reset-domain crossing bench at the default parameters.
module tb_rdc;
  tb_rdc_bench #(.TB_NAME("tb_rdc")) u_bench ();
endmodule

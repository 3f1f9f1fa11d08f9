`timescale 1ns / 1ps
// Top-level IC_RESET and system-clock bench at the block's default parameters.
module tb_top_rstgen;
  tb_top_rstgen_bench #(.TB_NAME("tb_top_rstgen")) u_bench ();
endmodule

`timescale 1ns / 1ps
// Top-level environment bench at the block's default parameters.
module tb_top_env;
  tb_top_env_bench #(.TB_NAME("tb_top_env")) u_bench ();
endmodule

`timescale 1ns / 1ps
// Engine and INIT_DATA unit bench at the default parameters.
module tb_engine;
  tb_engine_bench #(.TB_NAME("tb_engine")) u_bench ();
endmodule

`timescale 1ns / 1ps
// Top-level pin-behaviour bench at the block's default parameters.
module tb_top_pins;
  tb_top_pins_bench #(.TB_NAME("tb_top_pins")) u_bench ();
endmodule

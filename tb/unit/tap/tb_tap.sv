`timescale 1ns / 1ps
// Unit test top of vc_tap with the default parameters of the specification.
module tb_tap;
  tb_tap_bench #(.TB_NAME("tb_tap")) u_bench ();
endmodule

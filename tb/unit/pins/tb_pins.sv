`timescale 1ns / 1ps
// Pin-control unit bench (persistence controller and boundary register) at the default parameters.
module tb_pins;
  tb_pins_bench #(.TB_NAME("tb_pins")) u_bench ();
endmodule

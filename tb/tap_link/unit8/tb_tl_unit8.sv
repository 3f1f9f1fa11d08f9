`timescale 1ns / 1ps
// Unit bench of vc_tap_link at N_TAPS = 8, the largest legal count.
module tb_tl_unit8;
  tb_tl_unit_env #(
      .BENCH ("tb_tl_unit8"),
      .N_TAPS(8)
  ) env ();
endmodule

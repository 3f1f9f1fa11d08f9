`timescale 1ns / 1ps
// Unit bench of vc_tap_link at N_TAPS = 1, the smallest legal count.
module tb_tl_unit1;
  tb_tl_unit_env #(
      .BENCH ("tb_tl_unit1"),
      .N_TAPS(1)
  ) env ();
endmodule

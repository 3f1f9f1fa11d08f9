`timescale 1ns / 1ps
// Unit bench of vc_tap_link at the default N_TAPS = 4.
module tb_tl_unit;
  tb_tl_unit_env #(
      .BENCH ("tb_tl_unit"),
      .N_TAPS(4)
  ) env ();
endmodule

`timescale 1ns / 1ps
// Integration bench with RUNBIST in the HIGHZ pin class.
module tb_mbist_top;
  tb_mbist_top_bench #(
      .TB_NAME      ("tb_mbist_top"),
      .RUNBIST_CLASS(vc_pkg::PIN_HIGHZ)
  ) u_bench ();
endmodule

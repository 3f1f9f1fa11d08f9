`timescale 1ns / 1ps
// Integration bench with RUNBIST in the CLAMP pin class (pins held on the boundary register).
module tb_mbist_top_clamp;
  tb_mbist_top_bench #(
      .TB_NAME      ("tb_mbist_top_clamp"),
      .RUNBIST_CLASS(vc_pkg::PIN_BSR)
  ) u_bench ();
endmodule

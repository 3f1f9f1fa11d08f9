`timescale 1ns / 1ps
// TCK-side bench at 64 words of 32 bits, TCK 25 MHz against sys_clk 50 MHz.
module tb_mbist_tck;
  tb_mbist_tck_bench #(
      .TB_NAME("tb_mbist_tck"),
      .WORDS  (64),
      .WIDTH  (32),
      .TCK_NS (40.0)
  ) u_bench ();
endmodule

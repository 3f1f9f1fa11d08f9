`timescale 1ns / 1ps
// TCK-side bench with a slow TCK (10 MHz) against sys_clk 50 MHz, 16 words of 16 bits.
module tb_mbist_tck_slow;
  tb_mbist_tck_bench #(
      .TB_NAME("tb_mbist_tck_slow"),
      .WORDS  (16),
      .WIDTH  (16),
      .TCK_NS (100.0)
  ) u_bench ();
endmodule

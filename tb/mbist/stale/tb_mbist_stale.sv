`timescale 1ns / 1ps
// Start bookkeeping bench at 16 words of 8 bits, TCK 25 MHz against sys_clk 50 MHz.
module tb_mbist_stale;
  tb_mbist_stale_bench #(
      .TB_NAME("tb_mbist_stale"),
      .WORDS  (16),
      .WIDTH  (8),
      .TCK_NS (40.0)
  ) u_bench ();
endmodule

`timescale 1ns / 1ps
// SRAM model self-test at 48 words of 16 bits: a word count that is no power of two.
module tb_sram_model_w16;
  tb_sram_model_bench #(
      .TB_NAME("tb_sram_model_w16"),
      .WORDS  (48),
      .WIDTH  (16)
  ) u_bench ();
endmodule

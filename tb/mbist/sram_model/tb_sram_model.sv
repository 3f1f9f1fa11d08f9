`timescale 1ns / 1ps
// SRAM model self-test at 64 words of 32 bits.
module tb_sram_model;
  tb_sram_model_bench #(
      .TB_NAME("tb_sram_model"),
      .WORDS  (64),
      .WIDTH  (32)
  ) u_bench ();
endmodule

`timescale 1ns / 1ps
// Sequencer-side bench at the smallest legal memory, 16 words of 8 bits (four backgrounds).
module tb_mbist_seq_w8;
  tb_mbist_seq_bench #(
      .TB_NAME("tb_mbist_seq_w8"),
      .WORDS  (16),
      .WIDTH  (8)
  ) u_bench ();
endmodule

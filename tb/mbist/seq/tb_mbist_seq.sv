`timescale 1ns / 1ps
// Sequencer-side bench at 64 words of 32 bits (six backgrounds).
module tb_mbist_seq;
  tb_mbist_seq_bench #(
      .TB_NAME("tb_mbist_seq"),
      .WORDS  (64),
      .WIDTH  (32)
  ) u_bench ();
endmodule

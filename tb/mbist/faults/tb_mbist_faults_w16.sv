`timescale 1ns / 1ps
// Fault coverage at 32 words of 16 bits (five backgrounds).
module tb_mbist_faults_w16;
  tb_mbist_faults_bench #(
      .TB_NAME("tb_mbist_faults_w16"),
      .WORDS  (32),
      .WIDTH  (16)
  ) u_bench ();
endmodule

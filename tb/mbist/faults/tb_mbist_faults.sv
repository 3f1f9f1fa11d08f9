`timescale 1ns / 1ps
// Fault coverage at 64 words of 32 bits (six backgrounds).
module tb_mbist_faults;
  tb_mbist_faults_bench #(
      .TB_NAME("tb_mbist_faults"),
      .WORDS  (64),
      .WIDTH  (32)
  ) u_bench ();
endmodule

`timescale 1ns / 1ps
// System-clock crossings unit bench at the default fields.
module tb_sys_sync;
  tb_sys_sync_bench #(.TB_NAME("tb_sys_sync")) u_bench ();
endmodule

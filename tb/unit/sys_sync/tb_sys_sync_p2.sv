`timescale 1ns / 1ps
// System-clock crossings unit bench with three fields and a reset value of mixed bits.
module tb_sys_sync_p2;
  tb_sys_sync_bench #(
      .TB_NAME    ("tb_sys_sync_p2"),
      .NUM_FIELDS (3),
      .FIELD_RESET(24'h5A_C3_81)
  ) u_bench ();
endmodule

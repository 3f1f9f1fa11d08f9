`timescale 1ns / 1ps
// Engine and INIT_DATA unit bench at a second parameter set: a short store, four fields, a pin
// count that leaves a one-pin last group, and four pins per control cell.
module tb_engine_p2;
  tb_engine_bench #(
      .TB_NAME      ("tb_engine_p2"),
      .NUM_PINS     (13),
      .PINS_PER_CTRL(4),
      .NUM_FIELDS   (4),
      .FIELD_RESET  (32'hA5_3C_FF_01),
      .CMD_DEPTH    (16)
  ) u_bench ();
endmodule

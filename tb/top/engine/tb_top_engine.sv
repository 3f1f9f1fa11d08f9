`timescale 1ns / 1ps
// Top-level engine bench at the block's default parameters, with the 64-word park program.
module tb_top_engine;
  tb_top_engine_bench #(
      .TB_NAME     ("tb_top_engine"),
      .PROGRAM_FILE("tests/cases/engine/park_64.hex")
  ) u_bench ();
endmodule

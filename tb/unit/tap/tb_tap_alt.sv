`timescale 1ns / 1ps
// Unit test top of vc_tap with a 6-bit IR, non-default opcodes, an IDCODE value with bit 0
// clear (forced to 1) and three extension instructions of each pin class.
module tb_tap_alt;
  import vc_pkg::*;

  tb_tap_bench #(
      .TB_NAME          ("tb_tap_alt"),
      .IR_LEN           (6),
      .IDCODE_VALUE     (32'h8765_4320),
      .OP_BYPASS        (6'b111111),
      .OP_IDCODE        (6'b000110),
      .OP_SAMPLE_PRELOAD(6'b000111),
      .OP_EXTEST        (6'b000101),
      .OP_CLAMP         (6'b001000),
      .OP_HIGHZ         (6'b001001),
      .OP_CLAMP_HOLD    (6'b010000),
      .OP_CLAMP_RELEASE (6'b010001),
      .OP_INIT_SETUP    (6'b010010),
      .OP_INIT_RUN      (6'b010011),
      .OP_IC_RESET      (6'b011111),
      .EXT_COUNT        (3),
      .EXT_OPCODES      ({6'b100010, 6'b100001, 6'b100000}),
      .EXT_PIN_CLASS    ({PIN_HIGHZ, PIN_BSR, PIN_SYSTEM})
  ) u_bench ();
endmodule

// The internal TAPs of the linking benches, in chain order: IR lengths 2 to 8, two without an
// IDCODE, data registers of 1 to 32 bits. A bench with N_TAPS TAPs uses the first N_TAPS rows;
// the OpenOCD script restates the first four.
package vc_tl_bench_cfg_pkg;
  import vc_tl_ref_tap_pkg::*;

  localparam int unsigned TL_BENCH_TAPS = 8;

  localparam int unsigned TAP_IR_LEN[TL_BENCH_TAPS] = '{4, 3, 7, 5, 2, 6, 8, 4};
  localparam bit TAP_HAS_IDCODE[TL_BENCH_TAPS] = '{1, 1, 0, 1, 1, 1, 1, 0};
  localparam logic [31:0] TAP_IDCODE[TL_BENCH_TAPS] = '{
      32'h4BA0_0477,
      32'h1A2B_3C4D,
      32'h0000_0000,
      32'h0F0F_1235,
      32'h2468_ACE1,
      32'h7777_0001,
      32'hC0DE_5A5B,
      32'h0000_0000
  };
  localparam logic [31:0] TAP_IR_CAPTURE[TL_BENCH_TAPS] = '{
      32'b0001,
      32'b101,
      32'b1010101,
      32'b11001,
      32'b01,
      32'b100101,
      32'b10100101,
      32'b1101
  };
  localparam logic [31:0] TAP_OP_IDCODE[TL_BENCH_TAPS] = '{
      32'hE,
      32'h1,
      32'h01,
      32'h01,
      32'h1,
      32'h3E,
      32'h02,
      32'h1
  };
  localparam logic [31:0] TAP_OP_DATA[TL_BENCH_TAPS] = '{
      32'h2,
      32'h2,
      32'h11,
      32'h0C,
      32'h2,
      32'h05,
      32'h81,
      32'h6
  };
  localparam int unsigned TAP_DATA_LEN[TL_BENCH_TAPS] = '{8, 13, 1, 32, 5, 20, 3, 11};
  localparam logic [63:0] TAP_DATA_RESET[TL_BENCH_TAPS] = '{
      64'hA5,
      64'h1234,
      64'h1,
      64'hDEAD_BEEF,
      64'h15,
      64'h0_F00D,
      64'h5,
      64'h2AA
  };

  // The same row as the reference's configuration.
  function automatic tl_tap_cfg_t bench_tap_cfg(input int index);
    tl_tap_cfg_t cfg;
    cfg.ir_len = TAP_IR_LEN[index];
    cfg.has_idcode = TAP_HAS_IDCODE[index];
    cfg.idcode = TAP_IDCODE[index];
    cfg.ir_capture = tl_ir_t'(TAP_IR_CAPTURE[index]);
    cfg.op_idcode = tl_ir_t'(TAP_OP_IDCODE[index]);
    cfg.has_data = 1'b1;
    cfg.op_data = tl_ir_t'(TAP_OP_DATA[index]);
    cfg.data_len = TAP_DATA_LEN[index];
    cfg.data_reset = tl_data_t'(TAP_DATA_RESET[index]);
    cfg.has_ext = 1'b0;
    cfg.op_ext = '0;
    return cfg;
  endfunction

endpackage

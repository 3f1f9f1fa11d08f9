// Instruction decoder: IR opcode to decoded instruction (instruction, selected
// data register, pin class, extension index). Unknown opcodes decode as BYPASS.
// Also the elaboration-time legality checks of IR_LEN and every opcode.
module vc_decode
  import vc_pkg::*;
#(
    parameter int unsigned IR_LEN = IR_LEN_DEFAULT,
    parameter logic [IR_LEN-1:0] OP_BYPASS = '1,
    parameter logic [IR_LEN-1:0] OP_IDCODE = IR_LEN'(OP_IDCODE_DEFAULT),
    parameter logic [IR_LEN-1:0] OP_SAMPLE_PRELOAD = IR_LEN'(OP_SAMPLE_PRELOAD_DEFAULT),
    parameter logic [IR_LEN-1:0] OP_EXTEST = IR_LEN'(OP_EXTEST_DEFAULT),
    parameter logic [IR_LEN-1:0] OP_CLAMP = IR_LEN'(OP_CLAMP_DEFAULT),
    parameter logic [IR_LEN-1:0] OP_HIGHZ = IR_LEN'(OP_HIGHZ_DEFAULT),
    parameter logic [IR_LEN-1:0] OP_CLAMP_HOLD = IR_LEN'(OP_CLAMP_HOLD_DEFAULT),
    parameter logic [IR_LEN-1:0] OP_CLAMP_RELEASE = IR_LEN'(OP_CLAMP_RELEASE_DEFAULT),
    parameter logic [IR_LEN-1:0] OP_INIT_SETUP = IR_LEN'(OP_INIT_SETUP_DEFAULT),
    parameter logic [IR_LEN-1:0] OP_INIT_RUN = IR_LEN'(OP_INIT_RUN_DEFAULT),
    parameter logic [IR_LEN-1:0] OP_IC_RESET = IR_LEN'(OP_IC_RESET_DEFAULT),
    parameter int unsigned EXT_COUNT = EXT_COUNT_DEFAULT,
    parameter logic [EXT_COUNT*IR_LEN-1:0] EXT_OPCODES = (EXT_COUNT * IR_LEN)'(OP_EXT0_DEFAULT),
    parameter logic [EXT_COUNT*2-1:0] EXT_PIN_CLASS = '0
) (
    input  logic           [IR_LEN-1:0] opcode,
    output decoded_instr_t              decoded
);

  // ------------------------------------------------------------------
  // Parameter legality
  // ------------------------------------------------------------------
  // Standard opcodes in instr_e order, so slice k is instruction instr_e'(k);
  // the extension opcodes follow.
  localparam int unsigned NUM_STD = int'(INSTR_EXT);
  localparam int unsigned NUM_OPS = NUM_STD + EXT_COUNT;
  localparam logic [NUM_OPS*IR_LEN-1:0] ALL_OPCODES = {
    EXT_OPCODES,
    OP_IC_RESET,
    OP_INIT_RUN,
    OP_INIT_SETUP,
    OP_CLAMP_RELEASE,
    OP_CLAMP_HOLD,
    OP_HIGHZ,
    OP_CLAMP,
    OP_EXTEST,
    OP_SAMPLE_PRELOAD,
    OP_IDCODE,
    OP_BYPASS
  };

  /* verilator coverage_off */  // names a parameter in elaboration messages only
  function automatic string op_name(input int unsigned index);
    case (index)
      0: return "OP_BYPASS";
      1: return "OP_IDCODE";
      2: return "OP_SAMPLE_PRELOAD";
      3: return "OP_EXTEST";
      4: return "OP_CLAMP";
      5: return "OP_HIGHZ";
      6: return "OP_CLAMP_HOLD";
      7: return "OP_CLAMP_RELEASE";
      8: return "OP_INIT_SETUP";
      9: return "OP_INIT_RUN";
      10: return "OP_IC_RESET";
      default: return $sformatf("EXT_OPCODES[%0d]", index - NUM_STD);
    endcase
  endfunction
  /* verilator coverage_on */

  if (IR_LEN < MIN_IR_LEN || IR_LEN > MAX_IR_LEN) begin : g_bad_ir_len
    $error("IR_LEN must be %0d..%0d", MIN_IR_LEN, MAX_IR_LEN);
  end
  if (EXT_COUNT < 1 || EXT_COUNT > MAX_EXT) begin : g_bad_ext_count
    $error("EXT_COUNT must be 1..%0d", MAX_EXT);
  end
  if (OP_BYPASS != '1) begin : g_bad_op_bypass
    $error("OP_BYPASS must be all ones");
  end
  for (genvar op = 1; op < NUM_OPS; op++) begin : g_op_check
    if (ALL_OPCODES[op*IR_LEN+:IR_LEN] == '1) begin : g_all_ones
      $error("%s must not be all ones: that is BYPASS", op_name(op));
    end
    for (genvar other = 0; other < op; other++) begin : g_distinct
      if (ALL_OPCODES[op*IR_LEN+:IR_LEN] == ALL_OPCODES[other*IR_LEN+:IR_LEN]) begin : g_equal
        $error("%s equals %s: opcodes must be distinct", op_name(op), op_name(other));
      end
    end
  end
  for (genvar ext = 0; ext < EXT_COUNT; ext++) begin : g_ext_class_check
    if (EXT_PIN_CLASS[ext*2+:2] > 2'(PIN_HIGHZ)) begin : g_bad_class
      $error("EXT_PIN_CLASS[%0d] must be a pin class (0 system, 1 BSR, 2 high-Z)", ext);
    end
  end

  // ------------------------------------------------------------------
  // Decode
  // ------------------------------------------------------------------
  // Opcodes are distinct (checked above), so at most one item matches.
  always_comb begin
    decoded = '{instr: INSTR_BYPASS, dr_sel: DR_BYPASS, pin_class: PIN_SYSTEM, ext_index: '0};
    case (opcode)
      OP_BYPASS: decoded.instr = INSTR_BYPASS;
      OP_IDCODE: decoded = DECODED_IDCODE;
      OP_SAMPLE_PRELOAD: begin
        decoded.instr  = INSTR_SAMPLE_PRELOAD;
        decoded.dr_sel = DR_BSR;
      end
      OP_EXTEST: begin
        decoded.instr     = INSTR_EXTEST;
        decoded.dr_sel    = DR_BSR;
        decoded.pin_class = PIN_BSR;
      end
      OP_CLAMP: begin
        decoded.instr     = INSTR_CLAMP;
        decoded.pin_class = PIN_BSR;
      end
      OP_HIGHZ: begin
        decoded.instr     = INSTR_HIGHZ;
        decoded.pin_class = PIN_HIGHZ;
      end
      OP_CLAMP_HOLD: begin
        decoded.instr     = INSTR_CLAMP_HOLD;
        decoded.pin_class = PIN_BSR;
      end
      OP_CLAMP_RELEASE: begin
        decoded.instr     = INSTR_CLAMP_RELEASE;
        decoded.pin_class = PIN_BSR;
      end
      OP_INIT_SETUP: begin
        decoded.instr  = INSTR_INIT_SETUP;
        decoded.dr_sel = DR_INIT_DATA;
      end
      OP_INIT_RUN: begin
        decoded.instr     = INSTR_INIT_RUN;
        decoded.dr_sel    = DR_ENGINE_STATUS;
        decoded.pin_class = PIN_BSR;
      end
      OP_IC_RESET: begin
        decoded.instr     = INSTR_IC_RESET;
        decoded.pin_class = PIN_BSR;
      end
      default: begin
        for (int unsigned ext = 0; ext < EXT_COUNT; ext++) begin
          if (opcode == EXT_OPCODES[ext*IR_LEN+:IR_LEN]) begin
            decoded.instr     = INSTR_EXT;
            decoded.dr_sel    = DR_EXT;
            decoded.pin_class = pin_class_e'(EXT_PIN_CLASS[ext*2+:2]);
            decoded.ext_index = EXT_IDX_W'(ext);
          end
        end
      end
    endcase
  end

endmodule

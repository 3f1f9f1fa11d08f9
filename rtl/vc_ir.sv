// Instruction register: IR_LEN-bit shift stage with status capture, the one
// instruction decoder, and an update stage that holds the decoded instruction.
module vc_ir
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
    input  logic           tck,
    input  logic           tck_rst_n,
    input  logic           tdi,
    input  logic           test_logic_reset,
    input  logic           capture_ir,
    input  logic           shift_ir,
    input  logic           update_ir,
    input  logic           ir_persist,
    input  logic           ir_engine_busy,
    input  logic           ir_engine_error,
    output decoded_instr_t cur,
    output decoded_instr_t next,
    output logic           tdo
);

  logic [IR_LEN-1:0] shift_stage;
  logic [IR_LEN-1:0] capture_value;

  // 1149.1 fixes the two bits nearest TDO at 01; the bits above report status.
  always_comb begin
    capture_value                     = '0;
    capture_value[0]                  = 1'b1;
    capture_value[IR_CAP_PERSIST_BIT] = ir_persist;
    capture_value[IR_CAP_BUSY_BIT]    = ir_engine_busy;
    capture_value[IR_CAP_ERROR_BIT]   = ir_engine_error;
  end

  // Datapath, no reset: its content matters only after a Capture-IR.
  always_ff @(posedge tck) begin
    if (capture_ir) begin
      shift_stage <= capture_value;
    end else if (shift_ir) begin
      shift_stage <= {tdi, shift_stage[IR_LEN-1:1]};
    end
  end

  assign tdo = shift_stage[0];

  vc_decode #(
      .IR_LEN           (IR_LEN),
      .OP_BYPASS        (OP_BYPASS),
      .OP_IDCODE        (OP_IDCODE),
      .OP_SAMPLE_PRELOAD(OP_SAMPLE_PRELOAD),
      .OP_EXTEST        (OP_EXTEST),
      .OP_CLAMP         (OP_CLAMP),
      .OP_HIGHZ         (OP_HIGHZ),
      .OP_CLAMP_HOLD    (OP_CLAMP_HOLD),
      .OP_CLAMP_RELEASE (OP_CLAMP_RELEASE),
      .OP_INIT_SETUP    (OP_INIT_SETUP),
      .OP_INIT_RUN      (OP_INIT_RUN),
      .OP_IC_RESET      (OP_IC_RESET),
      .EXT_COUNT        (EXT_COUNT),
      .EXT_OPCODES      (EXT_OPCODES),
      .EXT_PIN_CLASS    (EXT_PIN_CLASS)
  ) u_decode (
      .opcode (shift_stage),
      .decoded(next)
  );

  // The update stage holds the decoded instruction, so every select and pin
  // class downstream comes straight from a flop. Asynchronous reset: TRST*
  // must make IDCODE current with TCK stopped.
  always_ff @(negedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      cur <= DECODED_IDCODE;
    end else if (test_logic_reset) begin
      cur <= DECODED_IDCODE;
    end else if (update_ir) begin
      cur <= next;
    end
  end

endmodule

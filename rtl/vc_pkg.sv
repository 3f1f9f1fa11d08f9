// vestige-clamp shared definitions: parameter defaults, instruction and DR
// encodings, INIT_DATA field map, engine command set, status layout and error
// codes. Every unit and every testbench takes its constants from here.
package vc_pkg;

  // ------------------------------------------------------------------
  // Parameter defaults and fixed widths
  // ------------------------------------------------------------------
  localparam int unsigned NUM_PINS_DEFAULT = 32;
  localparam int unsigned PINS_PER_CTRL_DEFAULT = 8;
  localparam int unsigned CMD_DEPTH_DEFAULT = 64;
  localparam int unsigned RST_CYCLES_DEFAULT = 16;
  localparam int unsigned IR_LEN_DEFAULT = 5;
  localparam int unsigned NUM_FIELDS_DEFAULT = 8;
  localparam int unsigned EXT_COUNT_DEFAULT = 1;
  localparam logic [31:0] IDCODE_DEFAULT = 32'h1C1A_00CB;

  localparam int unsigned MAX_PINS = 64;
  localparam int unsigned MAX_PINS_PER_CTRL = 8;
  // DRIVE carries a 4-bit group index and SET_FIELD a 4-bit field index.
  localparam int unsigned MAX_GROUPS = 16;
  localparam int unsigned MAX_FIELDS = 16;
  localparam int unsigned MAX_CMD_DEPTH = 64;
  localparam int unsigned MIN_CMD_DEPTH = 2;
  localparam int unsigned MAX_RST_CYCLES = 65535;
  localparam int unsigned MIN_IR_LEN = 5;
  localparam int unsigned MAX_IR_LEN = 8;
  localparam int unsigned MAX_EXT = 8;

  localparam int unsigned FIELD_W = 8;
  localparam int unsigned CMD_W = 16;
  localparam int unsigned PC_W = 6;  // program counter and addresses in commands
  localparam int unsigned PROG_ADDR_W = 7;  // one bit wider than PC_W so that
                                            // out-of-range writes are expressible
  localparam int unsigned WAIT_W = 12;
  localparam int unsigned TCK_COUNT_W = 20;
  localparam int unsigned GROUP_IDX_W = 4;
  localparam int unsigned FIELD_IDX_W = 4;
  localparam int unsigned PIN_IDX_W = 6;
  localparam int unsigned EXT_IDX_W = 3;

  // ------------------------------------------------------------------
  // TAP controller states: 1149.1 mandates no encoding; this is the one of
  // the standard's example implementation, familiar from waveforms
  // ------------------------------------------------------------------
  typedef enum logic [3:0] {
    TAP_EXIT2_DR         = 4'h0,
    TAP_EXIT1_DR         = 4'h1,
    TAP_SHIFT_DR         = 4'h2,
    TAP_PAUSE_DR         = 4'h3,
    TAP_SELECT_IR_SCAN   = 4'h4,
    TAP_UPDATE_DR        = 4'h5,
    TAP_CAPTURE_DR       = 4'h6,
    TAP_SELECT_DR_SCAN   = 4'h7,
    TAP_EXIT2_IR         = 4'h8,
    TAP_EXIT1_IR         = 4'h9,
    TAP_SHIFT_IR         = 4'hA,
    TAP_PAUSE_IR         = 4'hB,
    TAP_RUN_TEST_IDLE    = 4'hC,
    TAP_UPDATE_IR        = 4'hD,
    TAP_CAPTURE_IR       = 4'hE,
    TAP_TEST_LOGIC_RESET = 4'hF
  } tap_state_e;

  // ------------------------------------------------------------------
  // Instructions, data-register selects and pin classes
  // ------------------------------------------------------------------
  typedef enum logic [3:0] {
    INSTR_BYPASS         = 4'd0,   // also every unknown opcode
    INSTR_IDCODE         = 4'd1,
    INSTR_SAMPLE_PRELOAD = 4'd2,
    INSTR_EXTEST         = 4'd3,
    INSTR_CLAMP          = 4'd4,
    INSTR_HIGHZ          = 4'd5,
    INSTR_CLAMP_HOLD     = 4'd6,
    INSTR_CLAMP_RELEASE  = 4'd7,
    INSTR_INIT_SETUP     = 4'd8,
    INSTR_INIT_RUN       = 4'd9,
    INSTR_IC_RESET       = 4'd10,
    INSTR_EXT            = 4'd11
  } instr_e;

  typedef enum logic [2:0] {
    DR_BYPASS        = 3'd0,
    DR_IDCODE        = 3'd1,
    DR_BSR           = 3'd2,
    DR_INIT_DATA     = 3'd3,
    DR_ENGINE_STATUS = 3'd4,
    DR_EXT           = 3'd5
  } dr_sel_e;

  // What an instruction does to the pins when it becomes current.
  //   PIN_SYSTEM: pins on system logic, or held while persistence is on
  //   PIN_BSR:    pins driven from the boundary register update stage
  //   PIN_HIGHZ:  every pad driver off
  typedef enum logic [1:0] {
    PIN_SYSTEM = 2'd0,
    PIN_BSR    = 2'd1,
    PIN_HIGHZ  = 2'd2
  } pin_class_e;

  typedef struct packed {
    instr_e               instr;
    dr_sel_e              dr_sel;
    pin_class_e           pin_class;
    logic [EXT_IDX_W-1:0] ext_index;
  } decoded_instr_t;

  localparam decoded_instr_t DECODED_IDCODE = '{
      instr: INSTR_IDCODE,
      dr_sel: DR_IDCODE,
      pin_class: PIN_SYSTEM,
      ext_index: '0
  };

  // Default opcodes for IR_LEN = 5. BYPASS must be all ones (1149.1).
  localparam logic [IR_LEN_DEFAULT-1:0] OP_EXTEST_DEFAULT = 5'b00000;
  localparam logic [IR_LEN_DEFAULT-1:0] OP_IDCODE_DEFAULT = 5'b00001;
  localparam logic [IR_LEN_DEFAULT-1:0] OP_SAMPLE_PRELOAD_DEFAULT = 5'b00010;
  localparam logic [IR_LEN_DEFAULT-1:0] OP_CLAMP_DEFAULT = 5'b00011;
  localparam logic [IR_LEN_DEFAULT-1:0] OP_HIGHZ_DEFAULT = 5'b00100;
  localparam logic [IR_LEN_DEFAULT-1:0] OP_CLAMP_HOLD_DEFAULT = 5'b01000;
  localparam logic [IR_LEN_DEFAULT-1:0] OP_CLAMP_RELEASE_DEFAULT = 5'b01001;
  localparam logic [IR_LEN_DEFAULT-1:0] OP_INIT_SETUP_DEFAULT = 5'b01010;
  localparam logic [IR_LEN_DEFAULT-1:0] OP_INIT_RUN_DEFAULT = 5'b01011;
  localparam logic [IR_LEN_DEFAULT-1:0] OP_IC_RESET_DEFAULT = 5'b01100;
  localparam logic [IR_LEN_DEFAULT-1:0] OP_EXT0_DEFAULT = 5'b10000;

  // IR capture value: bits [1:0] = 01 (1149.1), then status bits.
  localparam int unsigned IR_CAP_PERSIST_BIT = 2;
  localparam int unsigned IR_CAP_BUSY_BIT = 3;
  localparam int unsigned IR_CAP_ERROR_BIT = 4;

  // ------------------------------------------------------------------
  // INIT_DATA fields (8 bits each) and their default reset values
  // ------------------------------------------------------------------
  typedef enum logic [FIELD_IDX_W-1:0] {
    FIELD_PLL_CTRL       = 4'd0,
    FIELD_CLOCK_GATE     = 4'd1,
    FIELD_POWER_DOMAIN   = 4'd2,
    FIELD_IO_BANK_LEVEL  = 4'd3,
    FIELD_AMP_CTRL       = 4'd4,
    FIELD_CONVERTER_CTRL = 4'd5,
    FIELD_AC_RX_TEST     = 4'd6,
    FIELD_CORE_CTRL      = 4'd7
  } field_e;

  // CORE_CTRL bit 0: isolate the core inputs while pins are under test.
  localparam int unsigned CORE_CTRL_ISOLATE_BIT = 0;

  // Field 0 in bits [7:0].
  localparam logic [NUM_FIELDS_DEFAULT*FIELD_W-1:0] FIELD_RESET_DEFAULT = {
    8'h00,  // CORE_CTRL: no isolation
    8'h00,  // AC_RX_TEST: receiver test off
    8'h00,  // CONVERTER_CTRL
    8'h00,  // AMP_CTRL
    8'h00,  // IO_BANK_LEVEL
    8'hFF,  // POWER_DOMAIN: every domain on
    8'hFF,  // CLOCK_GATE: every clock running
    8'h01  // PLL_CTRL: PLL enabled
  };

  // INIT_DATA register layout, bit 0 nearest TDO (shifted out first).
  localparam int unsigned ID_FIELD_WE_BIT = 0;
  localparam int unsigned ID_PROG_WE_BIT = 1;
  localparam int unsigned ID_PROG_ADDR_LSB = 2;  // PROG_ADDR_W bits
  localparam int unsigned ID_PROG_WORD_LSB = 9;  // CMD_W bits
  localparam int unsigned ID_ENTRY_PC_LSB = 25;  // PC_W bits
  localparam int unsigned ID_FIELDS_LSB = 31;  // NUM_FIELDS * FIELD_W bits
  // The ENGINE_STATUS segment follows the fields: STATUS_W bits.

  // ------------------------------------------------------------------
  // Engine command set (opcode in [15:13])
  // ------------------------------------------------------------------
  typedef enum logic [2:0] {
    CMD_HALT        = 3'b000,
    CMD_SET_FIELD   = 3'b001,
    CMD_WAIT        = 3'b010,
    CMD_DRIVE       = 3'b011,
    CMD_BRANCH      = 3'b100,
    CMD_PULSE_RESET = 3'b101
  } cmd_op_e;

  localparam int unsigned CMD_OP_LSB = 13;

  // Operand fields of the command word (the specification's command table).
  localparam int unsigned CMD_OP_W = CMD_W - CMD_OP_LSB;
  localparam int unsigned HALT_CODE_LSB = 0;
  localparam int unsigned HALT_CODE_W = 8;
  localparam int unsigned FIELD_IDX_LSB = 9;
  localparam int unsigned FIELD_VALUE_LSB = 0;
  localparam int unsigned WAIT_COUNT_LSB = 0;
  localparam int unsigned GROUP_IDX_LSB = 9;
  localparam int unsigned DRIVE_ENABLE_BIT = 8;
  localparam int unsigned DRIVE_DATA_LSB = 0;
  localparam int unsigned DRIVE_DATA_W = 8;
  localparam int unsigned PIN_IDX_LSB = 7;
  localparam int unsigned BRANCH_EXPECTED_BIT = 6;
  localparam int unsigned BRANCH_TARGET_LSB = 0;

  // Reserved-bit masks: a set bit here in a command word is an error.
  localparam logic [CMD_W-1:0] RSV_HALT = 16'h1F00;  // [12:8]
  localparam logic [CMD_W-1:0] RSV_SET_FIELD = 16'h0100;  // [8]
  localparam logic [CMD_W-1:0] RSV_WAIT = 16'h1000;  // [12]
  localparam logic [CMD_W-1:0] RSV_DRIVE = 16'h0000;  // data bits past the group width, see spec
  localparam logic [CMD_W-1:0] RSV_BRANCH = 16'h0000;
  localparam logic [CMD_W-1:0] RSV_PULSE_RESET = 16'h1FFF;  // [12:0]

  // Command word builders, for testbenches and program files.
  function automatic logic [CMD_W-1:0] cmd_halt(input logic [7:0] code);
    return {CMD_HALT, 5'b0, code};
  endfunction

  function automatic logic [CMD_W-1:0] cmd_set_field(input logic [FIELD_IDX_W-1:0] field,
                                                     input logic [7:0] value);
    return {CMD_SET_FIELD, field, 1'b0, value};
  endfunction

  function automatic logic [CMD_W-1:0] cmd_wait(input logic [WAIT_W-1:0] count);
    return {CMD_WAIT, 1'b0, count};
  endfunction

  function automatic logic [CMD_W-1:0] cmd_drive(input logic [GROUP_IDX_W-1:0] group,
                                                 input logic enable, input logic [7:0] data);
    return {CMD_DRIVE, group, enable, data};
  endfunction

  function automatic logic [CMD_W-1:0] cmd_branch(
      input logic [PIN_IDX_W-1:0] pin, input logic expected, input logic [PC_W-1:0] target);
    return {CMD_BRANCH, pin, expected, target};
  endfunction

  function automatic logic [CMD_W-1:0] cmd_pulse_reset();
    return {CMD_PULSE_RESET, 13'b0};
  endfunction

  // ------------------------------------------------------------------
  // Engine status
  // ------------------------------------------------------------------
  typedef enum logic [2:0] {
    ENG_IDLE    = 3'd0,  // never armed since TRST*/POR
    ENG_RUN     = 3'd1,  // armed, executing or paused outside Run-Test/Idle
    ENG_WAIT    = 3'd2,  // inside a WAIT
    ENG_DONE    = 3'd3,  // HALT or ran past the last word
    ENG_ERROR   = 3'd4,
    ENG_ABORTED = 3'd5
  } eng_state_e;

  typedef enum logic [3:0] {
    ERR_NONE         = 4'd0,
    ERR_UNLOADED     = 4'd1,
    ERR_BAD_OPCODE   = 4'd2,
    ERR_RESERVED     = 4'd3,
    ERR_FIELD_RANGE  = 4'd4,
    ERR_GROUP_RANGE  = 4'd5,
    ERR_PIN_RANGE    = 4'd6,
    ERR_TARGET_RANGE = 4'd7
  } eng_error_e;

  // 64-bit status, bit 0 nearest TDO. Fields from LSB up:
  //   state(3) error(4) pc(6) halt_code(8) fail_word(16)
  //   past_end(1) addr_range(1) rst_busy(1) tck_count(20) reserved(4)
  typedef struct packed {
    logic [3:0]             reserved;
    logic [TCK_COUNT_W-1:0] tck_count;
    logic                   rst_busy;
    logic                   addr_range;
    logic                   past_end;
    logic [CMD_W-1:0]       fail_word;
    logic [7:0]             halt_code;
    logic [PC_W-1:0]        pc;
    eng_error_e             error;
    eng_state_e             state;
  } eng_status_t;

  localparam int unsigned STATUS_W = $bits(eng_status_t);

  // Number of ControlR groups for a pin count.
  function automatic int unsigned num_groups(input int unsigned pins,
                                             input int unsigned pins_per_ctrl);
    return (pins + pins_per_ctrl - 1) / pins_per_ctrl;
  endfunction

endpackage

`timescale 1ns / 1ps
// Gate-level top test of vestige_clamp through its flat ports: from an unknown state through POR
// (alone, or with TRST*), every output and the first IR and DR captures known after reset, then
// IDCODE, BYPASS, SAMPLE/PRELOAD, CLAMP_HOLD across Test-Logic-Reset, an INIT_SETUP program,
// INIT_RUN, CLAMP_RELEASE, IC_RESET and TRST*. Plain tasks and no package, so that Icarus runs
// it on the synthesized netlist with cell models.
module tb_gate;

  // ---------------------------------------------------------------------------------------------
  // Constants of the default configuration, typed in from the block specification
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NUM_PINS = 32;
  localparam int unsigned PINS_PER_CTRL = 8;
  localparam int unsigned NUM_GROUPS = 4;
  localparam int unsigned NUM_FIELDS = 8;
  localparam int unsigned IR_LEN = 5;
  localparam logic [31:0] IDCODE_VALUE = 32'h1C1A_00CB;
  localparam logic [63:0] FIELD_RESET = 64'h0000_0000_00FF_FF01;
  localparam int unsigned FIELD_AMP_CTRL = 4;
  localparam int unsigned RST_CYCLES = 16;
  localparam int unsigned IC_RESET_MAX_LATENCY = 3;

  localparam logic [IR_LEN-1:0] OP_EXTEST = 5'b00000;
  localparam logic [IR_LEN-1:0] OP_IDCODE = 5'b00001;
  localparam logic [IR_LEN-1:0] OP_SAMPLE_PRELOAD = 5'b00010;
  localparam logic [IR_LEN-1:0] OP_CLAMP_HOLD = 5'b01000;
  localparam logic [IR_LEN-1:0] OP_CLAMP_RELEASE = 5'b01001;
  localparam logic [IR_LEN-1:0] OP_INIT_SETUP = 5'b01010;
  localparam logic [IR_LEN-1:0] OP_INIT_RUN = 5'b01011;
  localparam logic [IR_LEN-1:0] OP_IC_RESET = 5'b01100;
  localparam logic [IR_LEN-1:0] OP_BYPASS = 5'b11111;
  localparam logic [IR_LEN-1:0] OP_UNKNOWN = 5'b10101;
  // Capture-IR: bit 0 = 1, bit 1 = 0, bit 2 persistence, bit 3 engine busy, bit 4 engine error.
  localparam logic [IR_LEN-1:0] IR_CAPTURE_IDLE = 5'b00001;
  localparam logic [IR_LEN-1:0] IR_CAPTURE_PERSIST = 5'b00101;

  localparam int unsigned IDCODE_LEN = 32;
  localparam int unsigned BSR_LEN = 2 * NUM_PINS + NUM_GROUPS;
  localparam int unsigned INIT_DATA_LEN = 31 + 8 * NUM_FIELDS + 64;
  localparam int unsigned STATUS_LEN = 64;
  localparam int unsigned FIELDS_LSB = 31;
  localparam int unsigned MAX_SCAN = 256;

  // Engine command words (opcode in [15:13]) and ENGINE_STATUS states.
  localparam logic [15:0] CMD_SET_AMP_A5 = 16'h28A5;  // SET_FIELD field 4, value A5
  localparam logic [15:0] CMD_DRIVE_G1 = 16'h633C;  // DRIVE group 1, enable, data 3C
  localparam logic [15:0] CMD_WAIT_5 = 16'h4005;  // WAIT 5
  localparam logic [15:0] CMD_BRANCH_P0 = 16'h8045;  // BRANCH pin 0, expected 1, target 5
  localparam logic [15:0] CMD_BAD_OPCODE = 16'hC000;  // opcode 110: error if ever executed
  localparam logic [15:0] CMD_PULSE_RESET = 16'hA000;
  localparam logic [15:0] CMD_HALT_5A = 16'h005A;  // HALT, halt code 5A
  localparam int unsigned PROGRAM_WORDS = 7;
  localparam int unsigned HALT_PC = 6;
  localparam logic [7:0] HALT_CODE = 8'h5A;
  localparam logic [7:0] AMP_VALUE = 8'hA5;
  localparam int unsigned DRIVE_GROUP = 1;
  localparam logic [7:0] DRIVE_DATA = 8'h3C;
  // Run-Test/Idle edges the program executes: SET, DRIVE, WAIT (1 + 5), BRANCH, PULSE, HALT.
  localparam int unsigned PROGRAM_TCK = 11;
  localparam logic [2:0] ENGINE_IDLE = 3'd0;
  localparam logic [2:0] ENGINE_DONE = 3'd3;

  // Stimulus on the core and pad side, kept constant (pad_in[0] = 1 feeds the BRANCH).
  localparam logic [NUM_PINS-1:0] PAD_IN_VALUE = 32'h5A3C_E781;
  localparam logic [NUM_PINS-1:0] CORE_OUT_VALUE = 32'hC3A5_0F96;
  localparam logic [NUM_GROUPS-1:0] CORE_OE_VALUE = 4'b1010;
  localparam logic [NUM_PINS-1:0] PRELOAD_OUT = 32'h9669_A55A;
  localparam logic [NUM_GROUPS-1:0] PRELOAD_CTRL = 4'b0110;
  localparam logic [NUM_PINS-1:0] PRELOAD_IN = 32'h0F0F_F0F0;
  localparam logic [7:0] LENGTH_MARKER = 8'hA5;
  localparam logic [NUM_PINS-1:0] CTRL_PRESET_PINS = '0;

  // TAP states, tracked by the bench from TMS (IEEE 1149.1 state diagram).
  localparam logic [3:0] TLR = 4'd0;
  localparam logic [3:0] RTI = 4'd1;
  localparam logic [3:0] SELECT_DR = 4'd2;
  localparam logic [3:0] CAPTURE_DR = 4'd3;
  localparam logic [3:0] SHIFT_DR = 4'd4;
  localparam logic [3:0] EXIT1_DR = 4'd5;
  localparam logic [3:0] PAUSE_DR = 4'd6;
  localparam logic [3:0] EXIT2_DR = 4'd7;
  localparam logic [3:0] UPDATE_DR = 4'd8;
  localparam logic [3:0] SELECT_IR = 4'd9;
  localparam logic [3:0] CAPTURE_IR = 4'd10;
  localparam logic [3:0] SHIFT_IR = 4'd11;
  localparam logic [3:0] EXIT1_IR = 4'd12;
  localparam logic [3:0] PAUSE_IR = 4'd13;
  localparam logic [3:0] EXIT2_IR = 4'd14;
  localparam logic [3:0] UPDATE_IR = 4'd15;

  // Clocks at the stated rates: TCK 25 MHz, sys_clk 50 MHz, sys_clk edges off the TCK edges.
  localparam int unsigned TCK_HALF_NS = 20;
  localparam int unsigned SYS_HALF_NS = 10;
  localparam int unsigned SYS_PHASE_NS = 5;
  localparam int unsigned RESET_LOW_NS = 200;
  // The POR reset synchronizer releases sys_rst_n at its second sys_clk edge; the sys_clk outputs
  // show their reset values from then on. With TCK stopped after POR they must keep them.
  localparam int unsigned SYS_RESET_EDGES = 2;
  localparam int unsigned TCK_STOPPED_SYS_EDGES = 16;
  localparam int unsigned SYS_SETTLE_EDGES = 12;
  // ENGINE_STATUS bit of rst_busy (an IC_RESET request crossing or a pulse running).
  localparam int unsigned STATUS_RST_BUSY = 39;
  localparam int unsigned SYS_CYCLE_LIMIT = 20000;

  // ---------------------------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------------------------
  logic                  tck;
  logic                  tms;
  logic                  tdi;
  logic                  trst_n;
  logic                  por_n;
  logic                  sys_clk;
  logic                  tdo;
  logic                  tdo_oe;
  logic [  NUM_PINS-1:0] pad_in;
  logic [  NUM_PINS-1:0] pad_out;
  logic [  NUM_PINS-1:0] pad_oe;
  logic [  NUM_PINS-1:0] core_out;
  logic [NUM_GROUPS-1:0] core_oe;
  logic [  NUM_PINS-1:0] core_in;
  logic                  ic_reset_n;
  logic                  sys_persist;
  logic                  sys_test_mode;
  logic [          63:0] sys_fields;
  logic                  ext_select;
  logic                  ext_tdo;
  logic                  ext_tdi;
  logic                  ext_capture_dr;
  logic                  ext_shift_dr;
  logic                  ext_update_dr;
  logic                  ext_run_test_idle;
  logic                  ext_test_logic_reset;

  vestige_clamp dut (
      .tck                 (tck),
      .tms                 (tms),
      .tdi                 (tdi),
      .trst_n              (trst_n),
      .tdo                 (tdo),
      .tdo_oe              (tdo_oe),
      .por_n               (por_n),
      .sys_clk             (sys_clk),
      .pad_in              (pad_in),
      .pad_out             (pad_out),
      .pad_oe              (pad_oe),
      .core_out            (core_out),
      .core_oe             (core_oe),
      .core_in             (core_in),
      .ic_reset_n          (ic_reset_n),
      .sys_persist         (sys_persist),
      .sys_test_mode       (sys_test_mode),
      .sys_fields          (sys_fields),
      .ext_select          (ext_select),
      .ext_tdo             (ext_tdo),
      .ext_tdi             (ext_tdi),
      .ext_capture_dr      (ext_capture_dr),
      .ext_shift_dr        (ext_shift_dr),
      .ext_update_dr       (ext_update_dr),
      .ext_run_test_idle   (ext_run_test_idle),
      .ext_test_logic_reset(ext_test_logic_reset)
  );

  // ---------------------------------------------------------------------------------------------
  // Bookkeeping, failure and the cycle watchdog (sys_clk never stops)
  // ---------------------------------------------------------------------------------------------
  string             test_name;
  logic        [3:0] tap_state;
  bit                tap_checks_on;
  int unsigned       sys_cycles;
  int unsigned       tck_cycles;
  int unsigned       sys_cycles_at_update_ir;

  task automatic fail(input string reason);
    $display("FAIL tb_gate.%s: %s", test_name, reason);
    $fatal(1);
  endtask

  task automatic check_value(input string what, input logic [MAX_SCAN-1:0] seen,
                             input logic [MAX_SCAN-1:0] expected);
    if (seen !== expected) begin
      fail($sformatf("%s: expected %0h, seen %0h", what, expected, seen));
    end
  endtask

  initial begin
    sys_clk = 1'b0;
    #(SYS_PHASE_NS);
    forever begin
      sys_clk = 1'b1;
      #(SYS_HALF_NS);
      sys_clk = 1'b0;
      #(SYS_HALF_NS);
    end
  end

  always @(posedge sys_clk) begin
    sys_cycles = sys_cycles + 1;
    if (sys_cycles > SYS_CYCLE_LIMIT) begin
      fail($sformatf("watchdog: %0d sys_clk cycles exceeded", SYS_CYCLE_LIMIT));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // IC_RESET monitor: ic_reset_n sampled one ns after every sys_clk rising edge; each pulse's
  // width in sys_clk cycles and the cycles from the last Update-IR fall to the pulse's start.
  // ---------------------------------------------------------------------------------------------
  int unsigned reset_pulses;
  int unsigned reset_low_cycles;
  int unsigned last_pulse_width;
  int unsigned last_pulse_latency;
  bit          reset_low;

  always @(posedge sys_clk) begin
    #1;
    if (por_n === 1'b1) begin
      if (ic_reset_n === 1'b0) begin
        if (!reset_low) begin
          last_pulse_latency = sys_cycles - sys_cycles_at_update_ir;
        end
        reset_low = 1'b1;
        reset_low_cycles = reset_low_cycles + 1;
      end else if (ic_reset_n === 1'b1) begin
        if (reset_low) begin
          reset_pulses = reset_pulses + 1;
          last_pulse_width = reset_low_cycles;
        end
        reset_low = 1'b0;
        reset_low_cycles = 0;
      end else if (tap_checks_on) begin
        fail($sformatf("ic_reset_n is %b after reset", ic_reset_n));
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // JTAG driver. TMS and TDI change 1 ns after the falling edge; TDO is sampled just before the
  // rising edge. At every rising edge the TAP-state outputs must match the tracked state.
  // ---------------------------------------------------------------------------------------------
  function automatic logic [3:0] next_tap_state(input logic [3:0] state, input logic tms_value);
    case (state)
      TLR:        return tms_value ? TLR : RTI;
      RTI:        return tms_value ? SELECT_DR : RTI;
      SELECT_DR:  return tms_value ? SELECT_IR : CAPTURE_DR;
      CAPTURE_DR: return tms_value ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR:   return tms_value ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR:   return tms_value ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR:   return tms_value ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR:   return tms_value ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR:  return tms_value ? SELECT_DR : RTI;
      SELECT_IR:  return tms_value ? TLR : CAPTURE_IR;
      CAPTURE_IR: return tms_value ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR:   return tms_value ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR:   return tms_value ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR:   return tms_value ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR:   return tms_value ? UPDATE_IR : SHIFT_IR;
      UPDATE_IR:  return tms_value ? SELECT_DR : RTI;
      default:    return TLR;
    endcase
  endfunction

  task automatic check_tap_outputs();
    bit in_shift;
    in_shift = (tap_state == SHIFT_IR) || (tap_state == SHIFT_DR);
    if (tdo_oe !== in_shift) fail($sformatf("tdo_oe %b in TAP state %0d", tdo_oe, tap_state));
    if (ext_test_logic_reset !== (tap_state == TLR)) fail("ext_test_logic_reset off its state");
    if (ext_run_test_idle !== (tap_state == RTI)) fail("ext_run_test_idle off its state");
    if (ext_capture_dr !== (tap_state == CAPTURE_DR)) fail("ext_capture_dr off its state");
    if (ext_shift_dr !== (tap_state == SHIFT_DR)) fail("ext_shift_dr off its state");
    if (ext_update_dr !== (tap_state == UPDATE_DR)) fail("ext_update_dr off its state");
    if (ext_select !== 1'b0) fail("ext_select set with no extension instruction loaded");
    if (ext_tdi !== tdi) fail("ext_tdi differs from tdi");
  endtask

  task automatic tick(input logic tms_value, input logic tdi_value, output logic tdo_seen);
    #1;
    tms = tms_value;
    tdi = tdi_value;
    #(TCK_HALF_NS - 1);
    if (tap_checks_on) check_tap_outputs();
    tdo_seen = tdo;
    tck = 1'b1;
    tck_cycles = tck_cycles + 1;
    tap_state = next_tap_state(tap_state, tms_value);
    #(TCK_HALF_NS);
    tck = 1'b0;
    if (tap_state == UPDATE_IR) sys_cycles_at_update_ir = sys_cycles;
  endtask

  task automatic step(input logic tms_value);
    logic ignored;
    tick(tms_value, 1'b0, ignored);
  endtask

  task automatic run_idle(input int unsigned count);
    if (tap_state != RTI) fail("run_idle outside Run-Test/Idle");
    repeat (count) step(1'b0);
  endtask

  task automatic reset_tms();
    repeat (5) step(1'b1);
    if (tap_state != TLR) fail("five TMS-high ticks did not reach Test-Logic-Reset");
  endtask

  // From Shift-IR/DR: shift len bits (bit 0 first), the last with TMS high, then Update, RTI.
  task automatic shift_and_update(input logic [MAX_SCAN-1:0] value, input int unsigned len,
                                  output logic [MAX_SCAN-1:0] captured);
    logic tdo_seen;
    captured = '0;
    for (int unsigned bit_index = 0; bit_index < len; bit_index++) begin
      tick(bit_index == len - 1, value[bit_index], tdo_seen);
      captured[bit_index] = tdo_seen;
    end
    step(1'b1);
    step(1'b0);
  endtask

  task automatic shift_ir(input logic [IR_LEN-1:0] opcode, output logic [IR_LEN-1:0] captured);
    logic [MAX_SCAN-1:0] captured_full;
    if (tap_state != RTI) fail("shift_ir outside Run-Test/Idle");
    step(1'b1);
    step(1'b1);
    step(1'b0);
    step(1'b0);
    shift_and_update(MAX_SCAN'(opcode), IR_LEN, captured_full);
    captured = captured_full[IR_LEN-1:0];
  endtask

  task automatic shift_dr(input logic [MAX_SCAN-1:0] value, input int unsigned len,
                          output logic [MAX_SCAN-1:0] captured);
    if (tap_state != RTI) fail("shift_dr outside Run-Test/Idle");
    step(1'b1);
    step(1'b0);
    step(1'b0);
    shift_and_update(value, len, captured);
  endtask

  task automatic load_ir(input logic [IR_LEN-1:0] opcode, input logic [IR_LEN-1:0] expected);
    logic [IR_LEN-1:0] captured;
    shift_ir(opcode, captured);
    check_value($sformatf("Capture-IR before opcode %b", opcode), MAX_SCAN'(captured),
                MAX_SCAN'(expected));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Expected values, from the specification
  // ---------------------------------------------------------------------------------------------
  function automatic logic [NUM_PINS-1:0] group_to_pins(input logic [NUM_GROUPS-1:0] per_group);
    logic [NUM_PINS-1:0] per_pin;
    for (int unsigned pin = 0; pin < NUM_PINS; pin++) begin
      per_pin[pin] = per_group[pin/PINS_PER_CTRL];
    end
    return per_pin;
  endfunction

  // BSR scan order, bit 0 nearest TDO: input cells, output cells, ControlR cells.
  function automatic logic [MAX_SCAN-1:0] bsr_vector(input logic [NUM_PINS-1:0] inputs,
                                                     input logic [NUM_PINS-1:0] outputs,
                                                     input logic [NUM_GROUPS-1:0] controls);
    return MAX_SCAN'({controls, outputs, inputs});
  endfunction

  function automatic logic [STATUS_LEN-1:0] status_vector(
      input logic [2:0] state, input logic [5:0] pc, input logic [7:0] halt_code,
      input logic [19:0] tck_count);
    logic [STATUS_LEN-1:0] status;
    status = '0;
    status[2:0] = state;
    status[12:7] = pc;
    status[20:13] = halt_code;
    status[59:40] = tck_count;
    return status;
  endfunction

  // INIT_DATA, bit 0 nearest TDO: FIELD_WE, PROG_WE, PROG_ADDR, PROG_WORD, ENTRY_PC, fields,
  // then the read-only ENGINE_STATUS segment.
  function automatic logic [MAX_SCAN-1:0] init_data_vector(
      input logic field_we, input logic prog_we, input logic [6:0] prog_addr,
      input logic [15:0] prog_word, input logic [5:0] entry_pc, input logic [63:0] fields,
      input logic [STATUS_LEN-1:0] status);
    logic [MAX_SCAN-1:0] vector;
    vector = '0;
    vector[0] = field_we;
    vector[1] = prog_we;
    vector[8:2] = prog_addr;
    vector[24:9] = prog_word;
    vector[30:25] = entry_pc;
    vector[FIELDS_LSB+:64] = fields;
    vector[FIELDS_LSB+64+:STATUS_LEN] = status;
    return vector;
  endfunction

  function automatic logic [15:0] program_word(input int unsigned address);
    case (address)
      0:       return CMD_SET_AMP_A5;
      1:       return CMD_DRIVE_G1;
      2:       return CMD_WAIT_5;
      3:       return CMD_BRANCH_P0;
      4:       return CMD_BAD_OPCODE;
      5:       return CMD_PULSE_RESET;
      default: return CMD_HALT_5A;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Checks on the pins and the system-clock outputs
  // ---------------------------------------------------------------------------------------------
  task automatic check_pins(input string where, input logic [NUM_PINS-1:0] expected_out,
                            input logic [NUM_PINS-1:0] expected_oe);
    check_value({where, ": pad_out"}, MAX_SCAN'(pad_out), MAX_SCAN'(expected_out));
    check_value({where, ": pad_oe"}, MAX_SCAN'(pad_oe), MAX_SCAN'(expected_oe));
    // Core-input isolation stays off: the CORE_CTRL field keeps its reset value throughout.
    check_value({where, ": core_in"}, MAX_SCAN'(core_in), MAX_SCAN'(pad_in));
  endtask

  task automatic check_system_pins(input string where);
    check_pins(where, core_out, group_to_pins(core_oe));
  endtask

  task automatic check_sys_outputs(input string where, input logic persist, input logic test_mode,
                                   input logic [63:0] fields);
    // The field crossing's worst case in zero-delay simulation, 12 sys_clk edges once its rising
    // TCK edges have run (every call follows TCK activity); the level synchronizers need two.
    repeat (SYS_SETTLE_EDGES) @(posedge sys_clk);
    #1;
    check_value({where, ": ic_reset_n"}, MAX_SCAN'(ic_reset_n), MAX_SCAN'(1'b1));
    check_value({where, ": sys_persist"}, MAX_SCAN'(sys_persist), MAX_SCAN'(persist));
    check_value({where, ": sys_test_mode"}, MAX_SCAN'(sys_test_mode), MAX_SCAN'(test_mode));
    check_value({where, ": sys_fields"}, MAX_SCAN'(sys_fields), MAX_SCAN'(fields));
  endtask

  // Every output bit that is neither 0 nor 1.
  function automatic int unsigned unknown_output_bits();
    logic        [511:0] outputs;
    int unsigned         unknown_bits;
    outputs = 512'({
      tdo,
      tdo_oe,
      pad_out,
      pad_oe,
      core_in,
      ic_reset_n,
      sys_persist,
      sys_test_mode,
      sys_fields,
      ext_select,
      ext_tdi,
      ext_capture_dr,
      ext_shift_dr,
      ext_update_dr,
      ext_run_test_idle,
      ext_test_logic_reset
    });
    unknown_bits = 0;
    for (int unsigned bit_index = 0; bit_index < 512; bit_index++) begin
      if (outputs[bit_index] !== 1'b0 && outputs[bit_index] !== 1'b1) begin
        unknown_bits = unknown_bits + 1;
      end
    end
    return unknown_bits;
  endfunction

  task automatic check_all_known(input string where);
    int unsigned unknown_bits;
    unknown_bits = unknown_output_bits();
    if (unknown_bits != 0) fail($sformatf("%s: %0d output bits unknown", where, unknown_bits));
  endtask

  // The sys_clk outputs' reset values (block specification, ports of the top).
  task automatic check_sys_reset_values(input string where);
    check_value({where, ": ic_reset_n"}, MAX_SCAN'(ic_reset_n), MAX_SCAN'(1'b1));
    check_value({where, ": sys_persist"}, MAX_SCAN'(sys_persist), MAX_SCAN'(1'b0));
    check_value({where, ": sys_test_mode"}, MAX_SCAN'(sys_test_mode), MAX_SCAN'(1'b0));
    check_value({where, ": sys_fields"}, MAX_SCAN'(sys_fields), MAX_SCAN'(FIELD_RESET));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Power-on reset alone from an unknown state (TRST* stays high), TCK stopped low: the sys_clk
  // outputs take their reset values within the reset synchronizer's edges, in POR and after it,
  // and keep them while TCK stays stopped. The first Capture-IR after POR shows the reset status
  // bits, and the first INIT_DATA capture an idle engine with rst_busy clear: the request and
  // acknowledge crossings are in their reset state from POR on, not only once TCK has run.
  // ---------------------------------------------------------------------------------------------
  task automatic por_from_unknown();
    logic [MAX_SCAN-1:0] captured;
    tck = 1'b0;
    tms = 1'b1;
    tdi = 1'b0;
    trst_n = 1'b1;
    por_n = 1'b1;
    ext_tdo = 1'b0;
    pad_in = PAD_IN_VALUE;
    core_out = CORE_OUT_VALUE;
    core_oe = CORE_OE_VALUE;
    tap_checks_on = 1'b0;
    #2;
    $display("INFO tb_gate.%s: %0d output bits unknown before POR", test_name,
             unknown_output_bits());
    por_n = 1'b0;
    tap_state = TLR;
    #1;
    check_value("tdo in POR", MAX_SCAN'(tdo), MAX_SCAN'(1'b0));
    check_value("tdo_oe in POR", MAX_SCAN'(tdo_oe), MAX_SCAN'(1'b0));
    check_system_pins("in POR, no clock edge yet");
    check_tap_outputs();
    repeat (SYS_RESET_EDGES) @(posedge sys_clk);
    #1;
    check_sys_reset_values("in POR after two sys_clk edges");
    #(RESET_LOW_NS);
    check_all_known("in POR");
    check_sys_reset_values("in POR");
    check_system_pins("in POR");
    por_n = 1'b1;
    for (int unsigned sys_edge = 1; sys_edge <= TCK_STOPPED_SYS_EDGES; sys_edge++) begin
      @(posedge sys_clk);
      #1;
      check_sys_reset_values($sformatf("TCK stopped, sys_clk edge %0d after POR", sys_edge));
      check_all_known($sformatf("TCK stopped, sys_clk edge %0d after POR", sys_edge));
    end
    check_system_pins("TCK stopped after POR");
    check_tap_outputs();
    tap_checks_on = 1'b1;
    // TCK starts: the shortest way to the first Capture-IR (persistence, engine busy and engine
    // error all clear), then the INIT_DATA capture with the engine status.
    step(1'b0);
    load_ir(OP_INIT_SETUP, IR_CAPTURE_IDLE);
    shift_dr('0, INIT_DATA_LEN, captured);
    if (captured[FIELDS_LSB+64+STATUS_RST_BUSY] !== 1'b0) begin
      fail($sformatf(
           "rst_busy is %b in the first status capture after POR",
           captured[FIELDS_LSB+64+STATUS_RST_BUSY]
           ));
    end
    check_value(
        "first INIT_DATA capture after POR", captured, init_data_vector(
        1'b0, 1'b0, 7'd0, 16'h0, 6'd0, FIELD_RESET, status_vector(ENGINE_IDLE, 6'd0, 8'd0, 20'd0)));
    check_sys_reset_values("after the first scans");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Reset from an unknown state: POR and TRST* together with TCK stopped, then released with
  // TMS high. TCK-domain outputs take their reset values while reset is low; sys_clk outputs
  // once the POR reset synchronizer has seen its edges.
  // ---------------------------------------------------------------------------------------------
  task automatic reset_from_unknown();
    tck = 1'b0;
    tms = 1'b1;
    tdi = 1'b0;
    trst_n = 1'b1;
    por_n = 1'b1;
    ext_tdo = 1'b0;
    pad_in = PAD_IN_VALUE;
    core_out = CORE_OUT_VALUE;
    core_oe = CORE_OE_VALUE;
    tap_checks_on = 1'b0;
    #2;
    $display("INFO tb_gate.%s: %0d output bits unknown before reset", test_name,
             unknown_output_bits());
    trst_n = 1'b0;
    por_n = 1'b0;
    tap_state = TLR;
    #(RESET_LOW_NS);
    check_all_known("in reset");
    check_value("tdo in reset", MAX_SCAN'(tdo), MAX_SCAN'(1'b0));
    check_value("tdo_oe in reset", MAX_SCAN'(tdo_oe), MAX_SCAN'(1'b0));
    check_system_pins("in reset");
    check_tap_outputs();
    trst_n = 1'b1;
    #(TCK_HALF_NS);
    por_n = 1'b1;
    check_sys_outputs("after reset", 1'b0, 1'b0, FIELD_RESET);
    check_all_known("after reset");
    check_system_pins("after reset");
    check_tap_outputs();
    tap_checks_on = 1'b1;
  endtask

  // ---------------------------------------------------------------------------------------------
  // The top-level sequence
  // ---------------------------------------------------------------------------------------------
  task automatic run_top_sequence();
    logic        [MAX_SCAN-1:0] captured;
    logic        [MAX_SCAN-1:0] preload;
    logic        [NUM_PINS-1:0] held_out;
    logic        [NUM_PINS-1:0] held_oe;
    logic        [NUM_PINS-1:0] parked_out;
    logic        [NUM_PINS-1:0] parked_oe;
    logic        [        63:0] parked_fields;
    logic        [        15:0] previous_word;
    int unsigned                pulses_before;

    // IDCODE is current after reset: read it without an IR scan.
    step(1'b0);
    shift_dr('0, IDCODE_LEN, captured);
    check_value("IDCODE after reset", captured, MAX_SCAN'(IDCODE_VALUE));

    // BYPASS and an unknown opcode: one-bit register capturing 0.
    load_ir(OP_BYPASS, IR_CAPTURE_IDLE);
    shift_dr(MAX_SCAN'(16'hB00C), 17, captured);
    check_value("BYPASS", captured, MAX_SCAN'({16'hB00C, 1'b0}));
    load_ir(OP_UNKNOWN, IR_CAPTURE_IDLE);
    shift_dr(MAX_SCAN'(16'h4E21), 17, captured);
    check_value("unknown opcode as BYPASS", captured, MAX_SCAN'({16'h4E21, 1'b0}));
    check_system_pins("after BYPASS");

    // SAMPLE/PRELOAD: capture {core_oe, core_out, pad_in}; the marker shifted in first comes out
    // after exactly BSR_LEN bits, and the update stage takes the preload vector.
    load_ir(OP_SAMPLE_PRELOAD, IR_CAPTURE_IDLE);
    preload = bsr_vector(PRELOAD_IN, PRELOAD_OUT, PRELOAD_CTRL);
    shift_dr((preload << 8) | MAX_SCAN'(LENGTH_MARKER), BSR_LEN + 8, captured);
    check_value("SAMPLE capture", captured & ((MAX_SCAN'(1) << BSR_LEN) - 1), bsr_vector(
                PAD_IN_VALUE, CORE_OUT_VALUE, CORE_OE_VALUE));
    check_value("BSR length marker", captured >> BSR_LEN, MAX_SCAN'(LENGTH_MARKER));
    check_system_pins("after SAMPLE/PRELOAD");

    // CLAMP_HOLD: pins driven from the preloaded update stage and held across Test-Logic-Reset.
    load_ir(OP_CLAMP_HOLD, IR_CAPTURE_IDLE);
    held_out = PRELOAD_OUT;
    held_oe  = group_to_pins(PRELOAD_CTRL);
    check_pins("after CLAMP_HOLD", held_out, held_oe);
    check_sys_outputs("after CLAMP_HOLD", 1'b1, 1'b1, FIELD_RESET);
    reset_tms();
    check_pins("in Test-Logic-Reset with the hold on", held_out, held_oe);
    step(1'b0);
    shift_dr('0, IDCODE_LEN, captured);
    check_value("IDCODE after Test-Logic-Reset with the hold on", captured,
                MAX_SCAN'(IDCODE_VALUE));
    check_pins("IDCODE with the hold on", held_out, held_oe);

    // INIT_SETUP: one program word per scan; each scan reads back the word written before.
    load_ir(OP_INIT_SETUP, IR_CAPTURE_PERSIST);
    previous_word = '0;
    for (int unsigned address = 0; address <= PROGRAM_WORDS; address++) begin
      shift_dr(init_data_vector(
               1'b0,
               address < PROGRAM_WORDS,
               7'(address),
               address < PROGRAM_WORDS ? program_word(
                   address
               ) : 16'h0,
               6'd0,
               '0,
               '0
               ), INIT_DATA_LEN, captured);
      check_value($sformatf("INIT_DATA capture before word %0d", address), captured,
                  init_data_vector(
                  1'b0,
                  1'b0,
                  address == 0 ? 7'd0 : 7'(address - 1),
                  previous_word,
                  6'd0,
                  FIELD_RESET,
                  status_vector(
                      ENGINE_IDLE, 6'd0, 8'd0, 20'd0)
                  ));
      previous_word = program_word(address);
    end
    check_pins("after INIT_SETUP with the hold on", held_out, held_oe);

    // INIT_RUN: the program sets AMP_CTRL, drives group 1, waits, takes the branch over the bad
    // word, pulses IC_RESET and halts.
    pulses_before = reset_pulses;
    load_ir(OP_INIT_RUN, IR_CAPTURE_PERSIST);
    run_idle(PROGRAM_TCK + 30);
    parked_out = held_out;
    parked_out[DRIVE_GROUP*PINS_PER_CTRL+:PINS_PER_CTRL] = DRIVE_DATA;
    parked_oe = held_oe;
    parked_oe[DRIVE_GROUP*PINS_PER_CTRL+:PINS_PER_CTRL] = '1;
    parked_fields = FIELD_RESET;
    parked_fields[FIELD_AMP_CTRL*8+:8] = AMP_VALUE;
    check_pins("after the INIT_RUN program", parked_out, parked_oe);
    check_sys_outputs("after the INIT_RUN program", 1'b1, 1'b1, parked_fields);
    check_value("IC_RESET pulses from PULSE_RESET", MAX_SCAN'(reset_pulses - pulses_before),
                MAX_SCAN'(1));
    check_value("PULSE_RESET pulse width", MAX_SCAN'(last_pulse_width), MAX_SCAN'(RST_CYCLES));
    shift_dr('0, STATUS_LEN, captured);
    check_value("ENGINE_STATUS after the program", captured, MAX_SCAN'(status_vector(
                ENGINE_DONE, 6'(HALT_PC), HALT_CODE, 20'(PROGRAM_TCK))));

    // Board restart: CLAMP_RELEASE, then IC_RESET with the pins still clamped, then
    // Test-Logic-Reset returns them to system logic.
    load_ir(OP_CLAMP_RELEASE, IR_CAPTURE_PERSIST);
    check_pins("after CLAMP_RELEASE", parked_out, parked_oe);
    check_sys_outputs("after CLAMP_RELEASE", 1'b0, 1'b1, parked_fields);
    pulses_before = reset_pulses;
    load_ir(OP_IC_RESET, IR_CAPTURE_IDLE);
    run_idle(20);
    check_value("IC_RESET pulses", MAX_SCAN'(reset_pulses - pulses_before), MAX_SCAN'(1));
    check_value("IC_RESET pulse width", MAX_SCAN'(last_pulse_width), MAX_SCAN'(RST_CYCLES));
    if (last_pulse_latency > IC_RESET_MAX_LATENCY) begin
      fail(
          $sformatf(
          "IC_RESET latency %0d sys_clk cycles, limit %0d", last_pulse_latency, IC_RESET_MAX_LATENCY
          ));
    end
    check_pins("during IC_RESET", parked_out, parked_oe);
    reset_tms();
    check_system_pins("after Test-Logic-Reset with the hold off");
    check_sys_outputs("after Test-Logic-Reset with the hold off", 1'b0, 1'b0, parked_fields);
    step(1'b0);
    shift_dr('0, IDCODE_LEN, captured);
    check_value("IDCODE after the restart", captured, MAX_SCAN'(IDCODE_VALUE));

    // TRST* with the hold on: pins back to system logic with TCK stopped, persistence and
    // fields reset, the program kept. The Test-Logic-Reset pass above preset the ControlR update
    // flops to CTRL_PRESET (drivers off); the output cells kept the parked data.
    load_ir(OP_EXTEST, IR_CAPTURE_IDLE);
    load_ir(OP_CLAMP_HOLD, IR_CAPTURE_IDLE);
    check_pins("EXTEST then CLAMP_HOLD", parked_out, CTRL_PRESET_PINS);
    #1;
    tms = 1'b1;
    trst_n = 1'b0;
    tap_state = TLR;
    #(TCK_HALF_NS);
    check_system_pins("in TRST*");
    trst_n = 1'b1;
    #(TCK_HALF_NS);
    step(1'b1);
    step(1'b0);
    load_ir(OP_INIT_SETUP, IR_CAPTURE_IDLE);
    shift_dr('0, INIT_DATA_LEN, captured);
    check_value("INIT_DATA after TRST*", captured, init_data_vector(
                1'b0,
                1'b0,
                7'd0,
                program_word(
                    0
                ),
                6'd0,
                FIELD_RESET,
                status_vector(
                    ENGINE_IDLE, 6'd0, 8'd0, 20'd0)
                ));
    run_idle(4);
    check_sys_outputs("after TRST*", 1'b0, 1'b0, FIELD_RESET);
    check_system_pins("after TRST*");
    check_all_known("end of the sequence");
  endtask

  initial begin
    int unsigned known_test;
    sys_cycles = 0;
    tck_cycles = 0;
    sys_cycles_at_update_ir = 0;
    reset_pulses = 0;
    reset_low_cycles = 0;
    last_pulse_width = 0;
    last_pulse_latency = 0;
    reset_low = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "top_sequence";
    known_test = 0;
    if (test_name == "reset_from_x") por_from_unknown();
    else reset_from_unknown();
    if (test_name == "reset_from_x") begin
      // TCK runs on: Test-Logic-Reset, then Run-Test/Idle, outputs still known and on system.
      known_test = 1;
      reset_tms();
      step(1'b0);
      run_idle(4);
      check_all_known("TCK running after reset");
      check_system_pins("TCK running after reset");
    end
    if (test_name == "top_sequence") begin
      known_test = 1;
      run_top_sequence();
    end
    if (known_test == 0) fail("unknown test name");
    $display("PASS tb_gate.%s (%0d TCK, %0d sys_clk cycles)", test_name, tck_cycles, sys_cycles);
    $finish;
  end

endmodule

`timescale 1ns / 1ps
// Top-level pin-behaviour tests of vestige-clamp through its flat ports: every instruction with
// persistence off and on against the bench's pin model, pins checked at every TCK edge and at
// every port change, the extension port at every rising edge, and the corner cases of the
// specification's verification plan, at the parameter set CFG. Instantiated by tb_top_pins
// (defaults) and tb_top_pins_p2 (the narrow set).
module tb_top_pins_bench
  import vc_pkg::*;
  import vc_ref_tap_pkg::*;
  import tb_pins_model_pkg::*;
  import vc_top_cfg_pkg::*;
#(
    parameter vc_top_cfg_t CFG = VC_TOP_CFG_DEFAULT,
    parameter string TB_NAME = "tb_top_pins"
);

  vc_top_harness #(.CFG(CFG)) h ();

  localparam string TB = TB_NAME;
  localparam int unsigned NUM_PINS = CFG.num_pins;
  localparam int unsigned PINS_PER_CTRL = CFG.pins_per_ctrl;
  localparam int unsigned NUM_GROUPS = num_groups(NUM_PINS, PINS_PER_CTRL);
  localparam int unsigned NUM_FIELDS = CFG.num_fields;
  localparam int unsigned IR_LEN = CFG.ir_len;
  localparam int unsigned EXT_COUNT = CFG.ext_count;
  localparam int unsigned RST_CYCLES = CFG.rst_cycles;
  localparam int unsigned SCAN_W = 256;  // the BFM's scan width
  localparam int unsigned INIT_DATA_LEN = ID_FIELDS_LSB + FIELD_W * NUM_FIELDS + STATUS_W;
  localparam int unsigned REG_EN_PIN = 0;  // board pins of the harness
  localparam int unsigned MUTE_PIN = 1;
  localparam int unsigned CONV_RST_PIN = 2;
  localparam logic [31:0] IDCODE_EXPECTED = CFG.idcode | 32'h1;
  localparam logic [IR_LEN-1:0] OP_UNKNOWN = IR_LEN'(CFG.op_unknown);  // decodes as BYPASS
  // Data-register lengths from the specification's instruction section; the harness's companion
  // DRs have ext_dr_len(ext) bits.
  localparam int unsigned LEN_BYPASS = 1;
  localparam int unsigned LEN_IDCODE = 32;
  localparam int unsigned LEN_BSR = 2 * NUM_PINS + NUM_GROUPS;
  localparam int unsigned LEN_INIT_DATA = 31 + FIELD_W * NUM_FIELDS + 64;
  localparam int unsigned LEN_ENGINE_STATUS = 64;
  localparam int unsigned LENGTH_PROBE = 64;  // bits after the register that prove its length
  localparam longint unsigned WATCHDOG = 400_000;  // sys_clk cycles per test
  localparam int unsigned CMD_DEPTH = CFG.cmd_depth;
  // Core-input isolation after TRST*/POR: the CORE_CTRL reset value, where there is the field.
  localparam logic RESET_ISO = cfg_has_isolation(
      CFG
  ) && CFG.field_reset[FIELD_CORE_CTRL*FIELD_W+CORE_CTRL_ISOLATE_BIT];
  // A BFM task returns in the time step of its last falling edge, before the flops clocked by it
  // settle; a check of the pins that edge moved waits this long first.
  localparam realtime SETTLE = 1ns;

  // ---------------------------------------------------------------------------------------------
  // Pin and TAP model in lock-step with the block: TAP, IR and BYPASS/IDCODE from the reference
  // TAP model, persistence, pin control and boundary register from the bench's pin model, and a
  // small engine model for the programs these tests load (DRIVE and HALT only).
  // ---------------------------------------------------------------------------------------------
  typedef enum int {
    ENG_MODEL_IDLE,
    ENG_MODEL_RUN,
    ENG_MODEL_DONE,
    ENG_MODEL_ERROR,
    ENG_MODEL_ABORTED
  } eng_model_e;

  vc_ref_decoder               dec;
  vc_ref_tap                   tap_model;
  tb_pins_model                pins;
  bit                          model_on = 1'b0;
  logic                        model_iso = 1'b0;
  eng_model_e                  eng_state = ENG_MODEL_IDLE;
  int unsigned                 eng_pc = 0;
  logic            [CMD_W-1:0] program_word               [CMD_DEPTH];
  bit                          program_valid              [CMD_DEPTH];
  bit                          drive_pending = 1'b0;
  int unsigned                 drive_group = 0;
  logic                        drive_enable = 1'b0;
  logic            [      7:0] drive_data = '0;
  longint unsigned             edge_compares = 0;
  longint unsigned             tdo_compares = 0;
  longint unsigned             pin_events = 0;
  longint unsigned             drive_count = 0;
  realtime                     fall_time = -1.0;
  realtime                     reset_time = -1.0;
  logic            [      2:0] nets_before_fall;
  bit                          tlr_release_at_fall = 1'b0;
  int unsigned                 ic_reset_pulses = 0;
  longint unsigned             pin_change_count = 0;

  always @(negedge h.ic_reset_n) ic_reset_pulses++;
  always @(h.pad_out or h.pad_oe or h.core_in) pin_change_count++;

  initial begin
    dec = new(IR_LEN);
    for (int instr = 0; instr < int'(NUM_STD_INSTR); instr++) begin
      dec.set_opcode(instr_e'(instr), CFG.opcode[instr]);
    end
    dec.ext_count = EXT_COUNT;
    for (int unsigned ext = 0; ext < EXT_COUNT; ext++) begin
      dec.set_ext(ext, CFG.ext_opcode[ext], pin_class_e'(CFG.ext_class[ext]));
    end
    tap_model = new(dec, CFG.idcode);
    pins = new(NUM_PINS, PINS_PER_CTRL, CFG.ctrl_preset);
    foreach (program_valid[addr]) program_valid[addr] = 1'b0;
  end

  function automatic void fail(input string reason);
    h.fail($sformatf("%s at %0.1f ns", reason, $realtime));
  endfunction

  function automatic void compare_vector(input logic [NUM_PINS-1:0] actual,
                                         input model_pins_t expected, input model_pins_t known,
                                         input string name, input string where);
    if (((actual ^ expected[NUM_PINS-1:0]) & known[NUM_PINS-1:0]) != '0)
      fail($sformatf(
           "%s: %s is %h, model %h (known %h)",
           where,
           name,
           actual,
           expected[NUM_PINS-1:0],
           known[NUM_PINS-1:0]
           ));
  endfunction

  function automatic void compare_pins(input string where);
    if (!model_on) return;
    edge_compares++;
    compare_vector(h.pad_out, pins.pad_out(model_pins_t'(h.core_out)), pins.pad_out_known(),
                   "pad_out", where);
    compare_vector(h.pad_oe, pins.pad_oe(model_groups_t'(h.core_oe)), pins.pad_oe_known(), "pad_oe",
                   where);
    compare_vector(h.core_in, pins.core_in(model_pins_t'(h.pad_in)), pins.core_in_known(),
                   "core_in", where);
  endfunction

  // TRST* and POR: the model resets as the block does; POR also clears the program valid bits.
  always @(negedge h.bfm.trst_n or negedge h.por_n) begin
    reset_time = $realtime;
    tap_model.async_reset();
    pins.async_reset();
    model_iso = RESET_ISO;
    eng_state = ENG_MODEL_IDLE;
    drive_pending = 1'b0;
    if (h.por_n === 1'b0) foreach (program_valid[addr]) program_valid[addr] = 1'b0;
    model_on = 1'b1;
    #1;
    compare_pins("in TRST*/POR");
  end

  function automatic bit in_reset();
    return h.bfm.trst_n !== 1'b1 || h.por_n !== 1'b1;
  endfunction

  // The serial output the model expects in a shift state, or 0 when that register is not modelled.
  function automatic bit expected_tdo(output logic value);
    value = 1'b0;
    if (tap_model.state == TAP_SHIFT_IR) begin
      value = tap_model.ir_tdo();
      return 1'b1;
    end
    if (tap_model.state != TAP_SHIFT_DR) return 1'b0;
    case (tap_model.cur.dr_sel)
      DR_BYPASS: value = tap_model.bypass_tdo();
      DR_IDCODE: value = tap_model.idcode_tdo();
      DR_BSR: begin
        value = pins.tdo();
        return pins.tdo_known();
      end
      default:   return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // One engine step at a rising edge, from the life cycle in the INIT_RUN engine section.
  function automatic void engine_rise(input tap_state_e state, input instr_e cur_instr);
    logic [CMD_W-1:0] word;
    if (state == TAP_UPDATE_IR) begin
      if (cur_instr == INSTR_INIT_RUN) begin
        eng_state = ENG_MODEL_RUN;
        eng_pc = 0;
      end else if (eng_state == ENG_MODEL_RUN) begin
        eng_state = ENG_MODEL_ABORTED;
      end
    end else if (state == TAP_TEST_LOGIC_RESET) begin
      if (eng_state == ENG_MODEL_RUN) eng_state = ENG_MODEL_ABORTED;
    end else if (state == TAP_RUN_TEST_IDLE && cur_instr == INSTR_INIT_RUN &&
                 eng_state == ENG_MODEL_RUN) begin
      if (!program_valid[eng_pc]) begin
        eng_state = ENG_MODEL_ERROR;
        return;
      end
      word = program_word[eng_pc];
      case (word[15:13])
        CMD_HALT: eng_state = ENG_MODEL_DONE;
        CMD_DRIVE: begin
          drive_pending = 1'b1;
          drive_group = int'(word[12:9]);
          drive_enable = word[8];
          drive_data = word[7:0];
          drive_count++;
          if (eng_pc == CMD_DEPTH - 1) eng_state = ENG_MODEL_DONE;
          else eng_pc++;
        end
        default:  fail($sformatf("monitor: command %h is not modelled by this bench", word));
      endcase
    end
  endfunction

  // The extension port before each rising edge: ext_select one-hot for the current extension
  // instruction, the strobes the TAP state's levels, ext_tdi the TDI input.
  longint unsigned ext_compares = 0;
  function automatic void compare_ext();
    logic [EXT_COUNT-1:0] expected_select;
    tap_state_e state;
    state = tap_model.state;
    expected_select = '0;
    if (tap_model.cur.dr_sel == DR_EXT) expected_select[tap_model.cur.ext_index] = 1'b1;
    ext_compares++;
    if (h.ext_select !== expected_select)
      fail($sformatf(
           "ext_select %b, model %b (%s)", h.ext_select, expected_select, tap_model.cur.instr.name()
           ));
    if (h.ext_capture_dr !== (state == TAP_CAPTURE_DR) || h.ext_shift_dr !== (state == TAP_SHIFT_DR)
        || h.ext_update_dr !== (state == TAP_UPDATE_DR)
        || h.ext_run_test_idle !== (state == TAP_RUN_TEST_IDLE)
        || h.ext_test_logic_reset !== (state == TAP_TEST_LOGIC_RESET) || h.ext_tdi !== h.bfm.tdi)
      fail($sformatf(
           "extension strobes %b%b%b%b%b tdi %b (capture shift update idle reset) in %s",
           h.ext_capture_dr,
           h.ext_shift_dr,
           h.ext_update_dr,
           h.ext_run_test_idle,
           h.ext_test_logic_reset,
           h.ext_tdi,
           ref_state_name(
               state
           )
           ));
  endfunction

  always @(posedge h.bfm.tck) begin
    if (model_on && !in_reset()) begin
      tap_state_e state_before;
      logic expected;
      compare_pins("before rising edge");
      compare_ext();
      if (expected_tdo(expected)) begin
        tdo_compares++;
        if (h.bfm.tdo !== expected)
          fail($sformatf(
               "TDO %b in %s, model %b (DR %s)",
               h.bfm.tdo,
               ref_state_name(
                   tap_model.state
               ),
               expected,
               tap_model.cur.dr_sel.name()
               ));
      end
      state_before = tap_model.state;
      pins.rise(state_before, tap_model.cur.dr_sel, h.bfm.tdi, model_pins_t'(h.pad_in),
                model_pins_t'(h.core_out), model_groups_t'(h.core_oe));
      tap_model.rise(h.bfm.tms, h.bfm.tdi, pins.persist, eng_state == ENG_MODEL_RUN,
                     eng_state == ENG_MODEL_ERROR);
      engine_rise(state_before, tap_model.cur.instr);
      #1;
      compare_pins("after rising edge");
    end
  end

  always @(negedge h.bfm.tck) begin
    if (model_on && !in_reset()) begin
      decoded_instr_t next;
      compare_pins("before falling edge");
      next = tap_model.next_instr();
      fall_time = $realtime;
      nets_before_fall = {pins.mode, pins.highz, pins.mode_in};
      tlr_release_at_fall = tap_model.state == TAP_TEST_LOGIC_RESET && !pins.persist;
      pins.fall(tap_model.state, tap_model.cur.dr_sel, next.instr, next.pin_class, model_iso,
                drive_pending, drive_group, drive_enable, drive_data);
      drive_pending = 1'b0;
      tap_model.fall();
      #1;
      compare_pins("after falling edge");
    end
  end

  // The pin-change rule at the ports, event by event: a pin under test control (before or after
  // the edge) moves only in the time step of a falling edge the rule allows for it, or of a
  // TRST*/POR; a Test-Logic-Reset with persistence off may return every pin.
  logic [NUM_PINS-1:0] pad_out_seen;
  logic [NUM_PINS-1:0] pad_oe_seen;
  logic [NUM_PINS-1:0] core_in_seen;
  always @(h.pad_out or h.pad_oe or h.core_in) begin
    logic [NUM_PINS-1:0] moved;
    logic [2:0] nets_then;
    bit at_fall;
    at_fall = fall_time == $realtime;
    nets_then = at_fall ? (nets_before_fall | {pins.mode, pins.highz, pins.mode_in}) :
        {pins.mode, pins.highz, pins.mode_in};
    moved = '0;
    if (nets_then[2]) moved = moved | (h.pad_out ^ pad_out_seen);
    if (nets_then[2] || nets_then[1]) moved = moved | (h.pad_oe ^ pad_oe_seen);
    if (nets_then[0]) moved = moved | (h.core_in ^ core_in_seen);
    if (model_on && !in_reset() && reset_time != $realtime && moved != '0) begin
      pin_events++;
      if (!at_fall) begin
        fail($sformatf("pins %h moved under test control between TCK edges", moved));
      end else if (!tlr_release_at_fall &&
                   (moved & ~pins.allowed_at_last_fall()[NUM_PINS-1:0]) != '0) begin
        fail($sformatf(
             "pins %h moved under test control at a falling edge the rule forbids",
             moved & ~pins.allowed_at_last_fall() [NUM_PINS-1:0]
             ));
      end
    end
    pad_out_seen = h.pad_out;
    pad_oe_seen  = h.pad_oe;
    core_in_seen = h.core_in;
  end

  // ---------------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------------
  function automatic logic [SCAN_W-1:0] random_bits(input int unsigned len);
    logic [SCAN_W-1:0] value;
    value = '0;
    for (int unsigned bit_index = 0; bit_index < len; bit_index++) value[bit_index] = 1'($urandom);
    return value;
  endfunction

  // A boundary-register vector from pad values and per-group enables (input cells random).
  function automatic logic [SCAN_W-1:0] bsr_vector(input logic [NUM_PINS-1:0] out_values,
                                                   input logic [NUM_GROUPS-1:0] enables);
    logic [SCAN_W-1:0] value;
    value = random_bits(NUM_PINS);
    for (int unsigned pin = 0; pin < NUM_PINS; pin++) value[NUM_PINS+pin] = out_values[pin];
    for (int unsigned group = 0; group < NUM_GROUPS; group++)
    value[2*NUM_PINS+group] = enables[group];
    return value;
  endfunction

  function automatic logic [NUM_PINS-1:0] vector_out(input logic [SCAN_W-1:0] vector);
    return vector[2*NUM_PINS-1:NUM_PINS];
  endfunction

  function automatic logic [NUM_PINS-1:0] vector_oe(input logic [SCAN_W-1:0] vector);
    logic [NUM_PINS-1:0] value;
    for (int unsigned pin = 0; pin < NUM_PINS; pin++)
    value[pin] = vector[2*NUM_PINS+pin/PINS_PER_CTRL];
    return value;
  endfunction

  function automatic logic [NUM_PINS-1:0] system_oe();
    logic [NUM_PINS-1:0] value;
    for (int unsigned pin = 0; pin < NUM_PINS; pin++) value[pin] = h.core_oe[pin/PINS_PER_CTRL];
    return value;
  endfunction

  // The boundary register capture of the specification's scan order, from the ports now.
  function automatic logic [SCAN_W-1:0] spec_capture();
    logic [SCAN_W-1:0] value;
    value = '0;
    for (int unsigned pin = 0; pin < NUM_PINS; pin++) begin
      value[pin] = h.pad_in[pin];
      value[NUM_PINS+pin] = h.core_out[pin];
    end
    for (int unsigned group = 0; group < NUM_GROUPS; group++)
    value[2*NUM_PINS+group] = h.core_oe[group];
    return value;
  endfunction

  function automatic bit on_system_logic();
    return h.pad_out === h.core_out && h.pad_oe === system_oe() && h.core_in === h.pad_in;
  endfunction

  function automatic logic [IR_LEN-1:0] opcode_of(input instr_e instr);
    return IR_LEN'(dec.opcode_of(instr));
  endfunction

  function automatic logic [EXT_DR_MAX-1:0] low_bits(input logic [SCAN_W-1:0] value,
                                                     input int unsigned len);
    logic [EXT_DR_MAX-1:0] result;
    result = '0;
    for (int unsigned bit_index = 0; bit_index < len && bit_index < EXT_DR_MAX; bit_index++)
    result[bit_index] = value[bit_index];
    return result;
  endfunction

  function automatic int unsigned dr_length(input decoded_instr_t decoded);
    case (decoded.dr_sel)
      DR_BYPASS:        return LEN_BYPASS;
      DR_IDCODE:        return LEN_IDCODE;
      DR_BSR:           return LEN_BSR;
      DR_INIT_DATA:     return LEN_INIT_DATA;
      DR_ENGINE_STATUS: return LEN_ENGINE_STATUS;
      default:          return ext_dr_len(decoded.ext_index);
    endcase
  endfunction

  // One DR scan that proves the selected register's length: LENGTH_PROBE random bits followed by
  // len tail bits; the probe must come out exactly len bits late. The tail is what Update-DR
  // loads (zeros for INIT_DATA, so that the scan writes neither fields nor program).
  task automatic probe_dr(input int unsigned len, input logic [SCAN_W-1:0] tail,
                          output logic [SCAN_W-1:0] captured);
    logic [SCAN_W-1:0] pattern;
    pattern = random_bits(LENGTH_PROBE) | (tail << LENGTH_PROBE);
    h.bfm.shift_dr(pattern, len + LENGTH_PROBE, captured);
    for (int unsigned bit_index = 0; bit_index < LENGTH_PROBE; bit_index++) begin
      if (captured[len+bit_index] !== pattern[bit_index])
        fail($sformatf(
             "selected DR is not %0d bits long: probe bit %0d came out as %b",
             len,
             bit_index,
             captured[len+bit_index]
             ));
    end
  endtask

  // Sets CORE_CTRL (and so the isolation bit) with one INIT_DATA scan; the other fields keep
  // their reset values. With fewer than eight fields there is no CORE_CTRL and no isolation: bit
  // 0 of every field is written instead, and the core inputs must stay on the pads.
  task automatic write_core_ctrl(input logic isolate);
    logic [NUM_FIELDS*FIELD_W-1:0] fields;
    logic [INIT_DATA_LEN-1:0] captured;
    fields = CFG.field_reset[NUM_FIELDS*FIELD_W-1:0];
    if (cfg_has_isolation(CFG)) begin
      fields[FIELD_CORE_CTRL*FIELD_W+CORE_CTRL_ISOLATE_BIT] = isolate;
    end else begin
      for (int unsigned field = 0; field < NUM_FIELDS; field++)
      fields[field*FIELD_W+CORE_CTRL_ISOLATE_BIT] = isolate;
    end
    h.load_ir(opcode_of(INSTR_INIT_SETUP));
    h.init_data_scan(1'b1, 1'b0, '0, '0, '0, fields, captured);
    model_iso = cfg_has_isolation(CFG) ? isolate : 1'b0;
  endtask

  task automatic write_program_word(input int unsigned addr, input logic [CMD_W-1:0] word);
    logic [INIT_DATA_LEN-1:0] captured;
    h.init_data_scan(1'b0, 1'b1, PROG_ADDR_W'(addr), word, '0, '0, captured);
    program_word[addr]  = word;
    program_valid[addr] = 1'b1;
  endtask

  task automatic preload(input logic [SCAN_W-1:0] vector);
    logic [SCAN_W-1:0] captured;
    h.load_ir(opcode_of(INSTR_SAMPLE_PRELOAD));
    h.bfm.shift_dr(vector, LEN_BSR, captured);
  endtask

  task automatic begin_test(input string name);
    h.begin_test(TB, name, WATCHDOG);
    if (!model_on) fail("the pin model did not see the power-on reset");
  endtask

  task automatic end_test();
    if (edge_compares == 0 || tdo_compares == 0 || ext_compares == 0)
      fail("the monitor made no comparison");
    $display(
        "%s: %0d pin comparisons, %0d TDO bits, %0d extension-port checks, %0d pin events, %0d %s",
        TB, edge_compares, tdo_compares, ext_compares, pin_events, drive_count, "DRIVEs checked");
    h.end_test();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Every instruction's pin behaviour, persistence off or on (on: CLAMP_HOLD first)
  // ---------------------------------------------------------------------------------------------
  task automatic t_instr(input string name, input logic [IR_LEN-1:0] opcode, input bit persist_on);
    decoded_instr_t decoded;
    logic [SCAN_W-1:0] first_vector;
    logic [SCAN_W-1:0] second_vector;
    logic [SCAN_W-1:0] captured;
    logic [SCAN_W-1:0] expected_capture;
    logic [SCAN_W-1:0] tail;
    logic [NUM_PINS-1:0] held_out;
    logic [NUM_PINS-1:0] held_oe;
    logic [NUM_PINS-1:0] held_core_in;
    logic [EXT_COUNT-1:0][EXT_DR_MAX-1:0] ext_before;
    bit bsr_class;
    bit highz_class;
    bit pins_held;
    bit persist_after;
    int unsigned len;
    int unsigned reset_pulses;
    begin_test(name);
    h.board.allow_events();  // pin values are the model's business here, not the board's
    decoded = dec.decode(MAX_IR_LEN'(opcode));
    bsr_class = decoded.pin_class == PIN_BSR;
    highz_class = decoded.pin_class == PIN_HIGHZ;
    len = dr_length(decoded);
    // Isolation on in half of the runs, chosen by the seed.
    if ($urandom_range(0, 1) == 1) write_core_ctrl(1'b1);
    first_vector = bsr_vector(NUM_PINS'({$urandom, $urandom}), NUM_GROUPS'($urandom));
    preload(first_vector);
    check_system("PRELOAD without hold");
    if (persist_on) begin
      h.load_ir(opcode_of(INSTR_CLAMP_HOLD));
      check_vector_driven(first_vector, "CLAMP_HOLD");
    end
    // New system values, so that system logic and held pins differ.
    h.sys_out = NUM_PINS'({$urandom, $urandom});
    h.sys_oe = NUM_GROUPS'($urandom);
    held_out = h.pad_out;
    held_oe = h.pad_oe;
    held_core_in = h.core_in;
    reset_pulses = ic_reset_pulses;
    h.load_ir(opcode);
    persist_after = (decoded.instr == INSTR_CLAMP_HOLD) ? 1'b1 :
        (decoded.instr == INSTR_CLAMP_RELEASE) ? 1'b0 : persist_on;
    pins_held = persist_after && !bsr_class && !highz_class;
    // After Update-IR: the instruction table's pin column.
    if (bsr_class) check_vector_driven(first_vector, {name, " at Update-IR"});
    else if (highz_class)
      h.check(h.pad_oe === '0 && h.pad_out === vector_out(first_vector), {
              name, ": HIGHZ did not turn every driver off"});
    else if (pins_held)
      h.check(h.pad_out === held_out && h.pad_oe === held_oe && h.core_in === held_core_in, {
              name, ": held pins moved at Update-IR"});
    else check_system({name, " at Update-IR"});
    // The selected DR, its length and its capture.
    expected_capture = spec_capture();
    ext_before = h.ext_update_all;
    tail = (decoded.dr_sel == DR_INIT_DATA) ? '0 : random_bits(len);
    second_vector = tail;
    probe_dr(len, tail, captured);
    case (decoded.dr_sel)
      DR_BYPASS: h.check(captured[0] === 1'b0, {name, ": BYPASS captured 1"});
      DR_IDCODE:
      h.check(captured[31:0] === IDCODE_EXPECTED, $sformatf(
              "%s: IDCODE %h, expected %h", name, captured[31:0], IDCODE_EXPECTED));
      DR_BSR:
      h.check(captured[LEN_BSR-1:0] === expected_capture[LEN_BSR-1:0], $sformatf(
              "%s: BSR capture %h, expected %h",
              name,
              captured[LEN_BSR-1:0],
              expected_capture[LEN_BSR-1:0]
              ));
      DR_EXT: begin
        logic [EXT_DR_MAX-1:0] expected_ext;
        logic [EXT_COUNT-1:0][EXT_DR_MAX-1:0] expected_update;
        expected_ext = ext_capture(decoded.ext_index);
        h.check(low_bits(captured, len) === expected_ext, $sformatf(
                "%s: extension %0d DR capture %h, expected %h",
                name,
                decoded.ext_index,
                low_bits(
                    captured, len
                ),
                expected_ext
                ));
        // Update-DR loaded this extension's DR with the tail and no other extension's.
        expected_update = ext_before;
        expected_update[decoded.ext_index] = low_bits(tail, len);
        h.check(
            h.ext_update_all === expected_update, $sformatf(
            "%s: extension update stages %h, expected %h", name, h.ext_update_all, expected_update
            ));
        h.check(h.ext_select === EXT_COUNT'(1) << decoded.ext_index, $sformatf(
                "%s: ext_select %b", name, h.ext_select));
      end
      default: begin
        // INIT_DATA and ENGINE_STATUS content belong to their own tests; no extension DR moved.
        h.check(h.ext_update_all === ext_before, {name, ": an extension DR was updated"});
        h.check(h.ext_select === '0, {name, ": ext_select set"});
      end
    endcase
    // After Update-DR: the update stage is loaded only when the BSR is selected.
    if (decoded.dr_sel == DR_BSR && (bsr_class || pins_held))
      check_vector_driven(second_vector, {name, " after Update-DR"});
    else if (bsr_class) check_vector_driven(first_vector, {name, " after Update-DR"});
    else if (pins_held)
      h.check(h.pad_out === held_out && h.pad_oe === held_oe, {
              name, ": held pins moved at Update-DR"});
    else if (highz_class) h.check(h.pad_oe === '0, {name, ": a driver on under HIGHZ"});
    else check_system({name, " after Update-DR"});
    h.bfm.run_idle(8);
    if (decoded.instr == INSTR_IC_RESET) begin
      repeat ((RST_CYCLES < 4) ? 12 : 3 * RST_CYCLES) @(posedge h.sys_clk);
      h.check(ic_reset_pulses == reset_pulses + 1, {name, ": no IC_RESET pulse"});
    end
    // Test-Logic-Reset: persistence on keeps every pin, off returns them to system logic.
    held_out = h.pad_out;
    held_oe  = h.pad_oe;
    h.bfm.reset_tms();
    if (persist_after)
      h.check(h.pad_out === held_out && h.pad_oe === held_oe, {
              name, ": Test-Logic-Reset with the hold moved a pin"});
    else check_system({name, " after Test-Logic-Reset"});
    h.bfm.shift_dr('0, LEN_IDCODE, captured);
    h.check(captured[31:0] === IDCODE_EXPECTED, {name, ": IDCODE after Test-Logic-Reset"});
    if (persist_after) begin
      h.load_ir(opcode_of(INSTR_CLAMP_RELEASE));
      h.load_ir(opcode_of(INSTR_BYPASS));
      check_system({name, " after CLAMP_RELEASE and BYPASS"});
    end
    end_test();
  endtask

  function automatic void check_system(input string where);
    h.check(on_system_logic(), $sformatf(
            "%s: pins not on system logic: pad_out %h core_out %h pad_oe %h",
            where,
            h.pad_out,
            h.core_out,
            h.pad_oe
            ));
  endfunction

  function automatic void check_vector_driven(input logic [SCAN_W-1:0] vector, input string where);
    h.check(h.pad_out === vector_out(vector) && h.pad_oe === vector_oe(vector), $sformatf(
            "%s: pads %h/%h, expected the vector %h/%h",
            where,
            h.pad_out,
            h.pad_oe,
            vector_out(
                vector
            ),
            vector_oe(
                vector
            )
            ));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // INIT_RUN with a DRIVE program: the group's pins move at the falling edge after the DRIVE's
  // Run-Test/Idle rising edge, and nowhere else.
  // ---------------------------------------------------------------------------------------------
  task automatic t_init_run_drive();
    logic [SCAN_W-1:0] vector;
    logic [NUM_PINS-1:0] expected_out;
    logic [NUM_PINS-1:0] expected_oe;
    int unsigned group;
    logic [7:0] data;
    begin_test("init_run_drive");
    h.board.allow_events();
    group = $urandom_range(1, NUM_GROUPS - 1);  // group 0 holds the board pins
    // Data bits at and above the group's pin count are reserved (a short last group).
    data  = 8'($urandom) & cfg_group_mask(CFG, group);
    h.load_ir(opcode_of(INSTR_INIT_SETUP));
    write_program_word(0, cmd_drive(GROUP_IDX_W'(group), 1'b1, data));
    write_program_word(1, cmd_drive(GROUP_IDX_W'(group), 1'b0, ~data & cfg_group_mask(CFG, group)));
    write_program_word(2, cmd_halt(8'h5A));
    vector = bsr_vector(h.pad_out, '1);
    preload(vector);
    h.load_ir(opcode_of(INSTR_INIT_RUN));
    check_vector_driven(vector, "INIT_RUN at Update-IR");
    expected_out = vector_out(vector);
    expected_oe  = vector_oe(vector);
    // First Run-Test/Idle rising edge executes the first DRIVE; its falling edge applies it.
    h.bfm.run_idle(1);
    #(SETTLE);
    for (int unsigned member = 0; member < cfg_group_width(CFG, group); member++) begin
      expected_out[group*PINS_PER_CTRL+member] = data[member];
      expected_oe[group*PINS_PER_CTRL+member]  = 1'b1;
    end
    h.check(
        h.pad_out === expected_out && h.pad_oe === expected_oe, $sformatf(
        "first DRIVE: pads %h/%h, expected %h/%h", h.pad_out, h.pad_oe, expected_out, expected_oe));
    h.bfm.run_idle(1);
    #(SETTLE);
    for (int unsigned member = 0; member < cfg_group_width(CFG, group); member++) begin
      expected_out[group*PINS_PER_CTRL+member] = ~data[member];
      expected_oe[group*PINS_PER_CTRL+member]  = 1'b0;
    end
    h.check(h.pad_out === expected_out && h.pad_oe === expected_oe, "second DRIVE");
    h.bfm.run_idle(6);
    h.check(h.pad_out === expected_out && h.pad_oe === expected_oe, "pins moved after HALT");
    h.check(drive_count == 2, $sformatf("%0d DRIVEs modelled, expected 2", drive_count));
    h.bfm.reset_tms();
    check_system("after INIT_RUN and Test-Logic-Reset");
    end_test();
  endtask

  // ---------------------------------------------------------------------------------------------
  // PRELOAD between two EXTEST runs, the sequence of the article "Working around the problems
  // caused by JTAG testing: a study of the problem". The board pins sit at safe test
  // levels (regulator on, amplifier muted, converter out of reset) while the core is held in
  // reset with its drivers off, as during a board test. With CLAMP_HOLD first the PRELOAD keeps
  // the pins and they take the preloaded vector only at its Update-DR; without it the PRELOAD's
  // Update-IR returns them to the idle core: the regulator enable floats and trips the supervisor,
  // the mute line floats to unmuted and comes back (a glitch).
  // ---------------------------------------------------------------------------------------------
  task automatic t_preload_between_extest(input bit with_hold);
    logic [SCAN_W-1:0] first_vector;
    logic [SCAN_W-1:0] second_vector;
    logic [SCAN_W-1:0] captured;
    logic [NUM_PINS-1:0] safe_out;
    logic [NUM_PINS-1:0] seen_out;
    logic [NUM_PINS-1:0] seen_oe;
    bit found_trip;
    bit found_drop;
    bit found_glitch;
    realtime preload_ns;
    begin_test(with_hold ? "preload_extest_hold" : "preload_extest_no_hold");
    h.board.allow_events();
    safe_out = NUM_PINS'({$urandom, $urandom});
    safe_out[REG_EN_PIN] = 1'b1;
    safe_out[MUTE_PIN] = 1'b1;
    safe_out[CONV_RST_PIN] = 1'b1;
    first_vector = bsr_vector(safe_out, '1);
    second_vector = bsr_vector(~safe_out, '1);
    for (int unsigned pin = 0; pin <= CONV_RST_PIN; pin++)
      second_vector[NUM_PINS+pin] = safe_out[pin];
    preload(first_vector);
    if (with_hold) h.load_ir(opcode_of(INSTR_CLAMP_HOLD));
    h.load_ir(opcode_of(INSTR_EXTEST));
    check_vector_driven(first_vector, "first EXTEST");
    h.system_in_reset();
    // From here the board must log nothing at all when the hold is on.
    h.board.arm();
    if (with_hold) h.board.expect_no_events();
    h.bfm.shift_dr(first_vector, LEN_BSR, captured);  // first EXTEST run
    // PRELOAD of the second vector.
    h.load_ir(opcode_of(INSTR_SAMPLE_PRELOAD));
    preload_ns = $realtime;
    if (with_hold) check_vector_driven(first_vector, "PRELOAD Update-IR under hold");
    seen_out = h.pad_out;
    seen_oe  = h.pad_oe;
    h.bfm.goto_state(TAP_SHIFT_DR);
    h.bfm.shift_bits(second_vector, LEN_BSR, captured, 1'b1);
    h.check(h.bfm.state == TAP_EXIT1_DR, "PRELOAD scan did not end in Exit1-DR");
    #(SETTLE);
    h.check(h.pad_out === seen_out && h.pad_oe === seen_oe,
            "pins moved during the PRELOAD's Capture-DR or Shift-DR");
    h.bfm.goto_state(TAP_UPDATE_DR);
    #(SETTLE);
    if (with_hold) check_vector_driven(second_vector, "PRELOAD Update-DR under hold");
    h.bfm.goto_state(TAP_RUN_TEST_IDLE);
    // The gap between the two EXTEST runs lasts at least the supervisor's trip time, whatever the
    // boundary register's length (a short one makes a short PRELOAD scan).
    while ($realtime - preload_ns < h.TRIP_NS + 4 * h.bfm.tck_period) h.bfm.tick(1'b0, 1'b0);
    // Second EXTEST run.
    h.load_ir(opcode_of(INSTR_EXTEST));
    check_vector_driven(second_vector, "second EXTEST");
    h.bfm.shift_dr(second_vector, LEN_BSR, captured);
    h.bfm.run_idle(4);
    found_trip   = h.board.trip_count > 0;
    found_drop   = h.board.reg_drop_count > 0;
    found_glitch = h.board.mute_glitch_count > 0;
    h.board.dump(with_hold ? "with hold" : "without hold");
    if (with_hold) begin
      h.check(h.board.trip_count == 0 && h.board.mute_glitch_count == 0 && !found_drop,
              "the hold did not keep the regulator and the mute steady");
      h.system_running();
      h.board.allow_events();
      h.load_ir(opcode_of(INSTR_CLAMP_RELEASE));
      h.load_ir(opcode_of(INSTR_BYPASS));
      check_system("after CLAMP_RELEASE and BYPASS");
    end else begin
      // The release the article describes must show in the board log.
      h.check(found_drop && found_trip, "no regulator drop and supervisor trip without the hold");
      h.check(found_glitch, "no amplifier mute glitch without the hold");
      h.board.clear_log();  // the expected failure is recorded above; nothing else may follow
      h.system_running();
      h.bfm.reset_tms();
      check_system("after Test-Logic-Reset");
    end
    end_test();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Test-Logic-Reset with the hold on, then IDCODE: no pin moves at all (every port change is
  // counted, and the core's values differ from the held ones so that a Mode or Reset* pulse would
  // show), and IDCODE reads correctly both from Test-Logic-Reset and as a loaded instruction.
  // ---------------------------------------------------------------------------------------------
  task automatic t_tlr_hold_idcode();
    logic [SCAN_W-1:0] vector;
    logic [SCAN_W-1:0] captured;
    logic [IR_LEN-1:0] ir_captured;
    longint unsigned changes_before;
    begin_test("tlr_hold_idcode");
    write_core_ctrl(1'b1);  // isolation on, so that ModeIn is held too
    vector = bsr_vector(h.pad_out, '1);
    // ControlR enables opposite to the preset would show a gated Reset* pulse on pad_oe.
    preload(vector);
    h.load_ir(opcode_of(INSTR_CLAMP_HOLD));
    check_vector_driven(vector, "CLAMP_HOLD");
    h.sys_out = ~h.sys_out;  // a Mode pulse would put these on the pads
    h.sys_oe  = '0;
    h.pad_ext = ~h.pad_ext;
    #(100ns);
    changes_before = pin_change_count;
    repeat (3) begin
      h.bfm.reset_tms(7);
      h.bfm.shift_dr('0, LEN_IDCODE, captured);
      h.check(captured[31:0] === IDCODE_EXPECTED, $sformatf(
              "IDCODE from Test-Logic-Reset %h, expected %h", captured[31:0], IDCODE_EXPECTED));
      h.scan_ir(opcode_of(INSTR_IDCODE), ir_captured);
      h.check(ir_captured[IR_CAP_PERSIST_BIT] === 1'b1, "IR capture does not show persistence");
      h.bfm.shift_dr('0, LEN_IDCODE, captured);
      h.check(captured[31:0] === IDCODE_EXPECTED, "IDCODE by instruction under hold");
    end
    h.check(pin_change_count == changes_before, $sformatf(
            "%0d pin changes across Test-Logic-Reset and IDCODE with the hold on",
            pin_change_count - changes_before
            ));
    check_vector_driven(vector, "after Test-Logic-Reset and IDCODE");
    h.system_running();
    h.board.allow_events();
    h.load_ir(opcode_of(INSTR_CLAMP_RELEASE));
    h.bfm.reset_tms();
    check_system("after CLAMP_RELEASE and Test-Logic-Reset");
    end_test();
  endtask

  // ---------------------------------------------------------------------------------------------
  // CLAMP_RELEASE without a prior hold behaves as CLAMP (the specification's reading of Table 1):
  // BYPASS selected, pins BSR-driven, persistence stays off; the next non-test instruction, or
  // Test-Logic-Reset, returns the pins to system logic.
  // ---------------------------------------------------------------------------------------------
  task automatic t_clamp_release_no_hold();
    logic [SCAN_W-1:0] vector;
    logic [SCAN_W-1:0] captured;
    logic [IR_LEN-1:0] ir_captured;
    begin_test("clamp_release_no_hold");
    h.board.allow_events();
    for (int round = 0; round < 2; round++) begin
      vector = bsr_vector(NUM_PINS'({$urandom, $urandom}), NUM_GROUPS'($urandom));
      preload(vector);
      h.scan_ir(opcode_of(INSTR_CLAMP_RELEASE), ir_captured);
      h.check(ir_captured[IR_CAP_PERSIST_BIT] === 1'b0, "persistence on before CLAMP_RELEASE");
      check_vector_driven(vector, "CLAMP_RELEASE without hold");
      probe_dr(LEN_BYPASS, random_bits(LEN_BYPASS), captured);
      h.check(captured[0] === 1'b0, "CLAMP_RELEASE does not select BYPASS");
      check_vector_driven(vector, "CLAMP_RELEASE after a DR scan");
      h.sys_out = NUM_PINS'({$urandom, $urandom});
      h.scan_ir(opcode_of(INSTR_BYPASS), ir_captured);
      h.check(ir_captured[IR_CAP_PERSIST_BIT] === 1'b0, "CLAMP_RELEASE set persistence");
      // The next non-test instruction (round 0) or Test-Logic-Reset (round 1) releases the pins.
      if (round == 0) begin
        check_system("BYPASS after CLAMP_RELEASE");
      end else begin
        h.load_ir(opcode_of(INSTR_CLAMP_RELEASE));
        check_vector_driven(vector, "second CLAMP_RELEASE");
        h.bfm.reset_tms();
        check_system("Test-Logic-Reset after CLAMP_RELEASE");
      end
    end
    end_test();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------------------------
  task automatic run_named(input string test);
    instr_e instr;
    bit found;
    bit persist_on;
    string base;
    found = 1'b0;
    if (test == "init_run_drive") begin
      t_init_run_drive();
      return;
    end
    if (test == "preload_extest_hold") begin
      t_preload_between_extest(1'b1);
      return;
    end
    if (test == "preload_extest_no_hold") begin
      t_preload_between_extest(1'b0);
      return;
    end
    if (test == "tlr_hold_idcode") begin
      t_tlr_hold_idcode();
      return;
    end
    if (test == "clamp_release_no_hold") begin
      t_clamp_release_no_hold();
      return;
    end
    // instr_<name>_off / instr_<name>_on
    if (test.len() > 10 && test.substr(0, 5) == "instr_") begin
      if (test.substr(test.len() - 3, test.len() - 1) == "_on") begin
        persist_on = 1'b1;
        base = test.substr(6, test.len() - 4);
      end else if (test.substr(test.len() - 4, test.len() - 1) == "_off") begin
        persist_on = 1'b0;
        base = test.substr(6, test.len() - 5);
      end
      if (base == "unknown") begin
        t_instr(test, OP_UNKNOWN, persist_on);
        return;
      end
      // instr_ext_*: extension 0; instr_ext<k>_*: extension k.
      if (base == "ext") begin
        t_instr(test, h.ext_opcode(0), persist_on);
        return;
      end
      if (base.len() == 4 && base.substr(
              0, 2
          ) == "ext" && base[3] >= "1" && base[3] <= "7" &&
              int'(base[3] - "0") < int'(EXT_COUNT)) begin
        t_instr(test, h.ext_opcode(base[3] - "0"), persist_on);
        return;
      end
      for (int index = 0; index <= INSTR_IC_RESET; index++) begin
        instr = instr_e'(index);
        if (base == instr_label(instr)) begin
          t_instr(test, opcode_of(instr), persist_on);
          return;
        end
      end
    end
    h.fail($sformatf("unknown test %s", test));
  endtask

  function automatic string instr_label(input instr_e instr);
    case (instr)
      INSTR_BYPASS:         return "bypass";
      INSTR_IDCODE:         return "idcode";
      INSTR_SAMPLE_PRELOAD: return "sample_preload";
      INSTR_EXTEST:         return "extest";
      INSTR_CLAMP:          return "clamp";
      INSTR_HIGHZ:          return "highz";
      INSTR_CLAMP_HOLD:     return "clamp_hold";
      INSTR_CLAMP_RELEASE:  return "clamp_release";
      INSTR_INIT_SETUP:     return "init_setup";
      INSTR_INIT_RUN:       return "init_run";
      INSTR_IC_RESET:       return "ic_reset";
      default:              return "?";
    endcase
  endfunction

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "none";
    run_named(test);
    $finish;
  end

endmodule

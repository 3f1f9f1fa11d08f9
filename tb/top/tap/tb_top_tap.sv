`timescale 1ns / 1ps
// Top-level TAP tests of vestige-clamp through its flat ports: IDCODE after TRST* and after a
// TMS reset, BYPASS and every unknown opcode, IR capture status bits, the length of every data
// register measured with a marker, the extension port, TDO_OE outside the shift states.
module tb_top_tap;
  import vc_pkg::*;
  import vc_ref_tap_pkg::*;

  vc_top_harness h ();

  localparam string TB = "tb_top_tap";
  // The harness's defaults, restated (a parameter cannot be read hierarchically).
  localparam int unsigned NUM_PINS = NUM_PINS_DEFAULT;
  localparam int unsigned PINS_PER_CTRL = PINS_PER_CTRL_DEFAULT;
  localparam int unsigned NUM_GROUPS = (NUM_PINS + PINS_PER_CTRL - 1) / PINS_PER_CTRL;
  localparam int unsigned NUM_FIELDS = NUM_FIELDS_DEFAULT;
  localparam int unsigned IR_LEN = IR_LEN_DEFAULT;
  localparam int unsigned NUM_OPCODES = 1 << IR_LEN;
  localparam int unsigned SCAN_W = 256;  // the BFM's MAX_SCAN
  // The harness's companion block on extension 0: its own register, not the design's.
  localparam int unsigned EXT_DR_LEN = 8;
  localparam logic [EXT_DR_LEN-1:0] EXT_CAPTURE = 8'hC5;

  // Length measurement: a marker shifted in ahead of MARGIN pad bits and the register's intended
  // final contents; the marker comes out after exactly <length> captured bits.
  localparam int unsigned MARKER_W = 32;
  localparam logic [MARKER_W-1:0] MARKER = 32'hB38F_0E5A;
  localparam int unsigned MARGIN = 16;
  localparam realtime OE_SAMPLE_NS = 3.3;  // not a divisor of the TCK period: every phase
  localparam realtime EDGE_SETTLE_NS = 0.5;
  localparam realtime STROBE_DELAY_NS = 1.0;  // well inside the low phase of TCK

  vc_ref_decoder decoder;
  string test_name;

  // ---------------------------------------------------------------------------------------------
  // Monitors on the flat ports, active from begin_test on
  // ---------------------------------------------------------------------------------------------
  bit monitors_on = 1'b0;

  function automatic bit in_shift(input tap_state_e state);
    return state == TAP_SHIFT_IR || state == TAP_SHIFT_DR;
  endfunction

  // TDO_OE is a falling-edge flop loaded with "TAP in Shift-IR or Shift-DR", cleared by TRST* and
  // POR. It is sampled every OE_SAMPLE_NS, away from the edges that may move it.
  logic expected_oe = 1'b0;
  realtime oe_edge_ns = 0.0;
  longint unsigned oe_samples = 0;
  longint unsigned oe_high_samples = 0;

  always @(negedge h.bfm.tck) begin
    expected_oe = in_shift(h.bfm.state);
    oe_edge_ns  = $realtime;
  end

  always @(negedge h.bfm.trst_n or negedge h.por_n) begin
    expected_oe = 1'b0;
    oe_edge_ns  = $realtime;
  end

  initial begin
    forever begin
      #(OE_SAMPLE_NS);
      if (monitors_on && ($realtime - oe_edge_ns) > EDGE_SETTLE_NS) begin
        oe_samples++;
        if (h.bfm.tdo_oe !== expected_oe) begin
          h.fail($sformatf(
                 "TDO_OE %b at %0.1f ns in %s, expected %b",
                 h.bfm.tdo_oe,
                 $realtime,
                 h.bfm.state.name(),
                 expected_oe
                 ));
        end
        if (expected_oe) oe_high_samples++;
      end
    end
  end

  // The extension strobes and TDI are the TAP's own levels, shared by every companion block.
  // They are compared STROBE_DELAY_NS after each falling edge: a TRST* asserted at the very time
  // of a falling edge has then taken the TAP to Test-Logic-Reset.
  longint unsigned strobe_checks = 0;
  always @(negedge h.bfm.tck) begin
    #(STROBE_DELAY_NS);
    // Under TRST* or POR the tracked state is already Test-Logic-Reset while the block's reset may
    // still be settling in this time step; the reset itself is checked by the tests.
    if (monitors_on && h.bfm.state_known && h.bfm.trst_n === 1'b1 && h.por_n === 1'b1) begin
      strobe_checks++;
      if (h.ext_capture_dr !== (h.bfm.state == TAP_CAPTURE_DR)
          || h.ext_shift_dr !== (h.bfm.state == TAP_SHIFT_DR)
          || h.ext_update_dr !== (h.bfm.state == TAP_UPDATE_DR)
          || h.ext_run_test_idle !== (h.bfm.state == TAP_RUN_TEST_IDLE)
          || h.ext_test_logic_reset !== (h.bfm.state == TAP_TEST_LOGIC_RESET)) begin
        h.fail($sformatf(
               "extension strobes %b%b%b%b%b (cap shift upd rti tlr) in %s",
               h.ext_capture_dr,
               h.ext_shift_dr,
               h.ext_update_dr,
               h.ext_run_test_idle,
               h.ext_test_logic_reset,
               h.bfm.state.name()
               ));
      end
      if (h.ext_tdi !== h.bfm.tdi) h.fail($sformatf("ext_tdi %b, TDI %b", h.ext_tdi, h.bfm.tdi));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // JTAG requests: every BFM sequence runs in the one process below, reached through a zero-time
  // request, so that the simulator compiles each BFM task once instead of at every call site.
  // ---------------------------------------------------------------------------------------------
  typedef enum int {
    REQ_SCAN_IR,
    REQ_SCAN_DR,
    REQ_GOTO,
    REQ_RESET_TMS,
    REQ_RUN_IDLE,
    REQ_TRST
  } jtag_req_e;

  bit                       req_busy = 1'b0;
  jtag_req_e                req_kind;
  logic        [SCAN_W-1:0] req_value;
  int unsigned              req_count;
  tap_state_e               req_state;
  logic        [SCAN_W-1:0] req_captured;

  task automatic jtag_request(input jtag_req_e kind, input logic [SCAN_W-1:0] value,
                              input int unsigned count, input tap_state_e state,
                              output logic [SCAN_W-1:0] captured);
    req_kind  = kind;
    req_value = value;
    req_count = count;
    req_state = state;
    req_busy  = 1'b1;
    wait (!req_busy);
    captured = req_captured;
  endtask

  initial begin
    forever begin
      wait (req_busy);
      req_captured = '0;
      case (req_kind)
        REQ_SCAN_IR:   h.bfm.shift_ir(req_value, req_count, req_captured, req_state);
        REQ_SCAN_DR:   h.bfm.shift_dr(req_value, req_count, req_captured, req_state);
        REQ_GOTO:      h.bfm.goto_state(req_state);
        REQ_RESET_TMS: h.bfm.reset_tms(req_count);
        REQ_RUN_IDLE:  h.bfm.run_idle(req_count);
        REQ_TRST:      h.bfm.trst_pulse();
        default:       h.fail("unknown JTAG request");
      endcase
      req_busy = 1'b0;
    end
  end

  task automatic scan_ir(input logic [SCAN_W-1:0] value, input int unsigned len,
                         output logic [SCAN_W-1:0] captured);
    jtag_request(REQ_SCAN_IR, value, len, TAP_RUN_TEST_IDLE, captured);
  endtask

  task automatic scan_dr(input logic [SCAN_W-1:0] value, input int unsigned len,
                         output logic [SCAN_W-1:0] captured,
                         input tap_state_e end_state = TAP_RUN_TEST_IDLE);
    jtag_request(REQ_SCAN_DR, value, len, end_state, captured);
  endtask

  task automatic load_ir(input logic [IR_LEN-1:0] opcode);
    logic [SCAN_W-1:0] captured;
    scan_ir(SCAN_W'(opcode), IR_LEN, captured);
  endtask

  task automatic goto_state(input tap_state_e state);
    logic [SCAN_W-1:0] unused;
    jtag_request(REQ_GOTO, '0, 0, state, unused);
  endtask

  task automatic reset_tms(input int unsigned ticks = 5);
    logic [SCAN_W-1:0] unused;
    jtag_request(REQ_RESET_TMS, '0, ticks, TAP_TEST_LOGIC_RESET, unused);
  endtask

  task automatic run_idle(input int unsigned ticks);
    logic [SCAN_W-1:0] unused;
    jtag_request(REQ_RUN_IDLE, '0, ticks, TAP_RUN_TEST_IDLE, unused);
  endtask

  task automatic trst_pulse();
    logic [SCAN_W-1:0] unused;
    jtag_request(REQ_TRST, '0, 0, TAP_TEST_LOGIC_RESET, unused);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------------
  task automatic start(input string name, input longint unsigned watchdog_sys_cycles);
    test_name   = name;
    monitors_on = 1'b0;
    h.begin_test(TB, name, watchdog_sys_cycles);
    monitors_on = 1'b1;
  endtask

  task automatic finish();
    h.check(oe_samples > 0, "TDO_OE was never sampled");
    h.check(strobe_checks > 0, "extension strobes were never checked");
    monitors_on = 1'b0;
    h.end_test();
  endtask

  function automatic logic [IR_LEN-1:0] op(input instr_e instr);
    return IR_LEN'(decoder.opcode_of(instr));
  endfunction

  function automatic int unsigned dr_length_of(input dr_sel_e dr);
    if (dr == DR_EXT) return EXT_DR_LEN;
    return ref_dr_length(dr, NUM_PINS, PINS_PER_CTRL, NUM_FIELDS);
  endfunction

  // The boundary-register vector that drives what the system logic drives now, so that taking
  // the pins under test control changes no pad (scan order of the specification).
  function automatic logic [SCAN_W-1:0] system_vector();
    logic [SCAN_W-1:0] value;
    value = '0;
    for (int unsigned pin = 0; pin < NUM_PINS; pin++) value[NUM_PINS+pin] = h.core_out[pin];
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      value[2*NUM_PINS+group] = h.core_oe[group];
    end
    return value;
  endfunction

  // PRELOAD of the system values, as a tester does before EXTEST or CLAMP. The ControlR update
  // flops are preset in Test-Logic-Reset without persistence, so this is redone after one.
  task automatic preload_system();
    logic [SCAN_W-1:0] captured;
    load_ir(op(INSTR_SAMPLE_PRELOAD));
    scan_dr(system_vector(), dr_length_of(DR_BSR), captured);
  endtask

  // Shifts MARKER, MARGIN zeros and then `fill` (fill_len bits, the register's contents after the
  // scan when the length is right) through the selected data register; returns the measured
  // length, or -1 when the marker did not come out, and the captured bits.
  task automatic measure_dr(input int unsigned fill_len, input logic [SCAN_W-1:0] fill,
                            output int length, output logic [SCAN_W-1:0] captured);
    logic [SCAN_W-1:0] value;
    logic [SCAN_W-1:0] shifted_out;
    int unsigned total;
    total = MARKER_W + MARGIN + fill_len;
    if (total > SCAN_W) h.fail($sformatf("measurement of %0d bits exceeds the BFM", total));
    value = '0;
    value[MARKER_W-1:0] = MARKER;
    for (int unsigned bit_index = 0; bit_index < fill_len; bit_index++) begin
      value[MARKER_W+MARGIN+bit_index] = fill[bit_index];
    end
    scan_dr(value, total, shifted_out);
    length = -1;
    for (int start_bit = int'(total - MARKER_W); start_bit >= 0; start_bit--) begin
      if (shifted_out[start_bit+:MARKER_W] == MARKER) length = start_bit;
    end
    captured = '0;
    for (int bit_index = 0; bit_index < length; bit_index++) begin
      captured[bit_index] = shifted_out[bit_index];
    end
  endtask

  // The same through the instruction register; the last IR_LEN bits shifted in are `opcode`.
  task automatic measure_ir(input logic [IR_LEN-1:0] opcode, output int length,
                            output logic [IR_LEN-1:0] captured);
    logic [SCAN_W-1:0] value;
    logic [SCAN_W-1:0] shifted_out;
    int unsigned total;
    total = MARKER_W + MARGIN + IR_LEN;
    value = '0;
    value[MARKER_W-1:0] = MARKER;
    value[MARKER_W+MARGIN+:IR_LEN] = opcode;
    scan_ir(value, total, shifted_out);
    length = -1;
    for (int start_bit = int'(total - MARKER_W); start_bit >= 0; start_bit--) begin
      if (shifted_out[start_bit+:MARKER_W] == MARKER) length = start_bit;
    end
    captured = shifted_out[IR_LEN-1:0];
  endtask

  // Reads the IDCODE register from the present state and checks its value and length.
  task automatic expect_idcode(input string where);
    int length;
    logic [SCAN_W-1:0] captured;
    logic [31:0] expected;
    expected = IDCODE_DEFAULT | 32'h1;
    measure_dr(32, SCAN_W'({$urandom}), length, captured);
    if (length != 32)
      h.fail($sformatf("%s: IDCODE register length %0d, expected 32", where, length));
    if (captured[31:0] !== expected) begin
      h.fail($sformatf("%s: IDCODE %h, expected %h", where, captured[31:0], expected));
    end
    if (captured[0] !== 1'b1) h.fail($sformatf("%s: IDCODE bit 0 is not 1", where));
  endtask

  // IR scan that checks the Capture-IR value against the specification's layout.
  task automatic scan_ir_expect(input logic [IR_LEN-1:0] opcode, input logic persist,
                                input logic busy, input logic error, input string where);
    logic [SCAN_W-1:0] captured_full;
    logic [IR_LEN-1:0] captured;
    logic [IR_LEN-1:0] expected;
    expected = IR_LEN'(ref_ir_capture(IR_LEN, persist, busy, error));
    scan_ir(SCAN_W'(opcode), IR_LEN, captured_full);
    captured = captured_full[IR_LEN-1:0];
    if (captured !== expected) begin
      h.fail($sformatf(
             "%s: IR captured %b, expected %b (persist %b, busy %b, error %b)",
             where,
             captured,
             expected,
             persist,
             busy,
             error
             ));
    end
  endtask

  // One program word through INIT_SETUP (FIELD_WE clear: the fields and ENTRY_PC are kept).
  task automatic write_program_word(input int unsigned address, input logic [CMD_W-1:0] word);
    logic [SCAN_W-1:0] value;
    logic [SCAN_W-1:0] captured;
    value = '0;
    value[ID_PROG_WE_BIT] = 1'b1;
    value[ID_PROG_ADDR_LSB+:PROG_ADDR_W] = PROG_ADDR_W'(address);
    value[ID_PROG_WORD_LSB+:CMD_W] = word;
    value[ID_FIELDS_LSB+:FIELD_W*NUM_FIELDS] = FIELD_RESET_DEFAULT;
    load_ir(op(INSTR_INIT_SETUP));
    scan_dr(value, dr_length_of(DR_INIT_DATA), captured);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------------
  // IDCODE straight after POR and after TRST* with another instruction current.
  task automatic t_idcode_trst();
    start("idcode_trst", 40_000);
    expect_idcode("after POR");
    for (int round = 0; round < 3; round++) begin
      load_ir((round == 0) ? op(INSTR_BYPASS) : op(INSTR_SAMPLE_PRELOAD));
      run_idle(3);
      trst_pulse();
      expect_idcode($sformatf("after TRST* %0d", round));
      scan_ir_expect(op(INSTR_BYPASS), 1'b0, 1'b0, 1'b0, "IR capture after TRST*");
    end
    finish();
  endtask

  // IDCODE after five TMS-high edges from every state, another instruction current before.
  task automatic t_idcode_tms_reset();
    start("idcode_tms_reset", 200_000);
    for (int state_index = 0; state_index < 16; state_index++) begin
      tap_state_e from;
      from = tap_state_e'(state_index);
      // A TMS reset from Shift-IR passes Update-IR with a shifted capture value (EXTEST at the
      // default opcodes): the preload keeps the pins where the system drives them meanwhile.
      preload_system();
      load_ir(op(INSTR_BYPASS));
      goto_state(from);
      reset_tms(5);
      expect_idcode($sformatf("after TMS reset from %s", from.name()));
    end
    finish();
  endtask

  // BYPASS and every opcode that the instruction table does not name: one bit, captures 0.
  task automatic t_bypass_unknown();
    int unsigned measured;
    start("bypass_unknown", 200_000);
    measured = 0;
    for (int opcode = 0; opcode < int'(NUM_OPCODES); opcode++) begin
      decoded_instr_t decoded;
      int length;
      logic [SCAN_W-1:0] captured;
      decoded = decoder.decode(MAX_IR_LEN'(opcode));
      if (decoded.instr != INSTR_BYPASS) continue;
      scan_ir_expect(IR_LEN'(opcode), 1'b0, 1'b0, 1'b0, "IR capture");
      if (h.ext_select !== '0) h.fail($sformatf("opcode %b selects an extension", IR_LEN'(opcode)));
      measure_dr(1, SCAN_W'($urandom), length, captured);
      if (length != 1)
        h.fail($sformatf("opcode %b: DR length %0d, expected 1 (BYPASS)", IR_LEN'(opcode), length));
      if (captured[0] !== 1'b0)
        h.fail($sformatf("opcode %b: BYPASS captured %b", IR_LEN'(opcode), captured[0]));
      measured++;
    end
    // Every opcode but the ten named instructions other than BYPASS and the one extension.
    h.check(measured == NUM_OPCODES - 11, $sformatf("%0d BYPASS-class opcodes measured", measured));
    finish();
  endtask

  // The IR is IR_LEN bits and captures 01 with no status set after POR.
  task automatic t_ir_length();
    int length;
    logic [IR_LEN-1:0] captured;
    start("ir_length", 40_000);
    measure_ir(op(INSTR_BYPASS), length, captured);
    if (length != int'(IR_LEN)) h.fail($sformatf("IR length %0d, expected %0d", length, IR_LEN));
    if (captured !== IR_LEN'(ref_ir_capture(IR_LEN, 1'b0, 1'b0, 1'b0))) begin
      h.fail($sformatf("IR captured %b after POR", captured));
    end
    expect_bypass_current();
    finish();
  endtask

  // After the measurement BYPASS is current: a DR scan is one bit long.
  task automatic expect_bypass_current();
    int length;
    logic [SCAN_W-1:0] captured;
    measure_dr(1, '0, length, captured);
    if (length != 1)
      h.fail($sformatf("BYPASS not current after the IR scan: DR length %0d", length));
  endtask

  // Capture-IR status bits: persistence after CLAMP_HOLD (and across a TMS reset), engine busy
  // during a running INIT_RUN program, engine error after a failed one.
  task automatic t_ir_capture_status();
    start("ir_capture_status", 400_000);
    scan_ir_expect(op(INSTR_BYPASS), 1'b0, 1'b0, 1'b0, "after POR");
    // Persistence.
    preload_system();
    scan_ir_expect(op(INSTR_CLAMP_HOLD), 1'b0, 1'b0, 1'b0, "loading CLAMP_HOLD");
    scan_ir_expect(op(INSTR_IDCODE), 1'b1, 1'b0, 1'b0, "after CLAMP_HOLD");
    reset_tms(5);
    scan_ir_expect(op(INSTR_BYPASS), 1'b1, 1'b0, 1'b0, "after a TMS reset with the hold on");
    scan_ir_expect(op(INSTR_CLAMP_RELEASE), 1'b1, 1'b0, 1'b0, "loading CLAMP_RELEASE");
    scan_ir_expect(op(INSTR_BYPASS), 1'b0, 1'b0, 1'b0, "after CLAMP_RELEASE");
    // Engine busy: WAIT 4095 then HALT. Arming sets RUN (busy) before any Run-Test/Idle edge.
    write_program_word(0, cmd_wait(12'd4095));
    write_program_word(1, cmd_halt(8'h5A));
    preload_system();
    scan_ir_expect(op(INSTR_INIT_RUN), 1'b0, 1'b0, 1'b0, "loading INIT_RUN");
    run_idle(20);
    scan_ir_expect(op(INSTR_INIT_RUN), 1'b0, 1'b1, 1'b0, "during WAIT");
    scan_ir_expect(op(INSTR_INIT_RUN), 1'b0, 1'b1, 1'b0, "re-armed, before Run-Test/Idle");
    run_idle(5);
    scan_ir_expect(op(INSTR_BYPASS), 1'b0, 1'b1, 1'b0, "running, loading BYPASS");
    scan_ir_expect(op(INSTR_BYPASS), 1'b0, 1'b0, 1'b0, "aborted by BYPASS");
    // Engine error: an unknown command word (opcode 110) at the entry point, with the hold on.
    write_program_word(0, 16'hC000);
    preload_system();
    scan_ir_expect(op(INSTR_CLAMP_HOLD), 1'b0, 1'b0, 1'b0, "loading CLAMP_HOLD again");
    scan_ir_expect(op(INSTR_INIT_RUN), 1'b1, 1'b0, 1'b0, "loading INIT_RUN with a bad word");
    run_idle(4);
    scan_ir_expect(op(INSTR_BYPASS), 1'b1, 1'b0, 1'b1, "after the error");
    scan_ir_expect(op(INSTR_CLAMP_RELEASE), 1'b1, 1'b0, 1'b1, "error kept after another load");
    scan_ir_expect(op(INSTR_BYPASS), 1'b0, 1'b0, 1'b1, "error kept, hold released");
    trst_pulse();
    scan_ir_expect(op(INSTR_BYPASS), 1'b0, 1'b0, 1'b0, "after TRST*");
    finish();
  endtask

  // Length of the data register of every instruction, with checks of the captured values that
  // the specification fixes. Pins are preloaded with the system values first; HIGHZ turns every
  // driver off, so the board sees the regulator enable and converter reset float meanwhile.
  task automatic measure_instruction(input instr_e instr);
    decoded_instr_t decoded;
    int length;
    logic [SCAN_W-1:0] captured;
    logic [SCAN_W-1:0] fill;
    int unsigned expected_len;
    decoded = decoder.decode(decoder.opcode_of(instr));
    expected_len = dr_length_of(decoded.dr_sel);
    fill = (decoded.dr_sel == DR_BSR) ? system_vector() : SCAN_W'({$urandom, $urandom});
    if (decoded.dr_sel == DR_INIT_DATA || decoded.dr_sel == DR_ENGINE_STATUS) fill = '0;
    load_ir(op(instr));
    measure_dr(expected_len, fill, length, captured);
    if (length != int'(expected_len)) begin
      h.fail($sformatf("%s: DR length %0d, expected %0d", instr.name(), length, expected_len));
    end
    case (decoded.dr_sel)
      DR_BYPASS: h.check(captured[0] === 1'b0, $sformatf("%s: BYPASS captured 1", instr.name()));
      DR_IDCODE:
      h.check(captured[31:0] === (IDCODE_DEFAULT | 32'h1), $sformatf("IDCODE %h", captured[31:0]));
      DR_BSR: begin
        // Capture-DR: input cells pad_in, output cells core_out, ControlR cells core_oe.
        for (int unsigned pin = 0; pin < NUM_PINS; pin++) begin
          h.check(captured[pin] === h.pad_in[pin], $sformatf("%s: input cell %0d", instr.name(), pin
                  ));
          h.check(captured[NUM_PINS+pin] === h.core_out[pin], $sformatf(
                  "%s: output cell %0d", instr.name(), pin));
        end
        for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
          h.check(captured[2*NUM_PINS+group] === h.core_oe[group], $sformatf(
                  "%s: ControlR cell %0d", instr.name(), group));
        end
      end
      DR_INIT_DATA: begin
        // FIELD_WE and PROG_WE capture 0; the fields capture their reset values.
        h.check(captured[1:0] === 2'b00, "INIT_DATA: write enables did not capture 0");
        h.check(captured[ID_FIELDS_LSB+:FIELD_W*NUM_FIELDS] === FIELD_RESET_DEFAULT,
                "INIT_DATA: fields are not their reset values");
      end
      DR_ENGINE_STATUS: begin
        // Armed at Update-IR with nothing loaded since POR: the Run-Test/Idle edge that leaves for
        // this scan fetches the unloaded word at PC 0, an UNLOADED error counted as one TCK.
        eng_status_t status;
        status = eng_status_t'(captured[STATUS_W-1:0]);
        h.check(
            status.state === ENG_ERROR && status.error === ERR_UNLOADED && status.pc === '0
                && status.fail_word === '0 && status.tck_count === TCK_COUNT_W'(1),
            $sformatf(
            "ENGINE_STATUS %h: expected ERROR, UNLOADED at PC 0 after one TCK",
            captured[STATUS_W-1:0]
            ));
      end
      DR_EXT: begin
        h.check(captured[EXT_DR_LEN-1:0] === EXT_CAPTURE, $sformatf(
                "extension DR captured %h through ext_tdo", captured[EXT_DR_LEN-1:0]));
        h.check(h.ext_update === fill[EXT_DR_LEN-1:0], $sformatf(
                "extension update %h after shifting %h in", h.ext_update, fill[EXT_DR_LEN-1:0]));
      end
      default: ;
    endcase
    h.check(h.ext_select === EXT_COUNT_DEFAULT'(decoded.dr_sel == DR_EXT), $sformatf(
            "%s: ext_select %b", instr.name(), h.ext_select));
  endtask

  task automatic t_dr_lengths();
    instr_e order[$];
    start("dr_lengths", 400_000);
    order = {
      INSTR_IDCODE,
      INSTR_BYPASS,
      INSTR_SAMPLE_PRELOAD,
      INSTR_INIT_SETUP,
      INSTR_EXT,
      INSTR_EXTEST,
      INSTR_CLAMP,
      INSTR_IC_RESET,
      INSTR_INIT_RUN,
      INSTR_CLAMP_HOLD,
      INSTR_CLAMP_RELEASE
    };
    preload_system();
    foreach (order[index]) measure_instruction(order[index]);
    // HIGHZ last, with the board's float events allowed, then the pins back on system logic.
    h.board.allow_events();
    measure_instruction(INSTR_HIGHZ);
    load_ir(op(INSTR_BYPASS));
    run_idle(2);
    h.check(h.pad_oe === {NUM_PINS{1'b1}}, "pins not back on system logic after HIGHZ");
    h.board.expect_no_events();
    expect_idcode_after_tlr();
    finish();
  endtask

  task automatic expect_idcode_after_tlr();
    reset_tms(5);
    expect_idcode("after the DR measurements");
  endtask

  // TRST* in Shift-IR: whatever was shifted never becomes current, IDCODE is.
  task automatic t_trst_in_shift_ir();
    logic [SCAN_W-1:0] captured;
    start("trst_in_shift_ir", 100_000);
    for (int bits = 0; bits <= int'(IR_LEN) + 2; bits++) begin
      load_ir(op(INSTR_BYPASS));
      h.bfm.shift_ir_partial(SCAN_W'(op(INSTR_EXTEST)), bits, captured);
      #1;
      h.check(h.bfm.tdo_oe === 1'b1 || bits == 0, "TDO_OE low in Shift-IR");
      h.bfm.trst_assert();
      #1;
      h.check(h.bfm.tdo_oe === 1'b0, "TDO_OE not cleared by TRST*");
      #(h.bfm.tck_period);
      h.bfm.trst_release();
      #(h.bfm.tck_period / 2.0);
      expect_idcode($sformatf("TRST* after %0d bits in Shift-IR", bits));
    end
    finish();
  endtask

  // TDO_OE against the shift states over a random TMS walk with scans, pauses and TRST*. The walk
  // passes Update-IR with random opcodes, so the pins move: board events are allowed here.
  task automatic t_tdo_oe_walk();
    int unsigned seed;
    start("tdo_oe_walk", 400_000);
    h.board.allow_events();
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int cycle = 0; cycle < 6000; cycle++) begin
      int unsigned roll;
      roll = $urandom_range(999);
      if (roll < 4) trst_pulse();
      else if (roll < 6) reset_tms(5);
      else h.bfm.tick($urandom_range(2) == 0, 1'($urandom));
    end
    h.check(oe_high_samples > 100, $sformatf("only %0d samples in shift states", oe_high_samples));
    h.check(oe_samples - oe_high_samples > 100, "too few samples outside the shift states");
    // Back to system logic without persistence, and every IC_RESET pulse that the walk asked for
    // over (the core drives nothing while it runs), before the end-of-test board check.
    trst_pulse();
    repeat (200) @(posedge h.sys_clk);
    h.board.expect_no_events();
    finish();
  endtask

  // Many scans of every kind with TDO_OE sampled throughout, then a long idle and pauses.
  task automatic t_tdo_oe_scans();
    logic [SCAN_W-1:0] captured;
    start("tdo_oe_scans", 200_000);
    preload_system();
    for (int round = 0; round < 4; round++) begin
      load_ir(op(INSTR_IDCODE));
      scan_dr(SCAN_W'($urandom), 40, captured, TAP_PAUSE_DR);
      h.bfm.tick(1'b0, 1'b0);
      h.bfm.tick(1'b1, 1'b0);  // Pause-DR -> Exit2-DR
      h.bfm.tick(1'b0, 1'b0);  // Exit2-DR -> Shift-DR
      h.bfm.shift_bits(SCAN_W'($urandom), 8, captured);
      goto_state(TAP_PAUSE_IR);
      run_idle(10);
      goto_state(TAP_SELECT_IR_SCAN);
      reset_tms(5);
    end
    h.check(oe_high_samples > 100, $sformatf("only %0d samples in shift states", oe_high_samples));
    finish();
  endtask

  initial begin
    decoder = new(IR_LEN);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    case (test_name)
      "idcode_trst":       t_idcode_trst();
      "idcode_tms_reset":  t_idcode_tms_reset();
      "bypass_unknown":    t_bypass_unknown();
      "ir_length":         t_ir_length();
      "ir_capture_status": t_ir_capture_status();
      "dr_lengths":        t_dr_lengths();
      "trst_in_shift_ir":  t_trst_in_shift_ir();
      "tdo_oe_walk":       t_tdo_oe_walk();
      "tdo_oe_scans":      t_tdo_oe_scans();
      default: begin
        $display("FAIL %s.%s: unknown test", TB, test_name);
        $fatal(1);
      end
    endcase
    $finish;
  end

endmodule

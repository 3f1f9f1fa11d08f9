`timescale 1ns / 1ps
// Top-level environment tests of vestige-clamp through its flat ports at the parameter set CFG:
// smoke scans, the board model's log, the field crossing under long word flights, and random runs
// on fixed seeds, all checked by the reference-model scoreboard. +TEST=<name> runs one test;
// +TEST=all runs the smoke and board tests. Instantiated by tb_top_env and tb_top_env_p2.
module tb_top_env_bench
  import vc_pkg::*;
  import vc_ref_tap_pkg::*;
  import vc_top_cfg_pkg::*;
#(
    parameter vc_top_cfg_t CFG = VC_TOP_CFG_DEFAULT,
    parameter string TB_NAME = "tb_top_env"
);

  localparam realtime TRIP_NS = 2000.0;
  localparam realtime GLITCH_NS = 10000.0;

  vc_top_harness #(
      .CFG      (CFG),
      .TRIP_NS  (TRIP_NS),
      .GLITCH_NS(GLITCH_NS)
  ) h ();

  localparam string TB = TB_NAME;
  // The harness's set, restated (a parameter cannot be read hierarchically).
  localparam int unsigned NUM_PINS = CFG.num_pins;
  localparam int unsigned PINS_PER_CTRL = CFG.pins_per_ctrl;
  localparam int unsigned NUM_GROUPS = (NUM_PINS + PINS_PER_CTRL - 1) / PINS_PER_CTRL;
  localparam int unsigned NUM_FIELDS = CFG.num_fields;
  localparam int unsigned IR_LEN = CFG.ir_len;
  localparam int unsigned CMD_DEPTH = CFG.cmd_depth;
  localparam int unsigned EXT_COUNT = CFG.ext_count;
  localparam int unsigned BSR_LEN = 2 * NUM_PINS + NUM_GROUPS;
  localparam int unsigned SCAN_W = 256;
  localparam int unsigned INIT_DATA_LEN_MAX = ID_FIELDS_LSB + FIELD_W * NUM_FIELDS + STATUS_W;
  localparam int unsigned REG_EN_PIN = 0;
  localparam int unsigned MUTE_PIN = 1;
  localparam int unsigned CONV_RST_PIN = 2;
  localparam logic [31:0] IDCODE_EXPECTED = CFG.idcode | 32'h1;
  localparam logic [IR_LEN-1:0] IR_CAPTURE_RESET = IR_LEN'(1);
  localparam logic [IR_LEN-1:0] OP_BYPASS_PATTERN = '1;
  localparam logic [IR_LEN-1:0] OP_UNKNOWN = IR_LEN'(CFG.op_unknown);

  localparam vc_top_cfg_t DEFAULT_CFG = VC_TOP_CFG_DEFAULT;
  localparam bit DEFAULT_OPCODES = CFG.ir_len == IR_LEN_DEFAULT && CFG.opcode == DEFAULT_CFG.opcode;

  function automatic logic [IR_LEN-1:0] op(input instr_e instr);
    return IR_LEN'(CFG.opcode[instr]);
  endfunction

  vc_top_scoreboard #(
      .CFG(CFG)
  ) sb (
      .tck                 (h.bfm.tck),
      .tms                 (h.bfm.tms),
      .tdi                 (h.bfm.tdi),
      .trst_n              (h.bfm.trst_n),
      .tdo                 (h.bfm.tdo),
      .tdo_oe              (h.bfm.tdo_oe),
      .por_n               (h.por_n),
      .sys_clk             (h.sys_clk),
      .pad_in              (h.pad_in),
      .pad_out             (h.pad_out),
      .pad_oe              (h.pad_oe),
      .core_out            (h.core_out),
      .core_oe             (h.core_oe),
      .core_in             (h.core_in),
      .ic_reset_n          (h.ic_reset_n),
      .sys_persist         (h.sys_persist),
      .sys_test_mode       (h.sys_test_mode),
      .sys_fields          (h.sys_fields),
      .ext_select          (h.ext_select),
      .ext_tdi             (h.ext_tdi),
      .ext_capture_dr      (h.ext_capture_dr),
      .ext_shift_dr        (h.ext_shift_dr),
      .ext_update_dr       (h.ext_update_dr),
      .ext_run_test_idle   (h.ext_run_test_idle),
      .ext_test_logic_reset(h.ext_test_logic_reset)
  );

  // Every IC_RESET request served, then the harness's board check and PASS line.
  localparam int unsigned DRAIN_SYS_CYCLES = 2000;

  task automatic finish_test();
    sb.drain(DRAIN_SYS_CYCLES);
    sb.finish_check();
    h.check(sb.compares > 0 && sb.ext_checks > 0, "scoreboard made no comparison");
    h.end_test();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Smoke tests
  // ---------------------------------------------------------------------------------------------

  // IDCODE is current after TRST*: a DR scan straight from Test-Logic-Reset reads it.
  task automatic t_idcode_trst();
    logic [255:0] captured;
    logic [IR_LEN-1:0] ir_captured;
    h.begin_test(TB, "idcode_trst", 200_000);
    sb.start();
    h.bfm.reset_tms();
    h.bfm.run_idle(3);
    h.load_ir(OP_BYPASS_PATTERN);
    h.bfm.trst_pulse();
    h.bfm.shift_dr(256'h0, 32, captured);
    h.check(captured[31:0] === IDCODE_EXPECTED, $sformatf(
            "IDCODE after TRST* %h, expected %h", captured[31:0], IDCODE_EXPECTED));
    h.scan_ir(op(INSTR_IDCODE), ir_captured);
    h.check(ir_captured === IR_CAPTURE_RESET, $sformatf(
            "IR capture %b, expected %b", ir_captured, IR_CAPTURE_RESET));
    h.bfm.shift_dr(256'h0, 32, captured);
    h.check(captured[31:0] === IDCODE_EXPECTED, $sformatf(
            "IDCODE by instruction %h, expected %h", captured[31:0], IDCODE_EXPECTED));
    finish_test();
  endtask

  // BYPASS is one bit that captures 0: the pattern comes back one bit late.
  task automatic t_bypass();
    logic [255:0] pattern;
    logic [255:0] captured;
    logic [255:0] expected;
    h.begin_test(TB, "bypass", 200_000);
    sb.start();
    h.load_ir(OP_BYPASS_PATTERN);
    pattern = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    h.bfm.shift_dr(pattern, 64, captured);
    expected = {pattern[62:0], 1'b0};
    h.check(captured[63:0] === expected[63:0], $sformatf(
            "BYPASS out %h, expected %h", captured[63:0], expected[63:0]));
    // An unknown opcode decodes as BYPASS.
    h.load_ir(OP_UNKNOWN);
    h.bfm.shift_dr(pattern, 64, captured);
    h.check(captured[63:0] === expected[63:0], $sformatf(
            "unknown opcode out %h, expected %h", captured[63:0], expected[63:0]));
    finish_test();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Board model: every entry of the log against the sequence the test drives through EXTEST
  // ---------------------------------------------------------------------------------------------
  // Boundary-register vector: output cells take `outputs`, ControlR cells `enables`.
  function automatic logic [SCAN_W-1:0] bsr_vector(input logic [NUM_PINS-1:0] outputs,
                                                   input logic [NUM_GROUPS-1:0] enables);
    logic [SCAN_W-1:0] value;
    value = '0;
    value[NUM_PINS+:NUM_PINS] = outputs;
    value[2*NUM_PINS+:NUM_GROUPS] = enables;
    return value;
  endfunction

  function automatic logic [NUM_PINS-1:0] board_pins(input logic reg_enable, input logic mute,
                                                     input logic conv_reset_n);
    logic [NUM_PINS-1:0] outputs;
    outputs = '0;
    outputs[REG_EN_PIN] = reg_enable;
    outputs[MUTE_PIN] = mute;
    outputs[CONV_RST_PIN] = conv_reset_n;
    return outputs;
  endfunction

  task automatic bsr_drive(input logic [NUM_PINS-1:0] outputs,
                           input logic [NUM_GROUPS-1:0] enables);
    logic [SCAN_W-1:0] captured;
    h.bfm.shift_dr(bsr_vector(outputs, enables), BSR_LEN, captured);
  endtask

  // The log must hold exactly these entries with these levels, in this order within each of the
  // three board functions (regulator, mute, converter); entries of different functions at the
  // same instant have no defined order.
  function automatic int unsigned board_function(input int kind);
    if (kind == int'(h.board.EV_REG_DROP) || kind == int'(h.board.EV_REG_RESTORE) ||
        kind == int'(h.board.EV_REG_TRIP))
      return 0;
    if (kind == int'(h.board.EV_CONV_CHANGE)) return 2;
    return 1;
  endfunction

  task automatic expect_log(input string step, input int kinds[$], input logic levels[$]);
    string listing;
    bit    same;
    int    actual_kinds   [$];
    logic  actual_levels  [$];
    int    expected_kinds [$];
    logic  expected_levels[$];
    same = (h.board.event_log.size() == kinds.size());
    for (int unsigned function_index = 0; function_index < 3; function_index++) begin
      actual_kinds.delete();
      actual_levels.delete();
      expected_kinds.delete();
      expected_levels.delete();
      foreach (h.board.event_log[index]) begin
        if (board_function(int'(h.board.event_log[index].kind)) == function_index) begin
          actual_kinds.push_back(int'(h.board.event_log[index].kind));
          actual_levels.push_back(h.board.event_log[index].level);
        end
      end
      foreach (kinds[index]) begin
        if (board_function(kinds[index]) == function_index) begin
          expected_kinds.push_back(kinds[index]);
          expected_levels.push_back(levels[index]);
        end
      end
      if (actual_kinds.size() != expected_kinds.size()) same = 1'b0;
      else
        foreach (expected_kinds[index])
        if (actual_kinds[index] != expected_kinds[index] ||
              actual_levels[index] !== expected_levels[index])
          same = 1'b0;
    end
    if (!same || $test$plusargs("BOARD_DUMP")) begin
      listing = "";
      foreach (kinds[index])
      listing = {listing, $sformatf(" %s=%b", h.board.kind_name(kinds[index]), levels[index])};
      h.board.dump({TB, ".board ", step});
      if (!same) h.fail($sformatf("%s: board log differs, expected%s", step, listing));
    end
    h.board.clear_log();
  endtask

  task automatic expect_empty_log(input string step);
    if (h.board.event_log.size() != 0) begin
      h.board.dump({TB, ".board ", step});
      h.fail($sformatf("%s: board logged %0d entries, expected none", step, h.board.event_log.size()
             ));
    end
  endtask

  task automatic sys_wait_ns(input realtime duration_ns);
    repeat (int'(duration_ns / h.sys_period) + 1) @(posedge h.sys_clk);
    #(h.sys_period / 4.0);
  endtask

  task automatic t_board();
    localparam realtime FAST_TCK_NS = 10.0;
    logic [  NUM_PINS-1:0] running;
    logic [NUM_GROUPS-1:0] all_on;
    h.begin_test(TB, "board", 2_000_000);
    sb.start();
    all_on  = '1;
    running = board_pins(1'b1, 1'b0, 1'b1);
    // Preload the running levels, then EXTEST takes the pins over without a single board event.
    h.load_ir(op(INSTR_SAMPLE_PRELOAD));
    bsr_drive(running, all_on);
    h.load_ir(op(INSTR_EXTEST));
    h.check(h.board.check({TB, ".board"}) == 0, "EXTEST take-over disturbed the board");
    expect_empty_log("take-over");
    h.board.allow_events();
    h.board.arm();
    // Regulator enable dropped for less than the trip time: drop and restore, no trip.
    h.bfm.tck_period = FAST_TCK_NS;
    bsr_drive(board_pins(1'b0, 1'b0, 1'b1), all_on);
    bsr_drive(running, all_on);
    expect_log("short drop", {h.board.EV_REG_DROP, h.board.EV_REG_RESTORE}, {1'b0, 1'b1});
    // Dropped longer than the trip time: the supervisor logs a power cycle.
    bsr_drive(board_pins(1'b0, 1'b0, 1'b1), all_on);
    sys_wait_ns(TRIP_NS);
    bsr_drive(running, all_on);
    expect_log("long drop", {h.board.EV_REG_DROP, h.board.EV_REG_TRIP, h.board.EV_REG_RESTORE}, {
               1'b0, 1'b0, 1'b1});
    // A mute pulse shorter than the glitch width is a glitch; a long one is two changes.
    bsr_drive(board_pins(1'b1, 1'b1, 1'b1), all_on);
    bsr_drive(running, all_on);
    expect_log("mute glitch", {
               h.board.EV_MUTE_CHANGE, h.board.EV_MUTE_CHANGE, h.board.EV_MUTE_GLITCH}, {
               1'b1, 1'b0, 1'b0});
    sys_wait_ns(GLITCH_NS);
    bsr_drive(board_pins(1'b1, 1'b1, 1'b1), all_on);
    sys_wait_ns(GLITCH_NS);
    bsr_drive(running, all_on);
    expect_log("long mute", {h.board.EV_MUTE_CHANGE, h.board.EV_MUTE_CHANGE}, {1'b1, 1'b0});
    // Converter reset asserted and released.
    bsr_drive(board_pins(1'b1, 1'b0, 1'b0), all_on);
    bsr_drive(running, all_on);
    expect_log("converter reset", {h.board.EV_CONV_CHANGE, h.board.EV_CONV_CHANGE}, {1'b1, 1'b0});
    // Floating pins settle to their pulls: the enable floats low and trips, the converter
    // reset floats into reset; the mute line floats to its pull-down, its running level.
    sys_wait_ns(GLITCH_NS);
    h.load_ir(op(INSTR_HIGHZ));
    sys_wait_ns(TRIP_NS);
    h.load_ir(op(INSTR_EXTEST));
    expect_log("high-Z", {
               h.board.EV_REG_DROP,
               h.board.EV_CONV_CHANGE,
               h.board.EV_REG_TRIP,
               h.board.EV_REG_RESTORE,
               h.board.EV_CONV_CHANGE
               }, {1'b0, 1'b1, 1'b0, 1'b1, 1'b0});
    // With the mute expected on, an unmute is flagged as unexpected.
    h.board.expect_mute(1'b1);
    bsr_drive(board_pins(1'b1, 1'b1, 1'b1), all_on);
    sys_wait_ns(GLITCH_NS);
    bsr_drive(running, all_on);
    h.check(h.board.unexpected_count == 1 && h.board.unmute_unexpected_count == 1, $sformatf(
            "unexpected unmute counted %0d/%0d, expected 1/1",
            h.board.unexpected_count,
            h.board.unmute_unexpected_count
            ));
    expect_log("unexpected unmute", {
               h.board.EV_MUTE_CHANGE, h.board.EV_MUTE_CHANGE, h.board.EV_MUTE_UNEXPECTED}, {
               1'b1, 1'b0, 1'b0});
    h.board.allow_events();
    // Back to system logic with the same levels: nothing logged.
    h.bfm.tck_period = 40.0;
    h.load_ir(OP_BYPASS_PATTERN);
    expect_empty_log("release");
    finish_test();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Random runs
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned RANDOM_OPS = 1500;
  localparam int unsigned RANDOM_LONG_OPS = 4000;
  localparam int unsigned BRANCH_PIN_COUNT = 4;
  localparam int unsigned LONG_IDLE_MAX = 300;

  typedef enum int {
    OP_IR_SCAN,
    OP_DR_SCAN,
    OP_TLR,
    OP_IDLE,
    OP_PROGRAM,
    OP_TRST,
    OP_POR,
    OP_STIMULUS,
    OP_SYS_WAIT,
    OP_COUNT
  } random_op_e;

  // Weights of the operations and of the instructions an IR scan loads.
  int unsigned op_weight[] = '{24, 24, 10, 16, 8, 3, 1, 8, 3};
  int unsigned branch_pins[BRANCH_PIN_COUNT];

  // Coverage of the stimulus, counted from the model (COVER lines at the end of the run).
  int unsigned cover_trst_mid_scan = 0;
  int unsigned cover_trst_mid_program = 0;
  int unsigned cover_por_mid_scan = 0;
  int unsigned cover_por_mid_program = 0;
  int unsigned cover_tlr_mid_scan = 0;
  int unsigned cover_engine_done = 0;
  int unsigned cover_engine_error = 0;
  int unsigned cover_engine_aborted = 0;
  int unsigned cover_error_code[8];
  int unsigned cover_partial_scan = 0;
  int unsigned cover_prog_words = 0;
  int unsigned cover_hold_preload = 0;
  int unsigned cover_status_scans = 0;
  int unsigned cover_trst_in_write = 0;
  int unsigned cover_ext_scans[MAX_EXT] = '{default: 0};

  function automatic int unsigned pick_weighted(input int unsigned weights[]);
    int unsigned total = 0;
    int unsigned draw;
    foreach (weights[index]) total += weights[index];
    draw = $urandom_range(0, total - 1);
    foreach (weights[index]) begin
      if (draw < weights[index]) return index;
      draw -= weights[index];
    end
    return 0;
  endfunction

  function automatic logic [IR_LEN-1:0] random_opcode();
    int unsigned weights[] = '{6, 6, 10, 10, 6, 5, 12, 8, 8, 12, 5, 3 * EXT_COUNT, 4};
    case (pick_weighted(
        weights
    ))
      0:  return OP_BYPASS_PATTERN;
      1:  return op(INSTR_IDCODE);
      2:  return op(INSTR_SAMPLE_PRELOAD);
      3:  return op(INSTR_EXTEST);
      4:  return op(INSTR_CLAMP);
      5:  return op(INSTR_HIGHZ);
      6:  return op(INSTR_CLAMP_HOLD);
      7:  return op(INSTR_CLAMP_RELEASE);
      8:  return op(INSTR_INIT_SETUP);
      9:  return op(INSTR_INIT_RUN);
      10: return op(INSTR_IC_RESET);
      11: return h.ext_opcode((EXT_COUNT > 1) ? $urandom_range(0, EXT_COUNT - 1) : 0);
      default: begin
        // At the default set 10001..11110, none in the table; elsewhere any opcode, decoded by
        // the model whatever it is.
        if (DEFAULT_OPCODES) return IR_LEN'($urandom_range(17, 30));
        return IR_LEN'($urandom_range(0, (1 << IR_LEN) - 2));
      end
    endcase
  endfunction

  // One engine command: mostly legal, with every kind of error now and then.
  function automatic logic [CMD_W-1:0] random_command(input bit legal_only);
    logic [CMD_W-1:0] word;
    int unsigned weights[] = '{4, 16, 14, 20, 14, 5, 4, 4};
    int unsigned legal_weights[] = '{0, 16, 14, 24, 10, 5, 0, 0};
    int unsigned kind;
    kind = legal_only ? pick_weighted(legal_weights) : pick_weighted(weights);
    case (kind)
      0: begin
        word = cmd_halt(8'($urandom));
        if (!legal_only && $urandom_range(0, 19) == 0) word |= RSV_HALT & CMD_W'($urandom);
      end
      1: begin
        word = cmd_set_field(
            (!legal_only && $urandom_range(
                0, 9
            ) == 0) ? FIELD_IDX_W'($urandom_range(
                NUM_FIELDS, MAX_FIELDS - 1
            )) : FIELD_IDX_W'($urandom_range(
                0, NUM_FIELDS - 1
            )),
            8'($urandom)
        );
        if (!legal_only && $urandom_range(0, 19) == 0) word |= RSV_SET_FIELD;
      end
      2: begin
        case ($urandom_range(
            0, 19
        ))
          0: word = cmd_wait(WAIT_W'($urandom));
          1, 2, 3, 4, 5: word = cmd_wait(WAIT_W'($urandom_range(9, 100)));
          default: word = cmd_wait(WAIT_W'($urandom_range(0, 8)));
        endcase
        if (!legal_only && $urandom_range(0, 19) == 0) word |= RSV_WAIT;
      end
      3: begin
        int unsigned group;
        logic enable;
        logic [7:0] data;
        group = (!legal_only && $urandom_range(0, 9) == 0) ?
            $urandom_range(NUM_GROUPS, MAX_GROUPS - 1) : $urandom_range(0, NUM_GROUPS - 1);
        enable = 1'($urandom);
        data = 8'($urandom);
        // Data bits at and above a group's width are reserved (a bad group index has the nominal
        // width): kept clear in legal programs and in three of four others.
        if (drive_mask(group) != 8'hFF && (legal_only || $urandom_range(0, 3) != 0))
          data &= drive_mask(group);
        word = cmd_drive(GROUP_IDX_W'(group), enable, data);
      end
      4: begin
        logic [PIN_IDX_W-1:0] pin;
        logic expected;
        logic [PC_W-1:0] target;
        pin = (!legal_only && $urandom_range(0, 3) == 0) ?
            PIN_IDX_W'($urandom_range(NUM_PINS, MAX_PINS - 1)) :
            PIN_IDX_W'(branch_pins[$urandom_range(0, BRANCH_PIN_COUNT-1)]);
        expected = 1'($urandom);
        target = PC_W'($urandom);
        // A target at or above a short store's depth is an error: kept in range in legal
        // programs and in three of four others.
        if (CMD_DEPTH < MAX_CMD_DEPTH && (legal_only || $urandom_range(0, 3) != 0))
          target = PC_W'(int'(target) % CMD_DEPTH);
        word = cmd_branch(pin, expected, target);
      end
      5: begin
        word = cmd_pulse_reset();
        if (!legal_only && $urandom_range(0, 19) == 0) word |= RSV_PULSE_RESET & CMD_W'($urandom);
      end
      6: word = {3'b110, 13'($urandom)};
      default: word = {3'b111, 13'($urandom)};
    endcase
    return word;
  endfunction

  function automatic logic [7:0] drive_mask(input int unsigned group);
    if (group < NUM_GROUPS) return cfg_group_mask(CFG, group);
    return cfg_group_mask(CFG, 0);
  endfunction

  function automatic int unsigned current_dr_length();
    dr_sel_e selected;
    selected = sb.model.tap.cur.dr_sel;
    if ($isunknown(selected)) return 1;
    if (selected == DR_EXT) return ext_dr_len(sb.model.tap.cur.ext_index);
    return ref_dr_length(selected, NUM_PINS, PINS_PER_CTRL, NUM_FIELDS);
  endfunction

  function automatic logic [SCAN_W-1:0] random_scan_value();
    logic [SCAN_W-1:0] value;
    for (int unsigned word = 0; word < SCAN_W / 32; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  function automatic bit engine_running();
    return sb.model.eng.running() === 1'b1;
  endfunction

  // Pads that a BRANCH reads change only here, followed by edges outside Run-Test/Idle, so the
  // two-flop synchronizer has settled before the engine can read them.
  task automatic random_stimulus();
    for (int unsigned group = 0; group < NUM_GROUPS; group++)
      h.sys_oe[group] = ($urandom_range(0, 3) != 0);
    h.sys_out = $urandom;
    if ($urandom_range(0, 1)) h.system_running();
    h.pad_ext = $urandom;
    foreach (branch_pins[index]) h.pad_override[branch_pins[index]] = 1'($urandom);
    if ($urandom_range(0, 3) == 0) h.shift_sys_phase(real'($urandom_range(1, 9000)) / 1000.0);
    h.bfm.goto_state(TAP_PAUSE_DR);
  endtask

  task automatic random_ir_scan();
    logic [IR_LEN-1:0] opcode;
    logic [SCAN_W-1:0] value;
    logic [SCAN_W-1:0] captured;
    int unsigned length;
    int unsigned first;
    opcode = random_opcode();
    value  = SCAN_W'(opcode);
    length = IR_LEN;
    // Now and then a longer scan: the last IR_LEN bits shifted in are the instruction.
    if ($urandom_range(0, 9) == 0) begin
      first  = $urandom_range(1, 6);
      value  = (value << first) | SCAN_W'($urandom_range(0, (1 << first) - 1));
      length = IR_LEN + first;
    end
    if (opcode == op(INSTR_SAMPLE_PRELOAD) && sb.model.persist() === 1'b1) cover_hold_preload++;
    if ($urandom_range(0, 4) == 0) begin
      // Through Pause-IR in the middle of the scan.
      first = $urandom_range(1, length - 1);
      h.bfm.shift_ir_partial(value, first, captured);
      h.bfm.goto_state(TAP_PAUSE_IR);
      repeat ($urandom_range(0, 3)) h.bfm.tick(1'b0, 1'b0);
      h.bfm.goto_state(TAP_SHIFT_IR);
      h.bfm.shift_bits(value >> first, length - first, captured, 1'b1);
      h.bfm.goto_state(TAP_RUN_TEST_IDLE);
    end else begin
      h.bfm.shift_ir(value, length, captured, ($urandom_range(0, 4
                     ) == 0) ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE);
    end
  endtask

  task automatic random_dr_scan();
    logic [SCAN_W-1:0] value;
    logic [SCAN_W-1:0] captured;
    int unsigned length;
    int unsigned first;
    bit running;
    value   = random_scan_value();
    length  = current_dr_length();
    running = engine_running();
    if (sb.model.tap.cur.instr == INSTR_INIT_RUN || sb.model.tap.cur.instr == INSTR_INIT_SETUP)
      cover_status_scans++;
    if (sb.model.tap.cur.dr_sel === DR_EXT) cover_ext_scans[sb.model.tap.cur.ext_index]++;
    if ($urandom_range(0, 4) == 0) begin
      length = $urandom_range(1, SCAN_W);
      cover_partial_scan++;
    end
    // In INIT_SETUP keep most scans away from the write enables and in range.
    if (sb.model.tap.cur.instr === INSTR_INIT_SETUP && $urandom_range(0, 3) != 0) begin
      value[ID_FIELD_WE_BIT] = 1'b0;
      value[ID_PROG_WE_BIT]  = 1'b0;
    end
    case ($urandom_range(
        0, 19
    ))
      0: begin
        first = $urandom_range(1, length);
        h.bfm.shift_dr_abort_trst(value, first, captured);
        cover_trst_mid_scan++;
        if (running) cover_trst_mid_program++;
      end
      1: begin
        first = $urandom_range(1, length);
        h.bfm.shift_dr_abort_tlr(value, first, captured);
        cover_tlr_mid_scan++;
      end
      2: begin
        first = $urandom_range(1, length);
        h.bfm.shift_dr_partial(value, first, captured);
        if ($urandom_range(0, 2) == 0) begin
          h.por_pulse();
          settle_after_reset();
          cover_por_mid_scan++;
          if (running) cover_por_mid_program++;
        end else begin
          h.bfm.trst_assert();
          repeat ($urandom_range(0, 4)) h.bfm.tick(1'b1, 1'($urandom));
          #(h.bfm.tck_period);
          h.bfm.trst_release();
          #(h.bfm.tck_period / 2.0);
          cover_trst_mid_scan++;
          if (running) cover_trst_mid_program++;
        end
      end
      3, 4, 5: begin
        // Through Pause-DR in the middle of the scan.
        first = $urandom_range(1, length);
        h.bfm.shift_dr_partial(value, first, captured);
        if (first < length) begin
          h.bfm.goto_state(TAP_PAUSE_DR);
          repeat ($urandom_range(0, 3)) h.bfm.tick(1'b0, 1'b0);
          h.bfm.goto_state(TAP_SHIFT_DR);
          h.bfm.shift_bits(value >> first, length - first, captured, 1'b1);
        end else begin
          h.bfm.tick(1'b1, 1'b0);
        end
        h.bfm.goto_state(TAP_RUN_TEST_IDLE);
      end
      default: begin
        h.bfm.shift_dr(value, length, captured, ($urandom_range(0, 4
                       ) == 0) ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE);
      end
    endcase
  endtask

  // Load a program through INIT_SETUP: a few words (some out of range), maybe the fields and
  // the entry point, then maybe arm it and let it run.
  task automatic random_program();
    logic [INIT_DATA_LEN_MAX-1:0] init_captured;
    logic [PROG_ADDR_W-1:0] address;
    logic [PC_W-1:0] entry;
    logic [NUM_FIELDS*FIELD_W-1:0] fields;
    int unsigned words;
    bit legal_only;
    h.load_ir(op(INSTR_INIT_SETUP));
    entry = PC_W'($urandom_range(0, 63));
    if ($urandom_range(0, 1)) entry = 0;
    // With a short store most entry points stay inside it (one at or above it is an error).
    if (CMD_DEPTH < MAX_CMD_DEPTH && $urandom_range(0, 3) != 0)
      entry = PC_W'(int'(entry) % CMD_DEPTH);
    address = PROG_ADDR_W'(entry);
    words = $urandom_range(1, 12);
    legal_only = $urandom_range(0, 1);
    repeat (words) begin
      logic [PROG_ADDR_W-1:0] target;
      target = (!legal_only && $urandom_range(0, 19) == 0) ?
          PROG_ADDR_W'($urandom_range(CMD_DEPTH, 127)) : address;
      h.init_data_scan(1'b0, 1'b1, target, random_command(legal_only), '0, '0, init_captured);
      address = PROG_ADDR_W'((int'(address) + 1) % CMD_DEPTH);
      cover_prog_words++;
    end
    // Most programs end in a HALT; the others run into whatever the store holds next.
    if ($urandom_range(0, 3) != 0) begin
      h.init_data_scan(1'b0, 1'b1, address, cmd_halt(8'($urandom)), '0, '0, init_captured);
      cover_prog_words++;
    end
    if ($urandom_range(0, 2) == 0) begin
      fields = sb.model.field_vector() [NUM_FIELDS*FIELD_W-1:0];
      fields[$urandom_range(0, NUM_FIELDS-1)*FIELD_W+:FIELD_W] = 8'($urandom);
      if (cfg_has_isolation(CFG))
        fields[FIELD_CORE_CTRL*FIELD_W+CORE_CTRL_ISOLATE_BIT] = 1'($urandom);
      h.init_data_scan(1'b1, 1'b0, '0, '0, entry, fields, init_captured);
    end else if (sb.model.eng.entry_pc !== entry) begin
      fields = sb.model.field_vector() [NUM_FIELDS*FIELD_W-1:0];
      h.init_data_scan(1'b1, 1'b0, '0, '0, entry, fields, init_captured);
    end
    if ($urandom_range(0, 4) != 0) begin
      h.load_ir(op(INSTR_INIT_RUN));
      h.bfm.run_idle($urandom_range(1, 40));
    end
  endtask

  task automatic settle_after_reset();
    // Leave the sys_clk grid the POR release ended on, so TCK edges keep a random phase.
    #(real'($urandom_range(100, 9900)) / 1000.0);
  endtask

  // Engine outcomes and persistence, sampled from the model after every operation.
  eng_state_e last_engine_state = ENG_IDLE;

  function automatic void note_engine();
    eng_state_e state;
    state = sb.model.eng.state;
    if (state != last_engine_state) begin
      case (state)
        ENG_DONE: cover_engine_done++;
        ENG_ERROR: begin
          cover_engine_error++;
          cover_error_code[sb.model.eng.error]++;
        end
        ENG_ABORTED: cover_engine_aborted++;
        default: ;
      endcase
    end
    last_engine_state = state;
  endfunction

  task automatic random_setup();
    int unsigned ratio;
    realtime tck_periods[] = '{40.0, 40.0, 40.0, 40.0, 40.0, 40.0, 100.0, 30.0, 20.0, 40.0, 40.0};
    realtime sys_periods[] = '{20.0, 20.0, 20.0, 20.0, 20.0, 20.0, 20.0, 20.0, 20.0, 10.0, 60.0};
    ratio = $urandom_range(0, tck_periods.size() - 1);
    h.bfm.tck_period = tck_periods[ratio];
    h.sys_period = sys_periods[ratio];
    h.shift_sys_phase(real'($urandom_range(1, 19000)) / 1000.0);
    foreach (branch_pins[index]) begin
      branch_pins[index] = $urandom_range(0, NUM_PINS - 1);
      h.pad_override_en[branch_pins[index]] = 1'b1;
      h.pad_override[branch_pins[index]] = 1'($urandom);
    end
    $display("%s: TCK %0.1f ns, sys_clk %0.1f ns, branch pins %0d %0d %0d %0d", TB,
             h.bfm.tck_period, h.sys_period, branch_pins[0], branch_pins[1], branch_pins[2],
             branch_pins[3]);
  endtask

  // The BC_1 update flops have no reset: one PRELOAD gives every one a value the model knows
  // before any instruction hands the pins to them.
  task automatic preload_update_stages();
    logic [SCAN_W-1:0] captured;
    h.load_ir(op(INSTR_SAMPLE_PRELOAD));
    h.bfm.shift_dr(random_scan_value(), BSR_LEN, captured);
  endtask

  task automatic t_random(input string name, input int unsigned operations_default);
    int unsigned operations;
    if (!$value$plusargs("OPS=%d", operations)) operations = operations_default;
    h.begin_test(TB, name, 40_000_000);
    // Random pins trip the regulator and glitch the mute on purpose; the board only logs here.
    h.board.allow_events();
    random_setup();
    settle_after_reset();
    sb.start();
    h.bfm.reset_tms();
    preload_update_stages();
    for (int unsigned operation = 0; operation < operations; operation++) begin
      case (random_op_e'(pick_weighted(
          op_weight
      )))
        OP_IR_SCAN:  random_ir_scan();
        OP_DR_SCAN:  random_dr_scan();
        OP_TLR: begin
          h.bfm.reset_tms($urandom_range(5, 8));
          if ($urandom_range(0, 1)) h.bfm.run_idle($urandom_range(1, 4));
        end
        OP_IDLE: begin
          h.bfm.run_idle(($urandom_range(0, 9) == 0) ? $urandom_range(20, LONG_IDLE_MAX
                         ) : $urandom_range(1, 20));
          // Now and then a reset lands while the program runs (TCK stopped in Run-Test/Idle).
          if (engine_running() && $urandom_range(0, 7) == 0) begin
            if ($urandom_range(0, 2) == 0) begin
              cover_por_mid_program++;
              h.por_pulse();
              settle_after_reset();
            end else begin
              cover_trst_mid_program++;
              h.bfm.trst_pulse();
            end
          end
        end
        OP_PROGRAM:  random_program();
        OP_TRST: begin
          bit cut_write;
          if (engine_running()) cover_trst_mid_program++;
          cut_write = sb.model.prog_write_in_flight();
          if ($urandom_range(0, 1)) h.bfm.trst_pulse();
          else begin
            h.bfm.trst_assert();
            repeat ($urandom_range(1, 4)) h.bfm.tick(1'b1, 1'($urandom));
            h.bfm.trst_release();
            #(h.bfm.tck_period / 2.0);
          end
          // A TRST* within two falling edges of a program write leaves that word unloaded (the
          // store commits over three edges); the model keeps no such state, so a POR brings the
          // store and the model back to one known state (every word unloaded).
          if (cut_write) begin
            cover_trst_in_write++;
            h.por_pulse();
            settle_after_reset();
          end
        end
        OP_POR: begin
          if (engine_running()) cover_por_mid_program++;
          h.por_pulse();
          settle_after_reset();
        end
        OP_STIMULUS: random_stimulus();
        default: begin
          repeat ($urandom_range(1, 40)) @(posedge h.sys_clk);
          settle_after_reset();
        end
      endcase
      note_engine();
    end
    // Pins back to system logic before the end: release the hold and pass Test-Logic-Reset.
    h.load_ir(op(INSTR_CLAMP_RELEASE));
    h.bfm.reset_tms();
    h.bfm.run_idle(4);
    report_random();
    finish_test();
  endtask

  function automatic void report_random();
    $display("COVER env_trst_mid_scan %0d", cover_trst_mid_scan);
    $display("COVER env_trst_mid_program %0d", cover_trst_mid_program);
    $display("COVER env_por_mid_scan %0d", cover_por_mid_scan);
    $display("COVER env_por_mid_program %0d", cover_por_mid_program);
    $display("COVER env_tlr_mid_scan %0d", cover_tlr_mid_scan);
    $display("COVER env_partial_scan %0d", cover_partial_scan);
    $display("COVER env_prog_words %0d", cover_prog_words);
    $display("COVER env_preload_under_hold %0d", cover_hold_preload);
    $display("COVER env_status_scans %0d", cover_status_scans);
    $display("COVER env_trst_in_program_write %0d", cover_trst_in_write);
    $display("COVER env_engine_done %0d", cover_engine_done);
    $display("COVER env_engine_error %0d", cover_engine_error);
    $display("COVER env_engine_aborted %0d", cover_engine_aborted);
    for (int unsigned code = 1; code <= 7; code++) begin
      eng_error_e error_code;
      error_code = eng_error_e'(code);
      $display("COVER env_engine_error_%s %0d", error_code.name(), cover_error_code[code]);
    end
    for (int unsigned ext = 0; ext < EXT_COUNT; ext++)
    $display("COVER env_ext%0d_dr_scans %0d", ext, cover_ext_scans[ext]);
    $display("COVER env_ic_reset_requests %0d", sb.request_count);
    $display("COVER env_ic_reset_pulses %0d", sb.pulse_count);
    $display("COVER env_tdo_bits %0d", sb.tdo_bits);
    $display("%s: %0d TCK, %0d rising-edge and %0d falling-edge comparisons", TB, h.bfm.tck_count,
             sb.compares, sb.fall_compares);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Field crossing with words in flight for hundreds of field values: a loop of SET_FIELDs that
  // changes the fields at nearly every TCK, sys_clk slow or stopped while a word crosses
  // (specification, System-clock crossings; commands and timing from INIT_RUN engine)
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned FIELDS_W = NUM_FIELDS * FIELD_W;
  localparam int unsigned LOOP_SET_FIELDS = 20;
  localparam int unsigned LOOP_WORDS = LOOP_SET_FIELDS + 2;
  localparam int unsigned LOOP_BRANCH_PIN = 0;
  // The source samples the returned acknowledge at the third rising TCK edge after the word is
  // shown (two synchronizer edges), and that edge may load the next word.
  localparam int unsigned ACK_SAMPLE_RISE = 3;
  // A word in flight while more field values than this pass is what a fixed look-back of that
  // many values misses; each test must produce one.
  localparam int unsigned LONG_FLIGHT_CHANGES = 64;
  localparam int unsigned MIN_PRESENTATIONS = 20;
  // Crossing latency bound (System-clock crossings, Latency) is 12 sys_clk edges plus 3 rising TCK
  // edges; the settle wait after the program stops covers it with margin.
  localparam int unsigned SETTLE_SYS_EDGES = 20;
  localparam int unsigned SETTLE_TCK = 10;
  // fields_fast: TCK 50 MHz, sys_clk 1 MHz.
  localparam realtime FAST_TCK_NS = 20.0;
  localparam realtime SLOW_SYS_NS = 1000.0;
  localparam int unsigned FAST_RUN_SYS_CYCLES = 400;
  // fields_sys_stop: default clocks, sys_clk stopped for 100 TCK right after a word is loaded.
  localparam int unsigned STOP_TCK = 100;
  localparam int unsigned STOP_COUNT = 6;
  localparam int unsigned STOP_EVERY_LOADS = 5;
  localparam int unsigned STOP_RUN_TAIL_TCK = 200;
  localparam int unsigned STOP_RUN_MAX_TCK = 20_000;

  // The crossing's source side and its acknowledge as the specification gives them: with no
  // transfer in flight, a rising TCK edge that finds the fields differing from the hold register
  // loads them and starts a transfer; the transfer ends with that whole word on sys_fields.
  bit                             cross_active = 1'b0;
  logic            [FIELDS_W-1:0] cross_hold;
  logic            [FIELDS_W-1:0] cross_fields_seen;
  bit                             cross_in_flight = 1'b0;
  bit                             cross_presented = 1'b0;
  int unsigned                    cross_ack_rises = 0;
  longint unsigned                cross_rises = 0;
  longint unsigned                cross_field_changes = 0;
  longint unsigned                cross_changes_at_load = 0;
  longint unsigned                cross_load_rise = 0;
  int unsigned                    cross_loads = 0;
  int unsigned                    cross_presentations = 0;
  longint unsigned                cross_longest_flight = 0;
  int unsigned                    cross_stops = 0;
  int unsigned                    cross_stops_in_flight = 0;

  // Starts with the crossing idle: the fields have not changed since they reached sys_fields.
  function automatic void cross_start(input logic [FIELDS_W-1:0] fields);
    cross_hold = fields;
    cross_fields_seen = fields;
    cross_in_flight = 1'b0;
    cross_presented = 1'b0;
    cross_active = 1'b1;
  endfunction

  function automatic void cross_rise(input logic [FIELDS_W-1:0] fields);
    cross_rises++;
    if (fields !== cross_fields_seen) begin
      cross_field_changes++;
      cross_fields_seen = fields;
    end
    if (cross_in_flight && cross_presented) begin
      cross_ack_rises++;
      if (cross_ack_rises == ACK_SAMPLE_RISE) cross_in_flight = 1'b0;
    end
    if (!cross_in_flight && fields !== cross_hold) begin
      cross_hold = fields;
      cross_in_flight = 1'b1;
      cross_presented = 1'b0;
      cross_ack_rises = 0;
      cross_loads++;
      cross_changes_at_load = cross_field_changes;
      cross_load_rise = cross_rises;
    end
  endfunction

  // Empty when sys_fields shows the word in flight, else what is wrong.
  function automatic string cross_present(input logic [FIELDS_W-1:0] value);
    longint unsigned flight;
    if (!cross_in_flight || cross_presented)
      return $sformatf("sys_fields changed to %h with no word in flight", value);
    if (value !== cross_hold)
      return $sformatf(
          "sys_fields changed to %h, the word in flight is %h (loaded at rise %0d of the run)",
          value,
          cross_hold,
          cross_load_rise
      );
    cross_presented = 1'b1;
    cross_presentations++;
    flight = cross_field_changes - cross_changes_at_load;
    if (flight > cross_longest_flight) cross_longest_flight = flight;
    return "";
  endfunction

  function automatic bit cross_transfer_open();
    return cross_in_flight && !cross_presented;
  endfunction

  always @(posedge h.bfm.tck) begin
    if (cross_active) cross_rise(sb.model.field_vector() [FIELDS_W-1:0]);
  end

  always @(h.sys_fields) begin
    string problem;
    if (cross_active) begin
      problem = cross_present(h.sys_fields);
      if (problem != "") h.fail(problem);
    end
  end

  always @(posedge h.sys_stopped) begin
    if (cross_active) begin
      cross_stops++;
      if (cross_transfer_open()) cross_stops_in_flight++;
    end
  end

  // INIT_SETUP loads the loop: LOOP_SET_FIELDS SET_FIELDs of random legal fields and values, then
  // two BRANCHes on one pin with both expected levels, so the one that matches jumps back to 0.
  // The clamped pins are preloaded with the levels the system drives, so the board sees nothing.
  task automatic load_field_loop();
    logic [INIT_DATA_LEN_MAX-1:0] captured;
    logic [NUM_GROUPS-1:0] all_on;
    logic [CMD_W-1:0] word;
    h.check(CMD_DEPTH >= LOOP_WORDS, $sformatf(
            "the loop needs %0d program words, the store has %0d", LOOP_WORDS, CMD_DEPTH));
    all_on = '1;
    h.load_ir(op(INSTR_SAMPLE_PRELOAD));
    bsr_drive(board_pins(1'b1, 1'b0, 1'b1), all_on);
    h.pad_override_en[LOOP_BRANCH_PIN] = 1'b1;
    h.pad_override[LOOP_BRANCH_PIN] = 1'($urandom);
    h.load_ir(op(INSTR_INIT_SETUP));
    for (int unsigned address = 0; address < LOOP_WORDS; address++) begin
      if (address < LOOP_SET_FIELDS)
        word = cmd_set_field(FIELD_IDX_W'($urandom_range(0, NUM_FIELDS - 1)), 8'($urandom));
      else word = cmd_branch(PIN_IDX_W'(LOOP_BRANCH_PIN), 1'(address - LOOP_SET_FIELDS), '0);
      h.init_data_scan(1'b0, 1'b1, PROG_ADDR_W'(address), word, '0, '0, captured);
    end
    // ENTRY_PC 0, the fields rewritten with the values they hold.
    h.init_data_scan(1'b1, 1'b0, '0, '0, '0, sb.model.field_vector() [FIELDS_W-1:0], captured);
    $display("%s: TCK %0.1f ns, sys_clk %0.1f ns, loop of %0d SET_FIELDs, pin %0d at %b", TB,
             h.bfm.tck_period, h.sys_period, LOOP_SET_FIELDS, LOOP_BRANCH_PIN,
             h.pad_override[LOOP_BRANCH_PIN]);
  endtask

  // Arms the loop under the crossing model; sys_fields must already show the fields.
  task automatic start_field_loop();
    h.check(h.sys_fields === sb.model.field_vector() [FIELDS_W-1:0], $sformatf(
            "sys_fields %h before the run, model %h",
            h.sys_fields,
            sb.model.field_vector() [FIELDS_W-1:0]
            ));
    cross_start(sb.model.field_vector() [FIELDS_W-1:0]);
    h.load_ir(op(INSTR_INIT_RUN));
  endtask

  // Another instruction aborts the loop; with TCK running in Run-Test/Idle the last value crosses,
  // and sys_fields must then equal the model's fields.
  task automatic stop_field_loop();
    int unsigned settle_ticks;
    h.check(engine_running(), "the loop program is no longer running");
    h.load_ir(OP_BYPASS_PATTERN);
    h.check(sb.model.eng.state == ENG_ABORTED, $sformatf(
            "engine %s after the abort, expected ENG_ABORTED", sb.model.eng.state.name()));
    settle_ticks = int'(SETTLE_SYS_EDGES * h.sys_period / h.bfm.tck_period) + SETTLE_TCK;
    h.bfm.run_idle(settle_ticks);
    h.check(!cross_transfer_open(), "a word is still in flight after the settle time");
    h.check(h.sys_fields === sb.model.field_vector() [FIELDS_W-1:0], $sformatf(
            "sys_fields %h after the settle time, model %h",
            h.sys_fields,
            sb.model.field_vector() [FIELDS_W-1:0]
            ));
    cross_active = 1'b0;
    $display("%s: %0d TCK rises in the run, %0d field changes, %0d words loaded, %0d shown,", TB,
             cross_rises, cross_field_changes, cross_loads, cross_presentations);
    $display("%s: longest flight %0d field changes, %0d sys_clk stops (%0d with a word in flight)",
             TB, cross_longest_flight, cross_stops, cross_stops_in_flight);
    h.check(cross_presentations >= MIN_PRESENTATIONS, $sformatf(
            "%0d words shown on sys_fields, expected at least %0d",
            cross_presentations,
            MIN_PRESENTATIONS
            ));
    h.check(
        cross_field_changes * 2 >= cross_rises, $sformatf(
        "%0d field changes in %0d TCK, expected one at most edges", cross_field_changes, cross_rises
        ));
    h.check(cross_longest_flight > longint'(LONG_FLIGHT_CHANGES), $sformatf(
            "longest flight %0d field changes, expected more than %0d",
            cross_longest_flight,
            LONG_FLIGHT_CHANGES
            ));
  endtask

  // Edges of the two clocks never meet: TCK starts off the sys_clk grid and each stop lasts whole
  // periods of both clocks.
  task automatic t_fields_fast();
    h.begin_test(TB, "fields_fast", 5_000);
    h.bfm.tck_period = FAST_TCK_NS;
    h.sys_period = SLOW_SYS_NS;
    settle_after_reset();
    sb.start();
    h.bfm.reset_tms();
    load_field_loop();
    start_field_loop();
    h.bfm.run_idle(int'(FAST_RUN_SYS_CYCLES * SLOW_SYS_NS / FAST_TCK_NS));
    stop_field_loop();
    finish_test();
  endtask

  task automatic t_fields_sys_stop();
    int unsigned ticks;
    int unsigned loads_before;
    int unsigned stops_requested;
    int unsigned next_stop_load;
    int unsigned tail;
    h.begin_test(TB, "fields_sys_stop", 100_000);
    settle_after_reset();
    sb.start();
    h.bfm.reset_tms();
    load_field_loop();
    start_field_loop();
    ticks = 0;
    stops_requested = 0;
    next_stop_load = 1;
    tail = 0;
    // Stop right after the rising edge that loaded a word: the first word of the run, then every
    // STOP_EVERY_LOADS-th, each at another point of the loop.
    while (stops_requested < STOP_COUNT || h.sys_stopped || tail < STOP_RUN_TAIL_TCK) begin
      h.check(ticks < STOP_RUN_MAX_TCK, $sformatf(
              "%0d stops of %0d requested after %0d TCK", stops_requested, STOP_COUNT, ticks));
      loads_before = cross_loads;
      h.bfm.tick(1'b0, 1'b0);
      ticks++;
      if (stops_requested == STOP_COUNT && !h.sys_stopped) tail++;
      if (stops_requested < STOP_COUNT && cross_loads != loads_before &&
          cross_loads >= next_stop_load) begin
        h.stop_sys_clk(STOP_TCK * h.bfm.tck_period);
        stops_requested++;
        next_stop_load = cross_loads + STOP_EVERY_LOADS;
      end
    end
    h.check(cross_stops == STOP_COUNT && cross_stops_in_flight == STOP_COUNT, $sformatf(
            "%0d sys_clk stops, %0d with a word in flight, expected %0d",
            cross_stops,
            cross_stops_in_flight,
            STOP_COUNT
            ));
    stop_field_loop();
    finish_test();
  endtask

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "all";
    case (test)
      "idcode_trst": t_idcode_trst();
      "bypass": t_bypass();
      "board": t_board();
      "random": t_random("random", RANDOM_OPS);
      "random_long": t_random("random_long", RANDOM_LONG_OPS);
      "fields_fast": t_fields_fast();
      "fields_sys_stop": t_fields_sys_stop();
      "all": begin
        t_idcode_trst();
        t_bypass();
        t_board();
      end
      default: h.fail($sformatf("unknown test %s", test));
    endcase
    $finish;
  end
endmodule

`timescale 1ns / 1ps
// Top-level test harness: vestige_clamp at the parameter set CFG (the defaults unless given), the
// JTAG BFM, the board model, sys_clk (random start phase, variable period), POR, a system-logic
// model on core_out/core_oe, pad_in loopback, a companion-block DR on every extension port, and
// the test bookkeeping. Tests instantiate `vc_top_harness #(.CFG(...)) h();` and call
// h.bfm.* / h.board.* / h.* from their initial.
module vc_top_harness
  import vc_top_cfg_pkg::*;
#(
    parameter vc_top_cfg_t CFG       = VC_TOP_CFG_DEFAULT,
    parameter realtime     TRIP_NS   = 2000.0,
    parameter realtime     GLITCH_NS = 10000.0
);
  import vc_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // API (stable). Hierarchical calls of interface and module tasks from the test module's initial
  // block, with timing, work in Verilator 5.052 (checked with a scratch build first).
  //   h.begin_test(tb, test, watchdog_sys_cycles)  names, watchdog, POR, system logic running,
  //                                     board armed and strict (expect_no_events)
  //   h.end_test()                      fails on any unexpected board entry, prints PASS
  //   h.fail(reason)                    prints FAIL <tb>.<test>: reason, $fatal(1)
  //   h.check(condition, reason)        fail(reason) unless condition is 1
  //   h.por_pulse(low_ns = 100)         POR low, then two sys_clk edges for the reset synchronizer
  //   h.sys_period                      realtime, ns, default 20.0; h.shift_sys_phase(ns) stretches
  //                                     one low phase (glitch-free)
  //   h.stop_sys_clk(duration_ns)       holds sys_clk low for duration_ns from its next falling edge,
  //                                     then resumes (glitch-free); returns at once, fails if a stop
  //                                     is pending or running; h.sys_stopped is 1 during the stop,
  //                                     which the watchdog counts as the sys_clk cycles it lasted
  //   h.sys_cycles                      rising sys_clk edges since time 0
  //   system logic: h.system_running() (regulator on, amplifier unmuted, converter out of reset,
  //                 other pins 0, every group driving), h.system_in_reset() (core drivers off),
  //                 h.sys_out / h.sys_oe (test may set), h.core_floats_in_reset (default 1: while
  //                 ic_reset_n or por_n is low the core drives nothing, as the chip in reset)
  //   pads:         pad_in = pad_override_en ? pad_override : (pad_oe ? pad_out : pad_ext)
  //   scans:        h.load_ir(opcode) / h.scan_ir(opcode, captured), h.opcode(instr),
  //                 h.ext_opcode(ext)   (the opcodes of CFG, IR_LEN bits)
  //                 h.init_data_scan(field_we, prog_we, addr, word, entry_pc, fields, captured)
  //   extension:    behind each ext_select[i] a companion DR of ext_dr_len(i) bits (package
  //                 vc_top_cfg_pkg): captures ext_capture(i), shifts on rising TCK, loads
  //                 h.ext_update_all[i] at the falling edge in Update-DR; h.ext_shift_all[i] is its
  //                 shift stage. Extension 0 also as h.ext_shift / h.ext_update (EXT_DR_LEN bits,
  //                 capture EXT_CAPTURE).
  //   names:        u_dut (vestige_clamp), bfm (vc_jtag_bfm), board (vc_board_model)
  // ---------------------------------------------------------------------------------------------

  localparam int unsigned NUM_PINS = CFG.num_pins;
  localparam int unsigned PINS_PER_CTRL = CFG.pins_per_ctrl;
  localparam int unsigned NUM_GROUPS = (NUM_PINS + PINS_PER_CTRL - 1) / PINS_PER_CTRL;
  localparam int unsigned NUM_FIELDS = CFG.num_fields;
  localparam int unsigned IR_LEN = CFG.ir_len;
  localparam int unsigned CMD_DEPTH = CFG.cmd_depth;
  localparam int unsigned RST_CYCLES = CFG.rst_cycles;
  localparam int unsigned EXT_COUNT = CFG.ext_count;
  localparam int unsigned BSR_LEN = 2 * NUM_PINS + NUM_GROUPS;
  localparam int unsigned INIT_DATA_LEN = ID_FIELDS_LSB + FIELD_W * NUM_FIELDS + STATUS_W;
  localparam int unsigned REG_EN_PIN = 0;
  localparam int unsigned MUTE_PIN = 1;
  localparam int unsigned CONV_RST_PIN = 2;
  localparam int unsigned EXT_DR_LEN = ext_dr_len(0);
  localparam logic [EXT_DR_LEN-1:0] EXT_CAPTURE = EXT_DR_LEN'(ext_capture(0));
  localparam logic [IR_LEN-1:0] OP_BYPASS = '1;
  localparam int unsigned SCAN_W = 256;  // the BFM's MAX_SCAN
  // The board model watches pins 0 to 2 only. It stays at its default width whenever the block
  // has no more pins: Verilator 5.052 stops with an internal fault on a test's hierarchical
  // reference to the log's enum and struct types in a board model of another width.
  localparam int unsigned BOARD_PINS = (NUM_PINS > NUM_PINS_DEFAULT) ? NUM_PINS : NUM_PINS_DEFAULT;

  function automatic logic [IR_LEN-1:0] opcode(input instr_e instr);
    return IR_LEN'(CFG.opcode[instr]);
  endfunction

  function automatic logic [IR_LEN-1:0] ext_opcode(input int unsigned ext);
    return IR_LEN'(CFG.ext_opcode[ext]);
  endfunction

  function automatic logic [EXT_COUNT*IR_LEN-1:0] ext_opcodes_packed();
    logic [EXT_COUNT*IR_LEN-1:0] value;
    for (int unsigned ext = 0; ext < EXT_COUNT; ext++) begin
      value[ext*IR_LEN+:IR_LEN] = IR_LEN'(CFG.ext_opcode[ext]);
    end
    return value;
  endfunction

  function automatic logic [EXT_COUNT*2-1:0] ext_classes_packed();
    logic [EXT_COUNT*2-1:0] value;
    for (int unsigned ext = 0; ext < EXT_COUNT; ext++) value[ext*2+:2] = CFG.ext_class[ext];
    return value;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Block and its surroundings
  // ---------------------------------------------------------------------------------------------
  vc_jtag_bfm bfm ();

  logic                          por_n;
  logic                          sys_clk;
  logic [          NUM_PINS-1:0] pad_in;
  logic [          NUM_PINS-1:0] pad_out;
  logic [          NUM_PINS-1:0] pad_oe;
  logic [          NUM_PINS-1:0] core_out;
  logic [        NUM_GROUPS-1:0] core_oe;
  logic [          NUM_PINS-1:0] core_in;
  logic                          ic_reset_n;
  logic                          sys_persist;
  logic                          sys_test_mode;
  logic [NUM_FIELDS*FIELD_W-1:0] sys_fields;
  logic [         EXT_COUNT-1:0] ext_select;
  logic [         EXT_COUNT-1:0] ext_tdo;
  logic                          ext_tdi;
  logic                          ext_capture_dr;
  logic                          ext_shift_dr;
  logic                          ext_update_dr;
  logic                          ext_run_test_idle;
  logic                          ext_test_logic_reset;

  vestige_clamp #(
      .NUM_PINS         (NUM_PINS),
      .PINS_PER_CTRL    (PINS_PER_CTRL),
      .CMD_DEPTH        (CMD_DEPTH),
      .RST_CYCLES       (RST_CYCLES),
      .IR_LEN           (IR_LEN),
      .IDCODE_VALUE     (CFG.idcode),
      .NUM_FIELDS       (NUM_FIELDS),
      .FIELD_RESET      ((NUM_FIELDS * FIELD_W)'(CFG.field_reset)),
      .CTRL_PRESET      (CFG.ctrl_preset),
      .OP_BYPASS        (opcode(INSTR_BYPASS)),
      .OP_IDCODE        (opcode(INSTR_IDCODE)),
      .OP_SAMPLE_PRELOAD(opcode(INSTR_SAMPLE_PRELOAD)),
      .OP_EXTEST        (opcode(INSTR_EXTEST)),
      .OP_CLAMP         (opcode(INSTR_CLAMP)),
      .OP_HIGHZ         (opcode(INSTR_HIGHZ)),
      .OP_CLAMP_HOLD    (opcode(INSTR_CLAMP_HOLD)),
      .OP_CLAMP_RELEASE (opcode(INSTR_CLAMP_RELEASE)),
      .OP_INIT_SETUP    (opcode(INSTR_INIT_SETUP)),
      .OP_INIT_RUN      (opcode(INSTR_INIT_RUN)),
      .OP_IC_RESET      (opcode(INSTR_IC_RESET)),
      .EXT_COUNT        (EXT_COUNT),
      .EXT_OPCODES      (ext_opcodes_packed()),
      .EXT_PIN_CLASS    (ext_classes_packed())
  ) u_dut (
      .tck                 (bfm.tck),
      .tms                 (bfm.tms),
      .tdi                 (bfm.tdi),
      .trst_n              (bfm.trst_n),
      .tdo                 (bfm.tdo),
      .tdo_oe              (bfm.tdo_oe),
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

  vc_board_model #(
      .NUM_PINS    (BOARD_PINS),
      .REG_EN_PIN  (REG_EN_PIN),
      .MUTE_PIN    (MUTE_PIN),
      .CONV_RST_PIN(CONV_RST_PIN),
      .TRIP_NS     (TRIP_NS),
      .GLITCH_NS   (GLITCH_NS)
  ) board (
      .pad_out(BOARD_PINS'(pad_out)),
      .pad_oe (BOARD_PINS'(pad_oe))
  );

  // ---------------------------------------------------------------------------------------------
  // Test bookkeeping and the cycle watchdog (sys_clk runs except in a stop of bounded length,
  // which the watchdog counts too, so it catches any hang)
  // ---------------------------------------------------------------------------------------------
  string           tb_name = "tb";
  string           test_name = "none";
  longint unsigned watchdog_limit = 0;
  longint unsigned watchdog_count = 0;
  bit              watchdog_armed = 1'b0;
  longint unsigned sys_cycles = 0;

  function automatic void fail(input string reason);
    $display("FAIL %s.%s: %s", tb_name, test_name, reason);
    $fatal(1);
  endfunction

  function automatic void check(input bit condition, input string reason);
    if (condition !== 1'b1) fail(reason);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // sys_clk: random start phase, variable period
  // ---------------------------------------------------------------------------------------------
  realtime sys_period = 20.0;
  realtime sys_phase_stretch = 0.0;
  realtime sys_stop_ns = 0.0;
  bit      sys_stopped = 1'b0;

  initial begin
    sys_clk = 1'b0;
    #(real'($urandom_range(0, 19999)) / 1000.0);
    forever begin
      #(sys_period / 2.0);
      sys_clk = ~sys_clk;
      if (sys_clk == 1'b0 && sys_phase_stretch > 0.0) begin
        #(sys_phase_stretch);
        sys_phase_stretch = 0.0;
      end
      // A stop only lengthens a low phase, so the clock never shows a short pulse.
      if (sys_clk == 1'b0 && sys_stop_ns > 0.0) begin
        sys_stopped = 1'b1;
        #(sys_stop_ns);
        count_stop(sys_stop_ns);
        sys_stop_ns = 0.0;
        sys_stopped = 1'b0;
      end
    end
  end

  // Counts sys_clk cycles towards the watchdog; `how` ends its failure message.
  function automatic void count_watchdog(input longint unsigned cycles, input string how);
    if (watchdog_armed) begin
      watchdog_count += cycles;
      if (watchdog_count > watchdog_limit)
        fail($sformatf("watchdog: %0d sys_clk cycles exceeded%s", watchdog_limit, how));
    end
  endfunction

  always @(posedge sys_clk) begin
    sys_cycles++;
    count_watchdog(1, "");
  end

  task automatic shift_sys_phase(input realtime stretch_ns);
    sys_phase_stretch = stretch_ns;
  endtask

  function automatic void stop_sys_clk(input realtime duration_ns);
    if (sys_stopped || sys_stop_ns > 0.0)
      fail("sys_clk stop requested while one is pending or running");
    if (duration_ns <= 0.0) fail($sformatf("sys_clk stop of %0.3f ns", duration_ns));
    sys_stop_ns = duration_ns;
  endfunction

  // The cycles a stop replaced count towards the watchdog, so a stop cannot hide a hang.
  function automatic void count_stop(input realtime duration_ns);
    count_watchdog(longint'($floor(duration_ns / sys_period)), " (sys_clk stopped)");
  endfunction

  // ---------------------------------------------------------------------------------------------
  // POR
  // ---------------------------------------------------------------------------------------------
  initial por_n = 1'b1;

  // Asynchronous resets act on the falling edge in simulation, so POR always falls here.
  task automatic por_pulse(input realtime low_ns = 100.0);
    if (por_n !== 1'b1 || $realtime < 1.0) begin
      por_n = 1'b1;
      #1;
    end
    por_n = 1'b0;
    bfm.state = TAP_TEST_LOGIC_RESET;
    bfm.state_known = 1'b1;
    #(low_ns);
    por_n = 1'b1;
    repeat (2) @(posedge sys_clk);
  endtask

  // ---------------------------------------------------------------------------------------------
  // System logic model on the core side of the pads
  // ---------------------------------------------------------------------------------------------
  logic [  NUM_PINS-1:0] sys_out;
  logic [NUM_GROUPS-1:0] sys_oe;
  bit                    core_floats_in_reset = 1'b1;
  logic                  chip_in_reset;

  assign chip_in_reset = (por_n !== 1'b1) || (ic_reset_n !== 1'b1);
  assign core_out = sys_out;
  assign core_oe = (core_floats_in_reset && chip_in_reset) ? '0 : sys_oe;

  function automatic void system_running();
    sys_out = '0;
    sys_out[REG_EN_PIN] = 1'b1;
    sys_out[MUTE_PIN] = 1'b0;
    sys_out[CONV_RST_PIN] = 1'b1;
    sys_oe = '1;
  endfunction

  function automatic void system_in_reset();
    sys_oe = '0;
  endfunction

  initial system_running();

  // ---------------------------------------------------------------------------------------------
  // Pads: loopback of driven pins, test values on undriven ones, optional override
  // ---------------------------------------------------------------------------------------------
  logic [NUM_PINS-1:0] pad_ext = '0;
  logic [NUM_PINS-1:0] pad_override_en = '0;
  logic [NUM_PINS-1:0] pad_override = '0;

  for (genvar pin = 0; pin < NUM_PINS; pin++) begin : g_pad
    assign pad_in[pin] = pad_override_en[pin] ? pad_override[pin] :
                         (pad_oe[pin] === 1'b1) ? pad_out[pin] : pad_ext[pin];
  end

  // ---------------------------------------------------------------------------------------------
  // Companion blocks: behind each extension a small DR in the usual capture/shift/update form
  // ---------------------------------------------------------------------------------------------
  logic [ EXT_COUNT-1:0][EXT_DR_MAX-1:0] ext_shift_all;
  logic [ EXT_COUNT-1:0][EXT_DR_MAX-1:0] ext_update_all;
  logic [EXT_DR_LEN-1:0]                 ext_shift;
  logic [EXT_DR_LEN-1:0]                 ext_update;

  for (genvar ext = 0; ext < EXT_COUNT; ext++) begin : g_ext_dr
    localparam int unsigned LEN = ext_dr_len(ext);
    localparam logic [LEN-1:0] CAPTURE = LEN'(ext_capture(ext));
    logic [LEN-1:0] dr_shift;
    logic [LEN-1:0] dr_update;

    always @(posedge bfm.tck) begin
      if (ext_select[ext] && ext_capture_dr) dr_shift <= CAPTURE;
      else if (ext_select[ext] && ext_shift_dr) dr_shift <= {ext_tdi, dr_shift[LEN-1:1]};
    end

    always @(negedge bfm.tck) begin
      if (ext_select[ext] && ext_update_dr) dr_update <= dr_shift;
    end

    assign ext_tdo[ext] = dr_shift[0];
    assign ext_shift_all[ext] = EXT_DR_MAX'(dr_shift);
    assign ext_update_all[ext] = EXT_DR_MAX'(dr_update);
  end

  assign ext_shift  = ext_shift_all[0][EXT_DR_LEN-1:0];
  assign ext_update = ext_update_all[0][EXT_DR_LEN-1:0];

  // +VC_TRACE prints the resets and the board pins as they change, for debugging a failure.
  bit trace_on;
  initial trace_on = $test$plusargs("VC_TRACE");
  always @(por_n or ic_reset_n or pad_out[CONV_RST_PIN:0] or pad_oe[CONV_RST_PIN:0]) begin
    if (trace_on)
      $display(
          "%0.1f ns trace: por_n=%b ic_reset_n=%b pad_out[2:0]=%b pad_oe[2:0]=%b",
          $realtime,
          por_n,
          ic_reset_n,
          pad_out[CONV_RST_PIN:0],
          pad_oe[CONV_RST_PIN:0]
      );
  end

  // ---------------------------------------------------------------------------------------------
  // Test life cycle
  // ---------------------------------------------------------------------------------------------
  task automatic begin_test(input string tb, input string test,
                            input longint unsigned watchdog_sys_cycles);
    tb_name = tb;
    test_name = test;
    bfm.fail_tag = {tb, ".", test};
    watchdog_limit = watchdog_sys_cycles;
    watchdog_count = 0;
    watchdog_armed = 1'b1;
    board.disarm();
    board.allow_events();
    core_floats_in_reset = 1'b1;
    system_running();
    pad_ext = '0;
    pad_override_en = '0;
    bfm.tck_period = 40.0;
    sys_period = 20.0;
    bfm.trst_n = 1'b1;
    bfm.tms = 1'b1;
    por_pulse();
    repeat (2) @(posedge sys_clk);
    board.arm();
    board.expect_no_events();
  endtask

  task automatic end_test();
    int unsigned unexpected;
    unexpected = board.check({tb_name, ".", test_name});
    if (unexpected != 0) fail($sformatf("board model logged %0d unexpected entries", unexpected));
    watchdog_armed = 1'b0;
    $display("PASS %s.%s", tb_name, test_name);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Scan helpers
  // ---------------------------------------------------------------------------------------------
  task automatic scan_ir(input logic [IR_LEN-1:0] opcode, output logic [IR_LEN-1:0] captured);
    logic [SCAN_W-1:0] captured_full;
    bfm.shift_ir(SCAN_W'(opcode), IR_LEN, captured_full);
    captured = captured_full[IR_LEN-1:0];
  endtask

  task automatic load_ir(input logic [IR_LEN-1:0] opcode);
    logic [IR_LEN-1:0] captured;
    scan_ir(opcode, captured);
  endtask

  // One INIT_DATA scan in the specification's layout; the status segment shifts in as zeros.
  task automatic init_data_scan(
      input logic field_we, input logic prog_we, input logic [PROG_ADDR_W-1:0] prog_addr,
      input logic [CMD_W-1:0] prog_word, input logic [PC_W-1:0] entry_pc,
      input logic [NUM_FIELDS*FIELD_W-1:0] fields, output logic [INIT_DATA_LEN-1:0] captured);
    logic [SCAN_W-1:0] value;
    logic [SCAN_W-1:0] captured_full;
    value = '0;
    value[ID_FIELD_WE_BIT] = field_we;
    value[ID_PROG_WE_BIT] = prog_we;
    value[ID_PROG_ADDR_LSB+:PROG_ADDR_W] = prog_addr;
    value[ID_PROG_WORD_LSB+:CMD_W] = prog_word;
    value[ID_ENTRY_PC_LSB+:PC_W] = entry_pc;
    value[ID_FIELDS_LSB+:NUM_FIELDS*FIELD_W] = fields;
    bfm.shift_dr(value, INIT_DATA_LEN, captured_full);
    captured = captured_full[INIT_DATA_LEN-1:0];
  endtask

endmodule

`timescale 1ns / 1ps
// Top-level test harness: vestige_clamp with default parameters, the JTAG BFM, the board model,
// sys_clk (random start phase, variable period), POR, a system-logic model on core_out/core_oe,
// pad_in loopback, a companion-block extension DR on ext_tdo, and the test bookkeeping.
// Tests instantiate `vc_top_harness h();` and call h.bfm.* / h.board.* / h.* from their initial.
module vc_top_harness #(
    parameter realtime TRIP_NS   = 2000.0,
    parameter realtime GLITCH_NS = 10000.0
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
  //   h.sys_cycles                      rising sys_clk edges since time 0
  //   system logic: h.system_running() (regulator on, amplifier unmuted, converter out of reset,
  //                 other pins 0, every group driving), h.system_in_reset() (core drivers off),
  //                 h.sys_out / h.sys_oe (test may set), h.core_floats_in_reset (default 1: while
  //                 ic_reset_n or por_n is low the core drives nothing, as the chip in reset)
  //   pads:         pad_in = pad_override_en ? pad_override : (pad_oe ? pad_out : pad_ext)
  //   scans:        h.load_ir(opcode) / h.scan_ir(opcode, captured)
  //                 h.init_data_scan(field_we, prog_we, addr, word, entry_pc, fields, captured)
  //   extension:    companion DR of EXT_DR_LEN bits behind ext_select[0]: captures EXT_CAPTURE,
  //                 shifts on rising TCK, updates ext_update at the falling edge in Update-DR
  //   names:        u_dut (vestige_clamp), bfm (vc_jtag_bfm), board (vc_board_model)
  // ---------------------------------------------------------------------------------------------

  localparam int unsigned NUM_PINS = NUM_PINS_DEFAULT;
  localparam int unsigned PINS_PER_CTRL = PINS_PER_CTRL_DEFAULT;
  localparam int unsigned NUM_GROUPS = (NUM_PINS + PINS_PER_CTRL - 1) / PINS_PER_CTRL;
  localparam int unsigned NUM_FIELDS = NUM_FIELDS_DEFAULT;
  localparam int unsigned IR_LEN = IR_LEN_DEFAULT;
  localparam int unsigned CMD_DEPTH = CMD_DEPTH_DEFAULT;
  localparam int unsigned RST_CYCLES = RST_CYCLES_DEFAULT;
  localparam int unsigned EXT_COUNT = EXT_COUNT_DEFAULT;
  localparam int unsigned BSR_LEN = 2 * NUM_PINS + NUM_GROUPS;
  localparam int unsigned INIT_DATA_LEN = ID_FIELDS_LSB + FIELD_W * NUM_FIELDS + STATUS_W;
  localparam int unsigned REG_EN_PIN = 0;
  localparam int unsigned MUTE_PIN = 1;
  localparam int unsigned CONV_RST_PIN = 2;
  localparam int unsigned EXT_DR_LEN = 8;
  localparam logic [EXT_DR_LEN-1:0] EXT_CAPTURE = 8'hC5;
  localparam logic [IR_LEN-1:0] OP_BYPASS = '1;
  localparam int unsigned SCAN_W = 256;  // the BFM's MAX_SCAN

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

  vestige_clamp u_dut (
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
      .NUM_PINS    (NUM_PINS),
      .REG_EN_PIN  (REG_EN_PIN),
      .MUTE_PIN    (MUTE_PIN),
      .CONV_RST_PIN(CONV_RST_PIN),
      .TRIP_NS     (TRIP_NS),
      .GLITCH_NS   (GLITCH_NS)
  ) board (
      .pad_out(pad_out),
      .pad_oe (pad_oe)
  );

  // ---------------------------------------------------------------------------------------------
  // Test bookkeeping and the cycle watchdog (sys_clk always runs, so it catches any hang)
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
    end
  end

  always @(posedge sys_clk) begin
    sys_cycles++;
    if (watchdog_armed) begin
      watchdog_count++;
      if (watchdog_count > watchdog_limit)
        fail($sformatf("watchdog: %0d sys_clk cycles exceeded", watchdog_limit));
    end
  end

  task automatic shift_sys_phase(input realtime stretch_ns);
    sys_phase_stretch = stretch_ns;
  endtask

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
  // Companion block on extension 0: a small DR in the usual capture/shift/update form
  // ---------------------------------------------------------------------------------------------
  logic [EXT_DR_LEN-1:0] ext_shift;
  logic [EXT_DR_LEN-1:0] ext_update;

  always @(posedge bfm.tck) begin
    if (ext_select[0] && ext_capture_dr) ext_shift <= EXT_CAPTURE;
    else if (ext_select[0] && ext_shift_dr) ext_shift <= {ext_tdi, ext_shift[EXT_DR_LEN-1:1]};
  end

  always @(negedge bfm.tck) begin
    if (ext_select[0] && ext_update_dr) ext_update <= ext_shift;
  end

  assign ext_tdo = EXT_COUNT'(ext_shift[0]);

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

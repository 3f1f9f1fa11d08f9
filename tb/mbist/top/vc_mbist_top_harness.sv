`timescale 1ns / 1ps
// Integration harness: vestige_clamp with two extension instructions (RUNBIST, MBIST_SETUP) and
// vc_mbist on its extension port, the project's JTAG BFM on the real TAP, the board model, a
// system-logic model on the core side, and a pin monitor for RUNBIST's pin class.
// Tests instantiate `vc_mbist_top_harness #(...) h();` and call h.* from their initial block.
module vc_mbist_top_harness
  import vc_pkg::*;
  import vc_mbist_ref_pkg::*;
#(
    parameter logic [1:0] RUNBIST_CLASS = PIN_HIGHZ
);

  // ---------------------------------------------------------------------------------------------
  // API
  //   begin_test(tb, test, watchdog_sys_cycles), end_test(), fail(reason), check(cond, reason)
  //   load_ir(opcode), scan_ir(opcode, captured), read_result(captured), scan_setup(bits, capt)
  //   preload(vector)          SAMPLE/PRELOAD then Update-DR of a boundary-register vector
  //   pin monitor: pins_armed; while RUNBIST is current the pads must follow RUNBIST_CLASS:
  //                all drivers off (HIGHZ) or the boundary register's update stage, unchanged
  //                (BSR); pin_violations counts the departures
  //   names: u_clamp (vestige_clamp), u_mbist (vc_mbist), bfm, board
  // ---------------------------------------------------------------------------------------------

  localparam int unsigned WORDS = 1024;
  localparam int unsigned WIDTH = 32;
  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned NUM_PINS = NUM_PINS_DEFAULT;
  localparam int unsigned PINS_PER_CTRL = PINS_PER_CTRL_DEFAULT;
  localparam int unsigned NUM_GROUPS = (NUM_PINS + PINS_PER_CTRL - 1) / PINS_PER_CTRL;
  localparam int unsigned NUM_FIELDS = NUM_FIELDS_DEFAULT;
  localparam int unsigned IR_LEN = IR_LEN_DEFAULT;
  localparam int unsigned BSR_LEN = 2 * NUM_PINS + NUM_GROUPS;
  localparam int unsigned SETUP_LEN = SETUP_BITS + STATUS_BITS + 3 * WIDTH;
  localparam int unsigned REG_EN_PIN = 0;
  localparam int unsigned MUTE_PIN = 1;
  localparam int unsigned CONV_RST_PIN = 2;
  localparam int unsigned BFM_SCAN = 256;
  localparam int unsigned LONG_SCAN = 512;
  localparam logic [IR_LEN-1:0] OP_RUNBIST = 5'b10000;
  localparam logic [IR_LEN-1:0] OP_SETUP = 5'b10001;
  localparam logic [IR_LEN-1:0] OP_BYPASS = '1;
  localparam logic [IR_LEN-1:0] OP_IDCODE = OP_IDCODE_DEFAULT;
  localparam logic [IR_LEN-1:0] OP_SAMPLE = OP_SAMPLE_PRELOAD_DEFAULT;
  localparam logic [IR_LEN-1:0] OP_CLAMP_HOLD = OP_CLAMP_HOLD_DEFAULT;
  localparam logic [IR_LEN-1:0] OP_CLAMP_RELEASE = OP_CLAMP_RELEASE_DEFAULT;
  // Extension instruction 0 is RUNBIST, 1 is MBIST_SETUP (instruction 0 in the low bits).
  localparam logic [2*IR_LEN-1:0] EXT_OPCODES = {OP_SETUP, OP_RUNBIST};
  localparam logic [3:0] EXT_PIN_CLASS = {PIN_SYSTEM, RUNBIST_CLASS};

  // ---------------------------------------------------------------------------------------------
  // The chip: vestige_clamp and vc_mbist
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
  logic [                   1:0] ext_select;
  logic [                   1:0] ext_tdo;
  logic                          ext_tdi;
  logic                          ext_capture_dr;
  logic                          ext_shift_dr;
  logic                          ext_update_dr;
  logic                          ext_run_test_idle;
  logic                          ext_test_logic_reset;
  logic                          core_start;
  logic                          bist_active;
  logic                          bist_done;
  logic                          bist_pass;
  logic                          sram_men;
  logic                          sram_wen;
  logic                          sram_ren;
  logic [            ADDR_W-1:0] sram_addr;
  logic [             WIDTH-1:0] sram_din;
  logic [             WIDTH-1:0] sram_bm;
  logic [             WIDTH-1:0] sram_dout;

  vestige_clamp #(
      .EXT_COUNT    (2),
      .EXT_OPCODES  (EXT_OPCODES),
      .EXT_PIN_CLASS(EXT_PIN_CLASS)
  ) u_clamp (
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

  vc_mbist #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_mbist (
      .tck                 (bfm.tck),
      .trst_n              (bfm.trst_n),
      .por_n               (por_n),
      .ext_select          (ext_select),
      .ext_tdi             (ext_tdi),
      .ext_capture_dr      (ext_capture_dr),
      .ext_shift_dr        (ext_shift_dr),
      .ext_update_dr       (ext_update_dr),
      .ext_run_test_idle   (ext_run_test_idle),
      .ext_test_logic_reset(ext_test_logic_reset),
      .ext_tdo             (ext_tdo),
      .sys_clk             (sys_clk),
      .core_start          (core_start),
      .bist_active         (bist_active),
      .bist_done           (bist_done),
      .bist_pass           (bist_pass),
      .sram_men            (sram_men),
      .sram_wen            (sram_wen),
      .sram_ren            (sram_ren),
      .sram_addr           (sram_addr),
      .sram_din            (sram_din),
      .sram_bm             (sram_bm),
      .sram_dout           (sram_dout)
  );

  vc_board_model #(
      .NUM_PINS    (NUM_PINS),
      .REG_EN_PIN  (REG_EN_PIN),
      .MUTE_PIN    (MUTE_PIN),
      .CONV_RST_PIN(CONV_RST_PIN)
  ) board (
      .pad_out(pad_out),
      .pad_oe (pad_oe)
  );

  vc_mbist_ref_exec #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_ref ();

  // ---------------------------------------------------------------------------------------------
  // Bookkeeping and the watchdog
  // ---------------------------------------------------------------------------------------------
  string           tb_name = "tb";
  string           test_name = "none";
  longint unsigned watchdog_limit = 0;
  longint unsigned watchdog_count = 0;
  bit              watchdog_armed = 1'b0;
  longint unsigned sys_cycles = 0;
  int unsigned     checks = 0;

  function automatic void fail(input string reason);
    $display("FAIL %s.%s: %s", tb_name, test_name, reason);
    $fatal(1);
  endfunction

  function automatic void check(input bit condition, input string reason);
    checks++;
    if (condition !== 1'b1) fail(reason);
  endfunction

  realtime sys_period = 20.0;

  initial begin
    sys_clk = 1'b0;
    #(real'($urandom_range(0, 19999)) / 1000.0);
    forever begin
      #(sys_period / 2.0);
      sys_clk = ~sys_clk;
    end
  end

  always @(posedge sys_clk) begin
    sys_cycles++;
    if (watchdog_armed && ++watchdog_count > watchdog_limit)
      fail($sformatf("watchdog: %0d sys_clk cycles exceeded", watchdog_limit));
  end

  initial por_n = 1'b1;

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
    repeat (3) @(posedge sys_clk);
  endtask

  // ---------------------------------------------------------------------------------------------
  // System logic: regulator on, amplifier unmuted, converter out of reset, every group driving;
  // pads loop back. The core leaves the SRAM's functional port idle and starts the power-on test
  // with core_start.
  // ---------------------------------------------------------------------------------------------
  logic [  NUM_PINS-1:0] sys_out;
  logic [NUM_GROUPS-1:0] sys_oe;

  function automatic void system_running();
    sys_out = '0;
    sys_out[REG_EN_PIN] = 1'b1;
    sys_out[MUTE_PIN] = 1'b0;
    sys_out[CONV_RST_PIN] = 1'b1;
    sys_oe = '1;
  endfunction

  initial system_running();
  assign core_out = sys_out;
  assign core_oe  = sys_oe;
  for (genvar pin = 0; pin < NUM_PINS; pin++) begin : g_pad
    assign pad_in[pin] = (pad_oe[pin] === 1'b1) ? pad_out[pin] : 1'b0;
  end

  initial begin
    core_start = 1'b0;
    sram_men = 1'b0;
    sram_wen = 1'b0;
    sram_ren = 1'b0;
    sram_addr = '0;
    sram_din = '0;
    sram_bm = '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Pin monitor: while RUNBIST is current the pads follow its pin class: every driver off
  // (HIGHZ), or the boundary register's update stage as last preloaded (BSR). Each change of a
  // pad or of ext_select is judged once the time step has settled.
  // ---------------------------------------------------------------------------------------------
  bit                            pins_armed = 1'b0;
  longint unsigned               pin_violations = 0;
  longint unsigned               pin_samples = 0;
  logic            [BSR_LEN-1:0] preloaded = '0;

  function automatic void judge_pins();
    logic [NUM_PINS-1:0] want_out;
    logic [NUM_PINS-1:0] want_oe;
    if (!pins_armed || ext_select[0] !== 1'b1) return;
    pin_samples++;
    want_out = preloaded[NUM_PINS+:NUM_PINS];
    for (int unsigned pin = 0; pin < NUM_PINS; pin++)
    want_oe[pin] = preloaded[2*NUM_PINS+pin/PINS_PER_CTRL];
    if (RUNBIST_CLASS == PIN_HIGHZ) want_oe = '0;
    if (pad_oe !== want_oe || (RUNBIST_CLASS == PIN_BSR && pad_out !== want_out)) begin
      pin_violations++;
      if (pin_violations <= 5)
        $display(
            "FAIL %s.%s: pads out %h oe %h under RUNBIST, expected out %h oe %h",
            tb_name,
            test_name,
            pad_out,
            pad_oe,
            want_out,
            want_oe
        );
    end
  endfunction

  always @(pad_out or pad_oe or ext_select) begin
    #1;
    judge_pins();
  end

  always @(posedge bfm.tck) judge_pins();

  // ---------------------------------------------------------------------------------------------
  // Scans through the real TAP
  // ---------------------------------------------------------------------------------------------
  task automatic scan_ir(input logic [IR_LEN-1:0] opcode, output logic [IR_LEN-1:0] captured,
                         input tap_state_e end_state = TAP_RUN_TEST_IDLE);
    logic [BFM_SCAN-1:0] captured_full;
    bfm.shift_ir(BFM_SCAN'(opcode), IR_LEN, captured_full, end_state);
    captured = captured_full[IR_LEN-1:0];
  endtask

  task automatic load_ir(input logic [IR_LEN-1:0] opcode,
                         input tap_state_e end_state = TAP_RUN_TEST_IDLE);
    logic [IR_LEN-1:0] captured;
    scan_ir(opcode, captured, end_state);
  endtask

  task automatic read_result(output logic [STATUS_BITS-1:0] captured,
                             input tap_state_e end_state = TAP_RUN_TEST_IDLE);
    logic [BFM_SCAN-1:0] captured_full;
    bfm.shift_dr('0, STATUS_BITS, captured_full, end_state);
    captured = captured_full[STATUS_BITS-1:0];
  endtask

  task automatic scan_setup(input logic [SETUP_BITS-1:0] bits,
                            output logic [LONG_SCAN-1:0] captured);
    logic [BFM_SCAN-1:0] part;
    logic [LONG_SCAN-1:0] value = LONG_SCAN'(bits);
    int unsigned done_bits = 0;
    captured = '0;
    bfm.goto_state(TAP_SHIFT_DR);
    while (done_bits < SETUP_LEN) begin
      int unsigned chunk = (SETUP_LEN - done_bits > BFM_SCAN) ? BFM_SCAN : SETUP_LEN - done_bits;
      bfm.shift_bits(BFM_SCAN'(value >> done_bits), chunk, part, done_bits + chunk == SETUP_LEN);
      for (int unsigned index = 0; index < chunk; index++) captured[done_bits+index] = part[index];
      done_bits += chunk;
    end
    bfm.goto_state(TAP_RUN_TEST_IDLE);
  endtask

  task automatic write_setup(input setup_t setup);
    logic [LONG_SCAN-1:0] captured;
    load_ir(OP_SETUP);
    scan_setup(pack_setup(setup), captured);
  endtask

  // SAMPLE/PRELOAD with an update of the given boundary-register vector (bit 0 nearest TDO).
  task automatic preload(input logic [BSR_LEN-1:0] vector);
    logic [BFM_SCAN-1:0] captured;
    load_ir(OP_SAMPLE);
    bfm.shift_dr(BFM_SCAN'(vector), BSR_LEN, captured);
    preloaded = vector;
  endtask

  // The boundary-register vector that drives the board safe: regulator on, amplifier muted,
  // converter held in reset, every group's driver on.
  function automatic logic [BSR_LEN-1:0] safe_vector();
    logic [BSR_LEN-1:0] vector = '0;
    vector[NUM_PINS+REG_EN_PIN] = 1'b1;
    vector[NUM_PINS+MUTE_PIN] = 1'b1;
    vector[NUM_PINS+CONV_RST_PIN] = 1'b0;
    vector[2*NUM_PINS+:NUM_GROUPS] = '1;
    return vector;
  endfunction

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
    system_running();
    bfm.tck_period = 40.0;
    sys_period = 20.0;
    bfm.trst_n = 1'b1;
    bfm.tms = 1'b1;
    por_pulse();
    bfm.reset_tms();
    repeat (2) @(posedge sys_clk);
    board.arm();
  endtask

  task automatic end_test();
    check(u_mbist.u_sram.u_model.protocol_errors == 0, $sformatf(
          "%0d SRAM usage-rule errors", u_mbist.u_sram.u_model.protocol_errors));
    check(pin_violations == 0, $sformatf("%0d pin-class violations under RUNBIST", pin_violations));
    if (checks == 0) fail("no check ran");
    watchdog_armed = 1'b0;
    $display("PASS %s.%s (%0d checks)", tb_name, test_name, checks);
  endtask

endmodule

`timescale 1ns / 1ps
// Probe of the pin checkers themselves: each is instantiated in its counting mode next to a
// bench-side stand-in that follows the persistence table and the pin-change rule, and every
// assertion kind must stay quiet on the legal run and catch a deliberately broken one.
module tb_pins_probe;
  import vc_pkg::*;

  localparam string TB_NAME = "tb_pins_probe";
  localparam realtime QUARTER = 10ns;
  localparam int unsigned NUM_PINS = 8;
  localparam int unsigned PINS_PER_CTRL = 4;
  localparam int unsigned WATCHDOG = 5000;

  // Stand-in TAP and persistence controller outputs, with fault switches of this bench only.
  logic                                        tck = 1'b0;
  logic                                        tck_rst_n = 1'b1;
  tap_state_e                                  state = TAP_TEST_LOGIC_RESET;
  decoded_instr_t                              next;
  logic                                        iso = 1'b0;
  logic                                        persist;
  logic                                        mode;
  logic                                        highz;
  logic                                        mode_in;
  logic                                        ctrl_reset_n;
  logic                                        drive_valid = 1'b0;
  logic           [           GROUP_IDX_W-1:0] drive_group = '0;
  dr_sel_e                                     dr_sel = DR_BYPASS;
  logic           [              NUM_PINS-1:0] pad_out = '0;
  logic           [              NUM_PINS-1:0] pad_oe = '0;
  logic           [              NUM_PINS-1:0] core_in = '0;
  logic           [              NUM_PINS-1:0] pad_in = '0;
  logic           [              NUM_PINS-1:0] core_out = '0;
  logic           [NUM_PINS/PINS_PER_CTRL-1:0] core_oe = '0;
  string                                       test_name = "none";
  int unsigned                                 cycles = 0;

  bit                                          fault_hold_lost_in_tlr = 1'b0;
  bit                                          fault_persist_by_bypass = 1'b0;
  bit                                          fault_reset_not_gated = 1'b0;
  bit                                          fault_system_keeps_mode = 1'b0;
  bit                                          fault_highz_with_mode = 1'b0;
  logic                                        preset_req;
  logic                                        preset_due;

  vc_tpc_checker #(
      .PROBE(1'b1)
  ) u_tpc_probe (
      .tck         (tck),
      .tck_rst_n   (tck_rst_n),
      .state       (state),
      .next        (next),
      .iso         (iso),
      .persist     (persist),
      .mode        (mode),
      .highz       (highz),
      .mode_in     (mode_in),
      .ctrl_reset_n(ctrl_reset_n)
  );

  vc_bsr_checker #(
      .NUM_PINS     (NUM_PINS),
      .PINS_PER_CTRL(PINS_PER_CTRL),
      .PROBE        (1'b1)
  ) u_bsr_probe (
      .tck         (tck),
      .state       (state),
      .dr_sel      (dr_sel),
      .mode        (mode),
      .highz       (highz),
      .mode_in     (mode_in),
      .ctrl_reset_n(ctrl_reset_n),
      .drive_valid (drive_valid),
      .drive_group (drive_group),
      .pad_out     (pad_out),
      .pad_oe      (pad_oe),
      .core_in     (core_in),
      .pad_in      (pad_in),
      .core_out    (core_out),
      .core_oe     (core_oe)
  );

  // The sequencing-rule checker on stand-in ControlR function inputs, driven by the test alone.
  logic       fn_mode = 1'b0;
  logic       fn_highz = 1'b0;
  logic       fn_update = 1'b0;
  logic       fn_preset_n = 1'b1;
  logic [3:0] fn_inputs;
  assign fn_inputs = {fn_mode, fn_highz, fn_update, fn_preset_n};
  vc_pad_fn_checker #(
      .INPUTS      (4),
      .INPUT_NAMES ("mode,highz,update,preset_n"),
      .PRESET_PAIR (1'b1),
      .PRESET_VALUE(1'b0),
      .PROBE       (1'b1)
  ) u_fn_probe (
      .fn_inputs(fn_inputs)
  );

  function automatic void fail(input string reason);
    $display("FAIL %s.%s: %s at %0.1f ns", TB_NAME, test_name, reason, $realtime);
    $fatal(1);
  endfunction

  function automatic decoded_instr_t decoded(input instr_e instr, input pin_class_e pin_class);
    decoded_instr_t value;
    value.instr = instr;
    value.dr_sel = DR_BYPASS;
    value.pin_class = pin_class;
    value.ext_index = '0;
    return value;
  endfunction

  // The persistence table and the preset request of the specification, with the fault switches.
  function automatic bit ir_exit_or_pause(input tap_state_e value);
    return value == TAP_EXIT1_IR || value == TAP_PAUSE_IR || value == TAP_EXIT2_IR;
  endfunction

  always @(negedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      {persist, mode, mode_in} <= 3'b000;
      preset_req <= 1'b1;
      preset_due <= 1'b0;
      ctrl_reset_n <= 1'b1;
    end else begin
      logic new_persist;
      new_persist = persist;
      if (state == TAP_UPDATE_IR) begin
        if (next.instr == INSTR_CLAMP_HOLD) new_persist = 1'b1;
        if (next.instr == INSTR_CLAMP_RELEASE) new_persist = 1'b0;
        if (fault_persist_by_bypass && next.instr == INSTR_BYPASS) new_persist = 1'b1;
        case (next.pin_class)
          PIN_BSR: begin
            {mode, mode_in} <= {1'b1, iso};
            if (mode) highz <= 1'b0;
          end
          PIN_HIGHZ: begin
            {mode, mode_in} <= {1'b1, iso};
            if (mode) highz <= 1'b1;
          end
          default: if (!new_persist && !fault_system_keeps_mode) {mode, mode_in} <= 2'b00;
        endcase
      end else if (!mode || fault_highz_with_mode) begin
        highz <= ir_exit_or_pause(state) && next.pin_class == PIN_HIGHZ;
      end
      if (state == TAP_TEST_LOGIC_RESET && (!persist || fault_hold_lost_in_tlr)) begin
        {mode, mode_in} <= 2'b00;
      end
      persist <= new_persist;
      preset_req <= state == TAP_TEST_LOGIC_RESET && !persist;
      preset_due <= preset_req;
      ctrl_reset_n <= fault_reset_not_gated || !preset_due;
    end
  end

  // One TCK period: the state moves at the rising edge, as the TAP's does.
  task automatic step(input tap_state_e next_state);
    #(QUARTER);
    tck = 1'b1;
    state <= next_state;
    #(2 * QUARTER);
    tck = 1'b0;
    #(QUARTER);
    cycles++;
    if (cycles > WATCHDOG) fail($sformatf("watchdog: %0d TCK cycles exceeded", WATCHDOG));
  endtask

  task automatic load(input instr_e instr, input pin_class_e pin_class);
    next = decoded(instr, pin_class);
    step(TAP_EXIT1_IR);
    step(TAP_UPDATE_IR);
    next = decoded(INSTR_IDCODE, PIN_SYSTEM);
    step(TAP_RUN_TEST_IDLE);
  endtask

  task automatic reset();
    tck_rst_n = 1'b0;
    #(QUARTER);
    tck_rst_n = 1'b1;
    #(QUARTER);
    step(TAP_TEST_LOGIC_RESET);
    step(TAP_RUN_TEST_IDLE);
  endtask

  // Fails unless each checker counted violations since the given counts exactly when wanted.
  task automatic expect_count(input string what, input longint unsigned tpc_before,
                              input longint unsigned bsr_before, input bit want_tpc,
                              input bit want_bsr);
    bit tpc_caught;
    bit bsr_caught;
    tpc_caught = u_tpc_probe.violations > tpc_before;
    bsr_caught = u_bsr_probe.violations > bsr_before;
    if (tpc_caught != want_tpc || bsr_caught != want_bsr)
      fail($sformatf(
           "%s: vc_tpc_checker caught %0d, vc_bsr_checker caught %0d (wanted %b %b)",
           what,
           u_tpc_probe.violations - tpc_before,
           u_bsr_probe.violations - bsr_before,
           want_tpc,
           want_bsr
           ));
    $display("%s.%s: %s: vc_tpc_checker %0d, vc_bsr_checker %0d violations, as expected", TB_NAME,
             test_name, what, u_tpc_probe.violations - tpc_before,
             u_bsr_probe.violations - bsr_before);
  endtask

  // Pads of a BSR Update-DR, moved at the falling edge (in the same time step, as a flop would).
  task automatic update_dr_with_pads(input logic [NUM_PINS-1:0] new_out);
    #(QUARTER);
    tck = 1'b1;
    state <= TAP_UPDATE_DR;
    #(2 * QUARTER);
    tck = 1'b0;
    pad_out <= new_out;
    #(QUARTER);
    step(TAP_RUN_TEST_IDLE);
  endtask

  task automatic t_tpc_rules();
    longint unsigned tpc_before;
    longint unsigned bsr_before;
    next = decoded(INSTR_IDCODE, PIN_SYSTEM);
    // Legal: hold, Test-Logic-Reset passes, release, Test-Logic-Reset with persistence off.
    reset();
    tpc_before = u_tpc_probe.violations;
    bsr_before = u_bsr_probe.violations;
    load(INSTR_CLAMP_HOLD, PIN_BSR);
    repeat (3) step(TAP_TEST_LOGIC_RESET);
    step(TAP_RUN_TEST_IDLE);
    load(INSTR_HIGHZ, PIN_HIGHZ);
    load(INSTR_BYPASS, PIN_SYSTEM);
    repeat (2) step(TAP_TEST_LOGIC_RESET);
    step(TAP_RUN_TEST_IDLE);
    load(INSTR_CLAMP_RELEASE, PIN_BSR);
    repeat (2) step(TAP_TEST_LOGIC_RESET);
    step(TAP_RUN_TEST_IDLE);
    expect_count("legal persistence session", tpc_before, bsr_before, 1'b0, 1'b0);
    // Hold lost in Test-Logic-Reset.
    tpc_before = u_tpc_probe.violations;
    load(INSTR_CLAMP_HOLD, PIN_BSR);
    fault_hold_lost_in_tlr = 1'b1;
    repeat (2) step(TAP_TEST_LOGIC_RESET);
    fault_hold_lost_in_tlr = 1'b0;
    expect_count("hold lost in Test-Logic-Reset", tpc_before, u_bsr_probe.violations, 1'b1, 1'b0);
    reset();
    // Persistence set by a BYPASS.
    tpc_before = u_tpc_probe.violations;
    fault_persist_by_bypass = 1'b1;
    load(INSTR_BYPASS, PIN_SYSTEM);
    fault_persist_by_bypass = 1'b0;
    expect_count("persistence set by BYPASS", tpc_before, u_bsr_probe.violations, 1'b1, 1'b0);
    reset();
    // Reset* not gated: stays high in Test-Logic-Reset with persistence off.
    tpc_before = u_tpc_probe.violations;
    fault_reset_not_gated = 1'b1;
    step(TAP_TEST_LOGIC_RESET);
    step(TAP_TEST_LOGIC_RESET);
    step(TAP_RUN_TEST_IDLE);
    step(TAP_RUN_TEST_IDLE);
    fault_reset_not_gated = 1'b0;
    step(TAP_RUN_TEST_IDLE);
    step(TAP_RUN_TEST_IDLE);
    expect_count("gated Reset* not asserted", tpc_before, u_bsr_probe.violations, 1'b1, 1'b0);
    reset();
    // A system instruction with persistence off keeps the pins.
    load(INSTR_EXTEST, PIN_BSR);
    tpc_before = u_tpc_probe.violations;
    fault_system_keeps_mode = 1'b1;
    load(INSTR_IDCODE, PIN_SYSTEM);
    fault_system_keeps_mode = 1'b0;
    expect_count("system instruction kept the pins", tpc_before, u_bsr_probe.violations, 1'b1,
                 1'b0);
    reset();
    // Mode moved at a rising edge, and between edges.
    load(INSTR_EXTEST, PIN_BSR);
    tpc_before = u_tpc_probe.violations;
    #(QUARTER);
    tck = 1'b1;
    state <= TAP_RUN_TEST_IDLE;
    mode  <= 1'b0;
    #(2 * QUARTER);
    tck = 1'b0;
    #(QUARTER);
    step(TAP_RUN_TEST_IDLE);
    expect_count("mode moved at a rising edge", tpc_before, u_bsr_probe.violations, 1'b1, 1'b0);
    reset();
    load(INSTR_EXTEST, PIN_BSR);
    tpc_before = u_tpc_probe.violations;
    #(QUARTER);
    highz = 1'b1;
    #(QUARTER);
    highz = 1'b0;
    step(TAP_RUN_TEST_IDLE);
    expect_count("highz pulsed between edges", tpc_before, u_bsr_probe.violations, 1'b1, 1'b0);
    reset();
    // HighZ cleared under Mode outside Update-IR.
    load(INSTR_HIGHZ, PIN_HIGHZ);
    tpc_before = u_tpc_probe.violations;
    fault_highz_with_mode = 1'b1;
    step(TAP_RUN_TEST_IDLE);
    fault_highz_with_mode = 1'b0;
    step(TAP_RUN_TEST_IDLE);
    expect_count("highz moved under mode", tpc_before, u_bsr_probe.violations, 1'b1, 1'b0);
    reset();
  endtask

  // The sequencing-rule checker: one input per time step is quiet, the preset landing on its
  // flop is one event, its release alone is none; every pair in one step is caught once.
  task automatic fn_step(input logic [3:0] new_inputs);
    #(QUARTER);
    {fn_mode, fn_highz, fn_update, fn_preset_n} = new_inputs;
    #0;
    #(QUARTER);
  endtask

  task automatic expect_fn(input string what, input longint unsigned count_before,
                           input longint unsigned wanted);
    if (u_fn_probe.violations - count_before != wanted)
      fail($sformatf(
           "%s: vc_pad_fn_checker caught %0d, wanted %0d",
           what,
           u_fn_probe.violations - count_before,
           wanted
           ));
    $display("%s.%s: %s: vc_pad_fn_checker %0d violations, as expected", TB_NAME, test_name, what,
             wanted);
  endtask

  task automatic t_fn_rules();
    longint unsigned count_before;
    // The other checkers see a few legal TCK edges meanwhile.
    reset();
    // Legal: the TLR sequence of the specification (Mode, HighZ, then the preset), TRST* with
    // the preset released as Mode falls, then one input per step in any order.
    fn_step(4'b1111);
    count_before = u_fn_probe.violations;
    fn_step(4'b0111);
    fn_step(4'b0011);
    fn_step(4'b0000);
    fn_step(4'b1000);
    fn_step(4'b0001);
    fn_step(4'b0011);
    fn_step(4'b0111);
    fn_step(4'b1111);
    fn_step(4'b1101);
    fn_step(4'b1100);
    fn_step(4'b1101);
    expect_fn("legal sequence", count_before, 0);
    count_before = u_fn_probe.violations;
    fn_step(4'b0001);  // mode and highz
    fn_step(4'b1011);  // mode and update
    fn_step(4'b1101);  // highz and update
    fn_step(4'b0100);  // mode and the preset asserted (update already at the preset value)
    fn_step(4'b0101);  // the release alone: no event
    fn_step(4'b0111);
    fn_step(4'b0100);  // the preset landing on its flop: one event
    fn_step(4'b0111);  // the release together with an update load
    expect_fn("two inputs in one step", count_before, 5);
  endtask

  task automatic t_bsr_rules();
    longint unsigned bsr_before;
    next = decoded(INSTR_IDCODE, PIN_SYSTEM);
    reset();
    load(INSTR_EXTEST, PIN_BSR);
    // Legal: pads move at BSR Update-DR and after a DRIVE of their group.
    bsr_before = u_bsr_probe.violations;
    dr_sel = DR_BSR;
    step(TAP_SELECT_DR_SCAN);
    step(TAP_CAPTURE_DR);
    step(TAP_SHIFT_DR);
    step(TAP_EXIT1_DR);
    update_dr_with_pads(8'hA5);
    drive_valid = 1'b1;
    drive_group = 1;
    #(QUARTER);
    tck = 1'b1;
    #(2 * QUARTER);
    tck = 1'b0;
    pad_out <= {4'h3, pad_out[3:0]};
    #(QUARTER);
    drive_valid = 1'b0;
    step(TAP_RUN_TEST_IDLE);
    expect_count("legal pin changes", u_tpc_probe.violations, bsr_before, 1'b0, 1'b0);
    // Pad moved at a falling edge in Shift-DR.
    bsr_before = u_bsr_probe.violations;
    step(TAP_SELECT_DR_SCAN);
    step(TAP_CAPTURE_DR);
    #(QUARTER);
    tck = 1'b1;
    state <= TAP_SHIFT_DR;
    #(2 * QUARTER);
    tck = 1'b0;
    pad_out <= ~pad_out;
    #(QUARTER);
    step(TAP_EXIT1_DR);
    step(TAP_UPDATE_DR);
    step(TAP_RUN_TEST_IDLE);
    expect_count("pad moved in Shift-DR", u_tpc_probe.violations, bsr_before, 1'b0, 1'b1);
    // Pad moved at an Update-DR with BYPASS selected.
    bsr_before = u_bsr_probe.violations;
    dr_sel = DR_BYPASS;
    step(TAP_SELECT_DR_SCAN);
    step(TAP_CAPTURE_DR);
    step(TAP_EXIT1_DR);
    update_dr_with_pads(~pad_out);
    expect_count("pad moved at a BYPASS Update-DR", u_tpc_probe.violations, bsr_before, 1'b0, 1'b1);
    // A DRIVE of group 0 moved a pin of group 1.
    bsr_before  = u_bsr_probe.violations;
    drive_valid = 1'b1;
    drive_group = 0;
    #(QUARTER);
    tck = 1'b1;
    #(2 * QUARTER);
    tck = 1'b0;
    pad_out[NUM_PINS-1] <= !pad_out[NUM_PINS-1];
    #(QUARTER);
    drive_valid = 1'b0;
    step(TAP_RUN_TEST_IDLE);
    expect_count("DRIVE moved another group", u_tpc_probe.violations, bsr_before, 1'b0, 1'b1);
    // Pad moved between edges.
    bsr_before = u_bsr_probe.violations;
    #(QUARTER);
    pad_oe[0] = !pad_oe[0];
    step(TAP_RUN_TEST_IDLE);
    expect_count("pad moved between edges", u_tpc_probe.violations, bsr_before, 1'b0, 1'b1);
    // Isolated core input moved at a falling edge in Run-Test/Idle.
    iso = 1'b1;
    load(INSTR_CLAMP, PIN_BSR);
    bsr_before = u_bsr_probe.violations;
    #(QUARTER);
    tck = 1'b1;
    #(2 * QUARTER);
    tck = 1'b0;
    core_in <= ~core_in;
    #(QUARTER);
    step(TAP_RUN_TEST_IDLE);
    expect_count("isolated core input moved", u_tpc_probe.violations, bsr_before, 1'b0, 1'b1);
    // HIGHZ with a driver on.
    load(INSTR_HIGHZ, PIN_HIGHZ);
    pad_oe = 8'h01;
    bsr_before = u_bsr_probe.violations;
    step(TAP_RUN_TEST_IDLE);
    expect_count("driver on under HIGHZ", u_tpc_probe.violations, bsr_before, 1'b0, 1'b1);
    pad_oe = '0;
    reset();
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    next = decoded(INSTR_IDCODE, PIN_SYSTEM);
    #(QUARTER);
    case (test_name)
      "tpc_rules": t_tpc_rules();
      "bsr_rules": t_bsr_rules();
      "fn_rules": t_fn_rules();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    $display("PASS %s.%s", TB_NAME, test_name);
    $finish;
  end

endmodule

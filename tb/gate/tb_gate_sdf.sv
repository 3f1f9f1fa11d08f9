`timescale 1ns / 1ps
// Glitch test of the routed netlist with its SDF delays (make pnr): every pad_out and pad_oe bit is
// watched for a pulse shorter than half a TCK period through each pad-control transition, with
// update values set against the core values so that a runt from net skew would show.
// Plain tasks and no package, so that Icarus runs it with the cells' specify blocks.
module tb_gate_sdf;

  // ---------------------------------------------------------------------------------------------
  // Constants of the default configuration, typed in from the block specification
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NUM_PINS = 32;
  localparam int unsigned PINS_PER_CTRL = 8;
  localparam int unsigned NUM_GROUPS = 4;
  localparam int unsigned IR_LEN = 5;
  localparam logic [IR_LEN-1:0] OP_EXTEST = 5'b00000;
  localparam logic [IR_LEN-1:0] OP_SAMPLE_PRELOAD = 5'b00010;
  localparam logic [IR_LEN-1:0] OP_CLAMP = 5'b00011;
  localparam logic [IR_LEN-1:0] OP_HIGHZ = 5'b00100;
  localparam logic [IR_LEN-1:0] OP_BYPASS = 5'b11111;
  localparam int unsigned BSR_LEN = 2 * NUM_PINS + NUM_GROUPS;
  localparam int unsigned MAX_SCAN = 128;
  // ControlR update value after a preset (CTRL_PRESET default: drivers off).
  localparam logic [NUM_GROUPS-1:0] CTRL_PRESET_GROUPS = '0;

  // Core and update values: every group and most pins see each (core, update) pair, so that for
  // each transition some pad has old and new value equal with the other mux input opposite, the
  // case where a skew between two cell inputs shows as a runt. Groups: core_oe 1010 against the
  // ControlR update 0110 gives (0,0), (1,1), (0,1) and (1,0).
  localparam logic [NUM_PINS-1:0] PAD_IN_VALUE = 32'h5A3C_E781;
  localparam logic [NUM_PINS-1:0] CORE_OUT_VALUE = 32'hC3A5_0F96;
  localparam logic [NUM_GROUPS-1:0] CORE_OE_VALUE = 4'b1010;
  localparam logic [NUM_PINS-1:0] PRELOAD_OUT = 32'h9669_A55A;
  localparam logic [NUM_GROUPS-1:0] PRELOAD_CTRL = 4'b0110;
  localparam logic [NUM_PINS-1:0] PRELOAD_IN = 32'h0F0F_F0F0;

  // Clocks at the stated rates: TCK 25 MHz, sys_clk 50 MHz, sys_clk edges off the TCK edges.
  localparam real TCK_HALF_NS = 20.0;
  localparam real SYS_HALF_NS = 10.0;
  localparam real SYS_PHASE_NS = 5.0;
  // A runt is a pulse, between two changes of one pad bit, shorter than half a TCK period.
  localparam real RUNT_NS = TCK_HALF_NS;
  localparam real RESET_LOW_NS = 200.0;
  localparam real ASYNC_RESET_NS = 7.0;
  localparam int unsigned SYS_CYCLE_LIMIT = 40000;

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

  // The routed netlist's delays; a missing file name fails the run.
  string sdf_file;
  initial begin
    if (!$value$plusargs("SDF=%s", sdf_file)) begin
      $display("FAIL tb_gate_sdf: no +SDF=<file> given");
      $fatal(1);
    end
    $sdf_annotate(sdf_file, dut);
  end

  // ---------------------------------------------------------------------------------------------
  // Bookkeeping, failure and the cycle watchdog (sys_clk never stops)
  // ---------------------------------------------------------------------------------------------
  int unsigned sys_cycles;
  int unsigned failures;

  task automatic fail(input string reason);
    $display("FAIL tb_gate_sdf: %s", reason);
    $fatal(1);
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
  // Runt monitor: every change of every pad_out and pad_oe bit (to or from X included) is timed
  // against the previous change of that bit; an interval below RUNT_NS is a runt. Changes are
  // counted per transition so that each transition is seen to move the pads it should.
  // ---------------------------------------------------------------------------------------------
  bit          watching;
  string       transition_name;
  int unsigned runts;
  int unsigned transition_runts;
  int unsigned transition_changes;
  realtime     last_out_change    [NUM_PINS];
  realtime     last_oe_change     [NUM_PINS];
  // Delay from the falling TCK edge in Update-IR to the first pad change it causes.
  realtime     update_ir_fall;
  realtime     first_pad_delay;
  bit          delay_pending;

  task automatic note_change(input string net, input int unsigned bit_index, input logic value,
                             inout realtime last_change);
    if (watching) begin
      transition_changes = transition_changes + 1;
      if (($realtime - last_change) < RUNT_NS) begin
        runts = runts + 1;
        transition_runts = transition_runts + 1;
        $display("RUNT %s: %s[%0d] pulse of %0.3f ns, now %b at %0.3f ns", transition_name, net,
                 bit_index, $realtime - last_change, value, $realtime);
      end
      if (delay_pending) begin
        first_pad_delay = $realtime - update_ir_fall;
        delay_pending   = 1'b0;
      end
    end
    last_change = $realtime;
  endtask

  for (genvar pin = 0; pin < NUM_PINS; pin++) begin : g_watch
    always @(pad_out[pin]) note_change("pad_out", pin, pad_out[pin], last_out_change[pin]);
    always @(pad_oe[pin]) note_change("pad_oe", pin, pad_oe[pin], last_oe_change[pin]);
  end

  task automatic begin_transition(input string name);
    transition_name = name;
    transition_runts = 0;
    transition_changes = 0;
  endtask

  // Each transition must move some pad (or the setup did not do what it should) and show no runt.
  task automatic end_transition(input int unsigned min_changes);
    // Let the last delayed changes arrive before the count is read.
    #(2 * TCK_HALF_NS);
    $display("TRANSITION %s: %0d pad changes, %0d runts", transition_name, transition_changes,
             transition_runts);
    if (transition_changes < min_changes) begin
      fail($sformatf(
           "%s: %0d pad changes, expected at least %0d",
           transition_name,
           transition_changes,
           min_changes
           ));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // JTAG driver. TMS and TDI change 1 ns after the falling edge.
  // ---------------------------------------------------------------------------------------------
  bit in_update_ir;

  task automatic tick(input logic tms_value, input logic tdi_value);
    #1;
    tms = tms_value;
    tdi = tdi_value;
    #(TCK_HALF_NS - 1);
    tck = 1'b1;
    #(TCK_HALF_NS);
    tck = 1'b0;
    if (in_update_ir) begin
      update_ir_fall = $realtime;
      delay_pending  = 1'b1;
      in_update_ir   = 1'b0;
    end
  endtask

  task automatic step(input logic tms_value);
    tick(tms_value, 1'b0);
  endtask

  // From Run-Test/Idle: shift an IR or DR value (bit 0 first), Update, back to Run-Test/Idle.
  task automatic scan(input bit is_ir, input logic [MAX_SCAN-1:0] value, input int unsigned len);
    step(1'b1);
    if (is_ir) step(1'b1);
    step(1'b0);
    step(1'b0);
    for (int unsigned bit_index = 0; bit_index < len; bit_index++) begin
      tick(bit_index == len - 1, value[bit_index]);
    end
    in_update_ir = is_ir;
    step(1'b1);
    step(1'b0);
  endtask

  task automatic load_ir(input logic [IR_LEN-1:0] opcode);
    scan(1'b1, MAX_SCAN'(opcode), IR_LEN);
  endtask

  task automatic tlr_from_idle();
    // Run-Test/Idle, Select-DR, Select-IR, Test-Logic-Reset, then two falling edges there and one
    // in Run-Test/Idle, so the ControlR preset pipeline runs to its end.
    repeat (5) step(1'b1);
    step(1'b0);
    step(1'b0);
  endtask

  // SAMPLE/PRELOAD of the update stage, pins on system logic (persistence off).
  task automatic preload();
    load_ir(OP_SAMPLE_PRELOAD);
    scan(1'b0, MAX_SCAN'({PRELOAD_CTRL, PRELOAD_OUT, PRELOAD_IN}), BSR_LEN);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Expected pins
  // ---------------------------------------------------------------------------------------------
  function automatic logic [NUM_PINS-1:0] group_to_pins(input logic [NUM_GROUPS-1:0] per_group);
    logic [NUM_PINS-1:0] per_pin;
    for (int unsigned pin = 0; pin < NUM_PINS; pin++) begin
      per_pin[pin] = per_group[pin/PINS_PER_CTRL];
    end
    return per_pin;
  endfunction

  task automatic check_pins(input string where, input logic [NUM_PINS-1:0] expected_out,
                            input logic [NUM_PINS-1:0] expected_oe);
    if (pad_out !== expected_out) begin
      fail($sformatf("%s: pad_out %h, expected %h", where, pad_out, expected_out));
    end
    if (pad_oe !== expected_oe) begin
      fail($sformatf("%s: pad_oe %h, expected %h", where, pad_oe, expected_oe));
    end
  endtask

  task automatic check_system(input string where);
    check_pins(where, CORE_OUT_VALUE, group_to_pins(CORE_OE_VALUE));
  endtask

  task automatic check_bsr_driven(input string where, input logic [NUM_GROUPS-1:0] ctrl);
    check_pins(where, PRELOAD_OUT, group_to_pins(ctrl));
  endtask

  task automatic check_drivers_off(input string where);
    check_pins(where, PRELOAD_OUT, '0);
  endtask

  // Pads that differ between system logic and the preloaded BSR values: the changes a transition
  // between the two must show at least.
  function automatic int unsigned pads_differing(
      input logic [NUM_PINS-1:0] out_a, input logic [NUM_PINS-1:0] oe_a,
      input logic [NUM_PINS-1:0] out_b, input logic [NUM_PINS-1:0] oe_b);
    int unsigned count;
    count = 0;
    for (int unsigned pin = 0; pin < NUM_PINS; pin++) begin
      count = count + (out_a[pin] != out_b[pin]) + (oe_a[pin] != oe_b[pin]);
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // The transitions
  // ---------------------------------------------------------------------------------------------
  logic        [NUM_PINS-1:0] system_oe;
  logic        [NUM_PINS-1:0] bsr_oe;
  int unsigned                to_bsr;
  int unsigned                to_off;
  int unsigned                off_to_system;

  // POR with TRST* low and TCK stopped, TMS high; released into Test-Logic-Reset.
  task automatic power_up();
    tck = 1'b0;
    tms = 1'b1;
    tdi = 1'b0;
    trst_n = 1'b0;
    por_n = 1'b0;
    pad_in = PAD_IN_VALUE;
    core_out = CORE_OUT_VALUE;
    core_oe = CORE_OE_VALUE;
    ext_tdo = 1'b0;
    #(RESET_LOW_NS);
    trst_n = 1'b1;
    por_n  = 1'b1;
    #(RESET_LOW_NS);
    repeat (5) step(1'b1);
    step(1'b0);
    check_system("after power-up");
  endtask

  // From Run-Test/Idle with the pins on system logic: a POR or TRST* pulse while EXTEST drives
  // the preloaded values, TAP then taken back to Run-Test/Idle.
  task automatic async_reset_from_extest(input bit use_por);
    preload();
    load_ir(OP_EXTEST);
    check_bsr_driven("EXTEST before reset", PRELOAD_CTRL);
    begin_transition(use_por ? "por" : "trst");
    #(TCK_HALF_NS / 2);
    if (use_por) por_n = 1'b0;
    else trst_n = 1'b0;
    #(ASYNC_RESET_NS);
    if (use_por) por_n = 1'b1;
    else trst_n = 1'b1;
    #(RESET_LOW_NS);
    step(1'b1);
    step(1'b1);
    step(1'b0);
    check_system(use_por ? "after POR" : "after TRST*");
    end_transition(to_bsr);
  endtask

  initial begin
    runts = 0;
    watching = 1'b0;
    in_update_ir = 1'b0;
    delay_pending = 1'b0;
    first_pad_delay = 0.0;
    transition_name = "power-up";
    power_up();
    system_oe = group_to_pins(CORE_OE_VALUE);
    bsr_oe = group_to_pins(PRELOAD_CTRL);
    to_bsr = pads_differing(CORE_OUT_VALUE, system_oe, PRELOAD_OUT, bsr_oe);
    to_off = pads_differing(CORE_OUT_VALUE, system_oe, PRELOAD_OUT, '0);
    off_to_system = pads_differing(PRELOAD_OUT, '0, CORE_OUT_VALUE, system_oe);

    // Entering EXTEST from system logic (Mode rises).
    preload();
    check_system("after SAMPLE/PRELOAD");
    watching = 1'b1;
    begin_transition("enter_extest");
    load_ir(OP_EXTEST);
    end_transition(to_bsr);
    check_bsr_driven("EXTEST", PRELOAD_CTRL);
    if (first_pad_delay <= 0.0) fail("no delay from the Update-IR fall to the pads: no SDF?");
    $display("INFO tb_gate_sdf: Update-IR fall to first pad change %0.3f ns", first_pad_delay);

    // Leaving HIGHZ for system logic, persistence off (HighZ reached from EXTEST).
    begin_transition("extest_to_highz");
    load_ir(OP_HIGHZ);
    end_transition(1);
    check_drivers_off("HIGHZ from EXTEST");
    begin_transition("leave_highz");
    load_ir(OP_BYPASS);
    end_transition(off_to_system);
    check_system("BYPASS after HIGHZ");

    // Entering HIGHZ from system logic.
    begin_transition("enter_highz");
    load_ir(OP_HIGHZ);
    end_transition(to_off);
    check_drivers_off("HIGHZ from system logic");

    // Test-Logic-Reset from HIGHZ, persistence off: Mode falls, then the ControlR preset.
    begin_transition("tlr_from_highz");
    tlr_from_idle();
    end_transition(off_to_system);
    check_system("after Test-Logic-Reset from HIGHZ");

    // Test-Logic-Reset from CLAMP with the ControlR update values preloaded: the preset clears
    // update values that drive some pads before Mode falls.
    preload();
    load_ir(OP_CLAMP);
    check_bsr_driven("CLAMP", PRELOAD_CTRL);
    begin_transition("tlr_from_clamp");
    tlr_from_idle();
    end_transition(to_bsr);
    check_system("after Test-Logic-Reset from CLAMP");
    // The preset reached the ControlR update flops: EXTEST now drives CTRL_PRESET.
    load_ir(OP_EXTEST);
    check_pins("EXTEST after the preset", PRELOAD_OUT, group_to_pins(CTRL_PRESET_GROUPS));
    load_ir(OP_BYPASS);
    check_system("BYPASS after the preset check");

    async_reset_from_extest(1'b0);
    async_reset_from_extest(1'b1);

    $display("TARGET pnr_sdf_runts count=%0d limit=0", runts);
    if (runts != 0) fail($sformatf("%0d runt pulses on pad_out/pad_oe", runts));
    $display("PASS tb_gate_sdf.glitch");
    $finish;
  end

endmodule

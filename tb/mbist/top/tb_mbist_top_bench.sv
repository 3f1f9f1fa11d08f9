`timescale 1ns / 1ps
// Integration bench: vestige_clamp with vc_mbist on its extension port, driven through the real
// TAP. RUNBIST from reset with the measured access count, run time and Run-Test/Idle time, the
// pins in RUNBIST's class throughout, the result at Capture-DR, aborts by TRST* and by
// Test-Logic-Reset, RUNBIST under persistence, and the core's power-on self-test.
module tb_mbist_top_bench
  import vc_pkg::*;
  import vc_mbist_ref_pkg::*;
#(
    parameter string       TB_NAME       = "tb_mbist_top",
    parameter logic  [1:0] RUNBIST_CLASS = PIN_HIGHZ
);

  localparam int unsigned WORDS = 1024;
  localparam int unsigned WIDTH = 32;
  localparam longint unsigned WATCHDOG = 400000;
  localparam int unsigned LONG_SCAN = 512;
  // The specification's figures for the default test at TCK 25 MHz and sys_clk 50 MHz.
  localparam longint unsigned SPEC_ACCESSES = 68608;
  localparam longint unsigned SPEC_DONE_CYCLES = 68616;
  localparam longint unsigned SPEC_RTI_TCK = 34318;

  vc_mbist_top_harness #(.RUNBIST_CLASS(RUNBIST_CLASS)) h ();

  string         test_name;
  bit            start_toggle = 1'b0;

  // sys_clk edges from acceptance (RUNNING set in the sys_clk status word) to bist_done.
  longint signed accept_edge = -1;
  longint signed done_edge = -1;
  bit            timing_armed = 1'b0;
  logic          running_seen;
  logic          done_seen;
  always @(posedge h.sys_clk) begin
    if (timing_armed) begin
      if (accept_edge < 0 && running_seen === 1'b0 && h.u_mbist.u_ctrl.status.running === 1'b1)
        accept_edge = longint'(h.sys_cycles) - 1;
      if (done_edge < 0 && done_seen === 1'b0 && h.bist_done === 1'b1)
        done_edge = longint'(h.sys_cycles) - 1;
    end
    running_seen = h.u_mbist.u_ctrl.status.running;
    done_seen = h.bist_done;
  end

  function automatic void arm_timing();
    accept_edge = -1;
    done_edge = -1;
    timing_armed = 1'b1;
  endfunction

  function automatic longint unsigned bist_accesses();
    return h.u_mbist.u_sram.u_model.bist_reads + h.u_mbist.u_sram.u_model.bist_writes;
  endfunction

  task automatic fresh_memory();
    h.u_mbist.u_sram.u_model.clear_faults();
    h.u_ref.u_mem.clear_faults();
    h.u_mbist.u_sram.u_model.randomize_content();
    for (int unsigned word = 0; word < WORDS; word++)
      h.u_ref.u_mem.poke(word, h.u_mbist.u_sram.u_model.peek(word));
  endtask

  // Run-Test/Idle ticks from the start edge until the TCK-side result shows DONE.
  task automatic idle_until_done(input int unsigned max_tck, output int unsigned ticks);
    ticks = 0;
    do begin
      h.bfm.tick(1'b0, 1'b0);
      ticks++;
      if (ticks > max_tck) h.fail($sformatf("RUNBIST not done in %0d TCK", max_tck));
    end while (h.u_mbist.u_runbist.result_q[0] !== 1'b1);
  endtask

  task automatic expect_status(input logic [STATUS_BITS-1:0] seen,
                               input logic [STATUS_BITS-1:0] want, input string what);
    h.check(seen == want, $sformatf(
            "%s: %s, expected %s", what, status_text(seen), status_text(want)));
  endtask

  // A whole RUNBIST run of the given setup from Run-Test/Idle: result at Capture-DR and the
  // MBIST_SETUP diagnosis against the reference; returns the measured figures.
  task automatic runbist(input setup_t setup, output longint unsigned accesses,
                         output longint signed cycles, output int unsigned rti);
    diag_t diag;
    logic [STATUS_BITS-1:0] want;
    logic [STATUS_BITS-1:0] seen;
    logic [LONG_SCAN-1:0] captured;
    longint unsigned accesses_before;
    // CLAMP pins hold the boundary register's update stage: give it the safe vector (a
    // Test-Logic-Reset without the hold presets the ControlR cells to drivers off).
    if (RUNBIST_CLASS == PIN_BSR) h.preload(h.safe_vector());
    h.write_setup(setup);
    fresh_memory();
    h.u_ref.execute(setup, diag);
    start_toggle = ~start_toggle;
    want = pack_status(final_status(setup, WIDTH, diag, 1'b1, start_toggle));
    accesses_before = bist_accesses();
    arm_timing();
    h.pins_armed = 1'b1;
    h.load_ir(h.OP_RUNBIST);
    idle_until_done(int'(rti_tck_needed(
                    access_count(setup, WORDS, WIDTH) + pause_cycles(setup, WIDTH), 20.0, 40.0
                    )) + 100, rti);
    h.read_result(seen);
    expect_status(seen, want, "RUNBIST result at Capture-DR");
    accesses = bist_accesses() - accesses_before;
    cycles   = done_edge - accept_edge;
    h.check(accept_edge >= 0 && done_edge > accept_edge, "run edges not seen");
    h.check(accesses == access_count(setup, WORDS, WIDTH), $sformatf(
            "%0d accesses, the formula gives %0d", accesses, access_count(setup, WORDS, WIDTH)));
    h.check(cycles == longint'(done_cycle(setup, WORDS, WIDTH)), $sformatf(
            "done %0d sys_clk cycles after acceptance, the formula gives %0d",
            cycles,
            done_cycle(
                setup, WORDS, WIDTH
            )
            ));
    h.pins_armed = 1'b0;
    h.load_ir(h.OP_SETUP);
    h.scan_setup(pack_setup(setup), captured);
    expect_status(captured[SETUP_BITS+:STATUS_BITS], want, "MBIST_SETUP status");
    h.check(captured[SETUP_BITS+STATUS_BITS+2*WIDTH+:WIDTH] == WIDTH'(diag.fail_map),
            "MBIST_SETUP fail map");
    timing_armed = 1'b0;
  endtask

  function automatic setup_t short_setup();
    setup_t setup = default_setup(WIDTH);
    setup.algorithm   = ALG_MATS_PLUS;
    setup.bg_enable   = 8'b1;
    setup.wmask_check = 1'b0;
    return setup;
  endfunction

  // RUNBIST of the default test straight from reset (the setup's reset value), with the targets.
  task automatic test_runbist_default();
    longint unsigned accesses;
    longint signed cycles;
    int unsigned rti;
    diag_t diag;
    logic [STATUS_BITS-1:0] want;
    logic [STATUS_BITS-1:0] seen;
    setup_t setup = default_setup(WIDTH);
    longint unsigned accesses_before;
    if (RUNBIST_CLASS == PIN_BSR) h.preload(h.safe_vector());
    fresh_memory();
    h.u_ref.execute(setup, diag);
    start_toggle = 1'b1;
    want = pack_status(final_status(setup, WIDTH, diag, 1'b1, start_toggle));
    arm_timing();
    h.pins_armed = 1'b1;
    accesses_before = bist_accesses();
    h.load_ir(h.OP_RUNBIST);
    idle_until_done(SPEC_RTI_TCK + 1000, rti);
    h.read_result(seen);
    expect_status(seen, want, "default RUNBIST from reset");
    accesses = bist_accesses() - accesses_before;
    cycles   = done_edge - accept_edge;
    $display("TARGET mbist_access_count accesses=%0d limit=%0d", accesses, SPEC_ACCESSES);
    $display("TARGET mbist_run_cycles sys_clk_cycles=%0d limit=%0d", cycles, SPEC_DONE_CYCLES);
    $display("TARGET mbist_rti_tck tck=%0d limit=%0d", rti, SPEC_RTI_TCK);
    h.check(accesses == SPEC_ACCESSES, $sformatf(
            "%0d SRAM accesses, the specification gives %0d", accesses, SPEC_ACCESSES));
    h.check(cycles == longint'(SPEC_DONE_CYCLES), $sformatf(
            "done %0d sys_clk cycles after acceptance, the specification gives %0d",
            cycles,
            SPEC_DONE_CYCLES
            ));
    h.check(rti <= SPEC_RTI_TCK, $sformatf(
            "%0d Run-Test/Idle TCK needed, the specification gives %0d", rti, SPEC_RTI_TCK));
    h.check(rti_tck_needed(access_count(setup, WORDS, WIDTH), 20.0, 40.0, 1'b0) == SPEC_RTI_TCK,
            "reference formula disagrees with the specification's figure");
    h.pins_armed = 1'b0;
    h.load_ir(h.OP_BYPASS);
    repeat (4) @(posedge h.sys_clk);
    h.check(h.pad_out === h.core_out, "pins not back on system logic after RUNBIST");
  endtask

  typedef enum int {
    BY_TRST,
    BY_TLR
  } abort_e;

  task automatic test_abort(input abort_e cause);
    setup_t setup = short_setup();
    logic [STATUS_BITS-1:0] seen;
    status_t want = '{default: 0};
    int unsigned waited = 0;
    longint unsigned accesses;
    longint signed cycles;
    int unsigned rti;
    if (RUNBIST_CLASS == PIN_BSR) h.preload(h.safe_vector());
    h.write_setup(setup);
    fresh_memory();
    start_toggle = ~start_toggle;
    h.pins_armed = 1'b1;
    h.load_ir(h.OP_RUNBIST);
    h.bfm.run_idle($urandom_range(20, 2000));
    h.check(h.bist_active === 1'b1, "run not active before the abort");
    h.pins_armed = 1'b0;
    if (cause == BY_TRST) h.bfm.trst_pulse();
    h.bfm.reset_tms();
    while (h.bist_active !== 1'b0) begin
      @(posedge h.sys_clk);
      if (++waited > 40) h.fail("SRAM not released after the abort");
    end
    repeat (4) @(posedge h.sys_clk);
    h.check(h.pad_out === h.core_out, "pins not back on system logic after the abort");
    want.done = (cause == BY_TLR);
    want.aborted = 1'b1;
    if (cause == BY_TLR) begin
      want.source = 1'b1;
      want.tag = start_toggle;
      want.algorithm = setup.algorithm;
    end
    // Reloading RUNBIST to read the result puts the pins back in its class: with CLAMP pins the
    // update stage must be safe again (the reset preset the ControlR cells to drivers off).
    if (RUNBIST_CLASS == PIN_BSR) h.preload(h.safe_vector());
    h.load_ir(h.OP_RUNBIST, TAP_SELECT_DR_SCAN);
    h.read_result(seen, TAP_SELECT_DR_SCAN);
    expect_status(seen, pack_status(want), "RUNBIST result after the abort");
    h.bfm.reset_tms();
    // The next run passes.
    runbist(setup, accesses, cycles, rti);
  endtask

  // CLAMP_HOLD first: RUNBIST still puts the pins in its class; the run passes; with the hold
  // on a Test-Logic-Reset keeps them there until CLAMP_RELEASE and a system instruction.
  task automatic test_persist();
    setup_t setup = short_setup();
    longint unsigned accesses;
    longint signed cycles;
    int unsigned rti;
    h.preload(h.safe_vector());
    h.load_ir(h.OP_CLAMP_HOLD);
    repeat (4) @(posedge h.sys_clk);
    h.check(h.sys_persist === 1'b1, "persistence not on after CLAMP_HOLD");
    runbist(setup, accesses, cycles, rti);
    // runbist left MBIST_SETUP current (a system-class instruction): with the hold on, the pins
    // kept RUNBIST's class.
    begin
      logic [h.NUM_PINS-1:0] oe_held = h.pad_oe;
      h.bfm.reset_tms();
      h.check(h.pad_oe === oe_held, "Test-Logic-Reset with the hold on moved the pins");
      if (RUNBIST_CLASS == PIN_HIGHZ) h.check(h.pad_oe === '0, "hold lost the HIGHZ class");
    end
    h.load_ir(h.OP_CLAMP_RELEASE);
    h.load_ir(h.OP_BYPASS);
    repeat (4) @(posedge h.sys_clk);
    h.check(h.sys_persist === 1'b0, "persistence still on after CLAMP_RELEASE");
    h.check(h.pad_out === h.core_out, "pins not back on system logic after the release");
  endtask

  // Power-on self-test from the core, TAP untouched: pins stay on system logic.
  task automatic test_post();
    setup_t setup = default_setup(WIDTH);
    diag_t diag;
    logic [LONG_SCAN-1:0] captured;
    int unsigned waited = 0;
    fresh_memory();
    h.u_ref.execute(setup, diag);
    arm_timing();
    @(posedge h.sys_clk);
    h.core_start <= 1'b1;
    repeat (4) @(posedge h.sys_clk);
    h.check(h.bist_active === 1'b1, "bist_active not set by core_start");
    while (done_edge < 0) begin
      @(posedge h.sys_clk);
      h.check(h.pad_out === h.core_out && h.pad_oe === '1, "pins left system logic during POST");
      if (++waited > SPEC_DONE_CYCLES + 100) h.fail("power-on self-test did not end");
    end
    @(posedge h.sys_clk);
    h.check(h.bist_done === 1'b1 && h.bist_pass === 1'b1, "POST did not pass");
    h.check(done_edge - accept_edge == longint'(SPEC_DONE_CYCLES), $sformatf(
            "POST done %0d cycles after acceptance, expected %0d",
            done_edge - accept_edge,
            SPEC_DONE_CYCLES
            ));
    h.core_start <= 1'b0;
    h.load_ir(h.OP_SETUP);
    h.scan_setup(pack_setup(setup), captured);
    expect_status(captured[SETUP_BITS+:STATUS_BITS], pack_status(
                  final_status(setup, WIDTH, diag, 1'b0, 1'b0)), "MBIST_SETUP status after POST");
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    h.begin_test(TB_NAME, test_name, WATCHDOG);
    case (test_name)
      "runbist":    test_runbist_default();
      "abort_trst": test_abort(BY_TRST);
      "abort_tlr":  test_abort(BY_TLR);
      "persist":    test_persist();
      "post":       test_post();
      default:      h.fail($sformatf("unknown test %s", test_name));
    endcase
    if (RUNBIST_CLASS == PIN_BSR) begin
      if (h.board.trip_count != 0) h.board.dump({TB_NAME, ".", test_name});
      h.check(h.board.trip_count == 0, "the regulator tripped under RUNBIST with CLAMP pins");
    end
    h.end_test();
    $finish;
  end

endmodule

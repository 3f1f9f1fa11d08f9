`timescale 1ns / 1ps
// TCK-side bench of vc_mbist through its flat ports: MBIST_SETUP update stage and readback, reset
// values, the RUNBIST result register through a run's life, arming and starting, aborts by
// instruction change, Test-Logic-Reset, TRST* and POR at random points, refused setups, a TAP
// start behind a core run and sys_clk stopped mid-run. Expected values from the reference model.
module tb_mbist_tck_bench
  import vc_pkg::*;
  import vc_mbist_ref_pkg::*;
#(
    parameter string       TB_NAME = "tb_mbist_tck",
    parameter int unsigned WORDS   = 64,
    parameter int unsigned WIDTH   = 32,
    parameter realtime     TCK_NS  = 40.0
);

  localparam int unsigned NBG = num_bg(WIDTH);
  localparam longint unsigned WATCHDOG = 4000000;
  localparam int unsigned LONG_SCAN = 512;
  localparam int unsigned SETUP_LEN = SETUP_BITS + STATUS_BITS + 3 * WIDTH;

  vc_mbist_harness #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) h ();

  string test_name;

  task automatic fresh_memory();
    h.clear_faults();
    h.u_dut.u_sram.u_model.randomize_content();
    h.copy_memory();
  endtask

  function automatic logic [SETUP_BITS-1:0] random_bits();
    logic [SETUP_BITS-1:0] bits;
    for (int unsigned chunk = 0; chunk < SETUP_BITS; chunk += 32)
    bits = {bits[SETUP_BITS-33:0], 32'($urandom())};
    return bits;
  endfunction

  function automatic logic [STATUS_BITS-1:0] aborted_result(input setup_t setup, input bit tag);
    status_t status = '{default: 0};
    status.done = 1'b1;
    status.aborted = 1'b1;
    status.algorithm = setup.algorithm;
    status.source = 1'b1;
    status.tag = tag;
    return pack_status(status);
  endfunction

  function automatic logic [STATUS_BITS-1:0] running_result(input setup_t setup, input bit tag);
    status_t status = '{default: 0};
    status.running = 1'b1;
    status.algorithm = setup.algorithm;
    status.source = 1'b1;
    status.tag = tag;
    return pack_status(status);
  endfunction

  function automatic logic [STATUS_BITS-1:0] reset_result();
    status_t status = '{default: 0};
    status.aborted = 1'b1;
    return pack_status(status);
  endfunction

  task automatic expect_result(input logic [STATUS_BITS-1:0] want, input string what,
                               input tap_state_e end_state = TAP_RUN_TEST_IDLE);
    logic [STATUS_BITS-1:0] captured;
    h.read_result(captured, end_state);
    h.check(captured == want, $sformatf(
            "%s: RUNBIST result %s, expected %s", what, status_text(captured), status_text(want)));
  endtask

  // The BIST has let the SRAM go: no BIST access, A_BIST_EN and bist_active low.
  task automatic expect_released(input int unsigned within_cycles, input string what);
    int unsigned waited = 0;
    while (h.bist_active !== 1'b0 || h.u_dut.u_sram.u_model.A_BIST_EN !== 1'b0) begin
      @(posedge h.sys_clk);
      if (++waited > within_cycles)
        h.fail($sformatf("%s: SRAM not released in %0d cycles", what, within_cycles));
    end
  endtask

  // Setup register: random writes read back, the read-only part ignores what is shifted in, the
  // reset values are the default RUNBIST test after POR and after TRST*, and Test-Logic-Reset
  // keeps the setup.
  task automatic test_setup_reg();
    logic [ LONG_SCAN-1:0] captured;
    logic [ LONG_SCAN-1:0] shifted;
    logic [SETUP_BITS-1:0] bits;
    logic [SETUP_BITS-1:0] defaults = pack_setup(default_setup(WIDTH));
    h.load_instr(h.OP_SETUP);
    h.scan_setup('0, captured);
    h.check(captured[SETUP_BITS-1:0] == defaults, $sformatf(
            "setup after POR %h, expected %h", captured[SETUP_BITS-1:0], defaults));
    for (int unsigned round = 0; round < 8; round++) begin
      bits = random_bits();
      shifted = {random_bits(), random_bits(), random_bits(), random_bits()};
      shifted[SETUP_BITS-1:0] = bits;
      h.scan_dr_long(shifted, SETUP_LEN, captured);
      h.scan_setup(bits, captured);
      h.check(captured[SETUP_BITS-1:0] == bits, $sformatf(
              "setup readback %h, expected %h", captured[SETUP_BITS-1:0], bits));
    end
    // Test-Logic-Reset keeps the setup.
    h.bfm.reset_tms();
    h.load_instr(h.OP_SETUP);
    h.scan_setup(bits, captured);
    h.check(captured[SETUP_BITS-1:0] == bits, "Test-Logic-Reset changed the setup");
    h.bfm.trst_pulse();
    h.bfm.reset_tms();
    h.load_instr(h.OP_SETUP);
    h.scan_setup('0, captured);
    h.check(captured[SETUP_BITS-1:0] == defaults, "setup after TRST* is not the default test");
    h.scan_setup(bits, captured);
    h.por_pulse();
    h.bfm.reset_tms();
    h.load_instr(h.OP_SETUP);
    h.scan_setup('0, captured);
    h.check(captured[SETUP_BITS-1:0] == defaults, "setup after POR is not the default test");
    // Length: bits shifted in come out after exactly SETUP_LEN captured bits.
    begin
      logic [LONG_SCAN-1:0] value = {random_bits(), random_bits(), random_bits(), random_bits()};
      h.scan_dr_long(value, SETUP_LEN + 16, captured);
      h.check(captured[SETUP_LEN+:16] == value[15:0], $sformatf(
              "MBIST_SETUP is not %0d bits long: %h came out for %h",
              SETUP_LEN,
              captured[SETUP_LEN+:16],
              value[15:0]
              ));
    end
  endtask

  // Result register: reset value, RUNNING during a run (read without leaving the test), the
  // final result, kept across a reload of RUNBIST read before Run-Test/Idle, and read-only.
  task automatic test_result();
    setup_t setup = default_setup(WIDTH);
    logic [STATUS_BITS-1:0] captured;
    h.load_instr_to(h.OP_RUNBIST, TAP_SELECT_DR_SCAN);
    expect_result(reset_result(), "after POR", TAP_SELECT_DR_SCAN);
    h.bfm.reset_tms();
    // A run, read while it runs: RUNNING, never PASS (a pause keeps it long enough).
    setup.algorithm = ALG_MARCH_SS;
    setup.pause = 4;
    h.write_setup(setup);
    fresh_memory();
    h.load_instr(h.OP_RUNBIST);
    h.bfm.run_idle(20);
    h.start_toggle = ~h.start_toggle;
    for (int unsigned poll = 0; poll < 5; poll++) begin
      expect_result(running_result(setup, h.start_toggle), "while running");
      h.bfm.run_idle($urandom_range(50, 200));
    end
    h.wait_result_done(100000);
    begin
      diag_t diag = '{default: 0, first_fail_index: -1};
      logic [STATUS_BITS-1:0] want = pack_status(
          final_status(setup, WIDTH, diag, 1'b1, h.start_toggle)
      );
      logic [255:0] unused;
      // Shifted-in ones change nothing: the register is read-only.
      h.bfm.shift_dr('1, STATUS_BITS, unused, TAP_SELECT_DR_SCAN);
      expect_result(want, "after the run", TAP_SELECT_DR_SCAN);
      h.bfm.reset_tms();
      // Reloaded without passing Run-Test/Idle: the result is kept.
      h.load_instr_to(h.OP_SETUP, TAP_SELECT_DR_SCAN);
      h.load_instr_to(h.OP_RUNBIST, TAP_SELECT_DR_SCAN);
      expect_result(want, "after a reload of RUNBIST", TAP_SELECT_DR_SCAN);
    end
    // The reload armed RUNBIST again: the next Run-Test/Idle edge starts a new run (the scan
    // ends through Update-DR: the BFM's shortest path from Select-DR-Scan passes
    // Test-Logic-Reset).
    h.read_result(captured);
    h.start_toggle = ~h.start_toggle;
    h.bfm.run_idle(20);
    expect_result(running_result(setup, h.start_toggle), "second run");
    h.wait_result_done(100000);
    h.read_result(captured);
    h.check(captured[1:0] == 2'b11, $sformatf("second run: %s", status_text(captured)));
    // Run-Test/Idle visits after the end start nothing.
    h.bfm.run_idle(200);
    h.read_result(captured);
    h.bfm.run_idle(200);
    h.read_result(captured);
    h.check(captured[3:0] == 4'b0011 && captured[54] == h.start_toggle, $sformatf(
            "a Run-Test/Idle visit after the run changed the result: %s", status_text(captured)));
    h.check(h.bist_active === 1'b0, "a Run-Test/Idle visit after the run restarted it");
  endtask

  // Aborts at a random point of a run, by each cause; then a clean run passes.
  typedef enum int {
    BY_UPDATE_IR,
    BY_TLR,
    BY_TRST,
    BY_POR
  } abort_e;

  task automatic abort_run(input abort_e cause);
    setup_t setup = default_setup(WIDTH);
    logic [STATUS_BITS-1:0] want;
    logic [STATUS_BITS-1:0] status_before;
    logic [LONG_SCAN-1:0] captured;
    int unsigned run_tck;
    setup.algorithm = $urandom_range(0, 2);
    // The abort lands anywhere from the start edge to shortly before the run would end.
    run_tck = int'(real'(done_cycle(setup, WORDS, WIDTH)) * h.sys_period / h.bfm.tck_period);
    h.load_instr(h.OP_SETUP);
    h.scan_setup(pack_setup(setup), captured);
    h.scan_setup(pack_setup(setup), captured);
    status_before = h.capture_status(captured);
    fresh_memory();
    h.expect_run(setup);
    h.load_instr(h.OP_RUNBIST);
    h.start_toggle = ~h.start_toggle;
    h.bfm.run_idle($urandom_range(1, run_tck - 20));
    case (cause)
      BY_UPDATE_IR: h.load_instr(h.OP_OTHER);
      BY_TLR:       h.bfm.reset_tms();
      BY_TRST: begin
        h.bfm.trst_pulse();
        h.bfm.reset_tms();
      end
      default: begin
        // POR resets A_BIST_EN and the BIST port enables on the same edge, so the macro's rule of
        // an idle edge around an A_BIST_EN change cannot hold at POR; one such report is allowed.
        longint unsigned errors = h.u_dut.u_sram.u_model.protocol_errors;
        h.u_dut.u_sram.u_model.report_protocol = 1'b0;
        h.por_pulse();
        repeat (4) @(posedge h.sys_clk);
        h.check(h.u_dut.u_sram.u_model.protocol_errors - errors <= 1, $sformatf(
                "%0d SRAM usage-rule errors at POR", h.u_dut.u_sram.u_model.protocol_errors - errors
                ));
        h.u_dut.u_sram.u_model.protocol_errors = errors;
        h.u_dut.u_sram.u_model.report_protocol = 1'b1;
        h.bfm.reset_tms();
      end
    endcase
    expect_released(40, "abort");
    repeat (8) @(posedge h.sys_clk);
    h.bfm.run_idle(8);
    h.mon_armed = 1'b0;
    h.load_instr_to(h.OP_RUNBIST, TAP_SELECT_DR_SCAN);
    want = (cause == BY_TRST || cause == BY_POR) ? reset_result() :
        aborted_result(setup, h.start_toggle);
    expect_result(want, "after the abort", TAP_SELECT_DR_SCAN);
    h.bfm.reset_tms();
    if (cause != BY_POR) begin
      // The sys side reports the abort of an accepted run; a start dropped with its abort leaves
      // the status as it was.
      h.load_instr(h.OP_SETUP);
      h.scan_setup(pack_setup(setup), captured);
      want = (h.mon_accept_edge >= 0) ? aborted_result(setup, h.start_toggle) : status_before;
      h.check(h.capture_status(captured) == want, $sformatf(
              "MBIST_SETUP status after the abort %s, expected %s (%s)",
              status_text(
                  h.capture_status(captured)
              ),
              status_text(
                  want
              ),
              (h.mon_accept_edge >= 0) ? "run accepted" : "start dropped"
              ));
    end
    // A clean run afterwards.
    fresh_memory();
    h.run_tap(setup);
    h.check(h.last_result[1] === 1'b1, "run after an abort did not pass");
  endtask

  task automatic test_abort(input abort_e cause);
    repeat (3) abort_run(cause);
  endtask

  // Every error code: refused at start, the SRAM untouched, the code in the result.
  task automatic test_errors();
    setup_t setup;
    for (int unsigned code = 1; code <= 7; code++) begin
      setup = default_setup(WIDTH);
      case (code)
        ERR_BAD_ALGORITHM: setup.algorithm = $urandom_range(4, 7);
        ERR_USER_EMPTY: begin
          setup.algorithm = ALG_USER;
          setup.user_count = 0;
          setup.user_elem[0] = encode_user(elem(1'b0, 1, W0));
        end
        ERR_USER_COUNT: begin
          setup.algorithm  = ALG_USER;
          setup.user_count = $urandom_range(9, 15);
          foreach (setup.user_elem[index]) setup.user_elem[index] = encode_user(elem(1'b0, 1, W0));
        end
        ERR_USER_NOPS: begin
          setup.algorithm  = ALG_USER;
          setup.user_count = $urandom_range(2, 8);
          foreach (setup.user_elem[index])
          setup.user_elem[index] = encode_user(elem(1'b0, 2, W0, R0));
          setup.user_elem[$urandom_range(0, setup.user_count-1)][3:1] =
              ($urandom_range(0, 1) == 1) ? 3'd7 : 3'd0;
        end
        ERR_USER_READ_FIRST: begin
          setup.algorithm = ALG_USER;
          setup.user_count = 2;
          setup.user_elem[0] =
              encode_user(elem(1'b0, 2, ($urandom_range(0, 1) == 1) ? R1 : R0, W1));
          setup.user_elem[1] = encode_user(elem(1'b0, 1, W0));
        end
        ERR_NO_BACKGROUND: setup.bg_enable = '0;
        default: setup.bg_enable = setup.bg_enable | 8'(1 << $urandom_range(NBG, 7));
      endcase
      h.check(check_setup(setup, WIDTH) == code, $sformatf(
              "bench setup for error %0d checks as %0d", code, check_setup(setup, WIDTH)));
      h.run_tap(setup, 200);
      h.check(h.last_result[7:4] == 4'(code), $sformatf(
              "error %0d reported as %0d", code, h.last_result[7:4]));
    end
    // NO_BACKGROUND comes before BAD_BACKGROUND when only out-of-range enables are set.
    if (NBG < 8) begin
      setup = default_setup(WIDTH);
      setup.bg_enable = 8'(1 << NBG);
      h.run_tap(setup, 200);
      h.check(h.last_result[7:4] == 4'(ERR_NO_BACKGROUND), "error order of the background checks");
    end
    // A legal run after the refusals.
    fresh_memory();
    h.run_tap(default_setup(WIDTH));
  endtask

  // A TAP start during a core run waits (RUNNING) and runs afterwards.
  task automatic test_behind_core();
    setup_t setup = default_setup(WIDTH);
    logic [STATUS_BITS-1:0] captured;
    setup.algorithm = ALG_MATS_PLUS;
    h.write_setup(setup);
    fresh_memory();
    h.core_start_pulse();
    repeat (20) @(posedge h.sys_clk);
    h.check(h.bist_active === 1'b1, "core run not active");
    h.load_instr(h.OP_RUNBIST);
    h.bfm.run_idle(10);
    h.read_result(captured);
    h.check(captured[3] === 1'b1 && captured[0] === 1'b0, "RUNBIST not RUNNING behind a core run");
    h.start_toggle = ~h.start_toggle;
    h.wait_result_done(200000);
    h.read_result(captured);
    h.check(
        captured[0] && captured[1] && captured[53] && captured[54] == h.start_toggle &&
            captured[52:50] == 3'(ALG_MATS_PLUS),
        $sformatf("TAP run behind a core run: %s", status_text(captured)));
  endtask

  // sys_clk stopped mid-run: the result stays RUNNING, never a pass; on restart the run ends.
  task automatic test_sys_stopped();
    setup_t setup = default_setup(WIDTH);
    logic [STATUS_BITS-1:0] captured;
    h.write_setup(setup);
    fresh_memory();
    h.load_instr(h.OP_RUNBIST);
    h.start_toggle = ~h.start_toggle;
    h.bfm.run_idle($urandom_range(10, 300));
    h.sys_clk_run = 1'b0;
    for (int unsigned poll = 0; poll < 4; poll++) begin
      h.bfm.run_idle($urandom_range(500, 3000));
      h.read_result(captured);
      h.check(captured[3:0] == 4'b1000, $sformatf(
              "sys_clk stopped: result %s", status_text(captured)));
    end
    h.sys_clk_run = 1'b1;
    h.wait_result_done(100000);
    h.read_result(captured);
    h.check(captured[1:0] == 2'b11, $sformatf("after sys_clk resumed: %s", status_text(captured)));
  endtask

  // sys_clk stopped, the run aborted by Update-IR and RUNBIST loaded again: the abort cannot be
  // acknowledged, so the new start waits in RB_ARMED (the result keeps the abort) until sys_clk
  // runs again; then a later Run-Test/Idle edge starts it and it passes.
  task automatic test_stopped_restart();
    setup_t setup = default_setup(WIDTH);
    logic [STATUS_BITS-1:0] captured;
    h.write_setup(setup);
    fresh_memory();
    h.load_instr(h.OP_RUNBIST);
    h.start_toggle = ~h.start_toggle;
    h.bfm.run_idle($urandom_range(20, 300));
    h.sys_clk_run = 1'b0;
    h.bfm.run_idle(50);
    h.load_instr(h.OP_OTHER);
    h.load_instr(h.OP_RUNBIST);
    h.bfm.run_idle($urandom_range(20, 400));
    h.read_result(captured);
    h.check(captured == aborted_result(setup, h.start_toggle), $sformatf(
            "start with the abort unacknowledged: %s", status_text(captured)));
    h.sys_clk_run = 1'b1;
    h.bfm.run_idle(40);
    h.start_toggle = ~h.start_toggle;
    h.read_result(captured);
    h.check(captured == running_result(setup, h.start_toggle), $sformatf(
            "start after sys_clk resumed: %s", status_text(captured)));
    h.wait_result_done(100000);
    h.read_result(captured);
    h.check(captured[1:0] == 2'b11 && captured[54] == h.start_toggle, $sformatf(
            "run after the restart: %s", status_text(captured)));
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    h.begin_test(TB_NAME, test_name, WATCHDOG);
    h.bfm.tck_period = TCK_NS;
    case (test_name)
      "setup_reg":       test_setup_reg();
      "result":          test_result();
      "abort_ir":        test_abort(BY_UPDATE_IR);
      "abort_tlr":       test_abort(BY_TLR);
      "abort_trst":      test_abort(BY_TRST);
      "abort_por":       test_abort(BY_POR);
      "errors":          test_errors();
      "behind_core":     test_behind_core();
      "sys_stopped":     test_sys_stopped();
      "stopped_restart": test_stopped_restart();
      default:           h.fail($sformatf("unknown test %s", test_name));
    endcase
    h.end_test();
    $finish;
  end

endmodule

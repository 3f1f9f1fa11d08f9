`timescale 1ns / 1ps
// Start bookkeeping bench of vc_mbist: starts aborted while sys_clk is stopped or queued behind a
// core run, TRST* with sys_clk stopped, core starts during and at the edge of a TAP start, and
// MBIST_SETUP updates while a start is pending. Every DONE the RUNBIST result takes is checked to
// name an accepted run that has ended, and every result against the reference model.
module tb_mbist_stale_bench
  import vc_pkg::*;
  import vc_mbist_ref_pkg::*;
#(
    parameter string       TB_NAME = "tb_mbist_stale",
    parameter int unsigned WORDS   = 16,
    parameter int unsigned WIDTH   = 8,
    parameter realtime     TCK_NS  = 40.0
);

  localparam int unsigned NBG = num_bg(WIDTH);
  localparam longint unsigned WATCHDOG = 2000000;
  localparam int unsigned START_WAIT_TCK = 400;
  localparam int unsigned LONG_SCAN = 512;

  vc_mbist_harness #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) h ();

  string           test_name;

  // ---------------------------------------------------------------------------------------------
  // Start bookkeeping from the ports and the specification's checker names. TCK side: TAP starts
  // issued (u_runbist.start_req toggles). sys_clk side: TAP starts accepted (u_ctrl.start_ack
  // toggles), every acceptance's source (the status word's RUNNING rise), and for the last TAP
  // acceptance whether it took the SRAM (bist_active rose before the next acceptance), whether
  // that run let it go again (bist_active and A_BIST_EN low) and its BIST accesses.
  // ---------------------------------------------------------------------------------------------
  longint unsigned tck_starts = 0;
  longint unsigned tap_accepts = 0;
  longint unsigned sys_count = 0;
  longint signed   toggle_sys = -1;  // sys_count when start_req last toggled
  longint signed   accept_edge = -1;  // edge of the last TAP acceptance
  bit              acc_active = 1'b0;
  bit              acc_ended = 1'b0;
  bit              acc_closed = 1'b0;
  longint unsigned acc_accesses = 0;
  bit              track = 1'b0;
  logic            req_prev;
  logic            ack_prev;
  logic            running_prev;
  logic            result_done_prev;
  longint unsigned copies = 0;
  typedef struct {
    longint signed edge_number;
    bit            source;
  } acceptance_t;
  acceptance_t accept_log[$];

  task automatic start_tracking();
    req_prev = h.u_dut.u_runbist.start_req;
    ack_prev = h.u_dut.u_ctrl.start_ack;
    running_prev = h.u_dut.u_ctrl.status.running;
    result_done_prev = h.u_dut.u_runbist.result_q[0];
    tck_starts = 0;
    tap_accepts = 0;
    acc_active = 1'b0;
    acc_ended = 1'b1;
    acc_closed = 1'b1;
    accept_log.delete();
    track = 1'b1;
  endtask

  always @(h.u_dut.u_runbist.start_req) toggle_sys = longint'(sys_count);

  always @(posedge h.sys_clk) begin
    sys_count++;
    if (track) begin
      // Values sampled here are those the previous edge left.
      if (h.u_dut.u_ctrl.start_ack !== ack_prev) begin
        tap_accepts++;
        accept_edge = longint'(sys_count) - 1;
        acc_active = 1'b0;
        acc_ended = 1'b0;
        acc_closed = 1'b0;
        acc_accesses = 0;
      end else if (!acc_closed) begin
        if (h.bist_active === 1'b1) acc_active = 1'b1;
        if (h.u_dut.u_ctrl.status.done === 1'b1 && h.bist_active === 1'b0 &&
            h.u_dut.u_sram.u_model.A_BIST_EN === 1'b0)
          acc_ended = 1'b1;
      end
      if (h.u_dut.u_ctrl.status.running === 1'b1 && running_prev === 1'b0) begin
        accept_log.push_back('{edge_number: longint'(sys_count) - 1,
                             source: h.u_dut.u_ctrl.status.source});
        if (h.u_dut.u_ctrl.status.source === 1'b0) acc_closed = 1'b1;
      end
      if (!acc_closed && h.u_dut.u_sram.u_model.A_BIST_EN === 1'b1 &&
          h.u_dut.u_sram.u_model.A_BIST_MEN === 1'b1)
        acc_accesses++;
    end
    ack_prev = h.u_dut.u_ctrl.start_ack;
    running_prev = h.u_dut.u_ctrl.status.running;
  end

  // A DONE the RUNBIST result takes from the status word (ABORTED = 0) names the last start:
  // that start was accepted, and if legal its run took the SRAM and gave it back.
  always @(posedge h.bfm.tck) begin
    logic [STATUS_BITS-1:0] result;
    result = h.u_dut.u_runbist.result_q;
    if (track) begin
      if (h.u_dut.u_runbist.start_req !== req_prev) tck_starts++;
      // +CHECKER_ONLY leaves this check to the bound checker (to show that one firing).
      if (result[0] === 1'b1 && result_done_prev === 1'b0 && result[2] === 1'b0 && !$test$plusargs(
              "CHECKER_ONLY"
          )) begin
        copies++;
        h.check(tap_accepts == tck_starts, $sformatf(
                "RUNBIST DONE for start %0d with %0d starts accepted (%s)",
                tck_starts,
                tap_accepts,
                status_text(
                    result
                )
                ));
        if (result[7:4] == 4'd0)
          h.check(acc_active && acc_ended, $sformatf(
                  "RUNBIST DONE before the SRAM run of start %0d ended (took %b, released %b): %s",
                  tck_starts,
                  acc_active,
                  acc_ended,
                  status_text(
                      result
                  )
                  ));
        else h.check(!acc_active, "a refused start took the SRAM");
      end
    end
    req_prev = h.u_dut.u_runbist.start_req;
    result_done_prev = result[0];
  end

  // ---------------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------------
  typedef enum int {
    BY_UPDATE_IR,
    BY_TLR
  } abort_e;

  function automatic setup_t random_setup(input bit allow_pause = 1'b0);
    setup_t setup = default_setup(WIDTH);
    setup.algorithm = $urandom_range(0, 2);
    setup.bg_enable = 8'($urandom_range(1, (1 << NBG) - 1));
    setup.wmask_check = ($urandom_range(0, 1) == 1);
    setup.pause = allow_pause ? $urandom_range(0, 1) : 0;
    return setup;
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

  task automatic fresh_memory();
    h.clear_faults();
    h.u_dut.u_sram.u_model.randomize_content();
    h.copy_memory();
  endtask

  // A stuck-at cell on both memories half of the time, so a run may fail (the reference decides).
  task automatic maybe_fault();
    h.clear_faults();
    if ($urandom_range(0, 1) == 1) begin
      int unsigned addr = $urandom_range(0, WORDS - 1);
      int unsigned bit_index = $urandom_range(0, WIDTH - 1);
      logic value = 1'($urandom_range(0, 1));
      h.u_dut.u_sram.u_model.inject_stuck_at(addr, bit_index, value);
      h.u_ref.u_mem.inject_stuck_at(addr, bit_index, value);
    end
    h.copy_memory();
  endtask

  task automatic stop_sys_clk();
    h.sys_clk_run = 1'b0;
    #(h.sys_period);
  endtask

  // Run-Test/Idle edges (RUNBIST current) until a start is issued; fails after max_tck.
  task automatic issue_start(input int unsigned max_tck, input string what);
    longint unsigned starts_before = tck_starts;
    int unsigned ticks = 0;
    h.bfm.goto_state(TAP_RUN_TEST_IDLE);
    while (tck_starts == starts_before) begin
      h.bfm.tick(1'b0, 1'b0);
      if (++ticks > max_tck) h.fail($sformatf("%s: no start in %0d TCK", what, max_tck));
    end
    h.check(tck_starts == starts_before + 1, $sformatf(
            "%s: %0d starts issued", what, tck_starts - starts_before));
    h.start_toggle = ~h.start_toggle;
  endtask

  task automatic expect_no_start(input int unsigned ticks, input string what);
    longint unsigned starts_before = tck_starts;
    h.bfm.run_idle(ticks);
    h.check(tck_starts == starts_before, $sformatf("%s: a start was issued", what));
  endtask

  task automatic abort_by(input abort_e cause);
    if (cause == BY_UPDATE_IR) h.load_instr(h.OP_OTHER);
    else h.bfm.reset_tms();
  endtask

  // A started run of the given setup to its end: the result and diagnosis against the reference.
  // The monitor is armed at the start edge (every earlier start has been accepted by then).
  task automatic finish_run(input setup_t setup, input string what);
    logic [STATUS_BITS-1:0] want;
    logic [STATUS_BITS-1:0] captured;
    int unsigned error = check_setup(setup, WIDTH);
    if (error == ERR_NONE) h.u_ref.execute(setup, h.ref_diag);
    else h.ref_diag = '{default: 0, first_fail_index: -1};
    want = pack_status(final_status(setup, WIDTH, h.ref_diag, 1'b1, h.start_toggle));
    h.wait_result_done(int'(rti_tck_needed(
                       access_count(
                           setup, WORDS, WIDTH
                       ) + pause_cycles(
                           setup, WIDTH
                       ),
                       h.sys_period,
                       h.bfm.tck_period
                       )) + 64);
    h.read_result(captured);
    h.check(captured == want, $sformatf(
            "%s: RUNBIST result %s, expected %s", what, status_text(captured), status_text(want)));
    if (error == ERR_NONE) begin
      h.check(
          h.mon_accesses == access_count(setup, WORDS, WIDTH), $sformatf(
          "%s: %0d accesses, expected %0d", what, h.mon_accesses, access_count(setup, WORDS, WIDTH)
          ));
      h.check_run_timing(setup);
    end
    h.check_diagnosis(setup, want, what);
    h.mon_armed = 1'b0;
  endtask

  // ---------------------------------------------------------------------------------------------
  // stale_tag: run A passes; B started with sys_clk stopped (or queued behind a core run) and
  // aborted, RUNBIST armed again (several times); sys_clk resumed; C must not read DONE before its
  // own run, and its result is C's.
  // ---------------------------------------------------------------------------------------------
  task automatic stale_round(input abort_e cause, input bit behind_core,
                             input int unsigned extra_rounds);
    setup_t setup_a = random_setup();
    setup_t setup_b = random_setup();
    setup_t setup_c = random_setup();
    bit stopped;
    bit tag_b;
    fresh_memory();
    h.run_tap(setup_a);
    h.check(h.last_result[1] === 1'b1, "run A did not pass");
    h.write_setup(setup_b);
    stopped = 1'b1;
    if (behind_core) begin
      h.core_start_pulse();
      repeat ($urandom_range(4, 40)) @(posedge h.sys_clk);
      h.check(h.bist_active === 1'b1, "core run not active");
      // Without a stop the core run ends within a few scans: the longer variation stops sys_clk.
      stopped = (extra_rounds > 0) || ($urandom_range(0, 1) == 1);
    end
    if (stopped) stop_sys_clk();
    h.load_instr(h.OP_RUNBIST);
    issue_start(4, "start B");
    tag_b = h.start_toggle;
    h.bfm.run_idle($urandom_range(0, 20));
    expect_result(running_result(setup_b, tag_b), "B before its abort");
    abort_by(cause);
    h.load_instr_to(h.OP_RUNBIST, TAP_SELECT_DR_SCAN);
    expect_result(aborted_result(setup_b, tag_b), "B after its abort");
    expect_no_start($urandom_range(5, 60), "armed again after B's abort");
    // More aborts and re-arms with the crossing busy: none may issue a start.
    for (int unsigned round = 0; round < extra_rounds; round++) begin
      abort_by(abort_e'($urandom_range(0, 1)));
      if ($urandom_range(0, 1) == 1) h.write_setup(random_setup());
      h.load_instr_to(h.OP_RUNBIST, TAP_SELECT_DR_SCAN);
      expect_result(aborted_result(setup_b, tag_b), "B after more aborts");
      expect_no_start($urandom_range(5, 60), "armed again after more aborts");
    end
    // C, with a possible fault so that an older pass would be visible.
    h.write_setup(setup_c);
    maybe_fault();
    h.load_instr(h.OP_RUNBIST);
    if (stopped) begin
      expect_no_start($urandom_range(5, 80), "C with sys_clk stopped");
      expect_result(aborted_result(setup_b, tag_b), "C armed, sys_clk stopped");
      h.sys_clk_run = 1'b1;
    end
    issue_start(START_WAIT_TCK + (behind_core ? int'(rti_tck_needed(
                done_cycle(default_setup(WIDTH), WORDS, WIDTH), h.sys_period, h.bfm.tck_period
                )) : 0), "start C");
    h.expect_run(setup_c);
    h.check(tap_accepts == tck_starts - 1, $sformatf(
            "C issued with %0d of %0d earlier starts accepted", tap_accepts, tck_starts - 1));
    h.check(tap_accepts == 0 || !acc_active, "B's start took the SRAM after its abort");
    if (behind_core)
      h.check(h.bist_active === 1'b0, "C issued while the core run still owns the SRAM");
    finish_run(setup_c, "run C");
  endtask

  task automatic test_stale_tag();
    stale_round(BY_UPDATE_IR, 1'b0, 0);
    stale_round(BY_TLR, 1'b0, 0);
    stale_round(abort_e'($urandom_range(0, 1)), 1'b1, 0);
    stale_round(abort_e'($urandom_range(0, 1)), 1'b1, 2);
    stale_round(abort_e'($urandom_range(0, 1)), 1'b0, $urandom_range(2, 5));
  endtask

  // ---------------------------------------------------------------------------------------------
  // trst_sys_stopped: TRST* with sys_clk stopped (after a run, during one, or with a start
  // pending), then a new start D: ABORTED or D's own run's result, never a pass without a run;
  // then a further run passes.
  // ---------------------------------------------------------------------------------------------
  task automatic trst_round(input int unsigned mode);
    setup_t setup_a = random_setup();
    setup_t setup_d = random_setup();
    logic [STATUS_BITS-1:0] captured;
    logic [STATUS_BITS-1:0] want;
    bit started;
    fresh_memory();
    case (mode)
      0: h.run_tap(setup_a);
      1: begin
        h.write_setup(setup_a);
        h.load_instr(h.OP_RUNBIST);
        issue_start(4, "run before TRST*");
        while (h.bist_active !== 1'b1) @(posedge h.sys_clk);
        repeat ($urandom_range(1, 60)) @(posedge h.sys_clk);
        stop_sys_clk();
      end
      default: begin
        h.write_setup(setup_a);
        stop_sys_clk();
        h.load_instr(h.OP_RUNBIST);
        issue_start(4, "start pending at TRST*");
      end
    endcase
    if (mode == 0) stop_sys_clk();
    repeat ($urandom_range(
        1, 3
    )) begin
      h.bfm.run_idle($urandom_range(0, 10));
      h.bfm.trst_pulse();
      h.bfm.reset_tms();
    end
    h.load_instr_to(h.OP_RUNBIST, TAP_SELECT_DR_SCAN);
    expect_result(reset_result(), "after TRST*", TAP_SELECT_DR_SCAN);
    h.bfm.reset_tms();
    h.write_setup(setup_d);
    h.copy_memory();
    h.load_instr(h.OP_RUNBIST);
    begin
      longint unsigned starts_before = tck_starts;
      h.bfm.run_idle($urandom_range(4, 40));
      started = (tck_starts != starts_before);
      if (started) h.start_toggle = ~h.start_toggle;
    end
    h.read_result(captured);
    want = started ? running_result(setup_d, h.start_toggle) : reset_result();
    h.check(captured == want, $sformatf(
            "D with sys_clk stopped (%s): RUNBIST result %s, expected %s",
            started ? "started" : "waiting",
            status_text(
                captured
            ),
            status_text(
                want
            )
            ));
    h.sys_clk_run = 1'b1;
    if (!started) issue_start(START_WAIT_TCK, "start D");
    h.wait_result_done(int'(rti_tck_needed(
                       access_count(setup_d, WORDS, WIDTH), h.sys_period, h.bfm.tck_period
                       )) + START_WAIT_TCK);
    h.read_result(captured);
    h.check(tap_accepts == tck_starts, "D's DONE before its acceptance");
    if (acc_active) begin
      h.u_ref.execute(setup_d, h.ref_diag);
      want = pack_status(final_status(setup_d, WIDTH, h.ref_diag, 1'b1, h.start_toggle));
    end else begin
      want = aborted_result(setup_d, h.start_toggle);
    end
    h.check(captured == want, $sformatf(
            "D (%s): RUNBIST result %s, expected %s",
            acc_active ? "ran" : "accepted as aborted",
            status_text(
                captured
            ),
            status_text(
                want
            )
            ));
    h.check(!(captured[1] && !acc_active), "PASS without a run");
    // No hang: a further run passes.
    fresh_memory();
    h.run_tap(random_setup());
    h.check(h.last_result[1] === 1'b1, "run after TRST* with sys_clk stopped did not pass");
  endtask

  task automatic test_trst_sys_stopped();
    for (int unsigned mode = 0; mode < 3; mode++) trst_round(mode);
    trst_round($urandom_range(0, 2));
  endtask

  // ---------------------------------------------------------------------------------------------
  // core_during_tap: a core start during a TAP run waits and runs after it with bist_done and
  // bist_pass 0 meanwhile; a write-mask bit stuck at 1 makes the results differ (the TAP run has
  // no write-mask check, the core's default test has). Then core starts placed around the edge a
  // TAP start is accepted: the TAP start goes first when both are seen at one edge.
  // ---------------------------------------------------------------------------------------------
  task automatic test_core_during_tap();
    setup_t setup_tap = random_setup();
    setup_t setup_core = default_setup(WIDTH);
    diag_t diag_tap;
    diag_t diag_core;
    logic [STATUS_BITS-1:0] want_tap;
    logic [STATUS_BITS-1:0] want_core;
    logic [STATUS_BITS-1:0] captured;
    int unsigned mask_bit = $urandom_range(0, WIDTH - 1);
    int unsigned latency;
    setup_tap.wmask_check = 1'b0;
    fresh_memory();
    h.u_dut.u_sram.u_model.inject_stuck_mask(mask_bit, 1'b1);
    h.u_ref.u_mem.inject_stuck_mask(mask_bit, 1'b1);
    h.write_setup(setup_tap);
    h.u_ref.execute(setup_tap, diag_tap);
    h.u_ref.execute(setup_core, diag_core);
    h.start_toggle = ~h.start_toggle;
    want_tap = pack_status(final_status(setup_tap, WIDTH, diag_tap, 1'b1, h.start_toggle));
    want_core = pack_status(final_status(setup_core, WIDTH, diag_core, 1'b0, h.start_toggle));
    h.check(want_tap[1] != want_core[1], "bench: the two runs' reference results do not differ");
    h.start_toggle = ~h.start_toggle;
    h.expect_run(setup_tap);
    h.load_instr(h.OP_RUNBIST);
    fork
      begin
        issue_start(4, "TAP start");
        h.wait_result_done(int'(rti_tck_needed(
                           access_count(
                               setup_tap, WORDS, WIDTH
                           ) + access_count(
                               setup_core, WORDS, WIDTH
                           ),
                           h.sys_period,
                           h.bfm.tck_period
                           )) + 200);
        h.read_result(captured);
        h.check(captured == want_tap, $sformatf(
                "TAP run with a core start waiting: RUNBIST result %s, expected %s",
                status_text(
                    captured
                ),
                status_text(
                    want_tap
                )
                ));
      end
      begin
        longint unsigned waited = 0;
        while (h.bist_active !== 1'b1) @(posedge h.sys_clk);
        repeat ($urandom_range(
            0, int'(access_count(setup_tap, WORDS, WIDTH)) - 8
        ))
        @(posedge h.sys_clk);
        h.core_start <= 1'b1;
        @(posedge h.sys_clk);
        // From here until the core's own run ends, bist_done and bist_pass stay 0.
        while (h.bist_active !== 1'b0) begin
          @(posedge h.sys_clk);
          if (waited == 2) h.core_start <= 1'b0;
          waited++;
          h.check(h.bist_done === 1'b0 && h.bist_pass === 1'b0, $sformatf(
                  "bist_done %b bist_pass %b during the TAP run with a core start waiting",
                  h.bist_done,
                  h.bist_pass
                  ));
        end
        h.core_start <= 1'b0;
        // One more edge, so that the monitor re-armed below has seen the TAP run's release.
        @(posedge h.sys_clk);
        h.check(h.mon_accesses == access_count(setup_tap, WORDS, WIDTH), $sformatf(
                "TAP run: %0d accesses, expected %0d",
                h.mon_accesses,
                access_count(
                    setup_tap, WORDS, WIDTH
                )
                ));
        h.expect_run(setup_core);
        while (h.mon_done_edge < 0) begin
          @(posedge h.sys_clk);
          if (h.mon_active_fall < 0)
            h.check(h.bist_done === 1'b0 && h.bist_pass === 1'b0, $sformatf(
                    "bist_done %b bist_pass %b before the core's own run ended",
                    h.bist_done,
                    h.bist_pass
                    ));
          if (++waited > 100000) h.fail("core run after the TAP run did not end");
        end
        @(posedge h.sys_clk);
        h.check(h.bist_done === 1'b1 && h.bist_pass === want_core[1], $sformatf(
                "core run: bist_done %b bist_pass %b, expected pass %b",
                h.bist_done,
                h.bist_pass,
                want_core[1]
                ));
        h.check_run_timing(setup_core);
        h.mon_armed = 1'b0;
      end
    join
    h.check(
        accept_log.size() >= 2 && accept_log[accept_log.size()-2].source == 1'b1 &&
                accept_log[accept_log.size()-1].source == 1'b0,
        "the TAP run and then the core run were not accepted in that order");
    h.ref_diag = diag_core;
    h.check_diagnosis(setup_core, want_core, "core run after the TAP run");
    // Same edge. First the TAP start's acceptance latency alone, then core starts seen d edges
    // after the start toggle for d = 1 .. latency + 1.
    h.clear_faults();
    h.load_instr(h.OP_RUNBIST);
    h.expect_run(setup_tap);
    issue_start(4, "calibration start");
    begin
      longint signed toggled = toggle_sys;
      while (tap_accepts != tck_starts) @(posedge h.sys_clk);
      latency = int'(accept_edge - toggled);
    end
    h.mon_armed = 1'b0;
    h.wait_result_done(10000);
    h.check(latency >= 2, $sformatf("TAP start accepted %0d edges after its toggle", latency));
    for (int unsigned delay = 1; delay <= latency + 1; delay++) begin
      int unsigned log_before = accept_log.size();
      bit tap_first;
      h.load_instr(h.OP_RUNBIST);
      fork
        issue_start(4, "start against a core start");
        begin
          @(h.u_dut.u_runbist.start_req);
          // Set now, core_start is seen 1 first at the next edge (delay 1); set by the edge k
          // edges later, it is seen at the edge after that (delay k + 1).
          if (delay == 1) h.core_start = 1'b1;
          else begin
            repeat (delay - 1) @(posedge h.sys_clk);
            h.core_start <= 1'b1;
          end
          repeat (4) @(posedge h.sys_clk);
          h.core_start <= 1'b0;
        end
      join
      while (accept_log.size() < log_before + 2) @(posedge h.sys_clk);
      tap_first = accept_log[log_before].source;
      h.check(tap_first == (delay >= latency), $sformatf(
              "core start seen %0d edges after the TAP start (accepted after %0d): %s went first",
              delay,
              latency,
              tap_first ? "TAP" : "core"
              ));
      h.check(accept_log[log_before+1].source == !tap_first, "the second start was not served");
      h.wait_result_done(10000);
      h.read_result(captured);
      h.check(captured[1:0] == 2'b11 && captured[53] == 1'b1 && captured[54] == h.start_toggle,
              $sformatf("TAP run against a core start: %s", status_text(captured)));
      while (h.bist_active === 1'b1 || h.bist_done !== 1'b1) @(posedge h.sys_clk);
      h.check(h.bist_pass === 1'b1, "bist_pass after both runs");
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // setup_update_pending: MBIST_SETUP is made current (aborting RUNBIST) and updated while the
  // start is pending (sys_clk stopped, queued behind a core run, or just accepted): the start
  // keeps its own setup (ALGORITHM reported, accesses of its stream); the next start takes the
  // new setup.
  // ---------------------------------------------------------------------------------------------
  task automatic pending_round(input int unsigned mode);
    setup_t setup_p = random_setup();
    setup_t setup_q = random_setup();
    logic [LONG_SCAN-1:0] captured;
    logic [STATUS_BITS-1:0] want;
    bit tag_p;
    setup_q.algorithm = (setup_p.algorithm + $urandom_range(1, 2)) % 3;
    fresh_memory();
    h.write_setup(setup_p);
    if (mode == 1) begin
      h.core_start_pulse();
      repeat ($urandom_range(4, 40)) @(posedge h.sys_clk);
    end
    if (mode == 0) stop_sys_clk();
    if (mode == 2) h.expect_run(setup_p);
    h.load_instr(h.OP_RUNBIST);
    issue_start(4, "start P");
    tag_p = h.start_toggle;
    h.load_instr(h.OP_SETUP);
    repeat ($urandom_range(1, 3)) h.scan_setup(pack_setup(random_setup()), captured);
    h.scan_setup(pack_setup(setup_q), captured);
    h.sys_clk_run = 1'b1;
    while (tap_accepts != tck_starts || !acc_ended) @(posedge h.sys_clk);
    repeat (40) @(posedge h.sys_clk);
    h.bfm.run_idle(20);
    h.scan_setup(pack_setup(setup_q), captured);
    want = aborted_result(setup_p, tag_p);
    h.check(h.capture_status(captured) == want, $sformatf(
            "start P after the setup update: status %s, expected %s",
            status_text(
                h.capture_status(captured)
            ),
            status_text(
                want
            )
            ));
    if (mode != 2) h.check(!acc_active, "a start aborted while pending took the SRAM");
    if (mode == 2) begin
      access_t stream[$];
      access_stream(setup_p, WORDS, WIDTH, stream);
      h.check(h.mon_accesses <= stream.size(), "more accesses than the pending setup's stream");
      h.mon_armed = 1'b0;
    end
    h.check(captured[SETUP_BITS-1:0] == pack_setup(setup_q), "setup update stage lost");
    // The next start runs the updated setup.
    h.copy_memory();
    h.load_instr(h.OP_RUNBIST);
    issue_start(START_WAIT_TCK, "start Q");
    h.expect_run(setup_q);
    finish_run(setup_q, "run Q");
  endtask

  task automatic test_setup_update_pending();
    for (int unsigned mode = 0; mode < 3; mode++) pending_round(mode);
    pending_round($urandom_range(0, 2));
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    h.begin_test(TB_NAME, test_name, WATCHDOG);
    h.bfm.tck_period = TCK_NS;
    start_tracking();
    case (test_name)
      "stale_tag":            test_stale_tag();
      "trst_sys_stopped":     test_trst_sys_stopped();
      "core_during_tap":      test_core_during_tap();
      "setup_update_pending": test_setup_update_pending();
      default:                h.fail($sformatf("unknown test %s", test_name));
    endcase
    h.check(copies > 0, "no RUNBIST DONE copy was checked");
    $display("%s.%s: %0d RUNBIST DONE copies checked against their starts", TB_NAME, test_name,
             copies);
    h.end_test();
    $finish;
  end

endmodule

`timescale 1ns / 1ps
// Top-level tests of IC_RESET and the system-clock outputs through the flat ports: the
// instruction with pins clamped, the board-restart ending, an engine PULSE_RESET, TRST* during a
// pulse, the latency target at random sys_clk phases, and sys_persist, sys_test_mode, sys_fields,
// at the parameter set CFG. Instantiated by tb_top_rstgen (defaults) and tb_top_rstgen_p2.
module tb_top_rstgen_bench
  import vc_pkg::*;
  import vc_top_cfg_pkg::*;
#(
    parameter vc_top_cfg_t CFG = VC_TOP_CFG_DEFAULT,
    parameter string TB_NAME = "tb_top_rstgen"
);

  vc_top_harness #(.CFG(CFG)) h ();

  localparam string TB = TB_NAME;
  localparam int unsigned NUM_PINS = CFG.num_pins;
  localparam int unsigned PINS_PER_CTRL = CFG.pins_per_ctrl;
  localparam int unsigned NUM_GROUPS = (NUM_PINS + PINS_PER_CTRL - 1) / PINS_PER_CTRL;
  localparam int unsigned NUM_FIELDS = CFG.num_fields;
  localparam int unsigned IR_LEN = CFG.ir_len;
  localparam int unsigned BSR_LEN = 2 * NUM_PINS + NUM_GROUPS;
  localparam int unsigned INIT_DATA_LEN = ID_FIELDS_LSB + FIELD_W * NUM_FIELDS + STATUS_W;
  localparam int unsigned RST_CYCLES = CFG.rst_cycles;
  localparam logic [NUM_FIELDS*FIELD_W-1:0] FIELD_RESET = CFG.field_reset[NUM_FIELDS*FIELD_W-1:0];
  // CORE_CTRL's place in the field vector, where there is the field.
  localparam int unsigned CORE_CTRL_LSB = cfg_has_isolation(CFG) ? FIELD_CORE_CTRL * FIELD_W : 0;
  localparam int unsigned LATENCY_LIMIT = 3;  // the statement of work: within three system clocks
  localparam int unsigned SYNC_EDGES = 2;  // two-flop level synchronizers
  localparam logic [IR_LEN-1:0] OP_BYPASS = '1;
  // Run-Test/Idle edges after an engine PULSE_RESET before its status is captured: three at the
  // default width; one with a pulse so short that three TCK edges could outlast it and its busy
  // flag (the flag covers the crossing and the pulse, then two TCK synchronizer edges).
  localparam int unsigned BUSY_READ_IDLE = (RST_CYCLES >= 16) ? 3 : 1;

  function automatic logic [IR_LEN-1:0] op(input instr_e instr);
    return IR_LEN'(CFG.opcode[instr]);
  endfunction
  // A pin outside the board model whose preloaded level differs from the system logic, so that
  // the return to system logic shows on the pads.
  localparam int unsigned MARKER_PIN = 5;
  // Command words typed from the specification's command table: PULSE_RESET is opcode 101 with
  // [12:0] reserved, HALT is opcode 000 with the code in [7:0].
  localparam logic [CMD_W-1:0] WORD_PULSE_RESET = 16'hA000;
  localparam logic [CMD_W-1:0] WORD_HALT_A5 = 16'h00A5;
  localparam int unsigned STATUS_DONE = 3;

  // ---------------------------------------------------------------------------------------------
  // ic_reset_n monitor: sys_clk edges counted here, pulse widths in sys_clk cycles
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned EDGE_RING = 64;
  realtime         edge_ns             [EDGE_RING];
  longint unsigned edge_total = 0;
  int unsigned     pulse_count = 0;
  int unsigned     low_cycles = 0;
  int unsigned     last_width = 0;
  realtime         last_fall_ns = 0.0;
  int unsigned     width_errors = 0;
  int unsigned     latency_max = 0;
  int unsigned     latency_samples = 0;

  always @(posedge h.sys_clk) begin
    // ic_reset_n here is the value after the previous edge.
    if (h.ic_reset_n === 1'b0) low_cycles++;
    else if (low_cycles != 0) begin
      last_width = low_cycles;
      if (low_cycles != RST_CYCLES) width_errors++;
      low_cycles = 0;
    end
    edge_ns[edge_total%EDGE_RING] = $realtime;
    edge_total++;
  end

  always @(negedge h.ic_reset_n) begin
    pulse_count++;
    last_fall_ns = $realtime;
  end

  // sys_clk rising edges strictly after request_ns up to and including the ic_reset_n fall.
  function automatic int unsigned edges_between(input realtime request_ns, input realtime fall_ns);
    int unsigned count = 0;
    for (int unsigned back = 0; back < EDGE_RING && back < edge_total; back++) begin
      realtime at_ns;
      at_ns = edge_ns[(edge_total-1-back)%EDGE_RING];
      if (at_ns <= request_ns) break;
      if (at_ns <= fall_ns) count++;
    end
    return count;
  endfunction

  // Waits for the pulse that a request at request_ns must make, records its latency, waits for
  // its end and checks its width.
  task automatic expect_one_pulse(input realtime request_ns, input int unsigned pulses_before,
                                  input string what);
    int unsigned latency;
    int unsigned waited = 0;
    while (pulse_count == pulses_before) begin
      @(posedge h.sys_clk);
      waited++;
      if (waited > 4 * LATENCY_LIMIT + 8) h.fail($sformatf("%s: no IC_RESET pulse", what));
    end
    latency = edges_between(request_ns, last_fall_ns);
    latency_samples++;
    if (latency > latency_max) latency_max = latency;
    h.check(latency >= 1 && latency <= LATENCY_LIMIT, $sformatf(
            "%s: ic_reset_n fell %0d sys_clk edges after the request, limit %0d",
            what,
            latency,
            LATENCY_LIMIT
            ));
    while (h.ic_reset_n !== 1'b1) @(posedge h.sys_clk);
    @(posedge h.sys_clk);
    h.check(pulse_count == pulses_before + 1, $sformatf(
            "%s: %0d pulses, expected one", what, pulse_count - pulses_before));
    h.check(last_width == RST_CYCLES, $sformatf(
            "%s: pulse of %0d sys_clk cycles, expected %0d", what, last_width, RST_CYCLES));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Pins: a boundary-register preload that matches the running system on the board pins
  // ---------------------------------------------------------------------------------------------
  logic [  NUM_PINS-1:0] clamp_out;
  logic [NUM_GROUPS-1:0] clamp_enable;

  task automatic preload_clamp();
    logic [255:0] vector;
    logic [255:0] captured;
    clamp_out = h.sys_out;
    clamp_out[MARKER_PIN] = ~h.sys_out[MARKER_PIN];
    clamp_enable = h.sys_oe;
    vector = '0;
    vector[NUM_PINS+:NUM_PINS] = clamp_out;
    vector[2*NUM_PINS+:NUM_GROUPS] = clamp_enable;
    h.load_ir(op(INSTR_SAMPLE_PRELOAD));
    h.bfm.shift_dr(vector, BSR_LEN, captured);
  endtask

  function automatic void check_pins_clamped(input string what);
    for (int unsigned pin = 0; pin < NUM_PINS; pin++) begin
      h.check(
          h.pad_out[pin] === clamp_out[pin] && h.pad_oe[pin] === clamp_enable[pin/PINS_PER_CTRL],
          $sformatf(
          "%s: pin %0d out %b oe %b, clamped values %b %b",
          what,
          pin,
          h.pad_out[pin],
          h.pad_oe[pin],
          clamp_out[pin],
          clamp_enable[pin/PINS_PER_CTRL]
          ));
    end
  endfunction

  function automatic void check_pins_system(input string what);
    for (int unsigned pin = 0; pin < NUM_PINS; pin++) begin
      h.check(h.pad_out[pin] === h.core_out[pin] && h.pad_oe[pin] === h.core_oe[pin/PINS_PER_CTRL],
              $sformatf(
              "%s: pin %0d out %b oe %b, system logic %b %b",
              what,
              pin,
              h.pad_out[pin],
              h.pad_oe[pin],
              h.core_out[pin],
              h.core_oe[pin/PINS_PER_CTRL]
              ));
    end
  endfunction

  // Samples the pins at every sys_clk edge while ic_reset_n is low.
  bit watch_clamp = 1'b0;
  int unsigned clamp_samples = 0;
  always @(posedge h.sys_clk) begin
    if (watch_clamp && h.ic_reset_n === 1'b0) begin
      check_pins_clamped("during the IC_RESET pulse");
      clamp_samples++;
    end
  end

  task automatic ir_with_capture(input logic [IR_LEN-1:0] opcode,
                                 output logic [IR_LEN-1:0] captured);
    h.scan_ir(opcode, captured);
  endtask

  task automatic wait_sys_edges(input int unsigned edges);
    repeat (edges) @(posedge h.sys_clk);
    #1;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------------
  // The harness's POR starts each test; the monitor counts from there (before it, ic_reset_n
  // holds a random initial value).
  task automatic begin_test(input string name, input longint unsigned watchdog_sys_cycles);
    h.begin_test(TB, name, watchdog_sys_cycles);
    h.check(h.ic_reset_n === 1'b1, "ic_reset_n not 1 after POR");
    low_cycles   = 0;
    width_errors = 0;
    pulse_count  = 0;
  endtask

  // IC_RESET with the pins clamped to a preload that matches the system: one pulse of
  // RST_CYCLES, pins held throughout, nothing on the board.
  task automatic t_ic_reset_clamped();
    int unsigned prior_pulses;
    begin_test("ic_reset_clamped", 400_000);
    preload_clamp();
    prior_pulses = pulse_count;
    watch_clamp  = 1'b1;
    h.load_ir(op(INSTR_IC_RESET));
    check_pins_clamped("after Update-IR of IC_RESET");
    expect_one_pulse(h.bfm.update_ir_fall_ns, prior_pulses, "IC_RESET");
    h.bfm.run_idle(4);
    check_pins_clamped("IC_RESET current after the pulse");
    watch_clamp = 1'b0;
    h.check(clamp_samples >= RST_CYCLES, "pins not sampled during the pulse");
    h.load_ir(OP_BYPASS);
    check_pins_system("after BYPASS");
    h.end_test();
  endtask

  // The board-restart ending: hold, test, CLAMP_RELEASE, IC_RESET, then a non-test instruction
  // (or Test-Logic-Reset) returns the pins to system logic only after the pulse.
  task automatic board_restart(input bit end_with_tlr);
    logic [IR_LEN-1:0] captured;
    int unsigned prior_pulses;
    preload_clamp();
    h.load_ir(op(INSTR_CLAMP_HOLD));
    wait_sys_edges(SYNC_EDGES + 1);
    h.check(h.sys_persist === 1'b1 && h.sys_test_mode === 1'b1,
            "CLAMP_HOLD did not reach sys_persist and sys_test_mode");
    // A Test-Logic-Reset pass with the hold on leaves the pins alone.
    h.bfm.reset_tms();
    check_pins_clamped("Test-Logic-Reset with the hold on");
    h.load_ir(op(INSTR_CLAMP_RELEASE));
    ir_with_capture(op(INSTR_IC_RESET), captured);
    h.check(captured[IR_CAP_PERSIST_BIT] === 1'b0, "persistence still on after CLAMP_RELEASE");
    prior_pulses = pulse_count;
    watch_clamp  = 1'b1;
    check_pins_clamped("IC_RESET current");
    expect_one_pulse(h.bfm.update_ir_fall_ns, prior_pulses, "board restart IC_RESET");
    watch_clamp = 1'b0;
    h.check(h.sys_persist === 1'b0, "sys_persist still 1 after CLAMP_RELEASE");
    h.bfm.run_idle(8);
    check_pins_clamped("after the pulse, IC_RESET still current");
    if (end_with_tlr) h.bfm.reset_tms();
    else h.load_ir(OP_BYPASS);
    #1;
    check_pins_system(end_with_tlr ? "after Test-Logic-Reset" : "after BYPASS");
    wait_sys_edges(SYNC_EDGES + 1);
    h.check(h.sys_test_mode === 1'b0, "sys_test_mode still 1 on system logic");
    h.check(pulse_count == prior_pulses + 1, "more than one pulse in the board restart");
  endtask

  task automatic t_board_restart();
    begin_test("board_restart", 800_000);
    board_restart(1'b0);
    h.check(h.board.event_log.size() == 0, "board model logged entries in the restart");
    board_restart(1'b1);
    h.check(h.board.event_log.size() == 0, "board model logged entries in the restart");
    h.end_test();
  endtask

  // Engine PULSE_RESET from a two-word program loaded through INIT_SETUP.
  task automatic t_engine_pulse();
    logic [INIT_DATA_LEN-1:0] id_captured;
    logic [255:0] captured;
    eng_status_t status;
    int unsigned prior_pulses;
    begin_test("engine_pulse", 800_000);
    h.check(cmd_pulse_reset() === WORD_PULSE_RESET, $sformatf(
            "cmd_pulse_reset() %h, the command table gives %h", cmd_pulse_reset(), WORD_PULSE_RESET
            ));
    h.check(cmd_halt(8'hA5) === WORD_HALT_A5, $sformatf(
            "cmd_halt(A5) %h, the command table gives %h", cmd_halt(8'hA5), WORD_HALT_A5));
    preload_clamp();
    h.load_ir(op(INSTR_INIT_SETUP));
    h.init_data_scan(1'b0, 1'b1, 7'd0, cmd_pulse_reset(), 6'd0, '0, id_captured);
    h.init_data_scan(1'b0, 1'b1, 7'd1, cmd_halt(8'hA5), 6'd0, '0, id_captured);
    prior_pulses = pulse_count;
    watch_clamp  = 1'b1;
    // The IR scan ends in Run-Test/Idle, armed; the first edge there executes PULSE_RESET (the
    // request is the fall after it), the second HALT.
    h.load_ir(op(INSTR_INIT_RUN));
    h.bfm.run_idle(BUSY_READ_IDLE);
    h.bfm.shift_dr(256'h0, STATUS_W, captured);
    status = eng_status_t'(captured[STATUS_W-1:0]);
    h.check(status.rst_busy === 1'b1, "rst_busy 0 right after PULSE_RESET");
    while (pulse_count == prior_pulses || h.ic_reset_n !== 1'b1) @(posedge h.sys_clk);
    h.check(last_width == RST_CYCLES, $sformatf(
            "engine pulse of %0d sys_clk cycles, expected %0d", last_width, RST_CYCLES));
    watch_clamp = 1'b0;
    h.bfm.run_idle(8);
    h.bfm.shift_dr(256'h0, STATUS_W, captured);
    status = eng_status_t'(captured[STATUS_W-1:0]);
    h.check(
        status.state == STATUS_DONE && status.halt_code == 8'hA5 && status.pc == 6'd1 &&
            status.error == ERR_NONE,
        $sformatf(
        "status state %0d halt %h pc %0d error %0d, expected DONE A5 1 0",
        status.state,
        status.halt_code,
        status.pc,
        status.error
        ));
    h.check(status.rst_busy === 1'b0, "rst_busy still 1 after the pulse");
    h.check(pulse_count == prior_pulses + 1, $sformatf(
            "%0d pulses from one PULSE_RESET", pulse_count - prior_pulses));
    h.load_ir(OP_BYPASS);
    h.end_test();
  endtask

  // TRST* while the request crosses and while the pulse runs: the pulse keeps its full width.
  task automatic t_trst_pulse();
    int unsigned prior_pulses;
    begin_test("trst_pulse", 800_000);
    // TRST* hands the pins back to system logic while the core is in reset; the board's view of
    // that is not what this test checks.
    h.board.allow_events();
    for (int unsigned round = 0; round < 8; round++) begin
      preload_clamp();
      prior_pulses = pulse_count;
      h.load_ir(op(INSTR_IC_RESET));
      if (round % 2 == 0) begin
        h.bfm.trst_pulse(real'($urandom_range(5, 30)));
      end else begin
        while (h.ic_reset_n !== 1'b0) @(posedge h.sys_clk);
        wait_sys_edges($urandom_range(0, RST_CYCLES - 2));
        h.bfm.trst_pulse(real'($urandom_range(5, 200)));
      end
      while (pulse_count == prior_pulses || h.ic_reset_n !== 1'b1) @(posedge h.sys_clk);
      @(posedge h.sys_clk);
      h.check(last_width == RST_CYCLES, $sformatf(
              "pulse of %0d sys_clk cycles with TRST*, expected %0d", last_width, RST_CYCLES));
      h.check(pulse_count == prior_pulses + 1, "TRST* made or lost a pulse");
      h.bfm.reset_tms();
    end
    h.end_test();
  endtask

  // Latency at random sys_clk phases and a few sys_clk periods, from Update-IR and from the
  // engine; prints the target line.
  localparam realtime SYS_PERIODS[4] = '{20.0, 13.0, 40.0, 57.0};
  task automatic t_latency();
    logic [INIT_DATA_LEN-1:0] id_captured;
    int unsigned prior_pulses;
    begin_test("latency", 4_000_000);
    preload_clamp();
    h.load_ir(op(INSTR_INIT_SETUP));
    h.init_data_scan(1'b0, 1'b1, 7'd0, cmd_pulse_reset(), 6'd0, '0, id_captured);
    h.init_data_scan(1'b0, 1'b1, 7'd1, cmd_halt(8'h00), 6'd0, '0, id_captured);
    for (int unsigned round = 0; round < 120; round++) begin
      h.sys_period = (round < 60) ? 20.0 : SYS_PERIODS[round%4];
      h.shift_sys_phase(real'($urandom_range(1, 19999)) / 1000.0);
      wait_sys_edges(2);
      h.bfm.run_idle($urandom_range(1, 3));
      prior_pulses = pulse_count;
      if (round % 3 == 2) begin
        h.load_ir(op(INSTR_INIT_RUN));
        h.bfm.tick(1'b0, 1'b0);  // executes PULSE_RESET; the request is this tick's fall
        expect_one_pulse(h.bfm.last_fall_ns, prior_pulses, "engine PULSE_RESET");
        h.load_ir(OP_BYPASS);
        preload_clamp();
      end else begin
        h.load_ir(op(INSTR_IC_RESET));
        expect_one_pulse(h.bfm.update_ir_fall_ns, prior_pulses, "IC_RESET");
      end
      h.bfm.run_idle(4);
    end
    h.load_ir(OP_BYPASS);
    h.check(width_errors == 0, $sformatf("%0d pulses of the wrong width", width_errors));
    $display("TARGET ic_reset_latency max_sys_edges=%0d limit=%0d samples=%0d", latency_max,
             LATENCY_LIMIT, latency_samples);
    h.check(latency_max <= LATENCY_LIMIT, "IC_RESET latency over the limit");
    h.end_test();
  endtask

  // sys_persist, sys_test_mode and sys_fields at the top, with their reset values.
  task automatic t_sys_outputs();
    logic [INIT_DATA_LEN-1:0] id_captured;
    logic [NUM_FIELDS*FIELD_W-1:0] fields;
    begin_test("sys_outputs", 800_000);
    h.check(h.sys_persist === 1'b0 && h.sys_test_mode === 1'b0 && h.sys_fields === FIELD_RESET,
            "sys_clk outputs not at their reset values");
    preload_clamp();
    h.load_ir(op(INSTR_CLAMP_HOLD));
    wait_sys_edges(SYNC_EDGES + 1);
    h.check(h.sys_persist === 1'b1 && h.sys_test_mode === 1'b1, "CLAMP_HOLD not seen");
    h.load_ir(OP_BYPASS);
    wait_sys_edges(SYNC_EDGES + 1);
    h.check(h.sys_persist === 1'b1 && h.sys_test_mode === 1'b1,
            "BYPASS under the hold changed the sys_clk copies");
    h.load_ir(op(INSTR_CLAMP_RELEASE));
    wait_sys_edges(SYNC_EDGES + 1);
    h.check(h.sys_persist === 1'b0 && h.sys_test_mode === 1'b1, "CLAMP_RELEASE not seen");
    h.load_ir(OP_BYPASS);
    wait_sys_edges(SYNC_EDGES + 1);
    h.check(h.sys_test_mode === 1'b0, "system logic not seen on sys_test_mode");
    h.load_ir(op(INSTR_INIT_SETUP));
    for (int unsigned round = 0; round < 6; round++) begin
      for (int unsigned index = 0; index < NUM_FIELDS; index++)
      fields[index*FIELD_W+:FIELD_W] = 8'($urandom);
      // CORE_CTRL stays 0 here: isolation is not under test.
      if (cfg_has_isolation(CFG)) fields[CORE_CTRL_LSB+:FIELD_W] = 8'h00;
      h.init_data_scan(1'b1, 1'b0, 7'd0, 16'h0, 6'd0, fields, id_captured);
      h.bfm.run_idle(12);
      wait_sys_edges(4);
      h.check(h.sys_fields === fields, $sformatf("sys_fields %h, written %h", h.sys_fields, fields
              ));
    end
    // TRST* resets the fields; the copy follows once TCK runs.
    h.bfm.trst_pulse();
    h.bfm.reset_tms();
    h.bfm.run_idle(12);
    wait_sys_edges(4);
    h.check(h.sys_fields === FIELD_RESET, "sys_fields not back to FIELD_RESET after TRST*");
    // POR: the sys_clk outputs are at their reset values two sys_clk edges into POR.
    h.load_ir(op(INSTR_INIT_SETUP));
    fields = ~FIELD_RESET;
    if (cfg_has_isolation(CFG)) fields[CORE_CTRL_LSB+:FIELD_W] = 8'h00;
    h.init_data_scan(1'b1, 1'b0, 7'd0, 16'h0, 6'd0, fields, id_captured);
    h.bfm.run_idle(12);
    h.board.disarm();
    h.por_n = 1'b0;
    wait_sys_edges(2);
    h.check(
        h.sys_persist === 1'b0 && h.sys_test_mode === 1'b0 &&
            h.sys_fields === FIELD_RESET && h.ic_reset_n === 1'b1,
        "sys_clk outputs not at their reset values during POR");
    h.por_n = 1'b1;
    h.bfm.state = TAP_TEST_LOGIC_RESET;
    wait_sys_edges(4);
    h.board.arm();
    h.end_test();
  endtask

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "ic_reset_clamped";
    case (test)
      "ic_reset_clamped": t_ic_reset_clamped();
      "board_restart": t_board_restart();
      "engine_pulse": t_engine_pulse();
      "trst_pulse": t_trst_pulse();
      "latency": t_latency();
      "sys_outputs": t_sys_outputs();
      default: h.fail($sformatf("unknown test %s", test));
    endcase
    $finish;
  end
endmodule

// Unit bench of vc_tap (FSM, IR, decoder, BYPASS, IDCODE) against the reference TAP model;
// instantiated by the tb_tap and tb_tap_alt tops with different parameter sets.
`timescale 1ns / 1ps
module tb_tap_bench
  import vc_pkg::*;
  import vc_ref_tap_pkg::*;
#(
    parameter string TB_NAME = "tb_tap",
    parameter int unsigned IR_LEN = IR_LEN_DEFAULT,
    parameter logic [31:0] IDCODE_VALUE = IDCODE_DEFAULT,
    parameter logic [IR_LEN-1:0] OP_BYPASS = '1,
    parameter logic [IR_LEN-1:0] OP_IDCODE = IR_LEN'(OP_IDCODE_DEFAULT),
    parameter logic [IR_LEN-1:0] OP_SAMPLE_PRELOAD = IR_LEN'(OP_SAMPLE_PRELOAD_DEFAULT),
    parameter logic [IR_LEN-1:0] OP_EXTEST = IR_LEN'(OP_EXTEST_DEFAULT),
    parameter logic [IR_LEN-1:0] OP_CLAMP = IR_LEN'(OP_CLAMP_DEFAULT),
    parameter logic [IR_LEN-1:0] OP_HIGHZ = IR_LEN'(OP_HIGHZ_DEFAULT),
    parameter logic [IR_LEN-1:0] OP_CLAMP_HOLD = IR_LEN'(OP_CLAMP_HOLD_DEFAULT),
    parameter logic [IR_LEN-1:0] OP_CLAMP_RELEASE = IR_LEN'(OP_CLAMP_RELEASE_DEFAULT),
    parameter logic [IR_LEN-1:0] OP_INIT_SETUP = IR_LEN'(OP_INIT_SETUP_DEFAULT),
    parameter logic [IR_LEN-1:0] OP_INIT_RUN = IR_LEN'(OP_INIT_RUN_DEFAULT),
    parameter logic [IR_LEN-1:0] OP_IC_RESET = IR_LEN'(OP_IC_RESET_DEFAULT),
    parameter int unsigned EXT_COUNT = EXT_COUNT_DEFAULT,
    parameter logic [EXT_COUNT*IR_LEN-1:0] EXT_OPCODES = (EXT_COUNT * IR_LEN)'(OP_EXT0_DEFAULT),
    parameter logic [EXT_COUNT*2-1:0] EXT_PIN_CLASS = '0
);

  localparam realtime HALF_PHASE = 10ns;  // TCK 25 MHz: 40 ns period in four quarters
  localparam int unsigned NUM_OPCODES = 1 << IR_LEN;

  logic tck;
  logic tms;
  logic tdi;
  logic trst_n;
  logic por_n;
  logic tck_rst_n;
  logic ir_persist;
  logic ir_engine_busy;
  logic ir_engine_error;
  logic ir_tdo;
  logic bypass_tdo;
  logic idcode_tdo;

  vc_tap_if tap_bus ();

  vc_tap #(
      .IR_LEN           (IR_LEN),
      .IDCODE_VALUE     (IDCODE_VALUE),
      .OP_BYPASS        (OP_BYPASS),
      .OP_IDCODE        (OP_IDCODE),
      .OP_SAMPLE_PRELOAD(OP_SAMPLE_PRELOAD),
      .OP_EXTEST        (OP_EXTEST),
      .OP_CLAMP         (OP_CLAMP),
      .OP_HIGHZ         (OP_HIGHZ),
      .OP_CLAMP_HOLD    (OP_CLAMP_HOLD),
      .OP_CLAMP_RELEASE (OP_CLAMP_RELEASE),
      .OP_INIT_SETUP    (OP_INIT_SETUP),
      .OP_INIT_RUN      (OP_INIT_RUN),
      .OP_IC_RESET      (OP_IC_RESET),
      .EXT_COUNT        (EXT_COUNT),
      .EXT_OPCODES      (EXT_OPCODES),
      .EXT_PIN_CLASS    (EXT_PIN_CLASS)
  ) u_dut (
      .tck            (tck),
      .tms            (tms),
      .tdi            (tdi),
      .trst_n         (trst_n),
      .por_n          (por_n),
      .tck_rst_n      (tck_rst_n),
      .tap            (tap_bus.tap),
      .ir_persist     (ir_persist),
      .ir_engine_busy (ir_engine_busy),
      .ir_engine_error(ir_engine_error),
      .ir_tdo         (ir_tdo),
      .bypass_tdo     (bypass_tdo),
      .idcode_tdo     (idcode_tdo)
  );

  vc_ref_decoder decoder;
  vc_ref_tap model;
  string test_name;
  int unsigned tck_cycles;
  int unsigned watchdog_limit;
  int unsigned checks_done;

  // ------------------------------------------------------------------
  // Verdicts and watchdog
  // ------------------------------------------------------------------
  task automatic fail(input string reason);
    $display("FAIL %s.%s: %s", TB_NAME, test_name, reason);
    $fatal(1);
  endtask

  always @(posedge tck) begin
    tck_cycles <= tck_cycles + 1;
    if (tck_cycles > watchdog_limit) fail($sformatf("watchdog: %0d TCK cycles", tck_cycles));
  end

  // ------------------------------------------------------------------
  // Model comparison, at every quarter of every TCK period
  // ------------------------------------------------------------------
  function automatic bit same_decode(input decoded_instr_t actual, input decoded_instr_t expected);
    if (actual.instr !== expected.instr) return 1'b0;
    if (actual.dr_sel !== expected.dr_sel) return 1'b0;
    if (actual.pin_class !== expected.pin_class) return 1'b0;
    if (expected.instr === INSTR_EXT && actual.ext_index !== expected.ext_index) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string show(input decoded_instr_t value);
    return $sformatf(
        "{instr %0d, dr %0d, class %0d, ext %0d}",
        value.instr,
        value.dr_sel,
        value.pin_class,
        value.ext_index
    );
  endfunction

  function automatic bit in_ir_scan(input tap_state_e state);
    return state inside {TAP_SHIFT_IR, TAP_EXIT1_IR, TAP_PAUSE_IR, TAP_EXIT2_IR, TAP_UPDATE_IR};
  endfunction

  function automatic bit in_dr_scan(input tap_state_e state);
    return state inside {TAP_SHIFT_DR, TAP_EXIT1_DR, TAP_PAUSE_DR, TAP_EXIT2_DR, TAP_UPDATE_DR};
  endfunction

  task automatic compare_now(input string where);
    tap_state_e expected_state;
    expected_state = model.state;
    checks_done++;
    if (tck_rst_n !== (trst_n & por_n)) fail($sformatf("%s: tck_rst_n %b", where, tck_rst_n));
    if (tap_bus.state !== expected_state) begin
      fail($sformatf(
           "%s: state %s, model %s",
           where,
           ref_state_name(
               tap_bus.state
           ),
           ref_state_name(
               expected_state
           )
           ));
    end
    if (tap_bus.tdi !== tdi) fail($sformatf("%s: tap.tdi %b, pin %b", where, tap_bus.tdi, tdi));
    if (tap_bus.test_logic_reset !== (expected_state == TAP_TEST_LOGIC_RESET)
        || tap_bus.run_test_idle !== (expected_state == TAP_RUN_TEST_IDLE)
        || tap_bus.capture_dr !== (expected_state == TAP_CAPTURE_DR)
        || tap_bus.shift_dr !== (expected_state == TAP_SHIFT_DR)
        || tap_bus.update_dr !== (expected_state == TAP_UPDATE_DR)
        || tap_bus.capture_ir !== (expected_state == TAP_CAPTURE_IR)
        || tap_bus.shift_ir !== (expected_state == TAP_SHIFT_IR)
        || tap_bus.update_ir !== (expected_state == TAP_UPDATE_IR)) begin
      fail($sformatf("%s: state levels wrong in %s", where, ref_state_name(expected_state)));
    end
    if (!same_decode(tap_bus.cur, model.cur)) begin
      fail($sformatf("%s: cur %s, model %s", where, show(tap_bus.cur), show(model.cur)));
    end
    if (in_ir_scan(expected_state)) begin
      if (ir_tdo !== model.ir_tdo()) begin
        fail($sformatf("%s: ir_tdo %b, model %b", where, ir_tdo, model.ir_tdo()));
      end
    end
    if (expected_state == TAP_UPDATE_IR) begin
      if (!same_decode(tap_bus.next, model.next_instr())) begin
        fail($sformatf(
             "%s: next %s, model %s (IR shift %b)",
             where,
             show(
                 tap_bus.next
             ),
             show(
                 model.next_instr()
             ),
             model.ir_shift
             ));
      end
    end
    if (in_dr_scan(expected_state) && model.cur.dr_sel == DR_BYPASS) begin
      if (bypass_tdo !== model.bypass_tdo()) begin
        fail($sformatf("%s: bypass_tdo %b, model %b", where, bypass_tdo, model.bypass_tdo()));
      end
    end
    if (in_dr_scan(expected_state) && model.cur.dr_sel == DR_IDCODE) begin
      if (idcode_tdo !== model.idcode_tdo()) begin
        fail($sformatf("%s: idcode_tdo %b, model %b", where, idcode_tdo, model.idcode_tdo()));
      end
    end
  endtask

  // Every comparison and every TCK period runs in one process of its own below, reached through
  // a zero-time request, so that the simulator compiles its body once instead of at every call.
  bit compare_busy = 1'b0;
  string compare_where;
  task automatic compare(input string where);
    compare_where = where;
    compare_busy  = 1'b1;
    wait (!compare_busy);
  endtask

  initial begin
    forever begin
      wait (compare_busy);
      compare_now(compare_where);
      compare_busy = 1'b0;
    end
  end

  // ------------------------------------------------------------------
  // Pin-level stimulus
  // ------------------------------------------------------------------
  // One TCK period: inputs set while TCK is low, rising edge, falling edge.
  bit   cycle_busy = 1'b0;
  logic cycle_tms;
  logic cycle_tdi;
  task automatic tck_cycle(input logic tms_value, input logic tdi_value);
    cycle_tms  = tms_value;
    cycle_tdi  = tdi_value;
    cycle_busy = 1'b1;
    wait (!cycle_busy);
  endtask

  initial begin
    forever begin
      wait (cycle_busy);
      tck_cycle_now(cycle_tms, cycle_tdi);
      cycle_busy = 1'b0;
    end
  end

  task automatic tck_cycle_now(input logic tms_value, input logic tdi_value);
    tms = tms_value;
    tdi = tdi_value;
    #(HALF_PHASE);
    compare("before rise");
    model.rise(tms, tdi, ir_persist, ir_engine_busy, ir_engine_error);
    tck = 1'b1;
    #1ns;
    compare("after rise");
    #(2 * HALF_PHASE - 2ns);
    compare("before fall");
    model.fall();
    tck = 1'b0;
    #1ns;
    compare("after fall");
    #(HALF_PHASE - 1ns);
  endtask

  // Asynchronous reset in the low phase, no TCK edge; TMS held high at the release.
  task automatic async_reset_pulse(input bit use_por);
    tms = 1'b1;
    #2ns;
    if (use_por) por_n = 1'b0;
    else trst_n = 1'b0;
    model.async_reset();
    #3ns;
    compare(use_por ? "under POR" : "under TRST*");
    #5ns;
    if (use_por) por_n = 1'b1;
    else trst_n = 1'b1;
    #2ns;
    compare("after reset release");
  endtask

  // The same with TCK stopped high: the rising edge into `target` is given, then the reset is
  // asserted and released in the high phase, and the falling edge follows in Test-Logic-Reset.
  task automatic async_reset_tck_high(input tap_state_e target, input bit use_por);
    tap_state_e from_state;
    logic tms_into;
    from_state = target;
    tms_into   = 1'b0;
    for (int state_index = 15; state_index >= 0; state_index--) begin
      for (int tms_value = 1; tms_value >= 0; tms_value--) begin
        if (tap_next(tap_state_e'(state_index), 1'(tms_value)) == target) begin
          from_state = tap_state_e'(state_index);
          tms_into   = 1'(tms_value);
        end
      end
    end
    goto_state(from_state);
    tms = tms_into;
    #(HALF_PHASE);
    compare("before rise");
    model.rise(tms, tdi, ir_persist, ir_engine_busy, ir_engine_error);
    tck = 1'b1;
    #2ns;
    if (tap_bus.state !== target)
      fail($sformatf("TCK-high reset: not in %s", ref_state_name(target)));
    tms = 1'b1;
    if (use_por) por_n = 1'b0;
    else trst_n = 1'b0;
    model.async_reset();
    #3ns;
    compare(use_por ? "under POR, TCK high" : "under TRST*, TCK high");
    #5ns;
    if (use_por) por_n = 1'b1;
    else trst_n = 1'b1;
    #2ns;
    compare("after reset release, TCK high");
    #(2 * HALF_PHASE - 12ns);
    model.fall();
    tck = 1'b0;
    #1ns;
    compare("after fall");
    #(HALF_PHASE - 1ns);
  endtask

  // Shortest TMS path between two states, by breadth-first search over the model's graph.
  function automatic void find_path(input tap_state_e from, input tap_state_e to,
                                    output logic path[$]);
    tap_state_e queue[$];
    tap_state_e parent[16];
    logic via[16];
    bit seen[16];
    path.delete();
    foreach (seen[index]) seen[index] = 1'b0;
    seen[from] = 1'b1;
    queue.push_back(from);
    while (queue.size() > 0) begin
      tap_state_e here;
      here = queue.pop_front();
      if (here == to) break;
      for (int tms_value = 0; tms_value < 2; tms_value++) begin
        tap_state_e there;
        there = tap_next(here, 1'(tms_value));
        if (!seen[there]) begin
          seen[there] = 1'b1;
          parent[there] = here;
          via[there] = 1'(tms_value);
          queue.push_back(there);
        end
      end
    end
    for (tap_state_e walk = to; walk != from; walk = parent[walk]) path.push_front(via[walk]);
  endfunction

  bit goto_busy = 1'b0;
  tap_state_e goto_target;
  task automatic goto_state(input tap_state_e target);
    goto_target = target;
    goto_busy   = 1'b1;
    wait (!goto_busy);
  endtask

  initial begin
    forever begin
      wait (goto_busy);
      goto_state_now(goto_target);
      goto_busy = 1'b0;
    end
  end

  task automatic goto_state_now(input tap_state_e target);
    logic path[$];
    find_path(model.state, target, path);
    foreach (path[step]) tck_cycle(path[step], 1'b0);
    if (tap_bus.state !== target) fail($sformatf("could not reach %s", ref_state_name(target)));
  endtask

  // Scan an instruction; stops in Exit1-IR so that the caller sees Update-IR.
  task automatic scan_ir_to_exit1(input logic [MAX_IR_LEN-1:0] opcode,
                                  output logic [MAX_IR_LEN-1:0] captured);
    goto_state(TAP_SHIFT_IR);
    captured = '0;
    for (int bit_index = 0; bit_index < int'(IR_LEN); bit_index++) begin
      captured[bit_index] = ir_tdo;
      tck_cycle(bit_index == int'(IR_LEN) - 1, opcode[bit_index]);
    end
  endtask

  task automatic load_ir(input logic [MAX_IR_LEN-1:0] opcode);
    logic [MAX_IR_LEN-1:0] captured;
    scan_ir_to_exit1(opcode, captured);
    tck_cycle(1'b1, 1'b0);  // Exit1-IR -> Update-IR
    tck_cycle(1'b0, 1'b0);  // Update-IR -> Run-Test/Idle, cur loaded at the fall
  endtask

  // Shift a DR scan of the given length from Run-Test/Idle; returns the bits shifted out.
  task automatic scan_dr(input int unsigned length, input logic [127:0] data_in,
                         output logic [127:0] data_out);
    goto_state(TAP_SHIFT_DR);
    data_out = '0;
    for (int bit_index = 0; bit_index < int'(length); bit_index++) begin
      data_out[bit_index] = (model.cur.dr_sel == DR_IDCODE) ? idcode_tdo : bypass_tdo;
      tck_cycle(bit_index == int'(length) - 1, data_in[bit_index]);
    end
    tck_cycle(1'b1, 1'b0);  // Exit1-DR -> Update-DR
    tck_cycle(1'b0, 1'b0);  // Update-DR -> Run-Test/Idle
  endtask

  task automatic start_test(input int unsigned limit);
    tck = 1'b0;
    tms = 1'b1;
    tdi = 1'b0;
    ir_persist = 1'b0;
    ir_engine_busy = 1'b0;
    ir_engine_error = 1'b0;
    trst_n = 1'b1;
    por_n = 1'b1;
    tck_cycles = 0;
    watchdog_limit = limit;
    #5ns;
    async_reset_pulse(1'b0);
  endtask

  // ------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------
  // Every state with TMS 0 and with TMS 1, against the model's table.
  task automatic test_state_table();
    start_test(2000);
    for (int state_index = 0; state_index < 16; state_index++) begin
      for (int tms_value = 0; tms_value < 2; tms_value++) begin
        tap_state_e expected;
        goto_state(tap_state_e'(state_index));
        expected = tap_next(tap_state_e'(state_index), 1'(tms_value));
        tck_cycle(1'(tms_value), 1'b0);
        if (tap_bus.state !== expected) begin
          fail($sformatf(
               "%s with TMS %0d gave %s, expected %s",
               ref_state_name(
                   tap_state_e'(state_index)
               ),
               tms_value,
               ref_state_name(
                   tap_bus.state
               ),
               ref_state_name(
                   expected
               )
               ));
        end
      end
    end
  endtask

  // TRST* and POR in every state: Test-Logic-Reset and IDCODE with no TCK edge.
  task automatic test_reset_every_state();
    start_test(4000);
    for (int use_por = 0; use_por < 2; use_por++) begin
      for (int state_index = 0; state_index < 16; state_index++) begin
        load_ir(decoder.opcode_of(INSTR_EXTEST));
        goto_state(tap_state_e'(state_index));
        async_reset_pulse(use_por != 0);
        if (tap_bus.state !== TAP_TEST_LOGIC_RESET || tap_bus.cur.instr !== INSTR_IDCODE) begin
          fail($sformatf(
               "reset in %s left state %s instr %0d",
               ref_state_name(
                   tap_state_e'(state_index)
               ),
               ref_state_name(
                   tap_bus.state
               ),
               tap_bus.cur.instr
               ));
        end
      end
    end
  endtask

  // TRST* and POR with TCK stopped high, in every state.
  task automatic test_reset_tck_high();
    start_test(4000);
    for (int use_por = 0; use_por < 2; use_por++) begin
      for (int state_index = 0; state_index < 16; state_index++) begin
        load_ir(decoder.opcode_of(INSTR_CLAMP));
        async_reset_tck_high(tap_state_e'(state_index), use_por != 0);
        if (tap_bus.state !== TAP_TEST_LOGIC_RESET || tap_bus.cur.instr !== INSTR_IDCODE) begin
          fail($sformatf(
               "reset with TCK high in %s left state %s instr %0d",
               ref_state_name(
                   tap_state_e'(state_index)
               ),
               ref_state_name(
                   tap_bus.state
               ),
               tap_bus.cur.instr
               ));
        end
      end
    end
  endtask

  // Five TMS-high edges reach Test-Logic-Reset from every state, and the falling edge of the
  // fifth makes IDCODE current.
  task automatic test_tms_reset_every_state();
    start_test(4000);
    for (int state_index = 0; state_index < 16; state_index++) begin
      load_ir(decoder.opcode_of(INSTR_SAMPLE_PRELOAD));
      goto_state(tap_state_e'(state_index));
      for (int edge_index = 0; edge_index < 5; edge_index++) tck_cycle(1'b1, 1'($urandom));
      if (tap_bus.state !== TAP_TEST_LOGIC_RESET) begin
        fail($sformatf(
             "five TMS-high edges from %s left %s",
             ref_state_name(
                 tap_state_e'(state_index)
             ),
             ref_state_name(
                 tap_bus.state
             )
             ));
      end
      if (!same_decode(tap_bus.cur, decoder.decode(decoder.opcode_of(INSTR_IDCODE)))) begin
        fail($sformatf(
             "IDCODE not current after TMS reset from %s: %s",
             ref_state_name(
                 tap_state_e'(state_index)
             ),
             show(
                 tap_bus.cur
             )
             ));
      end
      goto_state(TAP_RUN_TEST_IDLE);
    end
  endtask

  // The current instruction moves only at the falling edge in Update-IR: a scan with a pause in
  // the middle, both exits from Update-IR, and Update-IR reached straight from Capture-IR.
  task automatic expect_cur(input decoded_instr_t expected, input string where);
    if (!same_decode(tap_bus.cur, expected)) begin
      fail($sformatf("%s: cur %s, expected %s", where, show(tap_bus.cur), show(expected)));
    end
  endtask

  task automatic test_ir_update_edge();
    decoded_instr_t held;
    decoded_instr_t loaded;
    logic [MAX_IR_LEN-1:0] opcode;
    start_test(2000);
    for (int exit_tms = 0; exit_tms < 2; exit_tms++) begin
      load_ir(decoder.opcode_of(INSTR_EXTEST));
      held   = decoder.decode(decoder.opcode_of(INSTR_EXTEST));
      opcode = decoder.opcode_of((exit_tms == 0) ? INSTR_CLAMP : INSTR_HIGHZ);
      loaded = decoder.decode(opcode);
      goto_state(TAP_SHIFT_IR);
      // First half of the opcode, leaving Shift-IR with the last of those bits.
      for (int bit_index = 0; bit_index < 2; bit_index++) begin
        tck_cycle(bit_index == 1, opcode[bit_index]);
        expect_cur(held, "first half of Shift-IR");
      end
      tck_cycle(1'b0, 1'b0);  // Exit1-IR -> Pause-IR
      repeat (3) tck_cycle(1'b0, 1'b1);  // Pause-IR holds
      expect_cur(held, "Pause-IR");
      tck_cycle(1'b1, 1'b0);  // Pause-IR -> Exit2-IR
      tck_cycle(1'b0, 1'b0);  // Exit2-IR -> Shift-IR, no shift on this edge
      expect_cur(held, "Exit2-IR");
      for (int bit_index = 2; bit_index < int'(IR_LEN); bit_index++) begin
        tck_cycle(bit_index == int'(IR_LEN) - 1, opcode[bit_index]);
        expect_cur(held, "second half of Shift-IR");
      end
      // Exit1-IR -> Update-IR: the rising edge and the high phase keep the old instruction.
      tms = 1'b1;
      #(HALF_PHASE);
      model.rise(tms, tdi, ir_persist, ir_engine_busy, ir_engine_error);
      tck = 1'b1;
      #1ns;
      compare("Update-IR after rise");
      expect_cur(held, "Update-IR after the rising edge");
      if (!same_decode(tap_bus.next, loaded)) fail("next is not the shifted opcode in Update-IR");
      #(2 * HALF_PHASE - 2ns);
      expect_cur(held, "Update-IR just before the falling edge");
      model.fall();
      tck = 1'b0;
      #1ns;
      expect_cur(loaded, "Update-IR after the falling edge");
      #(HALF_PHASE - 1ns);
      // Leave Update-IR to Run-Test/Idle or to Select-DR-Scan, and back to Run-Test/Idle through
      // a DR scan (the shortest path from Select-DR-Scan passes Test-Logic-Reset).
      tck_cycle(1'(exit_tms), 1'b0);
      expect_cur(loaded, "after Update-IR");
      if (exit_tms == 1) tck_cycle(1'b0, 1'b0);  // Select-DR-Scan -> Capture-DR
      goto_state(TAP_RUN_TEST_IDLE);
      repeat (2) tck_cycle(1'b0, 1'b0);
      expect_cur(loaded, "Run-Test/Idle after Update-IR");
    end
    // Capture-IR, Exit1-IR, Update-IR with no shift: the captured pattern becomes the
    // instruction (the model decodes it), still only at the falling edge.
    load_ir(decoder.opcode_of(INSTR_EXTEST));
    goto_state(TAP_EXIT1_IR);
    expect_cur(decoder.decode(decoder.opcode_of(INSTR_EXTEST)), "Exit1-IR without shift");
    tck_cycle(1'b1, 1'b0);
    tck_cycle(1'b0, 1'b0);
    expect_cur(decoder.decode(ref_ir_capture(IR_LEN, ir_persist, ir_engine_busy, ir_engine_error)),
               "Update-IR of the capture value");
  endtask

  // Every opcode whose instruction selects BYPASS or IDCODE, measured through the unit's serial
  // outputs: BYPASS-class opcodes (every unknown one included) are one bit that captures 0,
  // IDCODE is 32 bits with bit 0 set. The other registers sit outside the unit.
  task automatic test_dr_length_all();
    int unsigned measured;
    start_test(NUM_OPCODES * 120 + 400);
    measured = 0;
    for (int opcode = 0; opcode < int'(NUM_OPCODES); opcode++) begin
      decoded_instr_t expected;
      logic [127:0] data_in;
      logic [127:0] data_out;
      expected = decoder.decode(MAX_IR_LEN'(opcode));
      load_ir(MAX_IR_LEN'(opcode));
      data_in = {$urandom, $urandom, $urandom, $urandom};
      if (expected.dr_sel == DR_BYPASS) begin
        scan_dr(24, data_in, data_out);
        if (data_out[0] !== 1'b0)
          fail($sformatf("opcode %b: BYPASS captured %b", opcode[IR_LEN-1:0], data_out[0]));
        if (data_out[23:1] !== data_in[22:0]) begin
          fail($sformatf(
               "opcode %b: not a one-bit register: in %h out %h",
               opcode[IR_LEN-1:0],
               data_in[22:0],
               data_out[23:1]
               ));
        end
        measured++;
      end else if (expected.dr_sel == DR_IDCODE) begin
        scan_dr(56, data_in, data_out);
        if (data_out[31:0] !== (IDCODE_VALUE | 32'h1)) begin
          fail($sformatf("opcode %b: IDCODE %h", opcode[IR_LEN-1:0], data_out[31:0]));
        end
        if (data_out[55:32] !== data_in[23:0]) begin
          fail($sformatf("opcode %b: IDCODE register is not 32 bits", opcode[IR_LEN-1:0]));
        end
        measured++;
      end
    end
    // Every opcode but the four that select a register outside the unit and the extensions.
    if (measured != NUM_OPCODES - 4 - EXT_COUNT) fail($sformatf("%0d opcodes measured", measured));
  endtask

  // Five TMS-high edges reach Test-Logic-Reset from the random power-up state.
  task automatic test_tms_reset();
    tck = 1'b0;
    tms = 1'b1;
    tdi = 1'b0;
    ir_persist = 1'b0;
    ir_engine_busy = 1'b0;
    ir_engine_error = 1'b0;
    trst_n = 1'b1;
    por_n = 1'b1;
    tck_cycles = 0;
    watchdog_limit = 100;
    #5ns;
    for (int edge_index = 0; edge_index < 5; edge_index++) begin
      #(HALF_PHASE);
      tck = 1'b1;
      #(2 * HALF_PHASE);
      tck = 1'b0;
      #(HALF_PHASE);
    end
    if (tap_bus.state !== TAP_TEST_LOGIC_RESET) begin
      fail($sformatf("five TMS-high edges left %s", ref_state_name(tap_bus.state)));
    end
    if (tap_bus.cur.instr !== INSTR_IDCODE || tap_bus.cur.dr_sel !== DR_IDCODE) begin
      fail("IDCODE not current after a falling edge in Test-Logic-Reset");
    end
    model.state = TAP_TEST_LOGIC_RESET;
    model.cur   = decoder.decode(decoder.opcode_of(INSTR_IDCODE));
    for (int cycle = 0; cycle < 20; cycle++) tck_cycle(1'($urandom_range(1)), 1'b0);
  endtask

  // Capture-IR: 01 in the low bits, then persist, engine busy, engine error, zeros above.
  task automatic test_ir_capture();
    start_test(2000);
    for (int status = 0; status < 8; status++) begin
      logic [MAX_IR_LEN-1:0] captured;
      logic [MAX_IR_LEN-1:0] expected;
      ir_persist = status[0];
      ir_engine_busy = status[1];
      ir_engine_error = status[2];
      expected = ref_ir_capture(IR_LEN, status[0], status[1], status[2]);
      goto_state(TAP_CAPTURE_IR);
      tck_cycle(1'b0, 1'b0);  // the capture edge
      // The status inputs are sampled at the capture edge only.
      ir_persist = !status[0];
      ir_engine_busy = !status[1];
      ir_engine_error = !status[2];
      captured = '0;
      for (int bit_index = 0; bit_index < int'(IR_LEN); bit_index++) begin
        captured[bit_index] = ir_tdo;
        tck_cycle(bit_index == int'(IR_LEN) - 1, 1'b1);
      end
      if (captured !== expected) begin
        fail($sformatf("status %03b: IR captured %b, expected %b", status, captured, expected));
      end
      if (captured[1:0] !== 2'b01) fail("IR capture low bits are not 01");
      tck_cycle(1'b1, 1'b0);
      tck_cycle(1'b0, 1'b0);
    end
  endtask

  // Every opcode: next in Update-IR, cur only after the falling edge.
  task automatic test_decode_all();
    decoded_instr_t bypass_decode;
    start_test(NUM_OPCODES * 40 + 200);
    // The design's own decode of the BYPASS opcode: every unknown opcode must equal it bit for bit.
    load_ir(decoder.opcode_of(INSTR_BYPASS));
    bypass_decode = tap_bus.cur;
    for (int opcode = 0; opcode < int'(NUM_OPCODES); opcode++) begin
      logic [MAX_IR_LEN-1:0] captured;
      decoded_instr_t expected;
      expected = decoder.decode(MAX_IR_LEN'(opcode));
      scan_ir_to_exit1(MAX_IR_LEN'(opcode), captured);
      // Rising edge into Update-IR and the falling edge in it (the high phase is compared with
      // the model by tck_cycle: cur may not move before the fall).
      tck_cycle(1'b1, 1'b0);
      if (!same_decode(tap_bus.next, expected)) begin
        fail($sformatf(
             "opcode %b: next %s, expected %s",
             opcode[IR_LEN-1:0],
             show(
                 tap_bus.next
             ),
             show(
                 expected
             )
             ));
      end
      if (!same_decode(tap_bus.cur, expected)) begin
        fail($sformatf(
             "opcode %b: cur %s, expected %s", opcode[IR_LEN-1:0], show(tap_bus.cur), show(expected)
             ));
      end
      if (expected.instr == INSTR_BYPASS && tap_bus.cur !== bypass_decode) begin
        fail($sformatf("opcode %b does not decode exactly as BYPASS", opcode[IR_LEN-1:0]));
      end
      if (expected.instr != INSTR_EXT && tap_bus.cur.dr_sel !== ref_instr_dr(expected.instr)) begin
        fail($sformatf("opcode %b: DR select %0d", opcode[IR_LEN-1:0], tap_bus.cur.dr_sel));
      end
      if (expected.instr != INSTR_EXT && tap_bus.cur.pin_class !== ref_instr_class(
              expected.instr
          )) begin
        fail($sformatf("opcode %b: pin class %0d", opcode[IR_LEN-1:0], tap_bus.cur.pin_class));
      end
      tck_cycle(1'b0, 1'b0);  // Update-IR -> Run-Test/Idle
    end
  endtask

  // IDCODE after TRST*: 32 bits, bit 0 forced to 1, and the register is 32 long.
  task automatic test_idcode_register();
    logic [127:0] data_out;
    logic [127:0] data_in;
    logic [ 31:0] expected;
    start_test(2000);
    expected = IDCODE_VALUE | 32'h1;
    data_in  = {$urandom, $urandom, $urandom, $urandom};
    goto_state(TAP_RUN_TEST_IDLE);
    scan_dr(64, data_in, data_out);
    if (data_out[31:0] !== expected) begin
      fail($sformatf("IDCODE read %h, expected %h", data_out[31:0], expected));
    end
    if (data_out[63:32] !== data_in[31:0]) begin
      fail($sformatf("IDCODE register is not 32 bits: %h after %h", data_out[63:32], data_in[31:0]
           ));
    end
    // Capture reloads the value; the shifted-in data never reaches an update stage.
    scan_dr(32, data_in, data_out);
    if (data_out[31:0] !== expected) fail("IDCODE not recaptured");
    // After another instruction, Test-Logic-Reset by TMS makes IDCODE current again.
    load_ir(decoder.opcode_of(INSTR_SAMPLE_PRELOAD));
    goto_state(TAP_TEST_LOGIC_RESET);
    tck_cycle(1'b1, 1'b0);
    goto_state(TAP_RUN_TEST_IDLE);
    scan_dr(32, data_in, data_out);
    if (data_out[31:0] !== expected) fail("IDCODE not current after Test-Logic-Reset by TMS");
  endtask

  // BYPASS and an unknown opcode: one bit, captures 0.
  task automatic test_bypass_register();
    logic [127:0] data_out;
    logic [127:0] data_in;
    logic [MAX_IR_LEN-1:0] unknown;
    start_test(2000);
    unknown = '0;
    for (int opcode = 0; opcode < int'(NUM_OPCODES); opcode++) begin
      if (decoder.decode(
              MAX_IR_LEN'(opcode)
          ).instr == INSTR_BYPASS && MAX_IR_LEN'(opcode) != decoder.opcode_of(
              INSTR_BYPASS
          )) begin
        unknown = MAX_IR_LEN'(opcode);
      end
    end
    for (int pass_index = 0; pass_index < 2; pass_index++) begin
      load_ir(pass_index == 0 ? decoder.opcode_of(INSTR_BYPASS) : unknown);
      data_in = {$urandom, $urandom, $urandom, $urandom};
      scan_dr(40, data_in, data_out);
      if (data_out[0] !== 1'b0) fail("BYPASS did not capture 0");
      if (data_out[39:1] !== data_in[38:0]) begin
        fail($sformatf("BYPASS is not a one-bit delay: in %h out %h", data_in[38:0], data_out[39:1]
             ));
      end
    end
  endtask

  // The IR update stage: IDCODE under TRST*, and at the falling edge in Test-Logic-Reset.
  task automatic test_ir_reset();
    start_test(2000);
    load_ir(decoder.opcode_of(INSTR_CLAMP));
    if (tap_bus.cur.instr !== INSTR_CLAMP) fail("CLAMP not loaded");
    async_reset_pulse(1'b0);
    if (tap_bus.cur.instr !== INSTR_IDCODE) fail("TRST* did not make IDCODE current");
    goto_state(TAP_RUN_TEST_IDLE);
    load_ir(decoder.opcode_of(INSTR_HIGHZ));
    goto_state(TAP_SELECT_IR_SCAN);
    // Rising edge into Test-Logic-Reset: cur holds until the falling edge.
    tms = 1'b1;
    #(HALF_PHASE);
    model.rise(tms, tdi, ir_persist, ir_engine_busy, ir_engine_error);
    tck = 1'b1;
    #1ns;
    compare("entered Test-Logic-Reset");
    if (tap_bus.cur.instr !== INSTR_HIGHZ) fail("cur changed at the rising edge into TLR");
    #(2 * HALF_PHASE - 1ns);
    model.fall();
    tck = 1'b0;
    #1ns;
    compare("first fall in Test-Logic-Reset");
    if (tap_bus.cur.instr !== INSTR_IDCODE) fail("TLR falling edge did not load IDCODE");
    #(HALF_PHASE - 1ns);
  endtask

  // Random TMS walks with TRST*/POR at random points, status inputs at random.
  task automatic test_random_walk();
    int unsigned seed;
    start_test(12000);
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int cycle = 0; cycle < 10000; cycle++) begin
      int unsigned roll;
      roll = $urandom_range(999);
      ir_persist = 1'($urandom);
      ir_engine_busy = 1'($urandom);
      ir_engine_error = 1'($urandom);
      if (roll < 3) async_reset_pulse(1'b0);
      else if (roll < 5) async_reset_pulse(1'b1);
      // TMS high a third of the time keeps the walk moving through every state.
      tck_cycle($urandom_range(2) == 0, 1'($urandom));
    end
    if (checks_done < 40000) fail("too few comparisons");
  endtask

  initial begin
    decoder = new(IR_LEN);
    decoder.set_opcode(INSTR_BYPASS, MAX_IR_LEN'(OP_BYPASS));
    decoder.set_opcode(INSTR_IDCODE, MAX_IR_LEN'(OP_IDCODE));
    decoder.set_opcode(INSTR_SAMPLE_PRELOAD, MAX_IR_LEN'(OP_SAMPLE_PRELOAD));
    decoder.set_opcode(INSTR_EXTEST, MAX_IR_LEN'(OP_EXTEST));
    decoder.set_opcode(INSTR_CLAMP, MAX_IR_LEN'(OP_CLAMP));
    decoder.set_opcode(INSTR_HIGHZ, MAX_IR_LEN'(OP_HIGHZ));
    decoder.set_opcode(INSTR_CLAMP_HOLD, MAX_IR_LEN'(OP_CLAMP_HOLD));
    decoder.set_opcode(INSTR_CLAMP_RELEASE, MAX_IR_LEN'(OP_CLAMP_RELEASE));
    decoder.set_opcode(INSTR_INIT_SETUP, MAX_IR_LEN'(OP_INIT_SETUP));
    decoder.set_opcode(INSTR_INIT_RUN, MAX_IR_LEN'(OP_INIT_RUN));
    decoder.set_opcode(INSTR_IC_RESET, MAX_IR_LEN'(OP_IC_RESET));
    decoder.ext_count = EXT_COUNT;
    for (int ext = 0; ext < int'(EXT_COUNT); ext++) begin
      decoder.set_ext(ext, MAX_IR_LEN'(EXT_OPCODES[ext*IR_LEN+:IR_LEN]),
                      pin_class_e'(EXT_PIN_CLASS[ext*2+:2]));
    end
    model = new(decoder, IDCODE_VALUE);
    checks_done = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    case (test_name)
      "state_table":           test_state_table();
      "reset_every_state":     test_reset_every_state();
      "tms_reset":             test_tms_reset();
      "ir_capture":            test_ir_capture();
      "decode_all":            test_decode_all();
      "idcode_register":       test_idcode_register();
      "bypass_register":       test_bypass_register();
      "ir_reset":              test_ir_reset();
      "random_walk":           test_random_walk();
      "reset_tck_high":        test_reset_tck_high();
      "tms_reset_every_state": test_tms_reset_every_state();
      "ir_update_edge":        test_ir_update_edge();
      "dr_length_all":         test_dr_length_all();
      "all": begin
        test_tms_reset();
        test_state_table();
        test_reset_every_state();
        test_ir_capture();
        test_decode_all();
        test_idcode_register();
        test_bypass_register();
        test_ir_reset();
        test_random_walk();
        test_reset_tck_high();
        test_tms_reset_every_state();
        test_ir_update_edge();
        test_dr_length_all();
      end
      default:                 fail("unknown test");
    endcase
    $display("PASS %s.%s", TB_NAME, test_name);
    $finish;
  end

endmodule

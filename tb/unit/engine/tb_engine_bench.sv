`timescale 1ns / 1ps
// Unit bench of the INIT_RUN engine with the INIT_DATA register and program store: a testbench TAP
// drives vc_tap_if, INIT_DATA and ENGINE_STATUS are scanned through their serial outputs, and the
// drive, field-write and reset-request ports are compared with the reference model at every edge.
module tb_engine_bench
  import vc_pkg::*;
  import vc_ref_engine_pkg::*;
#(
    parameter string TB_NAME = "tb_engine",
    parameter int unsigned NUM_PINS = NUM_PINS_DEFAULT,
    parameter int unsigned PINS_PER_CTRL = PINS_PER_CTRL_DEFAULT,
    parameter int unsigned NUM_FIELDS = NUM_FIELDS_DEFAULT,
    parameter logic [NUM_FIELDS*FIELD_W-1:0] FIELD_RESET = FIELD_RESET_DEFAULT,
    parameter int unsigned CMD_DEPTH = CMD_DEPTH_DEFAULT
);

  localparam int unsigned NUM_GROUPS = (NUM_PINS + PINS_PER_CTRL - 1) / PINS_PER_CTRL;
  localparam realtime HALF_PERIOD = 20.0;
  localparam int unsigned IR_SHIFTS = IR_LEN_DEFAULT;
  localparam longint unsigned DEFAULT_WATCHDOG = 400_000;
  localparam realtime FALL_SETTLE = 1.0;
  localparam int unsigned BLOCK_STEP = CMD_DEPTH / 4;  // program blocks of the no-bubble test

  // ---------------------------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------------------------
  logic                                    tck;
  logic                                    tms;
  logic                                    tdi;
  logic                                    trst_n;
  logic                                    por_n;
  logic                                    tck_rst_n;
  decoded_instr_t                          ir_next;
  logic           [          NUM_PINS-1:0] pad_in;
  logic                                    rst_busy_in;
  logic           [NUM_FIELDS*FIELD_W-1:0] fields;
  logic                                    init_data_tdo;
  logic                                    status_tdo;
  logic                                    engine_busy;
  logic                                    engine_error;

  assign tck_rst_n = trst_n & por_n;

  vc_tap_if tap_bus ();
  vc_prog_if prog ();
  vc_drive_if drive ();
  vc_rst_req_if rst_req ();

  assign rst_req.busy = rst_busy_in;

  vc_tb_tap_drv u_tap_drv (
      .tck    (tck),
      .tms    (tms),
      .tdi    (tdi),
      .rst_n  (tck_rst_n),
      .ir_next(ir_next),
      .tap    (tap_bus.tap)
  );

  vc_init_data #(
      .NUM_FIELDS (NUM_FIELDS),
      .FIELD_RESET(FIELD_RESET),
      .CMD_DEPTH  (CMD_DEPTH)
  ) u_init_data (
      .tck      (tck),
      .tck_rst_n(tck_rst_n),
      .por_n    (por_n),
      .tap      (tap_bus.client),
      .prog     (prog.init_data),
      .fields   (fields),
      .tdo      (init_data_tdo)
  );

  vc_engine #(
      .NUM_PINS     (NUM_PINS),
      .PINS_PER_CTRL(PINS_PER_CTRL),
      .NUM_GROUPS   (NUM_GROUPS),
      .NUM_FIELDS   (NUM_FIELDS),
      .CMD_DEPTH    (CMD_DEPTH)
  ) u_engine (
      .tck      (tck),
      .tck_rst_n(tck_rst_n),
      .tap      (tap_bus.client),
      .prog     (prog.engine),
      .drive    (drive.engine),
      .rst_req  (rst_req.engine),
      .pad_in   (pad_in),
      .busy     (engine_busy),
      .error    (engine_error),
      .tdo      (status_tdo)
  );

  // ---------------------------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------------------------
  vc_ref_engine                      model;
  eng_step_t                         last_step;
  string                             test_name = "none";
  init_data_vec_t                    shift_reg;
  init_data_vec_t                    shift_mask;  // 1: bit not compared (rst_busy still settling)
  int unsigned                       shift_len;
  init_data_vec_t                    shifted_out;
  int unsigned                       shifted_count;
  logic            [   NUM_PINS-1:0] pad_drive;
  int unsigned                       busy_stable;
  longint unsigned                   tck_cycles;
  longint unsigned                   watchdog_limit;
  // Independent counts, kept by the bench from TAP state and instruction only
  longint unsigned                   idle_edges_since_arm;
  int unsigned                       drive_count;
  int unsigned                       fw_count;
  int unsigned                       pulse_count;
  // Effects the bench saw on the ports (for directed checks)
  logic            [GROUP_IDX_W-1:0] seen_drive_group;
  logic                              seen_drive_enable;
  logic            [            7:0] seen_drive_data;
  longint unsigned                   seen_drive_edge;
  longint unsigned                   seen_pulse_edge;

  bit                                trace_on;
  initial trace_on = $test$plusargs("VC_TRACE");

  function automatic void fail(input string reason);
    $display("FAIL %s.%s: %s", TB_NAME, test_name, reason);
    $fatal(1);
  endfunction

  function automatic string status_text(input eng_status_t value);
    return $sformatf(
        "state=%0d error=%0d pc=%0d halt=%02h fail=%04h past_end=%0b addr_range=%0b busy=%0b count=%0d",
        value.state,
        value.error,
        value.pc,
        value.halt_code,
        value.fail_word,
        value.past_end,
        value.addr_range,
        value.rst_busy,
        value.tck_count
    );
  endfunction

  function automatic logic [MAX_PINS-1:0] pads_wide();
    return {{(MAX_PINS - NUM_PINS) {1'b0}}, pad_in};
  endfunction

  // Everything the model knows is compared with the ports after each falling edge.
  task automatic compare_ports();
    eng_status_t expected;
    eng_status_t got;
    if (!tck_rst_n) return;
    if (drive.valid !== last_step.drive_valid) begin
      fail($sformatf(
           "drive.valid=%b, model %b (pc %0d word %04h)",
           drive.valid,
           last_step.drive_valid,
           last_step.exec_pc,
           last_step.word
           ));
    end
    if (last_step.drive_valid && (drive.group !== last_step.drive_group
        || drive.enable !== last_step.drive_enable || drive.data !== last_step.drive_data)) begin
      fail($sformatf(
           "DRIVE group=%0d enable=%b data=%02h, model %0d %b %02h",
           drive.group,
           drive.enable,
           drive.data,
           last_step.drive_group,
           last_step.drive_enable,
           last_step.drive_data
           ));
    end
    if (prog.fw_valid !== last_step.fw_valid) begin
      fail($sformatf(
           "fw_valid=%b, model %b (pc %0d word %04h)",
           prog.fw_valid,
           last_step.fw_valid,
           last_step.exec_pc,
           last_step.word
           ));
    end
    if (last_step.fw_valid && (prog.fw_index !== last_step.fw_index
        || prog.fw_value !== last_step.fw_value)) begin
      fail($sformatf(
           "field write %0d=%02h, model %0d=%02h",
           prog.fw_index,
           prog.fw_value,
           last_step.fw_index,
           last_step.fw_value
           ));
    end
    if (rst_req.pulse_req !== last_step.pulse_req) begin
      fail($sformatf(
           "pulse_req=%b, model %b (pc %0d word %04h)",
           rst_req.pulse_req,
           last_step.pulse_req,
           last_step.exec_pc,
           last_step.word
           ));
    end
    if (engine_busy !== model.running()) begin
      fail($sformatf("busy=%b, model state %0d", engine_busy, model.state));
    end
    if (engine_error !== (model.state == ENG_ERROR)) begin
      fail($sformatf("error=%b, model state %0d", engine_error, model.state));
    end
    expected = model.status(rst_busy_in);
    got = prog.status;
    if (busy_stable < 3) got.rst_busy = expected.rst_busy;
    if (got !== expected) begin
      fail($sformatf("status %s, model %s", status_text(got), status_text(expected)));
    end
    if (fields !== model.field_vector() [NUM_FIELDS*FIELD_W-1:0]) begin
      fail($sformatf("fields %h, model %h", fields, model.field_vector()));
    end
    if (prog.entry_pc !== model.entry_pc) begin
      fail($sformatf("entry_pc %0d, model %0d", prog.entry_pc, model.entry_pc));
    end
    if (prog.addr_range !== model.addr_range) begin
      fail($sformatf("addr_range %b, model %b", prog.addr_range, model.addr_range));
    end
  endtask

  // One TCK cycle: TMS/TDI (and any new pad value) before the rising edge. The work at each edge
  // (model step, TDO and port comparisons) runs in the edge processes below, so that this task
  // stays small: Verilator inlines every task call, and a large tick multiplies the build time.
  task automatic tick(input logic tms_value, input logic tdi_value);
    tms = tms_value;
    tdi = tdi_value;
    if (pad_in !== pad_drive) pad_in = pad_drive;
    #(HALF_PERIOD - 1.0);
    tck = 1'b1;
    #(HALF_PERIOD);
    tck = 1'b0;
    #(FALL_SETTLE + 0.5);
  endtask

  // Rising edge: the model acts in the TAP state before the edge, on the inputs set before it.
  // Reads of the design here see the values before the edge (its flops update afterwards).
  always @(posedge tck) begin
    if (tck_rst_n) rising_edge_work();
  end

  task automatic rising_edge_work();
    tap_state_e edge_state;
    logic       dut_tdo;
    edge_state = tap_bus.state;
    if (edge_state == TAP_SHIFT_DR && shift_len > 0) begin
      dut_tdo = (tap_bus.cur.dr_sel == DR_INIT_DATA) ? init_data_tdo : status_tdo;
      if (!shift_mask[0] && !$isunknown(shift_reg[0]) && dut_tdo !== shift_reg[0]) begin
        fail($sformatf(
             "TDO bit %0d of %s is %b, model %b",
             shifted_count,
             tap_bus.cur.dr_sel == DR_INIT_DATA ? "INIT_DATA" : "ENGINE_STATUS",
             dut_tdo,
             shift_reg[0]
             ));
      end
      shifted_out[shifted_count] = dut_tdo;
      shifted_count++;
    end
    if (edge_state == TAP_CAPTURE_DR) begin
      if (trace_on) begin
        $display("%0t trace: Capture-DR cur=%0d rst_busy_in=%b stable=%0d status.rst_busy=%b",
                 $time, model.cur, rst_busy_in, busy_stable, prog.status.rst_busy);
      end
      shifted_count = 0;
      shifted_out = '0;
      shift_len = 0;
      shift_mask = '0;
      if (model.cur == INSTR_INIT_SETUP) begin
        shift_reg = model.capture_init_data(rst_busy_in);
        shift_len = model.init_data_len();
        if (busy_stable < 3) shift_mask[ID_FIELDS_LSB+NUM_FIELDS*FIELD_W+39] = 1'b1;
      end else if (model.cur == INSTR_INIT_RUN) begin
        shift_reg = '0;
        shift_reg[STATUS_W-1:0] = model.status(rst_busy_in);
        shift_len = STATUS_W;
        if (busy_stable < 3) shift_mask[39] = 1'b1;
      end
    end else if (edge_state == TAP_SHIFT_DR && shift_len > 0) begin
      shift_reg = shift_reg >> 1;
      shift_reg[shift_len-1] = tdi;
      shift_mask = shift_mask >> 1;
    end
    if (edge_state == TAP_RUN_TEST_IDLE && model.cur == INSTR_INIT_RUN) idle_edges_since_arm++;
    if (edge_state == TAP_UPDATE_IR && model.cur == INSTR_INIT_RUN) idle_edges_since_arm = 0;
    last_step = model.rising_edge(edge_state, pads_wide());
    if (last_step.ambiguous) begin
      fail($sformatf(
           "bench error: BRANCH at pc %0d reads a pad that changed inside the %s",
           last_step.exec_pc,
           "synchronizer window"
           ));
    end
    tck_cycles++;
    if (busy_stable < 1000) busy_stable++;
    if (tck_cycles > watchdog_limit) fail($sformatf("watchdog: %0d TCK cycles", tck_cycles));
  endtask

  // Falling edge: once the design's falling-edge flops have settled, the model takes the same
  // edge and every port is compared.
  always @(negedge tck) begin
    #(FALL_SETTLE);
    if (tck_rst_n) falling_edge_work();
  end

  task automatic falling_edge_work();
    tap_state_e fall_state;
    fall_state = tap_bus.state;
    if (fall_state == TAP_UPDATE_DR && model.cur == INSTR_INIT_SETUP && shift_len > 0) begin
      model.update_init_data(shift_reg);
    end
    model.falling_edge(fall_state, ir_next.instr);
    if (drive.valid === 1'b1) begin
      drive_count++;
      seen_drive_group  = drive.group;
      seen_drive_enable = drive.enable;
      seen_drive_data   = drive.data;
      seen_drive_edge   = idle_edges_since_arm;
    end
    if (prog.fw_valid === 1'b1) fw_count++;
    if (rst_req.pulse_req === 1'b1) begin
      pulse_count++;
      seen_pulse_edge = idle_edges_since_arm;
    end
    compare_ports();
  endtask

  // IEEE 1149.1 TAP state diagram, for the bench's path search.
  function automatic tap_state_e tap_next_state(input tap_state_e current, input logic tms_value);
    case (current)
      TAP_TEST_LOGIC_RESET: return tms_value ? TAP_TEST_LOGIC_RESET : TAP_RUN_TEST_IDLE;
      TAP_RUN_TEST_IDLE:    return tms_value ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      TAP_SELECT_DR_SCAN:   return tms_value ? TAP_SELECT_IR_SCAN : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR:       return tms_value ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:         return tms_value ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:         return tms_value ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:         return tms_value ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:         return tms_value ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:        return tms_value ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      TAP_SELECT_IR_SCAN:   return tms_value ? TAP_TEST_LOGIC_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR:       return tms_value ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:         return tms_value ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:         return tms_value ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:         return tms_value ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:         return tms_value ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR:        return tms_value ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      default:              return TAP_TEST_LOGIC_RESET;
    endcase
  endfunction

  // First TMS value of a shortest path through the state diagram (relaxation back from the
  // target) that does not pass through Test-Logic-Reset, which would abort the engine: from
  // Select-DR-Scan the shortest way to Run-Test/Idle is through it. Pure and not inlined: it is
  // called from every goto_state.
  function automatic logic tms_toward(input tap_state_e from, input tap_state_e to);
    /* verilator no_inline_task */
    int distance[16];
    bit changed;
    tap_state_e successor;
    for (int index = 0; index < 16; index++) distance[index] = 99;
    distance[to] = 0;
    changed = 1'b1;
    while (changed) begin
      changed = 1'b0;
      for (int index = 0; index < 16; index++) begin
        if (index == int'(TAP_TEST_LOGIC_RESET) && to != TAP_TEST_LOGIC_RESET) continue;
        for (int tms_value = 0; tms_value < 2; tms_value++) begin
          successor = tap_next_state(tap_state_e'(index), logic'(tms_value));
          if (distance[successor] + 1 < distance[index]) begin
            distance[index] = distance[successor] + 1;
            changed = 1'b1;
          end
        end
      end
    end
    return (distance[tap_next_state(from, 1'b1)] < distance[tap_next_state(from, 1'b0)]);
  endfunction

  task automatic goto_state(input tap_state_e target);
    int unsigned steps;
    steps = 0;
    while (tap_bus.state != target && steps < 16) begin
      tick(tms_toward(tap_bus.state, target), 1'b0);
      steps++;
    end
    if (tap_bus.state != target) fail($sformatf("TAP did not reach %s", target.name()));
  endtask

  // Exactly `count` rising edges act in Run-Test/Idle; the last one leaves it for Select-DR-Scan.
  task automatic run_idle(input int unsigned count);
    if (count == 0) return;
    goto_state(TAP_RUN_TEST_IDLE);
    repeat (count - 1) tick(1'b0, 1'b0);
    tick(1'b1, 1'b0);
  endtask

  // `count` rising edges in Run-Test/Idle, staying there.
  task automatic idle_ticks(input int unsigned count);
    goto_state(TAP_RUN_TEST_IDLE);
    repeat (count) tick(1'b0, 1'b0);
  endtask

  task automatic test_logic_reset();
    repeat (5) tick(1'b1, 1'b0);
  endtask

  // Load an instruction; the testbench TAP takes its decode at the falling edge in Update-IR. Ends
  // in Update-IR, before the rising edge that arms or aborts the engine.
  task automatic load_instr(input instr_e instr);
    ir_next = decode_instr(instr);
    goto_state(TAP_SHIFT_IR);
    repeat (IR_SHIFTS - 1) tick(1'b0, 1'b0);
    tick(1'b1, 1'b0);
    tick(1'b1, 1'b0);
    if (tap_bus.state != TAP_UPDATE_IR) fail("IR scan did not reach Update-IR");
  endtask

  // A full DR scan of `len` bits from the present state, ending in Update-DR after its falling
  // edge, so that no Run-Test/Idle edge follows unless the test asks for one.
  task automatic scan_dr(input init_data_vec_t value, input int unsigned len,
                         output init_data_vec_t captured);
    goto_state(TAP_SHIFT_DR);
    for (int unsigned index = 0; index < len; index++) begin
      tick(index == len - 1, value[index]);
    end
    tick(1'b1, 1'b0);
    if (tap_bus.state != TAP_UPDATE_DR) fail("DR scan did not reach Update-DR");
    captured = shifted_out;
  endtask

  task automatic setup_scan(input init_data_vec_t value, output init_data_vec_t captured);
    if (model.cur != INSTR_INIT_SETUP) load_instr(INSTR_INIT_SETUP);
    scan_dr(value, model.init_data_len(), captured);
  endtask

  task automatic write_word(input int unsigned addr, input logic [CMD_W-1:0] cmd);
    init_data_vec_t captured;
    setup_scan(model.prog_write_vec(PROG_ADDR_W'(addr), cmd), captured);
  endtask

  // Readback: one scan moves the pointer, the next one captures the word at it.
  task automatic read_word(input int unsigned addr, output logic [CMD_W-1:0] cmd);
    init_data_vec_t captured;
    setup_scan(model.pointer_vec(PROG_ADDR_W'(addr)), captured);
    setup_scan(model.pointer_vec(PROG_ADDR_W'(addr)), captured);
    if (captured[ID_PROG_ADDR_LSB+:PROG_ADDR_W] !== PROG_ADDR_W'(addr)) begin
      fail($sformatf(
           "PROG_ADDR captured %0d, pointer %0d", captured[ID_PROG_ADDR_LSB+:PROG_ADDR_W], addr));
    end
    if (captured[ID_FIELD_WE_BIT] !== 1'b0 || captured[ID_PROG_WE_BIT] !== 1'b0) begin
      fail("FIELD_WE/PROG_WE not captured as 0");
    end
    cmd = captured[ID_PROG_WORD_LSB+:CMD_W];
  endtask

  task automatic load_program(input int unsigned start, input logic [CMD_W-1:0] words[$]);
    foreach (words[index]) write_word(start + index, words[index]);
  endtask

  // FIELD_WE scan: ENTRY_PC and every field (the fields keep the model's present values).
  task automatic set_entry(input int unsigned entry);
    init_data_vec_t captured;
    setup_scan(model.field_write_vec(PC_W'(entry), model.field_vector()), captured);
  endtask

  task automatic arm();
    load_instr(INSTR_INIT_RUN);
  endtask

  task automatic run_to_end(input longint unsigned limit);
    longint unsigned count;
    goto_state(TAP_RUN_TEST_IDLE);
    count = 0;
    while (model.running()) begin
      tick(1'b0, 1'b0);
      count++;
      if (count > limit) fail($sformatf("program still running after %0d edges", limit));
    end
    if (engine_busy !== 1'b0) fail("engine busy after the model stopped");
  endtask

  task automatic scan_status(output eng_status_t value);
    init_data_vec_t captured;
    if (model.cur != INSTR_INIT_RUN) fail("bench error: ENGINE_STATUS scan without INIT_RUN");
    scan_dr('0, STATUS_W, captured);
    value = captured[STATUS_W-1:0];
  endtask

  task automatic setup_status(output eng_status_t value);
    init_data_vec_t captured;
    setup_scan(model.pointer_vec('0), captured);
    value = captured[ID_FIELDS_LSB+NUM_FIELDS*FIELD_W+:STATUS_W];
  endtask

  function automatic void expect_status(
      input string what, input eng_status_t got, input eng_state_e state, input eng_error_e error,
      input int pc, input int halt_code = 0, input int fail_word = 0, input bit past_end = 1'b0,
      input longint count = -1);
    if (got.state !== state || got.error !== error || int'(got.pc) != pc
        || int'(got.halt_code) != halt_code || int'(got.fail_word) != fail_word
        || got.past_end !== past_end || (count >= 0 && longint'(got.tck_count) != count)
        || got.reserved !== '0) begin
      fail($sformatf(
           "%s: status %s; expected state=%0d error=%0d pc=%0d halt=%02h fail=%04h %s%0d",
           what,
           status_text(
               got
           ),
           state,
           error,
           pc,
           halt_code,
           fail_word,
           "past_end/count ",
           count
           ));
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Resets: TCK stopped low, TMS high (the integration note)
  // ---------------------------------------------------------------------------------------------
  task automatic check_reset_outputs(input string what);
    if (drive.valid !== 1'b0 || prog.fw_valid !== 1'b0 || rst_req.pulse_req !== 1'b0) begin
      fail($sformatf("%s: a request is active in reset", what));
    end
    if (engine_busy !== 1'b0 || engine_error !== 1'b0) fail($sformatf("%s: busy/error set", what));
    if ((prog.status & ~(64'(1) << 39)) !== '0) begin
      fail($sformatf("%s: status not zero in reset: %s", what, status_text(prog.status)));
    end
    if (fields !== FIELD_RESET) fail($sformatf("%s: fields %h in reset", what, fields));
    if (prog.entry_pc !== '0 || prog.addr_range !== 1'b0) fail($sformatf("%s: entry/range", what));
  endtask

  task automatic pulse_trst();
    tms = 1'b1;
    #3.0;
    trst_n = 1'b0;
    model.trst();
    last_step = no_step();
    #5.0;
    check_reset_outputs("TRST*");
    trst_n = 1'b1;
    shift_len = 0;
    #3.0;
  endtask

  task automatic pulse_por();
    tms = 1'b1;
    #3.0;
    por_n = 1'b0;
    model.por();
    last_step = no_step();
    #5.0;
    check_reset_outputs("POR");
    por_n = 1'b1;
    shift_len = 0;
    #3.0;
  endtask

  // Power-up from random state: POR and TRST* with TCK stopped, then Test-Logic-Reset.
  task automatic start_test(input string name, input longint unsigned watchdog = DEFAULT_WATCHDOG);
    test_name = name;
    watchdog_limit = tck_cycles + watchdog;
    rst_busy_in = 1'b0;
    busy_stable = 0;
    pad_drive = '0;
    pulse_por();
    test_logic_reset();
    drive_count = 0;
    fw_count = 0;
    pulse_count = 0;
  endtask

  task automatic end_test();
    $display("PASS %s.%s", TB_NAME, test_name);
  endtask

  function automatic logic [CMD_W-1:0] random_legal_word(input int unsigned max_wait = 20);
    int unsigned choice;
    logic [CMD_W-1:0] cmd;
    int unsigned group;
    logic [7:0] data;
    choice = $urandom_range(0, 99);
    if (choice < 25) begin
      cmd = cmd_set_field(FIELD_IDX_W'($urandom_range(0, NUM_FIELDS - 1)), 8'($urandom));
    end else if (choice < 45) begin
      cmd = cmd_wait(WAIT_W'($urandom_range(0, max_wait)));
    end else if (choice < 75) begin
      group = $urandom_range(0, NUM_GROUPS - 1);
      data  = 8'($urandom);
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (bit_index >= int'(model.group_width(group))) data[bit_index] = 1'b0;
      end
      cmd = cmd_drive(GROUP_IDX_W'(group), 1'($urandom), data);
    end else if (choice < 85) begin
      cmd = cmd_branch(
          PIN_IDX_W'($urandom_range(
              0, NUM_PINS - 1
          )),
          1'($urandom),
          PC_W'($urandom_range(
              0, CMD_DEPTH - 1))
      );
    end else if (choice < 95) begin
      cmd = cmd_pulse_reset();
    end else begin
      cmd = cmd_halt(8'($urandom));
    end
    return cmd;
  endfunction

  // An illegal word of every class; an out-of-range DRIVE group keeps data 0 (see the model).
  function automatic logic [CMD_W-1:0] random_illegal_word();
    logic [CMD_W-1:0] cmd;
    int unsigned choice;
    choice = $urandom_range(0, 7);
    cmd = 16'($urandom);
    case (choice)
      0: cmd[15:14] = 2'b11;
      1: cmd = cmd_halt(8'($urandom)) | (16'h0100 << $urandom_range(0, 4));
      2: cmd = cmd_set_field(FIELD_IDX_W'($urandom), 8'($urandom)) | RSV_SET_FIELD;
      3: cmd = cmd_wait(WAIT_W'($urandom)) | RSV_WAIT;
      4: cmd = cmd_pulse_reset() | (16'h0001 << $urandom_range(0, 12));
      5: begin
        if (NUM_FIELDS < MAX_FIELDS) begin
          cmd =
              cmd_set_field(FIELD_IDX_W'($urandom_range(NUM_FIELDS, MAX_FIELDS - 1)), 8'($urandom));
        end else begin
          cmd[15:14] = 2'b11;
        end
      end
      6: begin
        if (NUM_GROUPS < MAX_GROUPS) begin
          cmd = cmd_drive(GROUP_IDX_W'($urandom_range(NUM_GROUPS, MAX_GROUPS - 1)), 1'($urandom),
                          8'h00);
        end else begin
          cmd[15:14] = 2'b11;
        end
      end
      default: begin
        if (NUM_PINS < MAX_PINS) begin
          cmd = cmd_branch(PIN_IDX_W'($urandom_range(NUM_PINS, MAX_PINS - 1)), 1'($urandom),
                           PC_W'($urandom));
        end else begin
          cmd[15:14] = 2'b11;
        end
      end
    endcase
    return cmd;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------------
  task automatic test_load_readback();
    logic [CMD_W-1:0] written[MAX_CMD_DEPTH];
    logic [CMD_W-1:0] readback;
    int unsigned order[$];
    start_test("load_readback");
    read_word(3, readback);
    if (readback !== '0) fail($sformatf("unloaded word read %04h after POR", readback));
    for (int unsigned addr = 0; addr < CMD_DEPTH; addr++) order.push_back(addr);
    order.shuffle();
    foreach (order[index]) begin
      written[order[index]] = 16'($urandom);
      write_word(order[index], written[order[index]]);
    end
    for (int unsigned addr = 0; addr < CMD_DEPTH; addr++) begin
      read_word(addr, readback);
      if (readback !== written[addr]) begin
        fail($sformatf("word %0d read %04h, written %04h", addr, readback, written[addr]));
      end
    end
    read_word(CMD_DEPTH, readback);
    if (readback !== '0) fail($sformatf("readback at CMD_DEPTH gave %04h", readback));
    read_word(127, readback);
    if (readback !== '0) fail($sformatf("readback at 127 gave %04h", readback));
    // The program survives Test-Logic-Reset and TRST*.
    test_logic_reset();
    pulse_trst();
    test_logic_reset();
    for (int unsigned addr = 0; addr < CMD_DEPTH; addr += 5) begin
      read_word(addr, readback);
      if (readback !== written[addr]) fail($sformatf("word %0d lost across TRST*", addr));
    end
    // A scan cut by TRST* in Shift-DR writes nothing.
    load_instr(INSTR_INIT_SETUP);
    begin
      init_data_vec_t value;
      value = model.prog_write_vec(PROG_ADDR_W'(1), ~written[1]);
      goto_state(TAP_SHIFT_DR);
      for (int unsigned index = 0; index < model.init_data_len() - 3; index++) begin
        tick(1'b0, value[index]);
      end
      pulse_trst();
      test_logic_reset();
    end
    read_word(1, readback);
    if (readback !== written[1]) fail("a scan cut by TRST* wrote a word");
    // POR clears every valid bit.
    pulse_por();
    test_logic_reset();
    for (int unsigned addr = 0; addr < CMD_DEPTH; addr += 7) begin
      read_word(addr, readback);
      if (readback !== '0) fail($sformatf("word %0d reads %04h after POR", addr, readback));
    end
    end_test();
  endtask

  task automatic test_fields_entry();
    init_data_vec_t captured;
    logic [MAX_FIELDS*FIELD_W-1:0] values;
    logic [CMD_W-1:0] readback;
    start_test("fields_entry");
    setup_scan(model.pointer_vec('0), captured);
    if (captured[ID_FIELDS_LSB+:NUM_FIELDS*FIELD_W] !== FIELD_RESET) begin
      fail($sformatf("fields captured %h after POR", captured[ID_FIELDS_LSB+:NUM_FIELDS*FIELD_W]));
    end
    if (fields !== FIELD_RESET) fail("field outputs not at FIELD_RESET after POR");
    values = {MAX_FIELDS{8'($urandom)}} ^ {4{32'($urandom)}};
    // FIELD_WE = 0: nothing changes even though the scan carries new values.
    begin
      init_data_vec_t value;
      value = model.field_write_vec(PC_W'(9), values);
      value[ID_FIELD_WE_BIT] = 1'b0;
      setup_scan(value, captured);
    end
    if (fields !== FIELD_RESET || prog.entry_pc !== '0) fail("a scan without FIELD_WE wrote");
    setup_scan(model.field_write_vec(PC_W'(9), values), captured);
    if (fields !== values[NUM_FIELDS*FIELD_W-1:0]) fail("FIELD_WE did not write the fields");
    if (prog.entry_pc !== PC_W'(9)) fail("FIELD_WE did not write ENTRY_PC");
    // FIELD_WE and PROG_WE in the same scan.
    begin
      init_data_vec_t value;
      value = model.field_write_vec(PC_W'(3), ~values, PROG_ADDR_W'(2));
      value[ID_PROG_WE_BIT] = 1'b1;
      value[ID_PROG_WORD_LSB+:CMD_W] = 16'hBEEF;
      setup_scan(value, captured);
    end
    if (fields !== ~values[NUM_FIELDS*FIELD_W-1:0]) fail("combined scan did not write fields");
    read_word(2, readback);
    if (readback !== 16'hBEEF) fail("combined scan did not write the word");
    setup_scan(model.pointer_vec('0), captured);
    if (captured[ID_ENTRY_PC_LSB+:PC_W] !== PC_W'(3)) fail("ENTRY_PC not captured");
    if (captured[ID_FIELDS_LSB+:NUM_FIELDS*FIELD_W] !== ~values[NUM_FIELDS*FIELD_W-1:0]) begin
      fail("fields not captured back");
    end
    // Fields survive Test-Logic-Reset, TRST* restores FIELD_RESET.
    test_logic_reset();
    if (fields !== ~values[NUM_FIELDS*FIELD_W-1:0]) fail("Test-Logic-Reset changed the fields");
    pulse_trst();
    if (fields !== FIELD_RESET || prog.entry_pc !== '0) fail("TRST* did not reset the fields");
    end_test();
  endtask

  task automatic test_set_field();
    logic [CMD_W-1:0] words[$];
    logic [FIELD_W-1:0] expected[MAX_FIELDS];
    eng_status_t status;
    start_test("set_field");
    for (int index = 0; index < int'(NUM_FIELDS); index++) begin
      expected[index] = FIELD_RESET[index*FIELD_W+:FIELD_W];
    end
    for (int index = NUM_FIELDS - 1; index >= 0; index--) begin
      logic [7:0] value;
      value = 8'($urandom);
      words.push_back(cmd_set_field(FIELD_IDX_W'(index), value));
      expected[index] = value;
    end
    words.push_back(cmd_set_field(FIELD_IDX_W'(0), 8'h5A));
    expected[0] = 8'h5A;
    words.push_back(cmd_halt(8'h11));
    load_program(0, words);
    arm();
    run_to_end(1000);
    for (int index = 0; index < int'(NUM_FIELDS); index++) begin
      if (fields[index*FIELD_W+:FIELD_W] !== expected[index]) begin
        fail($sformatf(
             "field %0d = %02h, expected %02h",
             index,
             fields[index*FIELD_W+:FIELD_W],
             expected[index]
             ));
      end
    end
    if (fw_count != NUM_FIELDS + 1) fail($sformatf("%0d field writes seen", fw_count));
    scan_status(status);
    expect_status("after SET_FIELDs", status, ENG_DONE, ERR_NONE, NUM_FIELDS + 1, 8'h11, 0, 0,
                  NUM_FIELDS + 2);
    end_test();
  endtask

  task automatic test_drive();
    logic [CMD_W-1:0] words[$];
    start_test("drive");
    for (int group = 0; group < int'(NUM_GROUPS); group++) begin
      logic [7:0] data;
      data = 8'($urandom);
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (bit_index >= int'(model.group_width(group))) data[bit_index] = 1'b0;
      end
      load_program(0, '{cmd_drive(GROUP_IDX_W'(group), 1'(group), data), cmd_halt(0)});
      arm();
      drive_count = 0;
      run_to_end(100);
      if (drive_count != 1 || seen_drive_group !== GROUP_IDX_W'(group)
          || seen_drive_enable !== 1'(group) || seen_drive_data !== data
          || seen_drive_edge != 1) begin
        fail($sformatf(
             "group %0d: %0d drives, last %0d/%b/%02h at edge %0d",
             group,
             drive_count,
             seen_drive_group,
             seen_drive_enable,
             seen_drive_data,
             seen_drive_edge
             ));
      end
    end
    end_test();
  endtask

  task automatic test_pulse_reset();
    eng_status_t status;
    start_test("pulse_reset");
    load_program(0, '{cmd_wait(3), cmd_pulse_reset(), cmd_halt(8'h77)});
    arm();
    run_to_end(100);
    if (pulse_count != 1 || seen_pulse_edge != 5) begin
      fail($sformatf("%0d pulse requests, last at edge %0d", pulse_count, seen_pulse_edge));
    end
    scan_status(status);
    expect_status("after PULSE_RESET", status, ENG_DONE, ERR_NONE, 2, 8'h77, 0, 0, 6);
    end_test();
  endtask

  task automatic test_halt();
    eng_status_t status;
    start_test("halt");
    load_program(0, '{cmd_halt(8'hC3), cmd_drive(0, 1, 1)});
    arm();
    run_idle(20);
    if (drive_count != 0) fail("a command after HALT executed");
    scan_status(status);
    expect_status("HALT", status, ENG_DONE, ERR_NONE, 0, 8'hC3, 0, 0, 1);
    run_idle(5);
    setup_status(status);
    expect_status("HALT via INIT_DATA", status, ENG_DONE, ERR_NONE, 0, 8'hC3, 0, 0, 1);
    end_test();
  endtask

  // One error case: a SET_FIELD, then the bad word, then a DRIVE that must never run.
  task automatic error_case(input string what, input logic [CMD_W-1:0] bad, input eng_error_e code,
                            input bit unloaded = 1'b0);
    eng_status_t status;
    logic [NUM_FIELDS*FIELD_W-1:0] fields_before;
    pulse_por();
    test_logic_reset();
    write_word(0, cmd_set_field(0, 8'h42));
    if (!unloaded) write_word(1, bad);
    write_word(2, cmd_drive(0, 1, 0));
    arm();
    drive_count = 0;
    pulse_count = 0;
    run_idle(1);
    fields_before = fields;
    fw_count = 0;
    run_idle(10);
    if (drive_count != 0 || fw_count != 0 || pulse_count != 0 || fields !== fields_before) begin
      fail($sformatf("%s: the failing word or a later one had an effect", what));
    end
    scan_status(status);
    expect_status(what, status, ENG_ERROR, code, 1, 0, unloaded ? 0 : int'(bad), 0, 2);
    if (engine_error !== 1'b1) fail($sformatf("%s: error output low", what));
    run_idle(5);
    scan_status(status);
    expect_status({what, " (kept)"}, status, ENG_ERROR, code, 1, 0, unloaded ? 0 : int'(bad), 0, 2);
  endtask

  task automatic test_errors();
    start_test("errors", 2_000_000);
    error_case("unloaded word", '0, ERR_UNLOADED, 1'b1);
    error_case("opcode 110", 16'hC000, ERR_BAD_OPCODE);
    error_case("opcode 111", 16'hFFFF, ERR_BAD_OPCODE);
    error_case("opcode 110 with bits", 16'hDABC, ERR_BAD_OPCODE);
    for (int bit_index = 8; bit_index <= 12; bit_index++) begin
      error_case($sformatf("HALT bit %0d", bit_index), cmd_halt(8'h01) | (16'h1 << bit_index),
                 ERR_RESERVED);
    end
    error_case("SET_FIELD bit 8", cmd_set_field(0, 8'h12) | RSV_SET_FIELD, ERR_RESERVED);
    error_case("WAIT bit 12", cmd_wait(12'd5) | RSV_WAIT, ERR_RESERVED);
    for (int bit_index = 0; bit_index <= 12; bit_index++) begin
      error_case($sformatf("PULSE_RESET bit %0d", bit_index),
                 cmd_pulse_reset() | (16'h1 << bit_index), ERR_RESERVED);
    end
    // Priority: reserved before range.
    if (NUM_FIELDS < MAX_FIELDS) begin
      error_case("SET_FIELD reserved and out of range", cmd_set_field(
                 FIELD_IDX_W'(MAX_FIELDS - 1), 8'h00) | RSV_SET_FIELD, ERR_RESERVED);
      for (int field = NUM_FIELDS; field < int'(MAX_FIELDS); field++) begin
        error_case($sformatf("field %0d", field), cmd_set_field(FIELD_IDX_W'(field), 8'hA5),
                   ERR_FIELD_RANGE);
      end
    end
    for (int group = NUM_GROUPS; group < int'(MAX_GROUPS); group++) begin
      error_case($sformatf("group %0d", group), cmd_drive(GROUP_IDX_W'(group), 1, 8'h00),
                 ERR_GROUP_RANGE);
    end
    // Data bits at and above each group's width.
    for (int group = 0; group < int'(NUM_GROUPS); group++) begin
      int unsigned width;
      width = model.group_width(group);
      if (width < 8) begin
        error_case($sformatf("group %0d data bit %0d", group, width), cmd_drive(
                   GROUP_IDX_W'(group), 0, 8'(1 << width)), ERR_RESERVED);
        error_case($sformatf("group %0d data bit 7", group), cmd_drive(GROUP_IDX_W'(group), 1, 8'h80
                   ), ERR_RESERVED);
      end
    end
    if (PINS_PER_CTRL < 8 && NUM_GROUPS < MAX_GROUPS) begin
      error_case("group out of range with reserved data", cmd_drive(
                 GROUP_IDX_W'(MAX_GROUPS - 1), 1, 8'h80), ERR_RESERVED);
    end
    for (int pin = NUM_PINS; pin < int'(MAX_PINS); pin += 3) begin
      error_case($sformatf("pin %0d", pin), cmd_branch(PIN_IDX_W'(pin), 1'b0, 6'd0), ERR_PIN_RANGE);
    end
    if (NUM_PINS < MAX_PINS && CMD_DEPTH < MAX_CMD_DEPTH) begin
      error_case("pin and target out of range", cmd_branch(PIN_IDX_W'(MAX_PINS - 1), 1'b1, 6'h3F),
                 ERR_PIN_RANGE);
    end
    if (CMD_DEPTH < MAX_CMD_DEPTH) begin
      // Checked whether the branch would be taken or not: pad 0 vs expected 0 and 1.
      error_case("target taken", cmd_branch(6'd0, 1'b0, PC_W'(CMD_DEPTH)), ERR_TARGET_RANGE);
      error_case("target not taken", cmd_branch(6'd0, 1'b1, 6'h3F), ERR_TARGET_RANGE);
    end
    // Unloaded wins over every other cause: ENTRY_PC at or above CMD_DEPTH.
    if (CMD_DEPTH < MAX_CMD_DEPTH) begin
      eng_status_t status;
      pulse_por();
      test_logic_reset();
      set_entry(CMD_DEPTH + 1);
      arm();
      run_idle(4);
      scan_status(status);
      expect_status("ENTRY_PC past CMD_DEPTH", status, ENG_ERROR, ERR_UNLOADED, CMD_DEPTH + 1, 0, 0,
                    0, 1);
    end
    end_test();
  endtask

  task automatic wait_case(input int unsigned count);
    eng_status_t status;
    pulse_trst();
    test_logic_reset();
    load_program(0, '{cmd_wait(WAIT_W'(count)), cmd_drive(0, 1, 0), cmd_halt(8'h01)});
    arm();
    drive_count = 0;
    run_to_end(count + 100);
    // The bench's own count of Run-Test/Idle edges: WAIT n occupies 1 + n, the DRIVE follows.
    if (drive_count != 1 || seen_drive_edge != count + 2) begin
      fail($sformatf("WAIT %0d: DRIVE at edge %0d (expected %0d)", count, seen_drive_edge, count + 2
           ));
    end
    if (idle_edges_since_arm != count + 3) begin
      fail($sformatf("WAIT %0d: %0d edges to HALT", count, idle_edges_since_arm));
    end
    scan_status(status);
    expect_status($sformatf("WAIT %0d", count), status, ENG_DONE, ERR_NONE, 2, 1, 0, 0, count + 3);
  endtask

  task automatic test_wait_timing();
    eng_status_t status;
    start_test("wait_timing", 60_000);
    wait_case(0);
    wait_case(1);
    wait_case(2);
    wait_case(4095);
    // The WAIT state and its PC are visible while it runs.
    load_program(0, '{cmd_drive(0, 0, 0), cmd_wait(12'd50), cmd_halt(8'h02)});
    arm();
    run_idle(10);
    scan_status(status);
    expect_status("inside WAIT", status, ENG_WAIT, ERR_NONE, 1, 0, 0, 0, 10);
    end_test();
  endtask

  task automatic test_pause_resume();
    eng_status_t status;
    start_test("pause_resume");
    load_program(0, '{cmd_wait(12'd100), cmd_drive(1, 1, 8'h0F), cmd_halt(8'h0A)});
    arm();
    drive_count = 0;
    run_idle(30);
    scan_status(status);
    expect_status("paused mid-WAIT", status, ENG_WAIT, ERR_NONE, 0, 0, 0, 0, 30);
    // A long stay in Pause-DR and loops through the DR column, all outside Run-Test/Idle.
    goto_state(TAP_PAUSE_DR);
    repeat (40) tick(1'b0, 1'b0);
    goto_state(TAP_SELECT_DR_SCAN);
    goto_state(TAP_EXIT2_DR);
    goto_state(TAP_SELECT_DR_SCAN);
    scan_status(status);
    expect_status("still mid-WAIT", status, ENG_WAIT, ERR_NONE, 0, 0, 0, 0, 30);
    repeat (3) begin
      goto_state(TAP_PAUSE_DR);
      repeat (17) tick(1'b0, 1'b0);
      run_idle(10);
    end
    scan_status(status);
    expect_status("resumed mid-WAIT", status, ENG_WAIT, ERR_NONE, 0, 0, 0, 0, 60);
    run_to_end(200);
    if (drive_count != 1 || seen_drive_edge != 102) begin
      fail($sformatf("DRIVE after a paused WAIT 100 at edge %0d, expected 102", seen_drive_edge));
    end
    scan_status(status);
    expect_status("after paused WAIT", status, ENG_DONE, ERR_NONE, 2, 8'h0A, 0, 0, 103);
    end_test();
  endtask

  task automatic test_abort_instr();
    eng_status_t status;
    start_test("abort_instr");
    load_program(
        0, '{cmd_set_field(0, 8'h33), cmd_wait(12'd200), cmd_drive(0, 1, 8'h0F), cmd_halt(8'h01)});
    arm();
    drive_count = 0;
    run_idle(20);
    load_instr(INSTR_BYPASS);
    run_idle(300);
    if (drive_count != 0) fail("a command ran after the abort");
    load_instr(INSTR_INIT_SETUP);
    run_idle(10);
    setup_status(status);
    expect_status("aborted by BYPASS", status, ENG_ABORTED, ERR_NONE, 1, 0, 0, 0, 20);
    // Other instructions leave ABORTED, DONE and ERROR alone; a new INIT_RUN restarts.
    load_instr(INSTR_IC_RESET);
    load_instr(INSTR_INIT_RUN);
    run_idle(5);
    scan_status(status);
    expect_status("re-armed", status, ENG_WAIT, ERR_NONE, 1, 0, 0, 0, 5);
    load_instr(INSTR_EXTEST);
    load_instr(INSTR_INIT_RUN);
    goto_state(TAP_SELECT_DR_SCAN);
    scan_status(status);
    expect_status("re-armed, not yet run", status, ENG_RUN, ERR_NONE, 0, 0, 0, 0, 0);
    run_to_end(300);
    if (drive_count != 1) fail("program did not finish after the restart");
    load_instr(INSTR_CLAMP);
    load_instr(INSTR_INIT_SETUP);
    setup_status(status);
    expect_status("DONE kept", status, ENG_DONE, ERR_NONE, 3, 8'h01, 0, 0, 204);
    end_test();
  endtask

  task automatic test_abort_tlr();
    eng_status_t status;
    start_test("abort_tlr");
    load_program(
        0, '{cmd_drive(0, 1, 8'h01), cmd_wait(12'd50), cmd_drive(0, 1, 8'h02), cmd_halt(8'h01)});
    arm();
    drive_count = 0;
    run_idle(9);
    test_logic_reset();
    run_idle(100);
    if (drive_count != 1) fail("a command ran after Test-Logic-Reset");
    load_instr(INSTR_INIT_SETUP);
    setup_status(status);
    expect_status("aborted by Test-Logic-Reset", status, ENG_ABORTED, ERR_NONE, 1, 0, 0, 0, 9);
    // Test-Logic-Reset leaves DONE alone.
    load_program(0, '{cmd_halt(8'h99)});
    arm();
    run_idle(3);
    test_logic_reset();
    load_instr(INSTR_INIT_SETUP);
    setup_status(status);
    expect_status("DONE across Test-Logic-Reset", status, ENG_DONE, ERR_NONE, 0, 8'h99, 0, 0, 1);
    end_test();
  endtask

  task automatic test_trst_mid();
    eng_status_t status;
    start_test("trst_mid");
    load_program(
        0, '{cmd_set_field(1, 8'h00), cmd_wait(12'd40), cmd_drive(1, 1, 8'h0A), cmd_halt(8'h05)});
    arm();
    drive_count = 0;
    run_idle(10);
    // TRST* in Shift-DR of ENGINE_STATUS, mid-program.
    goto_state(TAP_SHIFT_DR);
    repeat (20) tick(1'b0, 1'b1);
    pulse_trst();
    if (fields !== FIELD_RESET) fail("fields not reset by TRST*");
    repeat (60) tick(1'b1, 1'b0);
    run_idle(60);
    if (drive_count != 0) fail("a command ran after TRST*");
    load_instr(INSTR_INIT_SETUP);
    setup_status(status);
    expect_status("after TRST*", status, ENG_IDLE, ERR_NONE, 0, 0, 0, 0, 0);
    // The program survives TRST*: a new run finishes it.
    arm();
    run_to_end(100);
    if (drive_count != 1) fail("program lost across TRST*");
    end_test();
  endtask

  task automatic test_por_mid();
    eng_status_t status;
    start_test("por_mid");
    load_program(0, '{cmd_wait(12'd40), cmd_halt(8'h05)});
    arm();
    run_idle(10);
    pulse_por();
    test_logic_reset();
    load_instr(INSTR_INIT_SETUP);
    setup_status(status);
    expect_status("after POR", status, ENG_IDLE, ERR_NONE, 0, 0, 0, 0, 0);
    arm();
    run_idle(3);
    scan_status(status);
    expect_status("run after POR", status, ENG_ERROR, ERR_UNLOADED, 0, 0, 0, 0, 1);
    end_test();
  endtask

  task automatic test_entry_pc();
    eng_status_t status;
    int unsigned park;
    int unsigned unpark;
    start_test("entry_pc");
    park   = 0;
    unpark = CMD_DEPTH / 2 + 1;
    load_program(park, '{cmd_drive(0, 1, 8'h01), cmd_halt(8'hA0)});
    load_program(unpark, '{cmd_drive(0, 0, 8'h00), cmd_set_field(0, 8'h7E), cmd_halt(8'hB0)});
    set_entry(unpark);
    arm();
    drive_count = 0;
    run_to_end(100);
    if (drive_count != 1 || seen_drive_enable !== 1'b0) fail("entry program did not run");
    scan_status(status);
    expect_status("ENTRY_PC", status, ENG_DONE, ERR_NONE, unpark + 2, 8'hB0, 0, 0, 3);
    set_entry(park);
    arm();
    run_to_end(100);
    scan_status(status);
    expect_status("ENTRY_PC 0", status, ENG_DONE, ERR_NONE, 1, 8'hA0, 0, 0, 2);
    set_entry(CMD_DEPTH - 1);
    write_word(CMD_DEPTH - 1, cmd_halt(8'hC0));
    arm();
    run_to_end(100);
    scan_status(status);
    expect_status("ENTRY_PC last", status, ENG_DONE, ERR_NONE, CMD_DEPTH - 1, 8'hC0, 0, 0, 1);
    end_test();
  endtask

  task automatic test_past_end();
    eng_status_t status;
    logic [CMD_W-1:0] words[$];
    start_test("past_end", 100_000);
    for (int unsigned addr = 0; addr < CMD_DEPTH; addr++) words.push_back(cmd_wait(12'd0));
    words[CMD_DEPTH-1] = cmd_drive(0, 1, 8'h01);
    load_program(0, words);
    arm();
    drive_count = 0;
    run_to_end(CMD_DEPTH + 10);
    if (drive_count != 1) fail("DRIVE at the last word did not run");
    scan_status(status);
    expect_status("past end", status, ENG_DONE, ERR_NONE, CMD_DEPTH - 1, 0, 0, 1, CMD_DEPTH);
    // A WAIT at the last word finishes its count, then stops.
    write_word(CMD_DEPTH - 1, cmd_wait(12'd3));
    set_entry(CMD_DEPTH - 1);
    arm();
    run_to_end(20);
    scan_status(status);
    expect_status("past end after WAIT", status, ENG_DONE, ERR_NONE, CMD_DEPTH - 1, 0, 0, 1, 4);
    // A BRANCH not taken at the last word runs past the end; taken, it continues.
    pad_drive = '0;
    write_word(CMD_DEPTH - 1, cmd_branch(6'd0, 1'b1, 6'd1));
    arm();
    run_to_end(20);
    scan_status(status);
    expect_status("BRANCH not taken at end", status, ENG_DONE, ERR_NONE, CMD_DEPTH - 1, 0, 0, 1, 1);
    write_word(CMD_DEPTH - 1, cmd_branch(6'd0, 1'b0, 6'd1));
    write_word(1, cmd_halt(8'h3C));
    arm();
    run_to_end(20);
    scan_status(status);
    expect_status("BRANCH taken at end", status, ENG_DONE, ERR_NONE, 1, 8'h3C, 0, 0, 2);
    end_test();
  endtask

  task automatic test_addr_range();
    eng_status_t status;
    logic [CMD_W-1:0] readback;
    start_test("addr_range");
    for (int unsigned addr = 0; addr < CMD_DEPTH; addr++) write_word(addr, 16'(addr * 3 + 1));
    write_word(CMD_DEPTH, 16'hDEAD);
    if (prog.addr_range !== 1'b1) fail("write at CMD_DEPTH did not set addr_range");
    write_word(127, 16'hBEEF);
    write_word(64, 16'hFACE);
    for (int unsigned addr = 0; addr < CMD_DEPTH; addr++) begin
      read_word(addr, readback);
      if (readback !== 16'(addr * 3 + 1)) begin
        fail($sformatf("out-of-range write changed word %0d to %04h", addr, readback));
      end
    end
    setup_status(status);
    if (status.addr_range !== 1'b1) fail("addr_range not in the INIT_DATA status");
    test_logic_reset();
    load_instr(INSTR_INIT_RUN);
    scan_status(status);
    if (status.addr_range !== 1'b1) fail("addr_range cleared by Test-Logic-Reset or arm");
    pulse_trst();
    if (prog.addr_range !== 1'b0) fail("TRST* did not clear addr_range");
    end_test();
  endtask

  task automatic test_branch();
    eng_status_t status;
    int unsigned pin;
    start_test("branch");
    pin = NUM_PINS - 1;
    // taken / not taken for both expected values, with the pad set while the TAP is away
    for (int expected = 0; expected < 2; expected++) begin
      for (int level = 0; level < 2; level++) begin
        load_instr(INSTR_INIT_SETUP);
        pad_drive = '0;
        pad_drive[pin] = 1'(level);
        load_program(0, '{cmd_branch(PIN_IDX_W'(pin), 1'(expected), 6'd5), cmd_halt(8'h01)});
        write_word(5, cmd_halt(8'h05));
        arm();
        run_to_end(10);
        scan_status(status);
        if (level == expected) begin
          expect_status("BRANCH taken", status, ENG_DONE, ERR_NONE, 5, 8'h05, 0, 0, 2);
        end else begin
          expect_status("BRANCH not taken", status, ENG_DONE, ERR_NONE, 1, 8'h01, 0, 0, 2);
        end
      end
    end
    // Synchronizer latency: the pad changes exactly two rising edges before the BRANCH.
    for (int wait_count = 2; wait_count < 6; wait_count++) begin
      load_instr(INSTR_INIT_SETUP);
      pad_drive = '0;
      load_program(0,
                   '{
                       cmd_wait(WAIT_W'(wait_count)),
                       cmd_branch(PIN_IDX_W'(pin), 1'b1, 6'd5),
                       cmd_halt(8'h01)
                   });
      arm();
      // edges 1 .. 1 + wait_count belong to the WAIT, the BRANCH runs at edge 2 + wait_count
      idle_ticks(wait_count - 1);
      pad_drive[pin] = 1'b1;  // sampled at edge wait_count, two edges before the BRANCH
      run_to_end(20);
      scan_status(status);
      expect_status("BRANCH on a pad two edges old", status, ENG_DONE, ERR_NONE, 5, 8'h05, 0, 0,
                    wait_count + 3);
    end
    // A polling loop: BRANCH to itself while the pad is high.
    load_instr(INSTR_INIT_SETUP);
    pad_drive = '1;
    load_program(0, '{cmd_branch(PIN_IDX_W'(0), 1'b1, 6'd0), cmd_halt(8'hEE)});
    arm();
    run_idle(40);
    scan_status(status);
    expect_status("polling", status, ENG_RUN, ERR_NONE, 0, 0, 0, 0, 40);
    goto_state(TAP_SELECT_DR_SCAN);
    pad_drive[0] = 1'b0;
    goto_state(TAP_CAPTURE_DR);
    run_to_end(10);
    scan_status(status);
    expect_status("poll exit", status, ENG_DONE, ERR_NONE, 1, 8'hEE, 0, 0, 42);
    end_test();
  endtask

  task automatic test_no_bubble();
    eng_status_t status;
    start_test("no_bubble");
    pad_drive = '0;
    // Blocks at 0, one quarter and one half of the store, so that every parameter set holds them.
    load_program(
        0, '{cmd_drive(0, 1, 8'h01), cmd_branch(6'd0, 1'b0, PC_W'(BLOCK_STEP)), cmd_halt(8'h01)});
    load_program(
        BLOCK_STEP,
        '{cmd_drive(0, 1, 8'h02), cmd_branch(6'd0, 1'b0, PC_W'(2 * BLOCK_STEP)), cmd_halt(8'h02)});
    load_program(2 * BLOCK_STEP, '{cmd_drive(0, 1, 8'h03), cmd_halt(8'h03)});
    arm();
    drive_count = 0;
    goto_state(TAP_RUN_TEST_IDLE);
    for (int edge_index = 1; edge_index <= 6; edge_index++) begin
      tick(1'b0, 1'b0);
      if (edge_index % 2 == 1) begin
        if (drive.valid !== 1'b1 || drive.data !== 8'((edge_index + 1) / 2)) begin
          fail($sformatf(
               "edge %0d: no DRIVE %0d right after the branch", edge_index, (edge_index + 1) / 2));
        end
      end else if (edge_index < 6 && drive.valid !== 1'b0) begin
        fail("DRIVE on a BRANCH edge");
      end
    end
    run_to_end(5);
    scan_status(status);
    expect_status("taken branches", status, ENG_DONE, ERR_NONE, 2 * BLOCK_STEP + 1, 8'h03, 0, 0, 6);
    end_test();
  endtask

  task automatic test_rst_busy();
    eng_status_t status;
    start_test("rst_busy");
    load_program(0, '{cmd_wait(12'd300), cmd_halt(8'h01)});
    arm();
    for (int round = 0; round < 6; round++) begin
      rst_busy_in = 1'(round % 2);
      busy_stable = 0;
      run_idle(4);
      scan_status(status);
      if (status.rst_busy !== 1'(round % 2)) fail($sformatf("rst_busy %b", status.rst_busy));
      setup_status(status);
      if (status.rst_busy !== 1'(round % 2)) fail("rst_busy in INIT_DATA");
      load_instr(INSTR_INIT_RUN);
    end
    end_test();
  endtask

  task automatic test_tck_saturate();
    eng_status_t status;
    start_test("tck_saturate", 1_200_000);
    pad_drive = '0;
    load_program(0, '{cmd_wait(12'd4095), cmd_branch(6'd0, 1'b0, 6'd0)});
    arm();
    run_idle(TCK_COUNT_MAX + 100);
    scan_status(status);
    if (status.tck_count !== '1 || status.state !== ENG_WAIT && status.state !== ENG_RUN) begin
      fail($sformatf("count not saturated: %s", status_text(status)));
    end
    end_test();
  endtask

  // Random legal and illegal programs, random ENTRY_PC, pauses, aborts, re-arms and resets.
  task automatic test_random();
    logic [CMD_W-1:0] cmd;
    eng_status_t status;
    int unsigned runs;
    start_test("random", 3_000_000);
    runs = 0;
    for (int iteration = 0; iteration < 60; iteration++) begin
      int unsigned length;
      int unsigned start;
      int unsigned roll;
      roll = $urandom_range(0, 99);
      if (roll < 5) begin
        pulse_por();
        test_logic_reset();
      end else if (roll < 12) begin
        pulse_trst();
        test_logic_reset();
      end
      length = $urandom_range(1, CMD_DEPTH);
      start  = $urandom_range(0, CMD_DEPTH - 1);
      for (int index = 0; index < int'(length); index++) begin
        roll = $urandom_range(0, 99);
        if (roll < 6) begin
          cmd = random_illegal_word();
        end else begin
          cmd = random_legal_word((roll < 10) ? 400 : 12);
        end
        if ($urandom_range(0, 99) < 97) write_word((start + index) % CMD_DEPTH, cmd);
      end
      if ($urandom_range(0, 9) == 0) write_word($urandom_range(CMD_DEPTH, 127), 16'($urandom));
      begin
        init_data_vec_t captured;
        logic [MAX_FIELDS*FIELD_W-1:0] values;
        int unsigned entry;
        values = {4{32'($urandom)}};
        entry  = ($urandom_range(0, 19) == 0) ? $urandom_range(0, 63) : start;
        if ($urandom_range(0, 1)) begin
          setup_scan(model.field_write_vec(PC_W'(entry), values, 7'($urandom)), captured);
        end else begin
          set_entry(entry);
        end
      end
      arm();
      goto_state(TAP_SELECT_DR_SCAN);  // the arm edge: the engine runs from here
      runs++;
      for (int slice = 0; slice < 12 && model.running(); slice++) begin
        roll = $urandom_range(0, 99);
        if (roll < 55) begin
          run_idle($urandom_range(1, 40));
        end else if (roll < 75) begin
          // pause with a status scan; the pads move while the TAP is away from Run-Test/Idle
          goto_state(TAP_SELECT_DR_SCAN);
          pad_drive = NUM_PINS'({$urandom, $urandom});
          if ($urandom_range(0, 3) == 0) begin
            rst_busy_in = ~rst_busy_in;
            busy_stable = 0;
          end
          scan_status(status);
        end else if (roll < 80) begin
          goto_state(TAP_PAUSE_DR);
          repeat ($urandom_range(1, 20)) tick(1'b0, 1'b0);
        end else if (roll < 84) begin
          load_instr(instr_e'($urandom_range(0, 10)));
          if (model.cur != INSTR_INIT_RUN) load_instr(INSTR_INIT_RUN);
          goto_state(TAP_SELECT_DR_SCAN);
        end else if (roll < 87) begin
          test_logic_reset();
          load_instr(INSTR_INIT_RUN);
          goto_state(TAP_SELECT_DR_SCAN);
        end else if (roll < 89) begin
          goto_state(TAP_SHIFT_DR);
          repeat ($urandom_range(1, 30)) tick(1'b0, 1'($urandom));
          pulse_trst();
          test_logic_reset();
          load_instr(INSTR_INIT_RUN);
          goto_state(TAP_SELECT_DR_SCAN);
        end else begin
          run_idle($urandom_range(100, 600));
        end
      end
      if (model.cur == INSTR_INIT_RUN) scan_status(status);
      load_instr(INSTR_INIT_SETUP);
      setup_status(status);
    end
    $display("%s.random: %0d runs, %0d drives, %0d field writes, %0d pulse requests", TB_NAME,
             runs, drive_count, fw_count, pulse_count);
    if (drive_count == 0 || fw_count == 0 || pulse_count == 0) fail("random runs hit no effect");
    end_test();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------------------------
  initial begin
    string selected;
    int unsigned seed;
    bit ran;
    tck = 1'b0;
    tms = 1'b1;
    tdi = 1'b0;
    // Resets start high so that the first POR of every test is a real falling edge.
    trst_n = 1'b1;
    por_n = 1'b1;
    ir_next = DECODED_IDCODE;
    pad_in = '0;
    rst_busy_in = 1'b0;
    tck_cycles = 0;
    watchdog_limit = DEFAULT_WATCHDOG;
    shift_len = 0;
    idle_edges_since_arm = 0;
    if ($value$plusargs("verilator+seed+%d", seed)) void'($urandom(seed));
    model =
        new(NUM_PINS, PINS_PER_CTRL, NUM_FIELDS, CMD_DEPTH, (MAX_FIELDS * FIELD_W)'(FIELD_RESET));
    last_step = no_step();
    if (!$value$plusargs("TEST=%s", selected)) selected = "all";
    ran = 1'b0;
    #10.0;
    if (selected == "all" || selected == "load_readback") begin
      test_load_readback();
      ran = 1;
    end
    if (selected == "all" || selected == "fields_entry") begin
      test_fields_entry();
      ran = 1;
    end
    if (selected == "all" || selected == "set_field") begin
      test_set_field();
      ran = 1;
    end
    if (selected == "all" || selected == "drive") begin
      test_drive();
      ran = 1;
    end
    if (selected == "all" || selected == "pulse_reset") begin
      test_pulse_reset();
      ran = 1;
    end
    if (selected == "all" || selected == "halt") begin
      test_halt();
      ran = 1;
    end
    if (selected == "all" || selected == "errors") begin
      test_errors();
      ran = 1;
    end
    if (selected == "all" || selected == "wait_timing") begin
      test_wait_timing();
      ran = 1;
    end
    if (selected == "all" || selected == "pause_resume") begin
      test_pause_resume();
      ran = 1;
    end
    if (selected == "all" || selected == "abort_instr") begin
      test_abort_instr();
      ran = 1;
    end
    if (selected == "all" || selected == "abort_tlr") begin
      test_abort_tlr();
      ran = 1;
    end
    if (selected == "all" || selected == "trst_mid") begin
      test_trst_mid();
      ran = 1;
    end
    if (selected == "all" || selected == "por_mid") begin
      test_por_mid();
      ran = 1;
    end
    if (selected == "all" || selected == "entry_pc") begin
      test_entry_pc();
      ran = 1;
    end
    if (selected == "all" || selected == "past_end") begin
      test_past_end();
      ran = 1;
    end
    if (selected == "all" || selected == "addr_range") begin
      test_addr_range();
      ran = 1;
    end
    if (selected == "all" || selected == "branch") begin
      test_branch();
      ran = 1;
    end
    if (selected == "all" || selected == "no_bubble") begin
      test_no_bubble();
      ran = 1;
    end
    if (selected == "all" || selected == "rst_busy") begin
      test_rst_busy();
      ran = 1;
    end
    if (selected == "all" || selected == "tck_saturate") begin
      test_tck_saturate();
      ran = 1;
    end
    if (selected == "all" || selected == "random") begin
      test_random();
      ran = 1;
    end
    if (!ran) begin
      test_name = selected;
      fail("unknown test");
    end
    $finish;
  end

endmodule

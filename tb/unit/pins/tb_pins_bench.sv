`timescale 1ns / 1ps
// Unit bench of the persistence controller (vc_tpc) and the boundary register (vc_bsr with its
// BC_1 and ControlR cells), driven through vc_tap_if, vc_drive_if and the pin ports, and compared
// at every TCK edge with the bench's pin model; instantiated by tb_pins and tb_pins_p2.
module tb_pins_bench
  import vc_pkg::*;
  import vc_ref_tap_pkg::*;
  import tb_pins_model_pkg::*;
#(
    parameter string TB_NAME = "tb_pins",
    parameter int unsigned NUM_PINS = NUM_PINS_DEFAULT,
    parameter int unsigned PINS_PER_CTRL = PINS_PER_CTRL_DEFAULT,
    parameter logic CTRL_PRESET = 1'b0
);

  localparam int unsigned NUM_GROUPS = num_groups(NUM_PINS, PINS_PER_CTRL);
  localparam int unsigned CHAIN_LEN = 2 * NUM_PINS + NUM_GROUPS;
  localparam realtime QUARTER = 10ns;  // TCK 25 MHz: one 40 ns period in four quarters
  localparam realtime SETTLE = 1ns;  // compare point after an edge, well inside a quarter
  localparam int unsigned TLR_TICKS = 5;
  localparam int unsigned SCAN_MAX = MODEL_CHAIN;

  // ---------------------------------------------------------------------------------------------
  // Unit under test and its surroundings
  // ---------------------------------------------------------------------------------------------
  logic                             tck;
  logic                             tms;
  logic                             tdi;
  logic                             tck_rst_n;
  logic                             iso;
  decoded_instr_t                   ir_next;
  logic           [   NUM_PINS-1:0] pad_in;
  logic           [   NUM_PINS-1:0] core_out;
  logic           [ NUM_GROUPS-1:0] core_oe;
  logic           [   NUM_PINS-1:0] pad_out;
  logic           [   NUM_PINS-1:0] pad_oe;
  logic           [   NUM_PINS-1:0] core_in;
  logic                             bsr_tdo;
  logic                             drive_valid;
  logic           [GROUP_IDX_W-1:0] drive_group;
  logic                             drive_enable;
  logic           [            7:0] drive_data;

  vc_tap_if tap_bus ();
  vc_pin_ctrl_if pin_bus ();
  vc_drive_if drive_bus ();

  assign drive_bus.valid  = drive_valid;
  assign drive_bus.group  = drive_group;
  assign drive_bus.enable = drive_enable;
  assign drive_bus.data   = drive_data;

  tb_pins_tap_drv u_tap_drv (
      .tck    (tck),
      .tms    (tms),
      .tdi    (tdi),
      .rst_n  (tck_rst_n),
      .ir_next(ir_next),
      .tap    (tap_bus.tap)
  );

  vc_tpc u_tpc (
      .tck      (tck),
      .tck_rst_n(tck_rst_n),
      .tap      (tap_bus.client),
      .iso      (iso),
      .pins     (pin_bus.tpc)
  );

  vc_bsr #(
      .NUM_PINS     (NUM_PINS),
      .PINS_PER_CTRL(PINS_PER_CTRL),
      .CTRL_PRESET  (CTRL_PRESET)
  ) u_bsr (
      .tck     (tck),
      .tap     (tap_bus.client),
      .pins    (pin_bus.bsr),
      .drive   (drive_bus.bsr),
      .pad_in  (pad_in),
      .pad_out (pad_out),
      .pad_oe  (pad_oe),
      .core_out(core_out),
      .core_oe (core_oe),
      .core_in (core_in),
      .tdo     (bsr_tdo)
  );

  // ---------------------------------------------------------------------------------------------
  // Bookkeeping, pin model and comparison
  // ---------------------------------------------------------------------------------------------
  string           test_name = "none";
  longint unsigned tck_cycles = 0;
  longint unsigned watchdog_limit = 0;
  longint unsigned compares = 0;
  vc_ref_decoder   dec;
  tb_pins_model    model;
  bit              model_known = 1'b0;

  initial begin
    dec   = new();
    model = new(NUM_PINS, PINS_PER_CTRL, CTRL_PRESET);
  end

  function automatic void fail(input string reason);
    $display("FAIL %s.%s: %s at %0.1f ns (TAP %s, current %s, DRIVE valid %b group %0d)", TB_NAME,
             test_name, reason, $realtime, ref_state_name(tap_bus.state), tap_bus.cur.instr.name(),
             drive_valid, drive_group);
    $fatal(1);
  endfunction

  function automatic void check(input bit condition, input string reason);
    if (condition !== 1'b1) fail(reason);
  endfunction

  function automatic void compare_bit(input logic actual, input logic expected, input string name,
                                      input string where);
    if (actual !== expected)
      fail($sformatf("%s: %s is %b, model %b", where, name, actual, expected));
  endfunction

  // Bits that no reset defines and nothing has loaded yet are left out (known = 0).
  function automatic void compare_vector(input logic [NUM_PINS-1:0] actual,
                                         input model_pins_t expected, input model_pins_t known,
                                         input string name, input string where);
    if (((actual ^ expected[NUM_PINS-1:0]) & known[NUM_PINS-1:0]) != '0)
      fail($sformatf(
           "%s: %s is %b, model %b (known %b)",
           where,
           name,
           actual,
           expected[NUM_PINS-1:0],
           known[NUM_PINS-1:0]
           ));
  endfunction

  // Every pin-control flop, every pad and core input and the serial output against the model.
  function automatic void compare_all(input string where);
    if (!model_known) return;
    compares++;
    compare_bit(pin_bus.persist, model.persist, "persist", where);
    compare_bit(pin_bus.mode, model.mode, "mode", where);
    if (model.highz_known) compare_bit(pin_bus.highz, model.highz, "highz", where);
    compare_bit(pin_bus.mode_in, model.mode_in, "mode_in", where);
    compare_bit(pin_bus.ctrl_reset_n, model.ctrl_reset_n, "ctrl_reset_n", where);
    compare_vector(pad_out, model.pad_out(model_pins_t'(core_out)), model.pad_out_known(),
                   "pad_out", where);
    compare_vector(pad_oe, model.pad_oe(model_groups_t'(core_oe)), model.pad_oe_known(), "pad_oe",
                   where);
    compare_vector(core_in, model.core_in(model_pins_t'(pad_in)), model.core_in_known(), "core_in",
                   where);
    if (model.tdo_known()) compare_bit(bsr_tdo, model.tdo(), "BSR serial out", where);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Stimulus: one TCK period in four quarters, with the model stepped just before each edge
  // ---------------------------------------------------------------------------------------------
  bit                     drive_request = 1'b0;
  logic [GROUP_IDX_W-1:0] drive_request_group;
  logic                   drive_request_enable;
  logic [            7:0] drive_request_data;
  bit                     scramble_next = 1'b1;

  // A DRIVE is valid for one TCK period from the rising edge, as the engine presents it.
  task automatic request_drive(input int unsigned group, input logic enable,
                               input logic [7:0] data);
    drive_request = 1'b1;
    drive_request_group = GROUP_IDX_W'(group);
    drive_request_enable = enable;
    drive_request_data = data;
  endtask

  task automatic tick(input logic tms_value, input logic tdi_value);
    tms = tms_value;
    tdi = tdi_value;
    #(QUARTER);
    tck = 1'b1;
    #(QUARTER);
    drive_valid = drive_request;
    drive_group = drive_request_group;
    drive_enable = drive_request_enable;
    drive_data = drive_request_data;
    drive_request = 1'b0;
    #(QUARTER);
    tck = 1'b0;
    #(QUARTER);
    // Outside Update-IR the decode of the IR shift stage is meaningless to the pin logic: keep it
    // moving so that any use of it there shows.
    if (scramble_next && tap_bus.state != TAP_UPDATE_IR) ir_next = random_decode();
    tck_cycles++;
    if (tck_cycles > watchdog_limit)
      fail($sformatf("watchdog: %0d TCK cycles exceeded", watchdog_limit));
  endtask

  // The model steps at each edge with the values from just before it (the flops of the unit
  // settle later in the same time step); the unit is compared with it on both sides of the edge.
  always @(posedge tck) begin
    if (model_known) begin
      compare_all("before rising edge");
      model.rise(tap_bus.state, tap_bus.cur.dr_sel, tdi, model_pins_t'(pad_in),
                 model_pins_t'(core_out), model_groups_t'(core_oe));
      #(SETTLE);
      compare_all("after rising edge");
    end
  end

  always @(negedge tck) begin
    if (model_known) begin
      compare_all("before falling edge");
      model.fall(tap_bus.state, tap_bus.cur.dr_sel, tap_bus.next.instr, tap_bus.next.pin_class, iso,
                 drive_valid, int'(drive_group), drive_enable, drive_data);
      #(SETTLE);
      compare_all("after falling edge");
    end
  end

  // Asynchronous TRST*/POR with TCK stopped low: persistence, Mode and ModeIn clear at once, the
  // gated Reset* is released (the preset follows at the second falling edge), HighZ is kept.
  task automatic async_reset();
    logic highz_before;
    tck_rst_n = 1'b1;
    #(QUARTER);
    highz_before = pin_bus.highz;
    tck_rst_n = 1'b0;
    model.async_reset();
    model_known = 1'b1;
    #(QUARTER);
    compare_all("in TRST*");
    check({pin_bus.persist, pin_bus.mode, pin_bus.mode_in, pin_bus.ctrl_reset_n} === 4'b0001,
          "TRST* did not clear persist, mode and mode_in and release ctrl_reset_n");
    check(pin_bus.highz === highz_before, "TRST* moved highz together with mode");
    tck_rst_n = 1'b1;
    #(QUARTER);
    compare_all("after TRST*");
  endtask

  function automatic void randomize_inputs();
    for (int unsigned pin = 0; pin < NUM_PINS; pin++) begin
      pad_in[pin]   = 1'($urandom);
      core_out[pin] = 1'($urandom);
    end
    for (int unsigned group = 0; group < NUM_GROUPS; group++) core_oe[group] = 1'($urandom);
  endfunction

  function automatic decoded_instr_t decode_of(input instr_e instr);
    return dec.decode(dec.opcode_of(instr));
  endfunction

  function automatic decoded_instr_t ext_decode(input pin_class_e pin_class);
    decoded_instr_t result;
    result.instr = INSTR_EXT;
    result.dr_sel = DR_EXT;
    result.pin_class = pin_class;
    result.ext_index = '0;
    return result;
  endfunction

  // Any decode the TAP can present: one of the table's instructions or an extension of a class.
  function automatic decoded_instr_t random_decode();
    int unsigned pick;
    pick = $urandom_range(0, INSTR_IC_RESET + 3);
    if (pick <= INSTR_IC_RESET) return decode_of(instr_e'(pick));
    return ext_decode(pin_class_e'(pick - int'(INSTR_IC_RESET) - 1));
  endfunction

  typedef struct packed {
    logic [4:0]  len;
    logic [15:0] tms;
  } tms_path_t;

  // Shortest TMS path through the 1149.1 state graph (breadth-first), bit 0 first.
  function automatic tms_path_t shortest_path(input tap_state_e from, input tap_state_e to);
    bit         seen      [16];
    tap_state_e parent    [16];
    logic       via_tms   [16];
    tap_state_e frontier  [ $];
    tap_state_e current;
    tap_state_e successor;
    tms_path_t  reversed;
    tms_path_t  path;
    reversed = '0;
    path = '0;
    if (from == to) return path;
    foreach (seen[index]) seen[index] = 1'b0;
    seen[from] = 1'b1;
    frontier.push_back(from);
    while (frontier.size() > 0 && !seen[to]) begin
      current = frontier.pop_front();
      for (int tms_value = 0; tms_value < 2; tms_value++) begin
        successor = tap_next(current, logic'(tms_value));
        if (!seen[successor]) begin
          seen[successor] = 1'b1;
          parent[successor] = current;
          via_tms[successor] = logic'(tms_value);
          frontier.push_back(successor);
        end
      end
    end
    current = to;
    while (current != from) begin
      reversed.tms[4'(reversed.len)] = via_tms[current];
      reversed.len++;
      current = parent[current];
    end
    path.len = reversed.len;
    for (int step = 0; step < 16; step++) begin
      if (step < int'(reversed.len)) path.tms[step] = reversed.tms[int'(reversed.len)-1-step];
    end
    return path;
  endfunction

  // Every path is worked out once, so that the many inlined scan tasks only look one up.
  tms_path_t path_table[16][16];
  initial begin
    for (int from = 0; from < 16; from ++) begin
      for (int to = 0; to < 16; to++) begin
        path_table[from][to] = shortest_path(tap_state_e'(from), tap_state_e'(to));
      end
    end
  end

  task automatic goto_state(input tap_state_e target);
    tms_path_t path;
    path = path_table[tap_bus.state][target];
    for (int step = 0; step < int'(path.len); step++) tick(path.tms[step], 1'($urandom));
    check(tap_bus.state == target, $sformatf("goto_state ended in %s", tap_bus.state.name()));
  endtask

  task automatic reset_tms();
    repeat (TLR_TICKS) tick(1'b1, 1'($urandom));
  endtask

  // An IR scan: the decode is presented from the last Shift-IR bit on, as the IR decoder would.
  task automatic load_instr(input decoded_instr_t instr,
                            input tap_state_e end_state = TAP_RUN_TEST_IDLE);
    goto_state(TAP_SHIFT_IR);
    repeat (IR_LEN_DEFAULT - 1) tick(1'b0, 1'($urandom));
    scramble_next = 1'b0;
    ir_next = instr;
    tick(1'b1, 1'($urandom));
    tick(1'b1, 1'b0);
    check(tap_bus.state == TAP_UPDATE_IR, "IR scan did not reach Update-IR");
    tick(end_state == TAP_RUN_TEST_IDLE ? 1'b0 : 1'b1, 1'b0);
    scramble_next = 1'b1;
    goto_state(end_state);
  endtask

  // A DR scan of len bits; captured holds the BSR serial output sampled before each shift edge.
  task automatic dr_scan(input logic [SCAN_MAX-1:0] value, input int unsigned len,
                         output logic [SCAN_MAX-1:0] captured,
                         input tap_state_e end_state = TAP_RUN_TEST_IDLE);
    captured = '0;
    goto_state(TAP_SHIFT_DR);
    for (int unsigned bit_index = 0; bit_index < len; bit_index++) begin
      captured[bit_index] = bsr_tdo;
      tick(bit_index == len - 1, value[bit_index]);
    end
    goto_state(end_state);
  endtask

  function automatic logic [SCAN_MAX-1:0] random_vector(input int unsigned len);
    logic [SCAN_MAX-1:0] value;
    value = '0;
    for (int unsigned bit_index = 0; bit_index < len; bit_index++) value[bit_index] = 1'($urandom);
    return value;
  endfunction

  // The boundary register content the specification's scan order gives for the present inputs:
  // input cells in bits 0..N-1, output cells in N..2N-1, ControlR cells in 2N..2N+G-1.
  function automatic logic [SCAN_MAX-1:0] spec_capture();
    logic [SCAN_MAX-1:0] value;
    value = '0;
    for (int unsigned pin = 0; pin < NUM_PINS; pin++) begin
      value[pin] = pad_in[pin];
      value[NUM_PINS+pin] = core_out[pin];
    end
    for (int unsigned group = 0; group < NUM_GROUPS; group++)
    value[2*NUM_PINS+group] = core_oe[group];
    return value;
  endfunction

  // Pads that a boundary-register vector drives under mode = 1, highz = 0.
  function automatic logic [NUM_PINS-1:0] vector_pad_out(input logic [SCAN_MAX-1:0] vector);
    logic [NUM_PINS-1:0] value;
    for (int unsigned pin = 0; pin < NUM_PINS; pin++) value[pin] = vector[NUM_PINS+pin];
    return value;
  endfunction

  function automatic logic [NUM_PINS-1:0] vector_pad_oe(input logic [SCAN_MAX-1:0] vector);
    logic [NUM_PINS-1:0] value;
    for (int unsigned pin = 0; pin < NUM_PINS; pin++)
    value[pin] = vector[2*NUM_PINS+pin/PINS_PER_CTRL];
    return value;
  endfunction

  function automatic logic [NUM_PINS-1:0] vector_core_in(input logic [SCAN_MAX-1:0] vector);
    return vector[NUM_PINS-1:0];
  endfunction

  function automatic logic [NUM_PINS-1:0] group_pads(input logic [NUM_GROUPS-1:0] per_group);
    logic [NUM_PINS-1:0] value;
    for (int unsigned pin = 0; pin < NUM_PINS; pin++) value[pin] = per_group[pin/PINS_PER_CTRL];
    return value;
  endfunction

  function automatic logic [2:0] ctrl_nets();
    return {pin_bus.mode, pin_bus.highz, pin_bus.mode_in};
  endfunction

  // The specification's Update-IR table, written out here independently of the model.
  function automatic logic [2:0] expected_nets(input decoded_instr_t instr, input logic persist,
                                               input logic [2:0] earlier, input logic iso_value);
    case (instr.pin_class)
      PIN_BSR:   return {1'b1, 1'b0, iso_value};
      PIN_HIGHZ: return {1'b1, 1'b1, iso_value};
      default:   return persist ? earlier : 3'b000;
    endcase
  endfunction

  function automatic logic expected_persist(input decoded_instr_t instr, input logic earlier);
    if (instr.instr == INSTR_CLAMP_HOLD) return 1'b1;
    if (instr.instr == INSTR_CLAMP_RELEASE) return 1'b0;
    return earlier;
  endfunction

  function automatic string instr_name(input decoded_instr_t instr);
    if (instr.instr == INSTR_EXT) return $sformatf("EXT(%s)", instr.pin_class.name());
    return instr.instr.name();
  endfunction

  // Every decode the pin logic can see: the table's instructions and an extension of each class.
  function automatic void all_decodes(output decoded_instr_t list[$]);
    list.delete();
    for (int instr = 0; instr <= INSTR_IC_RESET; instr++)
    list.push_back(decode_of(instr_e'(instr)));
    list.push_back(ext_decode(PIN_SYSTEM));
    list.push_back(ext_decode(PIN_BSR));
    list.push_back(ext_decode(PIN_HIGHZ));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Test life cycle
  // ---------------------------------------------------------------------------------------------
  task automatic begin_test(input longint unsigned watchdog_cycles);
    watchdog_limit = watchdog_cycles;
    tck_cycles = 0;
    tck = 1'b0;
    tms = 1'b1;
    tdi = 1'b0;
    iso = 1'b0;
    drive_valid = 1'b0;
    drive_group = '0;
    drive_enable = 1'b0;
    drive_data = '0;
    ir_next = random_decode();
    randomize_inputs();
    async_reset();
    reset_tms();
    tick(1'b0, 1'b0);
  endtask

  // The bound checkers must have looked at this run: a silent checker is a failed check.
  task automatic end_test();
    check(compares > 0, "no comparison with the model was made");
    check(u_tpc.u_vc_tpc_checker.edges_checked > 0, "vc_tpc_checker checked no TCK edge");
    check(u_bsr.u_vc_bsr_checker.edges_checked > 0, "vc_bsr_checker checked no TCK edge");
    check(vc_pad_fn_count_pkg::input_events > 0, "vc_pad_fn_checker saw no input change");
    $display("%s.%s: %0d TCK cycles, %0d model comparisons", TB_NAME, test_name, tck_cycles,
             compares);
    $display("PASS %s.%s", TB_NAME, test_name);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------------

  // TRST*/POR with TCK stopped clears persistence and the pin-control flops at once, from any
  // state, and the pins return to system logic without a clock edge.
  task automatic t_reset();
    logic [SCAN_MAX-1:0] captured;
    begin_test(2000);
    check(pad_out === core_out && pad_oe === group_pads(core_oe) && core_in === pad_in,
          "pins not on system logic after TRST*");
    for (int round = 0; round < 4; round++) begin
      iso = 1'($urandom);
      dr_scan(random_vector(CHAIN_LEN), 0, captured);
      load_instr(decode_of(INSTR_CLAMP_HOLD));
      load_instr(decode_of(round[0] ? INSTR_HIGHZ : INSTR_EXTEST));
      check(pin_bus.persist === 1'b1 && pin_bus.mode === 1'b1, "hold state not reached");
      randomize_inputs();
      async_reset();
      check(pad_out === core_out && pad_oe === group_pads(core_oe) && core_in === pad_in,
            "pins not back on system logic after TRST* with the hold on");
      // The preset request pipeline: HighZ clears at the first falling edge, the preset lands
      // at the second, and is released two edges after the TAP leaves Test-Logic-Reset.
      tick(1'b1, 1'b0);
      check(pin_bus.highz === 1'b0 && pin_bus.ctrl_reset_n === 1'b1,
            "first falling edge after TRST*: highz not cleared or the preset with it");
      tick(1'b1, 1'b0);
      check(pin_bus.ctrl_reset_n === 1'b0, "preset did not land at the second falling edge");
      tick(1'b0, 1'b0);
      check(pin_bus.ctrl_reset_n === 1'b0, "gated Reset* released one edge after leaving TLR");
      tick(1'b0, 1'b0);
      check(pin_bus.ctrl_reset_n === 1'b0, "gated Reset* released before the request ended");
      tick(1'b0, 1'b0);
      check(pin_bus.ctrl_reset_n === 1'b1, "gated Reset* not released after the request ended");
    end
    end_test();
  endtask

  // Persistence: set by CLAMP_HOLD, cleared by CLAMP_RELEASE, kept by every other instruction,
  // by Test-Logic-Reset and by the IR decode outside Update-IR; cleared by TRST*.
  task automatic t_persist();
    decoded_instr_t list[$];
    logic earlier;
    begin_test(20000);
    all_decodes(list);
    foreach (list[index]) begin
      for (int start = 0; start < 2; start++) begin
        load_instr(decode_of((start != 0) ? INSTR_CLAMP_HOLD : INSTR_CLAMP_RELEASE));
        check(pin_bus.persist === 1'(start), "CLAMP_HOLD/CLAMP_RELEASE did not set the flop");
        earlier = pin_bus.persist;
        load_instr(list[index], ($urandom_range(0, 1
                   ) == 1) ? TAP_RUN_TEST_IDLE : TAP_SELECT_DR_SCAN);
        check(pin_bus.persist === expected_persist(list[index], earlier), $sformatf(
              "persist %b after %s from %b", pin_bus.persist, instr_name(list[index]), earlier));
        earlier = pin_bus.persist;
        reset_tms();
        tick(1'b0, 1'b0);
        check(pin_bus.persist === earlier, "Test-Logic-Reset changed persistence");
      end
    end
    // A CLAMP_HOLD or CLAMP_RELEASE decode anywhere but Update-IR does nothing.
    for (int start = 0; start < 2; start++) begin
      load_instr(decode_of((start != 0) ? INSTR_CLAMP_HOLD : INSTR_CLAMP_RELEASE));
      scramble_next = 1'b0;
      ir_next = decode_of((start != 0) ? INSTR_CLAMP_RELEASE : INSTR_CLAMP_HOLD);
      repeat (3) tick(1'b0, 1'b0);
      goto_state(TAP_PAUSE_DR);
      repeat (3) tick(1'b0, 1'b0);
      goto_state(TAP_UPDATE_DR);
      goto_state(TAP_RUN_TEST_IDLE);
      reset_tms();  // from Run-Test/Idle through the Select states, no Update-IR on the way
      tick(1'b0, 1'b0);
      check(pin_bus.persist === 1'(start), "IR decode acted outside Update-IR");
      scramble_next = 1'b1;
    end
    load_instr(decode_of(INSTR_CLAMP_HOLD));
    async_reset();
    check(pin_bus.persist === 1'b0, "TRST* did not clear persistence");
    end_test();
  endtask

  // Mode, HighZ and ModeIn at Update-IR for every decode, from every prior pin state, with
  // persistence off and on and the isolation bit either way.
  task automatic t_pin_ctrl();
    decoded_instr_t list[$];
    logic [2:0] earlier;
    logic [2:0] expected;
    logic persist_before;
    logic [SCAN_MAX-1:0] captured;
    begin_test(100000);
    all_decodes(list);
    for (int persist_on = 0; persist_on < 2; persist_on++) begin
      for (int prior = 0; prior < 3; prior++) begin
        if (persist_on == 1 && prior == 0) continue;  // a hold always follows a test instruction
        for (int iso_value = 0; iso_value < 2; iso_value++) begin
          foreach (list[index]) begin
            async_reset();
            tick(1'b0, 1'b0);
            randomize_inputs();
            dr_scan(random_vector(CHAIN_LEN), 0, captured);
            iso = 1'($urandom);
            if (persist_on == 1) load_instr(decode_of(INSTR_CLAMP_HOLD));
            if (prior == 1) load_instr(decode_of(INSTR_EXTEST));
            if (prior == 2) load_instr(decode_of(INSTR_HIGHZ));
            earlier = ctrl_nets();
            persist_before = pin_bus.persist;
            iso = 1'(iso_value);
            load_instr(list[index]);
            expected = expected_nets(list[index], expected_persist(list[index], persist_before),
                                     earlier, 1'(iso_value));
            check(ctrl_nets() === expected, $sformatf(
                  "%s, persist %0d, prior %0d, iso %0d: mode/highz/mode_in %b, expected %b",
                  instr_name(
                      list[index]
                  ),
                  persist_on,
                  prior,
                  iso_value,
                  ctrl_nets(),
                  expected
                  ));
            check(pin_bus.ctrl_reset_n === 1'b1, "gated Reset* low outside Test-Logic-Reset");
          end
        end
      end
    end
    end_test();
  endtask

  // Test-Logic-Reset: with persistence off the pins return at the first falling edge in it and
  // the gated Reset* presets the ControlR cells; with persistence on nothing moves at all.
  task automatic t_tlr();
    logic [SCAN_MAX-1:0] vector;
    logic [SCAN_MAX-1:0] captured;
    logic [NUM_PINS-1:0] held_out;
    logic [NUM_PINS-1:0] held_oe;
    logic [2:0] held_nets;
    begin_test(20000);
    for (int round = 0; round < 4; round++) begin
      // Persistence off, from a BSR-driven or HIGHZ state with every ControlR opposite the preset.
      vector = random_vector(CHAIN_LEN);
      for (int unsigned group = 0; group < NUM_GROUPS; group++)
      vector[2*NUM_PINS+group] = !CTRL_PRESET;
      load_instr(decode_of(INSTR_SAMPLE_PRELOAD));
      dr_scan(vector, CHAIN_LEN, captured);
      load_instr(decode_of(round[0] ? INSTR_HIGHZ : INSTR_EXTEST));
      goto_state(TAP_SELECT_IR_SCAN);
      check(pin_bus.mode === 1'b1 && pin_bus.ctrl_reset_n === 1'b1,
            "pins left test control before Test-Logic-Reset");
      tick(1'b1, 1'b0);  // the model checks that the rising edge into it moves nothing
      check(tap_bus.state == TAP_TEST_LOGIC_RESET, "Test-Logic-Reset not reached");
      // Mode (and ModeIn) first, HighZ at the next edge, the preset at the one after.
      check(
          pin_bus.mode === 1'b0 && pin_bus.mode_in === 1'b0 && pin_bus.highz === round[0] &&
              pin_bus.ctrl_reset_n === 1'b1,
          "first falling edge in Test-Logic-Reset: not Mode alone that fell");
      tick(1'b1, 1'b0);
      check(ctrl_nets() === 3'b000 && pin_bus.ctrl_reset_n === 1'b1,
            "second falling edge in Test-Logic-Reset: HighZ not cleared alone");
      tick(1'b0, 1'b0);
      check(pin_bus.ctrl_reset_n === 1'b0,
            "the preset did not land at the second falling edge after the first request");
      tick(1'b0, 1'b0);
      check(pin_bus.ctrl_reset_n === 1'b0, "the preset released while still requested");
      tick(1'b0, 1'b0);
      check(pin_bus.ctrl_reset_n === 1'b1,
            "gated Reset* not released two edges after the last request");
      load_instr(decode_of(INSTR_EXTEST));
      check(pad_oe === {NUM_PINS{CTRL_PRESET}}, $sformatf(
            "ControlR not preset by the gated Reset*: pad_oe %b", pad_oe));
      check(pad_out === vector_pad_out(vector), "output cells changed by Test-Logic-Reset");
      // Persistence on: from a held BSR-driven or HIGHZ state, several passes.
      vector = random_vector(CHAIN_LEN);
      for (int unsigned group = 0; group < NUM_GROUPS; group++)
      vector[2*NUM_PINS+group] = !CTRL_PRESET;
      load_instr(decode_of(INSTR_SAMPLE_PRELOAD));
      dr_scan(vector, CHAIN_LEN, captured);
      iso = 1'($urandom);
      load_instr(decode_of(INSTR_CLAMP_HOLD));
      if (round[1]) load_instr(decode_of(INSTR_HIGHZ));
      held_out  = pad_out;
      held_oe   = pad_oe;
      held_nets = ctrl_nets();
      repeat (3) begin
        goto_state(TAP_SELECT_IR_SCAN);
        repeat (TLR_TICKS + 2) begin
          tick(1'b1, 1'b0);
          check(
              ctrl_nets() === held_nets && pin_bus.ctrl_reset_n === 1'b1 &&
                pin_bus.persist === 1'b1,
              "a pin-control net moved in Test-Logic-Reset with hold");
          check(pad_out === held_out && pad_oe === held_oe,
                "a pad moved in Test-Logic-Reset with the hold on");
        end
        tick(1'b0, 1'b0);
      end
      load_instr(decode_of(INSTR_CLAMP_RELEASE));
      check(pad_oe === vector_pad_oe(vector), "ControlR preset although persistence was on");
      reset_tms();
      tick(1'b0, 1'b0);
    end
    end_test();
  endtask

  // Capture-DR under SAMPLE/PRELOAD and EXTEST loads core_out, core_oe and pad_in in the scan
  // order of the specification; under every other instruction the register neither captures
  // nor shifts nor updates.
  task automatic t_capture();
    decoded_instr_t list[$];
    logic [SCAN_MAX-1:0] captured;
    logic [SCAN_MAX-1:0] expected;
    logic [SCAN_MAX-1:0] kept;
    logic [NUM_PINS-1:0] held_out;
    logic [NUM_PINS-1:0] held_oe;
    begin_test(50000);
    for (int round = 0; round < 8; round++) begin
      if (round == 4) load_instr(decode_of(INSTR_CLAMP_HOLD));  // SAMPLE under hold too
      load_instr(decode_of(round[0] ? INSTR_EXTEST : INSTR_SAMPLE_PRELOAD));
      randomize_inputs();
      expected = spec_capture();
      dr_scan(random_vector(CHAIN_LEN), CHAIN_LEN, captured);
      check(captured[CHAIN_LEN-1:0] === expected[CHAIN_LEN-1:0], $sformatf(
            "capture under %s: %h, expected %h",
            round[0] ? "EXTEST" : "SAMPLE/PRELOAD",
            captured[CHAIN_LEN-1:0],
            expected[CHAIN_LEN-1:0]
            ));
    end
    async_reset();
    tick(1'b0, 1'b0);
    all_decodes(list);
    foreach (list[index]) begin
      if (list[index].dr_sel == DR_BSR) continue;
      load_instr(decode_of(INSTR_SAMPLE_PRELOAD));
      kept = random_vector(CHAIN_LEN);
      kept[0] = 1'b0;
      kept[1] = 1'b1;  // bit 0 and bit 1 differ, so a shift shows at the serial output
      dr_scan(kept, CHAIN_LEN, captured);
      load_instr(list[index]);
      held_out  = pad_out;
      held_oe   = pad_oe;
      pad_in[0] = !kept[0];
      check(bsr_tdo === kept[0], "serial output is not the shift stage's bit 0");
      dr_scan(random_vector(CHAIN_LEN), CHAIN_LEN, captured);
      check(captured[CHAIN_LEN-1:0] === {CHAIN_LEN{kept[0]}}, $sformatf(
            "boundary register captured or shifted under %s", instr_name(list[index])));
      if (pin_bus.mode === 1'b1)
        check(pad_out === held_out && pad_oe === held_oe, $sformatf(
              "Update-DR under %s changed the update stage", instr_name(list[index])));
      load_instr(decode_of(INSTR_EXTEST));
      check(pad_out === vector_pad_out(kept), $sformatf(
            "update stage changed under %s", instr_name(list[index])));
    end
    end_test();
  endtask

  // Update-DR loads the update stage under SAMPLE/PRELOAD and EXTEST; held pins take a PRELOAD at
  // that Update-DR and no sooner; core_in shows the input cells under isolation.
  task automatic t_update();
    logic [SCAN_MAX-1:0] vector;
    logic [SCAN_MAX-1:0] captured;
    logic [NUM_PINS-1:0] before_out;
    logic [NUM_PINS-1:0] before_oe;
    begin_test(50000);
    for (int round = 0; round < 6; round++) begin
      // PRELOAD with persistence off: pins stay on system logic.
      load_instr(decode_of(INSTR_SAMPLE_PRELOAD));
      vector = random_vector(CHAIN_LEN);
      dr_scan(vector, CHAIN_LEN, captured);
      check(pad_out === core_out && pad_oe === group_pads(core_oe),
            "PRELOAD without hold moved the pins off system logic");
      iso = 1'b1;
      load_instr(decode_of(INSTR_EXTEST));
      check(pad_out === vector_pad_out(vector) && pad_oe === vector_pad_oe(vector
            ) && core_in === vector_core_in(vector), "EXTEST did not apply the preloaded vector");
      // EXTEST scan: pins move at the falling edge in Update-DR only.
      vector = random_vector(CHAIN_LEN);
      before_out = pad_out;
      before_oe = pad_oe;
      dr_scan(vector, CHAIN_LEN, captured, TAP_EXIT1_DR);
      check(pad_out === before_out && pad_oe === before_oe,
            "pins moved at Capture-DR or in Shift-DR");
      tick(1'b1, 1'b0);
      check(tap_bus.state == TAP_UPDATE_DR, "Update-DR not reached");
      check(pad_out === vector_pad_out(vector) && pad_oe === vector_pad_oe(vector
            ) && core_in === vector_core_in(vector), "EXTEST Update-DR did not load the vector");
      // PRELOAD under hold: held pins take the vector at that Update-DR.
      load_instr(decode_of(INSTR_CLAMP_HOLD));
      load_instr(decode_of(INSTR_SAMPLE_PRELOAD));
      check(pad_out === vector_pad_out(vector) && pad_oe === vector_pad_oe(vector),
            "SAMPLE/PRELOAD under hold released the pins");
      before_out = pad_out;
      before_oe = pad_oe;
      vector = random_vector(CHAIN_LEN);
      dr_scan(vector, CHAIN_LEN, captured, TAP_EXIT1_DR);
      check(pad_out === before_out && pad_oe === before_oe,
            "held pins moved before the PRELOAD's Update-DR");
      tick(1'b1, 1'b0);
      check(pad_out === vector_pad_out(vector) && pad_oe === vector_pad_oe(vector),
            "held pins did not take the PRELOAD vector at Update-DR");
      tick(1'b0, 1'b0);
      iso = 1'b0;
      load_instr(decode_of(INSTR_CLAMP_RELEASE));
      reset_tms();
      tick(1'b0, 1'b0);
    end
    end_test();
  endtask

  // The engine's DRIVE port writes one group's output-cell and ControlR update flops at the next
  // falling edge; input cells and the other groups keep their values; data bits past a short
  // last group go nowhere.
  task automatic t_drive();
    logic [SCAN_MAX-1:0] vector;
    logic [SCAN_MAX-1:0] captured;
    logic [NUM_PINS-1:0] expected_out;
    logic [NUM_PINS-1:0] expected_oe;
    logic [NUM_PINS-1:0] expected_core_in;
    logic [7:0] data;
    logic enable;
    int unsigned group;
    begin_test(50000);
    load_instr(decode_of(INSTR_SAMPLE_PRELOAD));
    vector = random_vector(CHAIN_LEN);
    dr_scan(vector, CHAIN_LEN, captured);
    iso = 1'b1;
    load_instr(decode_of(INSTR_INIT_RUN));
    expected_out = vector_pad_out(vector);
    expected_oe = vector_pad_oe(vector);
    expected_core_in = vector_core_in(vector);
    for (int round = 0; round < 8 * NUM_GROUPS; round++) begin
      group  = $urandom_range(0, NUM_GROUPS - 1);
      data   = 8'($urandom);
      enable = 1'($urandom);
      request_drive(group, enable, data);
      // The model checks that the rising edge presenting the DRIVE moves no pin.
      tick(1'b0, 1'b0);
      for (int unsigned member = 0; member < PINS_PER_CTRL; member++) begin
        int unsigned pin = group * PINS_PER_CTRL + member;
        if (pin < NUM_PINS) begin
          expected_out[pin] = data[member];
          expected_oe[pin]  = enable;
        end
      end
      check(pad_out === expected_out && pad_oe === expected_oe, $sformatf(
            "DRIVE group %0d enable %b data %h: pad_out %b pad_oe %b, expected %b %b",
            group,
            enable,
            data,
            pad_out,
            pad_oe,
            expected_out,
            expected_oe
            ));
      check(core_in === expected_core_in, "DRIVE changed an input cell");
      // Idle periods between drives keep everything.
      repeat ($urandom_range(0, 2)) tick(1'b0, 1'b0);
    end
    end_test();
  endtask

  // Core-input isolation follows the CORE_CTRL bit sampled at Update-IR and changes only there.
  task automatic t_isolation();
    logic [SCAN_MAX-1:0] vector;
    logic [SCAN_MAX-1:0] captured;
    begin_test(30000);
    load_instr(decode_of(INSTR_SAMPLE_PRELOAD));
    vector = random_vector(CHAIN_LEN);
    dr_scan(vector, CHAIN_LEN, captured);
    // Isolation off: core_in follows the pads under every test instruction.
    iso = 1'b0;
    load_instr(decode_of(INSTR_EXTEST));
    check(pin_bus.mode_in === 1'b0, "mode_in set without the isolation bit");
    repeat (4) begin
      randomize_inputs();
      #(QUARTER);
      check(core_in === pad_in, "core_in does not follow pad_in without isolation");
      tick(1'b0, 1'b0);
    end
    // The bit changing while EXTEST stays current does nothing until the next Update-IR.
    iso = 1'b1;
    repeat (3) tick(1'b0, 1'b0);
    check(pin_bus.mode_in === 1'b0, "mode_in changed without an Update-IR");
    load_instr(decode_of(INSTR_CLAMP));
    check(pin_bus.mode_in === 1'b1, "mode_in not set at Update-IR with the isolation bit");
    repeat (4) begin
      randomize_inputs();
      #(QUARTER);
      check(core_in === vector_core_in(vector), "isolated core_in follows the pads");
      tick(1'b0, 1'b0);
    end
    iso = 1'b0;
    repeat (3) tick(1'b0, 1'b0);
    check(pin_bus.mode_in === 1'b1, "mode_in cleared without an Update-IR");
    iso = 1'b1;
    load_instr(decode_of(INSTR_HIGHZ));
    check(pin_bus.mode_in === 1'b1 && pad_oe === '0, "HIGHZ with isolation");
    // Persistence off: a system instruction clears isolation whatever the bit says.
    load_instr(decode_of(INSTR_BYPASS));
    check(pin_bus.mode_in === 1'b0, "system instruction kept isolation with persistence off");
    // Persistence on: a system instruction keeps isolation even with the bit now clear.
    load_instr(decode_of(INSTR_CLAMP_HOLD));
    iso = 1'b0;
    load_instr(decode_of(INSTR_IDCODE));
    check(pin_bus.mode_in === 1'b1, "held isolation dropped by a system instruction");
    reset_tms();
    tick(1'b0, 1'b0);
    check(pin_bus.mode_in === 1'b1, "held isolation dropped by Test-Logic-Reset");
    load_instr(decode_of(INSTR_CLAMP_RELEASE));
    check(pin_bus.mode_in === 1'b0, "CLAMP_RELEASE with the bit clear kept isolation");
    end_test();
  endtask

  // Random TMS, decodes, isolation bit, DRIVEs, pins and TRST* against the model at every edge.
  task automatic t_random();
    int unsigned trst_count = 0;
    int unsigned hold_tlr_falls = 0;
    int unsigned update_ir_count = 0;
    int unsigned update_dr_bsr = 0;
    int unsigned drive_count = 0;
    begin_test(40000);
    for (int step = 0; step < 30000; step++) begin
      int unsigned roll;
      roll = $urandom_range(0, 999);
      if (roll < 3) begin
        async_reset();
        trst_count++;
        continue;
      end
      if (roll < 60) randomize_inputs();
      if (roll >= 990) iso = !iso;
      // The engine presents a DRIVE only from a Run-Test/Idle rising edge; the specification does
      // not say what a DRIVE at the same falling edge as an Update-DR would do.
      // Nor while a ControlR preset is requested or applied: the engine can only drive under
      // INIT_RUN, loaded at least six edges after Test-Logic-Reset, when the preset is over.
      if (roll >= 900 && roll < 975 && tap_bus.state == TAP_RUN_TEST_IDLE &&
          model.ctrl_reset_n === 1'b1 && !model.preset_req && !model.preset_due) begin
        request_drive($urandom_range(0, NUM_GROUPS - 1), 1'($urandom), 8'($urandom));
        drive_count++;
      end
      if (tap_bus.state == TAP_TEST_LOGIC_RESET && pin_bus.persist === 1'b1) hold_tlr_falls++;
      if (tap_bus.state == TAP_UPDATE_IR) update_ir_count++;
      if (tap_bus.state == TAP_UPDATE_DR && tap_bus.cur.dr_sel == DR_BSR) update_dr_bsr++;
      // TMS high about one time in three walks every state and reaches Test-Logic-Reset often.
      tick($urandom_range(0, 2) == 0, 1'($urandom));
    end
    $display("%s.%s: %0d TRST*, %0d Update-IR, %0d BSR Update-DR, %0d DRIVE, %0d hold TLR falls",
             TB_NAME, test_name, trst_count, update_ir_count, update_dr_bsr, drive_count,
             hold_tlr_falls);
    check(
        trst_count > 0 && update_ir_count > 100 && update_dr_bsr > 0 && drive_count > 0 &&
          hold_tlr_falls > 0,
        "random run did not reach every event kind");
    end_test();
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    case (test_name)
      "reset":     t_reset();
      "persist":   t_persist();
      "pin_ctrl":  t_pin_ctrl();
      "tlr":       t_tlr();
      "capture":   t_capture();
      "update":    t_update();
      "drive":     t_drive();
      "isolation": t_isolation();
      "random":    t_random();
      default:     fail($sformatf("unknown test %s", test_name));
    endcase
    $finish;
  end

endmodule

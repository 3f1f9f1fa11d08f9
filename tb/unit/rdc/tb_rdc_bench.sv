`timescale 1ns / 1ps
// Unit bench of the TRST* reset-domain crossings: the TAP, the INIT_DATA register with its
// program store and the system-clock field crossing. TRST* is swept in small steps across the
// Update-DR falling edge of a program write and across the rising edge at which the field
// crossing samples a new field value; each result is compared with the reference model.
module tb_rdc_bench
  import vc_pkg::*;
  import vc_ref_engine_pkg::*;
#(
    parameter string TB_NAME = "tb_rdc",
    parameter int unsigned NUM_FIELDS = NUM_FIELDS_DEFAULT,
    parameter logic [NUM_FIELDS*FIELD_W-1:0] FIELD_RESET = FIELD_RESET_DEFAULT,
    parameter int unsigned CMD_DEPTH = CMD_DEPTH_DEFAULT
);

  localparam int unsigned FIELDS_W = NUM_FIELDS * FIELD_W;
  localparam realtime HALF_PERIOD = 20.0;  // TCK 25 MHz
  localparam realtime SYS_HALF_PERIOD = 10.0;  // sys_clk 50 MHz
  // The sweep: TRST* falls at the swept edge plus an offset from -SWEEP_SPAN to +SWEEP_SPAN.
  localparam realtime SWEEP_SPAN = 2.0;
  localparam realtime SWEEP_STEP = 0.1;
  localparam int unsigned SWEEP_POINTS = 41;
  localparam realtime TRST_LOW = 5.0;
  // sys_clk edges for a field word to cross with TCK running (the handshake, counted
  // generously), and the edge after TRST* falls by which sys_fields shows the reset value: the
  // source-reset path is low at most three edges after TRST*, the next edge loads it.
  localparam int unsigned SETTLE_SYS_EDGES = 24;
  localparam int unsigned TRST_RESET_EDGES = 4;
  localparam int unsigned STOPPED_SYS_EDGES = 40;
  // The three-edge program write: TRST* is swept around edge k (Update-DR), k+1 and k+2.
  localparam int unsigned WRITE_EDGES = 3;
  // The coarse sweep: TRST* from before edge k to after edge k+2, in steps between edges.
  localparam realtime COARSE_FROM = -10.0;
  localparam realtime COARSE_STEP = 2.5;
  localparam int unsigned COARSE_POINTS = 41;
  // The field crossing's coarse sweep: from before the sampling edge to past the word's showing.
  localparam realtime FIELD_COARSE_FROM = -10.0;
  localparam int unsigned FIELD_COARSE_POINTS = 65;
  localparam longint unsigned WATCHDOG_TCK = 200_000;

  // ---------------------------------------------------------------------------------------------
  // Units under test
  // ---------------------------------------------------------------------------------------------
  logic                tck = 1'b0;
  logic                tms = 1'b1;
  logic                tdi = 1'b0;
  logic                trst_n = 1'b1;
  logic                por_n = 1'b1;
  logic                sys_clk = 1'b0;
  logic                tck_rst_n;
  logic                sys_rst_n;
  logic                ir_tdo;
  logic                bypass_tdo;
  logic                idcode_tdo;
  logic                init_data_tdo;
  logic [FIELDS_W-1:0] fields;
  logic                sys_persist;
  logic                sys_test_mode;
  logic [FIELDS_W-1:0] sys_fields;
  logic [    PC_W-1:0] fetch_addr = '0;

  vc_tap_if tap_bus ();
  vc_prog_if prog ();
  vc_pin_ctrl_if pin_ctrl ();

  // The engine side of the program interface is the bench: it reads the store through the fetch
  // port (combinational, so also with TCK stopped) and writes no field.
  assign prog.fetch_addr = fetch_addr;
  assign prog.fw_valid = 1'b0;
  assign prog.fw_index = '0;
  assign prog.fw_value = '0;
  assign prog.status = '0;
  assign pin_ctrl.persist = 1'b0;
  assign pin_ctrl.mode = 1'b0;
  assign pin_ctrl.highz = 1'b0;
  assign pin_ctrl.mode_in = 1'b0;
  assign pin_ctrl.ctrl_reset_n = 1'b1;

  vc_tap u_tap (
      .tck            (tck),
      .tms            (tms),
      .tdi            (tdi),
      .trst_n         (trst_n),
      .por_n          (por_n),
      .tck_rst_n      (tck_rst_n),
      .tap            (tap_bus.tap),
      .ir_persist     (1'b0),
      .ir_engine_busy (1'b0),
      .ir_engine_error(1'b0),
      .ir_tdo         (ir_tdo),
      .bypass_tdo     (bypass_tdo),
      .idcode_tdo     (idcode_tdo)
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

  vc_reset_sync u_sys_reset_sync (
      .clk   (sys_clk),
      .arst_n(por_n),
      .rst_n (sys_rst_n)
  );

  vc_sys_sync #(
      .NUM_FIELDS (NUM_FIELDS),
      .FIELD_RESET(FIELD_RESET)
  ) u_sys_sync (
      .tck          (tck),
      .tck_rst_n    (tck_rst_n),
      .por_n        (por_n),
      .sys_clk      (sys_clk),
      .sys_rst_n    (sys_rst_n),
      .pins         (pin_ctrl.monitor),
      .fields       (fields),
      .sys_persist  (sys_persist),
      .sys_test_mode(sys_test_mode),
      .sys_fields   (sys_fields)
  );

  // sys_clk runs free from a phase drawn per seed, off the TCK grid by a fraction of a ns.
  initial begin
    #(real'($urandom_range(1, 999)) / 1000.0 + real'($urandom_range(0, 19)));
    forever begin
      #(SYS_HALF_PERIOD);
      sys_clk = ~sys_clk;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------------------------
  string test_name = "none";
  longint unsigned tck_cycles = 0;
  vc_ref_engine model;
  int unsigned checks = 0;

  initial
    model = new(
        NUM_PINS_DEFAULT,
        PINS_PER_CTRL_DEFAULT,
        NUM_FIELDS,
        CMD_DEPTH,
        (MAX_FIELDS * FIELD_W)'(FIELD_RESET)
    );

  function automatic void fail(input string reason);
    $display("FAIL %s.%s: %s at %0.3f ns", TB_NAME, test_name, reason, $realtime);
    $fatal(1);
  endfunction

  function automatic void check(input bit condition, input string reason);
    checks++;
    if (condition !== 1'b1) fail(reason);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // TAP access: TMS/TDI set at the start of a period, the rising edge half a period later and the
  // falling edge at its end. TDO is sampled just before the rising edge.
  // ---------------------------------------------------------------------------------------------
  init_data_vec_t shifted_out;
  int unsigned shifted_count = 0;

  task automatic tick(input logic tms_value, input logic tdi_value);
    tms = tms_value;
    tdi = tdi_value;
    #(HALF_PERIOD);
    if (tap_bus.state == TAP_SHIFT_DR) begin
      shifted_out[shifted_count] = init_data_tdo;
      shifted_count++;
    end
    tck = 1'b1;
    #(HALF_PERIOD);
    tck = 1'b0;
    tck_cycles++;
    if (tck_cycles > WATCHDOG_TCK) fail($sformatf("watchdog: %0d TCK cycles", WATCHDOG_TCK));
  endtask

  function automatic tap_state_e next_state(input tap_state_e current, input logic tms_value);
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
      default:              return tms_value ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
    endcase
  endfunction

  // The few paths the bench takes, each a fixed TMS sequence from Run-Test/Idle or Update-DR.
  task automatic to_run_test_idle();
    if (tap_bus.state == TAP_TEST_LOGIC_RESET || tap_bus.state == TAP_UPDATE_DR ||
        tap_bus.state == TAP_UPDATE_IR) begin
      tick(1'b0, 1'b0);
    end
    check(tap_bus.state == TAP_RUN_TEST_IDLE, $sformatf(
          "bench error: Run-Test/Idle not reached from %s", tap_bus.state.name()));
  endtask

  task automatic test_logic_reset();
    repeat (5) tick(1'b1, 1'b0);
  endtask

  task automatic load_ir(input logic [IR_LEN_DEFAULT-1:0] opcode);
    to_run_test_idle();
    tick(1'b1, 1'b0);
    tick(1'b1, 1'b0);
    tick(1'b0, 1'b0);
    tick(1'b0, 1'b0);
    for (int unsigned index = 0; index < IR_LEN_DEFAULT; index++) begin
      tick(index == IR_LEN_DEFAULT - 1, opcode[index]);
    end
    tick(1'b1, 1'b0);
    check(tap_bus.state == TAP_UPDATE_IR, "bench error: IR scan did not reach Update-IR");
    tick(1'b0, 1'b0);
  endtask

  // A DR scan from Run-Test/Idle up to Exit1-DR; the caller takes the tick into Update-DR.
  task automatic scan_to_exit1(input init_data_vec_t value, input int unsigned len);
    to_run_test_idle();
    tick(1'b1, 1'b0);
    tick(1'b0, 1'b0);
    tick(1'b0, 1'b0);
    shifted_count = 0;
    shifted_out   = '0;
    for (int unsigned index = 0; index < len; index++) tick(index == len - 1, value[index]);
    check(tap_bus.state == TAP_EXIT1_DR, "bench error: DR scan did not reach Exit1-DR");
  endtask

  task automatic scan_dr(input init_data_vec_t value, output init_data_vec_t captured);
    scan_to_exit1(value, model.init_data_len());
    tick(1'b1, 1'b0);
    check(tap_bus.state == TAP_UPDATE_DR, "bench error: DR scan did not reach Update-DR");
    model.update_init_data(value);
    captured = shifted_out;
    tick(1'b0, 1'b0);
  endtask

  // Readback through the INIT_DATA capture: one scan moves the pointer, the next captures.
  task automatic read_back(input int unsigned address, output logic [CMD_W-1:0] word);
    init_data_vec_t captured;
    scan_dr(model.pointer_vec(PROG_ADDR_W'(address)), captured);
    scan_dr(model.pointer_vec(PROG_ADDR_W'(address)), captured);
    check(captured[ID_PROG_ADDR_LSB+:PROG_ADDR_W] === PROG_ADDR_W'(address),
          "readback pointer not at the address scanned in");
    word = captured[ID_PROG_WORD_LSB+:CMD_W];
  endtask

  // POR with TCK stopped, released with TMS high; the TAP then leaves Test-Logic-Reset.
  task automatic power_on_reset();
    tms = 1'b1;
    #(HALF_PERIOD);
    por_n = 1'b0;
    model.por();
    #(4 * HALF_PERIOD);
    por_n = 1'b1;
    #(HALF_PERIOD);
    test_logic_reset();
  endtask

  // TRST* at `edge_time + offset`, low for TRST_LOW, released with TMS high. Runs beside the
  // TAP access that contains the edge.
  realtime trst_fall_time = -1.0;
  int unsigned sys_edges_since_trst = 0;
  always @(posedge sys_clk) sys_edges_since_trst++;

  task automatic trst_at(input realtime edge_time, input realtime offset);
    #(edge_time + offset - $realtime);
    trst_n = 1'b0;
    trst_fall_time = $realtime;
    sys_edges_since_trst = 0;
    #(TRST_LOW);
    trst_n = 1'b1;
  endtask

  function automatic realtime sweep_offset(input int unsigned point);
    return -SWEEP_SPAN + SWEEP_STEP * real'(point);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Program write cut by TRST*. A word is written in three falling edges: k (Update-DR) clears
  // its valid bit and stages it, k+1 writes it, k+2 sets the valid bit. The word after TRST*,
  // read at once through the fetch port with TCK stopped and then through the INIT_DATA readback,
  // must be what the specification's table gives for where TRST* lands (compared with the model
  // without the write, with it, and unloaded), and a word read as valid is always whole.
  // ---------------------------------------------------------------------------------------------
  typedef enum int {
    OUTCOME_OLD,
    OUTCOME_NEW,
    OUTCOME_UNLOADED
  } outcome_e;

  // The outcomes the specification allows for TRST* at `offset` ns from edge k.
  function automatic logic [2:0] allowed_outcomes(input realtime offset, input bit tck_stops);
    realtime edge_k1;
    realtime edge_k2;
    realtime half_step;
    edge_k1   = 2 * HALF_PERIOD;
    edge_k2   = 4 * HALF_PERIOD;
    half_step = SWEEP_STEP / 2;
    if (offset < -half_step) return 3'b001;  // old word, old valid bit
    if (offset <= half_step) return 3'b101;  // old whole word or unloaded
    if (tck_stops || offset < edge_k2 - half_step) return 3'b100;  // unloaded
    if (offset <= edge_k2 + half_step) return 3'b110;  // new whole word or unloaded
    return 3'b010;  // new word, loaded
  endfunction

  function automatic string outcome_name(input outcome_e outcome);
    case (outcome)
      OUTCOME_OLD: return "old";
      OUTCOME_NEW: return "new";
      default:     return "unloaded";
    endcase
  endfunction

  // Classifies the word at `address` against the models without and with the write; a valid word
  // that is neither model's whole word fails at once.
  task automatic store_outcome(input int unsigned address, input vc_ref_engine no_write,
                               input vc_ref_engine written, input string where,
                               output outcome_e outcome);
    logic [CMD_W-1:0] word;
    logic             valid;
    fetch_addr = PC_W'(address);
    #0.001;
    word  = prog.fetch_word;
    valid = prog.fetch_valid;
    checks++;
    if (valid === 1'b0) begin
      if (word !== '0)
        fail($sformatf("%s: unloaded word %0d reads %04h, not 0", where, address, word));
      outcome = OUTCOME_UNLOADED;
    end else if (valid === 1'b1 && word === written.word[address]) begin
      outcome = OUTCOME_NEW;
    end else if (valid === 1'b1 && no_write.word_valid[address] &&
                 word === no_write.word[address]) begin
      outcome = OUTCOME_OLD;
    end else begin
      fail($sformatf(
           "%s: word %0d reads %04h valid %b: neither the old word %04h (valid %b) nor the new %04h",
           where,
           address,
           word,
           valid,
           no_write.word[address],
           no_write.word_valid[address],
           written.word[address]
           ));
    end
  endtask

  // One cut write: TRST* at `offset` ns from edge k. With tck_stops TCK stops after edge k,
  // otherwise it runs on through Select-DR-Scan (k+1), Capture-DR (k+2), Exit1-DR and Pause-DR.
  task automatic cut_write(input realtime offset, input bit overwrite, input bit tck_stops,
                           input string where, inout int unsigned outcomes[3]);
    int unsigned address;
    int unsigned neighbour;
    logic [CMD_W-1:0] old_word;
    logic [CMD_W-1:0] new_word;
    logic [CMD_W-1:0] word;
    logic [2:0] allowed;
    init_data_vec_t captured;
    vc_ref_engine no_write;
    vc_ref_engine written;
    outcome_e outcome;
    realtime fall_time;
    // A POR before every first write: the word was never loaded since.
    if (!overwrite) power_on_reset();
    address   = $urandom_range(0, CMD_DEPTH - 1);
    neighbour = (address + 1) % CMD_DEPTH;
    old_word  = CMD_W'($urandom);
    new_word  = ~old_word;  // any mix of the two words is neither
    load_ir(OP_INIT_SETUP_DEFAULT);
    if (overwrite) scan_dr(model.prog_write_vec(PROG_ADDR_W'(address), old_word), captured);
    // A neighbour word that must survive untouched.
    scan_dr(model.prog_write_vec(PROG_ADDR_W'(neighbour), CMD_W'($urandom)), captured);
    scan_to_exit1(model.prog_write_vec(PROG_ADDR_W'(address), new_word), model.init_data_len());
    no_write = new model;
    no_write.trst();
    written = new model;
    written.update_init_data(model.prog_write_vec(PROG_ADDR_W'(address), new_word));
    written.trst();
    fall_time = $realtime + 2 * HALF_PERIOD;
    fork
      trst_at(fall_time, offset);
      begin
        tick(1'b1, 1'b0);  // into Update-DR: its falling edge is k
        if (!tck_stops) begin
          tick(1'b1, 1'b0);  // Select-DR-Scan: k+1
          tick(1'b0, 1'b0);  // Capture-DR: k+2
          tick(1'b1, 1'b0);  // Exit1-DR
          tick(1'b0, 1'b0);  // Pause-DR
        end
        tms = 1'b1;
      end
    join
    // TCK stopped: the store as TRST* left it.
    #(4 * HALF_PERIOD);
    store_outcome(address, no_write, written, $sformatf(
                  "%s, TRST* at %0.1f ns, TCK stopped", where, offset), outcome);
    allowed = allowed_outcomes(offset, tck_stops);
    // A word never loaded before the write: its old state is unloaded.
    if (!overwrite && allowed[OUTCOME_OLD]) allowed[OUTCOME_UNLOADED] = 1'b1;
    if (!allowed[outcome])
      fail($sformatf(
           "%s: TRST* at %0.1f ns from the Update-DR edge left the %s word (allowed %b)",
           where,
           offset,
           outcome_name(
               outcome
           ),
           allowed
           ));
    outcomes[outcome]++;
    model = (outcome == OUTCOME_NEW) ? written : no_write;
    if (outcome == OUTCOME_UNLOADED) model.word_valid[address] = 1'b0;
    store_outcome(neighbour, model, model, "neighbour word", outcome);
    check(outcome != OUTCOME_UNLOADED, "the neighbour word was unloaded by the cut write");
    // TCK runs again: the same word through the readback, and the store stays as it is.
    test_logic_reset();
    load_ir(OP_INIT_SETUP_DEFAULT);
    read_back(address, word);
    check(word === (model.word_valid[address] ? model.word[address] : '0), $sformatf(
          "readback of word %0d after TRST* at %0.1f ns: %04h, model %04h valid %b",
          address,
          offset,
          word,
          model.word[address],
          model.word_valid[address]
          ));
    fetch_addr = PC_W'(address);
    #0.001;
    check(
        prog.fetch_valid === model.word_valid[address] &&
          (!model.word_valid[address] || prog.fetch_word === model.word[address]),
        "the word changed after the cut write, with TCK running again");
  endtask

  // Fine sweeps around edge k, k+1 or k+2 (TCK running), around edge k with TCK stopped after
  // it, or the coarse sweep over the whole write; each over an overwrite and a first write.
  task automatic t_prog_trst_sweep(input int edge_index, input bit tck_stops);
    int unsigned outcomes[3] = '{0, 0, 0};
    power_on_reset();
    for (int unsigned point = 0; point < 2 * SWEEP_POINTS; point++) begin
      realtime offset;
      if (edge_index < 0) offset = COARSE_FROM + COARSE_STEP * real'(point % COARSE_POINTS);
      else offset = 2 * HALF_PERIOD * real'(edge_index) + sweep_offset(point % SWEEP_POINTS);
      cut_write(offset, point < SWEEP_POINTS, tck_stops,
                point < SWEEP_POINTS ? "overwrite" : "first write", outcomes);
    end
    $display("%s.%s: %0d old words, %0d new words, %0d unloaded over %0d TRST* instants", TB_NAME,
             test_name, outcomes[OUTCOME_OLD], outcomes[OUTCOME_NEW], outcomes[OUTCOME_UNLOADED],
             2 * SWEEP_POINTS);
    // Every sweep crosses an edge where the outcome changes.
    case (edge_index)
      0:
      check(outcomes[OUTCOME_OLD] > 0 && outcomes[OUTCOME_UNLOADED] > 0,
            "the sweep did not cross edge k");
      1:
      check(outcomes[OUTCOME_UNLOADED] == 2 * SWEEP_POINTS,
            "TRST* around edge k+1 left a word loaded");
      2:
      check(outcomes[OUTCOME_UNLOADED] > 0 && outcomes[OUTCOME_NEW] > 0,
            "the sweep did not cross edge k+2");
      default:
      check(
          outcomes[OUTCOME_OLD] > 0 && outcomes[OUTCOME_UNLOADED] > 0 && outcomes[OUTCOME_NEW] > 0,
          "the coarse sweep did not see all three outcomes");
    endcase
  endtask

  // ---------------------------------------------------------------------------------------------
  // Field crossing cut by TRST*. A FIELD_WE scan writes a new field value; TRST* is swept across
  // the next rising edge, where the crossing's source side samples it. sys_fields may only show
  // the old value, the new one or the reset value (the bound checker sees every change), and
  // must end at the reset value, with TCK stopped after TRST* and with TCK running.
  // ---------------------------------------------------------------------------------------------
  function automatic logic [FIELDS_W-1:0] random_fields();
    logic [FIELDS_W-1:0] value;
    for (int unsigned index = 0; index < FIELDS_W; index += 32) value[index+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [MAX_FIELDS*FIELD_W-1:0] wide(input logic [FIELDS_W-1:0] value);
    return (MAX_FIELDS * FIELD_W)'(value);
  endfunction

  logic [FIELDS_W-1:0] allowed_values[3];
  bit allowed_on = 1'b0;
  always @(sys_fields) begin
    if (allowed_on && sys_fields !== allowed_values[0] && sys_fields !== allowed_values[1] &&
        sys_fields !== allowed_values[2]) begin
      fail($sformatf(
           "sys_fields %h is neither the old %h, the new %h nor the reset value %h",
           sys_fields,
           allowed_values[0],
           allowed_values[1],
           allowed_values[2]
           ));
    end
  end

  task automatic settle_sys(input int unsigned edges);
    repeat (edges) @(posedge sys_clk);
    #0.5;
  endtask

  // The fine sweep crosses the sampling edge; the coarse one runs TRST* on over the whole
  // crossing (the destination taking the word, checking it and showing it), TCK stopped.
  task automatic t_fields_trst_sweep(input bit coarse);
    int unsigned reached_stopped = 0;
    int unsigned points;
    logic [FIELDS_W-1:0] old_value;
    logic [FIELDS_W-1:0] new_value;
    init_data_vec_t captured;
    points = coarse ? FIELD_COARSE_POINTS : SWEEP_POINTS;
    power_on_reset();
    load_ir(OP_INIT_SETUP_DEFAULT);
    for (int unsigned point = 0; point < 2 * points; point++) begin
      realtime offset;
      realtime rise_time;
      bit tck_stops = point < points;
      if (coarse) offset = FIELD_COARSE_FROM + COARSE_STEP * real'(point % points);
      else offset = sweep_offset(point % points);
      // The old value, settled at sys_fields with TCK running.
      old_value = random_fields();
      scan_dr(model.field_write_vec('0, wide(old_value)), captured);
      repeat (8) tick(1'b0, 1'b0);
      settle_sys(SETTLE_SYS_EDGES);
      repeat (8) tick(1'b0, 1'b0);
      check(sys_fields === old_value, $sformatf(
            "sys_fields %h, the settled fields %h", sys_fields, old_value));
      new_value = ~old_value;
      allowed_values = '{old_value, new_value, FIELD_RESET};
      allowed_on = 1'b1;
      // The new value lands at the Update-DR falling edge; the crossing samples it at the next
      // rising edge, half a period later, with the TAP in Run-Test/Idle.
      scan_to_exit1(model.field_write_vec('0, wide(new_value)), model.init_data_len());
      tick(1'b1, 1'b0);
      #1.0;
      check(fields === new_value, "FIELD_WE Update-DR did not load the fields");
      rise_time = $realtime + HALF_PERIOD;
      fork
        trst_at(rise_time, offset);
        tick(1'b0, 1'b0);
      join_none
      #(HALF_PERIOD + SWEEP_SPAN + TRST_LOW + 1.0);
      tms = 1'b1;
      wait fork;
      model.trst();
      check(fields === FIELD_RESET, "TRST* did not reset the fields");
      if (tck_stops) begin
        // TCK stopped after TRST*: the reset value by the TRST_RESET_EDGES-th sys_clk edge after
        // TRST* fell, and kept.
        check(trst_fall_time > 0.0, "bench error: TRST* time not recorded");
        while (sys_edges_since_trst < TRST_RESET_EDGES) begin
          @(posedge sys_clk);
          #0.1;
        end
        #0.4;
        check(sys_fields === FIELD_RESET, $sformatf(
              "TRST* at %0.1f ns from the sampling edge, TCK stopped: sys_fields %h at sys_clk edge %0d after TRST*, not the reset value %h",
              offset,
              sys_fields,
              TRST_RESET_EDGES,
              FIELD_RESET
              ));
        repeat (STOPPED_SYS_EDGES) begin
          @(posedge sys_clk);
          #0.5;
          check(sys_fields === FIELD_RESET, "sys_fields left the reset value with TCK stopped");
        end
        reached_stopped++;
      end
      test_logic_reset();
      repeat (4) tick(1'b1, 1'b0);
      settle_sys(SETTLE_SYS_EDGES);
      repeat (8) tick(1'b1, 1'b0);
      settle_sys(SETTLE_SYS_EDGES);
      check(sys_fields === FIELD_RESET, $sformatf(
            "TRST* at %0.1f ns from the sampling edge: sys_fields %h, never the reset value %h",
            offset,
            sys_fields,
            FIELD_RESET
            ));
      allowed_on = 1'b0;
      load_ir(OP_INIT_SETUP_DEFAULT);
    end
    $display("%s.%s: reset value reached with TCK stopped after %0d of %0d TRST* instants",
             TB_NAME, test_name, reached_stopped, points);
    check(reached_stopped == points, "not every TCK-stopped TRST* instant was checked");
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    case (test_name)
      "prog_trst_edge_k":   t_prog_trst_sweep(0, 1'b0);
      "prog_trst_edge_k1":  t_prog_trst_sweep(1, 1'b0);
      "prog_trst_edge_k2":  t_prog_trst_sweep(2, 1'b0);
      "prog_trst_stopped":  t_prog_trst_sweep(0, 1'b1);
      "prog_trst_coarse":   t_prog_trst_sweep(-1, 1'b0);
      "fields_trst_sweep":  t_fields_trst_sweep(1'b0);
      "fields_trst_coarse": t_fields_trst_sweep(1'b1);
      default:              fail($sformatf("unknown test %s", test_name));
    endcase
    check(checks > 0, "no check ran");
    $display("%s.%s: %0d TCK cycles, %0d checks", TB_NAME, test_name, tck_cycles, checks);
    $display("PASS %s.%s", TB_NAME, test_name);
    $finish;
  end

endmodule

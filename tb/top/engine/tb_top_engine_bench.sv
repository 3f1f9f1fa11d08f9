`timescale 1ns / 1ps
// Top-level tests of the INIT_RUN engine through JTAG scans and flat ports only. A passive monitor
// runs the engine reference model edge by edge from TCK, TMS, TDI and the pads, compares every IR
// capture, INIT_DATA and ENGINE_STATUS bit on TDO, every pad after each falling edge and the
// IC_RESET latency; directed tests add hand-computed expectations from the specification. At the
// parameter set CFG; instantiated by tb_top_engine (defaults) and tb_top_engine_p2 (narrow set).
module tb_top_engine_bench
  import vc_pkg::*;
  import vc_ref_engine_pkg::*;
  import vc_ref_tap_pkg::*;
  import vc_top_cfg_pkg::*;
#(
    parameter vc_top_cfg_t CFG = VC_TOP_CFG_DEFAULT,
    parameter string TB_NAME = "tb_top_engine",
    // A CMD_DEPTH-word straight-line program for the program_tck target: word CMD_DEPTH - 1 is
    // the only DRIVE of its group with its data and enable, so that pad change ends the run.
    parameter string PROGRAM_FILE = "tests/cases/engine/park_64.hex"
);

  localparam string TB = TB_NAME;
  localparam int unsigned NUM_PINS = CFG.num_pins;
  localparam int unsigned PINS_PER_CTRL = CFG.pins_per_ctrl;
  localparam int unsigned NUM_GROUPS = (NUM_PINS + PINS_PER_CTRL - 1) / PINS_PER_CTRL;
  localparam int unsigned NUM_FIELDS = CFG.num_fields;
  localparam int unsigned CMD_DEPTH = CFG.cmd_depth;
  localparam int unsigned IR_LEN = CFG.ir_len;
  localparam int unsigned RST_CYCLES = CFG.rst_cycles;
  localparam logic [NUM_FIELDS*FIELD_W-1:0] FIELD_RESET = CFG.field_reset[NUM_FIELDS*FIELD_W-1:0];
  // CORE_CTRL's place in the field vector, where there is the field.
  localparam int unsigned CORE_CTRL_LSB = cfg_has_isolation(CFG) ? FIELD_CORE_CTRL * FIELD_W : 0;
  localparam int unsigned BSR_LEN = 2 * NUM_PINS + NUM_GROUPS;
  localparam int unsigned FIELDS_W = NUM_FIELDS * FIELD_W;
  localparam int unsigned INIT_DATA_LEN = ID_FIELDS_LSB + FIELDS_W + STATUS_W;
  localparam int unsigned STATUS_LSB = ID_FIELDS_LSB + FIELDS_W;  // status segment of INIT_DATA
  localparam int unsigned RST_BUSY_BIT = 39;  // rst_busy in ENGINE_STATUS
  localparam int unsigned SCAN_W = 256;  // the BFM's longest scan
  localparam int unsigned RESET_LATENCY_SYS = 3;  // IC_RESET pulse generator latency bound
  localparam int unsigned FIELD_SYNC_TCK = 64;  // TCK cycles allowed for sys_fields to follow
  localparam int unsigned SYNC_SYS_CYCLES = 8;  // sys_clk cycles for a level synchronizer
  localparam longint unsigned WATCHDOG_SYS = 3_000_000;
  localparam logic [CMD_W:0] WORD_MISSING = {1'b1, CMD_W'(0)};
  // Board pins of group 0 at their system levels: regulator on, unmuted, converter out of reset.
  localparam logic [7:0] GROUP0_SAFE = 8'h05;
  localparam logic [2:0] GROUP0_SAFE_MASK = 3'b111;
  localparam int unsigned LATENCY_ROUNDS = 24;
  localparam int unsigned RANDOM_RUNS = 40;  // programs per random test
  // Pins, addresses and fields of the directed tests, inside the set's limits.
  localparam int unsigned BRANCH_PIN = (NUM_PINS > 20) ? 20 : NUM_PINS - 3;
  localparam int unsigned BRANCH_TARGET = (CMD_DEPTH > 40) ? 40 : CMD_DEPTH - 3;
  localparam int unsigned UNPARK_PC = (CMD_DEPTH > 45) ? 45 : CMD_DEPTH - 6;
  localparam int unsigned SPARE_FIELD = (NUM_FIELDS > 4) ? 4 : NUM_FIELDS - 1;

  vc_top_harness #(.CFG(CFG)) h ();

  vc_ref_decoder dec;

  // DRIVE data bits that exist for a group (a short last group has fewer; a bad index has the
  // nominal PINS_PER_CTRL width).
  function automatic logic [7:0] group_mask(input int unsigned group);
    if (group < NUM_GROUPS) return cfg_group_mask(CFG, group);
    return cfg_group_mask(CFG, 0);
  endfunction

  // A directed test's DRIVE data cut to the group's pins (the whole value at the defaults).
  function automatic logic [7:0] group_data(input int unsigned group, input logic [7:0] data);
    return data & group_mask(group);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Monitor: reference model and pin state, stepped from the flat ports
  // ---------------------------------------------------------------------------------------------
  vc_ref_engine                     model;
  eng_step_t                        step;
  tap_state_e                       mon_state = TAP_TEST_LOGIC_RESET;
  logic            [    IR_LEN-1:0] ir_shift;
  logic            [    IR_LEN-1:0] ir_expect;
  init_data_vec_t                   dr_expect;
  init_data_vec_t                   dr_mask;  // 1: bit not compared
  logic            [    IR_LEN-1:0] ir_mask;  // 1: bit not compared
  int unsigned                      dr_len = 0;
  logic            [   BSR_LEN-1:0] bsr_shift;
  logic                             persist = 1'b0;
  logic                             pin_mode = 1'b0;
  logic                             pin_highz = 1'b0;
  logic            [  NUM_PINS-1:0] upd_out;
  logic            [NUM_GROUPS-1:0] upd_ctrl;
  // Output-cell update flops have no reset: known only once preloaded or driven.
  logic            [  NUM_PINS-1:0] upd_out_known = '0;
  bit                               monitor_on = 1'b0;
  longint unsigned                  tdo_checks = 0;
  longint unsigned                  pad_checks = 0;
  longint unsigned                  requests = 0;
  longint unsigned                  pulses_seen = 0;
  longint unsigned                  drive_landings = 0;
  longint unsigned                  executed_edges = 0;
  bit                               request_open = 1'b0;
  bit                               request_from_engine = 1'b0;
  realtime                          request_time = 0.0;
  longint unsigned                  request_edges = 0;
  longint unsigned                  latency_max_engine = 0;
  longint unsigned                  latency_max_ir = 0;
  longint unsigned                  latency_samples_engine = 0;
  longint unsigned                  latency_samples_ir = 0;
  bit                               trace_on;
  int unsigned                      dr_bit = 0;

  initial begin
    model = new(NUM_PINS, PINS_PER_CTRL, NUM_FIELDS, CMD_DEPTH, CFG.field_reset);
    dec   = new(IR_LEN);
    for (int instr = 0; instr < int'(NUM_STD_INSTR); instr++) begin
      dec.set_opcode(instr_e'(instr), CFG.opcode[instr]);
    end
    dec.ext_count = CFG.ext_count;
    for (int unsigned ext = 0; ext < CFG.ext_count; ext++) begin
      dec.set_ext(ext, CFG.ext_opcode[ext], pin_class_e'(CFG.ext_class[ext]));
    end
    trace_on = $test$plusargs("VC_TRACE");
    step = no_step();
  end

  function automatic tap_state_e tap_next(input tap_state_e current, input logic tms_value);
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

  // First TMS value of a shortest path that does not pass through Test-Logic-Reset (from
  // Select-DR-Scan the shortest way to Run-Test/Idle is through it, which would abort the
  // engine; the BFM's goto_state takes that way).
  function automatic logic tms_toward(input tap_state_e from, input tap_state_e to);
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
          successor = tap_next(tap_state_e'(index), logic'(tms_value));
          if (distance[successor] + 1 < distance[index]) begin
            distance[index] = distance[successor] + 1;
            changed = 1'b1;
          end
        end
      end
    end
    return (distance[tap_next(from, 1'b1)] < distance[tap_next(from, 1'b0)]);
  endfunction

  // The set's opcode table (the reference decoder); every other value decodes as BYPASS.
  function automatic decoded_instr_t opcode_decoded(input logic [IR_LEN-1:0] opcode);
    return dec.decode(MAX_IR_LEN'(opcode));
  endfunction

  function automatic logic [IR_LEN-1:0] instr_opcode(input instr_e instr);
    if (instr == INSTR_EXT) return IR_LEN'(CFG.ext_opcode[0]);
    return IR_LEN'(CFG.opcode[instr]);
  endfunction

  // IC_RESET requests: Update-IR of IC_RESET or the falling edge after a PULSE_RESET. Every test
  // checks the latency of each isolated request that finds no request open (one that follows
  // another within the crossing and acknowledge time is merged into it, and may wait for that
  // acknowledge: the merged_latency test measures those); the latency test also prints the
  // largest one per source.
  realtime last_request_time = -1.0e9;
  bit      request_isolated = 1'b0;

  function automatic realtime isolation_window();
    return 4.0 * h.sys_period + 4.0 * h.bfm.tck_period;
  endfunction

  function automatic void note_request(input bit from_engine);
    bit isolated;
    isolated = ($realtime - last_request_time) > isolation_window();
    last_request_time = $realtime;
    if (trace_on) begin
      $display("%0.1f ns trace: IC_RESET request from %s (sys_cycles %0d)%s", $realtime,
               from_engine ? "PULSE_RESET" : "Update-IR", h.sys_cycles,
               isolated ? "" : ", follows another");
    end
    requests++;
    note_merged_request();
    if (!request_open) begin
      request_open = 1'b1;
      request_isolated = isolated;
      request_from_engine = from_engine;
      request_time = $realtime;
      request_edges = 0;
    end
  endfunction

  // Every request's own latency, for merged_latency: sys_clk rising edges from the request to the
  // first one with ic_reset_n low; a request made while ic_reset_n is low is served at once.
  bit              merged_watch = 1'b0;
  realtime         merged_times           [$];
  longint unsigned merged_edges           [$];
  longint unsigned merged_latency_max = 0;
  longint unsigned merged_samples = 0;

  function automatic void note_merged_request();
    if (!merged_watch) return;
    if (h.ic_reset_n === 1'b0) begin
      merged_samples++;
    end else begin
      merged_times.push_back($realtime);
      merged_edges.push_back(0);
    end
  endfunction

  always @(posedge h.sys_clk) begin
    realtime edge_time;
    realtime kept_times[$];
    longint unsigned kept_edges[$];
    edge_time = $realtime;
    #1.0;
    kept_times.delete();
    kept_edges.delete();
    foreach (merged_times[index]) begin
      longint unsigned edges;
      edges = merged_edges[index] + ((edge_time > merged_times[index]) ? 1 : 0);
      if (edges > 0 && h.ic_reset_n === 1'b0) begin
        merged_samples++;
        if (edges > merged_latency_max) merged_latency_max = edges;
      end else begin
        kept_times.push_back(merged_times[index]);
        kept_edges.push_back(edges);
      end
    end
    merged_times = kept_times;
    merged_edges = kept_edges;
  end

  function automatic void monitor_reset(input bit power_on);
    if (power_on) begin
      model.por();
      request_open = 1'b0;
    end else begin
      model.trst();
    end
    mon_state = TAP_TEST_LOGIC_RESET;
    persist = 1'b0;
    pin_mode = 1'b0;
    pin_highz = 1'b0;
    upd_ctrl = {NUM_GROUPS{CFG.ctrl_preset}};
    dr_len = 0;
    ir_mask = '1;
    upd_out_known = '0;
    step = no_step();
    monitor_on = 1'b1;
  endfunction

  always @(negedge h.por_n) begin
    monitor_reset(1'b1);
    #1.0;
    compare_pads("POR");
  end

  always @(negedge h.bfm.trst_n) begin
    if (h.por_n === 1'b1) monitor_reset(1'b0);
    #1.0;
    compare_pads("TRST*");
  end

  // rst_busy comes from the pulse generator, which the engine model does not hold: that bit is
  // masked here and checked by hand in the tests that make pulses.
  function automatic void check_tdo(input logic seen, input logic expected, input logic masked,
                                    input string what);
    if (masked) return;
    tdo_checks++;
    if (seen !== expected) begin
      h.fail($sformatf(
             "TDO of %s is %b, model %b (model state %0d pc %0d)",
             what,
             seen,
             expected,
             model.state,
             model.pc
             ));
    end
  endfunction

  function automatic logic bsr_selected();
    return model.cur == INSTR_SAMPLE_PRELOAD || model.cur == INSTR_EXTEST;
  endfunction

  // Rising edge: the model acts in the TAP state before the edge on the inputs set before it.
  always @(posedge h.bfm.tck) begin
    if (monitor_on && h.por_n === 1'b1 && h.bfm.trst_n === 1'b1) monitor_rise();
  end

  function automatic void monitor_rise();
    tap_state_e edge_state;
    string      dr_name;
    edge_state = mon_state;
    if (edge_state == TAP_SHIFT_IR) begin
      check_tdo(h.bfm.tdo, ir_expect[0], ir_mask[0], "IR capture");
      ir_expect = {1'b0, ir_expect[IR_LEN-1:1]};
      ir_mask   = {1'b1, ir_mask[IR_LEN-1:1]};
      ir_shift  = {h.bfm.tdi, ir_shift[IR_LEN-1:1]};
    end
    if (edge_state == TAP_SHIFT_DR && dr_len > 0) begin
      dr_name = (model.cur == INSTR_INIT_SETUP) ? "INIT_DATA" : "ENGINE_STATUS";
      check_tdo(h.bfm.tdo, dr_expect[0], dr_mask[0], $sformatf("%s bit %0d", dr_name, dr_bit));
      dr_bit++;
      dr_expect = dr_expect >> 1;
      dr_mask = dr_mask >> 1;
      dr_expect[dr_len-1] = h.bfm.tdi;
    end
    if (edge_state == TAP_SHIFT_DR && bsr_selected())
      bsr_shift = {h.bfm.tdi, bsr_shift[BSR_LEN-1:1]};
    if (edge_state == TAP_CAPTURE_IR) begin
      ir_expect = '0;
      ir_mask = '0;
      ir_expect[0] = 1'b1;
      ir_expect[IR_CAP_PERSIST_BIT] = persist;
      ir_expect[IR_CAP_BUSY_BIT] = model.running();
      ir_expect[IR_CAP_ERROR_BIT] = (model.state == ENG_ERROR);
    end
    if (edge_state == TAP_CAPTURE_DR) begin
      dr_len  = 0;
      dr_bit  = 0;
      dr_mask = '0;
      if (model.cur == INSTR_INIT_SETUP) begin
        dr_expect = model.capture_init_data(1'b0);
        dr_mask[STATUS_LSB+RST_BUSY_BIT] = 1'b1;
        dr_len = INIT_DATA_LEN;
      end else if (model.cur == INSTR_INIT_RUN) begin
        dr_expect = '0;
        dr_expect[STATUS_W-1:0] = model.status(1'b0);
        dr_mask[RST_BUSY_BIT] = 1'b1;
        dr_len = STATUS_W;
      end
      if (bsr_selected()) bsr_shift = {h.core_oe, h.core_out, h.pad_in};
    end
    step = model.rising_edge(edge_state, MAX_PINS'(h.pad_in));
    if (step.executed) executed_edges++;
    if (step.ambiguous) begin
      h.fail($sformatf(
             "bench error: BRANCH at pc %0d reads a pad changed inside the %s",
             step.exec_pc,
             "synchronizer window"
             ));
    end
    mon_state = tap_next(edge_state, h.bfm.tms);
  endfunction

  // Falling edge in the state the last rise entered: updates, DRIVE landing, pin control.
  always @(negedge h.bfm.tck) begin
    if (monitor_on && h.por_n === 1'b1 && h.bfm.trst_n === 1'b1) begin
      monitor_fall();
      #1.0;
      compare_pads("falling edge");
    end
  end

  function automatic void monitor_fall();
    tap_state_e     fall_state;
    instr_e         next_instr;
    decoded_instr_t next_decoded;
    int unsigned    pin;
    fall_state   = mon_state;
    next_decoded = opcode_decoded(ir_shift);
    next_instr   = next_decoded.instr;
    if (fall_state == TAP_UPDATE_DR && model.cur == INSTR_INIT_SETUP && dr_len > 0) begin
      model.update_init_data(dr_expect);
    end
    if (fall_state == TAP_UPDATE_DR && bsr_selected()) begin
      upd_out = bsr_shift[2*NUM_PINS-1:NUM_PINS];
      upd_out_known = '1;
      upd_ctrl = bsr_shift[BSR_LEN-1:2*NUM_PINS];
    end
    if (step.drive_valid) begin
      for (int unsigned bit_index = 0; bit_index < PINS_PER_CTRL; bit_index++) begin
        pin = int'(step.drive_group) * PINS_PER_CTRL + bit_index;
        if (pin < NUM_PINS) begin
          upd_out[pin] = step.drive_data[bit_index];
          upd_out_known[pin] = 1'b1;
        end
      end
      upd_ctrl[int'(step.drive_group)] = step.drive_enable;
      drive_landings++;
    end
    if (step.pulse_req) note_request(1'b1);
    if (fall_state == TAP_UPDATE_IR) begin
      if (next_instr == INSTR_CLAMP_HOLD) persist = 1'b1;
      else if (next_instr == INSTR_CLAMP_RELEASE) persist = 1'b0;
      case (next_decoded.pin_class)
        PIN_BSR: begin
          pin_mode  = 1'b1;
          pin_highz = 1'b0;
        end
        PIN_HIGHZ: begin
          pin_mode  = 1'b1;
          pin_highz = 1'b1;
        end
        default: begin
          if (!persist) begin
            pin_mode  = 1'b0;
            pin_highz = 1'b0;
          end
        end
      endcase
      if (next_instr == INSTR_IC_RESET) note_request(1'b0);
    end
    if (fall_state == TAP_TEST_LOGIC_RESET && !persist) begin
      pin_mode  = 1'b0;
      pin_highz = 1'b0;
      upd_ctrl  = {NUM_GROUPS{CFG.ctrl_preset}};
    end
    model.falling_edge(fall_state, next_instr);
    step = no_step();
  endfunction

  // pad_out = Mode ? update : core_out; pad_oe = HighZ ? 0 : Mode ? ControlR update : core_oe.
  function automatic void compare_pads(input string where);
    logic        expected_out;
    logic        expected_oe;
    int unsigned group;
    for (int unsigned pin = 0; pin < NUM_PINS; pin++) begin
      group = pin / PINS_PER_CTRL;
      expected_out = pin_mode ? upd_out[pin] : h.core_out[pin];
      expected_oe = pin_highz ? 1'b0 : (pin_mode ? upd_ctrl[group] : h.core_oe[group]);
      if ((!pin_mode || upd_out_known[pin]) && h.pad_out[pin] !== expected_out) begin
        h.fail($sformatf(
               "after %s: pad_out[%0d] = %b, expected %b (mode %b)",
               where,
               pin,
               h.pad_out[pin],
               expected_out,
               pin_mode
               ));
      end
      if (h.pad_oe[pin] !== expected_oe) begin
        h.fail($sformatf(
               "after %s: pad_oe[%0d] = %b, expected %b (mode %b highz %b)",
               where,
               pin,
               h.pad_oe[pin],
               expected_oe,
               pin_mode,
               pin_highz
               ));
      end
    end
    pad_checks++;
  endfunction

  // ic_reset_n must fall by the third sys_clk rising edge after a request (the pulse generator's
  // stated latency); a request that finds a pulse running is served by that pulse. A sys_clk
  // edge at the very time of the request's falling TCK edge is not after it and is not counted.
  always @(posedge h.sys_clk) begin
    realtime edge_time;
    edge_time = $realtime;
    #1.0;
    if (request_open && edge_time > request_time) begin
      request_edges++;
      if (h.ic_reset_n === 1'b0 && !request_isolated) begin
        request_open = 1'b0;
      end else if (h.ic_reset_n === 1'b0) begin
        request_open = 1'b0;
        if (request_from_engine) begin
          latency_samples_engine++;
          if (request_edges > latency_max_engine) latency_max_engine = request_edges;
        end else begin
          latency_samples_ir++;
          if (request_edges > latency_max_ir) latency_max_ir = request_edges;
        end
        if (trace_on) begin
          $display("%0.1f ns trace: ic_reset_n low, latency %0d", $realtime, request_edges);
        end
        if (request_edges > RESET_LATENCY_SYS) begin
          h.fail($sformatf(
                 "ic_reset_n fell %0d sys_clk rising edges after the %s request, limit %0d",
                 request_edges,
                 request_from_engine ? "PULSE_RESET" : "IC_RESET",
                 RESET_LATENCY_SYS
                 ));
        end
      end else if (request_edges > 4 * RESET_LATENCY_SYS) begin
        h.fail($sformatf(
               "IC_RESET request not on ic_reset_n after %0d sys_clk cycles", request_edges));
      end
    end
  end

  always @(negedge h.ic_reset_n) pulses_seen++;

  // ---------------------------------------------------------------------------------------------
  // JTAG server: every BFM call sits here once, so that each test call stays small (Verilator
  // inlines every task call, and inlined BFM scans multiply the build time).
  // ---------------------------------------------------------------------------------------------
  typedef enum int {
    JOP_IR,
    JOP_DR,
    JOP_DR_PARTIAL,
    JOP_TICKS,
    JOP_GOTO,
    JOP_TLR,
    JOP_TRST
  } jtag_op_e;

  jtag_op_e                 jop_kind;
  logic        [SCAN_W-1:0] jop_value;
  logic        [SCAN_W-1:0] jop_captured;
  int unsigned              jop_len;
  tap_state_e               jop_state;
  logic                     jop_tms;
  bit                       jop_request = 1'b0;

  initial begin
    forever begin
      wait (jop_request);
      case (jop_kind)
        JOP_IR: h.bfm.shift_ir(jop_value, jop_len, jop_captured, jop_state);
        JOP_DR: h.bfm.shift_dr(jop_value, jop_len, jop_captured, jop_state);
        JOP_DR_PARTIAL: h.bfm.shift_dr_partial(jop_value, jop_len, jop_captured);
        JOP_TICKS: repeat (jop_len) h.bfm.tick(jop_tms, 1'b0);
        JOP_GOTO: begin
          for (int step_count = 0; step_count < 16 && h.bfm.state != jop_state; step_count++) begin
            h.bfm.tick(tms_toward(h.bfm.state, jop_state), 1'b0);
          end
          if (h.bfm.state != jop_state) h.fail($sformatf("TAP did not reach %s", jop_state.name()));
        end
        JOP_TLR: h.bfm.reset_tms();
        JOP_TRST: h.bfm.trst_pulse();
        default: h.fail("bench error: unknown JTAG operation");
      endcase
      jop_request = 1'b0;
    end
  end

  task automatic jtag(input jtag_op_e kind, input logic [SCAN_W-1:0] value, input int unsigned len,
                      input tap_state_e state, input logic tms_value,
                      output logic [SCAN_W-1:0] captured);
    jop_kind = kind;
    jop_value = value;
    jop_len = len;
    jop_state = state;
    jop_tms = tms_value;
    jop_request = 1'b1;
    wait (!jop_request);
    captured = jop_captured;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Scan and run helpers. Scans end in Update-IR / Update-DR, so no Run-Test/Idle edge acts
  // unless a test asks for one.
  // ---------------------------------------------------------------------------------------------
  logic            [SCAN_W-1:0] scratch;
  bit                           run_done = 1'b0;  // ends a pad watcher that never fired
  longint unsigned              pulses_at_start = 0;

  task automatic load_instr(input instr_e instr);
    jtag(JOP_IR, SCAN_W'(instr_opcode(instr)), IR_LEN, TAP_UPDATE_IR, 1'b0, scratch);
  endtask

  task automatic scan_ir_captured(input instr_e instr, output logic [IR_LEN-1:0] captured);
    jtag(JOP_IR, SCAN_W'(instr_opcode(instr)), IR_LEN, TAP_UPDATE_IR, 1'b0, scratch);
    captured = scratch[IR_LEN-1:0];
  endtask

  task automatic dr_scan(input logic [SCAN_W-1:0] value, input int unsigned len,
                         output logic [SCAN_W-1:0] captured);
    jtag(JOP_DR, value, len, TAP_UPDATE_DR, 1'b0, captured);
  endtask

  task automatic goto_state(input tap_state_e target);
    jtag(JOP_GOTO, '0, 0, target, 1'b0, scratch);
  endtask

  task automatic ticks(input int unsigned count, input logic tms_value);
    if (count > 0) jtag(JOP_TICKS, '0, count, TAP_RUN_TEST_IDLE, tms_value, scratch);
  endtask

  // Exactly `count` rising edges act in Run-Test/Idle; the last one leaves for Select-DR-Scan.
  task automatic run_exact(input int unsigned count);
    if (count == 0) return;
    goto_state(TAP_RUN_TEST_IDLE);
    ticks(count - 1, 1'b0);
    ticks(1, 1'b1);
  endtask

  task automatic pause_dr(input int unsigned count);
    goto_state(TAP_PAUSE_DR);
    ticks(count, 1'b0);
  endtask

  task automatic tlr();
    jtag(JOP_TLR, '0, 0, TAP_TEST_LOGIC_RESET, 1'b1, scratch);
  endtask

  task automatic trst();
    jtag(JOP_TRST, '0, 0, TAP_TEST_LOGIC_RESET, 1'b1, scratch);
  endtask

  // Run in Run-Test/Idle until the model stops, then leave.
  task automatic run_until_stopped(input int unsigned limit);
    int unsigned count;
    goto_state(TAP_RUN_TEST_IDLE);
    count = 0;
    while (model.running() && count < limit) begin
      ticks(1, 1'b0);
      count++;
    end
    ticks(1, 1'b1);
    if (model.running()) h.fail($sformatf("program still running after %0d edges", limit));
  endtask

  task automatic init_scan(input logic field_we, input logic prog_we,
                           input logic [PROG_ADDR_W-1:0] addr, input logic [CMD_W-1:0] word,
                           input logic [PC_W-1:0] entry, input logic [FIELDS_W-1:0] fields,
                           output init_data_vec_t captured);
    logic [SCAN_W-1:0] value;
    logic [SCAN_W-1:0] captured_full;
    if (model.cur != INSTR_INIT_SETUP) load_instr(INSTR_INIT_SETUP);
    value = '0;
    value[ID_FIELD_WE_BIT] = field_we;
    value[ID_PROG_WE_BIT] = prog_we;
    value[ID_PROG_ADDR_LSB+:PROG_ADDR_W] = addr;
    value[ID_PROG_WORD_LSB+:CMD_W] = word;
    value[ID_ENTRY_PC_LSB+:PC_W] = entry;
    value[ID_FIELDS_LSB+:FIELDS_W] = fields;
    dr_scan(value, INIT_DATA_LEN, captured_full);
    captured = '0;
    captured[INIT_DATA_LEN-1:0] = captured_full[INIT_DATA_LEN-1:0];
  endtask

  task automatic write_word(input int unsigned addr, input logic [CMD_W-1:0] word);
    init_data_vec_t captured;
    init_scan(1'b0, 1'b1, PROG_ADDR_W'(addr), word, '0, '0, captured);
  endtask

  task automatic write_program(input int unsigned start, input logic [CMD_W-1:0] words[$]);
    foreach (words[index]) write_word(start + index, words[index]);
  endtask

  // FIELD_WE scan: ENTRY_PC and the fields; `fields` keeps the present values unless given.
  task automatic write_entry_fields(input int unsigned entry, input logic [FIELDS_W-1:0] fields);
    init_data_vec_t captured;
    init_scan(1'b1, 1'b0, '0, '0, PC_W'(entry), fields, captured);
  endtask

  task automatic set_entry(input int unsigned entry);
    write_entry_fields(entry, model.field_vector() [FIELDS_W-1:0]);
  endtask

  // Capture of INIT_DATA with the readback pointer moved to `addr` by this scan.
  task automatic capture_init_data(input int unsigned addr, output init_data_vec_t captured);
    init_scan(1'b0, 1'b0, PROG_ADDR_W'(addr), '0, '0, '0, captured);
  endtask

  task automatic status_scan(output eng_status_t status);
    logic [SCAN_W-1:0] captured;
    init_data_vec_t    init_captured;
    if (model.cur == INSTR_INIT_RUN) begin
      dr_scan('0, STATUS_W, captured);
      status = captured[STATUS_W-1:0];
    end else begin
      capture_init_data(0, init_captured);
      status = init_captured[STATUS_LSB+:STATUS_W];
    end
  endtask

  // SAMPLE/PRELOAD of an update-stage vector: the system levels of the harness unless given.
  task automatic preload(input logic [NUM_PINS-1:0] outputs, input logic [NUM_GROUPS-1:0] enables);
    logic [SCAN_W-1:0] value;
    logic [SCAN_W-1:0] captured;
    load_instr(INSTR_SAMPLE_PRELOAD);
    value = '0;
    value[BSR_LEN-1:0] = {enables, outputs, NUM_PINS'(0)};
    dr_scan(value, BSR_LEN, captured);
  endtask

  task automatic preload_system();
    preload(h.sys_out, h.sys_oe);
  endtask

  task automatic arm();
    load_instr(INSTR_INIT_RUN);
  endtask

  function automatic string status_text(input eng_status_t value);
    return $sformatf(
        "state=%0d error=%0d pc=%0d halt=%02h fail=%04h past_end=%0b addr_range=%0b count=%0d",
        value.state,
        value.error,
        value.pc,
        value.halt_code,
        value.fail_word,
        value.past_end,
        value.addr_range,
        value.tck_count
    );
  endfunction

  function automatic void expect_status(input string what, input eng_status_t got,
                                        input eng_state_e state, input eng_error_e error,
                                        input int pc, input int halt_code, input int fail_word,
                                        input bit past_end, input longint count);
    if (got.state !== state || got.error !== error || int'(got.pc) != pc
        || int'(got.halt_code) != halt_code || int'(got.fail_word) != fail_word
        || got.past_end !== past_end || (count >= 0 && longint'(got.tck_count) != count)
        || got.reserved !== '0) begin
      h.fail($sformatf(
             "%s: status %s; expected state=%0d error=%0d pc=%0d halt=%02h fail=%04h %s%0b count=%0d",
             what,
             status_text(
                 got
             ),
             state,
             error,
             pc,
             halt_code,
             fail_word,
             "past_end=",
             past_end,
             count
             ));
    end
  endfunction

  function automatic logic [7:0] group_out(input int unsigned group);
    logic [7:0] value;
    value = '0;
    for (int unsigned bit_index = 0; bit_index < cfg_group_width(CFG, group); bit_index++) begin
      value[bit_index] = h.pad_out[group*PINS_PER_CTRL+bit_index];
    end
    return value;
  endfunction

  function automatic logic group_oe(input int unsigned group);
    return h.pad_oe[group*PINS_PER_CTRL];
  endfunction

  // Until a group's pads show data and enable, or the run that should make them ends (run_done).
  task automatic wait_group(input int unsigned group, input logic [7:0] data, input logic enable);
    while (!((group_out(
        group
    ) === data && group_oe(
        group
    ) === enable) || run_done)) begin
      @(h.pad_out or h.pad_oe or run_done);
    end
  endtask

  function automatic logic pins_on_system();
    for (int unsigned pin = 0; pin < NUM_PINS; pin++) begin
      if (h.pad_out[pin] !== h.core_out[pin]) return 1'b0;
      if (h.pad_oe[pin] !== h.core_oe[pin/PINS_PER_CTRL]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // sys_fields follows the TCK-domain fields while TCK runs (INIT_SETUP current: no execution).
  task automatic expect_sys_fields(input string what, input logic [FIELDS_W-1:0] expected);
    int unsigned waited;
    if (model.cur == INSTR_INIT_RUN && model.running()) h.fail("bench error: fields while running");
    waited = 0;
    goto_state(TAP_RUN_TEST_IDLE);
    while (h.sys_fields !== expected && waited < FIELD_SYNC_TCK) begin
      ticks(1, 1'b0);
      waited++;
    end
    if (h.sys_fields !== expected) begin
      h.fail($sformatf("%s: sys_fields %h, expected %h", what, h.sys_fields, expected));
    end
  endtask

  task automatic wait_sys(input int unsigned cycles);
    repeat (cycles) @(posedge h.sys_clk);
    #1.0;
  endtask

  task automatic begin_test(input string name);
    h.begin_test(TB, name, WATCHDOG_SYS);
    h.pad_override_en = '0;
    h.pad_override = '0;
    h.core_floats_in_reset = 1'b1;
    tlr();
    pulses_at_start = pulses_seen;
  endtask

  task automatic end_test();
    if (request_open) wait_sys(RESET_LATENCY_SYS + 1);
    h.end_test();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------------

  // A full store through INIT_SETUP, read back; kept across Test-Logic-Reset and TRST*; writes at
  // or above CMD_DEPTH set the sticky flag and change nothing; FIELD_WE gates field writes.
  task automatic t_load_readback();
    logic           [   CMD_W-1:0] written  [CMD_DEPTH];
    init_data_vec_t                captured;
    logic           [FIELDS_W-1:0] values;
    eng_status_t                   status;
    begin_test("load_readback");
    for (int unsigned addr = 0; addr < CMD_DEPTH; addr++) written[addr] = 16'($urandom);
    // Each write scan captures the word at the pointer the previous scan left.
    for (int unsigned addr = 0; addr <= CMD_DEPTH; addr++) begin
      if (addr < CMD_DEPTH) begin
        init_scan(1'b0, 1'b1, PROG_ADDR_W'(addr), written[addr], '0, '0, captured);
      end else begin
        capture_init_data(0, captured);
      end
      if (addr == 0) begin
        h.check(captured[ID_PROG_ADDR_LSB+:PROG_ADDR_W] === '0, "pointer not 0 after reset");
        h.check(captured[ID_PROG_WORD_LSB+:CMD_W] === '0, "unloaded word not read as 0");
      end else begin
        h.check(captured[ID_PROG_ADDR_LSB+:PROG_ADDR_W] === PROG_ADDR_W'(addr - 1), $sformatf(
                "PROG_ADDR captured %0d, expected %0d",
                captured[ID_PROG_ADDR_LSB+:PROG_ADDR_W],
                addr - 1
                ));
        h.check(captured[ID_PROG_WORD_LSB+:CMD_W] === written[addr-1], $sformatf(
                "word %0d read %04h, written %04h",
                addr - 1,
                captured[ID_PROG_WORD_LSB+:CMD_W],
                written[addr-1]
                ));
      end
      h.check(captured[ID_FIELD_WE_BIT] === 1'b0 && captured[ID_PROG_WE_BIT] === 1'b0,
              "FIELD_WE/PROG_WE not captured as 0");
    end
    // Out-of-range writes: nothing written, sticky flag set.
    write_word(CMD_DEPTH, 16'hDEAD);
    write_word(127, 16'hBEEF);
    status_scan(status);
    h.check(status.addr_range === 1'b1, "addr_range not set by a write at or above CMD_DEPTH");
    // Kept across Test-Logic-Reset; TRST* keeps the store and clears the flag.
    tlr();
    status_scan(status);
    h.check(status.addr_range === 1'b1, "addr_range cleared by Test-Logic-Reset");
    trst();
    tlr();
    status_scan(status);
    h.check(status.addr_range === 1'b0, "addr_range not cleared by TRST*");
    for (int unsigned addr = 0; addr <= CMD_DEPTH; addr++) begin
      capture_init_data((addr < CMD_DEPTH) ? addr : 0, captured);
      if (addr > 0) begin
        h.check(captured[ID_PROG_WORD_LSB+:CMD_W] === written[addr-1], $sformatf(
                "word %0d lost across TLR/TRST*: %04h", addr - 1, captured[ID_PROG_WORD_LSB+:CMD_W]
                ));
      end
    end
    // FIELD_WE = 0 writes no field even with new values; FIELD_WE = 1 writes them all.
    values = {FIELDS_W / 32{$urandom}};
    if (cfg_has_isolation(CFG)) values[CORE_CTRL_LSB+CORE_CTRL_ISOLATE_BIT] = 1'b0;
    init_scan(1'b0, 1'b0, '0, '0, PC_W'(5), values, captured);
    capture_init_data(0, captured);
    h.check(captured[ID_FIELDS_LSB+:FIELDS_W] === FIELD_RESET,
            "a scan without FIELD_WE changed the fields");
    h.check(captured[ID_ENTRY_PC_LSB+:PC_W] === '0, "a scan without FIELD_WE changed ENTRY_PC");
    write_entry_fields(5, values);
    capture_init_data(0, captured);
    h.check(captured[ID_FIELDS_LSB+:FIELDS_W] === values, "FIELD_WE did not write the fields");
    h.check(captured[ID_ENTRY_PC_LSB+:PC_W] === PC_W'(5), "FIELD_WE did not write ENTRY_PC");
    expect_sys_fields("FIELD_WE scan", values);
    end_test();
  endtask

  // The CMD_DEPTH-command park program from its file: finishes within CMD_DEPTH TCK plus its wait
  // counts (the target names 64 commands; at a shorter store the same bound is printed under a
  // name of its own), counted on the BFM's Run-Test/Idle edges up to the pad change of its last
  // word.
  int unsigned target_group;
  logic [7:0] target_data;
  logic target_enable;


  task automatic t_program_tck();
    logic            [CMD_W-1:0] program_words[CMD_DEPTH];
    logic            [  CMD_W:0] file_words   [CMD_DEPTH];
    logic            [CMD_W-1:0] words        [        $];
    longint unsigned             wait_sum;
    longint unsigned             limit;
    longint unsigned             idle_at_arm;
    longint unsigned             idle_at_end;
    longint unsigned             measured;
    bit                          finished;
    eng_status_t                 status;
    begin_test("program_tck");
    // Bit 16 marks a word the file did not give ($readmemh loads 16-bit values).
    foreach (file_words[index]) file_words[index] = WORD_MISSING;
    $readmemh(PROGRAM_FILE, file_words);
    foreach (file_words[index]) program_words[index] = file_words[index][CMD_W-1:0];
    // The last word must be the only DRIVE of its group with its data and enable, and differ
    // from the preloaded system levels, so that its pad change marks the end of the run.
    target_group  = int'(program_words[CMD_DEPTH-1][GROUP_IDX_LSB+:GROUP_IDX_W]);
    target_data   = program_words[CMD_DEPTH-1][DRIVE_DATA_LSB+:DRIVE_DATA_W];
    target_enable = program_words[CMD_DEPTH-1][DRIVE_ENABLE_BIT];
    h.check(program_words[CMD_DEPTH-1][15:CMD_OP_LSB] == CMD_DRIVE && target_group < NUM_GROUPS,
            $sformatf("%s: the last word is no DRIVE of a group", PROGRAM_FILE));
    for (int index = 0; index < int'(CMD_DEPTH) - 1; index++) begin
      h.check(
          !(program_words[index][15:CMD_OP_LSB] == CMD_DRIVE
                && program_words[index][GROUP_IDX_LSB+:GROUP_IDX_W] == GROUP_IDX_W'(target_group)
                && program_words[index][DRIVE_DATA_LSB+:DRIVE_DATA_W] == target_data
                && program_words[index][DRIVE_ENABLE_BIT] == target_enable),
          $sformatf("%s: word %0d drives the last word's pad values", PROGRAM_FILE, index));
    end
    h.check(!(group_out(target_group) === target_data && group_oe(target_group) === target_enable),
            "the system levels already match the last word's DRIVE");
    wait_sum = 0;
    foreach (program_words[index]) begin
      if (file_words[index][CMD_W] !== 1'b0) begin
        h.fail($sformatf("%s: word %0d missing", PROGRAM_FILE, index));
      end
      if (program_words[index][15:CMD_OP_LSB] == CMD_WAIT) begin
        wait_sum += program_words[index][WAIT_W-1:0];
      end
      words.push_back(program_words[index]);
    end
    limit = CMD_DEPTH + wait_sum;
    preload_system();
    write_program(0, words);
    arm();
    idle_at_arm = h.bfm.idle_count;
    finished = 1'b0;
    run_done = 1'b0;
    idle_at_end = 0;
    fork
      begin
        wait_group(target_group, target_data, target_enable);
        idle_at_end = h.bfm.idle_count;
        finished = !run_done;
      end
      begin
        run_exact(2 * limit);
        run_done = 1'b1;
      end
    join
    h.check(finished, "the last word's DRIVE never reached the pads");
    measured = idle_at_end - idle_at_arm;
    $display("TARGET %s count=%0d limit=%0d",
             (CMD_DEPTH == CMD_DEPTH_DEFAULT) ? "program_tck" : $sformatf
             ("program_tck_depth%0d", CMD_DEPTH), measured, limit);
    if (measured > limit) begin
      h.fail(
          $sformatf(
          "%0d-command program took %0d TCK in Run-Test/Idle, limit %0d", CMD_DEPTH, measured, limit
          ));
    end
    status_scan(status);
    expect_status("after the park program", status, ENG_DONE, ERR_NONE, CMD_DEPTH - 1, 0, 0, 1'b1,
                  limit);
    h.check(pulses_seen > pulses_at_start, "the program's PULSE_RESET never reached ic_reset_n");
    load_instr(INSTR_INIT_SETUP);
    expect_sys_fields("park program fields", model.field_vector() [FIELDS_W-1:0]);
    end_test();
  endtask

  // Each command's effect at the pins, the fields, ic_reset_n and the status.
  task automatic t_commands();
    logic            [   CMD_W-1:0] words           [         $];
    logic            [FIELDS_W-1:0] expected_fields;
    logic            [         7:0] data            [NUM_GROUPS];
    logic                           enable          [NUM_GROUPS];
    longint unsigned                pulses_before;
    longint unsigned                idle_at_arm;
    longint unsigned                idle_at_drive;
    eng_status_t                    status;
    init_data_vec_t                 captured;
    begin_test("commands");
    preload_system();
    // SET_FIELD on every field, the last write of field 3 twice.
    expected_fields = FIELD_RESET;
    for (int field = 0; field < int'(NUM_FIELDS); field++) begin
      logic [7:0] value;
      value = 8'($urandom);
      if (field == int'(FIELD_CORE_CTRL)) value[CORE_CTRL_ISOLATE_BIT] = 1'b0;
      words.push_back(cmd_set_field(FIELD_IDX_W'(field), value));
      expected_fields[field*FIELD_W+:FIELD_W] = value;
    end
    words.push_back(cmd_set_field(FIELD_IDX_W'(3), 8'hC3));
    expected_fields[3*FIELD_W+:FIELD_W] = 8'hC3;
    // DRIVE of groups 1..3 with random data and enable; group 0 keeps the board's levels.
    for (int group = 1; group < int'(NUM_GROUPS); group++) begin
      data[group]   = group_data(group, 8'($urandom));
      enable[group] = 1'($urandom);
      words.push_back(cmd_drive(GROUP_IDX_W'(group), enable[group], data[group]));
    end
    words.push_back(cmd_drive(GROUP_IDX_W'(0), 1'b1, group_data(0, GROUP0_SAFE | 8'hA0)));
    words.push_back(cmd_pulse_reset());
    words.push_back(cmd_halt(8'h5C));
    // After HALT: never runs.
    words.push_back(cmd_drive(GROUP_IDX_W'(1), 1'b1, group_data(1, ~data[1])));
    write_program(0, words);
    pulses_before = pulses_seen;
    arm();
    run_until_stopped(100);
    for (int group = 1; group < int'(NUM_GROUPS); group++) begin
      h.check(group_out(group) === data[group] && group_oe(group) === enable[group], $sformatf(
              "group %0d pads %02h/%b, DRIVE gave %02h/%b",
              group,
              group_out(
                  group
              ),
              group_oe(
                  group
              ),
              data[group],
              enable[group]
              ));
    end
    h.check(group_out(0) === group_data(0, GROUP0_SAFE | 8'hA0) && group_oe(0) === 1'b1,
            "group 0 DRIVE");
    status_scan(status);
    expect_status("SET_FIELD/DRIVE/PULSE_RESET/HALT", status, ENG_DONE, ERR_NONE, words.size() - 2,
                  8'h5C, 0, 1'b0, words.size() - 1);
    wait_sys(RESET_LATENCY_SYS + RST_CYCLES + 4);
    h.check(pulses_seen == pulses_before + 1, $sformatf(
            "%0d IC_RESET pulses from one PULSE_RESET", pulses_seen - pulses_before));
    // Long after the pulse rst_busy is clear (its synchronizer into TCK needs TCK edges).
    run_exact(8);
    status_scan(status);
    h.check(status.rst_busy === 1'b0, "rst_busy still set long after the pulse");
    load_instr(INSTR_INIT_SETUP);
    capture_init_data(0, captured);
    h.check(
        captured[ID_FIELDS_LSB+:FIELDS_W] === expected_fields, $sformatf(
        "fields %h after SET_FIELD, expected %h", captured[ID_FIELDS_LSB+:FIELDS_W], expected_fields
        ));
    expect_sys_fields("SET_FIELD", expected_fields);
    // WAIT n occupies 1 + n edges: the DRIVE after WAIT 37 lands after edge 39 since the arm.
    write_program(0,
                  '{
                      cmd_wait(12'd37),
                      cmd_drive(GROUP_IDX_W'(2), 1'b1, group_data(2, 8'h3C)),
                      cmd_halt(8'h01)
                  });
    arm();
    idle_at_arm = h.bfm.idle_count;
    idle_at_drive = 0;
    run_done = 1'b0;
    fork
      begin
        wait_group(2, group_data(2, 8'h3C), 1'b1);
        idle_at_drive = h.bfm.idle_count;
      end
      begin
        run_exact(60);
        run_done = 1'b1;
      end
    join
    h.check(
        idle_at_drive - idle_at_arm == 39, $sformatf(
        "DRIVE after WAIT 37 at Run-Test/Idle edge %0d, expected 39", idle_at_drive - idle_at_arm));
    status_scan(status);
    expect_status("after WAIT 37", status, ENG_DONE, ERR_NONE, 2, 8'h01, 0, 1'b0, 40);
    // A PULSE_RESET seen while the pulse is running: rst_busy is set at the next capture.
    write_program(0, '{cmd_pulse_reset(), cmd_halt(8'h02)});
    arm();
    run_exact(2);
    status_scan(status);
    h.check(status.rst_busy === 1'b1, "rst_busy clear right after a PULSE_RESET");
    end_test();
  endtask

  // BRANCH taken and not taken on a pad held by the harness override, both expected levels.
  task automatic t_branch();
    eng_status_t status;
    begin_test("branch");
    preload_system();
    for (int expected = 0; expected < 2; expected++) begin
      for (int level = 0; level < 2; level++) begin
        h.pad_override_en[BRANCH_PIN] = 1'b1;
        h.pad_override[BRANCH_PIN] = 1'(level);
        write_program(0,
                      '{
                          cmd_branch(PIN_IDX_W'(BRANCH_PIN), 1'(expected), PC_W'(BRANCH_TARGET)),
                          cmd_halt(8'h10)
                      });
        write_word(BRANCH_TARGET, cmd_halt(8'h40));
        arm();
        run_until_stopped(10);
        status_scan(status);
        if (level == expected) begin
          expect_status("BRANCH taken", status, ENG_DONE, ERR_NONE, BRANCH_TARGET, 8'h40, 0, 1'b0,
                        2);
        end else begin
          expect_status("BRANCH not taken", status, ENG_DONE, ERR_NONE, 1, 8'h10, 0, 1'b0, 2);
        end
      end
    end
    // Poll loop: BRANCH to itself while the pad is high, leave when it drops.
    h.pad_override[BRANCH_PIN] = 1'b1;
    write_program(0, '{cmd_branch(PIN_IDX_W'(BRANCH_PIN), 1'b1, 6'd0), cmd_halt(8'h77)});
    arm();
    run_exact(30);
    status_scan(status);
    expect_status("polling", status, ENG_RUN, ERR_NONE, 0, 0, 0, 1'b0, 30);
    h.pad_override[BRANCH_PIN] = 1'b0;
    pause_dr(2);  // the pad is stable for two edges edge_state the next BRANCH
    run_until_stopped(10);
    status_scan(status);
    expect_status("poll exit", status, ENG_DONE, ERR_NONE, 1, 8'h77, 0, 1'b0, 32);
    end_test();
  endtask

  // Every error code with its captured status; the pins stay as the last DRIVE left them, the
  // failing word and the ones after it have no effect.
  task automatic error_case(input string what, input logic [CMD_W-1:0] bad, input eng_error_e code,
                            input bit unloaded);
    eng_status_t                  status;
    logic            [       7:0] before_data;
    longint unsigned              pulses_before;
    logic            [IR_LEN-1:0] ir_captured;
    logic            [       7:0] marker;
    marker = group_data(1, 8'($urandom));
    write_word(0, cmd_drive(GROUP_IDX_W'(1), 1'b1, marker));
    if (!unloaded) write_word(1, bad);
    write_word(2, cmd_drive(GROUP_IDX_W'(1), 1'b1, group_data(1, ~marker)));
    write_word(3, cmd_set_field(FIELD_IDX_W'(SPARE_FIELD), 8'h99));
    pulses_before = pulses_seen;
    arm();
    run_exact(12);
    h.check(group_out(1) === marker, $sformatf("%s: pins moved after the error", what));
    status_scan(status);
    expect_status(what, status, ENG_ERROR, code, 1, 0, unloaded ? 0 : int'(bad), 1'b0, 2);
    wait_sys(RESET_LATENCY_SYS + 2);
    h.check(pulses_seen == pulses_before, $sformatf("%s: a reset pulse after the error", what));
    run_exact(5);
    scan_ir_captured(INSTR_INIT_RUN, ir_captured);
    h.check(ir_captured[IR_CAP_ERROR_BIT] === 1'b1 && ir_captured[IR_CAP_BUSY_BIT] === 1'b0,
            $sformatf("%s: IR capture %b", what, ir_captured));
    // That IR scan re-armed the engine: the same error again.
    run_exact(3);
    status_scan(status);
    expect_status({what, " (re-armed)"}, status, ENG_ERROR, code, 1, 0, unloaded ? 0 : int'(bad),
                  1'b0, 2);
    load_instr(INSTR_INIT_SETUP);
  endtask

  task automatic t_errors();
    begin_test("errors");
    preload_system();
    error_case("unloaded word", '0, ERR_UNLOADED, 1'b1);
    error_case("opcode 110", 16'hC000, ERR_BAD_OPCODE, 1'b0);
    error_case("opcode 111", 16'hFFFF, ERR_BAD_OPCODE, 1'b0);
    error_case("HALT reserved bit 10", cmd_halt(8'h01) | 16'h0400, ERR_RESERVED, 1'b0);
    error_case("SET_FIELD reserved bit 8", cmd_set_field(0, 8'h12) | RSV_SET_FIELD, ERR_RESERVED,
               1'b0);
    error_case("WAIT reserved bit 12", cmd_wait(12'd5) | RSV_WAIT, ERR_RESERVED, 1'b0);
    error_case("PULSE_RESET reserved bit 3", cmd_pulse_reset() | 16'h0008, ERR_RESERVED, 1'b0);
    error_case($sformatf("SET_FIELD field %0d", NUM_FIELDS), cmd_set_field(
               FIELD_IDX_W'(NUM_FIELDS), 8'h00), ERR_FIELD_RANGE, 1'b0);
    error_case("SET_FIELD field 15", cmd_set_field(FIELD_IDX_W'(15), 8'hFF), ERR_FIELD_RANGE, 1'b0);
    error_case($sformatf("DRIVE group %0d", NUM_GROUPS), cmd_drive(
               GROUP_IDX_W'(NUM_GROUPS), 1'b1, 8'h00), ERR_GROUP_RANGE, 1'b0);
    // A bad group index has the nominal width: data past PINS_PER_CTRL is a reserved bit, which
    // comes first in the error order.
    error_case("DRIVE group 15", cmd_drive(GROUP_IDX_W'(15), 1'b0, 8'hFF), (group_mask(15
               ) == 8'hFF) ? ERR_GROUP_RANGE : ERR_RESERVED, 1'b0);
    error_case($sformatf("BRANCH pin %0d", NUM_PINS), cmd_branch(PIN_IDX_W'(NUM_PINS), 1'b0, 6'd0),
               ERR_PIN_RANGE, 1'b0);
    error_case("BRANCH pin 63", cmd_branch(PIN_IDX_W'(63), 1'b1, 6'd63), ERR_PIN_RANGE, 1'b0);
    // Where the set allows them: a branch target past a short store, checked taken or not, and
    // DRIVE data bits past a group's pins.
    if (CMD_DEPTH < MAX_CMD_DEPTH) begin
      error_case($sformatf("BRANCH target %0d", CMD_DEPTH), cmd_branch(
                 PIN_IDX_W'(BRANCH_PIN), 1'b0, PC_W'(CMD_DEPTH)), ERR_TARGET_RANGE, 1'b0);
      error_case("BRANCH target 63", cmd_branch(PIN_IDX_W'(BRANCH_PIN), 1'b1, 6'd63),
                 ERR_TARGET_RANGE, 1'b0);
    end
    if (PINS_PER_CTRL < 8) begin
      error_case($sformatf("DRIVE group 0 data bit %0d", PINS_PER_CTRL), cmd_drive(
                 GROUP_IDX_W'(0), 1'b1, 8'(1 << PINS_PER_CTRL) | GROUP0_SAFE), ERR_RESERVED, 1'b0);
      error_case("DRIVE group 15 data in range", cmd_drive(GROUP_IDX_W'(15), 1'b1, group_mask(15)),
                 ERR_GROUP_RANGE, 1'b0);
    end
    if (cfg_group_width(CFG, NUM_GROUPS - 1) < PINS_PER_CTRL) begin
      error_case(
          $sformatf(
          "DRIVE short group %0d data bit %0d", NUM_GROUPS - 1, cfg_group_width(CFG, NUM_GROUPS - 1)
          ), cmd_drive(
          GROUP_IDX_W'(NUM_GROUPS - 1), 1'b1, 8'(1 << cfg_group_width(CFG, NUM_GROUPS - 1))),
          ERR_RESERVED, 1'b0);
    end
    end_test();
  endtask

  // The TAP leaves Run-Test/Idle mid-WAIT: the count holds through Pause-DR and scans, and the
  // WAIT ends after exactly 1 + n Run-Test/Idle edges in all.
  task automatic t_pause_resume();
    eng_status_t     status;
    longint unsigned idle_at_arm;
    longint unsigned idle_at_drive;
    begin_test("pause_resume");
    preload_system();
    write_program(0,
                  '{
                      cmd_wait(12'd200),
                      cmd_drive(GROUP_IDX_W'(2), 1'b1, group_data(2, 8'h81)),
                      cmd_halt(8'h22)
                  });
    arm();
    idle_at_arm = h.bfm.idle_count;
    run_exact(50);
    status_scan(status);
    expect_status("mid-WAIT", status, ENG_WAIT, ERR_NONE, 0, 0, 0, 1'b0, 50);
    pause_dr(300);
    goto_state(TAP_SELECT_DR_SCAN);
    status_scan(status);
    expect_status("after Pause-DR", status, ENG_WAIT, ERR_NONE, 0, 0, 0, 1'b0, 50);
    h.check(!(group_out(2) === group_data(2, 8'h81) && group_oe(2) === 1'b1),
            "DRIVE ran during the pause");
    idle_at_drive = 0;
    run_done = 1'b0;
    fork
      begin
        wait_group(2, group_data(2, 8'h81), 1'b1);
        idle_at_drive = h.bfm.idle_count;
      end
      begin
        repeat (3) begin
          run_exact(40);
          pause_dr(25);
        end
        run_exact(100);
        run_done = 1'b1;
      end
    join
    h.check(idle_at_drive - idle_at_arm == 202, $sformatf(
            "DRIVE after a paused WAIT 200 at edge %0d, expected 202", idle_at_drive - idle_at_arm
            ));
    status_scan(status);
    expect_status("after the paused WAIT", status, ENG_DONE, ERR_NONE, 2, 8'h22, 0, 1'b0, 203);
    end_test();
  endtask

  // Abort by a new instruction and by Test-Logic-Reset, with and without the hold: status ABORTED
  // kept for reading, nothing executed after it, pins held only with persistence on.
  task automatic t_abort();
    eng_status_t status;
    begin_test("abort");
    preload_system();
    write_program(0,
                  '{
                      cmd_drive(GROUP_IDX_W'(1), 1'b1, group_data(1, 8'h11)),
                      cmd_wait(12'd300),
                      cmd_drive(GROUP_IDX_W'(1), 1'b1, group_data(1, 8'h22)),
                      cmd_halt(8'h01)
                  });
    // New instruction, no hold: the pins return to system logic.
    arm();
    run_exact(20);
    h.check(group_out(1) === group_data(1, 8'h11), "first DRIVE not on the pads");
    load_instr(INSTR_BYPASS);
    run_exact(400);
    h.check(pins_on_system(), "pins not on system logic after the abort by BYPASS");
    status_scan(status);
    expect_status("aborted by BYPASS", status, ENG_ABORTED, ERR_NONE, 1, 0, 0, 1'b0, 20);
    load_instr(INSTR_IDCODE);
    run_exact(10);
    status_scan(status);
    expect_status("ABORTED kept", status, ENG_ABORTED, ERR_NONE, 1, 0, 0, 1'b0, 20);
    // Test-Logic-Reset with the hold on: aborted, pins held at the first DRIVE's values.
    preload_system();
    load_instr(INSTR_CLAMP_HOLD);
    arm();
    run_exact(30);
    tlr();
    run_exact(400);
    h.check(group_out(1) === group_data(1, 8'h11) && group_oe(1) === 1'b1,
            "held pins moved after TLR");
    status_scan(status);
    expect_status("aborted by TLR, hold on", status, ENG_ABORTED, ERR_NONE, 1, 0, 0, 1'b0, 30);
    // New instruction with the hold on: pins held.
    arm();
    run_exact(5);
    load_instr(INSTR_IDCODE);
    run_exact(400);
    h.check(group_out(1) === group_data(1, 8'h11), "held pins moved after the abort by IDCODE");
    status_scan(status);
    expect_status("aborted by IDCODE, hold on", status, ENG_ABORTED, ERR_NONE, 1, 0, 0, 1'b0, 5);
    // Release, then Test-Logic-Reset with the hold off: pins back on system logic.
    load_instr(INSTR_CLAMP_RELEASE);
    tlr();
    h.check(pins_on_system(), "pins not on system logic after release and TLR");
    preload_system();
    arm();
    run_exact(7);
    tlr();
    h.check(pins_on_system(), "pins not on system logic after TLR without hold");
    status_scan(status);
    expect_status("aborted by TLR", status, ENG_ABORTED, ERR_NONE, 1, 0, 0, 1'b0, 7);
    end_test();
  endtask

  // Required corner case: TRST* in Shift-DR mid-program with the hold on. The pins return to
  // system logic, persistence clears, the engine stops in IDLE, nothing further is driven, the
  // board logs nothing, and the program survives.
  task automatic t_trst_shift_dr();
    eng_status_t                 status;
    init_data_vec_t              captured;
    logic           [IR_LEN-1:0] ir_captured;
    logic           [ CMD_W-1:0] first_word;
    logic           [SCAN_W-1:0] partial;
    begin_test("trst_shift_dr");
    first_word = cmd_drive(GROUP_IDX_W'(1), 1'b1, group_data(1, 8'h3C));
    preload_system();
    write_program(0,
                  '{
                      first_word,
                      cmd_wait(12'd300),
                      cmd_drive(GROUP_IDX_W'(1), 1'b1, group_data(1, 8'hC3)),
                      cmd_pulse_reset(),
                      cmd_halt(8'h11)
                  });
    load_instr(INSTR_CLAMP_HOLD);
    arm();
    run_exact(50);
    h.check(group_out(1) === group_data(1, 8'h3C), "first DRIVE not on the pads");
    wait_sys(SYNC_SYS_CYCLES);
    h.check(h.sys_persist === 1'b1 && h.sys_test_mode === 1'b1,
            "persistence not on edge_state TRST*");
    jtag(JOP_DR_PARTIAL, SCAN_W'({$urandom, $urandom}), 20, TAP_SHIFT_DR, 1'b0, partial);
    h.check(h.bfm.state == TAP_SHIFT_DR, "bench error: not in Shift-DR");
    trst();
    h.check(pins_on_system(), "pins not on system logic after TRST*");
    wait_sys(SYNC_SYS_CYCLES);
    h.check(h.sys_persist === 1'b0 && h.sys_test_mode === 1'b0, "persistence on after TRST*");
    tlr();
    run_exact(400);
    h.check(pins_on_system(), "pins left system logic after TRST*");
    h.check(group_out(1) !== group_data(1, 8'hC3), "the second DRIVE ran after TRST*");
    scan_ir_captured(INSTR_INIT_SETUP, ir_captured);
    h.check(
        ir_captured[IR_CAP_PERSIST_BIT] === 1'b0 && ir_captured[IR_CAP_BUSY_BIT] === 1'b0
            && ir_captured[IR_CAP_ERROR_BIT] === 1'b0,
        $sformatf("IR capture %b after TRST*", ir_captured));
    status_scan(status);
    expect_status("after TRST*", status, ENG_IDLE, ERR_NONE, 0, 0, 0, 1'b0, 0);
    capture_init_data(0, captured);
    capture_init_data(0, captured);
    h.check(captured[ID_PROG_WORD_LSB+:CMD_W] === first_word, "program lost across TRST*");
    h.check(captured[ID_FIELDS_LSB+:FIELDS_W] === FIELD_RESET, "fields not reset by TRST*");
    h.check(pulses_seen == pulses_at_start, "a reset pulse after TRST*");
    end_test();
  endtask

  // ENTRY_PC other than 0: a park program at 0 and an un-park program further up share the store.
  task automatic t_entry_pc();
    eng_status_t status;
    begin_test("entry_pc");
    preload_system();
    write_program(0, '{cmd_drive(GROUP_IDX_W'(3), 1'b1, group_data(3, 8'h0F)), cmd_halt(8'hA0)});
    write_program(UNPARK_PC,
                  '{
                      cmd_drive(GROUP_IDX_W'(3), 1'b0, group_data(3, 8'hF0)),
                      cmd_set_field(FIELD_IDX_W'(SPARE_FIELD), 8'h7E),
                      cmd_halt(8'hB0)
                  });
    set_entry(UNPARK_PC);
    arm();
    run_until_stopped(10);
    h.check(group_out(3) === group_data(3, 8'hF0) && group_oe(3) === 1'b0,
            "un-park program did not run");
    status_scan(status);
    expect_status($sformatf("ENTRY_PC %0d", UNPARK_PC), status, ENG_DONE, ERR_NONE, UNPARK_PC + 2,
                  8'hB0, 0, 1'b0, 3);
    set_entry(0);
    arm();
    run_until_stopped(10);
    h.check(group_out(3) === group_data(3, 8'h0F) && group_oe(3) === 1'b1,
            "park program did not run");
    status_scan(status);
    expect_status("ENTRY_PC 0", status, ENG_DONE, ERR_NONE, 1, 8'hA0, 0, 1'b0, 2);
    // ENTRY_PC at the last word: one command, then past the end.
    write_word(CMD_DEPTH - 1, cmd_drive(GROUP_IDX_W'(2), 1'b1, group_data(2, 8'h66)));
    set_entry(CMD_DEPTH - 1);
    arm();
    run_until_stopped(10);
    status_scan(status);
    expect_status("ENTRY_PC last word", status, ENG_DONE, ERR_NONE, CMD_DEPTH - 1, 0, 0, 1'b1, 1);
    // With a short store an ENTRY_PC at or above CMD_DEPTH fetches past the store: UNLOADED at
    // that PC, failing word 0, after one TCK.
    if (CMD_DEPTH < MAX_CMD_DEPTH) begin
      set_entry(CMD_DEPTH);
      arm();
      run_until_stopped(10);
      status_scan(status);
      expect_status($sformatf("ENTRY_PC %0d", CMD_DEPTH), status, ENG_ERROR, ERR_UNLOADED,
                    CMD_DEPTH, 0, 0, 1'b0, 1);
      set_entry((1 << PC_W) - 1);
      arm();
      run_until_stopped(10);
      status_scan(status);
      expect_status("ENTRY_PC 63", status, ENG_ERROR, ERR_UNLOADED, (1 << PC_W) - 1, 0, 0, 1'b0, 1);
    end
    end_test();
  endtask

  // IC_RESET latency from a PULSE_RESET and from Update-IR of IC_RESET, isolated requests over many
  // sys_clk phases: ic_reset_n falls by the third sys_clk rising edge after the request's falling
  // TCK edge, and each isolated request gives one pulse.
  task automatic t_pulse_latency();
    longint unsigned pulses_before;
    begin_test("pulse_latency");
    preload_system();
    write_program(0, '{cmd_pulse_reset(), cmd_halt(8'h01)});
    for (int round = 0; round < LATENCY_ROUNDS; round++) begin
      h.shift_sys_phase(real'($urandom_range(100, 19900)) / 1000.0);
      wait_sys(2);
      pulses_before = pulses_seen;
      arm();
      run_exact(2);
      ticks(1, 1'b1);  // TCK keeps running through the pulse; no Run-Test/Idle edge
      wait_sys(RESET_LATENCY_SYS * 4 + RST_CYCLES);
      h.check(pulses_seen == pulses_before + 1, "one PULSE_RESET did not give one pulse");
    end
    for (int round = 0; round < LATENCY_ROUNDS; round++) begin
      h.shift_sys_phase(real'($urandom_range(100, 19900)) / 1000.0);
      wait_sys(2);
      pulses_before = pulses_seen;
      load_instr(INSTR_IC_RESET);
      goto_state(TAP_SELECT_DR_SCAN);
      wait_sys(RESET_LATENCY_SYS * 4 + RST_CYCLES);
      h.check(pulses_seen == pulses_before + 1, "one IC_RESET did not give one pulse");
    end
    $display("TARGET engine_pulse_reset_latency max_sys_edges=%0d limit=%0d samples=%0d",
             latency_max_engine, RESET_LATENCY_SYS, latency_samples_engine);
    $display("TARGET top_ic_reset_latency max_sys_edges=%0d limit=%0d samples=%0d", latency_max_ir,
             RESET_LATENCY_SYS, latency_samples_ir);
    h.check(latency_samples_engine == LATENCY_ROUNDS && latency_samples_ir == LATENCY_ROUNDS,
            "not every request was measured");
    if (latency_max_ir > RESET_LATENCY_SYS) begin
      h.fail($sformatf(
             "IC_RESET by Update-IR reached ic_reset_n after %0d sys_clk edges, limit %0d",
             latency_max_ir,
             RESET_LATENCY_SYS
             ));
    end
    if (latency_max_engine > RESET_LATENCY_SYS) begin
      h.fail($sformatf(
             "PULSE_RESET reached ic_reset_n after %0d sys_clk edges, limit %0d",
             latency_max_engine,
             RESET_LATENCY_SYS
             ));
    end
    end_test();
  endtask

  // Requests in quick succession: PULSE_RESET twice, WAIT 0 to 3, PULSE_RESET, over many sys_clk
  // phases. The specification bounds every request's latency by three sys_clk edges; a request
  // that finds the pulse running is served by it. With a pulse shorter than the acknowledge's
  // round trip a request can find the pulse over and the previous request still in flight.
  // Until ic_reset_n has been high for 3 x RST_CYCLES + 8 sys_clk cycles in a row.
  task automatic wait_reset_quiet();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 3 * RST_CYCLES + 8) begin
      @(posedge h.sys_clk);
      quiet = (h.ic_reset_n === 1'b1) ? quiet + 1 : 0;
    end
  endtask

  task automatic t_merged_latency();
    begin_test("merged_latency");
    preload_system();
    // The hold keeps the pins clamped through the INIT_SETUP scans between rounds, while the chip
    // may still be in reset.
    load_instr(INSTR_CLAMP_HOLD);
    write_program(0,
                  '{
                      cmd_pulse_reset(),
                      cmd_pulse_reset(),
                      cmd_wait(12'd0),
                      cmd_pulse_reset(),
                      cmd_halt(8'h01)
                  });
    merged_watch = 1'b1;
    for (int round = 0; round < LATENCY_ROUNDS; round++) begin
      int unsigned gap;
      gap = round % 4;
      write_word(2, cmd_wait(WAIT_W'(gap)));
      h.shift_sys_phase(real'($urandom_range(100, 19900)) / 1000.0);
      wait_sys(2);
      arm();
      run_exact(5 + gap);
      wait_reset_quiet();
    end
    merged_watch = 1'b0;
    load_instr(INSTR_CLAMP_RELEASE);
    tlr();
    $display("TARGET merged_ic_reset_latency max_sys_edges=%0d limit=%0d samples=%0d",
             merged_latency_max, RESET_LATENCY_SYS, merged_samples);
    h.check(merged_samples == 3 * LATENCY_ROUNDS && merged_times.size() == 0, $sformatf(
            "%0d of %0d requests served", merged_samples, 3 * LATENCY_ROUNDS));
    if (merged_latency_max > RESET_LATENCY_SYS) begin
      h.fail($sformatf(
             "a request in quick succession reached ic_reset_n after %0d sys_clk edges, limit %0d",
             merged_latency_max,
             RESET_LATENCY_SYS
             ));
    end
    end_test();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Random programs on fixed seeds, legal and illegal, against the model
  // ---------------------------------------------------------------------------------------------
  function automatic logic [CMD_W-1:0] random_legal_word();
    int unsigned choice;
    int unsigned group;
    logic [7:0] data;
    choice = $urandom_range(0, 99);
    if (choice < 22) begin
      data = 8'($urandom);
      if ($urandom_range(0, 7) == 7 && cfg_has_isolation(CFG))
        return cmd_set_field(FIELD_CORE_CTRL, data & 8'hFE);
      // Without a CORE_CTRL field every field is fair game.
      return cmd_set_field(
          FIELD_IDX_W'($urandom_range(0, NUM_FIELDS - (cfg_has_isolation(CFG) ? 2 : 1))), data
      );
    end
    if (choice < 40) return cmd_wait(WAIT_W'($urandom_range(0, 15)));
    if (choice < 70) begin
      group = $urandom_range(0, NUM_GROUPS - 1);
      data  = group_data(group, 8'($urandom));
      if (group == 0) begin
        data[2:0] = GROUP0_SAFE[2:0];
        return cmd_drive(GROUP_IDX_W'(0), 1'b1, data);
      end
      return cmd_drive(GROUP_IDX_W'(group), 1'($urandom), data);
    end
    if (choice < 86) begin
      return cmd_branch(
          PIN_IDX_W'($urandom_range(
              0, NUM_PINS - 1
          )),
          1'($urandom),
          PC_W'($urandom_range(
              0, CMD_DEPTH - 1))
      );
    end
    if (choice < 93) return cmd_pulse_reset();
    return cmd_halt(8'($urandom));
  endfunction

  function automatic logic [CMD_W-1:0] random_illegal_word();
    case ($urandom_range(
        0, 6
    ))
      0: return {3'b110, 13'($urandom)};
      1: return {3'b111, 13'($urandom)};
      2: return cmd_halt(8'($urandom)) | (16'h0100 << $urandom_range(0, 4));
      3: return cmd_wait(WAIT_W'($urandom)) | RSV_WAIT;
      4:
      return cmd_set_field(FIELD_IDX_W'($urandom_range(NUM_FIELDS, MAX_FIELDS - 1)), 8'($urandom));
      5: begin
        // Where the last group is short: its data bits past its pins, half of the time.
        if (group_mask(NUM_GROUPS - 1) != 8'hFF && $urandom_range(0, 1) == 0)
          return cmd_drive(GROUP_IDX_W'(NUM_GROUPS - 1), 1'($urandom), 8'hFF);
        return cmd_drive(
            GROUP_IDX_W'($urandom_range(NUM_GROUPS, MAX_GROUPS - 1)), 1'($urandom), 8'($urandom)
        );
      end
      default: begin
        // Where the store is short: a branch target past it, half of the time.
        if (CMD_DEPTH < MAX_CMD_DEPTH && $urandom_range(0, 1) == 0)
          return cmd_branch(
              PIN_IDX_W'($urandom_range(
                  0, NUM_PINS - 1
              )),
              1'($urandom),
              PC_W'($urandom_range(
                  CMD_DEPTH, (1 << PC_W) - 1))
          );
        return cmd_branch(
            PIN_IDX_W'($urandom_range(NUM_PINS, MAX_PINS - 1)), 1'($urandom), PC_W'($urandom)
        );
      end
    endcase
  endfunction

  // Pads change only while the TAP is about to leave Run-Test/Idle or is away from it, so a
  // BRANCH always reads a pad that was stable for two edges.
  function automatic void random_pads();
    h.pad_override = NUM_PINS'({$urandom, $urandom});
  endfunction

  task automatic t_random();
    eng_status_t status;
    init_data_vec_t captured;
    int unsigned runs;
    int unsigned roll;
    begin_test("random");
    h.core_floats_in_reset = 1'b0;  // the core keeps its drivers through IC_RESET pulses
    h.pad_override_en = '1;
    random_pads();
    runs = 0;
    for (int iteration = 0; iteration < RANDOM_RUNS; iteration++) begin
      int unsigned length;
      int unsigned start;
      roll = $urandom_range(0, 99);
      if (roll < 5) begin
        h.por_pulse();
        tlr();
      end else if (roll < 12) begin
        trst();
        tlr();
      end
      length = $urandom_range(1, 24);
      start  = $urandom_range(0, CMD_DEPTH - 1);
      for (int index = 0; index < int'(length); index++) begin
        logic [CMD_W-1:0] word;
        word = ($urandom_range(0, 99) < 7) ? random_illegal_word() : random_legal_word();
        if ($urandom_range(0, 99) < 97) write_word((start + index) % CMD_DEPTH, word);
      end
      if ($urandom_range(0, 9) == 0) write_word($urandom_range(CMD_DEPTH, 127), 16'($urandom));
      set_entry(($urandom_range(0, 9) == 0) ? $urandom_range(0, CMD_DEPTH - 1) : start);
      preload_system();
      if ($urandom_range(0, 3) == 0) load_instr(INSTR_CLAMP_HOLD);
      arm();
      goto_state(TAP_SELECT_DR_SCAN);  // the arm edge: the engine runs from here
      runs++;
      for (int slice = 0; slice < 14 && model.running(); slice++) begin
        roll = $urandom_range(0, 99);
        if (roll < 50) begin
          run_exact($urandom_range(1, 40));
        end else if (roll < 70) begin
          goto_state(TAP_SELECT_DR_SCAN);
          random_pads();
          status_scan(status);
        end else if (roll < 78) begin
          random_pads();
          pause_dr($urandom_range(1, 20));
        end else if (roll < 84) begin
          instr_e other;
          other = instr_e'($urandom_range(0, 10));
          if (other == INSTR_HIGHZ) other = INSTR_CLAMP;
          random_pads();
          load_instr(other);
          if (model.cur != INSTR_INIT_RUN) begin
            preload_system();
            arm();
            goto_state(TAP_SELECT_DR_SCAN);
          end
        end else if (roll < 88) begin
          random_pads();
          tlr();
          preload_system();
          arm();
          goto_state(TAP_SELECT_DR_SCAN);
        end else if (roll < 91) begin
          logic [SCAN_W-1:0] partial;
          random_pads();
          jtag(JOP_DR_PARTIAL, SCAN_W'({$urandom, $urandom}), $urandom_range(1, 40), TAP_SHIFT_DR,
               1'b0, partial);
          trst();
          tlr();
          preload_system();
          arm();
          goto_state(TAP_SELECT_DR_SCAN);
        end else begin
          run_exact($urandom_range(60, 300));
        end
      end
      if (model.cur == INSTR_INIT_RUN) status_scan(status);
      load_instr(INSTR_INIT_SETUP);
      capture_init_data($urandom_range(0, CMD_DEPTH - 1), captured);
      expect_sys_fields("random run", model.field_vector() [FIELDS_W-1:0]);
      if (persist && $urandom_range(0, 1)) load_instr(INSTR_CLAMP_RELEASE);
    end
    $display("%s.random: %0d runs, %0d executed edges, %0d DRIVEs landed, %0d IC_RESET requests",
             TB, runs, executed_edges, drive_landings, requests);
    h.check(executed_edges > 0 && drive_landings > 0, "random runs executed nothing");
    end_test();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------------------------
  final begin
    $display("COVER top_engine_tdo_bits %0d", tdo_checks);
    $display("COVER top_engine_pad_checks %0d", pad_checks);
    $display("COVER top_engine_executed_edges %0d", executed_edges);
    $display("COVER top_engine_reset_requests %0d", requests);
  end

  initial begin
    string test;
    int unsigned seed;
    if ($value$plusargs("verilator+seed+%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("TEST=%s", test)) test = "all";
    case (test)
      "load_readback": t_load_readback();
      "program_tck": t_program_tck();
      "commands": t_commands();
      "branch": t_branch();
      "errors": t_errors();
      "pause_resume": t_pause_resume();
      "abort": t_abort();
      "trst_shift_dr": t_trst_shift_dr();
      "entry_pc": t_entry_pc();
      "random": t_random();
      "pulse_latency": t_pulse_latency();
      "merged_latency": t_merged_latency();
      default: h.fail($sformatf("unknown test %s", test));
    endcase
    $finish;
  end

endmodule

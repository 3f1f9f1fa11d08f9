`timescale 1ns / 1ps
// Top-level scoreboard: runs the reference model in lock-step with the block's ports and compares
// TDO and TDO_OE at every rising TCK edge, every pad and core input at every rising edge and just
// after every falling edge and reset, the IC_RESET pulses against the requests the model makes,
// the system-clock copies of persistence, test mode and fields within their crossing latency,
// and the extension port (select, strobes, TDI) at every rising edge; at the parameter set CFG.
module vc_top_scoreboard
  import vc_pkg::*;
  import vc_ref_engine_pkg::*;
  import vc_ref_model_pkg::*;
  import vc_top_cfg_pkg::*;
#(
    parameter vc_top_cfg_t CFG = VC_TOP_CFG_DEFAULT,
    localparam int unsigned NUM_PINS = CFG.num_pins,
    localparam int unsigned NUM_GROUPS = (CFG.num_pins + CFG.pins_per_ctrl - 1) / CFG.pins_per_ctrl,
    localparam int unsigned NUM_FIELDS = CFG.num_fields,
    localparam int unsigned RST_CYCLES = CFG.rst_cycles,
    localparam int unsigned EXT_COUNT = CFG.ext_count
) (
    input logic                          tck,
    input logic                          tms,
    input logic                          tdi,
    input logic                          trst_n,
    input logic                          tdo,
    input logic                          tdo_oe,
    input logic                          por_n,
    input logic                          sys_clk,
    input logic [          NUM_PINS-1:0] pad_in,
    input logic [          NUM_PINS-1:0] pad_out,
    input logic [          NUM_PINS-1:0] pad_oe,
    input logic [          NUM_PINS-1:0] core_out,
    input logic [        NUM_GROUPS-1:0] core_oe,
    input logic [          NUM_PINS-1:0] core_in,
    input logic                          ic_reset_n,
    input logic                          sys_persist,
    input logic                          sys_test_mode,
    input logic [NUM_FIELDS*FIELD_W-1:0] sys_fields,
    input logic [         EXT_COUNT-1:0] ext_select,
    input logic                          ext_tdi,
    input logic                          ext_capture_dr,
    input logic                          ext_shift_dr,
    input logic                          ext_update_dr,
    input logic                          ext_run_test_idle,
    input logic                          ext_test_logic_reset
);
  // ---------------------------------------------------------------------------------------------
  // API (stable)
  //   model                     the vc_ref_top instance (readable)
  //   start()                   reset the model as POR did and begin comparing (call right after
  //                             h.begin_test, whose POR the model then mirrors)
  //   stop()                    stop comparing
  //   drain(max_sys_cycles)     wait until every IC_RESET request has been served
  //   finish_check()            fails on any request never served
  //   compares                  number of rising-edge comparisons made
  //   fall_compares             number of pad comparisons after falling edges and resets
  //   tdo_bits                  rising edges at which TDO_OE was high and TDO was compared
  //   request_count, pulse_count, latency_max (sys_clk edges, isolated requests), latency_count
  //   tlr_passes                falling edges in Test-Logic-Reset with persistence on
  //   ext_checks                rising edges at which the extension port was compared
  // ---------------------------------------------------------------------------------------------

  vc_ref_top       model;
  bit              active = 1'b0;
  longint unsigned compares = 0;
  longint unsigned fall_compares = 0;
  longint unsigned tdo_bits = 0;
  longint unsigned tlr_passes = 0;
  longint unsigned ext_checks = 0;
  string           fail_tag;
  bit              trace_on;

  initial begin
    string test_name;
    string path;
    int unsigned dot;
    model = new_ref_top(CFG);
    trace_on = $test$plusargs("VC_TRACE");
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unknown";
    path = $sformatf("%m");
    dot  = 0;
    while (dot < path.len() && path[dot] != ".") dot++;
    fail_tag = $sformatf("FAIL %s.%s: scoreboard", path.substr(0, dot - 1), test_name);
  end

  function automatic void fail(input string reason);
    $display("%s %s at %0.1f ns", fail_tag, reason, $realtime);
    $fatal(1);
  endfunction

  function automatic logic [MAX_PINS-1:0] widen_pins(input logic [NUM_PINS-1:0] value);
    return MAX_PINS'(value);
  endfunction

  function automatic logic [MAX_GROUPS-1:0] widen_groups(input logic [NUM_GROUPS-1:0] value);
    return MAX_GROUPS'(value);
  endfunction

  function automatic bit vector_match(input logic [MAX_PINS-1:0] actual,
                                      input logic [MAX_PINS-1:0] expected);
    for (int unsigned index = 0; index < NUM_PINS; index++) begin
      if (expected[index] !== 1'bx && actual[index] !== expected[index]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Lock-step model
  // ---------------------------------------------------------------------------------------------
  function automatic void apply_resets();
    if (por_n === 1'b0) model.por();
    else if (trst_n === 1'b0) model.trst();
  endfunction

  always @(negedge trst_n or negedge por_n) begin
    apply_resets();
    if (por_n === 1'b0) begin
      clear_requests();
      tck_rises_since_busy = 0;
      restart_field_copy();
    end
    note_model_levels();
    mark_field_reset();
  end

  // TDO is compared wherever the model knows it: while TDO_OE is high (the scan data) and also
  // outside the shift states, where the specification has TDO keep its last value.
  function automatic void compare_tdo();
    if (model.exp_tdo_oe !== 1'bx && tdo_oe !== model.exp_tdo_oe)
      fail($sformatf("TDO_OE %b, model %b in %s", tdo_oe, model.exp_tdo_oe, model.tap.state.name()
           ));
    if (model.exp_tdo_known && tdo !== model.exp_tdo)
      fail($sformatf(
           "TDO %b, model %b in %s (instruction %s)",
           tdo,
           model.exp_tdo,
           model.tap.state.name(),
           model.tap.cur.instr.name()
           ));
    if (tdo_oe === 1'b1 && model.exp_tdo_known) tdo_bits++;
  endfunction

  function automatic void compare_pads(input string where);
    logic [MAX_PINS-1:0] expected;
    expected = model.exp_pad_out(widen_pins(core_out));
    if (!vector_match(widen_pins(pad_out), expected))
      fail($sformatf("pad_out %h, model %h (%s)", pad_out, expected[NUM_PINS-1:0], where));
    expected = model.exp_pad_oe(widen_groups(core_oe));
    if (!vector_match(widen_pins(pad_oe), expected))
      fail($sformatf("pad_oe %h, model %h (%s)", pad_oe, expected[NUM_PINS-1:0], where));
    expected = model.exp_core_in(widen_pins(pad_in));
    if (!vector_match(widen_pins(core_in), expected))
      fail($sformatf("core_in %h, model %h (%s)", core_in, expected[NUM_PINS-1:0], where));
  endfunction

  // The extension port: ext_select one-hot for the current extension instruction, the strobes
  // the TAP state's levels, ext_tdi the TDI input (the specification's port table).
  function automatic void compare_ext();
    logic [EXT_COUNT-1:0] expected_select;
    tap_state_e state;
    state = model.tap.state;
    expected_select = '0;
    if (model.tap.cur.dr_sel === DR_EXT) expected_select[model.tap.cur.ext_index] = 1'b1;
    if ($isunknown(state) || $isunknown(model.tap.cur)) return;
    ext_checks++;
    if (ext_select !== expected_select)
      fail($sformatf(
           "ext_select %b, model %b (instruction %s)",
           ext_select,
           expected_select,
           model.tap.cur.instr.name()
           ));
    if (ext_capture_dr !== (state == TAP_CAPTURE_DR) || ext_shift_dr !== (state == TAP_SHIFT_DR)
        || ext_update_dr !== (state == TAP_UPDATE_DR)
        || ext_run_test_idle !== (state == TAP_RUN_TEST_IDLE)
        || ext_test_logic_reset !== (state == TAP_TEST_LOGIC_RESET))
      fail($sformatf(
           "extension strobes %b%b%b%b%b (capture shift update idle reset) in %s",
           ext_capture_dr,
           ext_shift_dr,
           ext_update_dr,
           ext_run_test_idle,
           ext_test_logic_reset,
           state.name()
           ));
    if (ext_tdi !== tdi) fail($sformatf("ext_tdi %b, TDI %b", ext_tdi, tdi));
  endfunction

  function automatic void compare_outputs();
    compares++;
    compare_tdo();
    compare_pads("before a rising TCK edge");
    compare_ext();
  endfunction

  always @(posedge tck) begin
    if (active) compare_outputs();
    model.rst_busy = 1'b0;
    model.rst_busy_known = rst_busy_quiet();
    model.rise(tms, tdi, widen_pins(pad_in), widen_pins(core_out), widen_groups(core_oe));
    if (model.last_step.ambiguous)
      fail("test built a BRANCH on a pad that changed inside the synchronizer window");
    apply_resets();
  end

  always @(negedge tck) begin
    if (model.tap.state == TAP_TEST_LOGIC_RESET && model.pins.persist === 1'b1) tlr_passes++;
    model.fall();
    apply_resets();
    if (model.request_at_fall && por_n === 1'b1) add_request();
    note_model_levels();
  end

  // Pads once more just after each falling edge (every update stage and pin-control flop acts
  // there) and after each asynchronous reset, once the zero-delay logic has settled.
  localparam realtime SETTLE_NS = 1.0;

  always @(negedge tck) begin
    #(SETTLE_NS);
    if (active) begin
      fall_compares++;
      compare_pads("after a falling TCK edge");
    end
  end

  always @(negedge trst_n or negedge por_n) begin
    #(SETTLE_NS);
    if (active) begin
      fall_compares++;
      compare_pads("after TRST*/POR");
    end
  end

  function automatic void start();
    model.por();
    clear_requests();
    active = 1'b1;
  endfunction

  function automatic void stop();
    active = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // IC_RESET: every request served within three sys_clk edges when nothing is in flight, pulses
  // of RST_CYCLES, extended by a later request and never cut, none without a request.
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    realtime     time_ns;
    int unsigned edges;
    bit          isolated;
    bit          started_high;
    bit          seen_low;
    bit          covered;
    bit          started;
  } request_t;

  request_t    requests                 [$];
  realtime     last_request_ns = -1.0e9;
  realtime     tck_period_ns = 40.0;
  realtime     sys_period_ns = 20.0;
  realtime     last_tck_rise_ns = 0.0;
  realtime     last_sys_rise_ns = 0.0;
  int unsigned request_count = 0;
  int unsigned pulse_count = 0;
  int unsigned latency_max = 0;
  int unsigned latency_count = 0;
  logic        ic_reset_n_seen = 1'b1;
  int unsigned low_width = 0;
  int unsigned run_requests = 0;
  realtime     run_start_ns = 0.0;
  bit          sys_known = 1'b0;

  always @(posedge tck) begin
    if ($realtime > last_tck_rise_ns) tck_period_ns = $realtime - last_tck_rise_ns;
    last_tck_rise_ns = $realtime;
  end

  // A request is isolated when the one before it has surely crossed and been acknowledged.
  function automatic realtime isolation_window();
    return 4.0 * sys_period_ns + 4.0 * tck_period_ns;
  endfunction

  function automatic void clear_requests();
    requests.delete();
    last_request_ns = -1.0e9;
    sys_known = 1'b0;
    low_width = 0;
  endfunction

  function automatic void add_request();
    request_t request;
    request.time_ns = $realtime;
    request.edges = 0;
    request.isolated = ($realtime - last_request_ns) > isolation_window();
    request.started_high = (ic_reset_n === 1'b1);
    request.seen_low = 1'b0;
    request.covered = 1'b0;
    request.started = 1'b0;
    requests.push_back(request);
    if (trace_on)
      $display(
          "%0.1f ns trace: IC_RESET request (%s)",
          $realtime,
          request.isolated ? "isolated" : "follows another"
      );
    last_request_ns = $realtime;
    request_count++;
    tck_rises_since_busy = 0;
  endfunction

  // The status bit is set while a request crosses or a pulse runs, and reaches TCK through a
  // synchronizer. It must read 0 once the last request is long past, no pulse runs and TCK has
  // run a few edges since; otherwise the model does not predict it.
  localparam int unsigned BUSY_QUIET_TCK = 4;
  longint unsigned tck_rises_since_busy = 0;

  always @(posedge tck) tck_rises_since_busy++;
  always @(ic_reset_n) tck_rises_since_busy = 0;

  function automatic bit rst_busy_quiet();
    realtime quiet;
    bit open;
    quiet = (RST_CYCLES + 8) * sys_period_ns + 6.0 * tck_period_ns;
    open  = 1'b0;
    foreach (requests[index]) if (!requests[index].covered) open = 1'b1;
    return ($realtime - last_request_ns) > quiet && !open && ic_reset_n === 1'b1 &&
        tck_rises_since_busy > BUSY_QUIET_TCK;
  endfunction

  always @(posedge sys_clk) begin
    if ($realtime > last_sys_rise_ns) sys_period_ns = $realtime - last_sys_rise_ns;
    last_sys_rise_ns = $realtime;
    foreach (requests[index]) requests[index].edges++;
    sys_level_edges++;
  end

  // Sampled between rising edges: the value the last rising edge produced.
  always @(negedge sys_clk) begin
    if (por_n !== 1'b1) begin
      sys_known = 1'b0;
    end else if (ic_reset_n !== 1'b0 && ic_reset_n !== 1'b1) begin
      if (sys_known && active) fail("ic_reset_n unknown after reset");
    end else begin
      if (!sys_known) begin
        sys_known = 1'b1;
        ic_reset_n_seen = ic_reset_n;
        if (ic_reset_n === 1'b0 && active && requests.size() == 0)
          fail("ic_reset_n low after POR with no request");
      end
      check_pulse();
      check_sys_levels();
    end
  end

  function automatic string request_listing();
    string listing = "";
    foreach (requests[index])
    listing = {
      listing,
      $sformatf(
          " request at %0.1f ns (%0d sys_clk edges, seen low %b)",
          requests[index].time_ns,
          requests[index].edges,
          requests[index].seen_low
      )
    };
    return (listing == "") ? " no request open" : listing;
  endfunction

  function automatic void check_pulse();
    if (ic_reset_n === 1'b0 && ic_reset_n_seen === 1'b1) begin
      // A pulse start is explained by one request that has started none: one the low level
      // has not served yet, or a recent one still crossing (a request kept pending behind an
      // earlier one crosses after that one's acknowledge, and may land after its pulse ended).
      bit explained = 1'b0;
      foreach (requests[index]) begin
        if (!explained && !requests[index].started && (!requests[index].seen_low ||
            $realtime - requests[index].time_ns <= 2.0 * isolation_window())) begin
          requests[index].started = 1'b1;
          explained = 1'b1;
        end
      end
      if (active && !explained) fail({"IC_RESET pulse without a request;", request_listing()});
      pulse_count++;
      low_width = 0;
      run_start_ns = $realtime;
      run_requests = 0;
    end
    if (ic_reset_n === 1'b0) low_width++;
    foreach (requests[index]) begin
      // Low at the third sys_clk edge after the request or later: the request could have
      // reached the pulse logic (two synchronizer edges and the detect edge).
      if (ic_reset_n === 1'b0 && !requests[index].seen_low && requests[index].edges >= 3) begin
        requests[index].seen_low = 1'b1;
        run_requests++;
        if (requests[index].started_high && requests[index].isolated) begin
          latency_count++;
          if (requests[index].edges > latency_max) latency_max = requests[index].edges;
        end
      end
      if (active && requests[index].isolated && ic_reset_n !== 1'b0 &&
          requests[index].edges >= 3 && requests[index].edges <= RST_CYCLES &&
          !(requests[index].covered)) begin
        fail($sformatf(
             "ic_reset_n high %0d sys_clk edges after an isolated request", requests[index].edges));
      end
      if (ic_reset_n === 1'b0 &&
          $realtime >= requests[index].time_ns + (RST_CYCLES - 1) * sys_period_ns) begin
        requests[index].covered = 1'b1;
      end
    end
    if (ic_reset_n === 1'b1 && ic_reset_n_seen === 1'b0) begin
      if (active && low_width < RST_CYCLES)
        fail($sformatf("IC_RESET pulse %0d sys_clk cycles, shorter than %0d", low_width, RST_CYCLES
             ));
      if (active && run_requests == 1 && low_width != RST_CYCLES && all_isolated_in_run())
        fail(
            $sformatf(
            "IC_RESET pulse %0d sys_clk cycles for one request, expected %0d", low_width, RST_CYCLES
            ));
      prune_requests();
    end
    ic_reset_n_seen = ic_reset_n;
  endfunction

  function automatic bit all_isolated_in_run();
    foreach (requests[index]) begin
      if (requests[index].time_ns >= run_start_ns - isolation_window() && !requests[index].isolated)
        return 1'b0;
      if (requests[index].time_ns > run_start_ns) return 1'b0;
    end
    return 1'b1;
  endfunction

  // A served request is dropped at the end of a pulse, except a recent one that has started no
  // pulse: it may have been kept pending behind an earlier request and cross after that one's
  // acknowledge, and with a short RST_CYCLES that crossing can start a pulse of its own after this
  // one ended (the specification's "the pulse restarts").
  function automatic void prune_requests();
    request_t kept[$];
    foreach (requests[index]) begin
      if (!requests[index].covered || (!requests[index].started &&
          $realtime - requests[index].time_ns <= 2.0 * isolation_window()))
        kept.push_back(requests[index]);
    end
    requests = kept;
  endfunction

  task automatic drain(input int unsigned max_sys_cycles);
    int unsigned waited = 0;
    while (waited < max_sys_cycles) begin
      bit open = 1'b0;
      foreach (requests[index]) if (!requests[index].covered) open = 1'b1;
      if (!open && ic_reset_n === 1'b1) break;
      @(posedge sys_clk);
      waited++;
    end
  endtask

  function automatic void finish_check();
    foreach (requests[index]) begin
      if (!requests[index].covered)
        fail($sformatf(
             "IC_RESET request at %0.1f ns never served for RST_CYCLES", requests[index].time_ns));
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // System-clock copies: equal to the TCK-side value once it has been stable long enough, and a
  // field vector that changes lands on a value the fields really held, in their order (no torn
  // or stale transfer).
  // ---------------------------------------------------------------------------------------------
  // A two-flop synchronizer shows a level change at the second sys_clk edge after it.
  localparam int unsigned LEVEL_SETTLE_SYS = 2;
  // The field crossing shows a change within 12 sys_clk edges plus 3 rising TCK edges (the
  // specification's System-clock crossings, Latency): max(18 sys_clk, 12 TCK) covers that sum at
  // any clock ratio.
  localparam int unsigned FIELD_SETTLE_TCK = 12;
  localparam int unsigned FIELD_SETTLE_SYS = 18;

  // The tracking state lives in objects: a level noted by the TCK-edge process and read by the
  // sys_clk process is then never a candidate for the simulator's per-process optimizations.
  class level_copy;
    logic seen;
    logic previous;
    longint unsigned change_edge;
    function void note(input logic value, input longint unsigned edge_count);
      if (value != seen) begin
        previous = seen;
        seen = value;
        change_edge = edge_count;
      end
    endfunction
  endclass

  // The model's field vector, and the values sys_fields may still show (vc_field_order_pkg): the
  // values the vector took, TRST* resets marked. The crossing shows whole values in the order the
  // fields took them, with no bound on how many pass while one word crosses.
  class field_copy;
    logic [NUM_FIELDS*FIELD_W-1:0] seen;
    vc_field_order_pkg::vc_field_order #(NUM_FIELDS * FIELD_W) order = new();
    bit overflow = 1'b0;
    longint unsigned change_edge;
    longint unsigned change_tck;
    function void note(input logic [NUM_FIELDS*FIELD_W-1:0] value,
                       input longint unsigned edge_count, input longint unsigned tck_count);
      if (value != seen) begin
        seen = value;
        change_edge = edge_count;
        change_tck = tck_count;
        if (!order.note(value, 1'b0, $realtime)) overflow = 1'b1;
      end
    endfunction
    // TRST*: the vector's reset value is one the source's hold register takes.
    function void mark_reset(input logic [NUM_FIELDS*FIELD_W-1:0] reset_value);
      if (!order.note(reset_value, 1'b1, $realtime)) overflow = 1'b1;
    endfunction
    // POR: no word from before it can cross.
    function void restart(input logic [NUM_FIELDS*FIELD_W-1:0] reset_value);
      if (!order.restart(reset_value, $realtime)) overflow = 1'b1;
    endfunction
  endclass

  level_copy                                persist_copy = new();
  level_copy                                mode_copy = new();
  field_copy                                fields_copy = new();
  longint unsigned                          sys_level_edges = 0;
  longint unsigned                          tck_rises = 0;
  logic            [NUM_FIELDS*FIELD_W-1:0] sys_fields_seen;

  always @(posedge tck) tck_rises++;

  function automatic void note_model_levels();
    persist_copy.note(model.pins.persist, sys_level_edges);
    mode_copy.note(model.pins.mode, sys_level_edges);
    fields_copy.note(model.field_vector() [NUM_FIELDS*FIELD_W-1:0], sys_level_edges, tck_rises);
    check_field_room();
  endfunction

  function automatic void restart_field_copy();
    fields_copy.restart(model.field_vector() [NUM_FIELDS*FIELD_W-1:0]);
    check_field_room();
  endfunction

  function automatic void check_field_room();
    if (fields_copy.overflow)
      fail(
          $sformatf(
          "check cannot run: %0d field values wait for sys_fields", fields_copy.order.pending.size()
          ));
  endfunction

  function automatic void mark_field_reset();
    fields_copy.mark_reset(model.field_vector() [NUM_FIELDS*FIELD_W-1:0]);
    check_field_room();
  endfunction

  // One level copy: the model's value once settled, the old or the new one while crossing.
  function automatic void check_level(input string name, input logic actual, input level_copy copy);
    logic now_value;
    logic before_value;
    longint unsigned change_edge;
    now_value = copy.seen;
    before_value = copy.previous;
    change_edge = copy.change_edge;
    if (sys_level_edges - change_edge >= longint'(LEVEL_SETTLE_SYS)) begin
      if (actual != now_value)
        fail($sformatf(
             "%s %b, model %b (model changed %0d sys_clk edges ago)",
             name,
             actual,
             now_value,
             sys_level_edges - change_edge
             ));
    end else if (actual != now_value && actual != before_value) begin
      fail($sformatf("%s %b while crossing from %b to %b", name, actual, before_value, now_value));
    end
  endfunction

  function automatic void check_sys_levels();
    if (!active) return;
    check_level("sys_persist", sys_persist, persist_copy);
    check_level("sys_test_mode", sys_test_mode, mode_copy);
    // A transfer lands whole and in order: sys_fields only ever shows a vector the fields really
    // held, never older than the one it showed before.
    if (sys_fields !== sys_fields_seen) begin
      if (!fields_copy.order.take(
              sys_fields, last_sys_rise_ns, sys_fields !== CFG.field_reset[NUM_FIELDS*FIELD_W-1:0]
          ))
        fail($sformatf(
             "sys_fields %h is no value the fields held since the one last shown, %h",
             sys_fields,
             fields_copy.order.last_shown()
             ));
      sys_fields_seen = sys_fields;
    end
    if (sys_level_edges - fields_copy.change_edge >= longint'(FIELD_SETTLE_SYS) &&
        tck_rises - fields_copy.change_tck >= longint'(FIELD_SETTLE_TCK)) begin
      if (sys_fields !== fields_copy.seen)
        fail($sformatf("sys_fields %h, model %h", sys_fields, fields_copy.seen));
    end
  endfunction

endmodule

`timescale 1ns / 1ps
// Unit bench of vc_rstgen: a TAP state model and an engine pulse source in TCK, sys_clk at random
// ratios and phases, and a reference model that bounds every request's detection edge from the
// specification (IC_RESET pulse generator) and checks fall, width, merging, TRST*, POR and busy.
module tb_rstgen_bench
  import vc_pkg::*;
  import vc_ref_tap_pkg::*;
#(
    parameter string       TB_NAME    = "tb_rstgen",
    parameter int unsigned RST_CYCLES = RST_CYCLES_DEFAULT
);

  // ---------------------------------------------------------------------------------------------
  // Timing bounds taken from the specification's pulse generator
  // ---------------------------------------------------------------------------------------------
  // ic_reset_n falls at the third sys_clk edge after the toggle flips at the latest (two
  // synchronizer edges and one detect edge); a two-flop synchronizer and an output flop cannot
  // make it earlier, so the third edge is also the earliest.
  localparam int unsigned DETECT_EDGES = 3;
  localparam int unsigned LATENCY_LIMIT = 3;
  // A pending request is sent when the acknowledge returns: no earlier than two TCK falls after
  // the second sys_clk edge (seen, then the TCK synchronizer), no later than three TCK falls after
  // the fourth sys_clk edge. The specification gives no figure for this path; the upper bound
  // admits an acknowledge registered one sys_clk edge after the detect stage.
  localparam int unsigned ACK_LO_SYS_EDGES = 2;
  localparam int unsigned ACK_LO_TCK_FALLS = 2;
  localparam int unsigned ACK_HI_SYS_EDGES = 4;
  localparam int unsigned ACK_HI_TCK_FALLS = 3;
  // busy is checked from the second TCK rise after a request, and, once the pulse has run (or
  // been over) for this many TCK rises, against the synchronized pulse-running flag.
  localparam int unsigned BUSY_FIRST_RISE = 2;
  localparam int unsigned BUSY_SETTLE_RISES = 3;
  // Reset value of ic_reset_n after this many sys_clk edges of POR (Ports of the top).
  localparam int unsigned POR_SETTLE_EDGES = 2;
  localparam int unsigned MAX_SLOTS = 16384;
  localparam int unsigned IR_SHIFT_MAX = 4;
  localparam realtime SETTLE_NS = 0.001;

  // ---------------------------------------------------------------------------------------------
  // Clocks, resets, TAP model, engine pulse source and the unit
  // ---------------------------------------------------------------------------------------------
  logic           tck;
  logic           tms;
  logic           trst_n;
  logic           por_n;
  logic           sys_clk;
  logic           tck_rst_n;
  logic           sys_rst_n;
  logic           ic_reset_n;
  tap_state_e     tap_state;
  decoded_instr_t cur_instr;
  decoded_instr_t next_instr;
  decoded_instr_t planned_next;
  logic           pulse_req_q;
  logic           pulse_plan;

  vc_tap_if tap ();
  vc_rst_req_if rst_req ();

  assign tck_rst_n = trst_n & por_n;

  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) tap_state <= TAP_TEST_LOGIC_RESET;
    else tap_state <= tap_next(tap_state, tms);
  end

  // The IR shift-stage decode changes at rising edges, as a real IR shift stage does.
  always_ff @(posedge tck) next_instr <= planned_next;

  always_ff @(negedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) cur_instr <= DECODED_IDCODE;
    else if (tap_state == TAP_UPDATE_IR) cur_instr <= next_instr;
    else if (tap_state == TAP_TEST_LOGIC_RESET) cur_instr <= DECODED_IDCODE;
  end

  // Engine PULSE_RESET: one TCK period from the rising edge; TRST*/POR reset the engine.
  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) pulse_req_q <= 1'b0;
    else pulse_req_q <= pulse_plan;
  end

  assign tap.state = tap_state;
  assign tap.tdi = 1'b0;
  assign tap.test_logic_reset = tap_state == TAP_TEST_LOGIC_RESET;
  assign tap.run_test_idle = tap_state == TAP_RUN_TEST_IDLE;
  assign tap.capture_dr = tap_state == TAP_CAPTURE_DR;
  assign tap.shift_dr = tap_state == TAP_SHIFT_DR;
  assign tap.update_dr = tap_state == TAP_UPDATE_DR;
  assign tap.capture_ir = tap_state == TAP_CAPTURE_IR;
  assign tap.shift_ir = tap_state == TAP_SHIFT_IR;
  assign tap.update_ir = tap_state == TAP_UPDATE_IR;
  assign tap.cur = cur_instr;
  assign tap.next = next_instr;
  assign rst_req.pulse_req = pulse_req_q;

  vc_reset_sync u_sys_reset_sync (
      .clk   (sys_clk),
      .arst_n(por_n),
      .rst_n (sys_rst_n)
  );

  vc_rstgen #(
      .RST_CYCLES(RST_CYCLES)
  ) u_dut (
      .tck       (tck),
      .por_n     (por_n),
      .sys_clk   (sys_clk),
      .sys_rst_n (sys_rst_n),
      .tap       (tap.client),
      .rst_req   (rst_req.rstgen),
      .ic_reset_n(ic_reset_n)
  );

  // ---------------------------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------------------------
  string           test_name = "none";
  longint unsigned watchdog_limit = 0;
  longint unsigned watchdog_count = 0;
  bit              watchdog_armed = 1'b0;

  function automatic void fail(input string reason);
    $display("FAIL %s.%s: %s (at %0.3f ns)", TB_NAME, test_name, reason, $realtime);
    $fatal(1);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // sys_clk: half period in whole nanoseconds, a start phase with a fraction of a nanosecond, so
  // that no sys_clk edge ever coincides with a TCK edge (TCK edges fall on whole nanoseconds)
  // ---------------------------------------------------------------------------------------------
  int unsigned     sys_half_ns = 10;
  int unsigned     sys_stretch_ns = 0;
  longint unsigned sys_edges = 0;

  initial begin
    sys_clk = 1'b0;
    #(real'($urandom_range(1, 999)) / 1000.0 + real'($urandom_range(0, 20)));
    forever begin
      #(sys_half_ns);
      sys_clk = ~sys_clk;
      if (sys_clk == 1'b0 && sys_stretch_ns > 0) begin
        #(sys_stretch_ns);
        sys_stretch_ns = 0;
      end
    end
  end

  always @(posedge sys_clk) begin
    if (watchdog_armed) begin
      watchdog_count++;
      if (watchdog_count > watchdog_limit)
        fail($sformatf("watchdog: %0d sys_clk cycles exceeded", watchdog_limit));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // TCK driver: TCK rests low between ticks; every TCK edge lands on a whole nanosecond
  // ---------------------------------------------------------------------------------------------
  int unsigned     tck_half_ns = 20;
  longint unsigned tck_rises = 0;

  function automatic decoded_instr_t decoded(input instr_e instr);
    decoded_instr_t value;
    value.instr = instr;
    value.dr_sel = ref_instr_dr(instr);
    value.pin_class = ref_instr_class(instr);
    value.ext_index = '0;
    return value;
  endfunction

  // Outside Update-IR the shift-stage decode is whatever is being shifted: any instruction.
  function automatic decoded_instr_t random_decoded();
    return decoded(instr_e'($urandom_range(0, INSTR_EXT)));
  endfunction

  function automatic instr_e random_other_instr();
    instr_e instr;
    do instr = instr_e'($urandom_range(0, INSTR_EXT)); while (instr == INSTR_IC_RESET);
    return instr;
  endfunction

  // Puts the next TCK edge on a whole nanosecond after a wait on sys_clk.
  task automatic align_to_ns();
    longint unsigned now_ps;
    now_ps = longint'($realtime * 1000.0);
    if (now_ps % 1000 != 0) #(real'(1000 - now_ps % 1000) / 1000.0);
  endtask

  task automatic tick(input logic tms_value);
    align_to_ns();
    tms = tms_value;
    #(tck_half_ns);
    tck = 1'b1;
    #(tck_half_ns);
    tck = 1'b0;
    planned_next = random_decoded();
    pulse_plan = 1'b0;
    // Let every falling-edge process and update settle before the caller looks at the state.
    #(SETTLE_NS);
  endtask

  // A tick whose high phase is cut by TRST*: the falling edge then finds Test-Logic-Reset.
  task automatic tick_trst_in_high(input logic tms_value);
    align_to_ns();
    tms = tms_value;
    #(tck_half_ns);
    tck = 1'b1;
    #(tck_half_ns / 2);
    trst_n = 1'b0;
    tms = 1'b1;
    #(tck_half_ns - tck_half_ns / 2);
    tck = 1'b0;
    #1;
    trst_n = 1'b1;
    planned_next = random_decoded();
    pulse_plan = 1'b0;
    #(SETTLE_NS);
  endtask

  // From Run-Test/Idle, Test-Logic-Reset or Update-IR into Run-Test/Idle.
  task automatic to_idle();
    if (tap_state != TAP_RUN_TEST_IDLE) tick(1'b0);
    if (tap_state != TAP_RUN_TEST_IDLE) fail($sformatf("TAP model in %s", tap_state.name()));
  endtask

  // IR scan ending in Update-IR with the given instruction; the TAP stays in Update-IR (the
  // Update-IR falling edge is the last edge of this task).
  task automatic ir_load(input instr_e instr);
    if (tap_state == TAP_TEST_LOGIC_RESET) tick(1'b0);
    tick(1'b1);  // Select-DR-Scan
    tick(1'b1);  // Select-IR-Scan
    tick(1'b0);  // Capture-IR
    tick(1'b0);  // Shift-IR
    repeat ($urandom_range(0, IR_SHIFT_MAX)) tick(1'b0);
    tick(1'b1);  // Exit1-IR
    planned_next = decoded(instr);
    tick(1'b1);  // Update-IR
    if (tap_state != TAP_UPDATE_IR) fail($sformatf("IR scan ended in %s", tap_state.name()));
  endtask

  // IC_RESET without reloading it over itself (that case has its own test).
  task automatic ic_reset_by_ir();
    if (cur_instr.instr == INSTR_IC_RESET) ir_load(random_other_instr());
    ir_load(INSTR_IC_RESET);
  endtask

  // Engine in Run-Test/Idle with INIT_RUN current; each tick pulses with the given probability.
  task automatic engine_ticks(input int unsigned ticks, input int unsigned pulse_percent);
    if (cur_instr.instr != INSTR_INIT_RUN) ir_load(INSTR_INIT_RUN);
    to_idle();
    repeat (ticks) begin
      pulse_plan = ($urandom_range(0, 99) < pulse_percent);
      tick(1'b0);
    end
  endtask

  task automatic idle_ticks(input int unsigned ticks);
    to_idle();
    repeat (ticks) tick(1'b0);
  endtask

  // TCK stopped low for a while; sys_clk runs on.
  task automatic stop_tck(input int unsigned sys_cycles);
    repeat (sys_cycles) @(posedge sys_clk);
    #1;
  endtask

  // Clock ratio: 0 sys_clk faster than TCK, 1 equal, 2 slower; each with a random phase step.
  int unsigned ratio_counts[3] = '{0, 0, 0};
  task automatic set_ratio(input int unsigned kind);
    tck_half_ns = $urandom_range(8, 30);
    case (kind)
      0: sys_half_ns = $urandom_range(3, tck_half_ns - 1);
      1: sys_half_ns = tck_half_ns;
      default: sys_half_ns = $urandom_range(tck_half_ns + 1, 4 * tck_half_ns);
    endcase
    sys_stretch_ns = $urandom_range(0, 2 * sys_half_ns);
    ratio_counts[kind]++;
  endtask

  task automatic random_ratio();
    set_ratio($urandom_range(0, 2));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Reference model. Every request is placed in a send slot: the TCK falling edge at which its
  // toggle flips is bounded by [lo, hi]; requests that wait together share a slot. The detection
  // edge D of a slot lies in [edges(lo) + 3, edges(hi) + 3], and ic_reset_n must then be low
  // after every edge D .. D + RST_CYCLES - 1; it may be low only inside some slot's possible
  // window and may fall only at a possible detection edge.
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    realtime         first_ns;
    longint unsigned first_rise;
    int unsigned     requests;
    bit              clean;
    bit              lo_known;
    bit              lo_from_prev;
    realtime         lo_ns;
    longint unsigned lo_edges;
    int              lo_sys_left;
    int              lo_falls_left;
    bit              ack_lo_done;
    bit              hi_known;
    bit              hi_from_prev;
    realtime         hi_ns;
    longint unsigned hi_edges;
    int              hi_sys_left;
    int              hi_falls_left;
    bit              ack_hi_done;
    longint unsigned ack_hi_rise;
    bit              started;
    bit              satisfied;
  } slot_t;

  slot_t           slots                 [MAX_SLOTS];
  int unsigned     slot_count = 0;
  int unsigned     first_active = 0;
  bit              in_run = 1'b0;
  longint unsigned run_start = 0;
  longint unsigned ignore_until_edge = 0;
  int unsigned     low_streak = 0;
  int unsigned     high_streak = 0;
  bit              model_on = 1'b0;

  int unsigned     request_count = 0;
  int unsigned     pulse_count = 0;
  int unsigned     merged_count = 0;
  int unsigned     extended_count = 0;
  int unsigned     aborted_count = 0;
  int unsigned     reload_count = 0;
  int unsigned     busy_checks = 0;
  int unsigned     latency_max = 0;
  int unsigned     latency_samples = 0;

  function automatic longint unsigned d_lo(input int unsigned slot);
    return slots[slot].lo_edges + DETECT_EDGES;
  endfunction

  function automatic longint unsigned d_hi(input int unsigned slot);
    return slots[slot].hi_edges + DETECT_EDGES;
  endfunction

  function automatic void set_lo(input int unsigned slot, input realtime at_ns);
    if (trace_on)
      $display("%0.3f ns trace: slot %0d lo at edge count %0d", $realtime, slot, sys_edges);
    slots[slot].lo_known = 1'b1;
    slots[slot].lo_ns = at_ns;
    slots[slot].lo_edges = sys_edges;
    slots[slot].lo_sys_left = ACK_LO_SYS_EDGES;
    slots[slot].lo_falls_left = ACK_LO_TCK_FALLS;
  endfunction

  function automatic void set_hi(input int unsigned slot, input realtime at_ns);
    if (trace_on)
      $display("%0.3f ns trace: slot %0d hi at edge count %0d", $realtime, slot, sys_edges);
    slots[slot].hi_known = 1'b1;
    slots[slot].hi_ns = at_ns;
    slots[slot].hi_edges = sys_edges;
    slots[slot].hi_sys_left = ACK_HI_SYS_EDGES;
    slots[slot].hi_falls_left = ACK_HI_TCK_FALLS;
  endfunction

  function automatic int unsigned new_slot();
    slot_t fresh;
    if (slot_count >= MAX_SLOTS) fail("bench slot table full");
    fresh = '{default: 0};
    fresh.first_ns = $realtime;
    fresh.first_rise = tck_rises;
    fresh.requests = 1;
    slots[slot_count] = fresh;
    slot_count++;
    if (trace_on) $display("%0.3f ns trace: new slot %0d", $realtime, slot_count - 1);
    return slot_count - 1;
  endfunction

  bit trace_on;
  initial trace_on = $test$plusargs("VC_TRACE");

  function automatic void model_request();
    int unsigned slot;
    int unsigned last;
    request_count++;
    if (tap_state == TAP_UPDATE_IR && cur_instr.instr == INSTR_IC_RESET) reload_count++;
    if (trace_on)
      $display(
          "%0.3f ns trace: request (%s, engine %b), %0d sys_clk edges so far",
          $realtime,
          tap_state.name(),
          pulse_req_q,
          sys_edges
      );
    if (slot_count == first_active || slots[slot_count-1].ack_hi_done) begin
      slot = new_slot();
      slots[slot].clean = 1'b1;
      set_lo(slot, $realtime);
      set_hi(slot, $realtime);
      return;
    end
    last = slot_count - 1;
    if (!slots[last].lo_known) begin
      // The last slot has not been sent yet: this request waits with it.
      slots[last].requests++;
      merged_count++;
      return;
    end
    slot = new_slot();
    slots[slot].hi_from_prev = 1'b1;
    if (slots[last].hi_known && slots[last].hi_ns < $realtime && !slots[last].ack_lo_done)
      slots[slot].lo_from_prev = 1'b1;  // certainly in flight: kept pending
    else set_lo(slot, $realtime);
  endfunction

  function automatic void model_sys_edge();
    for (int unsigned slot = first_active; slot < slot_count; slot++) begin
      if (slots[slot].lo_known && slots[slot].lo_sys_left > 0) slots[slot].lo_sys_left--;
      if (slots[slot].hi_known && slots[slot].hi_sys_left > 0) slots[slot].hi_sys_left--;
    end
  endfunction

  function automatic void model_tck_fall();
    for (int unsigned slot = first_active; slot < slot_count; slot++) begin
      if (slots[slot].lo_known && !slots[slot].ack_lo_done && slots[slot].lo_sys_left == 0) begin
        slots[slot].lo_falls_left--;
        if (slots[slot].lo_falls_left == 0) begin
          slots[slot].ack_lo_done = 1'b1;
          if (slot + 1 < slot_count && slots[slot+1].lo_from_prev && !slots[slot+1].lo_known)
            set_lo(slot + 1, $realtime);
        end
      end
      if (slots[slot].hi_known && !slots[slot].ack_hi_done && slots[slot].hi_sys_left == 0) begin
        slots[slot].hi_falls_left--;
        if (slots[slot].hi_falls_left == 0) begin
          slots[slot].ack_hi_done = 1'b1;
          slots[slot].ack_hi_rise = tck_rises;
          if (slot + 1 < slot_count && slots[slot+1].hi_from_prev && !slots[slot+1].hi_known)
            set_hi(slot + 1, $realtime);
        end
      end
    end
  endfunction

  function automatic bit window_open(input int unsigned slot, input longint unsigned edge_index,
                                     input longint unsigned tail);
    if (!slots[slot].lo_known || edge_index < d_lo(slot)) return 1'b0;
    return !slots[slot].hi_known || edge_index <= d_hi(slot) + tail;
  endfunction

  function automatic void prune();
    while (first_active + 1 < slot_count && slots[first_active].satisfied &&
           slots[first_active].ack_lo_done && slots[first_active].ack_hi_done)
    first_active++;
  endfunction

  // The value of ic_reset_n after sys_clk edge number edge_index.
  function automatic void model_sample(input longint unsigned edge_index, input logic level);
    bit justified;
    bit may_fall;
    if (level !== 1'b0 && level !== 1'b1)
      fail($sformatf("ic_reset_n is %b after sys_clk edge %0d", level, edge_index));
    if (!model_on || edge_index < ignore_until_edge) begin
      in_run = 1'b0;
      return;
    end
    if (level == 1'b0) begin
      justified = 1'b0;
      may_fall  = 1'b0;
      for (int unsigned slot = first_active; slot < slot_count; slot++) begin
        if (window_open(slot, edge_index, RST_CYCLES - 1)) justified = 1'b1;
        if (window_open(slot, edge_index, 0)) may_fall = 1'b1;
        if (slots[slot].lo_known && edge_index >= d_lo(slot)) slots[slot].started = 1'b1;
      end
      if (!justified)
        fail($sformatf(
             "ic_reset_n low after sys_clk edge %0d, outside every request's pulse", edge_index));
      if (!in_run) begin
        if (!may_fall)
          fail($sformatf(
               "ic_reset_n fell at sys_clk edge %0d, not a possible detection edge", edge_index));
        in_run = 1'b1;
        run_start = edge_index;
        pulse_count++;
        for (int unsigned slot = first_active; slot < slot_count; slot++) begin
          if (slots[slot].clean && !slots[slot].satisfied && window_open(slot, edge_index, 0)) begin
            if (edge_index - slots[slot].lo_edges > latency_max)
              latency_max = int'(edge_index - slots[slot].lo_edges);
            latency_samples++;
          end
        end
      end
      return;
    end
    if (in_run) begin
      // Run of low values after edges run_start .. edge_index - 1 has ended.
      for (int unsigned slot = first_active; slot < slot_count; slot++) begin
        longint unsigned first_d;
        longint signed   last_d;
        if (slots[slot].satisfied || !slots[slot].lo_known) continue;
        first_d = (d_lo(slot) > run_start) ? d_lo(slot) : run_start;
        last_d  = longint'(edge_index) - longint'(RST_CYCLES);
        if (slots[slot].hi_known && longint'(d_hi(slot)) < last_d) last_d = longint'(d_hi(slot));
        if (longint'(first_d) <= last_d) begin
          slots[slot].satisfied = 1'b1;
          if (d_lo(slot) > run_start) extended_count++;
        end else if (slots[slot].hi_known && d_hi(slot) < edge_index) begin
          fail($sformatf(
               "pulse of sys_clk edges %0d..%0d too short for a request detected at %0d..%0d",
               run_start,
               edge_index - 1,
               d_lo(
                   slot
               ),
               d_hi(
                   slot
               )
               ));
        end else begin
          slots[slot].started = 1'b0;
        end
      end
      in_run = 1'b0;
    end
    for (int unsigned slot = first_active; slot < slot_count; slot++) begin
      if (!slots[slot].satisfied && slots[slot].hi_known && d_hi(slot) <= edge_index)
        fail($sformatf(
             "no IC_RESET pulse for a request: detection due by sys_clk edge %0d (%0d requests)",
             d_hi(
                 slot
             ),
             slots[slot].requests
             ));
    end
    prune();
  endfunction

  always @(posedge sys_clk) begin
    if (trace_on)
      $display("%0.3f ns trace: after edge %0d ic_reset_n=%b", $realtime, sys_edges, ic_reset_n);
    model_sample(sys_edges, ic_reset_n);
    sys_edges++;
    model_sys_edge();
  end

  always @(negedge tck) begin
    if (trace_on) $display("%0.3f ns trace: TCK fall in %s", $realtime, tap_state.name());
    model_tck_fall();
    if (model_on && ((tap_state == TAP_UPDATE_IR && next_instr.instr == INSTR_IC_RESET) ||
                     pulse_req_q === 1'b1))
      model_request();
  end

  // busy at every TCK rising edge (the value the engine's status capture would see).
  function automatic bit all_served();
    for (int unsigned slot = first_active; slot < slot_count; slot++)
    if (!slots[slot].satisfied) return 1'b0;
    return 1'b1;
  endfunction

  always @(posedge tck) begin
    bit must_busy;
    bit must_idle;
    tck_rises++;
    if (ic_reset_n === 1'b0) begin
      low_streak++;
      high_streak = 0;
    end else begin
      high_streak++;
      low_streak = 0;
    end
    if (model_on && por_n === 1'b1) begin
      if (rst_req.busy !== 1'b0 && rst_req.busy !== 1'b1)
        fail($sformatf("rst_req.busy is %b", rst_req.busy));
      must_busy = low_streak > BUSY_SETTLE_RISES;
      for (int unsigned slot = first_active; slot < slot_count; slot++)
      if (!slots[slot].satisfied && !slots[slot].started &&
            tck_rises >= slots[slot].first_rise + BUSY_FIRST_RISE)
        must_busy = 1'b1;
      must_idle = all_served() && high_streak > BUSY_SETTLE_RISES &&
          (slot_count == first_active || (slots[slot_count-1].ack_hi_done &&
           tck_rises > slots[slot_count-1].ack_hi_rise + BUSY_SETTLE_RISES));
      if (must_busy && rst_req.busy !== 1'b1)
        fail("rst_busy is 0 while a request is crossing or a pulse is running");
      if (must_idle && rst_req.busy !== 1'b0)
        fail("rst_busy is 1 with no request in flight and no pulse running");
      if (must_busy || must_idle) busy_checks++;
    end
  end

  // POR: every request and pulse is gone; ic_reset_n is 1 after two sys_clk edges.
  always @(negedge por_n) begin
    first_active = slot_count;
    in_run = 1'b0;
    ignore_until_edge = sys_edges + POR_SETTLE_EDGES;
  end


  // ---------------------------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------------------------
  task automatic power_on();
    tck = 1'b0;
    tms = 1'b1;
    trst_n = 1'b1;
    por_n = 1'b1;
    planned_next = DECODED_IDCODE;
    pulse_plan = 1'b0;
    #3;
    trst_n = 1'b0;
    por_n  = 1'b0;
    #0.5;
    check_busy_clear("at power-on POR");
    repeat (4) @(posedge sys_clk);
    #1;
    check_busy_clear("in power-on POR");
    trst_n = 1'b1;
    por_n  = 1'b1;
    wait_sys_reset_released();
    model_on = 1'b1;
  endtask

  // POR resets the acknowledge and pulse-running synchronizers into TCK to the sys side's reset
  // values, so busy is 0 from POR on with TCK stopped, before any TCK edge.
  int unsigned por_busy_checks = 0;
  function automatic void check_busy_clear(input string where);
    if (rst_req.busy !== 1'b0)
      fail($sformatf("rst_busy is %b %s, TCK stopped", rst_req.busy, where));
    por_busy_checks++;
  endfunction

  task automatic wait_sys_reset_released();
    while (sys_rst_n !== 1'b1) begin
      @(posedge sys_clk);
      #0.5;
      check_busy_clear("during the sys_clk reset after POR");
    end
    repeat (2) begin
      @(posedge sys_clk);
      #0.5;
      check_busy_clear("after POR");
    end
    #0.5;
  endtask

  // Ticks in Run-Test/Idle until every request is served and busy is low.
  task automatic drain();
    int unsigned ticks = 0;
    int unsigned limit;
    limit = 64 + 4 * (RST_CYCLES + 8) * (sys_half_ns / tck_half_ns + 1);
    to_idle();
    while (!(all_served() && ic_reset_n === 1'b1 && rst_req.busy === 1'b0 &&
             high_streak > BUSY_SETTLE_RISES + 1)) begin
      tick(1'b0);
      ticks++;
      if (ticks > limit)
        fail($sformatf(
             "not idle %0d TCK after the last request (busy %b, ic_reset_n %b)",
             limit,
             rst_req.busy,
             ic_reset_n
             ));
    end
    if (trace_on)
      $display(
          "%0.3f ns trace: drained after %0d ticks, slots %0d..%0d",
          $realtime,
          ticks,
          first_active,
          slot_count
      );
  endtask

  task automatic por_pulse(input int unsigned low_ns);
    #1;
    por_n = 1'b0;
    #0.5;
    check_busy_clear("at POR");
    #(real'(low_ns) - 0.5);
    por_n = 1'b1;
    wait_sys_reset_released();
  endtask

  task automatic begin_test(input string name, input longint unsigned limit);
    test_name = name;
    watchdog_limit = limit;
    watchdog_count = 0;
    watchdog_armed = 1'b1;
    power_on();
  endtask

  task automatic end_test(input int unsigned min_requests);
    drain();
    if (request_count < min_requests || (min_requests > 0 && pulse_count == 0))
      fail($sformatf(
           "only %0d requests and %0d pulses, the test needs %0d requests",
           request_count,
           pulse_count,
           min_requests
           ));
    $display("MEASURE %s.%s ic_reset_latency max_sys_edges=%0d limit=%0d clean_requests=%0d",
             TB_NAME, test_name, latency_max, LATENCY_LIMIT, latency_samples);
    $write("%s.%s: %0d requests, %0d pulses, %0d merged, %0d extended, %0d aborted, ", TB_NAME,
           test_name, request_count, pulse_count, merged_count, extended_count, aborted_count);
    $display("%0d busy checks (%0d after POR), ratios fast/equal/slow %0d/%0d/%0d", busy_checks,
             por_busy_checks, ratio_counts[0], ratio_counts[1], ratio_counts[2]);
    if (latency_max > LATENCY_LIMIT)
      fail($sformatf("latency %0d sys_clk edges over %0d", latency_max, LATENCY_LIMIT));
    watchdog_armed = 1'b0;
    $display("PASS %s.%s", TB_NAME, test_name);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned SINGLE_REQUESTS = 90;

  // Isolated requests from both sources, each after the previous one is over: exact fall edge
  // and exact width at every ratio.
  task automatic t_single();
    begin_test("single", 4_000_000);
    for (int unsigned index = 0; index < SINGLE_REQUESTS; index++) begin
      set_ratio(index % 3);
      idle_ticks($urandom_range(1, 5));
      if ($urandom_range(0, 1)) begin
        ic_reset_by_ir();
      end else begin
        engine_ticks($urandom_range(0, 3), 0);
        pulse_plan = 1'b1;
        tick(1'b0);
      end
      if ($urandom_range(0, 3) == 0) stop_tck(RST_CYCLES + 8);
      drain();
    end
    end_test(SINGLE_REQUESTS);
  endtask

  // Requests while one crosses or a pulse runs, from both sources, dense and sparse.
  task automatic t_merge();
    begin_test("merge", 8_000_000);
    for (int unsigned burst = 0; burst < 60; burst++) begin
      random_ratio();
      repeat ($urandom_range(
          2, 8
      )) begin
        case ($urandom_range(
            0, 4
        ))
          0, 1: ic_reset_by_ir();
          2: engine_ticks($urandom_range(1, 12), $urandom_range(20, 100));
          3: idle_ticks($urandom_range(0, 2 * RST_CYCLES));
          default: ir_load(random_other_instr());
        endcase
        if ($urandom_range(0, 7) == 0) sys_stretch_ns = $urandom_range(1, 2 * sys_half_ns);
      end
      if (burst % 4 == 0) drain();
    end
    end_test(60);
  endtask

  // IC_RESET loaded while IC_RESET is current: every such Update-IR is a request.
  task automatic t_reload();
    begin_test("reload", 4_000_000);
    for (int unsigned index = 0; index < 30; index++) begin
      set_ratio(index % 3);
      if (cur_instr.instr != INSTR_IC_RESET) ir_load(INSTR_IC_RESET);
      if ($urandom_range(0, 1)) drain();
      ir_load(INSTR_IC_RESET);
      if ($urandom_range(0, 1)) idle_ticks($urandom_range(0, RST_CYCLES));
    end
    if (reload_count < 30) fail($sformatf("only %0d reloads of IC_RESET", reload_count));
    end_test(30);
  endtask

  // Update-IR of every other instruction, garbage decodes in other states, Test-Logic-Reset and
  // TRST*: no pulse at all.
  task automatic t_no_request();
    begin_test("no_request", 4_000_000);
    for (int unsigned index = 0; index < 200; index++) begin
      if (index % 20 == 0) random_ratio();
      case ($urandom_range(
          0, 3
      ))
        0: ir_load(random_other_instr());
        1: idle_ticks($urandom_range(0, 6));
        2: begin
          repeat (5) tick(1'b1);
          tick(1'b0);
        end
        default: begin
          trst_n = 1'b0;
          #($urandom_range(1, 50));
          trst_n = 1'b1;
          #1;
        end
      endcase
    end
    drain();
    if (request_count != 0) fail("the no-request stimulus produced requests");
    end_test(0);
  endtask

  // TRST* right after a request, while it crosses, during a pulse, in the Update-IR high phase
  // and during an engine pulse request: it never cancels a request and never makes one.
  task automatic t_trst();
    begin_test("trst", 8_000_000);
    for (int unsigned index = 0; index < 80; index++) begin
      random_ratio();
      case ($urandom_range(
          0, 3
      ))
        0: begin
          ic_reset_by_ir();
          if ($urandom_range(0, 1)) repeat ($urandom_range(1, RST_CYCLES + 6)) @(posedge sys_clk);
          #1;
          trst_n = 1'b0;
          #($urandom_range(1, 4 * tck_half_ns));
          trst_n = 1'b1;
          #1;
        end
        1: begin
          engine_ticks($urandom_range(0, 4), 60);
          trst_n = 1'b0;
          #($urandom_range(1, 4 * tck_half_ns));
          trst_n = 1'b1;
          #1;
        end
        2: begin
          // Exit1-IR with IC_RESET in the shift stage, TRST* before the Update-IR fall.
          if (tap_state == TAP_TEST_LOGIC_RESET) tick(1'b0);
          tick(1'b1);
          tick(1'b1);
          tick(1'b0);
          tick(1'b0);
          tick(1'b1);
          planned_next = decoded(INSTR_IC_RESET);
          tick_trst_in_high(1'b1);
          aborted_count++;
        end
        default: begin
          engine_ticks($urandom_range(0, 2), 0);
          pulse_plan = 1'b1;
          tick_trst_in_high(1'b0);
          aborted_count++;
        end
      endcase
      if ($urandom_range(0, 2) == 0) drain();
    end
    end_test(20);
  endtask

  // POR while a request crosses or a pulse runs: the pulse ends, nothing is left pending, and
  // the generator works again afterwards.
  task automatic t_por();
    begin_test("por", 8_000_000);
    for (int unsigned index = 0; index < 40; index++) begin
      random_ratio();
      if ($urandom_range(0, 1)) ic_reset_by_ir();
      else engine_ticks($urandom_range(1, 6), 70);
      repeat ($urandom_range(0, RST_CYCLES + 4)) @(posedge sys_clk);
      por_pulse($urandom_range(1, 6 * sys_half_ns));
      if (ic_reset_n !== 1'b1) fail("ic_reset_n low after POR");
      drain();
      ic_reset_by_ir();
      drain();
    end
    end_test(40);
  endtask

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "single";
    case (test)
      "single": t_single();
      "merge": t_merge();
      "reload": t_reload();
      "no_request": t_no_request();
      "trst": t_trst();
      "por": t_por();
      default: begin
        test_name = test;
        fail($sformatf("unknown test %s", test));
      end
    endcase
    $finish;
  end

endmodule

`timescale 1ns / 1ps
// Unit environment of vc_rail_seq: the block at a chosen parameter set, the N-rail board, the
// APB master, and the reference model stepped at every rising sys_clk edge with the same inputs;
// outputs, state and every setup-phase PRDATA / PSLVERR are compared with the model cycle by cycle.
module tb_rs_env #(
    parameter string       BENCH             = "tb_rs_unit",
    parameter int unsigned N_RAILS           = 6,
    parameter int unsigned N_CONV            = 2,
    parameter int unsigned LOG_DEPTH         = 8,
    parameter int unsigned AUTO_START        = 0,
    parameter int unsigned DELAY_RESET       = 20,
    parameter int unsigned TIMEOUT_RESET     = 60,
    parameter int unsigned FILTER_RESET      = 2,
    parameter int unsigned MUTE_LEAD_RESET   = 10,
    parameter int unsigned MUTE_SETTLE_RESET = 30,
    parameter int unsigned CONV_DELAY_RESET  = 15
);
  import vc_rs_ref_pkg::*;

  localparam realtime PERIOD = 10.0;
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_STATUS = 12'h008;
  localparam logic [11:0] A_LOGSTAT = 12'h00C;
  localparam logic [11:0] A_IRQ_EN = 12'h010;
  localparam logic [11:0] A_IRQ_ST = 12'h014;
  localparam logic [11:0] A_MUTE_LEAD = 12'h018;
  localparam logic [11:0] A_MUTE_SETTLE = 12'h01C;
  localparam logic [11:0] A_CONV_DELAY = 12'h020;
  localparam logic [31:0] C_START = 32'h11;
  localparam logic [31:0] C_POWER_DOWN = 32'h12;
  localparam logic [31:0] C_CLEAR = 32'h14;

  // ---- stimulus -------------------------------------------------------------------------------
  logic clk = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  logic               por_n = 1'b0;
  logic               warm_rst_n = 1'b1;
  logic               sys_persist = 1'b0;
  logic               sys_test_mode = 1'b0;
  logic               hard_fault = 1'b0;
  logic [N_RAILS-1:0] rail_req = '1;
  logic [N_RAILS-1:0] rail_en;
  logic [N_RAILS-1:0] rail_pgood;
  logic               amp_mute;
  logic [ N_CONV-1:0] conv_rst_n;
  logic               irq;
  logic [N_RAILS-1:0] conv_map_board       [N_CONV];

  vc_rs_apb_bfm apb (.clk(clk));

  vc_rail_seq #(
      .N_RAILS          (N_RAILS),
      .N_CONV           (N_CONV),
      .LOG_DEPTH        (LOG_DEPTH),
      .AUTO_START       (AUTO_START),
      .DELAY_RESET      (DELAY_RESET),
      .TIMEOUT_RESET    (TIMEOUT_RESET),
      .FILTER_RESET     (FILTER_RESET),
      .MUTE_LEAD_RESET  (MUTE_LEAD_RESET),
      .MUTE_SETTLE_RESET(MUTE_SETTLE_RESET),
      .CONV_DELAY_RESET (CONV_DELAY_RESET)
  ) u_dut (
      .sys_clk      (clk),
      .por_n        (por_n),
      .warm_rst_n   (warm_rst_n),
      .sys_persist  (sys_persist),
      .sys_test_mode(sys_test_mode),
      .rail_req     (rail_req),
      .rail_en      (rail_en),
      .rail_pgood   (rail_pgood),
      .hard_fault   (hard_fault),
      .amp_mute     (amp_mute),
      .conv_rst_n   (conv_rst_n),
      .psel         (apb.psel),
      .penable      (apb.penable),
      .pwrite       (apb.pwrite),
      .paddr        (apb.paddr),
      .pwdata       (apb.pwdata),
      .prdata       (apb.prdata),
      .pready       (apb.pready),
      .pslverr      (apb.pslverr),
      .irq          (irq)
  );

  vc_rs_board #(
      .N_RAILS(N_RAILS),
      .N_CONV (N_CONV)
  ) board (
      .clk       (clk),
      .rail_en   (rail_en),
      .amp_mute  (amp_mute),
      .conv_rst_n(conv_rst_n),
      .requested (rail_req),
      .conv_map  (conv_map_board),
      .rail_pgood(rail_pgood)
  );

  // ---- reference model and cycle compare --------------------------------------------------------
  vc_rs_ref              model;
  string                 test_name;
  longint unsigned       edges = 0;
  longint unsigned       compares = 0;
  longint unsigned       read_compares = 0;
  longint unsigned       watchdog_edges = 200_000;
  int unsigned           mismatches = 0;
  bit                    compare_on = 1'b0;
  // +TRACE prints every state and enable change of the model, and each RAIL_SLOT write in a walk
  // that moves a rail still to walk.
  bit                    trace = $test$plusargs("TRACE");
  int unsigned           trace_state = 99;
  bit              [7:0] trace_en = '0;

  initial begin
    model = new(
        N_RAILS,
        N_CONV,
        LOG_DEPTH,
        AUTO_START[0],
        DELAY_RESET,
        TIMEOUT_RESET,
        FILTER_RESET,
        MUTE_LEAD_RESET,
        MUTE_SETTLE_RESET,
        CONV_DELAY_RESET
    );
    for (int c = 0; c < N_CONV; c++) conv_map_board[c] = '1;
  end

  function automatic void fail(input string reason);
    $display("FAIL %s.%s: %s (cycle %0d)", BENCH, test_name, reason, edges);
    $fatal(1);
  endfunction

  function automatic void mismatch(input string what, input longint unsigned dut_value,
                                   input longint unsigned model_value);
    mismatches++;
    $display("FAIL %s.%s: cycle %0d %s: block %0h, model %0h (model state %0d phase %0d)", BENCH,
             test_name, edges, what, dut_value, model_value, model.f.state, model.f.phase);
    if (mismatches >= 5) $fatal(1);
  endfunction

  always @(posedge clk) begin
    rs_in_t in;
    bit setup_edge;
    bit slot_write;
    int unsigned slot_rail;
    bit [2:0] slot_before;
    bit [7:0] todo_before;
    in = '0;
    in.por_n = por_n;
    in.warm_rst_n = warm_rst_n;
    in.sys_persist = sys_persist;
    in.sys_test_mode = sys_test_mode;
    in.rail_req = 8'(rail_req);
    in.rail_pgood = 8'(rail_pgood);
    in.hard_fault = hard_fault;
    in.psel = apb.psel;
    in.penable = apb.penable;
    in.pwrite = apb.pwrite;
    in.paddr = apb.paddr;
    in.pwdata = apb.pwdata;
    setup_edge = apb.psel && !apb.penable;
    // A RAIL_SLOT write that lands at this edge (access phase, no PSLVERR), for the counts below.
    slot_write = in.psel && in.penable && in.pwrite && !model.f.pslverr &&
        model.decode(in.paddr, slot_rail) == vc_rs_ref::REG_SLOT;
    slot_before = slot_write ? model.f.rail_slot[slot_rail] : 3'd0;
    todo_before = model.f.todo;
    model.step(in);
    edges++;
    if (slot_write && compare_on) begin
      count_slot_write(slot_rail, slot_before, in.pwdata[2:0], todo_before);
    end
    if (trace && (model.f.state != trace_state || model.f.rail_en != trace_en)) begin
      $display("TRACE %0d state %0d phase %0d single %0b en %0h held %0b hf %0b req %0h pend %0d",
               edges, model.f.state, model.f.phase, model.f.single, model.f.rail_en, model.f.held,
               model.f.hf_through, model.f.req, model.f.pend_cmd);
      trace_state = model.f.state;
      trace_en = model.f.rail_en;
    end
    if (compare_on) count_coverage();
    if (edges > watchdog_edges) fail($sformatf("watchdog: %0d cycles", watchdog_edges));
    #1;
    if (compare_on) begin
      compares++;
      if (8'(rail_en) != model.out_rail_en()) mismatch("rail_en", rail_en, model.out_rail_en());
      if (amp_mute != model.out_amp_mute()) mismatch("amp_mute", amp_mute, model.out_amp_mute());
      if (4'(conv_rst_n) != model.out_conv_rst_n()) begin
        mismatch("conv_rst_n", conv_rst_n, model.out_conv_rst_n());
      end
      if (irq != model.out_irq()) mismatch("irq", irq, model.out_irq());
      if (32'(u_dut.u_stat_if.state) != model.f.state) begin
        mismatch("state", u_dut.u_stat_if.state, model.f.state);
      end
      if (setup_edge) begin
        read_compares++;
        if (apb.prdata != model.out_prdata()) begin
          mismatch($sformatf("prdata of 0x%03h", in.paddr), apb.prdata, model.out_prdata());
        end
        if (apb.pslverr != model.out_pslverr()) begin
          mismatch($sformatf("pslverr of 0x%03h", in.paddr), 64'(apb.pslverr),
                   64'(model.out_pslverr()));
        end
      end
    end
  end

  // ---- what the run exercised, from the model ------------------------------------------------
  longint unsigned state_edges[6];
  longint unsigned events_by_cause[4];
  longint unsigned acted_events = 0;
  longint unsigned held_events = 0;
  longint unsigned lost_events = 0;
  longint unsigned held_edges = 0;
  longint unsigned hf_through_edges = 0;
  longint unsigned warm_pending_edges = 0;
  longint unsigned single_change_edges = 0;
  initial begin
    foreach (state_edges[i]) state_edges[i] = 0;
    foreach (events_by_cause[i]) events_by_cause[i] = 0;
  end

  // RAIL_SLOT writes that the sequencer reads during a walk: the state after the write edge is
  // UP or a shutdown. Of those, the ones that move a rail still to walk, and of these the ones
  // that move it past the slot being walked (below it in UP, above it in a shutdown's walk);
  // apart, the writes of a rail still to walk at the edge a slot's delay begins, which that
  // slot does not read (a register written at edge e is read from edge e + 1 on).
  longint unsigned walk_slot_writes = 0;
  longint unsigned walk_slot_moves = 0;
  longint unsigned walk_slot_below_up = 0;
  longint unsigned walk_slot_above_down = 0;
  longint unsigned walk_slot_at_begin = 0;

  function automatic void count_slot_write(input int unsigned rail, input bit [2:0] old_slot,
                                           input bit [2:0] new_slot, input bit [7:0] todo_before);
    bit walking = model.f.state inside {ST_UP, ST_DOWN, ST_FAULT_DOWN};
    bit moved = model.f.todo[rail] && old_slot != new_slot;
    // The rails still to walk shrink only at the edge a slot's delay begins.
    bit slot_begins = model.f.todo != todo_before && model.f.phase inside {PH_DELAY, PH_DROP};
    bit at_begin = slot_begins && todo_before[rail] && old_slot != new_slot;
    // In a shutdown's mute lead no slot of that shutdown is walked yet.
    bit slot_walked = model.f.state == ST_UP || model.f.phase != PH_LEAD;
    bit below = moved && model.f.state == ST_UP && int'(new_slot) < model.f.slot_ptr;
    bit above = moved && model.f.state != ST_UP && slot_walked && int'(new_slot) > model.f.slot_ptr;
    string note = "";
    if (!walking) return;
    walk_slot_writes++;
    if (moved) walk_slot_moves++;
    if (below) walk_slot_below_up++;
    if (above) walk_slot_above_down++;
    if (at_begin) walk_slot_at_begin++;
    if (below) note = {note, " (below the slot being walked)"};
    if (above) note = {note, " (above the slot being walked)"};
    if (at_begin) note = {note, " (at the edge a slot's delay begins)"};
    if (trace && (moved || at_begin)) begin
      $display("TRACE %0d RAIL_SLOT[%0d] %0d -> %0d in state %0d phase %0d at slot %0d%s", edges,
               rail, old_slot, new_slot, model.f.state, model.f.phase, model.f.slot_ptr, note);
    end
  endfunction

  function automatic void count_coverage();
    if (model.f.state < 6) state_edges[model.f.state]++;
    if (model.f.ev_valid) begin
      events_by_cause[model.f.ev_cause&3]++;
      if (model.f.ev_acted) acted_events++;
      if (model.f.ev_held) held_events++;
      if (model.f.ev_lost) lost_events++;
    end
    if (model.f.held) held_edges++;
    if (model.f.hf_through && model.f.held) hf_through_edges++;
    if (model.f.warm_pending) warm_pending_edges++;
    if (model.f.single) single_change_edges++;
  endfunction

  function automatic void print_coverage();
    $display("INFO %s.%s: edges in OFF %0d UP %0d ON %0d DOWN %0d FAULT_DOWN %0d FAULT %0d", BENCH,
             test_name, state_edges[0], state_edges[1], state_edges[2], state_edges[3],
             state_edges[4], state_edges[5]);
    $display("INFO %s.%s: events TIMEOUT %0d PG_LOSS %0d HARD_FAULT %0d, acted %0d held %0d",
             BENCH, test_name, events_by_cause[1], events_by_cause[2], events_by_cause[3],
             acted_events, held_events);
    $display(
        "INFO %s.%s: lost %0d, held edges %0d, hard-fault shutdown in hold %0d, %s %0d, %s %0d",
        BENCH, test_name, lost_events, held_edges, hf_through_edges, "warm pending",
        warm_pending_edges, "single-rail change", single_change_edges);
  endfunction

  // ---- tasks -------------------------------------------------------------------------------------
  task automatic cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic por();
    @(negedge clk);
    por_n = 1'b0;
    cycles(4);
    // +NO_COMPARE leaves the bound checkers alone to judge (used to show that each can fire).
    compare_on = !$test$plusargs("NO_COMPARE");
    board.active = 1'b1;
    por_n = 1'b1;
    cycles(3);
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    logic error;
    apb.write(addr, data, error);
  endtask

  task automatic wr_expect(input logic [11:0] addr, input logic [31:0] data, input bit error);
    logic got;
    bit expected_error;
    logic [31:0] unused;
    model.predict(addr, 1'b1, data, expected_error, unused);
    apb.write(addr, data, got);
    if (got !== expected_error) fail($sformatf("write 0x%03h: PSLVERR %0b", addr, got));
    if (got !== error)
      fail($sformatf("write 0x%03h: PSLVERR %0b, test expects %0b", addr, got, error));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    logic error;
    apb.read(addr, data, error);
  endtask

  task automatic rail_reg(input int unsigned rail, input int unsigned which,
                          input logic [31:0] data);
    wr(12'h100 + 12'(16 * rail + 4 * which), data);
  endtask

  task automatic wait_until_state(input int unsigned state, input int unsigned limit);
    int unsigned waited = 0;
    while (model.f.state != state) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf(
             "state %0d not reached in %0d cycles (model state %0d phase %0d)",
             state,
             limit,
             model.f.state,
             model.f.phase
             ));
      end
    end
  endtask

  task automatic wait_until_phase(input int unsigned state, input int unsigned phase,
                                  input int unsigned limit);
    int unsigned waited = 0;
    while (model.f.state != state || model.f.phase != phase) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("state %0d phase %0d not reached in %0d cycles", state, phase, limit));
      end
    end
  endtask

  task automatic wait_slot(input int unsigned slot, input int unsigned phase,
                           input int unsigned limit);
    int unsigned waited = 0;
    while (model.f.state != ST_UP || model.f.slot_ptr != int'(slot) || model.f.phase != phase) begin
      @(negedge clk);
      waited++;
      if (waited > limit) fail($sformatf("UP slot %0d phase %0d not reached", slot, phase));
    end
  endtask

  // ON with the tail finished, then a few cycles so that the next stimulus is not part of the
  // mute release (the board would log it as a glitch or a pop).
  task automatic wait_on_done(input int unsigned limit);
    wait_until_phase(ST_ON, PH_DONE, limit);
    cycles(8);
  endtask

  task automatic power_up_and_settle();
    wr(A_CTRL, C_START);
    wait_on_done(5000);
  endtask

  task automatic clear_faults_to_off();
    wr(A_CTRL, C_CLEAR);
    wait_until_state(ST_OFF, 100);
  endtask

  task automatic pulse_hard_fault(input int unsigned width);
    @(negedge clk);
    hard_fault = 1'b1;
    cycles(width);
    hard_fault = 1'b0;
  endtask

  task automatic pulse_warm(input int unsigned width);
    @(negedge clk);
    warm_rst_n = 1'b0;
    cycles(width);
    warm_rst_n = 1'b1;
  endtask

  task automatic set_hold(input bit value);
    @(negedge clk);
    sys_persist = value;
  endtask

  task automatic reset_board();
    for (int r = 0; r < N_RAILS; r++) begin
      board.pg_delay[r]   = 3 + r;
      board.never_good[r] = 1'b0;
      board.lose_after[r] = 0;
    end
  endtask

  task automatic begin_test(input string name, input longint unsigned watchdog);
    test_name = name;
    watchdog_edges = watchdog;
    reset_board();
    por();
  endtask

  // Ends a test: every compare ran and agreed, and the board saw what the test allows.
  task automatic end_test(input bit board_clean);
    cycles(4);
    if (compares == 0) fail("no cycle was compared");
    if (mismatches != 0) fail($sformatf("%0d mismatches with the model", mismatches));
    if (apb.not_ready != 0) fail("PREADY low in an access phase");
    if (board.trips != 0) fail($sformatf("%0d trips", board.trips));
    if (board_clean && board.pops != 0) fail($sformatf("%0d pops", board.pops));
    if (board_clean && board.mute_glitches != 0) begin
      fail($sformatf("%0d mute glitches", board.mute_glitches));
    end
    if (board_clean && board.conv_bad_releases != 0) begin
      fail($sformatf("%0d converter releases before their rails", board.conv_bad_releases));
    end
    if (u_dut.u_vc_rs_apb_checker.violations != 0) fail("APB checker violations");
    if (u_dut.u_vc_rs_seq_checker.violations != 0) fail("sequencer checker violations");
    $display("INFO %s.%s: %0d cycles compared, %0d reads compared, %0d log entries", BENCH,
             test_name, compares, read_compares, model.f.log_count);
    $display("PASS %s.%s", BENCH, test_name);
    $finish;
  endtask
  localparam logic [11:0] A_CONV_MAP = 12'h040;
  localparam int unsigned R_SLOT = 0;
  localparam int unsigned R_DELAY = 1;
  localparam int unsigned R_TIMEOUT = 2;
  localparam int unsigned R_FILTER = 3;

  // Random register traffic: aligned and misaligned, mapped and unmapped, reads and writes,
  // LOCK set part way; every PSLVERR and PRDATA compared with the register model.
  task automatic t_apb_random();
    logic [31:0] data;
    logic [11:0] addr;
    bit write;
    begin_test("apb_random", 200_000);
    for (int i = 0; i < 1500; i++) begin
      int unsigned pick = $urandom_range(0, 9);
      case (pick)
        0, 1, 2: addr = 12'($urandom_range(0, 12'h024 / 4) * 4);
        3: addr = 12'h040 + 12'($urandom_range(0, 15) * 4);
        4: addr = 12'h080 + 12'($urandom_range(0, 31) * 4);
        5, 6: addr = 12'h100 + 12'($urandom_range(0, 31) * 4);
        7: addr = 12'($urandom_range(0, 12'hFFF));
        default: addr = 12'($urandom_range(0, 12'h1FF)) | 12'($urandom_range(1, 3));
      endcase
      write = 1'($urandom_range(0, 1));
      data  = $urandom();
      // CTRL writes carry no START or POWER_DOWN here: the state stays OFF.
      if (addr == A_CTRL) data[1:0] = 2'b00;
      if (addr == A_CTRL && model.f.lock == 1'b0 && i < 1000) data[3] = 1'b0;
      if (write) begin
        bit expected_error;
        logic [31:0] unused;
        model.predict(addr, 1'b1, data, expected_error, unused);
        wr_expect(addr, data, expected_error);
      end else begin
        rd(addr, data);
      end
      if (i == 1000) wr(A_CTRL, 32'h18);
    end
    if (apb.errors_seen == 0) fail("no PSLVERR case was hit");
    if (model.f.lock != 1'b1) fail("LOCK never set");
    end_test(1'b1);
  endtask

  // ---- random runs (any parameter set) ----------------------------------------------------------------------------
  // slot_moves: RAIL_SLOT is also written at any time, walks and holds included (random_slots).
  task automatic t_random(input bit slot_moves = 1'b0);
    int unsigned run_cycles = 40_000;
    int unsigned warm_quiet = 0;
    int unsigned hold_quiet = 0;
    logic [31:0] data;
    int unsigned seed_note;
    int unsigned seed = 0;
    // Seeds from 100 up are the long runs of tests_long.list.
    if ($value$plusargs("verilator+seed+%d", seed) && seed >= 100) run_cycles = 400_000;
    if ($value$plusargs("CYCLES=%d", run_cycles)) $display("INFO random: %0d cycles", run_cycles);
    begin_test(slot_moves ? "random_slots" : "random", 64'(run_cycles) * 3 + 100_000);
    // Configuration on this seed.
    for (int r = 0; r < N_RAILS; r++) begin
      rail_reg(r, R_SLOT, $urandom_range(0, 7));
      rail_reg(r, R_DELAY, $urandom_range(0, 30));
      rail_reg(r, R_TIMEOUT, $urandom_range(30, 120));
      rail_reg(r, R_FILTER, $urandom_range(0, 4));
      board.pg_delay[r] = $urandom_range(0, 50);
    end
    wr(A_MUTE_LEAD, $urandom_range(0, 20));
    wr(A_MUTE_SETTLE, $urandom_range(0, 40));
    wr(A_CONV_DELAY, $urandom_range(0, 20));
    for (int c = 0; c < N_CONV; c++) begin
      data = $urandom_range(0, (1 << N_RAILS) - 1);
      wr(A_CONV_MAP + 12'(4 * c), data);
      conv_map_board[c] = N_RAILS'(data);
    end
    wr(A_IRQ_EN, $urandom_range(0, 15));
    wr(A_CTRL, C_START);
    seed_note = 0;
    while (edges < 64'(run_cycles)) begin
      int unsigned action = $urandom_range(0, 99);
      cycles($urandom_range(1, 40));
      warm_quiet++;
      hold_quiet++;
      if (action < 30 && (model.f.state == ST_OFF || model.f.state == ST_FAULT)) begin
        if (model.f.state == ST_OFF) wr(A_CTRL, C_START);
        else wr(A_CTRL, C_CLEAR);
      end else if (action < 12) begin
        wr(A_CTRL, C_POWER_DOWN);
      end else if (action < 24) begin
        @(negedge clk);
        rail_req = N_RAILS'($urandom_range(0, (1 << N_RAILS) - 1));
      end else if (action < 32 && warm_quiet > 1) begin
        // The hold changes only away from a warm-reset change (see the known issues).
        @(negedge clk);
        sys_persist = !sys_persist;
        hold_quiet  = 0;
      end else if (action < 36 && hold_quiet > 1) begin
        pulse_warm($urandom_range(2, 8));
        cycles(4);
        warm_quiet = 0;
      end else if (action < 37) begin
        pulse_hard_fault($urandom_range(2, 5));
      end else if (action < 50) begin
        board.glitch($urandom_range(0, N_RAILS - 1), $urandom_range(0, 5), $urandom_range(1, 6));
      end else if (action < 52) begin
        board.lose_now($urandom_range(0, N_RAILS - 1));
      end else if (action < 56) begin
        int unsigned rail = $urandom_range(0, N_RAILS - 1);
        board.pg_delay[rail] = $urandom_range(0, 70);
      end else if (action < 60 && warm_quiet > 1) begin
        @(negedge clk);
        sys_test_mode = !sys_test_mode;
        hold_quiet = 0;
      end else if (action < 70) begin
        int unsigned rail = $urandom_range(0, N_RAILS - 1);
        int unsigned which = $urandom_range(1, 3);
        case (which)
          R_DELAY:   rail_reg(rail, which, $urandom_range(0, 30));
          R_TIMEOUT: rail_reg(rail, which, $urandom_range(20, 120));
          default:   rail_reg(rail, which, $urandom_range(0, 4));
        endcase
      end else if (action < 74) begin
        case ($urandom_range(
            0, 2
        ))
          0: wr(A_MUTE_LEAD, $urandom_range(0, 20));
          1: wr(A_MUTE_SETTLE, $urandom_range(0, 40));
          default: wr(A_CONV_DELAY, $urandom_range(0, 20));
        endcase
      end else if (action < 76) begin
        // The random test moves slots only while no walk runs and none can start during the
        // write (no START waiting for the end of a hold); random_slots moves them at any time.
        if (slot_moves) begin
          rail_reg($urandom_range(0, N_RAILS - 1), R_SLOT, $urandom_range(0, 7));
        end else if ((model.f.state == ST_OFF || model.f.state == ST_FAULT) && !model.f.auto_cmd
            && model.f.pend_cmd == CMD_NONE && !sys_persist && !sys_test_mode && !model.f.held
            && !model.f.cmd_start) begin
          rail_reg($urandom_range(0, N_RAILS - 1), R_SLOT, $urandom_range(0, 7));
        end
      end else if (action < 80) begin
        wr(A_IRQ_ST, $urandom_range(0, 15));
      end else if (action < 82) begin
        wr(A_CTRL, 32'h04 | (32'(model.f.hold_on_test) << 4));
      end else begin
        rd(12'($urandom_range(0, 12'h180 / 4) * 4), data);
      end
      // random_slots: one more slot move in every step that ends inside a walk.
      if (slot_moves && (model.f.state inside {ST_UP, ST_DOWN, ST_FAULT_DOWN})) begin
        rail_reg($urandom_range(0, N_RAILS - 1), R_SLOT, $urandom_range(0, 7));
      end
      if (sys_persist && $urandom_range(0, 2) == 0 && warm_quiet > 1) begin
        @(negedge clk);
        sys_persist = 1'b0;
        hold_quiet  = 0;
      end
      if (sys_test_mode && $urandom_range(0, 2) == 0 && warm_quiet > 1) begin
        @(negedge clk);
        sys_test_mode = 1'b0;
        hold_quiet = 0;
      end
    end
    print_coverage();
    // A run that never reached the shutdown and fault paths has tested little: fail it.
    for (int st = 0; st < 6; st++) begin
      if (state_edges[st] == 0) fail($sformatf("state %0d never visited", st));
    end
    if (events_by_cause[CAUSE_PG_LOSS] == 0 || events_by_cause[CAUSE_HARD_FAULT] == 0) begin
      fail("no power-good loss or no hard fault event in the run");
    end
    if (held_edges == 0 || single_change_edges == 0) begin
      fail("no hold or no single-rail change in the run");
    end
    if (slot_moves) begin
      $display("INFO %s.%s: RAIL_SLOT writes during a walk %0d, %s %0d, %s %0d, %s %0d, %s %0d",
               BENCH, test_name, walk_slot_writes, "moving a rail still to walk", walk_slot_moves,
               "below the slot being walked in UP", walk_slot_below_up, "above it in a shutdown",
               walk_slot_above_down, "at the edge a slot's delay begins", walk_slot_at_begin);
      if (walk_slot_writes == 0) fail("no RAIL_SLOT write landed during a walk");
    end
    end_test(1'b0);
  endtask

  task automatic t_random_slots();
    t_random(1'b1);
  endtask

endmodule

`timescale 1ns / 1ps
// Unit tests of vc_rail_seq at six rails, two converters, AUTO_START = 0 and short reset values
// (delays, timeouts, filter, mute lead and settle of tens of cycles); every output, the state and
// every read compared with the reference model at each edge.
module tb_rs_unit;
  import vc_rs_ref_pkg::*;

  localparam int unsigned N_RAILS = 6;
  localparam int unsigned N_CONV = 2;
  localparam int unsigned LOG_DEPTH = 8;

  tb_rs_env #(
      .BENCH     ("tb_rs_unit"),
      .N_RAILS   (N_RAILS),
      .N_CONV    (N_CONV),
      .LOG_DEPTH (LOG_DEPTH),
      .AUTO_START(0)
  ) env ();

  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_STATUS = 12'h008;
  localparam logic [11:0] A_LOGSTAT = 12'h00C;
  localparam logic [11:0] A_IRQ_EN = 12'h010;
  localparam logic [11:0] A_IRQ_ST = 12'h014;
  localparam logic [11:0] A_MUTE_LEAD = 12'h018;
  localparam logic [11:0] A_MUTE_SETTLE = 12'h01C;
  localparam logic [11:0] A_CONV_DELAY = 12'h020;
  localparam logic [11:0] A_CONV_MAP = 12'h040;
  localparam logic [11:0] A_LOG = 12'h080;
  localparam logic [31:0] C_START = 32'h11;
  localparam logic [31:0] C_POWER_DOWN = 32'h12;
  localparam logic [31:0] C_CLEAR = 32'h14;
  localparam int unsigned R_SLOT = 0;
  localparam int unsigned R_DELAY = 1;
  localparam int unsigned R_TIMEOUT = 2;
  localparam int unsigned R_FILTER = 3;

  // Reads every register of the map; the environment compares each with the model.
  task automatic read_all();
    logic [31:0] data;
    for (int unsigned addr = 0; addr < 12'h024; addr += 4) env.rd(12'(addr), data);
    for (int c = 0; c < N_CONV; c++) env.rd(A_CONV_MAP + 12'(4 * c), data);
    for (int i = 0; i < LOG_DEPTH; i++) env.rd(A_LOG + 12'(4 * i), data);
    for (int r = 0; r < N_RAILS; r++) begin
      for (int k = 0; k < 4; k++) env.rd(12'h100 + 12'(16 * r + 4 * k), data);
    end
  endtask

  task automatic expect_log(input int unsigned count);
    if (env.model.f.log_count != count) begin
      env.fail($sformatf(
               "model log holds %0d entries, test expects %0d", env.model.f.log_count, count));
    end
    read_all();
  endtask

  task automatic hold_for(input int unsigned held_cycles);
    env.set_hold(1'b1);
    env.cycles(held_cycles);
    env.set_hold(1'b0);
  endtask

  // ---- walk order, from the model and from the block -----------------------------------------
  // RAIL_DELAY of every rail in the slot-move tests: long enough for a write inside one delay.
  localparam int unsigned MOVE_DELAY = 30;

  // While walk_record is set, each edge at which the model's enables change is kept with the
  // rails that rose and fell there, and apart the same for the block's enables, so that the
  // order is checked on the block even with the cycle compare off (+NO_COMPARE). Sampled 2 ns
  // after the rising edge, after the model's step and before the falling edge at which the tests
  // start and stop the record.
  class enable_walk;
    bit [7:0] prev_en;
    longint unsigned edges[$];
    bit [7:0] rises[$];
    bit [7:0] falls[$];
    function void clear();
      edges.delete();
      rises.delete();
      falls.delete();
    endfunction
    // Keeps a change of the enables at edge_count while recording; tracks them always.
    function void sample (input bit [7:0] now_en, input longint unsigned edge_count,
                          input bit recording);
      if (recording && now_en != prev_en) begin
        edges.push_back(edge_count);
        rises.push_back(now_en & ~prev_en);
        falls.push_back(prev_en & ~now_en);
      end
      prev_en = now_en;
    endfunction
  endclass

  bit walk_record = 1'b0;
  enable_walk model_walk = new();
  enable_walk block_walk = new();

  always begin
    @(posedge env.clk);
    #2;
    model_walk.sample(env.model.f.rail_en, env.edges, walk_record);
    block_walk.sample(8'(env.rail_en), env.edges, walk_record);
  end

  task automatic start_walk_record();
    model_walk.clear();
    block_walk.clear();
    walk_record = 1'b1;
  endtask

  task automatic wait_enable_off(input int unsigned rail, input int unsigned limit);
    int unsigned waited = 0;
    while (env.model.f.rail_en[rail]) begin
      @(negedge env.clk);
      waited++;
      if (waited > limit) env.fail($sformatf("rail %0d did not fall in %0d cycles", rail, limit));
    end
  endtask

  // Writes RAIL_SLOT[rail], fails unless the model holds the new value, and returns the edge of
  // the write.
  task automatic write_slot(input int unsigned rail, input int unsigned value,
                            output longint unsigned write_edge);
    env.wr_expect(12'h100 + 12'(16 * rail), value, 1'b0);
    write_edge = env.edges;
    if (env.model.f.rail_slot[rail] != 3'(value)) begin
      env.fail(
          $sformatf(
          "RAIL_SLOT[%0d] reads %0d in the model after the write", rail, env.model.f.rail_slot[rail]
          ));
    end
  endtask

  // True if the model walks slot `slot` in `state` and `phase`.
  function automatic bit walking_slot(input int unsigned state, input int unsigned phase,
                                      input int unsigned slot);
    return env.model.f.state == state && env.model.f.phase == phase
        && env.model.f.slot_ptr == int'(slot);
  endfunction

  // Writes RAIL_SLOT[rail] and fails unless the write is read inside the delay of slot `slot`:
  // that delay was running at edge delay_edge, before the write's edge, and still runs after the
  // write's edge, so the edge that ends it reads the new value (specification, Timing
  // conventions: a configuration register written at edge e is read from edge e + 1 on).
  task automatic write_slot_in_delay(input int unsigned rail, input int unsigned value,
                                     input int unsigned state, input int unsigned phase,
                                     input int unsigned slot, input longint unsigned delay_edge);
    longint unsigned write_edge;
    write_slot(rail, value, write_edge);
    if (write_edge <= delay_edge) env.fail("the write completed before the slot's delay");
    if (!walking_slot(state, phase, slot)) begin
      env.fail($sformatf(
               "write at edge %0d missed slot %0d's delay (model state %0d phase %0d slot %0d)",
               write_edge,
               slot,
               env.model.f.state,
               env.model.f.phase,
               env.model.f.slot_ptr
               ));
    end
    $display(
        "INFO tb_rs_unit.%s: RAIL_SLOT[%0d] = %0d at edge %0d, %0d edges into slot %0d's delay",
        env.test_name, rail, value, write_edge, write_edge - delay_edge, slot);
  endtask

  // A slot's delay begins at the edge from `prior` to `later`: a walk takes the slot's rails
  // out of the rails still to walk there and clears the phase timer.
  function automatic bit slot_begins(input rs_flops_t prior, input rs_flops_t later);
    return later.state inside {ST_UP, ST_DOWN, ST_FAULT_DOWN} && later.phase inside {PH_DELAY,
        PH_DROP} && later.timer == 0 && later.todo != prior.todo;
  endfunction

  // True if, of the edges to come, edge `ahead` is the first that begins a slot's delay, and that
  // slot is `slot` of a walk in `state`. A copy of the model is stepped with the pins as they are
  // now and the APB idle. For up to three edges that is exact while the test moves no pin: a
  // power-good change, which the board makes, reaches the sequencer four edges later at the
  // earliest (synchronizer, filter, registered pg_good), and a register written at edge e is
  // read from edge e + 1 on (specification, Timing conventions).
  function automatic bit slot_begins_ahead(input int unsigned state, input int unsigned slot,
                                           input int unsigned ahead);
    vc_rs_ref probe = new(
        env.model.n_rails,
        env.model.n_conv,
        env.model.log_depth,
        env.model.auto_start,
        env.model.delay_reset,
        env.model.timeout_reset,
        env.model.filter_reset,
        env.model.mute_lead_reset,
        env.model.mute_settle_reset,
        env.model.conv_delay_reset
    );
    rs_in_t in = '0;
    rs_flops_t prior;
    probe.f = env.model.f;
    in.por_n = 1'b1;
    in.warm_rst_n = env.warm_rst_n;
    in.sys_persist = env.sys_persist;
    in.sys_test_mode = env.sys_test_mode;
    in.rail_req = 8'(env.rail_req);
    in.rail_pgood = 8'(env.rail_pgood);
    in.hard_fault = env.hard_fault;
    for (int unsigned step = 1; step <= ahead; step++) begin
      prior = probe.f;
      probe.step(in);
      if (slot_begins(prior, probe.f)) begin
        return step == ahead && probe.f.state == state && probe.f.slot_ptr == int'(slot);
      end
    end
    return 1'b0;
  endfunction

  // Writes RAIL_SLOT[rail] so that the write's access edge is the edge slot `slot`'s delay
  // begins in a walk in `state`, found from the model: a write started at a falling edge has its
  // setup edge two rising edges on and its access edge three. Fails unless the write landed on
  // that edge, the model's slot delay began there and the slot took `rails`, its members by
  // RAIL_SLOT as it read before the write. write_edge returns the write's edge.
  task automatic write_slot_at_begin(input int unsigned rail, input int unsigned value,
                                     input int unsigned state, input int unsigned phase,
                                     input int unsigned slot, input bit [7:0] rails,
                                     input int unsigned limit, output longint unsigned write_edge);
    int unsigned waited = 0;
    longint unsigned begin_edge;
    bit in_sight = slot_begins_ahead(state, slot, 3);
    while (!in_sight) begin
      @(negedge env.clk);
      waited++;
      if (waited > limit) env.fail($sformatf("slot %0d's delay did not come in sight", slot));
      in_sight = slot_begins_ahead(state, slot, 3);
    end
    begin_edge = env.edges + 3;
    write_slot(rail, value, write_edge);
    if (write_edge != begin_edge) begin
      env.fail($sformatf(
               "RAIL_SLOT[%0d] written at edge %0d, slot %0d's delay begins at edge %0d",
               rail,
               write_edge,
               slot,
               begin_edge
               ));
    end
    if (!walking_slot(state, phase, slot) || env.model.f.timer != 0) begin
      env.fail($sformatf(
               "slot %0d did not begin at edge %0d (model state %0d phase %0d slot %0d timer %0d)",
               slot,
               write_edge,
               env.model.f.state,
               env.model.f.phase,
               env.model.f.slot_ptr,
               env.model.f.timer
               ));
    end
    if (env.model.f.slot_rails != rails) begin
      env.fail($sformatf(
               "slot %0d took rails %02h at the write's edge, test expects %02h",
               slot,
               env.model.f.slot_rails,
               rails
               ));
    end
    $display("INFO tb_rs_unit.%s: RAIL_SLOT[%0d] = %0d at edge %0d, the edge slot %0d's delay %s",
             env.test_name, rail, value, write_edge, slot, "begins");
  endtask

  // Fails unless one recorded walk (`who`: the model's or the block's) changed the rails of
  // sets[i] at its i-th edge, rising (UP) or falling (shutdown) with none the other way, and,
  // with spacing > 0, each change that many edges after the previous one.
  function automatic void check_walk(input string who, input enable_walk walk, input bit rising,
                                     input bit [7:0] sets[$], input int unsigned spacing);
    longint unsigned edges[$] = walk.edges;
    bit [7:0] rises[$] = walk.rises;
    bit [7:0] falls[$] = walk.falls;
    if (edges.size() != sets.size()) begin
      env.fail($sformatf(
               "%s: %0d edges changed enables, test expects %0d", who, edges.size(), sets.size()));
    end
    for (int i = 0; i < sets.size(); i++) begin
      bit [7:0] moved = rising ? rises[i] : falls[i];
      bit [7:0] against = rising ? falls[i] : rises[i];
      if (moved != sets[i] || against != 0) begin
        env.fail($sformatf(
                 "%s: change %0d at edge %0d: rose %02h fell %02h, test expects rails %02h to %s",
                 who,
                 i,
                 edges[i],
                 rises[i],
                 falls[i],
                 sets[i],
                 rising ? "rise" : "fall"
                 ));
      end
      if (spacing > 0 && i > 0 && edges[i] - edges[i-1] != 64'(spacing)) begin
        env.fail($sformatf(
                 "%s: rails %02h changed %0d edges after rails %02h, test expects %0d",
                 who,
                 sets[i],
                 edges[i] - edges[i-1],
                 sets[i-1],
                 spacing
                 ));
      end
    end
  endfunction

  // Ends the record and checks the model's walk and the block's against sets (see check_walk).
  task automatic expect_walk_sets(input bit rising, input bit [7:0] sets[$],
                                  input int unsigned spacing);
    walk_record = 1'b0;
    check_walk("model", model_walk, rising, sets, spacing);
    check_walk("block", block_walk, rising, sets, spacing);
  endtask

  // The same with one rail per edge, in the order given.
  task automatic expect_walk(input bit rising, input int unsigned order[N_RAILS],
                             input int unsigned spacing);
    bit [7:0] sets[$];
    foreach (order[i]) sets.push_back(8'(1 << order[i]));
    expect_walk_sets(rising, sets, spacing);
  endtask

  // ---- directed tests -------------------------------------------------------------------------
  task automatic t_regs_reset();
    logic [31:0] data;
    env.begin_test("regs_reset", 10_000);
    read_all();
    env.rd(A_ID, data);
    if (data !== 32'h5253_0100) env.fail($sformatf("ID reads %08h", data));
    env.rd(A_CTRL, data);
    if (data !== 32'h10) env.fail($sformatf("CTRL reads %08h after POR", data));
    env.end_test(1'b1);
  endtask

  task automatic t_power_up();
    env.begin_test("power_up", 20_000);
    env.power_up_and_settle();
    if (env.model.f.rail_en != 8'h3F) env.fail("not every rail enabled in ON");
    read_all();
    env.end_test(1'b1);
  endtask

  // Shared slots, per-rail delays and a converter map of two rails.
  task automatic t_slots_shared();
    int unsigned slots[N_RAILS] = '{0, 0, 2, 2, 5, 7};
    env.begin_test("slots_shared", 30_000);
    for (int r = 0; r < N_RAILS; r++) begin
      env.rail_reg(r, R_SLOT, slots[r]);
      env.rail_reg(r, R_DELAY, 5 + 7 * r);
    end
    env.wr(A_CONV_MAP, 32'h03);
    env.conv_map_board[0] = 6'h03;
    env.wr(A_CONV_MAP + 4, 32'h00);
    env.conv_map_board[1] = 6'h00;
    env.power_up_and_settle();
    env.wr(A_CTRL, C_POWER_DOWN);
    env.wait_until_state(ST_OFF, 5000);
    read_all();
    env.end_test(1'b1);
  endtask

  task automatic t_power_down();
    env.begin_test("power_down", 30_000);
    env.wr(A_IRQ_EN, 32'hF);
    env.power_up_and_settle();
    env.wr(A_CTRL, C_POWER_DOWN);
    env.wait_until_state(ST_OFF, 5000);
    env.cycles(5);
    if (!env.irq) env.fail("no interrupt after up_done and down_done");
    env.wr(A_IRQ_ST, 32'hF);
    env.cycles(3);
    // Power-down during UP, at the edge of a slot completion and during the lead.
    env.wr(A_CTRL, C_START);
    env.wait_slot(2, PH_PGWAIT, 2000);
    env.wr(A_CTRL, C_POWER_DOWN);
    env.wait_until_state(ST_OFF, 5000);
    env.wr(A_CTRL, C_START);
    env.wait_slot(3, PH_DELAY, 2000);
    env.wr(A_CTRL, C_POWER_DOWN);
    env.wait_until_phase(ST_DOWN, PH_LEAD, 100);
    env.wr(A_CTRL, C_POWER_DOWN);
    env.wait_until_state(ST_OFF, 5000);
    read_all();
    env.end_test(1'b1);
  endtask

  // Zero slot delays, so the mute lead alone separates the mute from the first enable fall: a
  // power-down, a single-rail drop, a fault shutdown and a lead lowered and raised during a lead.
  task automatic t_mute_lead();
    env.begin_test("mute_lead", 100_000);
    for (int r = 0; r < N_RAILS; r++) env.rail_reg(r, R_DELAY, 0);
    env.wr(A_MUTE_LEAD, 25);
    env.power_up_and_settle();
    env.wr(A_CTRL, C_POWER_DOWN);
    env.wait_until_state(ST_OFF, 500);
    env.power_up_and_settle();
    @(negedge env.clk);
    env.rail_req = 6'b111101;
    env.wait_on_done(500);
    env.board.lose_now(3);
    env.wait_until_state(ST_FAULT, 500);
    env.clear_faults_to_off();
    env.rail_req = '1;
    env.power_up_and_settle();
    env.wr(A_CTRL, C_POWER_DOWN);
    env.cycles(5);
    env.wr(A_MUTE_LEAD, 3);
    env.wait_until_state(ST_OFF, 500);
    env.power_up_and_settle();
    env.wr(A_CTRL, C_POWER_DOWN);
    env.cycles(2);
    env.wr(A_MUTE_LEAD, 40);
    env.wait_until_state(ST_OFF, 500);
    env.end_test(1'b1);
  endtask

  task automatic t_fault_timeout();
    env.begin_test("fault_timeout", 200_000);
    for (int s = 0; s < N_RAILS; s++) begin
      env.reset_board();
      env.board.never_good[s] = 1'b1;
      env.wr(A_CTRL, C_START);
      env.wait_until_state(ST_FAULT, 5000);
      expect_log(1);
      env.board.never_good[s] = 1'b0;
      env.clear_faults_to_off();
      expect_log(0);
    end
    // A rail that was good and fell again before its slot completed (timeout rule).
    env.rail_reg(1, R_SLOT, 0);
    env.board.pg_delay[0]   = 2;
    env.board.pg_delay[1]   = 40;
    env.board.lose_after[0] = 8;
    env.wr(A_CTRL, C_START);
    env.wait_until_state(ST_FAULT, 5000);
    expect_log(1);
    env.end_test(1'b1);
  endtask

  task automatic t_fault_pg_loss();
    env.begin_test("fault_pg_loss", 200_000);
    for (int s = 0; s < N_RAILS; s++) begin
      // Lost while later slots are still powering up (or in the tail for the last rail).
      env.reset_board();
      env.board.lose_after[s] = 12;
      env.wr(A_CTRL, C_START);
      env.wait_until_state(ST_FAULT, 5000);
      expect_log(1);
      env.clear_faults_to_off();
      // Lost in ON after the tail.
      env.reset_board();
      env.power_up_and_settle();
      env.board.lose_now(s);
      env.wait_until_state(ST_FAULT, 5000);
      env.clear_faults_to_off();
    end
    // Two rails lost at one edge: one entry, the overflow bit.
    env.reset_board();
    env.power_up_and_settle();
    @(negedge env.clk);
    env.board.lose_now(1);
    env.board.lose_now(4);
    env.wait_until_state(ST_FAULT, 5000);
    read_all();
    env.end_test(1'b1);
  endtask

  task automatic t_fault_hard();
    env.begin_test("fault_hard", 200_000);
    for (int s = 0; s < N_RAILS; s++) begin
      env.reset_board();
      env.wr(A_CTRL, C_START);
      env.wait_slot(s, (s % 2 == 0) ? PH_PGWAIT : PH_DELAY, 5000);
      env.pulse_hard_fault(2 + s);
      env.wait_until_state(ST_FAULT, 5000);
      expect_log(1);
      env.clear_faults_to_off();
    end
    // In ON, in OFF (logged only), in a DOWN and in FAULT_DOWN (logged, shutdown continues).
    env.power_up_and_settle();
    env.pulse_hard_fault(3);
    env.wait_until_state(ST_FAULT, 5000);
    env.pulse_hard_fault(2);
    env.clear_faults_to_off();
    env.pulse_hard_fault(2);
    env.power_up_and_settle();
    env.wr(A_CTRL, C_POWER_DOWN);
    env.wait_until_phase(ST_DOWN, PH_DROP, 500);
    env.pulse_hard_fault(2);
    env.wait_until_state(ST_OFF, 5000);
    env.power_up_and_settle();
    env.board.lose_now(5);
    env.wait_until_phase(ST_FAULT_DOWN, PH_DROP, 500);
    env.pulse_hard_fault(2);
    env.wait_until_state(ST_FAULT, 5000);
    read_all();
    env.end_test(1'b1);
  endtask

  // Hard-fault interlock (specification, Power-down, faults and the mute lead): a START written
  // while the hard-fault level is high is dropped, after CLEAR_FAULTS and at the end of a hold
  // alike, and is not taken when the level falls; a START written after that powers up.
  task automatic t_fault_interlock();
    env.begin_test("fault_interlock", 200_000);
    env.power_up_and_settle();
    @(negedge env.clk);
    env.hard_fault = 1'b1;
    env.wait_until_state(ST_FAULT, 5000);
    env.clear_faults_to_off();
    env.wr(A_CTRL, C_START);
    env.cycles(40);
    if (env.model.f.state != ST_OFF) env.fail("START taken with the hard-fault level high");
    // A START that waits through a hold and meets the level at the hold's end.
    env.set_hold(1'b1);
    env.wr(A_CTRL, C_START);
    env.cycles(10);
    env.set_hold(1'b0);
    env.cycles(40);
    if (env.model.f.state != ST_OFF) env.fail("held START taken with the hard-fault level high");
    // The level falls: the dropped STARTs stay dropped, a new one powers up.
    @(negedge env.clk);
    env.hard_fault = 1'b0;
    env.cycles(40);
    if (env.model.f.state != ST_OFF) env.fail("a dropped START was taken when the level fell");
    env.power_up_and_settle();
    read_all();
    env.end_test(1'b1);
  endtask

  // Hold entered and left in every state and phase, with commands and requests waiting in it.
  task automatic t_hold_states();
    env.begin_test("hold_states", 300_000);
    hold_for(40);  // OFF
    env.wr(A_CTRL, C_START);
    env.wait_slot(1, PH_DELAY, 2000);
    hold_for(50);  // UP, slot delay
    env.wait_slot(2, PH_PGWAIT, 2000);
    hold_for(50);  // UP, power-good wait (longer than the timeout)
    env.wait_until_phase(ST_ON, PH_CONV, 2000);
    hold_for(30);
    env.wait_until_phase(ST_ON, PH_SETTLE, 2000);
    hold_for(60);
    env.wait_on_done(2000);
    hold_for(20);
    env.wr(A_CTRL, C_POWER_DOWN);
    env.wait_until_phase(ST_DOWN, PH_LEAD, 100);
    hold_for(25);
    env.wait_until_phase(ST_DOWN, PH_DROP, 500);
    hold_for(25);
    env.wait_until_state(ST_OFF, 5000);
    env.board.never_good[3] = 1'b1;
    env.wr(A_CTRL, C_START);
    env.wait_until_phase(ST_FAULT_DOWN, PH_LEAD, 5000);
    hold_for(30);
    env.wait_until_phase(ST_FAULT_DOWN, PH_DROP, 500);
    hold_for(30);
    env.wait_until_state(ST_FAULT, 5000);
    hold_for(30);
    env.board.never_good[3] = 1'b0;
    // CLEAR_FAULTS and START waiting in the hold.
    env.set_hold(1'b1);
    env.wr(A_CTRL, C_CLEAR);
    env.cycles(10);
    env.set_hold(1'b0);
    env.wait_until_state(ST_OFF, 100);
    env.set_hold(1'b1);
    env.wr(A_CTRL, C_START);
    env.cycles(10);
    env.set_hold(1'b0);
    env.wait_on_done(5000);
    // Single-rail drop and raise held in the middle.
    @(negedge env.clk);
    env.rail_req = 6'b110111;
    env.wait_until_phase(ST_DOWN, PH_DROP, 500);
    hold_for(30);
    env.wait_on_done(5000);
    @(negedge env.clk);
    env.rail_req = 6'b111111;
    env.wait_until_phase(ST_UP, PH_PGWAIT, 500);
    hold_for(30);
    env.wait_on_done(5000);
    // Request change and POWER_DOWN written in hold: both wait; POWER_DOWN wins at the end.
    env.set_hold(1'b1);
    env.rail_req = 6'b011111;
    env.wr(A_CTRL, C_START);
    env.wr(A_CTRL, C_POWER_DOWN);
    env.cycles(10);
    env.set_hold(1'b0);
    env.wait_until_state(ST_OFF, 5000);
    // START then POWER_DOWN in one write while held in OFF: POWER_DOWN is kept, START dropped.
    env.set_hold(1'b1);
    env.wr(A_CTRL, 32'h13);
    env.cycles(5);
    env.set_hold(1'b0);
    env.cycles(20);
    read_all();
    env.end_test(1'b1);
  endtask

  task automatic t_hold_faults();
    env.begin_test("hold_faults", 300_000);
    // Power-good lost in hold: logged with held, acted on at the end of the hold.
    env.power_up_and_settle();
    env.set_hold(1'b1);
    env.cycles(5);
    env.board.lose_now(2);
    env.cycles(40);
    env.set_hold(1'b0);
    env.wait_until_state(ST_FAULT, 5000);
    expect_log(2);
    env.clear_faults_to_off();
    // Hard fault in hold, in ON: the shutdown runs through the hold and ends held in FAULT.
    env.reset_board();
    env.power_up_and_settle();
    env.set_hold(1'b1);
    env.cycles(5);
    env.pulse_hard_fault(3);
    env.wait_until_state(ST_FAULT, 5000);
    env.cycles(10);
    env.wr(A_CTRL, C_CLEAR);
    env.cycles(10);
    env.set_hold(1'b0);
    env.wait_until_state(ST_OFF, 100);
    // Hard fault in hold during UP.
    env.wr(A_CTRL, C_START);
    env.wait_slot(2, PH_PGWAIT, 2000);
    env.set_hold(1'b1);
    env.cycles(3);
    env.pulse_hard_fault(2);
    env.wait_until_state(ST_FAULT, 5000);
    env.set_hold(1'b0);
    env.clear_faults_to_off();
    // Hard fault during a held POWER_DOWN: the held shutdown then runs through the hold.
    env.power_up_and_settle();
    env.wr(A_CTRL, C_POWER_DOWN);
    env.wait_until_phase(ST_DOWN, PH_DROP, 500);
    env.set_hold(1'b1);
    env.cycles(10);
    env.pulse_hard_fault(2);
    env.wait_until_state(ST_OFF, 5000);
    env.cycles(10);
    env.set_hold(1'b0);
    env.cycles(10);
    read_all();
    env.end_test(1'b1);
  endtask

  task automatic t_test_mode_hold();
    env.begin_test("test_mode_hold", 100_000);
    env.power_up_and_settle();
    // Test mode alone holds with HOLD_ON_TEST = 1.
    @(negedge env.clk);
    env.sys_test_mode = 1'b1;
    env.board.lose_now(0);
    env.cycles(30);
    env.sys_test_mode = 1'b0;
    env.wait_until_state(ST_FAULT, 5000);
    env.clear_faults_to_off();
    env.reset_board();
    // HOLD_ON_TEST cleared (START without bit 4): test mode no longer holds.
    env.wr(A_CTRL, 32'h01);
    env.wait_on_done(5000);
    @(negedge env.clk);
    env.sys_test_mode = 1'b1;
    env.board.lose_now(1);
    env.wait_until_state(ST_FAULT, 5000);
    env.sys_test_mode = 1'b0;
    read_all();
    env.end_test(1'b1);
  endtask

  task automatic t_rail_requests();
    env.begin_test("rail_requests", 300_000);
    env.wr(A_CONV_MAP, 32'h03);
    env.conv_map_board[0] = 6'h03;
    env.wr(A_CONV_MAP + 4, 32'h30);
    env.conv_map_board[1] = 6'h30;
    env.power_up_and_settle();
    // Down only.
    @(negedge env.clk);
    env.rail_req = 6'b101111;
    env.wait_until_state(ST_DOWN, 10);
    env.wait_on_done(5000);
    // Up only.
    @(negedge env.clk);
    env.rail_req = 6'b111111;
    env.wait_until_state(ST_UP, 10);
    env.wait_on_done(5000);
    // Both: drop 0 and 5, raise nothing new; then drop 1 and raise 0 and 5.
    @(negedge env.clk);
    env.rail_req = 6'b011110;
    env.wait_on_done(5000);
    @(negedge env.clk);
    env.rail_req = 6'b111101;
    env.wait_until_state(ST_UP, 5000);
    env.wait_on_done(5000);
    // A change during the tail, one during a single-rail drop, one during a raise.
    env.wait_until_phase(ST_ON, PH_DONE, 5000);
    @(negedge env.clk);
    env.rail_req = 6'b111111;
    env.wait_until_phase(ST_ON, PH_SETTLE, 5000);
    @(negedge env.clk);
    env.rail_req = 6'b110111;
    env.wait_until_phase(ST_DOWN, PH_DROP, 500);
    @(negedge env.clk);
    env.rail_req = 6'b010111;
    env.wait_until_state(ST_ON, 5000);
    env.wait_until_state(ST_DOWN, 10);
    env.wait_until_state(ST_ON, 5000);
    @(negedge env.clk);
    env.rail_req = 6'b111111;
    env.wait_until_phase(ST_UP, PH_DELAY, 50);
    @(negedge env.clk);
    env.rail_req = 6'b111110;
    env.wait_on_done(5000);
    // POWER_DOWN during a single-rail drop; a fault during a raise.
    env.wr(A_CTRL, C_POWER_DOWN);
    env.wait_until_state(ST_OFF, 5000);
    env.rail_req = 6'b111111;
    env.power_up_and_settle();
    @(negedge env.clk);
    env.rail_req = 6'b111011;
    env.wait_until_phase(ST_DOWN, PH_LEAD, 20);
    env.wr(A_CTRL, C_POWER_DOWN);
    env.wait_until_state(ST_OFF, 5000);
    env.rail_req = 6'b111011;
    env.power_up_and_settle();
    env.board.never_good[2] = 1'b1;
    @(negedge env.clk);
    env.rail_req = 6'b111111;
    env.wait_until_state(ST_FAULT, 5000);
    env.board.never_good[2] = 1'b0;
    env.clear_faults_to_off();
    // START with nothing requested goes to ON at once.
    env.rail_req = '0;
    env.power_up_and_settle();
    @(negedge env.clk);
    env.rail_req = 6'b000101;
    env.wait_on_done(5000);
    read_all();
    env.end_test(1'b1);
  endtask

  task automatic t_warm_reset();
    env.begin_test("warm_reset", 300_000);
    env.pulse_warm(3);  // OFF
    env.cycles(5);
    env.wr(A_CTRL, C_START);
    env.wait_slot(1, PH_PGWAIT, 2000);
    env.pulse_warm(4);  // UP
    env.wait_until_phase(ST_ON, PH_CONV, 2000);
    env.pulse_warm(2);  // tail, converter delay
    env.wait_until_phase(ST_ON, PH_SETTLE, 2000);
    env.pulse_warm(5);  // tail, mute settle
    env.wait_on_done(2000);
    env.pulse_warm(3);  // ON after the tail
    env.wait_on_done(2000);
    // Warm reset in hold: pending, acted on at the end of the hold.
    env.set_hold(1'b1);
    env.cycles(5);
    env.pulse_warm(3);
    env.cycles(20);
    env.set_hold(1'b0);
    env.wait_on_done(2000);
    // Warm reset that is still low when the hold ends.
    env.set_hold(1'b1);
    env.cycles(5);
    @(negedge env.clk);
    env.warm_rst_n = 1'b0;
    env.cycles(20);
    env.set_hold(1'b0);
    env.cycles(10);
    env.warm_rst_n = 1'b1;
    env.wait_on_done(2000);
    // Single-rail drop, DOWN, FAULT_DOWN, FAULT.
    @(negedge env.clk);
    env.rail_req = 6'b111110;
    env.wait_until_phase(ST_DOWN, PH_DROP, 500);
    env.pulse_warm(3);
    env.wait_on_done(2000);
    env.wr(A_CTRL, C_POWER_DOWN);
    env.wait_until_phase(ST_DOWN, PH_LEAD, 50);
    env.pulse_warm(3);
    env.wait_until_state(ST_OFF, 5000);
    env.board.never_good[4] = 1'b1;
    env.wr(A_CTRL, C_START);
    env.wait_until_state(ST_FAULT_DOWN, 5000);
    env.pulse_warm(3);
    env.wait_until_state(ST_FAULT, 5000);
    env.pulse_warm(3);
    env.cycles(5);
    read_all();
    env.end_test(1'b0);
  endtask

  task automatic t_log_overflow();
    logic [31:0] data;
    env.begin_test("log_overflow", 100_000);
    env.wr(A_IRQ_EN, 32'h3);
    for (int i = 0; i < LOG_DEPTH + 3; i++) begin
      env.pulse_hard_fault(2);
      env.cycles(4);
    end
    read_all();
    env.wr(A_IRQ_ST, 32'h2);
    // CLEAR_FAULTS in the same cycle as an event: the event becomes LOG[0].
    env.wr(A_CTRL, C_CLEAR);
    env.pulse_hard_fault(2);
    env.cycles(2);
    fork
      env.wr(A_CTRL, C_CLEAR);
      begin
        env.cycles(1);
        env.hard_fault = 1'b1;
        env.cycles(2);
        env.hard_fault = 1'b0;
      end
    join
    env.cycles(6);
    read_all();
    env.rd(A_LOGSTAT, data);
    env.end_test(1'b1);
  endtask

  // A full DOWN from ON with every rail in its own slot and RAIL_SLOT[move_rail] = new_slot
  // written inside the delay of slot `walked`, which begins at the edge rail walked + 1 falls.
  // For each of the two moves below, the specification has the rails fall 5, 4, 3, 2, 1, 0 at
  // equal spacing.
  task automatic down_walk_with_move(input string name, input int unsigned walked,
                                     input int unsigned move_rail, input int unsigned new_slot);
    int unsigned fall_order[N_RAILS] = '{5, 4, 3, 2, 1, 0};
    longint unsigned delay_edge;
    env.begin_test(name, 30_000);
    for (int r = 0; r < N_RAILS; r++) env.rail_reg(r, R_DELAY, MOVE_DELAY);
    env.power_up_and_settle();
    start_walk_record();
    env.wr(A_CTRL, C_POWER_DOWN);
    wait_enable_off(walked + 1, 2000);
    delay_edge = env.edges;
    env.cycles(5);
    write_slot_in_delay(move_rail, new_slot, ST_DOWN, PH_DROP, walked, delay_edge);
    env.wait_until_state(ST_OFF, 2000);
    expect_walk(1'b0, fall_order, MOVE_DELAY + 1);
    read_all();
    env.end_test(1'b1);
  endtask

  // RAIL_SLOT written during a full DOWN, moving a rail not yet dropped above the slot being
  // walked (specification, Power-down, faults and the mute lead: the walk goes on at the highest
  // slot still holding a rail to drop): RAIL_SLOT[1] = 7 written in slot 2's delay, so rail 1,
  // now in slot 7, falls right after rail 2.
  task automatic t_slot_move_down_above();
    down_walk_with_move("slot_move_down_above", 2, 1, 7);
  endtask

  // RAIL_SLOT written during a full DOWN, moving a rail of the slot being walked below it
  // (specification, Power-down, faults and the mute lead: membership is read at the edge each
  // slot's delay begins): RAIL_SLOT[4] = 0 written in slot 4's delay, so rail 4 still falls with
  // slot 4 and slot 0 later drops rail 0 alone.
  task automatic t_slot_move_down_below();
    down_walk_with_move("slot_move_down_below", 4, 4, 0);
  endtask

  // A power-up from OFF with RAIL_SLOT[move_rail] = new_slot written `after` edges into the delay
  // of slot `walked`; the rails must rise in the sets given (specification, Power-up (UP)).
  task automatic up_walk_with_move(input int unsigned walked, input int unsigned after,
                                   input int unsigned move_rail, input int unsigned new_slot,
                                   input bit [7:0] sets[$]);
    longint unsigned delay_edge;
    start_walk_record();
    env.wr(A_CTRL, C_START);
    env.wait_slot(walked, PH_DELAY, 2000);
    delay_edge = env.edges;
    env.cycles(after);
    write_slot_in_delay(move_rail, new_slot, ST_UP, PH_DELAY, walked, delay_edge);
    env.wait_on_done(5000);
    expect_walk_sets(1'b1, sets, 0);
  endtask

  // RAIL_SLOT written during UP (specification, Power-up (UP): the rails of a slot are fixed at
  // the edge its delay begins, and the walk goes on at the lowest slot still holding a rail of P
  // to enable). First RAIL_SLOT[4] = 0 written in slot 2's delay moves a rail not yet enabled
  // below the slot being walked: it is enabled next, so the rails rise 0, 1, 2, 4, 3, 5. Then,
  // in a second power-up, RAIL_SLOT[3] = 6 written in slot 3's delay moves a rail of the slot
  // being walked away: it still rises with slot 3, so the rails rise 0, 1, 2, 3, 4, 5.
  task automatic t_slot_move_up_below();
    bit [7:0] moved_below_sets[$] = '{8'h01, 8'h02, 8'h04, 8'h10, 8'h08, 8'h20};
    bit [7:0] moved_away_sets [$] = '{8'h01, 8'h02, 8'h04, 8'h08, 8'h10, 8'h20};
    env.begin_test("slot_move_up_below", 60_000);
    for (int r = 0; r < N_RAILS; r++) env.rail_reg(r, R_DELAY, MOVE_DELAY);
    up_walk_with_move(2, 0, 4, 0, moved_below_sets);
    env.wr(A_CTRL, C_POWER_DOWN);
    env.wait_until_state(ST_OFF, 5000);
    env.rail_reg(4, R_SLOT, 4);
    up_walk_with_move(3, 0, 3, 6, moved_away_sets);
    read_all();
    env.end_test(1'b1);
  endtask

  // RAIL_SLOT written at the very edge a slot's delay begins (specification, Timing conventions:
  // a configuration register written at edge e is read by the sequencer from edge e + 1 on; so by
  // Power-down, faults and the mute lead and by Power-up (UP), where the rails of a slot are fixed
  // at the edge its delay begins, the slot beginning at the write's edge does not see the write,
  // the next slot does). Shutdown: RAIL_SLOT[1] = 2 lands at the edge rail 3 falls, which begins
  // slot 2's delay: slot 2 drops rail 2 alone, the walk goes on at slot 2 again (rail 1, a walk
  // step of its own), then slot 0: the rails fall 5, 4, 3, 2, 1, 0 at equal spacing. Power-up:
  // RAIL_SLOT[3] = 2 lands at the edge slot 1 completes, which begins slot 2's delay: slot 2
  // enables rail 2 alone, then slot 2 again rail 3: the rails rise 0 to 5 one per edge. A
  // sequencer that read the membership one edge late would change rails 1 and 2 (3 and 2) on one
  // edge. The write's edge is found three edges ahead from a copy of the model.
  task automatic t_slot_move_at_begin();
    int unsigned fall_order[N_RAILS] = '{5, 4, 3, 2, 1, 0};
    int unsigned rise_order[N_RAILS] = '{0, 1, 2, 3, 4, 5};
    longint unsigned write_edge;
    env.begin_test("slot_move_at_begin", 60_000);
    for (int r = 0; r < N_RAILS; r++) env.rail_reg(r, R_DELAY, MOVE_DELAY);
    env.power_up_and_settle();
    start_walk_record();
    env.wr(A_CTRL, C_POWER_DOWN);
    write_slot_at_begin(1, 2, ST_DOWN, PH_DROP, 2, 8'h04, 2000, write_edge);
    env.wait_until_state(ST_OFF, 2000);
    expect_walk(1'b0, fall_order, MOVE_DELAY + 1);
    if (model_walk.edges[2] != write_edge) begin
      env.fail($sformatf("rail 3 fell at edge %0d, not at the write's edge", model_walk.edges[2]));
    end
    // Power-up, every rail back in its own slot first.
    env.rail_reg(1, R_SLOT, 1);
    start_walk_record();
    env.wr(A_CTRL, C_START);
    write_slot_at_begin(3, 2, ST_UP, PH_DELAY, 2, 8'h04, 2000, write_edge);
    env.wait_on_done(5000);
    expect_walk(1'b1, rise_order, 0);
    if (model_walk.edges[1] >= write_edge
        || model_walk.edges[2] - write_edge != 64'(MOVE_DELAY + 1)) begin
      env.fail($sformatf(
               "rails 1 and 2 rose at edges %0d and %0d: slot 2's delay did not begin at edge %0d",
               model_walk.edges[1],
               model_walk.edges[2],
               write_edge
               ));
    end
    read_all();
    env.end_test(1'b1);
  endtask

  // A slot shared by two rails, one of them moved away by RAIL_SLOT during the slot's delay to a
  // slot the walk has still to reach (specification, Power-down, faults and the mute lead and
  // Power-up (UP): the rails of a slot are fixed at the edge its delay begins, and all of them
  // change on one edge). Shutdown: rails 2 and 3 share slot 3 and RAIL_SLOT[3] = 0 is written in
  // its delay: both still fall on one edge, so the rails fall 5, 4, 2 and 3, 1, 0 at equal
  // spacing. Power-up: rails 2 and 3 share slot 2 and RAIL_SLOT[3] = 5 is written in its delay:
  // both still rise on one edge, then 4, then 5. A sequencer that re-read the membership at the
  // edge the delay ends would change rail 2 alone.
  task automatic t_slot_move_split();
    bit [7:0] fall_sets[$] = '{8'h20, 8'h10, 8'h0C, 8'h02, 8'h01};
    bit [7:0] rise_sets[$] = '{8'h01, 8'h02, 8'h0C, 8'h10, 8'h20};
    longint unsigned delay_edge;
    env.begin_test("slot_move_split", 60_000);
    for (int r = 0; r < N_RAILS; r++) env.rail_reg(r, R_DELAY, MOVE_DELAY);
    env.rail_reg(2, R_SLOT, 3);
    env.power_up_and_settle();
    start_walk_record();
    env.wr(A_CTRL, C_POWER_DOWN);
    // The edge that drops slot 4 begins slot 3's delay, with rails 2 and 3.
    wait_enable_off(4, 2000);
    delay_edge = env.edges;
    env.cycles(5);
    write_slot_in_delay(3, 0, ST_DOWN, PH_DROP, 3, delay_edge);
    env.wait_until_state(ST_OFF, 2000);
    expect_walk_sets(1'b0, fall_sets, MOVE_DELAY + 1);
    // Power-up with rails 2 and 3 in slot 2.
    env.rail_reg(2, R_SLOT, 2);
    env.rail_reg(3, R_SLOT, 2);
    up_walk_with_move(2, 5, 3, 5, rise_sets);
    read_all();
    env.end_test(1'b1);
  endtask

  initial begin
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "power_up";
    case (name)
      "regs_reset": t_regs_reset();
      "power_up": t_power_up();
      "slots_shared": t_slots_shared();
      "power_down": t_power_down();
      "mute_lead": t_mute_lead();
      "fault_timeout": t_fault_timeout();
      "fault_pg_loss": t_fault_pg_loss();
      "fault_hard": t_fault_hard();
      "fault_interlock": t_fault_interlock();
      "hold_states": t_hold_states();
      "hold_faults": t_hold_faults();
      "test_mode_hold": t_test_mode_hold();
      "rail_requests": t_rail_requests();
      "warm_reset": t_warm_reset();
      "log_overflow": t_log_overflow();
      "slot_move_down_above": t_slot_move_down_above();
      "slot_move_down_below": t_slot_move_down_below();
      "slot_move_up_below": t_slot_move_up_below();
      "slot_move_at_begin": t_slot_move_at_begin();
      "slot_move_split": t_slot_move_split();
      "apb_random": env.t_apb_random();
      "random": env.t_random();
      "random_slots": env.t_random_slots();
      default: begin
        $display("FAIL tb_rs_unit.%s: unknown test", name);
        $fatal(1);
      end
    endcase
  end
endmodule

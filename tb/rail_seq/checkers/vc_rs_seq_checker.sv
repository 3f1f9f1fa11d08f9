// Bound checker of vc_rail_seq's sequencing: a legal state, no output change while held except by
// a hard-fault shutdown, the mute asserted at least MUTE_LEAD + 1 cycles before any enable falls,
// enables falling only in a shutdown, and each drop of a shutdown the rails still to drop in the
// highest slot, by the slot membership read at the edge that slot's delay began.
module vc_rs_seq_checker #(
    parameter int unsigned N_RAILS = 6,
    parameter int unsigned N_CONV  = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [        2:0]      state,
    input logic                    sys_persist,
    input logic                    sys_test_mode,
    input logic                    hold_on_test,
    input logic                    hard_fault_s,
    input logic [       23:0]      mute_lead,
    input logic [N_RAILS-1:0][2:0] slot,
    input logic                    cmd_start,
    input logic                    cmd_power_down,
    input logic [N_RAILS-1:0]      rail_req,
    input logic [N_RAILS-1:0]      rail_en,
    input logic                    amp_mute,
    input logic [ N_CONV-1:0]      conv_rst_n
);
  localparam logic [2:0] ST_OFF = 3'd0;
  localparam logic [2:0] ST_ON = 3'd2;
  localparam logic [2:0] ST_DOWN = 3'd3;
  localparam logic [2:0] ST_FAULT_DOWN = 3'd4;
  localparam logic [2:0] ST_FAULT = 3'd5;
  localparam int unsigned NO_SLOT = 8;

  string fail_tag;
  initial begin
    string test_name;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unknown";
    fail_tag = $sformatf("FAIL %s: vc_rs_seq_checker", test_name);
  end

  longint unsigned violations = 0;
  longint unsigned held_edges = 0;
  longint unsigned enable_falls = 0;
  function automatic void violation(input string reason);
    violations++;
    if (violations <= 10) $display("%s %s at %0t", fail_tag, reason, $time);
  endfunction

  // Checks start at the edge after the first reset edge: before it every flop is random.
  logic checking = 1'b0;
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    checking <= rst_n && reset_seen;
  end

  // The hold as the specification defines it, from the block's inputs (not the design's flop).
  logic held = 1'b0;
  always_ff @(posedge clk) held <= sys_persist || (hold_on_test && sys_test_mode);

  // A hard fault seen by the sequencer may move the outputs in hold until its shutdown ends.
  logic hf_prev = 1'b0;
  logic hf_shutdown = 1'b0;
  wire  hf_rise = hard_fault_s && !hf_prev;
  always_ff @(posedge clk) begin
    hf_prev <= hard_fault_s;
    if (!rst_n) hf_shutdown <= 1'b0;
    else if (hf_rise) hf_shutdown <= 1'b1;
    else if (state == ST_OFF || state == ST_FAULT) hf_shutdown <= 1'b0;
  end

  a_state_legal :
  assert property (@(posedge clk) disable iff (!checking) state <= ST_FAULT)
  else violation($sformatf("illegal sequencer state %0d", state));

  a_no_change_in_hold :
  assert property (@(posedge clk) disable iff (!checking)
      held && !hf_rise && !hf_shutdown |=> $stable(
      rail_en
  ) && $stable(
      amp_mute
  ) && $stable(
      conv_rst_n
  ))
  else violation("an output changed while held, with no hard fault");

  // Mute lead: consecutive edges the mute has been sampled high, and the smallest MUTE_LEAD
  // seen over them (a value lowered during the lead applies at once).
  int unsigned mute_run = 0;
  logic [23:0] lead_min = '0;
  logic [N_RAILS-1:0] en_prev = '0;
  logic [2:0] state_prev = ST_OFF;
  // Enables that fell at the previous edge.
  wire [N_RAILS-1:0] falling = en_prev & ~rail_en;

  always_ff @(posedge clk) begin
    if (checking) begin
      if (held) held_edges++;
      if (falling != 0) begin
        enable_falls++;
        if (!amp_mute || mute_run < 32'(lead_min) + 1) begin
          violation($sformatf(
                    "enable fell %0d cycles after the mute (MUTE_LEAD %0d)",
                    amp_mute ? mute_run : 0,
                    lead_min
                    ));
        end
        if (state_prev != ST_DOWN && state_prev != ST_FAULT_DOWN) begin
          violation($sformatf("enable fell in state %0d, not in a shutdown", state_prev));
        end
      end
    end
    if (!rst_n) begin
      mute_run <= 0;
      lead_min <= mute_lead;
    end else if (amp_mute) begin
      mute_run <= mute_run + 1;
      lead_min <= (mute_run == 0 || mute_lead < lead_min) ? mute_lead : lead_min;
    end else begin
      mute_run <= 0;
      lead_min <= mute_lead;
    end
    en_prev <= rail_en;
    state_prev <= state;
  end

  // ---- Shutdown order ---------------------------------------------------------------------------
  // A shutdown drops, slot by slot from the highest, the rails it still has to drop, each slot's
  // membership read at the edge its delay begins: the edge the mute lead ends for the first slot,
  // the edge that drops a slot for the next. The walk below follows the specification from the
  // block's inputs and the sequencer's state; it runs one edge late, so that at edge e + 1 it
  // sees what edge e did (state, enables) beside what the sequencer read at edge e.

  // The highest slot that holds a rail of rail_set (NO_SLOT for none).
  function automatic int unsigned highest_slot(input logic [N_RAILS-1:0] rail_set,
                                               input logic [N_RAILS-1:0][2:0] slots);
    int unsigned highest = NO_SLOT;
    for (int r = 0; r < N_RAILS; r++) begin
      if (rail_set[r] && (highest == NO_SLOT || 32'(slots[r]) > highest)) highest = 32'(slots[r]);
    end
    return highest;
  endfunction

  function automatic logic [N_RAILS-1:0] rails_of_slot(input logic [N_RAILS-1:0] rail_set,
                                                       input logic [N_RAILS-1:0][2:0] slots,
                                                       input int unsigned slot_number);
    logic [N_RAILS-1:0] rails;
    for (int r = 0; r < N_RAILS; r++) rails[r] = rail_set[r] && 32'(slots[r]) == slot_number;
    return rails;
  endfunction

  // What the sequencer read at the previous edge (req: the block's registered requests).
  logic rst_n_read = 1'b0;
  logic held_read = 1'b0;
  logic hf_rise_read = 1'b0;
  logic cmd_power_down_read = 1'b0;
  logic cmd_start_read = 1'b0;
  logic [23:0] mute_lead_read = '0;
  logic [N_RAILS-1:0][2:0] slot_read = '0;
  logic [N_RAILS-1:0][2:0] slot_read_prev = '0;
  logic [N_RAILS-1:0] req = '0;
  logic [N_RAILS-1:0] req_read = '0;

  // The walk after the previous edge. A POWER_DOWN written in a hold waits for its end unless a
  // START is written after it; a hard fault lets its shutdown run through a hold. The lead timer
  // counts as the phase timer does: not at a held edge, unless a hard fault runs the shutdown.
  logic pd_pending = 1'b0;
  logic through_hold = 1'b0;
  logic walking = 1'b0;
  logic in_lead = 1'b0;
  logic single_drop = 1'b0;
  int unsigned lead_timer = 0;
  logic [N_RAILS-1:0] todo = '0;
  logic [N_RAILS-1:0][2:0] begin_slot = '0;
  longint unsigned walk_slot_changes = 0;
  longint unsigned moved_falls = 0;

  always_ff @(posedge clk) begin
    logic [N_RAILS-1:0] expected;
    int unsigned expected_slot;
    logic frozen;
    logic pd_waiting;
    logic pd_taken;
    logic changed;
    logic was_shutdown;
    logic is_shutdown;
    logic single_start;
    // Edge e, the previous edge, read state_prev and en_prev and made state and rail_en.
    frozen = held_read && !through_hold;
    pd_waiting = cmd_power_down_read || (pd_pending && !cmd_start_read);
    pd_taken = pd_waiting && !held_read;
    changed = state != state_prev;
    was_shutdown = state_prev == ST_DOWN || state_prev == ST_FAULT_DOWN;
    is_shutdown = state == ST_DOWN || state == ST_FAULT_DOWN;
    // Only a drop in ON that no POWER_DOWN started is a single-rail drop.
    single_start = state_prev == ST_ON && state == ST_DOWN && !pd_taken;
    if (!rst_n_read) begin
      pd_pending <= 1'b0;
      through_hold <= 1'b0;
      walking <= 1'b0;
    end else begin
      pd_pending   <= held_read && pd_waiting;
      through_hold <= is_shutdown && (hf_rise_read || (through_hold && !changed));
      if (walking && slot_read != slot_read_prev) walk_slot_changes++;
      // A fall at the edge that ends the walk still belongs to it: judge it first.
      if (walking && falling != 0 && checking) begin
        expected_slot = highest_slot(todo, begin_slot);
        expected = rails_of_slot(todo, begin_slot, expected_slot);
        if (rails_of_slot(todo, slot_read, highest_slot(todo, slot_read)) != expected) begin
          moved_falls++;
        end
        if (in_lead) begin
          violation($sformatf("rails 0x%h fell before the mute lead ended", falling));
        end else if (expected == 0) begin
          violation($sformatf("rails 0x%h fell where the walk has no rail left to drop", falling));
        end else if (falling != expected) begin
          violation($sformatf(
                    "rails 0x%h fell where the walk drops rails 0x%h of slot %0d",
                    falling,
                    expected,
                    expected_slot
                    ));
        end
      end
      if (walking) todo <= todo & ~falling;
      if (changed && is_shutdown) begin
        // A shutdown starts at edge e with its lead; its rails are the enabled ones there.
        walking <= 1'b1;
        in_lead <= 1'b1;
        lead_timer <= 0;
        single_drop <= single_start;
        todo <= single_start ? en_prev & ~req_read : en_prev;
      end else if (changed && was_shutdown) begin
        if (walking && (todo & ~falling) != 0 && checking) begin
          violation($sformatf("the walk ended with rails 0x%h still to drop", todo & ~falling));
        end
        walking <= 1'b0;
      end else if (walking && single_drop && pd_taken) begin
        // POWER_DOWN during a single-rail drop: a full shutdown, its lead from edge e.
        in_lead <= 1'b1;
        lead_timer <= 0;
        single_drop <= 1'b0;
        todo <= en_prev;
      end else if (walking && !frozen) begin
        if (in_lead && lead_timer >= 32'(mute_lead_read)) begin
          in_lead <= 1'b0;
          begin_slot <= slot_read;
        end else if (in_lead) begin
          lead_timer <= lead_timer + 1;
        end else if (falling != 0) begin
          begin_slot <= slot_read;
        end
      end
    end
    rst_n_read <= rst_n;
    held_read <= held;
    hf_rise_read <= hf_rise;
    cmd_power_down_read <= cmd_power_down;
    cmd_start_read <= cmd_start;
    mute_lead_read <= mute_lead;
    slot_read <= slot;
    slot_read_prev <= slot_read;
    req <= rail_req;
    req_read <= req;
  end

  final begin
    $display("COVER rs_held_edges %0d", held_edges);
    $display("COVER rs_enable_falls %0d", enable_falls);
    $display("COVER rs_walk_slot_changes %0d", walk_slot_changes);
    $display("COVER rs_falls_slot_moved %0d", moved_falls);
  end
endmodule

bind vc_rail_seq vc_rs_seq_checker #(
    .N_RAILS(N_RAILS),
    .N_CONV (N_CONV)
) u_vc_rs_seq_checker (
    .clk           (sys_clk),
    .rst_n         (rst_n),
    .state         (u_stat_if.state),
    .sys_persist   (sys_persist),
    .sys_test_mode (sys_test_mode),
    .hold_on_test  (u_cfg_if.hold_on_test),
    .hard_fault_s  (hard_fault_s),
    .mute_lead     (u_cfg_if.mute_lead),
    .slot          (u_cfg_if.slot),
    .cmd_start     (u_cfg_if.cmd_start),
    .cmd_power_down(u_cfg_if.cmd_power_down),
    .rail_req      (rail_req),
    .rail_en       (rail_en),
    .amp_mute      (amp_mute),
    .conv_rst_n    (conv_rst_n)
);

// Bound checker of vc_rail_seq's sequencing: a legal state, no output change while held except by
// a hard-fault shutdown, the mute asserted at least MUTE_LEAD + 1 cycles before any enable falls,
// and enables falling only in a shutdown, one slot per edge, slots in descending order.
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
    input logic                    cmd_power_down,
    input logic [N_RAILS-1:0]      rail_en,
    input logic                    amp_mute,
    input logic [ N_CONV-1:0]      conv_rst_n
);
  localparam logic [2:0] ST_OFF = 3'd0;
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
  int unsigned last_slot = NO_SLOT;

  always_ff @(posedge clk) begin
    logic [N_RAILS-1:0] falling;
    int unsigned fall_slot;
    falling = en_prev & ~rail_en;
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
        fall_slot = NO_SLOT;
        for (int r = 0; r < N_RAILS; r++) begin
          if (falling[r]) begin
            if (fall_slot == NO_SLOT) fall_slot = 32'(slot[r]);
            else if (fall_slot != 32'(slot[r])) violation("rails of two slots fell on one edge");
          end
        end
        if (fall_slot >= last_slot) begin
          violation($sformatf(
                    "slot %0d dropped after slot %0d in one shutdown", fall_slot, last_slot));
        end
      end
    end
    // One shutdown's walk. A fall seen here happened at the previous edge; a state change seen
    // here happened at that edge too (the end of a walk, or the start of one, which drops
    // nothing), and a POWER_DOWN strobe starts a new walk at this edge: each ends the walk.
    if (state != state_prev || cmd_power_down) last_slot <= NO_SLOT;
    else if (falling != 0) last_slot <= fall_slot;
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

  final begin
    $display("COVER rs_held_edges %0d", held_edges);
    $display("COVER rs_enable_falls %0d", enable_falls);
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
    .cmd_power_down(u_cfg_if.cmd_power_down),
    .rail_en       (rail_en),
    .amp_mute      (amp_mute),
    .conv_rst_n    (conv_rst_n)
);

// Rail sequencer: one phase timer, a slot walk for power-up and shutdown,
// and the tail (converter release, mute settle); it honors the hold, takes
// commands and per-rail requests, and reports fault events to the log.
module vc_rs_seq
  import vc_rs_pkg::*;
#(
    parameter int unsigned N_RAILS = 6,
    parameter int unsigned N_CONV = 2,
    parameter bit AUTO_START = 1'b1
) (
    input  logic                           clk,
    input  logic                           rst_n,
           vc_rs_cfg_if.seq                cfg,
           vc_rs_stat_if.seq               stat,
    input  logic             [N_RAILS-1:0] pg_good,
    input  logic                           warm_n_s,
    input  logic                           hard_fault_s,
    input  logic                           sys_persist,
    input  logic                           sys_test_mode,
    input  logic             [N_RAILS-1:0] rail_req,
    output logic             [N_RAILS-1:0] rail_en,
    output logic                           amp_mute,
    output logic             [ N_CONV-1:0] conv_rst_n
);

  typedef logic [N_RAILS-1:0] rail_set_t;
  typedef logic [N_RAILS-1:0][SLOT_W-1:0] rail_slots_t;

  // Phase within a state: UP walks DELAY, PGOOD per slot; a shutdown runs
  // LEAD, then DELAY per slot; ON runs the tail CONV, SETTLE, DONE.
  typedef enum logic [2:0] {
    PH_IDLE   = 3'd0,
    PH_DELAY  = 3'd1,
    PH_PGOOD  = 3'd2,
    PH_LEAD   = 3'd3,
    PH_CONV   = 3'd4,
    PH_SETTLE = 3'd5,
    PH_DONE   = 3'd6
  } phase_e;

  // The rails of set that sit in its lowest (ascending) or highest slot.
  function automatic rail_set_t first_slot(rail_set_t set,  // rails still to walk
                                           rail_slots_t slots,  // RAIL_SLOT of every rail
                                           logic ascending);  // 1: power-up order
    logic      [N_SLOTS-1:0] occupied;
    logic      [ SLOT_W-1:0] chosen;
    rail_set_t               members;
    occupied = '0;
    for (int rail = 0; rail < int'(N_RAILS); rail++) begin
      if (set[rail]) begin
        occupied[slots[rail]] = 1'b1;
      end
    end
    chosen = '0;
    for (int slot = 0; slot < int'(N_SLOTS); slot++) begin
      if (ascending && occupied[N_SLOTS-1-slot]) begin
        chosen = SLOT_W'(N_SLOTS - 1 - slot);
      end else if (!ascending && occupied[slot]) begin
        chosen = SLOT_W'(slot);
      end
    end
    for (int rail = 0; rail < int'(N_RAILS); rail++) begin
      members[rail] = set[rail] && (slots[rail] == chosen);
    end
    return members;
  endfunction

  function automatic logic [RAIL_IDX_W-1:0] lowest_rail(rail_set_t set);
    logic [RAIL_IDX_W-1:0] index;
    index = '0;
    for (int rail = int'(N_RAILS) - 1; rail >= 0; rail--) begin
      if (set[rail]) begin
        index = RAIL_IDX_W'(rail);
      end
    end
    return index;
  endfunction

  // ------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------
  rail_set_t                  req_q;
  logic                       held_q;
  logic                       held_prev_q;
  rail_set_t                  pg_prev_q;
  logic                       hard_prev_q;
  logic                       warm_prev_q;

  rs_state_e                  state_q;
  rs_state_e                  state_d;
  phase_e                     phase_q;
  phase_e                     phase_d;
  logic      [   TIMER_W-1:0] timer_q;
  logic      [   TIMER_W-1:0] timer_d;
  rail_set_t                  todo_q;
  rail_set_t                  todo_d;
  rail_set_t                  slot_set_q;
  rail_set_t                  slot_set_d;
  rail_set_t                  raise_q;
  rail_set_t                  raise_d;
  rail_set_t                  armed_q;
  rail_set_t                  armed_d;
  logic                       partial_q;
  logic                       partial_d;
  logic                       through_hold_q;
  logic                       through_hold_d;
  logic                       start_pend_q;
  logic                       pdown_pend_q;
  logic                       clear_pend_q;
  logic                       warm_pend_q;

  rail_set_t                  rail_en_q;
  rail_set_t                  rail_en_d;
  logic                       amp_mute_q;
  logic                       amp_mute_d;
  logic      [    N_CONV-1:0] conv_rst_n_q;
  logic      [    N_CONV-1:0] conv_rst_n_d;
  logic                       up_done_q;
  logic                       up_done_d;
  logic                       down_done_q;
  logic                       down_done_d;

  logic                       ev_valid_q;
  rs_cause_e                  ev_cause_q;
  logic      [RAIL_IDX_W-1:0] ev_rail_q;
  logic                       ev_held_q;
  logic                       ev_acted_q;
  logic                       ev_lost_q;

  // ------------------------------------------------------------------
  // Conditions, all from flops: every wait compares the one phase timer
  // ------------------------------------------------------------------
  rail_set_t                  delay_reached;
  rail_set_t                  timeout_reached;
  logic                       delay_done;
  logic                       slot_good;
  logic                       lead_done;
  logic                       conv_done;
  logic                       settle_done;
  rail_set_t                  drop_set;
  rail_set_t                  raise_set;
  rail_set_t                  next_todo;
  logic      [    N_CONV-1:0] conv_ready;
  logic      [    N_CONV-1:0] conv_touched;

  for (genvar rail = 0; rail < N_RAILS; rail++) begin : g_rail_cmp
    assign delay_reached[rail]   = (timer_q >= cfg.delay[rail]);
    assign timeout_reached[rail] = (timer_q >= cfg.timeout[rail]);
  end

  assign delay_done  = &(delay_reached | ~slot_set_q);
  assign slot_good   = &(pg_good | ~slot_set_q);
  assign lead_done   = (timer_q >= cfg.mute_lead);
  assign conv_done   = (timer_q >= cfg.conv_delay);
  assign settle_done = (timer_q >= cfg.mute_settle);
  assign drop_set    = rail_en_q & ~req_q;
  assign raise_set   = req_q & ~rail_en_q;
  assign next_todo   = todo_q & ~slot_set_q;

  // A converter is released once all its rails are enabled and good; a
  // drop asserts the resets of the converters whose rails it meets.
  for (genvar conv = 0; conv < N_CONV; conv++) begin : g_conv_map
    assign conv_ready[conv]   = ((cfg.conv_map[conv] & ~(rail_en_q & pg_good)) == '0);
    assign conv_touched[conv] = ((cfg.conv_map[conv] & drop_set) != '0);
  end

  // ------------------------------------------------------------------
  // Hold, commands and warm reset
  // ------------------------------------------------------------------
  logic frozen;
  logic hold_end;
  logic acting;
  logic take_start;
  logic take_power_down;
  logic take_clear;
  logic eff_start;
  logic eff_power_down;
  logic eff_clear;
  logic warm_act;
  logic warm_rise;

  // A hard-fault shutdown runs its waits through the hold; nothing else does.
  assign frozen = held_q && !through_hold_q;
  assign hold_end = held_prev_q && !held_q;
  // States where a fault starts a shutdown: UP and ON, single-rail changes
  // included.
  assign acting = (state_q == RS_UP) || (state_q == RS_ON) || (state_q == RS_DOWN && partial_q);

  // The last of START and POWER_DOWN written wins; POWER_DOWN wins a tie.
  assign eff_power_down = cfg.cmd_power_down || (pdown_pend_q && !cfg.cmd_start);
  assign eff_start = !cfg.cmd_power_down && (cfg.cmd_start || start_pend_q);
  assign eff_clear = cfg.cmd_clear || clear_pend_q;
  // Hard-fault interlock: a START seen while the synchronized hard fault is
  // high is dropped, so no power-up starts into a standing fault. The other
  // ways into UP (a raise in ON or after a single-rail drop) need no gate:
  // those states see the level high only at its rising edge, and that edge
  // starts FAULT_DOWN, which wins over everything else.
  assign take_start = eff_start && !held_q && !hard_fault_s;
  assign take_power_down = eff_power_down && !held_q;
  assign take_clear = eff_clear && !held_q;

  assign warm_act = !held_q && (!warm_n_s || warm_pend_q);
  assign warm_rise = !held_q && warm_n_s && !warm_prev_q;

  // ------------------------------------------------------------------
  // Fault events: edges of the inputs, one logged per edge by priority
  // ------------------------------------------------------------------
  logic                       hard_rise;
  rail_set_t                  pg_loss;
  rail_set_t                  timeout_ev;
  logic                       any_pg_loss;
  logic                       any_timeout;
  logic                       multi_pg_loss;
  logic                       fault_start;
  logic                       walk_end;
  logic                       ev_valid_d;
  rs_cause_e                  ev_cause_d;
  logic      [RAIL_IDX_W-1:0] ev_rail_d;
  logic                       ev_lost_d;

  assign hard_rise = hard_fault_s && !hard_prev_q;
  // The hold-end check catches a loss that the hold kept from acting.
  assign pg_loss = armed_q & ~pg_good & (pg_prev_q | {N_RAILS{hold_end && acting}});
  assign timeout_ev = (state_q == RS_UP && phase_q == PH_PGOOD && !frozen) ?
      (slot_set_q & ~pg_good & timeout_reached) : '0;
  assign any_pg_loss = |pg_loss;
  assign any_timeout = |timeout_ev;
  assign multi_pg_loss = ((pg_loss & (pg_loss - 1'b1)) != '0);

  assign fault_start = acting && (hard_rise || (any_pg_loss && !frozen) || any_timeout);

  assign ev_valid_d = hard_rise || any_pg_loss || any_timeout;
  assign ev_lost_d = (hard_rise && (any_pg_loss || any_timeout)) || multi_pg_loss
                  || (any_pg_loss && any_timeout);

  always_comb begin
    if (hard_rise) begin
      ev_cause_d = CAUSE_HARD_FAULT;
      ev_rail_d  = '0;
    end else if (any_pg_loss) begin
      ev_cause_d = CAUSE_PG_LOSS;
      ev_rail_d  = lowest_rail(pg_loss);
    end else if (any_timeout) begin
      ev_cause_d = CAUSE_TIMEOUT;
      ev_rail_d  = lowest_rail(timeout_ev);
    end else begin
      ev_cause_d = CAUSE_NONE;
      ev_rail_d  = '0;
    end
  end

  // ------------------------------------------------------------------
  // Sequencer
  // ------------------------------------------------------------------
  always_comb begin
    state_d        = state_q;
    phase_d        = phase_q;
    timer_d        = frozen ? timer_q : ((timer_q == '1) ? timer_q : timer_q + 1'b1);
    todo_d         = todo_q;
    slot_set_d     = slot_set_q;
    raise_d        = raise_q;
    armed_d        = armed_q;
    partial_d      = partial_q;
    through_hold_d = through_hold_q;
    rail_en_d      = rail_en_q;
    amp_mute_d     = amp_mute_q;
    conv_rst_n_d   = conv_rst_n_q;
    up_done_d      = 1'b0;
    down_done_d    = 1'b0;
    walk_end       = 1'b0;

    // A hard fault frees a shutdown that is already running from the hold.
    if (hard_rise && (state_q == RS_FAULT_DOWN || (state_q == RS_DOWN && !partial_q))) begin
      through_hold_d = 1'b1;
    end

    if (fault_start) begin
      // Shutdown over every enabled rail; mute and resets at this edge.
      state_d        = RS_FAULT_DOWN;
      phase_d        = PH_LEAD;
      timer_d        = '0;
      todo_d         = rail_en_q;
      slot_set_d     = '0;
      raise_d        = '0;
      partial_d      = 1'b0;
      through_hold_d = hard_rise;
      amp_mute_d     = 1'b1;
      conv_rst_n_d   = '0;
    end else if (!frozen) begin
      unique case (state_q)
        RS_OFF: begin
          if (take_start) begin
            if (req_q == '0) begin
              state_d   = RS_ON;
              phase_d   = PH_CONV;
              timer_d   = '0;
              up_done_d = 1'b1;
            end else begin
              state_d    = RS_UP;
              phase_d    = PH_DELAY;
              timer_d    = '0;
              todo_d     = req_q;
              slot_set_d = first_slot(req_q, cfg.slot, 1'b1);
              amp_mute_d = 1'b1;
            end
          end
        end

        RS_UP: begin
          if (take_power_down) begin
            state_d      = RS_DOWN;
            phase_d      = PH_LEAD;
            timer_d      = '0;
            todo_d       = rail_en_q;
            slot_set_d   = '0;
            raise_d      = '0;
            partial_d    = 1'b0;
            amp_mute_d   = 1'b1;
            conv_rst_n_d = '0;
          end else if (phase_q == PH_DELAY) begin
            if (delay_done) begin
              rail_en_d = rail_en_q | slot_set_q;
              phase_d   = PH_PGOOD;
              timer_d   = '0;
            end
          end else if (slot_good) begin
            armed_d = armed_q | slot_set_q;
            todo_d  = next_todo;
            timer_d = '0;
            if (next_todo == '0) begin
              state_d   = RS_ON;
              phase_d   = PH_CONV;
              up_done_d = 1'b1;
            end else begin
              phase_d    = PH_DELAY;
              slot_set_d = first_slot(next_todo, cfg.slot, 1'b1);
            end
          end
        end

        RS_ON: begin
          if (take_power_down) begin
            state_d      = RS_DOWN;
            phase_d      = PH_LEAD;
            timer_d      = '0;
            todo_d       = rail_en_q;
            slot_set_d   = '0;
            raise_d      = '0;
            partial_d    = 1'b0;
            amp_mute_d   = 1'b1;
            conv_rst_n_d = '0;
          end else if (drop_set != '0) begin
            // Single-rail drop first; the raise (if any) follows it.
            state_d      = RS_DOWN;
            phase_d      = PH_LEAD;
            timer_d      = '0;
            todo_d       = drop_set;
            slot_set_d   = '0;
            raise_d      = raise_set;
            partial_d    = 1'b1;
            amp_mute_d   = 1'b1;
            conv_rst_n_d = conv_rst_n_q & ~conv_touched;
          end else if (raise_set != '0) begin
            state_d    = RS_UP;
            phase_d    = PH_DELAY;
            timer_d    = '0;
            todo_d     = raise_set;
            slot_set_d = first_slot(raise_set, cfg.slot, 1'b1);
            amp_mute_d = 1'b1;
          end else if (phase_q == PH_CONV) begin
            if (conv_done) begin
              conv_rst_n_d = conv_rst_n_q | conv_ready;
              phase_d      = PH_SETTLE;
              timer_d      = '0;
            end
          end else if (phase_q == PH_SETTLE) begin
            if (settle_done) begin
              amp_mute_d = 1'b0;
              phase_d    = PH_DONE;
            end
          end
        end

        RS_DOWN, RS_FAULT_DOWN: begin
          if (state_q == RS_DOWN && partial_q && take_power_down) begin
            // POWER_DOWN during a single-rail drop: full shutdown from here.
            phase_d      = PH_LEAD;
            timer_d      = '0;
            todo_d       = rail_en_q;
            slot_set_d   = '0;
            raise_d      = '0;
            partial_d    = 1'b0;
            amp_mute_d   = 1'b1;
            conv_rst_n_d = '0;
          end else if (phase_q == PH_LEAD) begin
            if (lead_done) begin
              phase_d    = PH_DELAY;
              timer_d    = '0;
              slot_set_d = first_slot(todo_q, cfg.slot, 1'b0);
              walk_end   = (todo_q == '0);
            end
          end else if (delay_done) begin
            rail_en_d  = rail_en_q & ~slot_set_q;
            armed_d    = armed_q & ~slot_set_q;
            todo_d     = next_todo;
            timer_d    = '0;
            slot_set_d = first_slot(next_todo, cfg.slot, 1'b0);
            walk_end   = (next_todo == '0);
          end

          // The edge that drops the lowest slot (or ends an empty lead)
          // ends the walk.
          if (walk_end) begin
            through_hold_d = 1'b0;
            if (state_q == RS_FAULT_DOWN) begin
              state_d = RS_FAULT;
              phase_d = PH_IDLE;
            end else if (!partial_q) begin
              state_d     = RS_OFF;
              phase_d     = PH_IDLE;
              down_done_d = 1'b1;
            end else if (raise_q != '0) begin
              state_d    = RS_UP;
              phase_d    = PH_DELAY;
              todo_d     = raise_q;
              slot_set_d = first_slot(raise_q, cfg.slot, 1'b1);
              raise_d    = '0;
              partial_d  = 1'b0;
            end else begin
              state_d   = RS_ON;
              phase_d   = PH_CONV;
              partial_d = 1'b0;
            end
          end
        end

        RS_FAULT: begin
          if (take_clear) begin
            state_d = RS_OFF;
          end
        end

        default: begin
          state_d = RS_OFF;
          phase_d = PH_IDLE;
        end
      endcase
    end

    // Warm reset: mute and converter resets, and the tail held at its start.
    if (warm_act) begin
      amp_mute_d   = 1'b1;
      conv_rst_n_d = '0;
    end
    if ((warm_act || warm_rise) && state_d == RS_ON) begin
      phase_d = PH_CONV;
      timer_d = '0;
    end
  end

  // Input stage: loads in reset too, so the first edge after reset sees the
  // requests sampled at the last reset edge (AUTO_START powers them).
  always_ff @(posedge clk) begin
    req_q  <= rail_req;
    held_q <= sys_persist || (cfg.hold_on_test && sys_test_mode);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_prev_q    <= 1'b0;
      pg_prev_q      <= '0;
      hard_prev_q    <= 1'b0;
      warm_prev_q    <= 1'b1;
      state_q        <= RS_OFF;
      phase_q        <= PH_IDLE;
      timer_q        <= '0;
      todo_q         <= '0;
      slot_set_q     <= '0;
      raise_q        <= '0;
      armed_q        <= '0;
      partial_q      <= 1'b0;
      through_hold_q <= 1'b0;
      start_pend_q   <= AUTO_START;
      pdown_pend_q   <= 1'b0;
      clear_pend_q   <= 1'b0;
      warm_pend_q    <= 1'b0;
      rail_en_q      <= '0;
      amp_mute_q     <= 1'b1;
      conv_rst_n_q   <= '0;
      up_done_q      <= 1'b0;
      down_done_q    <= 1'b0;
      ev_valid_q     <= 1'b0;
      ev_cause_q     <= CAUSE_NONE;
      ev_rail_q      <= '0;
      ev_held_q      <= 1'b0;
      ev_acted_q     <= 1'b0;
      ev_lost_q      <= 1'b0;
    end else begin
      held_prev_q    <= held_q;
      pg_prev_q      <= pg_good;
      hard_prev_q    <= hard_fault_s;
      warm_prev_q    <= warm_n_s;
      state_q        <= state_d;
      phase_q        <= phase_d;
      timer_q        <= timer_d;
      todo_q         <= todo_d;
      slot_set_q     <= slot_set_d;
      raise_q        <= raise_d;
      armed_q        <= armed_d;
      partial_q      <= partial_d;
      through_hold_q <= through_hold_d;
      // Commands wait while held; otherwise taken or dropped at this edge.
      start_pend_q   <= held_q && eff_start;
      pdown_pend_q   <= held_q && eff_power_down;
      clear_pend_q   <= held_q && eff_clear;
      warm_pend_q    <= held_q && (warm_pend_q || !warm_n_s);
      rail_en_q      <= rail_en_d;
      amp_mute_q     <= amp_mute_d;
      conv_rst_n_q   <= conv_rst_n_d;
      up_done_q      <= up_done_d;
      down_done_q    <= down_done_d;
      ev_valid_q     <= ev_valid_d;
      ev_cause_q     <= ev_cause_d;
      ev_rail_q      <= ev_rail_d;
      ev_held_q      <= held_q;
      ev_acted_q     <= fault_start;
      ev_lost_q      <= ev_lost_d;
    end
  end

  assign rail_en           = rail_en_q;
  assign amp_mute          = amp_mute_q;
  assign conv_rst_n        = conv_rst_n_q;

  assign stat.state        = state_q;
  assign stat.held         = held_q;
  assign stat.warm_pending = warm_pend_q;
  assign stat.rail_en      = rail_en_q;
  assign stat.amp_mute     = amp_mute_q;
  assign stat.conv_rst_n   = conv_rst_n_q;
  assign stat.ev_valid     = ev_valid_q;
  assign stat.ev_cause     = ev_cause_q;
  assign stat.ev_rail      = ev_rail_q;
  assign stat.ev_held      = ev_held_q;
  assign stat.ev_acted     = ev_acted_q;
  assign stat.ev_lost      = ev_lost_q;
  assign stat.up_done      = up_done_q;
  assign stat.down_done    = down_done_q;

endmodule

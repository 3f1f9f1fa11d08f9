// Cycle-exact reference model of vc_rail_seq written from its specification: reset synchronizer,
// input synchronizers and power-good filters, the sequencer (states, phase timer, slot walk,
// tail, faults, hold, warm reset, per-rail requests) and the APB register map with the fault log.
package vc_rs_ref_pkg;

  localparam int unsigned MAX_RAILS = 8;
  localparam int unsigned MAX_CONV = 4;
  localparam int unsigned MAX_LOG = 8;
  localparam int unsigned TIMER_MAX = 24'hFF_FFFF;
  localparam logic [31:0] ID_VALUE = 32'h5253_0100;

  localparam int unsigned ST_OFF = 0;
  localparam int unsigned ST_UP = 1;
  localparam int unsigned ST_ON = 2;
  localparam int unsigned ST_DOWN = 3;
  localparam int unsigned ST_FAULT_DOWN = 4;
  localparam int unsigned ST_FAULT = 5;

  localparam int unsigned CAUSE_TIMEOUT = 1;
  localparam int unsigned CAUSE_PG_LOSS = 2;
  localparam int unsigned CAUSE_HARD_FAULT = 3;

  // Phases of the running wait: slot delay or power-good wait (UP), mute lead or slot delay
  // (shutdown), converter delay, mute settle or finished (tail in ON).
  localparam int unsigned PH_DELAY = 0;
  localparam int unsigned PH_PGWAIT = 1;
  localparam int unsigned PH_LEAD = 2;
  localparam int unsigned PH_DROP = 3;
  localparam int unsigned PH_CONV = 4;
  localparam int unsigned PH_SETTLE = 5;
  localparam int unsigned PH_DONE = 6;

  localparam int unsigned CMD_NONE = 0;
  localparam int unsigned CMD_START = 1;
  localparam int unsigned CMD_POWER_DOWN = 2;

  typedef struct packed {
    bit        por_n;
    bit        warm_rst_n;
    bit        sys_persist;
    bit        sys_test_mode;
    bit [7:0]  rail_req;
    bit [7:0]  rail_pgood;
    bit        hard_fault;
    bit        psel;
    bit        penable;
    bit        pwrite;
    bit [11:0] paddr;
    bit [31:0] pwdata;
  } rs_in_t;

  // Every flop of the block as the specification describes it.
  typedef struct {
    // reset synchronizer and input synchronizers
    bit rst_meta, rst_sync;
    bit [7:0] pg_meta, pg_sync;
    bit hf_meta, hf_sync, warm_meta, warm_sync;
    // power-good filters
    bit [7:0] pg_good;
    bit [7:0][16:0] filt_count;
    // input stage
    bit held;
    bit [7:0] req;
    // sequencer
    int unsigned state;
    int unsigned phase;
    int unsigned timer;
    int slot_ptr;  // the slot being walked (UP or a shutdown)
    bit [7:0] slot_rails;
    bit [7:0] todo;
    bit [7:0] raise_set;
    bit single;
    bit [7:0] armed;
    bit [7:0] pg_prev;
    bit hf_prev, warm_prev, held_prev;
    bit hf_through;
    bit warm_pending;
    int unsigned pend_cmd;
    bit pend_clear;
    bit auto_cmd;
    bit [7:0] rail_en;
    bit amp_mute;
    bit [3:0] conv_rst_n;
    bit ev_valid;
    int unsigned ev_cause;
    int unsigned ev_rail;
    bit ev_held, ev_acted, ev_lost;
    bit up_done, down_done;
    // registers
    bit cmd_start, cmd_power_down, cmd_clear;
    bit lock, hold_on_test;
    bit [3:0] irq_en, irq_st;
    bit irq;
    bit [23:0] mute_lead, mute_settle, conv_delay;
    bit [3:0][7:0] conv_map;
    bit [7:0][2:0] rail_slot;
    bit [7:0][23:0] rail_delay, rail_timeout;
    bit [7:0][15:0] rail_filter;
    bit [7:0][31:0] log_entry;
    int unsigned log_count;
    bit [7:0] seq_num;
    bit overflow;
    bit [31:0] prdata;
    bit pslverr;
  } rs_flops_t;

  class vc_rs_ref;
    int unsigned n_rails, n_conv, log_depth;
    bit auto_start;
    int unsigned delay_reset, timeout_reset, filter_reset;
    int unsigned mute_lead_reset, mute_settle_reset, conv_delay_reset;
    bit [7:0] rail_mask;
    rs_flops_t f;
    // Down_done at the end of a single-rail drop that returns to ON (specification reading).
    bit down_done_on_single_drop = 1'b0;

    function new(int unsigned n_rails, int unsigned n_conv, int unsigned log_depth, bit auto_start,
                 int unsigned delay_reset, int unsigned timeout_reset, int unsigned filter_reset,
                 int unsigned mute_lead_reset, int unsigned mute_settle_reset,
                 int unsigned conv_delay_reset);
      this.n_rails = n_rails;
      this.n_conv = n_conv;
      this.log_depth = log_depth;
      this.auto_start = auto_start;
      this.delay_reset = delay_reset;
      this.timeout_reset = timeout_reset;
      this.filter_reset = filter_reset;
      this.mute_lead_reset = mute_lead_reset;
      this.mute_settle_reset = mute_settle_reset;
      this.conv_delay_reset = conv_delay_reset;
      rail_mask = 8'((1 << n_rails) - 1);
      apply_reset(f);
      f.rst_meta = 1'b0;
      f.rst_sync = 1'b0;
    endfunction

    // Values every control flop takes at an edge in reset (the input stage is loaded apart).
    function automatic void apply_reset(ref rs_flops_t n);
      n.pg_meta = '0;
      n.pg_sync = '0;
      n.hf_meta = 1'b0;
      n.hf_sync = 1'b0;
      n.warm_meta = 1'b1;
      n.warm_sync = 1'b1;
      n.pg_good = '0;
      n.filt_count = '0;
      n.state = ST_OFF;
      n.phase = PH_DONE;
      n.timer = 0;
      n.slot_ptr = 0;
      n.slot_rails = '0;
      n.todo = '0;
      n.raise_set = '0;
      n.single = 1'b0;
      n.armed = '0;
      n.pg_prev = '0;
      n.hf_prev = 1'b0;
      n.warm_prev = 1'b1;
      n.held_prev = 1'b0;
      n.hf_through = 1'b0;
      n.warm_pending = 1'b0;
      n.pend_cmd = CMD_NONE;
      n.pend_clear = 1'b0;
      n.auto_cmd = auto_start;
      n.rail_en = '0;
      n.amp_mute = 1'b1;
      n.conv_rst_n = '0;
      n.ev_valid = 1'b0;
      n.ev_cause = 0;
      n.ev_rail = 0;
      n.ev_held = 1'b0;
      n.ev_acted = 1'b0;
      n.ev_lost = 1'b0;
      n.up_done = 1'b0;
      n.down_done = 1'b0;
      n.cmd_start = 1'b0;
      n.cmd_power_down = 1'b0;
      n.cmd_clear = 1'b0;
      n.lock = 1'b0;
      n.hold_on_test = 1'b1;
      n.irq_en = '0;
      n.irq_st = '0;
      n.irq = 1'b0;
      n.mute_lead = 24'(mute_lead_reset);
      n.mute_settle = 24'(mute_settle_reset);
      n.conv_delay = 24'(conv_delay_reset);
      for (int c = 0; c < MAX_CONV; c++) n.conv_map[c] = (c < n_conv) ? rail_mask : 8'h00;
      for (int r = 0; r < MAX_RAILS; r++) begin
        n.rail_slot[r] = 3'(r);
        n.rail_delay[r] = 24'(delay_reset);
        n.rail_timeout[r] = 24'(timeout_reset);
        n.rail_filter[r] = 16'(filter_reset);
      end
      n.log_count = 0;
      n.seq_num = '0;
      n.overflow = 1'b0;
      n.prdata = '0;
      n.pslverr = 1'b0;
    endfunction

    // ---- outputs (flops) --------------------------------------------------------------------
    function automatic bit [7:0] out_rail_en();
      return f.rail_en & rail_mask;
    endfunction
    function automatic bit out_amp_mute();
      return f.amp_mute;
    endfunction
    function automatic bit [3:0] out_conv_rst_n();
      return f.conv_rst_n & 4'((1 << n_conv) - 1);
    endfunction
    function automatic bit out_irq();
      return f.irq;
    endfunction
    function automatic bit [31:0] out_prdata();
      return f.prdata;
    endfunction
    function automatic bit out_pslverr();
      return f.pslverr;
    endfunction
    function automatic bit in_reset();
      return !f.rst_sync;
    endfunction

    // ---- walk steps -------------------------------------------------------------------------
    function automatic int unsigned slot_delay(input rs_flops_t c, bit [7:0] rails);
      int unsigned longest = 0;
      for (int r = 0; r < n_rails; r++) begin
        if (rails[r] && c.rail_delay[r] > longest) longest = c.rail_delay[r];
      end
      return longest;
    endfunction

    // Lowest slot holding a rail of `rails` by RAIL_SLOT as read at this edge, or -1. The UP walk
    // goes on there, so a rail still to enable that RAIL_SLOT moved below the slot just walked
    // (or into it) is enabled next (specification, Power-up (UP)).
    function automatic int next_slot_up(input rs_flops_t c, bit [7:0] rails);
      for (int s = 0; s < 8; s++) begin
        for (int r = 0; r < n_rails; r++) if (rails[r] && c.rail_slot[r] == s) return s;
      end
      return -1;
    endfunction

    // Highest slot holding a rail of `rails` by RAIL_SLOT as read at this edge, or -1: a rail
    // still to drop that RAIL_SLOT moved above the slot just walked is dropped next.
    function automatic int next_slot_down(input rs_flops_t c, bit [7:0] rails);
      for (int s = 7; s >= 0; s--) begin
        for (int r = 0; r < n_rails; r++) if (rails[r] && c.rail_slot[r] == s) return s;
      end
      return -1;
    endfunction

    function automatic bit [7:0] rails_in_slot(input rs_flops_t c, bit [7:0] rails, int s);
      bit [7:0] result = '0;
      for (int r = 0; r < n_rails; r++) result[r] = rails[r] && (c.rail_slot[r] == s);
      return result;
    endfunction

    function automatic int unsigned timer_inc(int unsigned value);
      return (value >= TIMER_MAX) ? TIMER_MAX : value + 1;
    endfunction

    // Begin the delay of the next slot of an UP walk at this edge; true if there was one. The
    // slot's rails are fixed here: the rails still to enable that RAIL_SLOT puts in it now.
    function automatic bit up_next_slot(input rs_flops_t c, ref rs_flops_t n);
      int s = next_slot_up(c, n.todo);
      if (s < 0) return 1'b0;
      n.slot_ptr   = s;
      n.slot_rails = rails_in_slot(c, n.todo, s);
      n.todo &= ~n.slot_rails;
      n.phase = PH_DELAY;
      n.timer = 0;
      return 1'b1;
    endfunction

    // The same for a shutdown's walk, over the rails still to drop.
    function automatic bit down_next_slot(input rs_flops_t c, ref rs_flops_t n);
      int s = next_slot_down(c, n.todo);
      if (s < 0) return 1'b0;
      n.slot_ptr   = s;
      n.slot_rails = rails_in_slot(c, n.todo, s);
      n.todo &= ~n.slot_rails;
      n.phase = PH_DROP;
      n.timer = 0;
      return 1'b1;
    endfunction

    function automatic void begin_tail(ref rs_flops_t n);
      n.phase = PH_CONV;
      n.timer = 0;
    endfunction

    // UP over `rails` from this edge (power-up or a single-rail raise).
    function automatic void begin_up(input rs_flops_t c, ref rs_flops_t n, input bit [7:0] rails,
                                     input bit single);
      n.state = ST_UP;
      n.single = single;
      n.todo = rails;
      n.amp_mute = 1'b1;
      void'(up_next_slot(c, n));
    endfunction

    function automatic void begin_shutdown(input rs_flops_t c, ref rs_flops_t n, input bit fault,
                                           input bit single, input bit [7:0] rails);
      n.state = fault ? ST_FAULT_DOWN : ST_DOWN;
      n.single = single;
      n.todo = rails;
      n.raise_set = single ? n.raise_set : '0;
      n.phase = PH_LEAD;
      n.timer = 0;
      n.amp_mute = 1'b1;
      for (int cv = 0; cv < n_conv; cv++) begin
        if (!single || (c.conv_map[cv] & rails) != 0) n.conv_rst_n[cv] = 1'b0;
      end
    endfunction

    // The walk of a shutdown ended at this edge.
    function automatic void end_shutdown(input rs_flops_t c, ref rs_flops_t n);
      n.hf_through = 1'b0;
      if (c.state == ST_FAULT_DOWN) begin
        n.state  = ST_FAULT;
        n.single = 1'b0;
      end else if (!c.single) begin
        n.state = ST_OFF;
        n.down_done = 1'b1;
      end else begin
        if (down_done_on_single_drop) n.down_done = 1'b1;
        if (c.raise_set != 0) begin
          begin_up(c, n, c.raise_set, 1'b1);
          n.raise_set = '0;
        end else begin
          n.state  = ST_ON;
          n.single = 1'b0;
          begin_tail(n);
        end
      end
    endfunction

    // ---- register map -----------------------------------------------------------------------
    typedef enum int {
      REG_NONE,
      REG_ID,
      REG_CTRL,
      REG_STATUS,
      REG_LOGSTAT,
      REG_IRQ_EN,
      REG_IRQ_ST,
      REG_MUTE_LEAD,
      REG_MUTE_SETTLE,
      REG_CONV_DELAY,
      REG_CONV_MAP,
      REG_LOG,
      REG_SLOT,
      REG_DELAY,
      REG_TIMEOUT,
      REG_FILTER
    } reg_e;

    function automatic reg_e decode(bit [11:0] addr, output int unsigned index);
      index = 0;
      if (addr[1:0] != 0) return REG_NONE;
      case (addr)
        12'h000: return REG_ID;
        12'h004: return REG_CTRL;
        12'h008: return REG_STATUS;
        12'h00C: return REG_LOGSTAT;
        12'h010: return REG_IRQ_EN;
        12'h014: return REG_IRQ_ST;
        12'h018: return REG_MUTE_LEAD;
        12'h01C: return REG_MUTE_SETTLE;
        12'h020: return REG_CONV_DELAY;
        default: ;
      endcase
      if (addr >= 12'h040 && addr < 12'h080) begin
        index = (addr - 12'h040) >> 2;
        return (index < n_conv) ? REG_CONV_MAP : REG_NONE;
      end
      if (addr >= 12'h080 && addr < 12'h100) begin
        index = (addr - 12'h080) >> 2;
        return (index < log_depth) ? REG_LOG : REG_NONE;
      end
      if (addr >= 12'h100 && addr < 12'h180) begin
        index = (addr - 12'h100) >> 4;
        if (index >= n_rails) return REG_NONE;
        case (addr[3:2])
          2'd0: return REG_SLOT;
          2'd1: return REG_DELAY;
          2'd2: return REG_TIMEOUT;
          default: return REG_FILTER;
        endcase
      end
      return REG_NONE;
    endfunction

    function automatic bit is_config(reg_e kind);
      return kind inside {REG_MUTE_LEAD, REG_MUTE_SETTLE, REG_CONV_DELAY, REG_CONV_MAP,
                          REG_SLOT, REG_DELAY, REG_TIMEOUT, REG_FILTER};
    endfunction

    function automatic bit [31:0] status_word(input rs_flops_t c);
      bit [31:0] word = '0;
      word[2:0] = 3'(c.state);
      word[4] = c.held;
      word[5] = c.amp_mute;
      word[6] = c.warm_pending;
      word[7] = c.overflow;
      word[15:8] = c.rail_en & rail_mask;
      word[23:16] = c.pg_good & rail_mask;
      word[27:24] = c.conv_rst_n & 4'((1 << n_conv) - 1);
      return word;
    endfunction

    function automatic bit [31:0] read_value(input rs_flops_t c, reg_e kind, int unsigned index);
      case (kind)
        REG_ID: return ID_VALUE;
        REG_CTRL: return {27'd0, c.hold_on_test, c.lock, 3'd0};
        REG_STATUS: return status_word(c);
        REG_LOGSTAT: return {16'd0, c.seq_num, 4'd0, 4'(c.log_count)};
        REG_IRQ_EN: return {28'd0, c.irq_en};
        REG_IRQ_ST: return {28'd0, c.irq_st};
        REG_MUTE_LEAD: return {8'd0, c.mute_lead};
        REG_MUTE_SETTLE: return {8'd0, c.mute_settle};
        REG_CONV_DELAY: return {8'd0, c.conv_delay};
        REG_CONV_MAP: return {24'd0, c.conv_map[index] & rail_mask};
        REG_LOG: return (index < c.log_count) ? c.log_entry[index] : 32'd0;
        REG_SLOT: return {29'd0, c.rail_slot[index]};
        REG_DELAY: return {8'd0, c.rail_delay[index]};
        REG_TIMEOUT: return {8'd0, c.rail_timeout[index]};
        REG_FILTER: return {16'd0, c.rail_filter[index]};
        default: return 32'd0;
      endcase
    endfunction

    // PSLVERR of a transfer, from the flops before its setup edge.
    function automatic bit access_error(input rs_flops_t c, reg_e kind, bit write,
                                        bit [31:0] wdata);
      if (kind == REG_NONE) return 1'b1;
      if (!write) return 1'b0;
      if (kind inside {REG_ID, REG_STATUS, REG_LOGSTAT, REG_LOG}) return 1'b1;
      if (c.lock && is_config(kind)) return 1'b1;
      if (c.lock && kind == REG_CTRL && wdata[4] != c.hold_on_test) return 1'b1;
      return 1'b0;
    endfunction

    // Expected PSLVERR and PRDATA of a transfer started now (for the register-model checks).
    function automatic void predict(bit [11:0] addr, bit write, bit [31:0] wdata, output bit error,
                                    output bit [31:0] rdata);
      int unsigned index;
      reg_e kind = decode(addr, index);
      error = access_error(f, kind, write, wdata);
      rdata = error ? 32'd0 : read_value(f, kind, index);
    endfunction

    function automatic int unsigned state();
      return f.state;
    endfunction

    // ---- one rising sys_clk edge --------------------------------------------------------------
    function automatic void step(rs_in_t in);
      rs_flops_t c = f;
      rs_flops_t n = f;
      bit rst_n_now = in.por_n ? c.rst_sync : 1'b0;

      n.rst_meta = in.por_n;
      n.rst_sync = in.por_n ? c.rst_meta : 1'b0;
      // Input stage loads at every edge, in reset too.
      n.held = in.sys_persist | (c.hold_on_test & in.sys_test_mode);
      n.req = in.rail_req & rail_mask;

      if (!rst_n_now) begin
        apply_reset(n);
        f = n;
        return;
      end

      n.pg_meta   = in.rail_pgood & rail_mask;
      n.pg_sync   = c.pg_meta;
      n.hf_meta   = in.hard_fault;
      n.hf_sync   = c.hf_meta;
      n.warm_meta = in.warm_rst_n;
      n.warm_sync = c.warm_meta;
      for (int r = 0; r < n_rails; r++) begin
        if (c.pg_sync[r] != c.pg_good[r]) begin
          if (c.filt_count[r] >= c.rail_filter[r]) begin
            n.pg_good[r] = c.pg_sync[r];
            n.filt_count[r] = '0;
          end else begin
            n.filt_count[r] = c.filt_count[r] + 1;
          end
        end else begin
          n.filt_count[r] = '0;
        end
      end

      step_sequencer(c, n);
      step_registers(c, n, in);
      f = n;
    endfunction

    function automatic void step_sequencer(input rs_flops_t c, ref rs_flops_t n);
      bit held_edge = c.held;
      bit hold_end = !c.held && c.held_prev;
      bit in_change = (c.state == ST_UP || c.state == ST_ON || (c.state == ST_DOWN && c.single));
      bit hf_rise = c.hf_sync && !c.hf_prev;
      bit [7:0] pg_loss = c.pg_prev & ~c.pg_good & c.armed & rail_mask;
      bit [7:0] timed_out = '0;
      bit slot_good = 1'b0;
      bit warm_low = !c.warm_sync;
      bit warm_rise = c.warm_sync && !c.warm_prev;
      bit warm_act, tail_restart;
      bit cmd_start, cmd_pd, cmd_clear;
      int unsigned n_events;
      int unsigned cause = 0;
      int unsigned rail = 0;
      bit acted = 1'b0;
      bit active;
      bit took = 1'b0;

      n.held_prev = c.held;
      n.pg_prev   = c.pg_good;
      n.hf_prev   = c.hf_sync;
      n.warm_prev = c.warm_sync;
      n.ev_valid  = 1'b0;
      n.ev_lost   = 1'b0;
      n.up_done   = 1'b0;
      n.down_done = 1'b0;
      n.auto_cmd  = 1'b0;

      if (hold_end && in_change) pg_loss |= c.armed & ~c.pg_good & rail_mask;
      if (c.state == ST_UP && c.phase == PH_PGWAIT) begin
        slot_good = (c.slot_rails & ~c.pg_good) == 0;
        if (!held_edge && !slot_good) begin
          for (int r = 0; r < n_rails; r++) begin
            timed_out[r] = c.slot_rails[r] && !c.pg_good[r] && (c.timer >= c.rail_timeout[r]);
          end
        end
      end

      // Events: one per edge by priority; the rest are lost.
      n_events = int'(hf_rise) + $countones(pg_loss) + int'(timed_out != 0);
      if (hf_rise) begin
        cause = CAUSE_HARD_FAULT;
        rail  = 0;
        acted = in_change;
      end else if (pg_loss != 0) begin
        cause = CAUSE_PG_LOSS;
        for (int r = n_rails - 1; r >= 0; r--) if (pg_loss[r]) rail = r;
        acted = in_change && !held_edge;
      end else if (timed_out != 0) begin
        cause = CAUSE_TIMEOUT;
        for (int r = n_rails - 1; r >= 0; r--) if (timed_out[r]) rail = r;
        acted = in_change && !held_edge;
      end
      if (n_events > 0) begin
        n.ev_valid = 1'b1;
        n.ev_cause = cause;
        n.ev_rail  = rail;
        n.ev_held  = held_edge;
        n.ev_acted = acted;
        n.ev_lost  = n_events > 1;
      end

      // Commands: taken at an edge that is not held, kept (last written) while held.
      cmd_start = c.cmd_start || c.auto_cmd;
      cmd_pd = c.cmd_power_down;
      cmd_clear = c.cmd_clear;
      if (held_edge) begin
        if (cmd_pd) n.pend_cmd = CMD_POWER_DOWN;
        else if (cmd_start) n.pend_cmd = CMD_START;
        if (cmd_clear) n.pend_clear = 1'b1;
        cmd_start = 1'b0;
        cmd_pd = 1'b0;
        cmd_clear = 1'b0;
      end else begin
        if (!cmd_start && !cmd_pd) begin
          cmd_start = c.pend_cmd == CMD_START;
          cmd_pd = c.pend_cmd == CMD_POWER_DOWN;
        end
        cmd_clear = cmd_clear || c.pend_clear;
        n.pend_cmd = CMD_NONE;
        n.pend_clear = 1'b0;
      end

      // Warm reset: acted on at edges that are not held, kept pending over held ones.
      if (held_edge) begin
        if (warm_low) n.warm_pending = 1'b1;
        warm_act = 1'b0;
        tail_restart = 1'b0;
      end else begin
        warm_act = warm_low || c.warm_pending;
        tail_restart = warm_low || warm_rise || c.warm_pending;
        n.warm_pending = 1'b0;
      end

      active = !held_edge || c.hf_through;

      if (acted) begin
        begin_shutdown(c, n, 1'b1, 1'b0, c.rail_en & rail_mask);
        n.hf_through = (cause == CAUSE_HARD_FAULT);
        took = 1'b1;
      end else if (hf_rise && (c.state == ST_DOWN || c.state == ST_FAULT_DOWN)) begin
        n.hf_through = 1'b1;
      end

      if (!took && active) begin
        if (!held_edge && cmd_clear && c.state == ST_FAULT) begin
          n.state = ST_OFF;
          took = 1'b1;
        end else if (!held_edge && cmd_pd && in_change) begin
          begin_shutdown(c, n, 1'b0, 1'b0, c.rail_en & rail_mask);
          took = 1'b1;
        end else if (!held_edge && c.state == ST_ON && c.req != (c.rail_en & rail_mask)) begin
          bit [7:0] drop = c.rail_en & ~c.req & rail_mask;
          bit [7:0] raise = c.req & ~c.rail_en & rail_mask;
          if (drop != 0) begin
            n.raise_set = raise;
            begin_shutdown(c, n, 1'b0, 1'b1, drop);
          end else begin
            begin_up(c, n, raise, 1'b1);
          end
          took = 1'b1;
        end else if (!held_edge && cmd_start && c.state == ST_OFF && !c.hf_sync) begin
          // Hard-fault interlock: a START seen while the synchronized level reads 1 is dropped.
          bit [7:0] rails = c.req & rail_mask;
          if (rails == 0) begin
            n.state   = ST_ON;
            n.single  = 1'b0;
            n.up_done = 1'b1;
            begin_tail(n);
          end else begin
            begin_up(c, n, rails, 1'b0);
          end
          took = 1'b1;
        end
      end

      if (!took && active) begin
        n.timer = timer_inc(c.timer);
        case (c.state)
          ST_UP: begin
            if (c.phase == PH_DELAY) begin
              if (c.timer >= slot_delay(c, c.slot_rails)) begin
                n.rail_en = c.rail_en | c.slot_rails;
                n.phase   = PH_PGWAIT;
                n.timer   = 0;
              end
            end else if (slot_good) begin
              n.armed = c.armed | c.slot_rails;
              if (!up_next_slot(c, n)) begin
                n.state   = ST_ON;
                n.single  = 1'b0;
                n.up_done = 1'b1;
                begin_tail(n);
              end
            end
          end
          ST_ON: begin
            if (c.phase == PH_CONV && c.timer >= c.conv_delay) begin
              for (int cv = 0; cv < n_conv; cv++) begin
                if ((c.conv_map[cv] & rail_mask & ~(c.rail_en & c.pg_good)) == 0) begin
                  n.conv_rst_n[cv] = 1'b1;
                end
              end
              n.phase = PH_SETTLE;
              n.timer = 0;
            end else if (c.phase == PH_SETTLE && c.timer >= c.mute_settle) begin
              n.amp_mute = 1'b0;
              n.phase = PH_DONE;
            end
          end
          ST_DOWN, ST_FAULT_DOWN: begin
            if (c.phase == PH_LEAD) begin
              if (c.timer >= c.mute_lead) begin
                if (!down_next_slot(c, n)) end_shutdown(c, n);
              end
            end else if (c.timer >= slot_delay(c, c.slot_rails)) begin
              n.rail_en = c.rail_en & ~c.slot_rails;
              n.armed   = c.armed & ~c.slot_rails;
              if (!down_next_slot(c, n)) end_shutdown(c, n);
            end
          end
          default: ;
        endcase
      end

      // Warm reset on top of whatever the edge did.
      if (warm_act) begin
        n.amp_mute   = 1'b1;
        n.conv_rst_n = '0;
      end
      if (tail_restart && c.state == ST_ON && n.state == ST_ON) begin
        begin_tail(n);
      end
    endfunction

    function automatic void step_registers(input rs_flops_t c, ref rs_flops_t n, input rs_in_t in);
      bit setup = in.psel && !in.penable;
      bit access = in.psel && in.penable;
      int unsigned index;
      reg_e kind = decode(in.paddr, index);
      bit clear_log = 1'b0;
      bit [3:0] w1c = '0;

      n.cmd_start = 1'b0;
      n.cmd_power_down = 1'b0;
      n.cmd_clear = 1'b0;
      if (setup) begin
        n.pslverr = access_error(c, kind, in.pwrite, in.pwdata);
        n.prdata  = n.pslverr ? 32'd0 : read_value(c, kind, index);
      end
      if (access && in.pwrite && !c.pslverr) begin
        case (kind)
          REG_CTRL: begin
            n.cmd_start = in.pwdata[0];
            n.cmd_power_down = in.pwdata[1];
            n.cmd_clear = in.pwdata[2];
            clear_log = in.pwdata[2];
            if (in.pwdata[3]) n.lock = 1'b1;
            n.hold_on_test = in.pwdata[4];
          end
          REG_IRQ_EN: n.irq_en = in.pwdata[3:0];
          REG_IRQ_ST: w1c = in.pwdata[3:0];
          REG_MUTE_LEAD: n.mute_lead = in.pwdata[23:0];
          REG_MUTE_SETTLE: n.mute_settle = in.pwdata[23:0];
          REG_CONV_DELAY: n.conv_delay = in.pwdata[23:0];
          REG_CONV_MAP: n.conv_map[index] = in.pwdata[7:0] & rail_mask;
          REG_SLOT: n.rail_slot[index] = in.pwdata[2:0];
          REG_DELAY: n.rail_delay[index] = in.pwdata[23:0];
          REG_TIMEOUT: n.rail_timeout[index] = in.pwdata[23:0];
          REG_FILTER: n.rail_filter[index] = in.pwdata[15:0];
          default: ;
        endcase
      end

      // Fault log: CLEAR_FAULTS empties it at its write edge; a reported event enters after.
      if (clear_log) begin
        n.log_count = 0;
        n.overflow  = 1'b0;
      end
      n.irq_st = c.irq_st & ~w1c;
      if (c.ev_valid) begin
        if (n.log_count < log_depth) begin
          n.log_entry[n.log_count] = {
            8'd0, c.seq_num, 5'd0, 3'(c.ev_rail), 2'd0, 3'(c.ev_cause), c.ev_acted, c.ev_held, 1'b1
          };
          n.log_count = n.log_count + 1;
          n.seq_num = c.seq_num + 1;
          n.irq_st[1] = 1'b1;
        end else begin
          n.overflow = 1'b1;
        end
        if (c.ev_acted) n.irq_st[0] = 1'b1;
        if (c.ev_lost) n.overflow = 1'b1;
      end
      if (c.up_done) n.irq_st[2] = 1'b1;
      if (c.down_done) n.irq_st[3] = 1'b1;
      n.irq = (c.irq_st & c.irq_en) != 0;
    endfunction

  endclass

endpackage

// APB3 slave of vc_rail_seq: configuration and control registers, the fault
// log and the interrupt. Read data and PSLVERR are registered in the setup
// phase; writes take effect at the access-phase edge.
module vc_rs_apb
  import vc_rs_pkg::*;
#(
    parameter int unsigned N_RAILS = 6,
    parameter int unsigned N_CONV = 2,
    parameter int unsigned LOG_DEPTH = 8,
    parameter int unsigned DELAY_RESET = 50_000,
    parameter int unsigned TIMEOUT_RESET = 1_000_000,
    parameter int unsigned FILTER_RESET = 250,
    parameter int unsigned MUTE_LEAD_RESET = 25_000,
    parameter int unsigned MUTE_SETTLE_RESET = 500_000,
    parameter int unsigned CONV_DELAY_RESET = 50_000
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         psel,
    input  logic                                         penable,
    input  logic                                         pwrite,
    input  logic             [       11:0]               paddr,
    input  logic             [       31:0]               pwdata,
    output logic             [       31:0]               prdata,
    output logic                                         pslverr,
    output logic                                         irq,
           vc_rs_cfg_if.apb                              cfg,
           vc_rs_stat_if.apb                             stat,
    input  logic             [N_RAILS-1:0]               pg_good,
    output logic             [N_RAILS-1:0][FILTER_W-1:0] rail_filter
);

  localparam logic [31:0] ID_VALUE = 32'h5253_0100;
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_CTRL = 12'h004;
  localparam logic [11:0] ADDR_STATUS = 12'h008;
  localparam logic [11:0] ADDR_LOGSTAT = 12'h00C;
  localparam logic [11:0] ADDR_IRQ_EN = 12'h010;
  localparam logic [11:0] ADDR_IRQ_ST = 12'h014;
  localparam logic [11:0] ADDR_MUTE_LEAD = 12'h018;
  localparam logic [11:0] ADDR_MUTE_SETTLE = 12'h01C;
  localparam logic [11:0] ADDR_CONV_DELAY = 12'h020;
  // Register arrays: CONV_MAP at 0x040 + 4c, LOG at 0x080 + 4i, and the
  // four registers of rail r at 0x100 + 16r.
  localparam logic [7:0] PAGE_CONV_MAP = 8'h04;
  localparam logic [6:0] PAGE_LOG = 7'h04;
  localparam logic [3:0] PAGE_RAIL = 4'h1;
  localparam logic [1:0] RAIL_REG_SLOT = 2'd0;
  localparam logic [1:0] RAIL_REG_DELAY = 2'd1;
  localparam logic [1:0] RAIL_REG_TIMEOUT = 2'd2;
  localparam logic [1:0] RAIL_REG_FILTER = 2'd3;

  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_POWER_DOWN = 1;
  localparam int unsigned CTRL_CLEAR = 2;
  localparam int unsigned CTRL_LOCK = 3;
  localparam int unsigned CTRL_HOLD_ON_TEST = 4;
  // Field positions of STATUS, LOGSTAT and the LOG entries.
  localparam int unsigned STATUS_STATE = 0;
  localparam int unsigned STATUS_HELD = 4;
  localparam int unsigned STATUS_AMP_MUTE = 5;
  localparam int unsigned STATUS_WARM_PENDING = 6;
  localparam int unsigned STATUS_OVERFLOW = 7;
  localparam int unsigned STATUS_RAIL_EN = 8;
  localparam int unsigned STATUS_PG_GOOD = 16;
  localparam int unsigned STATUS_CONV_RST_N = 24;
  localparam int unsigned LOGSTAT_COUNT = 0;
  localparam int unsigned LOGSTAT_SEQ_NUM = 8;
  localparam int unsigned LOG_VALID = 0;
  localparam int unsigned LOG_HELD = 1;
  localparam int unsigned LOG_ACTED = 2;
  localparam int unsigned LOG_CAUSE = 3;
  localparam int unsigned LOG_RAIL = 8;
  localparam int unsigned LOG_SEQ_NUM = 16;
  localparam int unsigned STATE_W = $bits(rs_state_e);
  localparam int unsigned CAUSE_W = $bits(rs_cause_e);
  localparam int unsigned IRQ_W = 4;
  localparam int unsigned LOG_COUNT_W = 4;
  localparam int unsigned LOG_IDX_W = 3;

  typedef struct packed {
    logic                  held;
    logic                  acted;
    rs_cause_e             cause;
    logic [RAIL_IDX_W-1:0] rail;
    logic [SEQ_NUM_W-1:0]  seq_num;
  } log_entry_t;

  // ------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------
  logic                                       lock_q;
  logic                                       hold_on_test_q;
  logic       [    TIMER_W-1:0]               mute_lead_q;
  logic       [    TIMER_W-1:0]               mute_settle_q;
  logic       [    TIMER_W-1:0]               conv_delay_q;
  logic       [     N_CONV-1:0][ N_RAILS-1:0] conv_map_q;
  logic       [    N_RAILS-1:0][  SLOT_W-1:0] slot_q;
  logic       [    N_RAILS-1:0][ TIMER_W-1:0] delay_q;
  logic       [    N_RAILS-1:0][ TIMER_W-1:0] timeout_q;
  logic       [    N_RAILS-1:0][FILTER_W-1:0] filter_q;
  logic       [      IRQ_W-1:0]               irq_en_q;
  logic       [      IRQ_W-1:0]               irq_st_q;
  logic                                       irq_q;
  logic                                       cmd_start_q;
  logic                                       cmd_power_down_q;
  logic                                       cmd_clear_q;
  logic       [LOG_COUNT_W-1:0]               log_count_q;
  logic       [  SEQ_NUM_W-1:0]               seq_num_q;
  logic                                       overflow_q;
  log_entry_t [  LOG_DEPTH-1:0]               log_q;
  logic       [           31:0]               prdata_q;
  logic                                       pslverr_q;

  // ------------------------------------------------------------------
  // Address decode
  // ------------------------------------------------------------------
  logic                                       aligned;
  logic                                       hit_conv_page;
  logic                                       hit_log_page;
  logic                                       hit_rail_page;
  logic       [            1:0]               conv_index;
  logic       [  LOG_IDX_W-1:0]               log_index;
  logic       [            3:0]               rail_index;
  logic       [            1:0]               rail_reg;
  logic                                       sel_id;
  logic                                       sel_ctrl;
  logic                                       sel_status;
  logic                                       sel_logstat;
  logic                                       sel_irq_en;
  logic                                       sel_irq_st;
  logic                                       sel_mute_lead;
  logic                                       sel_mute_settle;
  logic                                       sel_conv_delay;
  logic                                       sel_conv_map;
  logic                                       sel_log;
  logic                                       sel_rail;
  logic                                       known;
  logic                                       read_only;
  logic                                       config_reg;
  logic                                       access_error;
  logic                                       setup;
  logic                                       write;

  assign aligned = (paddr[1:0] == 2'b00);
  assign hit_conv_page = (paddr[11:4] == PAGE_CONV_MAP);
  assign hit_log_page = (paddr[11:5] == PAGE_LOG);
  assign hit_rail_page = (paddr[11:8] == PAGE_RAIL);
  assign conv_index = paddr[3:2];
  assign log_index = paddr[4:2];
  assign rail_index = paddr[7:4];
  assign rail_reg = paddr[3:2];

  assign sel_id = (paddr == ADDR_ID);
  assign sel_ctrl = (paddr == ADDR_CTRL);
  assign sel_status = (paddr == ADDR_STATUS);
  assign sel_logstat = (paddr == ADDR_LOGSTAT);
  assign sel_irq_en = (paddr == ADDR_IRQ_EN);
  assign sel_irq_st = (paddr == ADDR_IRQ_ST);
  assign sel_mute_lead = (paddr == ADDR_MUTE_LEAD);
  assign sel_mute_settle = (paddr == ADDR_MUTE_SETTLE);
  assign sel_conv_delay = (paddr == ADDR_CONV_DELAY);
  assign sel_conv_map = aligned && hit_conv_page && (32'(conv_index) < N_CONV);
  assign sel_log = aligned && hit_log_page && (32'(log_index) < LOG_DEPTH);
  assign sel_rail = aligned && hit_rail_page && (32'(rail_index) < N_RAILS);

  assign known = sel_id || sel_ctrl || sel_status || sel_logstat || sel_irq_en || sel_irq_st
              || sel_mute_lead || sel_mute_settle || sel_conv_delay || sel_conv_map || sel_log
              || sel_rail;
  assign read_only = sel_id || sel_status || sel_logstat || sel_log;
  assign config_reg = sel_mute_lead || sel_mute_settle || sel_conv_delay || sel_conv_map
                   || sel_rail;

  // A locked CTRL write may still strobe commands and set LOCK, but may not
  // change HOLD_ON_TEST.
  assign access_error = !known || (pwrite && read_only) || (pwrite && lock_q && config_reg)
                     || (pwrite && lock_q && sel_ctrl
                         && (pwdata[CTRL_HOLD_ON_TEST] != hold_on_test_q));

  assign setup = psel && !penable;
  assign write = psel && penable && pwrite && !access_error;

  // ------------------------------------------------------------------
  // Read data
  // ------------------------------------------------------------------
  logic [31:0] read_value;
  logic [31:0] status_value;
  logic [31:0] log_value;
  logic [31:0] rail_value;

  always_comb begin
    status_value                            = '0;
    status_value[STATUS_STATE+:STATE_W]     = stat.state;
    status_value[STATUS_HELD]               = stat.held;
    status_value[STATUS_AMP_MUTE]           = stat.amp_mute;
    status_value[STATUS_WARM_PENDING]       = stat.warm_pending;
    status_value[STATUS_OVERFLOW]           = overflow_q;
    status_value[STATUS_RAIL_EN+:N_RAILS]   = stat.rail_en;
    status_value[STATUS_PG_GOOD+:N_RAILS]   = pg_good;
    status_value[STATUS_CONV_RST_N+:N_CONV] = stat.conv_rst_n;
  end

  always_comb begin
    log_value = '0;
    for (int entry = 0; entry < int'(LOG_DEPTH); entry++) begin
      if (log_index == LOG_IDX_W'(entry) && entry < int'(log_count_q)) begin
        log_value[LOG_VALID]              = 1'b1;
        log_value[LOG_HELD]               = log_q[entry].held;
        log_value[LOG_ACTED]              = log_q[entry].acted;
        log_value[LOG_CAUSE+:CAUSE_W]     = log_q[entry].cause;
        log_value[LOG_RAIL+:RAIL_IDX_W]   = log_q[entry].rail;
        log_value[LOG_SEQ_NUM+:SEQ_NUM_W] = log_q[entry].seq_num;
      end
    end
  end

  always_comb begin
    rail_value = '0;
    for (int rail = 0; rail < int'(N_RAILS); rail++) begin
      if (rail_index == 4'(rail)) begin
        unique case (rail_reg)
          RAIL_REG_SLOT:    rail_value[SLOT_W-1:0] = slot_q[rail];
          RAIL_REG_DELAY:   rail_value[TIMER_W-1:0] = delay_q[rail];
          RAIL_REG_TIMEOUT: rail_value[TIMER_W-1:0] = timeout_q[rail];
          RAIL_REG_FILTER:  rail_value[FILTER_W-1:0] = filter_q[rail];
          default:          rail_value = '0;
        endcase
      end
    end
  end

  always_comb begin
    read_value = '0;
    if (sel_id) begin
      read_value = ID_VALUE;
    end else if (sel_ctrl) begin
      read_value[CTRL_LOCK]         = lock_q;
      read_value[CTRL_HOLD_ON_TEST] = hold_on_test_q;
    end else if (sel_status) begin
      read_value = status_value;
    end else if (sel_logstat) begin
      read_value[LOGSTAT_COUNT+:LOG_COUNT_W] = log_count_q;
      read_value[LOGSTAT_SEQ_NUM+:SEQ_NUM_W] = seq_num_q;
    end else if (sel_irq_en) begin
      read_value[IRQ_W-1:0] = irq_en_q;
    end else if (sel_irq_st) begin
      read_value[IRQ_W-1:0] = irq_st_q;
    end else if (sel_mute_lead) begin
      read_value[TIMER_W-1:0] = mute_lead_q;
    end else if (sel_mute_settle) begin
      read_value[TIMER_W-1:0] = mute_settle_q;
    end else if (sel_conv_delay) begin
      read_value[TIMER_W-1:0] = conv_delay_q;
    end else if (sel_conv_map) begin
      for (int conv = 0; conv < int'(N_CONV); conv++) begin
        if (conv_index == 2'(conv)) begin
          read_value[N_RAILS-1:0] = conv_map_q[conv];
        end
      end
    end else if (sel_log) begin
      read_value = log_value;
    end else if (sel_rail) begin
      read_value = rail_value;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else if (setup) begin
      prdata_q  <= access_error ? '0 : read_value;
      pslverr_q <= access_error;
    end
  end

  // ------------------------------------------------------------------
  // Configuration, control and interrupt registers
  // ------------------------------------------------------------------
  logic write_ctrl;
  logic clear_now;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_set;
  logic logged;

  assign write_ctrl = write && sel_ctrl;
  assign clear_now  = write_ctrl && pwdata[CTRL_CLEAR];
  assign irq_clear  = (write && sel_irq_st) ? pwdata[IRQ_W-1:0] : '0;
  assign irq_set    = {stat.down_done, stat.up_done, logged, stat.ev_valid && stat.ev_acted};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_q           <= 1'b0;
      hold_on_test_q   <= 1'b1;
      mute_lead_q      <= TIMER_W'(MUTE_LEAD_RESET);
      mute_settle_q    <= TIMER_W'(MUTE_SETTLE_RESET);
      conv_delay_q     <= TIMER_W'(CONV_DELAY_RESET);
      conv_map_q       <= '1;
      irq_en_q         <= '0;
      irq_st_q         <= '0;
      irq_q            <= 1'b0;
      cmd_start_q      <= 1'b0;
      cmd_power_down_q <= 1'b0;
      cmd_clear_q      <= 1'b0;
      for (int rail = 0; rail < int'(N_RAILS); rail++) begin
        slot_q[rail]    <= SLOT_W'(rail);
        delay_q[rail]   <= TIMER_W'(DELAY_RESET);
        timeout_q[rail] <= TIMER_W'(TIMEOUT_RESET);
        filter_q[rail]  <= FILTER_W'(FILTER_RESET);
      end
    end else begin
      cmd_start_q      <= write_ctrl && pwdata[CTRL_START];
      cmd_power_down_q <= write_ctrl && pwdata[CTRL_POWER_DOWN];
      cmd_clear_q      <= write_ctrl && pwdata[CTRL_CLEAR];
      irq_st_q         <= (irq_st_q & ~irq_clear) | irq_set;
      irq_q            <= |(irq_st_q & irq_en_q);
      if (write_ctrl) begin
        lock_q         <= lock_q || pwdata[CTRL_LOCK];
        hold_on_test_q <= pwdata[CTRL_HOLD_ON_TEST];
      end
      if (write && sel_irq_en) begin
        irq_en_q <= pwdata[IRQ_W-1:0];
      end
      if (write && sel_mute_lead) begin
        mute_lead_q <= pwdata[TIMER_W-1:0];
      end
      if (write && sel_mute_settle) begin
        mute_settle_q <= pwdata[TIMER_W-1:0];
      end
      if (write && sel_conv_delay) begin
        conv_delay_q <= pwdata[TIMER_W-1:0];
      end
      for (int conv = 0; conv < int'(N_CONV); conv++) begin
        if (write && sel_conv_map && conv_index == 2'(conv)) begin
          conv_map_q[conv] <= pwdata[N_RAILS-1:0];
        end
      end
      for (int rail = 0; rail < int'(N_RAILS); rail++) begin
        if (write && sel_rail && rail_index == 4'(rail)) begin
          unique case (rail_reg)
            RAIL_REG_SLOT:    slot_q[rail] <= pwdata[SLOT_W-1:0];
            RAIL_REG_DELAY:   delay_q[rail] <= pwdata[TIMER_W-1:0];
            RAIL_REG_TIMEOUT: timeout_q[rail] <= pwdata[TIMER_W-1:0];
            RAIL_REG_FILTER:  filter_q[rail] <= pwdata[FILTER_W-1:0];
            default:          ;
          endcase
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Fault log: append only, emptied by CLEAR_FAULTS before this edge's event
  // ------------------------------------------------------------------
  logic [LOG_COUNT_W-1:0] base_count;
  logic                   log_room;

  assign base_count = clear_now ? '0 : log_count_q;
  assign log_room   = (32'(base_count) < LOG_DEPTH);
  assign logged     = stat.ev_valid && log_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_count_q <= '0;
      seq_num_q   <= '0;
      overflow_q  <= 1'b0;
    end else begin
      log_count_q <= logged ? base_count + 1'b1 : base_count;
      if (logged) begin
        seq_num_q <= seq_num_q + 1'b1;
      end
      overflow_q <= (overflow_q && !clear_now) || stat.ev_lost || (stat.ev_valid && !log_room);
    end
  end

  // Entries are data: an entry at or above the count reads 0, so they need
  // no reset.
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < int'(LOG_DEPTH); entry++) begin
      if (logged && base_count == LOG_COUNT_W'(entry)) begin
        log_q[entry].held    <= stat.ev_held;
        log_q[entry].acted   <= stat.ev_acted;
        log_q[entry].cause   <= stat.ev_cause;
        log_q[entry].rail    <= stat.ev_rail;
        log_q[entry].seq_num <= seq_num_q;
      end
    end
  end

  assign prdata             = prdata_q;
  assign pslverr            = pslverr_q;
  assign irq                = irq_q;

  assign cfg.slot           = slot_q;
  assign cfg.delay          = delay_q;
  assign cfg.timeout        = timeout_q;
  assign cfg.mute_lead      = mute_lead_q;
  assign cfg.mute_settle    = mute_settle_q;
  assign cfg.conv_delay     = conv_delay_q;
  assign cfg.conv_map       = conv_map_q;
  assign cfg.hold_on_test   = hold_on_test_q;
  assign cfg.cmd_start      = cmd_start_q;
  assign cfg.cmd_power_down = cmd_power_down_q;
  assign cfg.cmd_clear      = cmd_clear_q;
  assign rail_filter        = filter_q;

endmodule

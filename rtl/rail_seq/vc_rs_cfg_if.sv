// Configuration and command interface: the APB unit's registers as the
// sequencer reads them, and the one-cycle command strobes.
interface vc_rs_cfg_if #(
    parameter int unsigned N_RAILS = 6,
    parameter int unsigned N_CONV  = 2
);
  import vc_rs_pkg::*;

  logic [N_RAILS-1:0][SLOT_W-1:0] slot;
  logic [N_RAILS-1:0][TIMER_W-1:0] delay;
  logic [N_RAILS-1:0][TIMER_W-1:0] timeout;
  logic [TIMER_W-1:0] mute_lead;
  logic [TIMER_W-1:0] mute_settle;
  logic [TIMER_W-1:0] conv_delay;
  logic [N_CONV-1:0][N_RAILS-1:0] conv_map;
  logic hold_on_test;
  logic cmd_start;
  logic cmd_power_down;
  logic cmd_clear;

  modport apb(
      output slot,
      output delay,
      output timeout,
      output mute_lead,
      output mute_settle,
      output conv_delay,
      output conv_map,
      output hold_on_test,
      output cmd_start,
      output cmd_power_down,
      output cmd_clear
  );

  modport seq(
      input slot,
      input delay,
      input timeout,
      input mute_lead,
      input mute_settle,
      input conv_delay,
      input conv_map,
      input hold_on_test,
      input cmd_start,
      input cmd_power_down,
      input cmd_clear
  );
endinterface

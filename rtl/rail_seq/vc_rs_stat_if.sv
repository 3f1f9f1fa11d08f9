// Status and event interface: the sequencer's state and outputs for STATUS,
// and its event reports and done strobes for the fault log and interrupt.
interface vc_rs_stat_if #(
    parameter int unsigned N_RAILS = 6,
    parameter int unsigned N_CONV  = 2
);
  import vc_rs_pkg::*;

  rs_state_e                  state;
  logic                       held;
  logic                       warm_pending;
  logic      [   N_RAILS-1:0] rail_en;
  logic                       amp_mute;
  logic      [    N_CONV-1:0] conv_rst_n;
  logic                       ev_valid;  // one cycle per event taken
  rs_cause_e                  ev_cause;
  logic      [RAIL_IDX_W-1:0] ev_rail;
  logic                       ev_held;
  logic                       ev_acted;
  logic                       ev_lost;  // another event lost to ev_* at that edge
  logic                       up_done;
  logic                       down_done;

  modport seq(
      output state,
      output held,
      output warm_pending,
      output rail_en,
      output amp_mute,
      output conv_rst_n,
      output ev_valid,
      output ev_cause,
      output ev_rail,
      output ev_held,
      output ev_acted,
      output ev_lost,
      output up_done,
      output down_done
  );

  modport apb(
      input state,
      input held,
      input warm_pending,
      input rail_en,
      input amp_mute,
      input conv_rst_n,
      input ev_valid,
      input ev_cause,
      input ev_rail,
      input ev_held,
      input ev_acted,
      input ev_lost,
      input up_done,
      input down_done
  );
endinterface

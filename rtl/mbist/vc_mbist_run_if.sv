// Run interface between the run controller and the march sequencer.
interface vc_mbist_run_if;
  import vc_mbist_pkg::*;

  logic   start;  // one cycle: the sequencer launches the first access at the next edge
  logic   stop;  // abort or stop-on-fail: no access is launched at the next edge
  setup_t cfg;  // the setup snapshot of the run
  logic   busy;  // sequencer issuing or pausing

  modport ctrl(output start, output stop, output cfg, input busy);

  modport seq(input start, input stop, input cfg, output busy);
endinterface

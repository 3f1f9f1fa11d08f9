// Tracker-state interface: the state decodes that time every link change and
// the TDO enable window.
interface vc_tap_link_state_if;

  logic test_logic_reset;  // tracker in Test-Logic-Reset
  logic run_test_idle;  // tracker in Run-Test/Idle
  logic shift;  // tracker in Shift-IR or Shift-DR

  modport tracker(output test_logic_reset, output run_test_idle, output shift);

  modport client(input test_logic_reset, input run_test_idle, input shift);
endinterface

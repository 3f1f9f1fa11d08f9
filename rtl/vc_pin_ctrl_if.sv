// Pin-control interface: the persistence bit and the four boundary-register
// control nets, each driven straight from a flop in the persistence controller.
interface vc_pin_ctrl_if;
  logic persist;  // test-mode persistence (CLAMP_HOLD on)
  logic mode;  // output cells drive their update stage
  logic highz;  // every pad driver off
  logic mode_in;  // core inputs take the input cells' update stage
  logic ctrl_reset_n;  // gated Reset*: presets the ControlR update flops

  modport tpc(output persist, output mode, output highz, output mode_in, output ctrl_reset_n);

  modport bsr(input mode, input highz, input mode_in, input ctrl_reset_n);

  modport monitor(input persist, input mode, input highz, input mode_in, input ctrl_reset_n);
endinterface

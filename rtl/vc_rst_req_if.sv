// Reset-request interface: the engine's PULSE_RESET request into the pulse
// generator, and pulse-in-progress synchronized back into the TCK domain.
interface vc_rst_req_if;
  logic pulse_req;  // one TCK period, registered at the rising edge
  logic busy;  // IC_RESET pulse in progress, TCK-domain copy

  modport engine(output pulse_req, input busy);

  modport rstgen(input pulse_req, output busy);
endinterface

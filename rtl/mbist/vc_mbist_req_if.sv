// Request interface between the TCK side and the sys_clk side: start and abort toggles and their
// acknowledges. These are raw cross-domain wires; every receiver synchronizes them.
interface vc_mbist_req_if;
  logic start_req;  // TCK toggle, power-on reset only
  logic abort_req;  // TCK toggle, power-on reset only
  logic start_ack;  // sys_clk toggle: start accepted or dropped
  logic abort_ack;  // sys_clk toggle: abort seen

  modport tck(output start_req, output abort_req, input start_ack, input abort_ack);

  modport sys(input start_req, input abort_req, output start_ack, output abort_ack);
endinterface

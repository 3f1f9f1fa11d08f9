// Engine-to-boundary-register drive port: a DRIVE command registered at the
// rising edge, written into one group's update flops at the next falling edge.
interface vc_drive_if;
  import vc_pkg::*;

  logic                   valid;
  logic [GROUP_IDX_W-1:0] group;
  logic                   enable;  // ControlR update value for the group
  logic [            7:0] data;  // output-cell update values, pin k of the group in bit k

  modport engine(output valid, output group, output enable, output data);

  modport bsr(input valid, input group, input enable, input data);
endinterface

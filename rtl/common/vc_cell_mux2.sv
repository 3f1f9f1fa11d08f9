// Two-input mux cell for the pad-side final functions: one clean transition
// for a change of one input, a select change with equal data included.
// VC_LIB_CELLS selects the library cell, kept as is by synthesis.
module vc_cell_mux2 (
    input  logic in0,
    input  logic in1,
    input  logic sel,
    output logic y
);

`ifdef VC_LIB_CELLS
  // IHP SG13G2: two clocked inverters on a shared node, each data input gating
  // its own pull-up and pull-down, so equal data leaves no path to the other
  // rail while the select moves (specification, Persistence and pin control).
  (* keep = "true" *)
  sg13g2_mux2_1 u_cell (
      .A0(in0),
      .A1(in1),
      .S (sel),
      .X (y)
  );
`else
  // Behavioural model for simulation, lint and elaboration.
  assign y = sel ? in1 : in0;
`endif

endmodule

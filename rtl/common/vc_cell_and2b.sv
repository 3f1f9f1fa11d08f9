// AND cell with one inverted input (y = a and not b_n), for the HighZ gate in
// front of a pad's final mux: one transition for a change of one input.
// VC_LIB_CELLS selects the library cell, kept as is by synthesis.
module vc_cell_and2b (
    input  logic a,
    input  logic b_n,
    output logic y
);

`ifdef VC_LIB_CELLS
  // IHP SG13G2 NOR2 with an inverted input: Y = not (A or not B_N).
  (* keep = "true" *)
  sg13g2_nor2b_1 u_cell (
      .A  (b_n),
      .B_N(a),
      .Y  (y)
  );
`else
  // Behavioural model for simulation, lint and elaboration.
  assign y = a & ~b_n;
`endif

endmodule

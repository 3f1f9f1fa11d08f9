// ControlR cell (the article's Figure 5): output-enable control for one pin
// group, with an update flop preset asynchronously by the gated Reset*, so
// the group's drivers take PRESET_VALUE whenever the TAP resets the cells.
module vc_bc_ctrlr #(
    parameter logic PRESET_VALUE = 1'b0
) (
    input  logic tck,
    input  logic preset_n,
    input  logic capture_en,
    input  logic shift_en,
    input  logic update_en,
    input  logic load_en,
    input  logic load_value,
    input  logic scan_in,
    output logic scan_out,
    input  logic core_oe,
    input  logic mode,
    input  logic highz,
    output logic pad_oe
);

  logic shift_q;
  logic update_q;
  logic test_oe;

  // Capture/shift stage: datapath, no reset.
  always_ff @(posedge tck) begin
    if (capture_en) begin
      shift_q <= core_oe;
    end else if (shift_en) begin
      shift_q <= scan_in;
    end
  end

  // Update stage on the falling edge. preset_n comes straight from a flop in
  // the persistence controller, so the asynchronous preset cannot glitch.
  always_ff @(negedge tck or negedge preset_n) begin
    if (!preset_n) begin
      update_q <= PRESET_VALUE;
    end else if (update_en) begin
      update_q <= shift_q;
    end else if (load_en) begin
      update_q <= load_value;
    end
  end

  assign scan_out = shift_q;

  // HighZ gates only the test-side enable, in front of the Mode mux: the
  // persistence controller moves HighZ, Mode and the preset at different edges,
  // so each cell sees one input change per edge (specification, Persistence and
  // pin control). Both are library cells, so synthesis cannot merge them into
  // a gate network with a static hazard.
  vc_cell_and2b u_highz_gate (
      .a  (update_q),
      .b_n(highz),
      .y  (test_oe)
  );

  vc_cell_mux2 u_oe_mux (
      .in0(core_oe),
      .in1(test_oe),
      .sel(mode),
      .y  (pad_oe)
  );

endmodule

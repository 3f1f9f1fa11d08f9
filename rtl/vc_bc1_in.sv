// BC_1 input cell: captures the pad, shifts, and feeds the core from its
// update flop while ModeIn (core-input isolation) is set.
module vc_bc1_in (
    input  logic tck,
    input  logic capture_en,
    input  logic shift_en,
    input  logic update_en,
    input  logic scan_in,
    output logic scan_out,
    input  logic pad_in,
    input  logic mode_in,
    output logic core_in
);

  logic shift_q;
  logic update_q;

  // Capture/shift stage: datapath, no reset. The pad is captured
  // unsynchronized, as usual for boundary scan.
  always_ff @(posedge tck) begin
    if (capture_en) begin
      shift_q <= pad_in;
    end else if (shift_en) begin
      shift_q <= scan_in;
    end
  end

  // Update stage on the falling edge: datapath, no reset.
  always_ff @(negedge tck) begin
    if (update_en) begin
      update_q <= shift_q;
    end
  end

  assign scan_out = shift_q;

  // Library mux cell: ModeIn and the update flop never move at one edge.
  vc_cell_mux2 u_core_mux (
      .in0(pad_in),
      .in1(update_q),
      .sel(mode_in),
      .y  (core_in)
  );

endmodule

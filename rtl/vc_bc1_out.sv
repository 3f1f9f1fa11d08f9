// BC_1 output cell (the article's Figure 4): captures the core's output data,
// shifts, and drives the pad from its update flop while Mode is set. The
// update flop also takes the engine's DRIVE value.
module vc_bc1_out (
    input  logic tck,
    input  logic capture_en,
    input  logic shift_en,
    input  logic update_en,
    input  logic load_en,
    input  logic load_value,
    input  logic scan_in,
    output logic scan_out,
    input  logic core_out,
    input  logic mode,
    output logic pad_out
);

  logic shift_q;
  logic update_q;

  // Capture/shift stage: datapath, no reset.
  always_ff @(posedge tck) begin
    if (capture_en) begin
      shift_q <= core_out;
    end else if (shift_en) begin
      shift_q <= scan_in;
    end
  end

  // Update stage on the falling edge (1149.1): datapath, no reset. Update-DR
  // and a DRIVE never coincide (a DRIVE needs INIT_RUN current, which does not
  // select the boundary register); Update-DR wins by construction.
  always_ff @(negedge tck) begin
    if (update_en) begin
      update_q <= shift_q;
    end else if (load_en) begin
      update_q <= load_value;
    end
  end

  assign scan_out = shift_q;

  // Library mux cell: Mode and the update flop never move at one edge, and the
  // cell gives one clean transition for either.
  vc_cell_mux2 u_pad_mux (
      .in0(core_out),
      .in1(update_q),
      .sel(mode),
      .y  (pad_out)
  );

endmodule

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
  assign pad_oe   = highz ? 1'b0 : (mode ? update_q : core_oe);

endmodule

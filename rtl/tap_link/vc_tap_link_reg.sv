// Link register, the data register of the TAP_LINK extension instruction:
// Capture-DR reads what is linked and enabled, Update-DR stages the request,
// Test-Logic-Reset clears it.
module vc_tap_link_reg
  import vc_tap_link_pkg::*;
#(
    parameter int unsigned N_TAPS = N_TAPS_DEFAULT
) (
    input  logic                       tck,
    input  logic                       tck_rst_n,
    // Extension port of the TAP_LINK instruction
    input  logic                       ext_select,
    input  logic                       ext_tdi,
    input  logic                       ext_capture_dr,
    input  logic                       ext_shift_dr,
    input  logic                       ext_update_dr,
    output logic                       ext_tdo,
           vc_tap_link_state_if.client tracker,
           vc_tap_link_req_if.link_reg req
);

  logic [LINK_LEN-1:0] shift_reg;
  logic [LINK_LEN-1:0] capture_value;
  logic [  N_TAPS-1:0] request;

  // Absent TAPs (at and above N_TAPS) read 0 in both fields.
  always_comb begin
    capture_value = '0;
    capture_value[LINK_LSB+:N_TAPS] = req.linked;
    capture_value[ENABLED_LSB+:N_TAPS] = req.enabled;
  end

  // Shift stage: datapath, loaded at Capture-DR before any bit reaches TDO.
  always_ff @(posedge tck) begin
    if (ext_select && ext_capture_dr) begin
      shift_reg <= capture_value;
    end else if (ext_select && ext_shift_dr) begin
      shift_reg <= {ext_tdi, shift_reg[LINK_LEN-1:1]};
    end
  end

  // The first block's extension port wants ext_tdo from a rising-edge flop.
  assign ext_tdo = shift_reg[0];

  // Update stage, falling edge. Asynchronous reset: TRST* and POR clear the
  // selection with TCK stopped. Request bits of absent TAPs are not stored.
  always_ff @(negedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      request <= '0;
    end else if (tracker.test_logic_reset) begin
      request <= '0;
    end else if (ext_select && ext_update_dr) begin
      request <= shift_reg[LINK_LSB+:N_TAPS];
    end
  end

  assign req.request = request;

endmodule

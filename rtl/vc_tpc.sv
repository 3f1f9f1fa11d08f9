// Test persistence controller (the article's Figure 6): the persistence flop
// and the four pin-control flops that drive the boundary register's Mode,
// HighZ, ModeIn and gated ControlR Reset* nets, all on the falling TCK edge.
module vc_tpc
  import vc_pkg::*;
(
    input logic              tck,
    input logic              tck_rst_n,
          vc_tap_if.client   tap,
    input logic              iso,
          vc_pin_ctrl_if.tpc pins
);

  logic persist_q;
  logic mode_q;
  logic highz_q;
  logic mode_in_q;
  logic ctrl_reset_n_q;

  logic persist_d;
  logic mode_d;
  logic highz_d;
  logic mode_in_d;
  logic ctrl_reset_n_d;

  // Pin control changes only at Update-IR (decided by the instruction becoming
  // current at that edge) and at Test-Logic-Reset with persistence off. With
  // persistence on, non-test instructions leave every net as it is (hold).
  always_comb begin
    persist_d = persist_q;
    mode_d    = mode_q;
    highz_d   = highz_q;
    mode_in_d = mode_in_q;
    if (tap.update_ir) begin
      if (tap.next.instr == INSTR_CLAMP_HOLD) begin
        persist_d = 1'b1;
      end else if (tap.next.instr == INSTR_CLAMP_RELEASE) begin
        persist_d = 1'b0;
      end
      // An undefined pin class counts as PIN_SYSTEM, so it can never seize the pins.
      if ((tap.next.pin_class == PIN_BSR) || (tap.next.pin_class == PIN_HIGHZ)) begin
        mode_d    = 1'b1;
        highz_d   = (tap.next.pin_class == PIN_HIGHZ);
        mode_in_d = iso;
      end else if (!persist_d) begin
        mode_d    = 1'b0;
        highz_d   = 1'b0;
        mode_in_d = 1'b0;
      end
    end else if (tap.test_logic_reset && !persist_q) begin
      mode_d    = 1'b0;
      highz_d   = 1'b0;
      mode_in_d = 1'b0;
    end
  end

  // Gated Reset* (CH-ControlR Reset*): asserted in Test-Logic-Reset only while
  // persistence is off, so a reset pass with the hold on never presets ControlR.
  assign ctrl_reset_n_d = !(tap.test_logic_reset && !persist_q);

  // Asynchronous reset: TRST* and POR must return the pins to system logic with
  // TCK stopped.
  always_ff @(negedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      persist_q      <= 1'b0;
      mode_q         <= 1'b0;
      highz_q        <= 1'b0;
      mode_in_q      <= 1'b0;
      ctrl_reset_n_q <= 1'b0;
    end else begin
      persist_q      <= persist_d;
      mode_q         <= mode_d;
      highz_q        <= highz_d;
      mode_in_q      <= mode_in_d;
      ctrl_reset_n_q <= ctrl_reset_n_d;
    end
  end

  // Straight from the flops: no gate may follow, so none of these can glitch.
  assign pins.persist      = persist_q;
  assign pins.mode         = mode_q;
  assign pins.highz        = highz_q;
  assign pins.mode_in      = mode_in_q;
  assign pins.ctrl_reset_n = ctrl_reset_n_q;

endmodule

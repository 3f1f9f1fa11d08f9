// Test persistence controller (the article's Figure 6): the persistence flop,
// the flops that drive the boundary register's Mode, HighZ, ModeIn and gated
// ControlR Reset* nets, and the preset request behind Reset*, all on the
// falling TCK edge and sequenced so that each edge moves one pad-cell input.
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
  logic preset_req_q;
  logic preset_due_q;
  logic ctrl_reset_n_q;

  logic persist_d;
  logic mode_d;
  logic highz_d;
  logic mode_in_d;
  logic preset_req_d;

  logic next_is_test;
  logic next_is_highz;
  logic ir_exit_or_pause;

  // An undefined pin class counts as PIN_SYSTEM, so it can never seize the pins.
  assign next_is_highz = (tap.next.pin_class == PIN_HIGHZ);
  assign next_is_test = (tap.next.pin_class == PIN_BSR) || next_is_highz;
  assign ir_exit_or_pause = (tap.state == TAP_EXIT1_IR) || (tap.state == TAP_PAUSE_IR)
      || (tap.state == TAP_EXIT2_IR);

  // Mode and ModeIn change only at Update-IR (decided by the instruction becoming
  // current at that edge) and at Test-Logic-Reset with persistence off. With
  // persistence on, non-test instructions leave every net as it is (hold).
  always_comb begin
    persist_d = persist_q;
    mode_d    = mode_q;
    mode_in_d = mode_in_q;
    if (tap.update_ir) begin
      if (tap.next.instr == INSTR_CLAMP_HOLD) begin
        persist_d = 1'b1;
      end else if (tap.next.instr == INSTR_CLAMP_RELEASE) begin
        persist_d = 1'b0;
      end
      if (next_is_test) begin
        mode_d    = 1'b1;
        mode_in_d = iso;
      end else if (!persist_d) begin
        mode_d    = 1'b0;
        mode_in_d = 1'b0;
      end
    end else if (tap.test_logic_reset && !persist_q) begin
      mode_d    = 1'b0;
      mode_in_d = 1'b0;
    end
  end

  // HighZ gates the ControlR enable in front of the Mode mux, so it must never
  // move at an edge where Mode moves. Under Mode it changes only at an Update-IR
  // between two test-class instructions. While Mode is low it is masked: it is
  // preloaded in the IR exit and pause states from the instruction about to
  // become current (every Update-IR follows Exit1-IR or Exit2-IR with the same
  // IR shift stage), kept at Update-IR, where Mode may rise, and cleared at any
  // other edge, which also clears it after Mode falls.
  always_comb begin
    highz_d = highz_q;
    if (mode_q) begin
      if (tap.update_ir && next_is_test) begin
        highz_d = next_is_highz;
      end
    end else if (ir_exit_or_pause) begin
      highz_d = next_is_highz;
    end else if (!tap.update_ir) begin
      highz_d = 1'b0;
    end
  end

  // ControlR preset request (CH-ControlR Reset*): made in Test-Logic-Reset only
  // while persistence is off, so a reset pass with the hold on never presets.
  // Two stages carry it past the edge where Mode falls and the one where HighZ
  // is cleared, so the preset never lands with either.
  assign preset_req_d = tap.test_logic_reset && !persist_q;

  // Asynchronous reset: TRST* and POR must return the pins to system logic with
  // TCK stopped, and must leave a preset request that survives a TAP that
  // leaves Test-Logic-Reset before its first falling edge.
  always_ff @(negedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      persist_q      <= 1'b0;
      mode_q         <= 1'b0;
      mode_in_q      <= 1'b0;
      preset_req_q   <= 1'b1;
      preset_due_q   <= 1'b0;
      ctrl_reset_n_q <= 1'b1;
    end else begin
      persist_q      <= persist_d;
      mode_q         <= mode_d;
      mode_in_q      <= mode_in_d;
      preset_req_q   <= preset_req_d;
      preset_due_q   <= preset_req_q;
      ctrl_reset_n_q <= !preset_due_q;
    end
  end

  // No asynchronous reset: clearing HighZ at TRST* would move it with Mode. TRST*
  // and POR put the TAP in Test-Logic-Reset, so the first falling edge after
  // them clears it while Mode, already low, masks it.
  always_ff @(negedge tck) begin
    highz_q <= highz_d;
  end

  // Straight from the flops: no gate may follow, so none of these can glitch.
  assign pins.persist      = persist_q;
  assign pins.mode         = mode_q;
  assign pins.highz        = highz_q;
  assign pins.mode_in      = mode_in_q;
  assign pins.ctrl_reset_n = ctrl_reset_n_q;

endmodule

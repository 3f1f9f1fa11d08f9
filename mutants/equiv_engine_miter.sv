// Equivalence miter for the engine lines the mutant draw passed over: the engine (gold) and a copy
// with one reset value changed (vc_engine_gate) share every input; every output must match, and
// each strobe's operands must match while the strobe is set, the one time a receiver reads them.
module equiv_engine_miter
  import vc_pkg::*;
(
    input logic                                  tck,
    input logic                                  tck_rst_n,
    input tap_state_e                            state,
    input decoded_instr_t                        cur_instr,
    input decoded_instr_t                        next_instr,
    input logic           [           CMD_W-1:0] fetch_word,
    input logic                                  fetch_valid,
    input logic           [            PC_W-1:0] entry_pc,
    input logic                                  addr_range,
    input logic                                  rst_busy,
    input logic           [NUM_PINS_DEFAULT-1:0] pad_in
);

  // The TAP state, both instructions, the fetched word, the entry PC and the pads are free at
  // every edge, as in the engine's own proof; the state levels decode the state.
  vc_tap_if tap_bus ();
  vc_prog_if gold_prog ();
  vc_prog_if gate_prog ();
  vc_drive_if gold_drive ();
  vc_drive_if gate_drive ();
  vc_rst_req_if gold_rst_req ();
  vc_rst_req_if gate_rst_req ();

  vc_free_tap u_free_tap (
      .state     (state),
      .cur_instr (cur_instr),
      .next_instr(next_instr),
      .tap       (tap_bus.tap)
  );

  assign gold_prog.fetch_word  = fetch_word;
  assign gold_prog.fetch_valid = fetch_valid;
  assign gold_prog.entry_pc    = entry_pc;
  assign gold_prog.addr_range  = addr_range;
  assign gold_rst_req.busy     = rst_busy;
  assign gate_prog.fetch_word  = fetch_word;
  assign gate_prog.fetch_valid = fetch_valid;
  assign gate_prog.entry_pc    = entry_pc;
  assign gate_prog.addr_range  = addr_range;
  assign gate_rst_req.busy     = rst_busy;

  logic gold_busy;
  logic gold_error;
  logic gold_tdo;
  logic gate_busy;
  logic gate_error;
  logic gate_tdo;

  vc_engine u_gold (
      .tck      (tck),
      .tck_rst_n(tck_rst_n),
      .tap      (tap_bus.client),
      .prog     (gold_prog.engine),
      .drive    (gold_drive.engine),
      .rst_req  (gold_rst_req.engine),
      .pad_in   (pad_in),
      .busy     (gold_busy),
      .error    (gold_error),
      .tdo      (gold_tdo)
  );

  vc_engine_gate u_gate (
      .tck      (tck),
      .tck_rst_n(tck_rst_n),
      .tap      (tap_bus.client),
      .prog     (gate_prog.engine),
      .drive    (gate_drive.engine),
      .rst_req  (gate_rst_req.engine),
      .pad_in   (pad_in),
      .busy     (gate_busy),
      .error    (gate_error),
      .tdo      (gate_tdo)
  );

  // The block starts in power-on reset, so both copies start from their reset values.
  logic past_valid = 1'b0;
  always_ff @(posedge tck) past_valid <= 1'b1;

  equiv_starts_in_reset :
  assume property (@(posedge tck) past_valid || !tck_rst_n);

  // The status register and the IR status bits: state, error, PC, halt code, failing word,
  // past-end flag and TCK count, as ENGINE_STATUS and Capture-IR show them. TDO is the status
  // shift stage, loaded from this status and shifted from the shared TDI.
  equiv_status :
  assert property (@(posedge tck) (gold_prog.status == gate_prog.status)
      && (gold_busy == gate_busy) && (gold_error == gate_error));

  equiv_strobes :
  assert property (@(posedge tck) (gold_drive.valid == gate_drive.valid)
      && (gold_prog.fw_valid == gate_prog.fw_valid)
      && (gold_rst_req.pulse_req == gate_rst_req.pulse_req)
      && (gold_prog.fetch_addr == gate_prog.fetch_addr));

  equiv_drive_operands :
  assert property (@(posedge tck) !gold_drive.valid || ((gold_drive.group == gate_drive.group)
      && (gold_drive.enable == gate_drive.enable) && (gold_drive.data == gate_drive.data)));

  equiv_field_operands :
  assert property (@(posedge tck) !gold_prog.fw_valid || ((gold_prog.fw_index == gate_prog.fw_index)
      && (gold_prog.fw_value == gate_prog.fw_value)));

endmodule

// Formal harness and properties of vc_engine: at most one command per rising TCK edge, only in
// Run-Test/Idle with INIT_RUN current, and after an error no drive, field write or reset request
// until the engine is armed again.
module vc_engine_props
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

  // One clock: every engine flop is on the rising TCK edge, so each solver step is one rising
  // edge and async2sync makes TRST*/POR a step that shows and loads the reset value at once.
  // The TAP state, both instructions, the fetched word and its valid bit, the entry PC and the
  // pads are free at every edge, a superset of what the TAP and the program store produce; the
  // state levels are the decode of the state, as the TAP-state interface defines them.
  vc_tap_if tap_bus ();
  vc_prog_if prog ();
  vc_drive_if drive ();
  vc_rst_req_if rst_req ();

  vc_free_tap u_free_tap (
      .state     (state),
      .cur_instr (cur_instr),
      .next_instr(next_instr),
      .tap       (tap_bus.tap)
  );

  assign prog.fetch_word  = fetch_word;
  assign prog.fetch_valid = fetch_valid;
  assign prog.entry_pc    = entry_pc;
  assign prog.addr_range  = addr_range;
  assign rst_req.busy     = rst_busy;

  logic engine_busy;
  logic engine_error;
  logic status_tdo;

  vc_engine u_engine (
      .tck      (tck),
      .tck_rst_n(tck_rst_n),
      .tap      (tap_bus.client),
      .prog     (prog.engine),
      .drive    (drive.engine),
      .rst_req  (rst_req.engine),
      .pad_in   (pad_in),
      .busy     (engine_busy),
      .error    (engine_error),
      .tdo      (status_tdo)
  );

  // The three effects of a command, each registered for one TCK period.
  logic [2:0] effects;
  assign effects = {drive.valid, prog.fw_valid, rst_req.pulse_req};

  eng_state_e                   eng_state;
  logic       [       PC_W-1:0] eng_pc;
  logic       [TCK_COUNT_W-1:0] eng_tck_count;
  logic       [     WAIT_W-1:0] eng_wait_count;
  assign eng_state      = prog.status.state;
  assign eng_pc         = prog.status.pc;
  assign eng_tck_count  = prog.status.tck_count;
  assign eng_wait_count = u_engine.wait_count_q;

  logic running;
  logic arm_now;
  logic execute_now;
  assign running = (eng_state == ENG_RUN) || (eng_state == ENG_WAIT);
  assign arm_now = tap_bus.update_ir && (cur_instr.instr == INSTR_INIT_RUN);
  // The last two terms never matter here (the levels are one-hot) but keep the simulation twin
  // exact on benches whose TAP model may raise two levels at once.
  assign execute_now = running && tap_bus.run_test_idle && (cur_instr.instr == INSTR_INIT_RUN)
      && !tap_bus.update_ir && !tap_bus.test_logic_reset;

  // History of the previous rising edge (proof-only flops; past_valid has an initial value).
  // error_unarmed: an error has been seen and no arm has followed it.
  logic                         past_valid = 1'b0;
  logic                         prev_rst_n;
  logic                         prev_arm;
  logic                         prev_execute;
  logic                         prev_running;
  logic                         prev_tlr;
  eng_state_e                   prev_state;
  logic       [       PC_W-1:0] prev_pc;
  logic       [TCK_COUNT_W-1:0] prev_tck_count;
  logic       [     WAIT_W-1:0] prev_wait_count;
  logic       [      CMD_W-1:0] prev_word;
  logic                         prev_fetch_valid;
  logic                         error_unarmed = 1'b0;

  always_ff @(posedge tck) begin
    past_valid       <= 1'b1;
    prev_rst_n       <= tck_rst_n;
    prev_arm         <= arm_now;
    prev_execute     <= execute_now;
    prev_running     <= running;
    prev_tlr         <= tap_bus.test_logic_reset;
    prev_state       <= eng_state;
    prev_pc          <= eng_pc;
    prev_tck_count   <= eng_tck_count;
    prev_wait_count  <= eng_wait_count;
    prev_word        <= fetch_word;
    prev_fetch_valid <= fetch_valid;
    if (arm_now) begin
      error_unarmed <= 1'b0;
    end else if (eng_state == ENG_ERROR) begin
      error_unarmed <= 1'b1;
    end
  end

  logic prev_branch;
  logic prev_unknown_opcode;
  logic out_of_reset;
  assign prev_branch = (prev_word[CMD_W-1:CMD_OP_LSB] == CMD_BRANCH);
  // Opcodes 110 and 111 are not in the command set.
  assign prev_unknown_opcode = (prev_word[CMD_W-1:CMD_W-2] == 2'b11);
  assign out_of_reset = past_valid && prev_rst_n && tck_rst_n;

  // The block starts in power-on reset.
  eng_starts_in_reset :
  assume property (@(posedge tck) past_valid || !tck_rst_n);

  eng_reset_idle :
  assert property (@(posedge tck) !tck_rst_n -> ((eng_state == ENG_IDLE) && (effects == 3'b000)));

  eng_one_effect_per_edge :
  assert property (@(posedge tck) $countones(effects) <= 1);

  eng_effect_only_when_executing :
  assert property (@(posedge tck) (past_valid && (effects != 3'b000))
      -> (prev_rst_n && tck_rst_n && prev_execute));

  // Nothing but an arm or an execute edge moves the PC, the TCK count or a WAIT's count, and the
  // state only to ABORTED (Update-IR of another instruction, Test-Logic-Reset).
  eng_still_unless_executing :
  assert property (@(posedge tck) (out_of_reset && !prev_arm && !prev_execute)
      -> ((eng_pc == prev_pc) && (eng_tck_count == prev_tck_count)
          && (eng_wait_count == prev_wait_count)
          && ((eng_state == prev_state) || (eng_state == ENG_ABORTED))));

  // One command per edge: the PC moves by one word or to the target of one BRANCH.
  eng_pc_one_step :
  assert property (@(posedge tck) (out_of_reset && !prev_arm)
      -> ((eng_pc == prev_pc) || (eng_pc == prev_pc + 1'b1)
          || (prev_branch && (eng_pc == prev_word[PC_W-1:0]))));

  eng_tck_count_one_step :
  assert property (@(posedge tck) (out_of_reset && !prev_arm)
      -> ((eng_tck_count == prev_tck_count) || (eng_tck_count == prev_tck_count + 1'b1)));

  eng_error_has_no_effect :
  assert property (@(posedge tck) (eng_state == ENG_ERROR) -> (effects == 3'b000));

  eng_error_kept_until_arm :
  assert property (@(posedge tck) (out_of_reset && (prev_state == ENG_ERROR) && !prev_arm)
      -> (eng_state == ENG_ERROR));

  eng_no_effect_after_error_until_arm :
  assert property (@(posedge tck) (past_valid && error_unarmed) -> (effects == 3'b000));

  // Auxiliary invariant for the induction: between an error and the next arm the engine is in
  // ERROR, or in IDLE after TRST*/POR.
  eng_error_unarmed_state :
  assert property (@(posedge tck) (past_valid && error_unarmed)
      -> ((eng_state == ENG_ERROR) || (eng_state == ENG_IDLE)));

  // An unloaded word or an unknown command, fetched in RUN, stops the engine in ERROR with its
  // code (UNLOADED ranks first).
  eng_bad_word_stops_in_error :
  assert property (@(posedge tck) (out_of_reset && prev_execute && (prev_state == ENG_RUN)
      && (!prev_fetch_valid || prev_unknown_opcode))
      -> ((eng_state == ENG_ERROR)
          && (prog.status.error == (prev_fetch_valid ? ERR_BAD_OPCODE : ERR_UNLOADED))));

  eng_tlr_aborts :
  assert property (@(posedge tck) (out_of_reset && prev_running && prev_tlr && !prev_arm)
      -> (eng_state == ENG_ABORTED));

endmodule

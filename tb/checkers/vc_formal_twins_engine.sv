// Simulation twin of the vc_engine proof in formal/: one command per edge, effects only when
// executing, nothing after an error, as concurrent SVA bound to every vc_engine.
// A reset between two edges, which the proof models as one reset step, is tracked by a flag.

module vc_formal_twins_engine
  import vc_pkg::*;
(
    input logic                        tck,
    input logic                        tck_rst_n,
    input logic                        test_logic_reset,
    input logic                        run_test_idle,
    input logic                        update_ir,
    input decoded_instr_t              cur,
    input logic           [ CMD_W-1:0] fetch_word,
    input logic                        fetch_valid,
    input eng_status_t                 status,
    input logic           [WAIT_W-1:0] wait_count,
    input logic                        drive_valid,
    input logic                        field_valid,
    input logic                        pulse_req
);

  // reset_seen: TRST*/POR since the previous rising edge; started: a reset has been seen.
  bit reset_seen = 1'b0;
  bit started = 1'b0;
  bit error_unarmed = 1'b0;
  always @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) reset_seen <= 1'b1;
    else reset_seen <= 1'b0;
  end
  always @(posedge tck) if (reset_seen) started <= 1'b1;

  logic       [            2:0] effects;
  logic                         running;
  logic                         arm_now;
  logic                         execute_now;
  logic                         reset_now;
  logic       [       PC_W-1:0] pc_plus_one;
  logic       [TCK_COUNT_W-1:0] count_plus_one;
  logic                         branch_now;
  logic                         bad_word;
  eng_error_e                   bad_word_error;
  assign effects = {drive_valid, field_valid, pulse_req};
  assign running = (status.state == ENG_RUN) || (status.state == ENG_WAIT);
  assign arm_now = update_ir && (cur.instr == INSTR_INIT_RUN);
  assign execute_now = running && run_test_idle && (cur.instr == INSTR_INIT_RUN) && !update_ir
      && !test_logic_reset;
  assign reset_now = !tck_rst_n || reset_seen;
  assign pc_plus_one = status.pc + 1'b1;
  assign count_plus_one = status.tck_count + 1'b1;
  assign branch_now = (fetch_word[CMD_W-1:CMD_OP_LSB] == CMD_BRANCH);
  // An unloaded word, or opcode 110 or 111; UNLOADED ranks first.
  assign bad_word = !fetch_valid || (fetch_word[CMD_W-1:CMD_W-2] == 2'b11);
  assign bad_word_error = fetch_valid ? ERR_BAD_OPCODE : ERR_UNLOADED;

  // An error seen and no arm since; and the status of the previous rising edge.
  logic       [       PC_W-1:0] prev_pc;
  logic       [       PC_W-1:0] prev_pc_next;
  logic       [       PC_W-1:0] prev_pc_branch;
  logic       [TCK_COUNT_W-1:0] prev_count;
  logic       [TCK_COUNT_W-1:0] prev_count_next;
  logic       [     WAIT_W-1:0] prev_wait;
  eng_state_e                   prev_state;
  eng_error_e                   prev_bad_word_error;
  always @(posedge tck) begin
    if (arm_now) error_unarmed <= 1'b0;
    else if (status.state == ENG_ERROR) error_unarmed <= 1'b1;
    prev_pc             <= status.pc;
    prev_pc_next        <= pc_plus_one;
    prev_pc_branch      <= branch_now ? fetch_word[PC_W-1:0] : status.pc;
    prev_count          <= status.tck_count;
    prev_count_next     <= count_plus_one;
    prev_wait           <= wait_count;
    prev_state          <= status.state;
    prev_bad_word_error <= bad_word_error;
  end

  logic engine_still;
  logic pc_one_step;
  logic count_one_step;
  assign engine_still = (status.pc == prev_pc) && (status.tck_count == prev_count)
      && (wait_count == prev_wait)
      && ((status.state == prev_state) || (status.state == ENG_ABORTED));
  assign pc_one_step = (status.pc == prev_pc) || (status.pc == prev_pc_next)
      || (status.pc == prev_pc_branch);
  assign count_one_step = (status.tck_count == prev_count) || (status.tck_count == prev_count_next);

  eng_reset_idle :
  assert property (@(posedge tck) reset_now |-> ((status.state == ENG_IDLE) && (effects == 3'b000)))
  else $fatal(1, "FAIL %m: eng_reset_idle");

  eng_one_effect_per_edge :
  assert property (@(posedge tck) started |-> $onehot0(effects))
  else $fatal(1, "FAIL %m: eng_one_effect_per_edge");

  // Each property below reads: what the edge after this one may show; a reset between the two
  // edges (reset_seen there) is the proofs' reset step.
  eng_effect_only_when_executing :
  assert property (@(posedge tck) (started && !(tck_rst_n && execute_now)) |=> (effects == 3'b000))
  else $fatal(1, "FAIL %m: eng_effect_only_when_executing");

  eng_still_unless_executing :
  assert property (@(posedge tck) (started && tck_rst_n && !arm_now && !execute_now) |=> (
      engine_still || reset_now))
  else $fatal(1, "FAIL %m: eng_still_unless_executing");

  eng_pc_one_step :
  assert property (@(posedge tck) (started && tck_rst_n && !arm_now) |=> (pc_one_step || reset_now))
  else $fatal(1, "FAIL %m: eng_pc_one_step");

  eng_tck_count_one_step :
  assert property (@(posedge tck) (started && tck_rst_n && !arm_now) |=> (count_one_step
      || reset_now))
  else $fatal(1, "FAIL %m: eng_tck_count_one_step");

  eng_error_has_no_effect :
  assert property (@(posedge tck) (started && (status.state == ENG_ERROR)) |-> (effects == 3'b000))
  else $fatal(1, "FAIL %m: eng_error_has_no_effect");

  eng_error_kept_until_arm :
  assert property (@(posedge tck) (started && tck_rst_n && (status.state == ENG_ERROR) && !arm_now)
      |=> (reset_now || (status.state == ENG_ERROR)))
  else $fatal(1, "FAIL %m: eng_error_kept_until_arm");

  eng_no_effect_after_error_until_arm :
  assert property (@(posedge tck) (started && error_unarmed) |-> (effects == 3'b000))
  else $fatal(1, "FAIL %m: eng_no_effect_after_error_until_arm");

  eng_error_unarmed_state :
  assert property (@(posedge tck) (started && error_unarmed) |-> (
      (status.state == ENG_ERROR) || (status.state == ENG_IDLE)))
  else $fatal(1, "FAIL %m: eng_error_unarmed_state");

  eng_bad_word_stops_in_error :
  assert property (@(posedge tck) (started && tck_rst_n && execute_now
      && (status.state == ENG_RUN) && bad_word) |=> (reset_now
      || ((status.state == ENG_ERROR) && (status.error == prev_bad_word_error))))
  else $fatal(1, "FAIL %m: eng_bad_word_stops_in_error");

  eng_tlr_aborts :
  assert property (@(posedge tck) (started && tck_rst_n && running && test_logic_reset && !arm_now)
      |=> (reset_now || (status.state == ENG_ABORTED)))
  else $fatal(1, "FAIL %m: eng_tlr_aborts");

endmodule

bind vc_engine vc_formal_twins_engine u_vc_formal_twins_engine (
    .tck             (tck),
    .tck_rst_n       (tck_rst_n),
    .test_logic_reset(tap.test_logic_reset),
    .run_test_idle   (tap.run_test_idle),
    .update_ir       (tap.update_ir),
    .cur             (tap.cur),
    .fetch_word      (prog.fetch_word),
    .fetch_valid     (prog.fetch_valid),
    .status          (prog.status),
    .wait_count      (wait_count_q),
    .drive_valid     (drive.valid),
    .field_valid     (prog.fw_valid),
    .pulse_req       (rst_req.pulse_req)
);

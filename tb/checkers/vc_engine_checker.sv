// Bound checker of vc_engine: one command per rising TCK edge in Run-Test/Idle with INIT_RUN
// current and none elsewhere, effects that match the fetched word, no effect once in ERROR, the
// arm and abort transitions, and a status that holds still whenever the engine does not execute.
module vc_engine_checker
  import vc_pkg::*;
(
    input logic                          tck,
    input logic                          tck_rst_n,
    input tap_state_e                    state,
    input instr_e                        cur_instr,
    input logic        [       PC_W-1:0] fetch_addr,
    input logic        [      CMD_W-1:0] fetch_word,
    input logic                          fetch_valid,
    input logic        [       PC_W-1:0] entry_pc,
    input logic                          fw_valid,
    input logic        [FIELD_IDX_W-1:0] fw_index,
    input logic        [    FIELD_W-1:0] fw_value,
    input logic                          drive_valid,
    input logic        [GROUP_IDX_W-1:0] drive_group,
    input logic                          drive_enable,
    input logic        [            7:0] drive_data,
    input logic                          pulse_req,
    input eng_status_t                   status,
    input logic                          busy,
    input logic                          error
);

  localparam logic [TCK_COUNT_W-1:0] COUNT_MAX = '1;

  string fail_tag;
  initial begin
    string test_name;
    string path;
    int unsigned dot;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unknown";
    path = $sformatf("%m");
    dot  = 0;
    while (dot < path.len() && path[dot] != ".") dot++;
    fail_tag = $sformatf("FAIL %s.%s: vc_engine_checker %m", path.substr(0, dot - 1), test_name);
  end

  // Checks start at the second rising edge after a TRST*/POR release, when every sampled value
  // and its $past come from the reset state or later.
  int unsigned edges_since_reset = 0;
  bit          reset_seen = 1'b0;
  always @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      edges_since_reset <= 0;
      reset_seen <= 1'b1;
    end else if (reset_seen && edges_since_reset < 2) begin
      edges_since_reset <= edges_since_reset + 1;
    end
  end

  logic checked;
  assign checked = reset_seen && (edges_since_reset >= 2);

  // What the rising edge ahead must do, from the TAP and the status before it.
  logic running;
  logic exec_edge;
  logic arm_edge;
  logic abort_edge;
  logic [2:0] effects;
  logic [2:0] fetched_op;
  assign running = (status.state == ENG_RUN) || (status.state == ENG_WAIT);
  assign exec_edge = (state == TAP_RUN_TEST_IDLE) && (cur_instr == INSTR_INIT_RUN) && running;
  assign arm_edge = (state == TAP_UPDATE_IR) && (cur_instr == INSTR_INIT_RUN);
  assign abort_edge = running && (((state == TAP_UPDATE_IR) && (cur_instr != INSTR_INIT_RUN))
                                  || (state == TAP_TEST_LOGIC_RESET));
  assign effects = {drive_valid, fw_valid, pulse_req};
  assign fetched_op = fetch_word[15:CMD_OP_LSB];

  // The status the engine itself owns: addr_range comes from program writes, rst_busy from the
  // pulse generator.
  function automatic eng_status_t engine_part(input eng_status_t value);
    eng_status_t masked;
    masked = value;
    masked.addr_range = 1'b0;
    masked.rst_busy = 1'b0;
    return masked;
  endfunction

  function automatic logic [TCK_COUNT_W-1:0] count_after(input logic [TCK_COUNT_W-1:0] value);
    return (value == COUNT_MAX) ? COUNT_MAX : value + 1'b1;
  endfunction

  eng_status_t own_status;
  assign own_status = engine_part(status);

  a_outputs_follow_state :
  assert property (@(posedge tck) disable iff (!tck_rst_n)
      checked |-> (busy == running) && (error == (status.state == ENG_ERROR)))
  else begin
    $display("%s busy/error outputs disagree with the status state %0d", fail_tag, status.state);
    $fatal(1);
  end

  a_one_effect_per_edge :
  assert property (@(posedge tck) disable iff (!tck_rst_n) checked |-> $onehot0(effects))
  else begin
    $display("%s more than one command effect from one rising edge: %b", fail_tag, effects);
    $fatal(1);
  end

  a_effect_only_from_execution :
  assert property (@(posedge tck) disable iff (!tck_rst_n) (checked && (effects != '0)) |-> $past(
      exec_edge
  ))
  else begin
    $display("%s DRIVE/field write/reset request from an edge that executes nothing", fail_tag);
    $fatal(1);
  end

  a_no_effect_in_error :
  assert property (@(posedge tck) disable iff (!tck_rst_n)
      (checked && (status.state == ENG_ERROR)) |-> (effects == '0))
  else begin
    $display("%s an effect while the engine is in ERROR", fail_tag);
    $fatal(1);
  end

  a_drive_matches_word :
  assert property (@(posedge tck) disable iff (!tck_rst_n) (checked && drive_valid) |-> ($past(
      status.state
  ) == ENG_RUN) && ($past(
      fetched_op
  ) == CMD_DRIVE) && (drive_group == $past(
      fetch_word[12:9]
  )) && (drive_enable == $past(
      fetch_word[8]
  )) && (drive_data == $past(
      fetch_word[7:0]
  )))
  else begin
    $display("%s DRIVE group %0d enable %b data %02h does not match the fetched word", fail_tag,
             drive_group, drive_enable, drive_data);
    $fatal(1);
  end

  a_field_write_matches_word :
  assert property (@(posedge tck) disable iff (!tck_rst_n) (checked && fw_valid) |-> ($past(
      status.state
  ) == ENG_RUN) && ($past(
      fetched_op
  ) == CMD_SET_FIELD) && (fw_index == $past(
      fetch_word[12:9]
  )) && (fw_value == $past(
      fetch_word[7:0]
  )))
  else begin
    $display("%s field write %0d=%02h does not match the fetched word", fail_tag, fw_index,
             fw_value);
    $fatal(1);
  end

  a_pulse_matches_word :
  assert property (@(posedge tck) disable iff (!tck_rst_n) (checked && pulse_req) |-> ($past(
      status.state
  ) == ENG_RUN) && ($past(
      fetched_op
  ) == CMD_PULSE_RESET))
  else begin
    $display("%s reset request not from a PULSE_RESET word", fail_tag);
    $fatal(1);
  end

  a_execution_counted :
  assert property (@(posedge tck) disable iff (!tck_rst_n) (checked && $past(
      exec_edge
  )) |-> (status.tck_count == count_after(
      $past(status.tck_count)
  )))
  else begin
    $display("%s an executing edge did not advance the TCK count by one", fail_tag);
    $fatal(1);
  end

  a_error_captures_word :
  assert property (@(posedge tck) disable iff (!tck_rst_n) (checked && $past(
      exec_edge
  ) && (status.state == ENG_ERROR)) |-> ($past(
      status.state
  ) == ENG_RUN) && (status.error != ERR_NONE) && (status.pc == $past(
      status.pc
  )) && (status.fail_word == ($past(
      fetch_valid
  ) ? $past(
      fetch_word
  ) : '0)))
  else begin
    $display("%s error entry with code %0d pc %0d word %04h", fail_tag, status.error, status.pc,
             status.fail_word);
    $fatal(1);
  end

  a_arm_clears :
  assert property (@(posedge tck) disable iff (!tck_rst_n) (checked && $past(
      arm_edge
  )) |-> (status.state == ENG_RUN) && (status.pc == $past(
      entry_pc
  )) && (status.error == ERR_NONE) && (status.halt_code == '0) && (status.fail_word == '0) &&
      !status.past_end && (status.tck_count == '0))
  else begin
    $display("%s arm did not give RUN at ENTRY_PC with the status cleared", fail_tag);
    $fatal(1);
  end

  a_abort_keeps_status :
  assert property (@(posedge tck) disable iff (!tck_rst_n) (checked && $past(
      abort_edge
  )) |-> (status.state == ENG_ABORTED) && (status.pc == $past(
      status.pc
  )) && (status.tck_count == $past(
      status.tck_count
  )) && (status.error == $past(
      status.error
  )) && (status.fail_word == $past(
      status.fail_word
  )))
  else begin
    $display("%s abort did not give ABORTED with the status kept", fail_tag);
    $fatal(1);
  end

  a_stable_when_not_executing :
  assert property (@(posedge tck) disable iff (!tck_rst_n) (checked && !$past(
      exec_edge
  ) && !$past(
      arm_edge
  ) && !$past(
      abort_edge
  )) |-> (own_status == $past(
      own_status
  )))
  else begin
    $display("%s status changed at an edge that neither executes, arms nor aborts", fail_tag);
    $fatal(1);
  end

  a_fetch_at_pc :
  assert property (@(posedge tck) disable iff (!tck_rst_n)
      (checked && running) |-> (fetch_addr == status.pc))
  else begin
    $display("%s fetch address %0d is not the PC %0d", fail_tag, fetch_addr, status.pc);
    $fatal(1);
  end

  // Counts, so that a bench in which the engine never ran shows it.
  longint unsigned exec_count = 0;
  longint unsigned wait_tick_count = 0;
  longint unsigned paused_count = 0;
  longint unsigned drive_count = 0;
  longint unsigned field_write_count = 0;
  longint unsigned pulse_count = 0;
  longint unsigned arm_count = 0;
  longint unsigned abort_count = 0;
  longint unsigned error_count = 0;
  eng_state_e previous_state;
  always @(posedge tck) begin
    if (tck_rst_n && checked) begin
      if (exec_edge) exec_count++;
      if (exec_edge && status.state == ENG_WAIT) wait_tick_count++;
      if (running && !exec_edge && !abort_edge && !arm_edge) paused_count++;
      if (drive_valid) drive_count++;
      if (fw_valid) field_write_count++;
      if (pulse_req) pulse_count++;
      if (arm_edge) arm_count++;
      if (abort_edge) abort_count++;
      if (status.state == ENG_ERROR && previous_state != ENG_ERROR) error_count++;
    end
    previous_state <= status.state;
  end

  final begin
    $display("COVER engine_exec %0d", exec_count);
    $display("COVER engine_wait_tick %0d", wait_tick_count);
    $display("COVER engine_paused_edge %0d", paused_count);
    $display("COVER engine_drive %0d", drive_count);
    $display("COVER engine_field_write %0d", field_write_count);
    $display("COVER engine_pulse_req %0d", pulse_count);
    $display("COVER engine_arm %0d", arm_count);
    $display("COVER engine_abort %0d", abort_count);
    $display("COVER engine_error_entry %0d", error_count);
  end

endmodule

bind vc_engine vc_engine_checker u_vc_engine_checker (
    .tck         (tck),
    .tck_rst_n   (tck_rst_n),
    .state       (tap.state),
    .cur_instr   (tap.cur.instr),
    .fetch_addr  (prog.fetch_addr),
    .fetch_word  (prog.fetch_word),
    .fetch_valid (prog.fetch_valid),
    .entry_pc    (prog.entry_pc),
    .fw_valid    (prog.fw_valid),
    .fw_index    (prog.fw_index),
    .fw_value    (prog.fw_value),
    .drive_valid (drive.valid),
    .drive_group (drive.group),
    .drive_enable(drive.enable),
    .drive_data  (drive.data),
    .pulse_req   (rst_req.pulse_req),
    .status      (prog.status),
    .busy        (busy),
    .error       (error)
);

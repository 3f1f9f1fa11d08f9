// INIT_RUN engine: executes one program command per rising TCK edge in
// Run-Test/Idle while INIT_RUN is current, fetching combinationally from the
// program store, and holds the ENGINE_STATUS register.
module vc_engine
  import vc_pkg::*;
#(
    parameter int unsigned NUM_PINS = NUM_PINS_DEFAULT,
    parameter int unsigned PINS_PER_CTRL = PINS_PER_CTRL_DEFAULT,
    parameter int unsigned NUM_GROUPS = num_groups(NUM_PINS, PINS_PER_CTRL),
    parameter int unsigned NUM_FIELDS = NUM_FIELDS_DEFAULT,
    parameter int unsigned CMD_DEPTH = CMD_DEPTH_DEFAULT
) (
    input  logic                               tck,
    input  logic                               tck_rst_n,
           vc_tap_if.client                    tap,
           vc_prog_if.engine                   prog,
           vc_drive_if.engine                  drive,
           vc_rst_req_if.engine                rst_req,
    input  logic                [NUM_PINS-1:0] pad_in,
    output logic                               busy,
    output logic                               error,
    output logic                               tdo
);

  if (NUM_PINS < 1 || NUM_PINS > MAX_PINS) begin : g_bad_num_pins
    $error("NUM_PINS must be 1..%0d", MAX_PINS);
  end
  if (PINS_PER_CTRL < 1 || PINS_PER_CTRL > MAX_PINS_PER_CTRL) begin : g_bad_pins_per_ctrl
    $error("PINS_PER_CTRL must be 1..%0d", MAX_PINS_PER_CTRL);
  end
  if (NUM_GROUPS != num_groups(
          NUM_PINS, PINS_PER_CTRL
      ) || NUM_GROUPS > MAX_GROUPS) begin : g_bad_num_groups
    $error("NUM_GROUPS must be ceil(NUM_PINS / PINS_PER_CTRL) and at most %0d", MAX_GROUPS);
  end
  if (NUM_FIELDS < 1 || NUM_FIELDS > MAX_FIELDS) begin : g_bad_num_fields
    $error("NUM_FIELDS must be 1..%0d", MAX_FIELDS);
  end
  if (CMD_DEPTH < MIN_CMD_DEPTH || CMD_DEPTH > MAX_CMD_DEPTH) begin : g_bad_cmd_depth
    $error("CMD_DEPTH must be %0d..%0d", MIN_CMD_DEPTH, MAX_CMD_DEPTH);
  end

  localparam logic [PC_W-1:0] LAST_PC = PC_W'(CMD_DEPTH - 1);
  localparam logic [WAIT_W-1:0] WAIT_LAST_TICK = WAIT_W'(1);

  // DRIVE data bits at and above a group's pin count are reserved; the last
  // group may be shorter. A group index past NUM_GROUPS takes the nominal
  // PINS_PER_CTRL width, so a wrong index with well-formed data reports
  // GROUP_RANGE, the error that names the real fault.
  /* verilator coverage_off */  // constant function: runs at elaboration only
  function automatic logic [MAX_GROUPS*DRIVE_DATA_W-1:0] drive_reserved_table();
    logic [MAX_GROUPS*DRIVE_DATA_W-1:0] table_bits;
    int                                 group_width;
    int                                 pins_left;
    table_bits = '0;
    for (int group = 0; group < int'(MAX_GROUPS); group++) begin
      group_width = int'(PINS_PER_CTRL);
      pins_left   = int'(NUM_PINS) - group * int'(PINS_PER_CTRL);
      if (group < int'(NUM_GROUPS) && pins_left < group_width) begin
        group_width = pins_left;
      end
      for (int data_bit = 0; data_bit < int'(DRIVE_DATA_W); data_bit++) begin
        table_bits[group*int'(DRIVE_DATA_W)+data_bit] = (data_bit >= group_width);
      end
    end
    return table_bits;
  endfunction
  /* verilator coverage_on */

  localparam logic [MAX_GROUPS*DRIVE_DATA_W-1:0] DRIVE_RESERVED = drive_reserved_table();

  // ------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------
  eng_state_e                     state_q;
  eng_state_e                     state_d;
  logic        [        PC_W-1:0] pc_q;
  logic        [        PC_W-1:0] pc_d;
  eng_error_e                     error_q;
  eng_error_e                     error_d;
  logic        [ HALT_CODE_W-1:0] halt_code_q;
  logic        [ HALT_CODE_W-1:0] halt_code_d;
  logic        [       CMD_W-1:0] fail_word_q;
  logic        [       CMD_W-1:0] fail_word_d;
  logic                           past_end_q;
  logic                           past_end_d;
  logic        [      WAIT_W-1:0] wait_count_q;
  logic        [      WAIT_W-1:0] wait_count_d;
  logic        [ TCK_COUNT_W-1:0] tck_count_q;
  logic        [ TCK_COUNT_W-1:0] tck_count_d;
  logic                           drive_valid_q;
  logic                           drive_valid_d;
  logic        [ GROUP_IDX_W-1:0] drive_group_q;
  logic                           drive_enable_q;
  logic        [DRIVE_DATA_W-1:0] drive_data_q;
  logic                           field_valid_q;
  logic                           field_valid_d;
  logic        [ FIELD_IDX_W-1:0] field_index_q;
  logic        [     FIELD_W-1:0] field_value_q;
  logic                           pulse_req_q;
  logic                           pulse_req_d;

  // ------------------------------------------------------------------
  // Decode of the fetched word
  // ------------------------------------------------------------------
  logic        [       CMD_W-1:0] word;
  cmd_op_e                        opcode;
  logic                           known_opcode;
  logic        [ HALT_CODE_W-1:0] halt_code;
  logic        [ FIELD_IDX_W-1:0] field_index;
  logic        [     FIELD_W-1:0] field_value;
  logic        [      WAIT_W-1:0] wait_count;
  logic        [ GROUP_IDX_W-1:0] group_index;
  logic                           drive_enable;
  logic        [DRIVE_DATA_W-1:0] drive_data;
  logic        [   PIN_IDX_W-1:0] pin_index;
  logic                           branch_expected;
  logic        [        PC_W-1:0] branch_target;
  logic        [       CMD_W-1:0] reserved_mask;
  eng_error_e                     cmd_error;
  logic        [    MAX_PINS-1:0] pad_sync;
  logic                           branch_taken;
  logic                           execute;
  logic                           arm;
  logic                           abort;
  logic                           running;
  logic                           advance;
  logic                           status_selected;
  logic        [    STATUS_W-1:0] status_shift;
  eng_status_t                    status;

  assign prog.fetch_addr = pc_q;
  assign word            = prog.fetch_word;

  assign opcode          = cmd_op_e'(word[CMD_OP_LSB+:CMD_OP_W]);
  assign halt_code       = word[HALT_CODE_LSB+:HALT_CODE_W];
  assign field_index     = word[FIELD_IDX_LSB+:FIELD_IDX_W];
  assign field_value     = word[FIELD_VALUE_LSB+:FIELD_W];
  assign wait_count      = word[WAIT_COUNT_LSB+:WAIT_W];
  assign group_index     = word[GROUP_IDX_LSB+:GROUP_IDX_W];
  assign drive_enable    = word[DRIVE_ENABLE_BIT];
  assign drive_data      = word[DRIVE_DATA_LSB+:DRIVE_DATA_W];
  assign pin_index       = word[PIN_IDX_LSB+:PIN_IDX_W];
  assign branch_expected = word[BRANCH_EXPECTED_BIT];
  assign branch_target   = word[BRANCH_TARGET_LSB+:PC_W];

  always_comb begin
    known_opcode = 1'b1;
    case (opcode)
      CMD_HALT:        reserved_mask = RSV_HALT;
      CMD_SET_FIELD:   reserved_mask = RSV_SET_FIELD;
      CMD_WAIT:        reserved_mask = RSV_WAIT;
      CMD_DRIVE: begin
        reserved_mask = RSV_DRIVE;
        reserved_mask[DRIVE_DATA_LSB+:DRIVE_DATA_W] =
            DRIVE_RESERVED[group_index*DRIVE_DATA_W+:DRIVE_DATA_W];
      end
      CMD_BRANCH:      reserved_mask = RSV_BRANCH;
      CMD_PULSE_RESET: reserved_mask = RSV_PULSE_RESET;
      default: begin
        known_opcode  = 1'b0;
        reserved_mask = '0;
      end
    endcase
  end

  // Every check is computed in parallel from the word; only the priority
  // chain below is serial, so decode stays one shallow level of logic.
  always_comb begin
    if (!prog.fetch_valid) begin
      cmd_error = ERR_UNLOADED;
    end else if (!known_opcode) begin
      cmd_error = ERR_BAD_OPCODE;
    end else if ((word & reserved_mask) != '0) begin
      cmd_error = ERR_RESERVED;
    end else if (opcode == CMD_SET_FIELD && 32'(field_index) >= NUM_FIELDS) begin
      cmd_error = ERR_FIELD_RANGE;
    end else if (opcode == CMD_DRIVE && 32'(group_index) >= NUM_GROUPS) begin
      cmd_error = ERR_GROUP_RANGE;
    end else if (opcode == CMD_BRANCH && 32'(pin_index) >= NUM_PINS) begin
      cmd_error = ERR_PIN_RANGE;
    end else if (opcode == CMD_BRANCH && 32'(branch_target) >= CMD_DEPTH) begin
      cmd_error = ERR_TARGET_RANGE;
    end else begin
      cmd_error = ERR_NONE;
    end
  end

  // BRANCH reads the pads through one synchronizer per pin. They are
  // datapath (no reset); the unused upper indices read 0 and are never
  // selected, since a pin index at or above NUM_PINS is an error.
  for (genvar pin = 0; pin < NUM_PINS; pin++) begin : g_pad_sync
    vc_sync_2ff #(
        .RESET_VALUE(1'b0)
    ) u_pad_sync (
        .clk  (tck),
        .rst_n(1'b1),
        .d    (pad_in[pin]),
        .q    (pad_sync[pin])
    );
  end
  if (NUM_PINS < MAX_PINS) begin : g_pad_sync_unused
    assign pad_sync[MAX_PINS-1:NUM_PINS] = '0;
  end

  assign branch_taken = (pad_sync[pin_index] == branch_expected);

  // ------------------------------------------------------------------
  // Life cycle and execute: one combinational stage from PC to next state
  // ------------------------------------------------------------------
  assign running = (state_q == ENG_RUN) || (state_q == ENG_WAIT);
  assign arm = tap.update_ir && (tap.cur.instr == INSTR_INIT_RUN);
  assign abort   = running && ((tap.update_ir && (tap.cur.instr != INSTR_INIT_RUN))
                            || tap.test_logic_reset);
  assign execute = running && tap.run_test_idle && (tap.cur.instr == INSTR_INIT_RUN);

  always_comb begin
    state_d       = state_q;
    pc_d          = pc_q;
    error_d       = error_q;
    halt_code_d   = halt_code_q;
    fail_word_d   = fail_word_q;
    past_end_d    = past_end_q;
    wait_count_d  = wait_count_q;
    tck_count_d   = tck_count_q;
    drive_valid_d = 1'b0;
    field_valid_d = 1'b0;
    pulse_req_d   = 1'b0;
    advance       = 1'b0;

    if (arm) begin
      state_d      = ENG_RUN;
      pc_d         = prog.entry_pc;
      error_d      = ERR_NONE;
      halt_code_d  = '0;
      fail_word_d  = '0;
      past_end_d   = 1'b0;
      wait_count_d = '0;
      tck_count_d  = '0;
    end else if (abort) begin
      state_d = ENG_ABORTED;
    end else if (execute) begin
      if (tck_count_q != '1) begin
        tck_count_d = tck_count_q + 1'b1;
      end
      if (state_q == ENG_WAIT) begin
        // The word was decoded on the WAIT's first tick; count the rest.
        wait_count_d = wait_count_q - 1'b1;
        advance      = (wait_count_q == WAIT_LAST_TICK);
      end else if (cmd_error != ERR_NONE) begin
        // The failing command has no effect: no drive, field write or pulse.
        state_d     = ENG_ERROR;
        error_d     = cmd_error;
        fail_word_d = word;
      end else begin
        case (opcode)
          CMD_HALT: begin
            state_d     = ENG_DONE;
            halt_code_d = halt_code;
          end
          CMD_SET_FIELD: begin
            field_valid_d = 1'b1;
            advance       = 1'b1;
          end
          CMD_WAIT: begin
            if (wait_count == '0) begin
              advance = 1'b1;
            end else begin
              state_d      = ENG_WAIT;
              wait_count_d = wait_count;
            end
          end
          CMD_DRIVE: begin
            drive_valid_d = 1'b1;
            advance       = 1'b1;
          end
          CMD_BRANCH: begin
            if (branch_taken) begin
              pc_d = branch_target;
            end else begin
              advance = 1'b1;
            end
          end
          CMD_PULSE_RESET: begin
            pulse_req_d = 1'b1;
            advance     = 1'b1;
          end
          /* verilator coverage_off */  // unreachable: opcodes 110 and 111 stop as BAD_OPCODE first
          default: begin
            // Opcodes 110 and 111 are caught as BAD_OPCODE above.
          end
          /* verilator coverage_on */
        endcase
      end

      // Past the last word the engine stops as at a HALT, with the flag.
      if (advance) begin
        if (pc_q == LAST_PC) begin
          state_d    = ENG_DONE;
          past_end_d = 1'b1;
        end else begin
          state_d = ENG_RUN;
          pc_d    = pc_q + 1'b1;
        end
      end
    end
  end

  // Control and status: asynchronous reset, so TRST* aborts a program with
  // TCK stopped.
  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      state_q      <= ENG_IDLE;
      pc_q         <= '0;
      error_q      <= ERR_NONE;
      halt_code_q  <= '0;
      fail_word_q  <= '0;
      past_end_q   <= 1'b0;
      wait_count_q <= '0;
      tck_count_q  <= '0;
    end else begin
      state_q      <= state_d;
      pc_q         <= pc_d;
      error_q      <= error_d;
      halt_code_q  <= halt_code_d;
      fail_word_q  <= fail_word_d;
      past_end_q   <= past_end_d;
      wait_count_q <= wait_count_d;
      tck_count_q  <= tck_count_d;
    end
  end

  // Effects are registered at the rising edge and valid for exactly one TCK
  // period; the receiving unit applies them at the next falling edge.
  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      drive_valid_q  <= 1'b0;
      drive_group_q  <= '0;
      drive_enable_q <= 1'b0;
      drive_data_q   <= '0;
      field_valid_q  <= 1'b0;
      field_index_q  <= '0;
      field_value_q  <= '0;
      pulse_req_q    <= 1'b0;
    end else begin
      drive_valid_q <= drive_valid_d;
      field_valid_q <= field_valid_d;
      pulse_req_q   <= pulse_req_d;
      if (drive_valid_d) begin
        drive_group_q  <= group_index;
        drive_enable_q <= drive_enable;
        drive_data_q   <= drive_data;
      end
      if (field_valid_d) begin
        field_index_q <= field_index;
        field_value_q <= field_value;
      end
    end
  end

  assign drive.valid       = drive_valid_q;
  assign drive.group       = drive_group_q;
  assign drive.enable      = drive_enable_q;
  assign drive.data        = drive_data_q;
  assign prog.fw_valid     = field_valid_q;
  assign prog.fw_index     = field_index_q;
  assign prog.fw_value     = field_value_q;
  assign rst_req.pulse_req = pulse_req_q;

  // ------------------------------------------------------------------
  // Status and the ENGINE_STATUS data register (capture and shift only)
  // ------------------------------------------------------------------
  always_comb begin
    status            = '0;
    status.state      = state_q;
    status.error      = error_q;
    status.pc         = pc_q;
    status.halt_code  = halt_code_q;
    status.fail_word  = fail_word_q;
    status.past_end   = past_end_q;
    status.addr_range = prog.addr_range;
    status.rst_busy   = rst_req.busy;
    status.tck_count  = tck_count_q;
  end

  assign prog.status     = status;
  assign busy            = running;
  assign error           = (state_q == ENG_ERROR);

  assign status_selected = (tap.cur.dr_sel == DR_ENGINE_STATUS);

  // Datapath, no reset: loaded at every Capture-DR before a bit reaches TDO.
  always_ff @(posedge tck) begin
    if (status_selected && tap.capture_dr) begin
      status_shift <= status;
    end else if (status_selected && tap.shift_dr) begin
      status_shift <= {tap.tdi, status_shift[STATUS_W-1:1]};
    end
  end

  assign tdo = status_shift[0];

endmodule

// Reference model of the program store, the INIT_DATA register and the INIT_RUN engine, written
// from the block specification at TCK-edge level, for scoreboards at unit and top level.
package vc_ref_engine_pkg;
  import vc_pkg::*;

  // -----------------------------------------------------------------------------------------------
  // API (stable)
  //   new(num_pins, pins_per_ctrl, num_fields, cmd_depth, field_reset)
  //   por() / trst()            asynchronous resets; trst() keeps the program and its valid bits
  //   falling_edge(state, next) one falling TCK edge in TAP state `state`: the IR update stage
  //                             (cur) loads `next` in Update-IR and IDCODE in Test-Logic-Reset,
  //                             and the SET_FIELD of the previous rising edge lands
  //   rising_edge(state, pads)  one rising TCK edge acting in TAP state `state` with pad_in
  //                             `pads`; returns the step's effects (eng_step_t), which the
  //                             design registers at this edge and applies at the next falling edge
  //   capture_init_data()       INIT_DATA as loaded at Capture-DR (bit 0 nearest TDO)
  //   update_init_data(value)   Update-DR of INIT_DATA with the shifted-in value
  //   status(rst_busy)          ENGINE_STATUS as packed in the specification; rst_busy comes from
  //                             the pulse generator, which this model does not hold
  //   init_data_len()           INIT_DATA length in bits
  //   no_step()                 package function: a step with no effect
  //   decode_instr(instr)       package function: the decoded instruction of the instruction
  //                             table (DR selected, pin class), as vc_tap_if carries it
  //   field_vector()            the TCK-domain field outputs, field 0 in bits [7:0]
  //   readable: cur, state, error, pc, halt_code, fail_word, past_end, wait_count, tck_count,
  //             entry_pc, addr_range, readback_ptr, word[], word_valid[], field[]
  // -----------------------------------------------------------------------------------------------

  localparam int unsigned INIT_DATA_MAX = ID_FIELDS_LSB + MAX_FIELDS * FIELD_W + STATUS_W;
  localparam int unsigned TCK_COUNT_MAX = (1 << TCK_COUNT_W) - 1;

  typedef logic [INIT_DATA_MAX-1:0] init_data_vec_t;

  function automatic decoded_instr_t decode_instr(instr_e instr);
    decoded_instr_t decoded;
    decoded.instr = instr;
    decoded.ext_index = '0;
    decoded.dr_sel = DR_BYPASS;
    decoded.pin_class = PIN_BSR;
    case (instr)
      INSTR_IDCODE: begin
        decoded.dr_sel = DR_IDCODE;
        decoded.pin_class = PIN_SYSTEM;
      end
      INSTR_SAMPLE_PRELOAD: begin
        decoded.dr_sel = DR_BSR;
        decoded.pin_class = PIN_SYSTEM;
      end
      INSTR_EXTEST: decoded.dr_sel = DR_BSR;
      INSTR_HIGHZ: decoded.pin_class = PIN_HIGHZ;
      INSTR_INIT_SETUP: begin
        decoded.dr_sel = DR_INIT_DATA;
        decoded.pin_class = PIN_SYSTEM;
      end
      INSTR_INIT_RUN: decoded.dr_sel = DR_ENGINE_STATUS;
      INSTR_EXT: begin
        decoded.dr_sel = DR_EXT;
        decoded.pin_class = PIN_SYSTEM;
      end
      INSTR_CLAMP, INSTR_CLAMP_HOLD, INSTR_CLAMP_RELEASE, INSTR_IC_RESET: ;
      default: begin
        decoded.instr = INSTR_BYPASS;
        decoded.pin_class = PIN_SYSTEM;
      end
    endcase
    return decoded;
  endfunction

  // Effects of one rising edge. `executed` marks an edge that ran a command or a WAIT tick.
  // `ambiguous` marks a BRANCH whose pad changed inside the synchronizer window: the specification
  // does not fix its result, and a test must not build such a case.
  typedef struct {
    bit                     executed;
    bit                     armed;
    bit                     aborted;
    logic [CMD_W-1:0]       word;
    logic [PC_W-1:0]        exec_pc;
    bit                     drive_valid;
    logic [GROUP_IDX_W-1:0] drive_group;
    logic                   drive_enable;
    logic [7:0]             drive_data;
    bit                     fw_valid;
    logic [FIELD_IDX_W-1:0] fw_index;
    logic [FIELD_W-1:0]     fw_value;
    bit                     pulse_req;
    bit                     branch;
    bit                     branch_taken;
    bit                     ambiguous;
    eng_error_e             error;
  } eng_step_t;

  function automatic eng_step_t no_step();
    eng_step_t step;
    step = '{
        executed: 1'b0,
        armed: 1'b0,
        aborted: 1'b0,
        word: '0,
        exec_pc: '0,
        drive_valid: 1'b0,
        drive_group: '0,
        drive_enable: 1'b0,
        drive_data: '0,
        fw_valid: 1'b0,
        fw_index: '0,
        fw_value: '0,
        pulse_req: 1'b0,
        branch: 1'b0,
        branch_taken: 1'b0,
        ambiguous: 1'b0,
        error: ERR_NONE
    };
    return step;
  endfunction

  class vc_ref_engine;
    int unsigned num_pins;
    int unsigned pins_per_ctrl;
    int unsigned num_groups;
    int unsigned num_fields;
    int unsigned cmd_depth;
    logic [MAX_FIELDS*FIELD_W-1:0] field_reset;

    // Program store and INIT_DATA
    logic [CMD_W-1:0] word[MAX_CMD_DEPTH];
    bit word_valid[MAX_CMD_DEPTH];
    logic [FIELD_W-1:0] field[MAX_FIELDS];
    logic [PC_W-1:0] entry_pc;
    bit addr_range;
    logic [PROG_ADDR_W-1:0] readback_ptr;

    // TAP view and engine
    instr_e cur;
    eng_state_e state;
    eng_error_e error;
    logic [PC_W-1:0] pc;
    logic [7:0] halt_code;
    logic [CMD_W-1:0] fail_word;
    bit past_end;
    int unsigned wait_count;
    int unsigned tck_count;

    // Two-flop pad synchronizer: sync_late is the value the engine reads at a rising edge; the
    // previous raw sample is kept to tell when a pad changed inside the window.
    logic [MAX_PINS-1:0] sync_early;
    logic [MAX_PINS-1:0] sync_late;

    // SET_FIELD registered at a rising edge, landing at the next falling edge
    bit pending_fw;
    logic [FIELD_IDX_W-1:0] pending_fw_index;
    logic [FIELD_W-1:0] pending_fw_value;

    function new(int unsigned num_pins_p = NUM_PINS_DEFAULT,
                 int unsigned pins_per_ctrl_p = PINS_PER_CTRL_DEFAULT,
                 int unsigned num_fields_p = NUM_FIELDS_DEFAULT,
                 int unsigned cmd_depth_p = CMD_DEPTH_DEFAULT,
                 logic [MAX_FIELDS*FIELD_W-1:0] field_reset_p = {
                   {(MAX_FIELDS - NUM_FIELDS_DEFAULT) * FIELD_W{1'b0}}, FIELD_RESET_DEFAULT
                 });
      num_pins = num_pins_p;
      pins_per_ctrl = pins_per_ctrl_p;
      num_groups = num_groups_of(num_pins_p, pins_per_ctrl_p);
      num_fields = num_fields_p;
      cmd_depth = cmd_depth_p;
      field_reset = field_reset_p;
      for (int index = 0; index < MAX_CMD_DEPTH; index++) begin
        word[index] = 'x;
        word_valid[index] = 1'b0;
      end
      sync_early = 'x;
      sync_late  = 'x;
      por();
    endfunction

    static function int unsigned num_groups_of(int unsigned pins, int unsigned per_ctrl);
      return (pins + per_ctrl - 1) / per_ctrl;
    endfunction

    // Pins of group `group`: PINS_PER_CTRL, fewer in a short last group, none out of range.
    function int unsigned group_width(int unsigned group);
      if (group >= num_groups) return 0;
      if ((group + 1) * pins_per_ctrl <= num_pins) return pins_per_ctrl;
      return num_pins - group * pins_per_ctrl;
    endfunction

    function int unsigned init_data_len();
      return ID_FIELDS_LSB + num_fields * FIELD_W + STATUS_W;
    endfunction

    function void clear_engine();
      state = ENG_IDLE;
      error = ERR_NONE;
      pc = '0;
      halt_code = '0;
      fail_word = '0;
      past_end = 1'b0;
      wait_count = 0;
      tck_count = 0;
      pending_fw = 1'b0;
    endfunction

    // TRST* (or POR): TAP to Test-Logic-Reset, IDCODE current, engine IDLE, fields and ENTRY_PC to
    // their reset values, addr_range cleared. The store keeps its words and valid bits. The
    // readback pointer resets synchronously, at the first rising edge in Test-Logic-Reset.
    function void trst();
      cur = INSTR_IDCODE;
      clear_engine();
      for (int index = 0; index < MAX_FIELDS; index++) begin
        field[index] = field_reset[index*FIELD_W+:FIELD_W];
      end
      entry_pc = '0;
      addr_range = 1'b0;
      readback_ptr = 'x;
    endfunction

    function void por();
      trst();
      for (int index = 0; index < MAX_CMD_DEPTH; index++) word_valid[index] = 1'b0;
    endfunction

    function logic running();
      return state == ENG_RUN || state == ENG_WAIT;
    endfunction

    function void falling_edge(tap_state_e tap_state, instr_e next_instr);
      if (pending_fw) begin
        field[pending_fw_index] = pending_fw_value;
        pending_fw = 1'b0;
      end
      if (tap_state == TAP_UPDATE_IR) cur = next_instr;
      if (tap_state == TAP_TEST_LOGIC_RESET) cur = INSTR_IDCODE;
    endfunction

    // Advance past the word at `pc`: the word at CMD_DEPTH - 1 ends the program (implicit HALT).
    function void advance();
      if (int'(pc) >= int'(cmd_depth) - 1) begin
        state = ENG_DONE;
        past_end = 1'b1;
      end else begin
        pc = pc + 1'b1;
        state = ENG_RUN;
      end
    endfunction

    // Checks of one fetched word, in the specification's priority order.
    function eng_error_e check_word(logic [PC_W-1:0] addr, logic [CMD_W-1:0] cmd);
      logic [2:0] opcode;
      logic [CMD_W-1:0] reserved;
      int unsigned width;
      if (int'(addr) >= int'(cmd_depth) || !word_valid[addr]) return ERR_UNLOADED;
      opcode = cmd[15:13];
      if (opcode == 3'b110 || opcode == 3'b111) return ERR_BAD_OPCODE;
      case (opcode)
        CMD_HALT: reserved = RSV_HALT;
        CMD_SET_FIELD: reserved = RSV_SET_FIELD;
        CMD_WAIT: reserved = RSV_WAIT;
        CMD_PULSE_RESET: reserved = RSV_PULSE_RESET;
        CMD_DRIVE: begin
          // Data bits at and above the group width are reserved. An out-of-range group is read
          // as a full PINS_PER_CTRL wide here; tests keep data 0 or above PINS_PER_CTRL there.
          width = (int'(cmd[12:9]) < int'(num_groups)) ? group_width(int'(cmd[12:9])) :
              pins_per_ctrl;
          reserved = '0;
          for (int bit_index = 0; bit_index < 8; bit_index++) begin
            if (bit_index >= int'(width)) reserved[bit_index] = 1'b1;
          end
        end
        default: reserved = '0;
      endcase
      if ((cmd & reserved) != '0) return ERR_RESERVED;
      case (opcode)
        CMD_SET_FIELD: if (int'(cmd[12:9]) >= int'(num_fields)) return ERR_FIELD_RANGE;
        CMD_DRIVE: if (int'(cmd[12:9]) >= int'(num_groups)) return ERR_GROUP_RANGE;
        CMD_BRANCH: begin
          if (int'(cmd[12:7]) >= int'(num_pins)) return ERR_PIN_RANGE;
          if (int'(cmd[5:0]) >= int'(cmd_depth)) return ERR_TARGET_RANGE;
        end
        default: ;
      endcase
      return ERR_NONE;
    endfunction

    function void execute(ref eng_step_t step, input logic [MAX_PINS-1:0] pads);
      logic [CMD_W-1:0] cmd;
      eng_error_e fault;
      logic sampled;
      step.executed = 1'b1;
      step.exec_pc  = pc;
      if (tck_count < TCK_COUNT_MAX) tck_count++;
      if (state == ENG_WAIT) begin
        // A WAIT tick: the word was decoded at the WAIT's first tick.
        wait_count--;
        step.word = word[pc];
        if (wait_count == 0) advance();
        return;
      end
      fault = check_word(pc, word[pc]);
      cmd = (int'(pc) < int'(cmd_depth) && word_valid[pc]) ? word[pc] : '0;
      step.word = cmd;
      step.error = fault;
      if (fault != ERR_NONE) begin
        state = ENG_ERROR;
        error = fault;
        fail_word = cmd;
        return;
      end
      case (cmd[15:13])
        CMD_HALT: begin
          state = ENG_DONE;
          halt_code = cmd[7:0];
        end
        CMD_SET_FIELD: begin
          step.fw_valid = 1'b1;
          step.fw_index = cmd[12:9];
          step.fw_value = cmd[7:0];
          pending_fw = 1'b1;
          pending_fw_index = cmd[12:9];
          pending_fw_value = cmd[7:0];
          advance();
        end
        CMD_WAIT: begin
          if (cmd[11:0] == '0) begin
            advance();
          end else begin
            state = ENG_WAIT;
            wait_count = int'(cmd[11:0]);
          end
        end
        CMD_DRIVE: begin
          step.drive_valid  = 1'b1;
          step.drive_group  = cmd[12:9];
          step.drive_enable = cmd[8];
          step.drive_data   = cmd[7:0];
          advance();
        end
        CMD_BRANCH: begin
          step.branch = 1'b1;
          sampled = sync_late[cmd[12:7]];
          if ($isunknown(sampled) || sampled !== pads_prev_sample(cmd[12:7])) begin
            step.ambiguous = 1'b1;
          end
          if (sampled === cmd[6]) begin
            step.branch_taken = 1'b1;
            pc = cmd[5:0];
            state = ENG_RUN;
          end else begin
            advance();
          end
        end
        CMD_PULSE_RESET: begin
          step.pulse_req = 1'b1;
          advance();
        end
        default: ;
      endcase
    endfunction

    // The raw pad sample of the edge before, i.e. what the first synchronizer flop holds. A pad
    // that differs there from the second flop changed inside the two-edge window.
    function logic pads_prev_sample(logic [PIN_IDX_W-1:0] pin);
      return sync_early[pin];
    endfunction

    function eng_step_t rising_edge(tap_state_e tap_state, logic [MAX_PINS-1:0] pads);
      eng_step_t step;
      step = no_step();
      case (tap_state)
        TAP_TEST_LOGIC_RESET: begin
          readback_ptr = '0;
          if (running()) begin
            state = ENG_ABORTED;
            step.aborted = 1'b1;
          end
        end
        TAP_UPDATE_IR: begin
          if (cur == INSTR_INIT_RUN) begin
            state = ENG_RUN;
            pc = entry_pc;
            error = ERR_NONE;
            halt_code = '0;
            fail_word = '0;
            past_end = 1'b0;
            wait_count = 0;
            tck_count = 0;
            step.armed = 1'b1;
          end else if (running()) begin
            state = ENG_ABORTED;
            step.aborted = 1'b1;
          end
        end
        TAP_RUN_TEST_IDLE: begin
          if (cur == INSTR_INIT_RUN && running()) execute(step, pads);
        end
        default: ;
      endcase
      sync_late  = sync_early;
      sync_early = pads;
      return step;
    endfunction

    function logic [MAX_FIELDS*FIELD_W-1:0] field_vector();
      logic [MAX_FIELDS*FIELD_W-1:0] vector;
      vector = '0;
      for (int index = 0; index < int'(num_fields); index++) begin
        vector[index*FIELD_W+:FIELD_W] = field[index];
      end
      return vector;
    endfunction

    function eng_status_t status(logic rst_busy);
      eng_status_t value;
      value = '0;
      value.state = state;
      value.error = error;
      value.pc = pc;
      value.halt_code = halt_code;
      value.fail_word = fail_word;
      value.past_end = past_end;
      value.addr_range = addr_range;
      value.rst_busy = rst_busy;
      value.tck_count = TCK_COUNT_W'(tck_count);
      value.reserved = '0;
      return value;
    endfunction

    function init_data_vec_t capture_init_data(logic rst_busy);
      init_data_vec_t value;
      logic [CMD_W-1:0] readback;
      value = '0;
      readback = '0;
      if (!$isunknown(
              readback_ptr
          ) && int'(readback_ptr) < int'(cmd_depth) && word_valid[readback_ptr[PC_W-1:0]]) begin
        readback = word[readback_ptr[PC_W-1:0]];
      end else if ($isunknown(readback_ptr)) begin
        readback = 'x;
      end
      value[ID_FIELD_WE_BIT] = 1'b0;
      value[ID_PROG_WE_BIT] = 1'b0;
      value[ID_PROG_ADDR_LSB+:PROG_ADDR_W] = readback_ptr;
      value[ID_PROG_WORD_LSB+:CMD_W] = readback;
      value[ID_ENTRY_PC_LSB+:PC_W] = entry_pc;
      for (int index = 0; index < int'(num_fields); index++) begin
        value[ID_FIELDS_LSB+index*FIELD_W+:FIELD_W] = field[index];
      end
      value[ID_FIELDS_LSB+num_fields*FIELD_W+:STATUS_W] = status(rst_busy);
      return value;
    endfunction

    function void update_init_data(init_data_vec_t value);
      logic [PROG_ADDR_W-1:0] addr;
      addr = value[ID_PROG_ADDR_LSB+:PROG_ADDR_W];
      readback_ptr = addr;
      if (value[ID_PROG_WE_BIT]) begin
        if (int'(addr) < int'(cmd_depth)) begin
          word[addr[PC_W-1:0]] = value[ID_PROG_WORD_LSB+:CMD_W];
          word_valid[addr[PC_W-1:0]] = 1'b1;
        end else begin
          addr_range = 1'b1;
        end
      end
      if (value[ID_FIELD_WE_BIT]) begin
        entry_pc = value[ID_ENTRY_PC_LSB+:PC_W];
        for (int index = 0; index < int'(num_fields); index++) begin
          field[index] = value[ID_FIELDS_LSB+index*FIELD_W+:FIELD_W];
        end
      end
    endfunction

    // INIT_DATA scan value that writes one program word and leaves fields and ENTRY_PC alone.
    function init_data_vec_t prog_write_vec(logic [PROG_ADDR_W-1:0] addr, logic [CMD_W-1:0] cmd);
      init_data_vec_t value;
      value = '0;
      value[ID_PROG_WE_BIT] = 1'b1;
      value[ID_PROG_ADDR_LSB+:PROG_ADDR_W] = addr;
      value[ID_PROG_WORD_LSB+:CMD_W] = cmd;
      return value;
    endfunction

    // INIT_DATA scan value that moves the readback pointer only.
    function init_data_vec_t pointer_vec(logic [PROG_ADDR_W-1:0] addr);
      init_data_vec_t value;
      value = '0;
      value[ID_PROG_ADDR_LSB+:PROG_ADDR_W] = addr;
      return value;
    endfunction

    // INIT_DATA scan value that writes every field and ENTRY_PC (FIELD_WE) from `fields`.
    function init_data_vec_t field_write_vec(logic [PC_W-1:0] entry,
                                             logic [MAX_FIELDS*FIELD_W-1:0] fields,
                                             logic [PROG_ADDR_W-1:0] addr = '0);
      init_data_vec_t value;
      value = '0;
      value[ID_FIELD_WE_BIT] = 1'b1;
      value[ID_PROG_ADDR_LSB+:PROG_ADDR_W] = addr;
      value[ID_ENTRY_PC_LSB+:PC_W] = entry;
      for (int index = 0; index < int'(num_fields); index++) begin
        value[ID_FIELDS_LSB+index*FIELD_W+:FIELD_W] = fields[index*FIELD_W+:FIELD_W];
      end
      return value;
    endfunction
  endclass

endpackage

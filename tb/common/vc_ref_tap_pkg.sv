// Reference model of the TAP controller, instruction decoder, persistence controller and
// boundary register, written from the block specification at TCK-edge level.
// Unknown (never reset) state is modelled as X; compare with ref_match() to skip X bits.
package vc_ref_tap_pkg;
  import vc_pkg::*;

  // ------------------------------------------------------------------
  // API
  //   tap_next(state, tms)              1149.1 next state at a rising edge
  //   ref_state_name(state)             printable state name
  //   ref_instr_dr(instr)               data register an instruction selects (EXT: DR_EXT)
  //   ref_instr_class(instr)            pin class of an instruction (EXT: see vc_ref_decoder)
  //   ref_dr_length(dr, pins, ppc, nf)  data-register length in bits (EXT: 0, not ours)
  //   ref_ir_capture(ir_len, persist, busy, error)  Capture-IR value, bit 0 first out
  //   ref_match(actual, expected)       1 when every non-X bit of expected equals actual
  //   class vc_ref_decoder              opcode table (defaults or set_*), decode(opcode)
  //   class vc_ref_tap                  TAP FSM, IR, BYPASS, IDCODE at edge level:
  //                                     async_reset(), rise(tms, tdi, persist, busy, error),
  //                                     fall(), ir_tdo(), bypass_tdo(), idcode_tdo(),
  //                                     next_instr(), state, cur
  //   class vc_ref_pins                 persistence + pin-control flops + boundary register:
  //                                     async_reset(), rise(state, cur, tdi, pad_in, core_out,
  //                                     core_oe), fall(state, cur, next, iso, drive...),
  //                                     tdo(), pad_out(core_out), pad_oe(core_oe),
  //                                     core_in(pad_in), out_upd / in_upd / ctrl_upd
  // Call rise() with the values sampled just before the rising edge and fall() with the values
  // just before the falling edge; the outputs then hold until the next call.
  // ------------------------------------------------------------------

  localparam int unsigned REF_MAX_CHAIN = 2 * MAX_PINS + MAX_GROUPS;

  typedef logic [MAX_PINS-1:0] ref_pins_t;
  typedef logic [MAX_GROUPS-1:0] ref_groups_t;
  typedef logic [REF_MAX_CHAIN-1:0] ref_chain_t;

  // The 1149.1 state graph, one row per state: {next with TMS = 0, next with TMS = 1}.
  function automatic tap_state_e tap_next(input tap_state_e state, input logic tms);
    tap_state_e on_low;
    tap_state_e on_high;
    case (state)
      TAP_TEST_LOGIC_RESET: begin
        on_low  = TAP_RUN_TEST_IDLE;
        on_high = TAP_TEST_LOGIC_RESET;
      end
      TAP_RUN_TEST_IDLE: begin
        on_low  = TAP_RUN_TEST_IDLE;
        on_high = TAP_SELECT_DR_SCAN;
      end
      TAP_SELECT_DR_SCAN: begin
        on_low  = TAP_CAPTURE_DR;
        on_high = TAP_SELECT_IR_SCAN;
      end
      TAP_CAPTURE_DR: begin
        on_low  = TAP_SHIFT_DR;
        on_high = TAP_EXIT1_DR;
      end
      TAP_SHIFT_DR: begin
        on_low  = TAP_SHIFT_DR;
        on_high = TAP_EXIT1_DR;
      end
      TAP_EXIT1_DR: begin
        on_low  = TAP_PAUSE_DR;
        on_high = TAP_UPDATE_DR;
      end
      TAP_PAUSE_DR: begin
        on_low  = TAP_PAUSE_DR;
        on_high = TAP_EXIT2_DR;
      end
      TAP_EXIT2_DR: begin
        on_low  = TAP_SHIFT_DR;
        on_high = TAP_UPDATE_DR;
      end
      TAP_UPDATE_DR: begin
        on_low  = TAP_RUN_TEST_IDLE;
        on_high = TAP_SELECT_DR_SCAN;
      end
      TAP_SELECT_IR_SCAN: begin
        on_low  = TAP_CAPTURE_IR;
        on_high = TAP_TEST_LOGIC_RESET;
      end
      TAP_CAPTURE_IR: begin
        on_low  = TAP_SHIFT_IR;
        on_high = TAP_EXIT1_IR;
      end
      TAP_SHIFT_IR: begin
        on_low  = TAP_SHIFT_IR;
        on_high = TAP_EXIT1_IR;
      end
      TAP_EXIT1_IR: begin
        on_low  = TAP_PAUSE_IR;
        on_high = TAP_UPDATE_IR;
      end
      TAP_PAUSE_IR: begin
        on_low  = TAP_PAUSE_IR;
        on_high = TAP_EXIT2_IR;
      end
      TAP_EXIT2_IR: begin
        on_low  = TAP_SHIFT_IR;
        on_high = TAP_UPDATE_IR;
      end
      TAP_UPDATE_IR: begin
        on_low  = TAP_RUN_TEST_IDLE;
        on_high = TAP_SELECT_DR_SCAN;
      end
      default: begin
        on_low  = tap_state_e'('x);
        on_high = tap_state_e'('x);
      end
    endcase
    if (tms === 1'b1) return on_high;
    if (tms === 1'b0) return on_low;
    return tap_state_e'('x);
  endfunction

  function automatic string ref_state_name(input tap_state_e state);
    case (state)
      TAP_TEST_LOGIC_RESET: return "Test-Logic-Reset";
      TAP_RUN_TEST_IDLE:    return "Run-Test/Idle";
      TAP_SELECT_DR_SCAN:   return "Select-DR-Scan";
      TAP_CAPTURE_DR:       return "Capture-DR";
      TAP_SHIFT_DR:         return "Shift-DR";
      TAP_EXIT1_DR:         return "Exit1-DR";
      TAP_PAUSE_DR:         return "Pause-DR";
      TAP_EXIT2_DR:         return "Exit2-DR";
      TAP_UPDATE_DR:        return "Update-DR";
      TAP_SELECT_IR_SCAN:   return "Select-IR-Scan";
      TAP_CAPTURE_IR:       return "Capture-IR";
      TAP_SHIFT_IR:         return "Shift-IR";
      TAP_EXIT1_IR:         return "Exit1-IR";
      TAP_PAUSE_IR:         return "Pause-IR";
      TAP_EXIT2_IR:         return "Exit2-IR";
      TAP_UPDATE_IR:        return "Update-IR";
      default:              return $sformatf("<%b>", state);
    endcase
  endfunction

  // Instruction table of the specification: data register selected.
  function automatic dr_sel_e ref_instr_dr(input instr_e instr);
    case (instr)
      INSTR_IDCODE:         return DR_IDCODE;
      INSTR_SAMPLE_PRELOAD: return DR_BSR;
      INSTR_EXTEST:         return DR_BSR;
      INSTR_INIT_SETUP:     return DR_INIT_DATA;
      INSTR_INIT_RUN:       return DR_ENGINE_STATUS;
      INSTR_EXT:            return DR_EXT;
      default:              return DR_BYPASS;
    endcase
  endfunction

  // Instruction table of the specification: pin class (extension instructions carry their own).
  function automatic pin_class_e ref_instr_class(input instr_e instr);
    case (instr)
      INSTR_EXTEST, INSTR_CLAMP, INSTR_CLAMP_HOLD, INSTR_CLAMP_RELEASE, INSTR_INIT_RUN,
          INSTR_IC_RESET:
      return PIN_BSR;
      INSTR_HIGHZ: return PIN_HIGHZ;
      default: return PIN_SYSTEM;
    endcase
  endfunction

  function automatic int unsigned ref_dr_length(input dr_sel_e dr, input int unsigned num_pins,
                                                input int unsigned pins_per_ctrl,
                                                input int unsigned num_fields);
    case (dr)
      DR_BYPASS:        return 1;
      DR_IDCODE:        return 32;
      DR_BSR:           return 2 * num_pins + num_groups(num_pins, pins_per_ctrl);
      DR_INIT_DATA:     return 31 + FIELD_W * num_fields + 64;
      DR_ENGINE_STATUS: return 64;
      default:          return 0;
    endcase
  endfunction

  function automatic logic [MAX_IR_LEN-1:0] ref_ir_capture(
      input int unsigned ir_len, input logic persist, input logic busy, input logic error);
    logic [MAX_IR_LEN-1:0] value;
    value = '0;
    value[0] = 1'b1;
    value[IR_CAP_PERSIST_BIT] = persist;
    value[IR_CAP_BUSY_BIT] = busy;
    value[IR_CAP_ERROR_BIT] = error;
    for (int bit_index = 0; bit_index < MAX_IR_LEN; bit_index++) begin
      if (bit_index >= ir_len) value[bit_index] = 1'b0;
    end
    return value;
  endfunction

  // Every bit that the model knows must match; X in expected means "not known to the model".
  function automatic bit ref_match(input logic [REF_MAX_CHAIN-1:0] actual,
                                   input logic [REF_MAX_CHAIN-1:0] expected);
    for (int bit_index = 0; bit_index < REF_MAX_CHAIN; bit_index++) begin
      if (expected[bit_index] !== 1'bx && expected[bit_index] !== 1'bz) begin
        if (actual[bit_index] !== expected[bit_index]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ------------------------------------------------------------------
  // Opcode table and decoder
  // ------------------------------------------------------------------
  class vc_ref_decoder;
    int unsigned ir_len;
    logic [MAX_IR_LEN-1:0] opcode[INSTR_IC_RESET+1];  // indexed by instr_e, EXT excluded
    int unsigned ext_count;
    logic [MAX_IR_LEN-1:0] ext_opcode[MAX_EXT];
    pin_class_e ext_class[MAX_EXT];

    // Defaults of the specification's instruction table, BYPASS all ones at any IR length.
    function new(input int unsigned ir_length = IR_LEN_DEFAULT);
      ir_len = ir_length;
      opcode[INSTR_BYPASS] = all_ones();
      opcode[INSTR_IDCODE] = MAX_IR_LEN'(OP_IDCODE_DEFAULT);
      opcode[INSTR_SAMPLE_PRELOAD] = MAX_IR_LEN'(OP_SAMPLE_PRELOAD_DEFAULT);
      opcode[INSTR_EXTEST] = MAX_IR_LEN'(OP_EXTEST_DEFAULT);
      opcode[INSTR_CLAMP] = MAX_IR_LEN'(OP_CLAMP_DEFAULT);
      opcode[INSTR_HIGHZ] = MAX_IR_LEN'(OP_HIGHZ_DEFAULT);
      opcode[INSTR_CLAMP_HOLD] = MAX_IR_LEN'(OP_CLAMP_HOLD_DEFAULT);
      opcode[INSTR_CLAMP_RELEASE] = MAX_IR_LEN'(OP_CLAMP_RELEASE_DEFAULT);
      opcode[INSTR_INIT_SETUP] = MAX_IR_LEN'(OP_INIT_SETUP_DEFAULT);
      opcode[INSTR_INIT_RUN] = MAX_IR_LEN'(OP_INIT_RUN_DEFAULT);
      opcode[INSTR_IC_RESET] = MAX_IR_LEN'(OP_IC_RESET_DEFAULT);
      ext_count = EXT_COUNT_DEFAULT;
      foreach (ext_opcode[ext]) begin
        ext_opcode[ext] = '0;
        ext_class[ext]  = PIN_SYSTEM;
      end
      ext_opcode[0] = MAX_IR_LEN'(OP_EXT0_DEFAULT);
    endfunction

    function logic [MAX_IR_LEN-1:0] all_ones();
      logic [MAX_IR_LEN-1:0] value;
      value = '0;
      for (int bit_index = 0; bit_index < MAX_IR_LEN; bit_index++) begin
        if (bit_index < ir_len) value[bit_index] = 1'b1;
      end
      return value;
    endfunction

    function void set_opcode(input instr_e instr, input logic [MAX_IR_LEN-1:0] value);
      opcode[instr] = value;
    endfunction

    function void set_ext(input int unsigned ext, input logic [MAX_IR_LEN-1:0] value,
                          input pin_class_e pin_class);
      ext_opcode[ext] = value;
      ext_class[ext]  = pin_class;
    endfunction

    function logic [MAX_IR_LEN-1:0] opcode_of(input instr_e instr);
      return opcode[instr];
    endfunction

    // The decoded form of one opcode; any opcode not in the table decodes exactly as BYPASS.
    function decoded_instr_t decode(input logic [MAX_IR_LEN-1:0] value);
      decoded_instr_t result;
      logic [MAX_IR_LEN-1:0] masked;
      masked = value & all_ones();
      result.instr = INSTR_BYPASS;
      result.dr_sel = DR_BYPASS;
      result.pin_class = PIN_SYSTEM;
      result.ext_index = '0;
      if ($isunknown(value)) begin
        result = decoded_instr_t'('x);
        return result;
      end
      for (int instr = 0; instr <= INSTR_IC_RESET; instr++) begin
        if (masked == opcode[instr]) begin
          result.instr = instr_e'(instr);
          result.dr_sel = ref_instr_dr(instr_e'(instr));
          result.pin_class = ref_instr_class(instr_e'(instr));
        end
      end
      for (int ext = 0; ext < int'(ext_count); ext++) begin
        if (masked == ext_opcode[ext]) begin
          result.instr = INSTR_EXT;
          result.dr_sel = DR_EXT;
          result.pin_class = ext_class[ext];
          result.ext_index = EXT_IDX_W'(ext);
        end
      end
      return result;
    endfunction
  endclass

  // ------------------------------------------------------------------
  // TAP controller, IR, BYPASS and IDCODE registers
  // ------------------------------------------------------------------
  class vc_ref_tap;
    vc_ref_decoder decoder;
    logic [31:0] idcode_value;
    tap_state_e state;
    logic [MAX_IR_LEN-1:0] ir_shift;
    decoded_instr_t cur;
    logic bypass_reg;
    logic [31:0] idcode_reg;

    function new(input vc_ref_decoder dec, input logic [31:0] idcode);
      decoder = dec;
      idcode_value = idcode | 32'h1;
      state = tap_state_e'('x);
      ir_shift = 'x;
      cur = decoded_instr_t'('x);
      bypass_reg = 1'bx;
      idcode_reg = 'x;
    endfunction

    // TRST* or POR: Test-Logic-Reset and IDCODE current, no TCK edge needed.
    function void async_reset();
      state = TAP_TEST_LOGIC_RESET;
      cur   = decoder.decode(decoder.opcode_of(INSTR_IDCODE));
    endfunction

    function void rise(input logic tms, input logic tdi, input logic persist, input logic busy,
                       input logic error);
      case (state)
        TAP_CAPTURE_IR: ir_shift = ref_ir_capture(decoder.ir_len, persist, busy, error);
        TAP_SHIFT_IR: begin
          ir_shift = ir_shift >> 1;
          ir_shift[decoder.ir_len-1] = tdi;
        end
        TAP_CAPTURE_DR: begin
          if (cur.dr_sel === DR_BYPASS) bypass_reg = 1'b0;
          if (cur.dr_sel === DR_IDCODE) idcode_reg = idcode_value;
        end
        TAP_SHIFT_DR: begin
          if (cur.dr_sel === DR_BYPASS) bypass_reg = tdi;
          if (cur.dr_sel === DR_IDCODE) idcode_reg = {tdi, idcode_reg[31:1]};
        end
        default: ;
      endcase
      state = tap_next(state, tms);
    endfunction

    function void fall();
      if (state === TAP_UPDATE_IR) cur = next_instr();
      if (state === TAP_TEST_LOGIC_RESET) cur = decoder.decode(decoder.opcode_of(INSTR_IDCODE));
    endfunction

    function decoded_instr_t next_instr();
      return decoder.decode(ir_shift);
    endfunction

    function logic ir_tdo();
      return ir_shift[0];
    endfunction

    function logic bypass_tdo();
      return bypass_reg;
    endfunction

    function logic idcode_tdo();
      return idcode_reg[0];
    endfunction
  endclass

  // ------------------------------------------------------------------
  // Persistence controller, pin-control flops and boundary register
  // Scan order, bit 0 nearest TDO: input cells 0..N-1, output cells N..2N-1,
  // ControlR cells 2N..2N+G-1.
  // ------------------------------------------------------------------
  class vc_ref_pins;
    int unsigned num_pins;
    int unsigned pins_per_ctrl;
    int unsigned groups;
    int unsigned chain_len;
    logic ctrl_preset;

    logic persist;
    logic mode;
    logic highz;
    logic mode_in;
    logic ctrl_reset_n;
    ref_chain_t chain;
    ref_pins_t out_upd;
    ref_pins_t in_upd;
    ref_groups_t ctrl_upd;

    function new(input int unsigned pins, input int unsigned per_ctrl, input logic preset);
      num_pins = pins;
      pins_per_ctrl = per_ctrl;
      groups = num_groups(pins, per_ctrl);
      chain_len = 2 * pins + groups;
      ctrl_preset = preset;
      persist = 1'bx;
      mode = 1'bx;
      highz = 1'bx;
      mode_in = 1'bx;
      ctrl_reset_n = 1'bx;
      chain = 'x;
      out_upd = 'x;
      in_upd = 'x;
      ctrl_upd = 'x;
    endfunction

    function int unsigned group_of(input int unsigned pin);
      return pin / pins_per_ctrl;
    endfunction

    function int unsigned in_bit(input int unsigned pin);
      return pin;
    endfunction

    function int unsigned out_bit(input int unsigned pin);
      return num_pins + pin;
    endfunction

    function int unsigned ctrl_bit(input int unsigned group);
      return 2 * num_pins + group;
    endfunction

    // TRST* or POR: every pin back on system logic, ControlR update flops preset.
    function void async_reset();
      persist = 1'b0;
      mode = 1'b0;
      highz = 1'b0;
      mode_in = 1'b0;
      ctrl_reset_n = 1'b0;
      apply_preset();
    endfunction

    function void apply_preset();
      for (int unsigned group = 0; group < groups; group++) ctrl_upd[group] = ctrl_preset;
    endfunction

    function bit bsr_selected(input decoded_instr_t cur);
      return cur.dr_sel === DR_BSR;
    endfunction

    // Rising edge: Capture-DR and Shift-DR of the boundary register when it is selected.
    function void rise(input tap_state_e state, input decoded_instr_t cur, input logic tdi,
                       input ref_pins_t pad_in, input ref_pins_t core_out,
                       input ref_groups_t core_oe);
      if (!bsr_selected(cur)) return;
      if (state === TAP_CAPTURE_DR) begin
        for (int unsigned pin = 0; pin < num_pins; pin++) begin
          chain[in_bit(pin)]  = pad_in[pin];
          chain[out_bit(pin)] = core_out[pin];
        end
        for (int unsigned group = 0; group < groups; group++) begin
          chain[ctrl_bit(group)] = core_oe[group];
        end
      end else if (state === TAP_SHIFT_DR) begin
        for (int unsigned bit_index = 0; bit_index + 1 < chain_len; bit_index++) begin
          chain[bit_index] = chain[bit_index+1];
        end
        chain[chain_len-1] = tdi;
      end
    endfunction

    // Falling edge: persistence controller, pin-control flops, update stages, engine DRIVE.
    function void fall(input tap_state_e state, input decoded_instr_t cur,
                       input decoded_instr_t next, input logic iso, input logic drive_valid,
                       input logic [GROUP_IDX_W-1:0] drive_group, input logic drive_enable,
                       input logic [7:0] drive_data);
      logic new_persist;
      logic new_mode;
      logic new_highz;
      logic new_mode_in;
      logic new_ctrl_reset_n;
      new_persist = persist;
      new_mode = mode;
      new_highz = highz;
      new_mode_in = mode_in;
      if (state === TAP_UPDATE_IR) begin
        if (next.instr === INSTR_CLAMP_HOLD) new_persist = 1'b1;
        else if (next.instr === INSTR_CLAMP_RELEASE) new_persist = 1'b0;
        if (next.pin_class === PIN_BSR) begin
          new_mode = 1'b1;
          new_highz = 1'b0;
          new_mode_in = iso;
        end else if (next.pin_class === PIN_HIGHZ) begin
          new_mode = 1'b1;
          new_highz = 1'b1;
          new_mode_in = iso;
        end else if (new_persist === 1'b0) begin
          new_mode = 1'b0;
          new_highz = 1'b0;
          new_mode_in = 1'b0;
        end else if (new_persist !== 1'b1) begin
          new_mode = 1'bx;
          new_highz = 1'bx;
          new_mode_in = 1'bx;
        end
      end else if (state === TAP_TEST_LOGIC_RESET) begin
        if (persist === 1'b0) begin
          new_mode = 1'b0;
          new_highz = 1'b0;
          new_mode_in = 1'b0;
        end else if (persist !== 1'b1) begin
          new_mode = 1'bx;
          new_highz = 1'bx;
          new_mode_in = 1'bx;
        end
      end else if (state === tap_state_e'('x)) begin
        new_persist = 1'bx;
        new_mode = 1'bx;
        new_highz = 1'bx;
        new_mode_in = 1'bx;
      end
      if (state === TAP_TEST_LOGIC_RESET && persist === 1'b0) new_ctrl_reset_n = 1'b0;
      else if (state === TAP_TEST_LOGIC_RESET && persist !== 1'b1) new_ctrl_reset_n = 1'bx;
      else if (state === tap_state_e'('x)) new_ctrl_reset_n = 1'bx;
      else new_ctrl_reset_n = 1'b1;

      // Update stages sample the shift stage with the values before this edge.
      if (state === TAP_UPDATE_DR && bsr_selected(cur)) begin
        for (int unsigned pin = 0; pin < num_pins; pin++) begin
          in_upd[pin]  = chain[in_bit(pin)];
          out_upd[pin] = chain[out_bit(pin)];
        end
        for (int unsigned group = 0; group < groups; group++) begin
          ctrl_upd[group] = chain[ctrl_bit(group)];
        end
      end
      if (drive_valid === 1'b1) begin
        for (int unsigned member = 0; member < pins_per_ctrl; member++) begin
          int unsigned pin = int'(drive_group) * pins_per_ctrl + member;
          if (pin < num_pins) out_upd[pin] = drive_data[member];
        end
        if (int'(drive_group) < int'(groups)) ctrl_upd[drive_group] = drive_enable;
      end
      // The ControlR preset is asynchronous and dominates while Reset* is low.
      if (ctrl_reset_n === 1'b0 || new_ctrl_reset_n === 1'b0) begin
        apply_preset();
      end else if (ctrl_reset_n !== 1'b1 || new_ctrl_reset_n !== 1'b1) begin
        for (int unsigned group = 0; group < groups; group++) ctrl_upd[group] = 1'bx;
      end
      persist = new_persist;
      mode = new_mode;
      highz = new_highz;
      mode_in = new_mode_in;
      ctrl_reset_n = new_ctrl_reset_n;
    endfunction

    function logic tdo();
      return chain[0];
    endfunction

    function logic pin_mux(input logic select, input logic when_set, input logic when_clear);
      if (select === 1'b1) return when_set;
      if (select === 1'b0) return when_clear;
      if (when_set === when_clear) return when_set;
      return 1'bx;
    endfunction

    function ref_pins_t pad_out(input ref_pins_t core_out);
      ref_pins_t result;
      result = '0;
      for (int unsigned pin = 0; pin < num_pins; pin++) begin
        result[pin] = pin_mux(mode, out_upd[pin], core_out[pin]);
      end
      return result;
    endfunction

    function ref_pins_t pad_oe(input ref_groups_t core_oe);
      ref_pins_t result;
      result = '0;
      for (int unsigned pin = 0; pin < num_pins; pin++) begin
        result[pin] =
            pin_mux(highz, 1'b0, pin_mux(mode, ctrl_upd[group_of(pin)], core_oe[group_of(pin)]));
      end
      return result;
    endfunction

    function ref_pins_t core_in(input ref_pins_t pad_in);
      ref_pins_t result;
      result = '0;
      for (int unsigned pin = 0; pin < num_pins; pin++) begin
        result[pin] = pin_mux(mode_in, in_upd[pin], pad_in[pin]);
      end
      return result;
    endfunction
  endclass

endpackage

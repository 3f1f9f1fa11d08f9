`timescale 1ns / 1ps
// Pin model of the pin-control benches, written from the block specification (persistence and
// pin control, boundary register): persistence, the pin-control flops, the two-stage ControlR
// preset request, the boundary-register shift and update stages and the pad-side cells, at
// TCK-edge level. Verilator is two-state, so every value that no reset defines has a known flag.
package tb_pins_model_pkg;
  import vc_pkg::*;

  localparam int unsigned MODEL_CHAIN = 2 * MAX_PINS + MAX_GROUPS;

  typedef logic [MAX_PINS-1:0] model_pins_t;
  typedef logic [MAX_GROUPS-1:0] model_groups_t;
  typedef logic [MODEL_CHAIN-1:0] model_chain_t;

  class tb_pins_model;
    int unsigned   num_pins;
    int unsigned   pins_per_ctrl;
    int unsigned   groups;
    int unsigned   chain_len;
    logic          ctrl_preset;

    // Control state: meaningful once reset_seen is set (every such flop but HighZ is reset by
    // TRST*/POR). HighZ has no reset: unknown after power-up until its first falling edge.
    bit            reset_seen;
    logic          persist;
    logic          mode;
    logic          highz;
    bit            highz_known;
    logic          mode_in;
    logic          preset_req;
    logic          preset_due;
    logic          ctrl_reset_n;

    // Datapath without reset: each bit with its known flag.
    model_chain_t  chain;
    model_chain_t  chain_known;
    model_pins_t   out_upd;
    model_pins_t   out_known;
    model_pins_t   in_upd;
    model_pins_t   in_known;
    model_groups_t ctrl_upd;
    model_groups_t ctrl_known;

    // What the last falling edge did, for pin-change checks.
    bit            last_fall_update_ir;
    bit            last_fall_bsr_update;
    bit            last_fall_drive;
    int unsigned   last_fall_drive_group;

    function new(input int unsigned pins, input int unsigned per_ctrl, input logic preset);
      num_pins = pins;
      pins_per_ctrl = per_ctrl;
      groups = num_groups(pins, per_ctrl);
      chain_len = 2 * pins + groups;
      ctrl_preset = preset;
      reset_seen = 1'b0;
      {persist, mode, highz, mode_in, preset_req, preset_due, ctrl_reset_n} = '0;
      highz_known = 1'b0;
      chain = '0;
      chain_known = '0;
      out_upd = '0;
      out_known = '0;
      in_upd = '0;
      in_known = '0;
      ctrl_upd = '0;
      ctrl_known = '0;
      clear_fall_record();
    endfunction

    function void clear_fall_record();
      last_fall_update_ir = 1'b0;
      last_fall_bsr_update = 1'b0;
      last_fall_drive = 1'b0;
      last_fall_drive_group = 0;
    endfunction

    function int unsigned group_of(input int unsigned pin);
      return pin / pins_per_ctrl;
    endfunction

    // Scan order, bit 0 nearest TDO: input cells, output cells, ControlR cells.
    function int unsigned in_bit(input int unsigned pin);
      return pin;
    endfunction

    function int unsigned out_bit(input int unsigned pin);
      return num_pins + pin;
    endfunction

    function int unsigned ctrl_bit(input int unsigned group);
      return 2 * num_pins + group;
    endfunction

    function void preset_ctrl();
      for (int unsigned group = 0; group < groups; group++) begin
        ctrl_upd[group]   = ctrl_preset;
        ctrl_known[group] = 1'b1;
      end
    endfunction

    // TRST* or POR: persistence, Mode and ModeIn cleared at once; HighZ kept (cleared, masked,
    // at the next falling edge); the preset request's first stage set and second cleared, the
    // gated Reset* released, so that the preset lands at the second falling edge.
    function void async_reset();
      reset_seen = 1'b1;
      persist = 1'b0;
      mode = 1'b0;
      mode_in = 1'b0;
      preset_req = 1'b1;
      preset_due = 1'b0;
      ctrl_reset_n = 1'b1;
      clear_fall_record();
    endfunction

    // Rising edge: the boundary register captures or shifts when it is the selected DR.
    function void rise(input tap_state_e state, input dr_sel_e dr_sel, input logic tdi,
                       input model_pins_t pad_in, input model_pins_t core_out,
                       input model_groups_t core_oe);
      if (!reset_seen || dr_sel != DR_BSR) return;
      if (state == TAP_CAPTURE_DR) begin
        for (int unsigned pin = 0; pin < num_pins; pin++) begin
          chain[in_bit(pin)] = pad_in[pin];
          chain[out_bit(pin)] = core_out[pin];
          chain_known[in_bit(pin)] = 1'b1;
          chain_known[out_bit(pin)] = 1'b1;
        end
        for (int unsigned group = 0; group < groups; group++) begin
          chain[ctrl_bit(group)] = core_oe[group];
          chain_known[ctrl_bit(group)] = 1'b1;
        end
      end else if (state == TAP_SHIFT_DR) begin
        for (int unsigned bit_index = 0; bit_index + 1 < chain_len; bit_index++) begin
          chain[bit_index] = chain[bit_index+1];
          chain_known[bit_index] = chain_known[bit_index+1];
        end
        chain[chain_len-1] = tdi;
        chain_known[chain_len-1] = 1'b1;
      end
    endfunction

    // Falling edge: the persistence table at Update-IR, HighZ under Mode = 0 (preloaded in
    // Exit1-IR, Pause-IR and Exit2-IR, cleared elsewhere), the Test-Logic-Reset release, the
    // preset request pipeline, the update stage at a BSR Update-DR and an engine DRIVE.
    function void fall(input tap_state_e state, input dr_sel_e dr_sel, input instr_e next_instr,
                       input pin_class_e next_class, input logic iso, input logic drive_valid,
                       input int unsigned drive_group, input logic drive_enable,
                       input logic [7:0] drive_data);
      logic new_persist;
      logic mode_before;
      logic reset_n_before;
      clear_fall_record();
      if (!reset_seen) return;
      mode_before = mode;
      reset_n_before = ctrl_reset_n;
      new_persist = persist;
      if (state == TAP_UPDATE_IR) begin
        last_fall_update_ir = 1'b1;
        if (next_instr == INSTR_CLAMP_HOLD) new_persist = 1'b1;
        if (next_instr == INSTR_CLAMP_RELEASE) new_persist = 1'b0;
        case (next_class)
          PIN_BSR: begin
            {mode, mode_in} = {1'b1, iso};
            if (mode_before) {highz, highz_known} = 2'b01;
          end
          PIN_HIGHZ: begin
            {mode, mode_in} = {1'b1, iso};
            if (mode_before) {highz, highz_known} = 2'b11;
          end
          default: if (!new_persist) {mode, mode_in} = 2'b00;
        endcase
      end else if (!mode_before) begin
        if (state == TAP_EXIT1_IR || state == TAP_PAUSE_IR || state == TAP_EXIT2_IR)
          highz = (next_class == PIN_HIGHZ);
        else highz = 1'b0;
        highz_known = 1'b1;
      end
      if (state == TAP_TEST_LOGIC_RESET && !persist) {mode, mode_in} = 2'b00;
      // The preset request pipeline: the gated Reset* falls two edges after a request.
      ctrl_reset_n = !preset_due;
      preset_due   = preset_req;
      preset_req   = (state == TAP_TEST_LOGIC_RESET) && !persist;
      if (state == TAP_UPDATE_DR && dr_sel == DR_BSR) begin
        last_fall_bsr_update = 1'b1;
        for (int unsigned pin = 0; pin < num_pins; pin++) begin
          in_upd[pin] = chain[in_bit(pin)];
          in_known[pin] = chain_known[in_bit(pin)];
          out_upd[pin] = chain[out_bit(pin)];
          out_known[pin] = chain_known[out_bit(pin)];
        end
        for (int unsigned group = 0; group < groups; group++) begin
          ctrl_upd[group]   = chain[ctrl_bit(group)];
          ctrl_known[group] = chain_known[ctrl_bit(group)];
        end
      end
      if (drive_valid) begin
        last_fall_drive = 1'b1;
        last_fall_drive_group = drive_group;
        for (int unsigned member = 0; member < pins_per_ctrl; member++) begin
          int unsigned pin = drive_group * pins_per_ctrl + member;
          if (pin < num_pins) begin
            out_upd[pin]   = drive_data[member];
            out_known[pin] = 1'b1;
          end
        end
        if (drive_group < groups) begin
          ctrl_upd[drive_group]   = drive_enable;
          ctrl_known[drive_group] = 1'b1;
        end
      end
      // The preset is asynchronous and wins while the gated Reset* is low, before the edge (a
      // load at the releasing edge is held off) or after it.
      if (!reset_n_before || !ctrl_reset_n) preset_ctrl();
      persist = new_persist;
    endfunction

    function logic tdo();
      return chain[0];
    endfunction

    function logic tdo_known();
      return reset_seen && chain_known[0];
    endfunction

    function model_pins_t pad_out(input model_pins_t core_out);
      model_pins_t result = '0;
      for (int unsigned pin = 0; pin < num_pins; pin++)
      result[pin] = mode ? out_upd[pin] : core_out[pin];
      return result;
    endfunction

    function model_pins_t pad_out_known();
      model_pins_t result = '0;
      for (int unsigned pin = 0; pin < num_pins; pin++)
      result[pin] = reset_seen && (mode ? out_known[pin] : 1'b1);
      return result;
    endfunction

    // pad_oe = MUX(mode, core_oe, ctrl_upd AND NOT highz): HighZ acts only under Mode.
    function model_pins_t pad_oe(input model_groups_t core_oe);
      model_pins_t result = '0;
      for (int unsigned pin = 0; pin < num_pins; pin++)
      result[pin] = mode ? (ctrl_upd[group_of(pin)] && !highz) : core_oe[group_of(pin)];
      return result;
    endfunction

    function model_pins_t pad_oe_known();
      model_pins_t result = '0;
      for (int unsigned pin = 0; pin < num_pins; pin++) begin
        result[pin] = reset_seen &&
            (!mode || (highz_known && (highz || ctrl_known[group_of(pin)])));
      end
      return result;
    endfunction

    function model_pins_t core_in(input model_pins_t pad_in);
      model_pins_t result = '0;
      for (int unsigned pin = 0; pin < num_pins; pin++)
      result[pin] = mode_in ? in_upd[pin] : pad_in[pin];
      return result;
    endfunction

    function model_pins_t core_in_known();
      model_pins_t result = '0;
      for (int unsigned pin = 0; pin < num_pins; pin++)
      result[pin] = reset_seen && (mode_in ? in_known[pin] : 1'b1);
      return result;
    endfunction

    // Pins the last falling edge was allowed to move under test control (the pin-change rule).
    function model_pins_t allowed_at_last_fall();
      model_pins_t result = '0;
      for (int unsigned pin = 0; pin < num_pins; pin++) begin
        result[pin] = last_fall_update_ir || last_fall_bsr_update ||
            (last_fall_drive && group_of(pin) == last_fall_drive_group);
      end
      return result;
    endfunction
  endclass

endpackage

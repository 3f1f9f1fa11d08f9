`timescale 1ns / 1ps
// Pin model of the pin-control benches, written from the block specification (persistence and
// pin control, boundary register): persistence, the four pin-control flops, the boundary-register
// shift and update stages and the pad multiplexers, at TCK-edge level. Verilator is two-state,
// so every value that no reset defines carries a known bit instead of an X.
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

    // Control state: meaningful once reset_seen is set (every such flop is reset by TRST*/POR).
    bit            reset_seen;
    logic          persist;
    logic          mode;
    logic          highz;
    logic          mode_in;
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
      {persist, mode, highz, mode_in, ctrl_reset_n} = '0;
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

    // TRST* or POR: persistence and pin control cleared, the gated Reset* low, ControlR preset.
    function void async_reset();
      reset_seen = 1'b1;
      persist = 1'b0;
      mode = 1'b0;
      highz = 1'b0;
      mode_in = 1'b0;
      ctrl_reset_n = 1'b0;
      preset_ctrl();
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

    // Falling edge: the persistence table at Update-IR, the Test-Logic-Reset release, the gated
    // Reset*, the update stage at a BSR Update-DR and an engine DRIVE.
    function void fall(input tap_state_e state, input dr_sel_e dr_sel, input instr_e next_instr,
                       input pin_class_e next_class, input logic iso, input logic drive_valid,
                       input int unsigned drive_group, input logic drive_enable,
                       input logic [7:0] drive_data);
      logic new_persist;
      logic new_ctrl_reset_n;
      clear_fall_record();
      if (!reset_seen) return;
      new_persist = persist;
      if (state == TAP_UPDATE_IR) begin
        last_fall_update_ir = 1'b1;
        if (next_instr == INSTR_CLAMP_HOLD) new_persist = 1'b1;
        if (next_instr == INSTR_CLAMP_RELEASE) new_persist = 1'b0;
        case (next_class)
          PIN_BSR:   {mode, highz, mode_in} = {1'b1, 1'b0, iso};
          PIN_HIGHZ: {mode, highz, mode_in} = {1'b1, 1'b1, iso};
          default:   if (!new_persist) {mode, highz, mode_in} = 3'b000;
        endcase
      end else if (state == TAP_TEST_LOGIC_RESET && !persist) begin
        {mode, highz, mode_in} = 3'b000;
      end
      new_ctrl_reset_n = !(state == TAP_TEST_LOGIC_RESET && !persist);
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
      // The preset is asynchronous and wins while the gated Reset* is low.
      if (!new_ctrl_reset_n) preset_ctrl();
      persist = new_persist;
      ctrl_reset_n = new_ctrl_reset_n;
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

    function model_pins_t pad_oe(input model_groups_t core_oe);
      model_pins_t result = '0;
      for (int unsigned pin = 0; pin < num_pins; pin++)
      result[pin] = highz ? 1'b0 : mode ? ctrl_upd[group_of(pin)] : core_oe[group_of(pin)];
      return result;
    endfunction

    function model_pins_t pad_oe_known();
      model_pins_t result = '0;
      for (int unsigned pin = 0; pin < num_pins; pin++)
      result[pin] = reset_seen && (highz || !mode || ctrl_known[group_of(pin)]);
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

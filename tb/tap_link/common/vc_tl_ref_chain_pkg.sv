// Reference model of the whole chain at TCK-edge level, written from the vc_tap_link
// specification: vestige_clamp (or its stand-in) first, the link register, the tracker, the
// enable synchronizers, the linked, parking and TDO-window flops and the internal TAPs behind it.
package vc_tl_ref_chain_pkg;
  import vc_pkg::*;
  import vc_ref_tap_pkg::tap_next;
  import vc_tl_ref_tap_pkg::*;

  localparam int unsigned TL_MAX_TAPS = 8;  // the specification's MAX_TAPS
  localparam int unsigned TL_LINK_LEN = 2 * TL_MAX_TAPS;
  localparam int unsigned TL_SCAN_W = 256;  // the BFM's MAX_SCAN

  typedef logic [TL_MAX_TAPS-1:0] tl_taps_t;
  typedef logic [TL_SCAN_W-1:0] tl_scan_t;

  // ------------------------------------------------------------------
  // API
  //   new(clamp_cfg, n_taps)         add_tap(cfg) n_taps times, in chain order
  //   track_persist(hold, release)   the first TAP is vestige_clamp: its IR capture carries the
  //                                  persistence bit, set by CLAMP_HOLD, cleared by CLAMP_RELEASE
  //   tap_enable                     chip-side enables as the bench drives them
  //   async_reset()                  TRST* or POR asserted (call while it is low)
  //   rise(tms, tdi) / fall()        one rising / falling TCK edge, inputs as sampled before it
  //   chip_tdo(), chip_tdo_oe(), tap_tms(i, tms)   outputs now
  //   tracker, request, linked, enabled, park_tms, oe_window, shift_reg, persist   state now
  //   scan level: linked_count(), ir_length(), dr_length(), ir_capture_word(), dr_capture_word(),
  //               link_capture(), ir_scan_word(clamp_op, tap_ops[]), pass_through(len)
  // The scan-level functions give what the next capture takes when called in Capture-IR or
  // Capture-DR (the enables may still move at the rising edges before).
  // ------------------------------------------------------------------
  class vc_tl_ref_chain;
    int unsigned                    n_taps;
    vc_tl_ref_tap                   clamp;
    vc_tl_ref_tap                   taps             [$];

    tap_state_e                     tracker;
    logic         [TL_LINK_LEN-1:0] shift_reg;
    tl_taps_t                       request;
    tl_taps_t                       linked;
    tl_taps_t                       enabled;
    tl_taps_t                       enable_stage;
    tl_taps_t                       tap_enable;
    logic                           park_tms;
    logic                           oe_window;

    bit                             persist_tracked;
    tl_ir_t                         op_clamp_hold;
    tl_ir_t                         op_clamp_release;
    logic                           persist;

    function new(input tl_tap_cfg_t clamp_cfg, input int unsigned tap_count);
      clamp = new(clamp_cfg);
      n_taps = tap_count;
      tracker = tap_state_e'('x);
      shift_reg = 'x;
      request = 'x;
      linked = 'x;
      enabled = 'x;
      enable_stage = 'x;
      tap_enable = '0;
      park_tms = 1'bx;
      oe_window = 1'bx;
      persist_tracked = 1'b0;
      persist = 1'b0;
    endfunction

    function void add_tap(input tl_tap_cfg_t cfg);
      vc_tl_ref_tap tap;
      tap = new(cfg);
      taps.push_back(tap);
    endfunction

    function void track_persist(input tl_ir_t hold_opcode, input tl_ir_t release_opcode);
      persist_tracked = 1'b1;
      op_clamp_hold = hold_opcode;
      op_clamp_release = release_opcode;
      update_clamp_capture();
    endfunction

    // vestige_clamp's Capture-IR: {0.., error, busy, persist, 0, 1}; the engine is never run here.
    function void update_clamp_capture();
      if (persist_tracked) clamp.cfg.ir_capture = tl_ir_t'(1) | (tl_ir_t'(persist) << 2);
    endfunction

    function tl_taps_t present_mask();
      tl_taps_t mask;
      mask = '0;
      for (int index = 0; index < int'(n_taps); index++) mask[index] = 1'b1;
      return mask;
    endfunction

    // ---------------------------------------------------------------
    // Edge level
    // ---------------------------------------------------------------
    function void async_reset();
      tracker = TAP_TEST_LOGIC_RESET;
      request = '0;
      linked = '0;
      park_tms = 1'b1;
      oe_window = 1'b0;
      enable_stage = '0;  // the enable synchronizers reset with the link state
      enabled = '0;
      persist = 1'b0;
      update_clamp_capture();
      clamp.async_reset();
      foreach (taps[index]) taps[index].async_reset();
    endfunction

    function logic tap_tms(input int index, input logic tms);
      return linked[index] ? tms : park_tms;
    endfunction

    // TDI of TAP index: the stage before it (vestige_clamp's TDO or the last linked TAP's).
    function logic stage_tdo(input int index);
      logic value;
      value = clamp.tdo;
      for (int stage = 0; stage < index; stage++) if (linked[stage]) value = taps[stage].tdo;
      return value;
    endfunction

    function logic chip_tdo();
      return stage_tdo(int'(n_taps));
    endfunction

    // The last stage's enable, gated by the block's own Shift-IR/Shift-DR window flop.
    function logic chip_tdo_oe();
      logic value;
      value = clamp.tdo_oe;
      for (int stage = 0; stage < int'(n_taps); stage++)
      if (linked[stage]) value = taps[stage].tdo_oe;
      return value & oe_window;
    endfunction

    function void rise(input logic tms, input logic tdi);
      logic       tap_tms_now     [TL_MAX_TAPS];
      logic       tap_tdi_now     [TL_MAX_TAPS];
      logic       select_now;
      tap_state_e clamp_state_now;
      for (int index = 0; index < int'(n_taps); index++) begin
        tap_tms_now[index] = tap_tms(index, tms);
        tap_tdi_now[index] = stage_tdo(index);
      end
      select_now = clamp.ext_select();
      clamp_state_now = clamp.state;
      // Link register shift stage, on vestige_clamp's decodes (ext_tdi is the chip TDI).
      if (select_now && clamp_state_now == TAP_CAPTURE_DR) begin
        shift_reg = '0;
        shift_reg[TL_MAX_TAPS-1:0] = linked & present_mask();
        shift_reg[TL_LINK_LEN-1:TL_MAX_TAPS] = enabled & present_mask();
      end else if (select_now && clamp_state_now == TAP_SHIFT_DR) begin
        shift_reg = {tdi, shift_reg[TL_LINK_LEN-1:1]};
      end
      // Two-flop enable synchronizers (reset to 0 by TRST*/POR).
      enabled = enable_stage;
      enable_stage = tap_enable & present_mask();
      tracker = tap_next(tracker, tms);
      clamp.rise(tms, tdi);
      for (int index = 0; index < int'(n_taps); index++)
      taps[index].rise(tap_tms_now[index], tap_tdi_now[index]);
    endfunction

    function void fall();
      logic       select_now;
      tap_state_e clamp_state_now;
      logic       ext_tdo;
      select_now = clamp.ext_select();
      clamp_state_now = clamp.state;
      ext_tdo = shift_reg[0];
      clamp.fall(ext_tdo);
      foreach (taps[index]) taps[index].fall(1'b0);
      if (persist_tracked && clamp_state_now == TAP_UPDATE_IR) begin
        if (clamp.ir == op_clamp_hold) persist = 1'b1;
        if (clamp.ir == op_clamp_release) persist = 1'b0;
        update_clamp_capture();
      end
      if (tracker == TAP_TEST_LOGIC_RESET) request = '0;
      else if (select_now && clamp_state_now == TAP_UPDATE_DR)
        request = shift_reg[TL_MAX_TAPS-1:0] & present_mask();
      if (tracker == TAP_RUN_TEST_IDLE) linked = request & enabled & present_mask();
      park_tms  = 1'b0;
      oe_window = (tracker == TAP_SHIFT_IR || tracker == TAP_SHIFT_DR);
    endfunction

    // ---------------------------------------------------------------
    // Scan level (from the stored state, independent of the edge functions above)
    // ---------------------------------------------------------------
    function int unsigned linked_count();
      int unsigned count;
      count = 0;
      for (int index = 0; index < int'(n_taps); index++) if (linked[index]) count++;
      return count;
    endfunction

    function int unsigned ir_length();
      int unsigned length;
      length = clamp.cfg.ir_len;
      for (int index = 0; index < int'(n_taps); index++)
      if (linked[index]) length += taps[index].cfg.ir_len;
      return length;
    endfunction

    function int unsigned clamp_dr_length();
      if (clamp.selected() == TL_DR_EXT) return TL_LINK_LEN;
      return clamp.selected_dr_length();
    endfunction

    function int unsigned dr_length();
      int unsigned length;
      length = clamp_dr_length();
      for (int index = 0; index < int'(n_taps); index++)
      if (linked[index]) length += taps[index].selected_dr_length();
      return length;
    endfunction

    // What Capture-DR of the link register loads: {ENABLED, LINK}.
    function logic [TL_LINK_LEN-1:0] link_capture();
      return {enabled & present_mask(), linked & present_mask()};
    endfunction

    // The bits a scan shifts out first come from the stage nearest TDO: the last linked TAP at
    // bit 0, vestige_clamp last.
    function tl_scan_t ir_capture_word();
      tl_scan_t word;
      int unsigned position;
      word = '0;
      position = 0;
      for (int index = int'(n_taps) - 1; index >= 0; index--) begin
        if (linked[index]) begin
          for (int bit_index = 0; bit_index < int'(taps[index].cfg.ir_len); bit_index++)
          word[position+bit_index] = taps[index].cfg.ir_capture[bit_index];
          position += taps[index].cfg.ir_len;
        end
      end
      for (int bit_index = 0; bit_index < int'(clamp.cfg.ir_len); bit_index++)
      word[position+bit_index] = clamp.cfg.ir_capture[bit_index];
      return word;
    endfunction

    function tl_data_t tap_dr_capture(input vc_tl_ref_tap tap);
      case (tap.selected())
        TL_DR_IDCODE: return tl_data_t'(tap.cfg.idcode);
        TL_DR_DATA:   return tap.data_update;
        default:      return '0;
      endcase
    endfunction

    function tl_scan_t dr_capture_word();
      tl_scan_t word;
      tl_data_t value;
      int unsigned position;
      int unsigned length;
      word = '0;
      position = 0;
      for (int index = int'(n_taps) - 1; index >= 0; index--) begin
        if (linked[index]) begin
          value  = tap_dr_capture(taps[index]);
          length = taps[index].selected_dr_length();
          for (int bit_index = 0; bit_index < int'(length); bit_index++)
          word[position+bit_index] = value[bit_index];
          position += length;
        end
      end
      if (clamp.selected() == TL_DR_EXT) value = tl_data_t'(link_capture());
      else value = tap_dr_capture(clamp);
      length = clamp_dr_length();
      for (int bit_index = 0; bit_index < int'(length); bit_index++)
      word[position+bit_index] = value[bit_index];
      return word;
    endfunction

    // IR scan value loading clamp_op into vestige_clamp and tap_ops[i] into each linked TAP i.
    function tl_scan_t ir_scan_word(input tl_ir_t clamp_op, input tl_ir_t tap_ops[TL_MAX_TAPS]);
      tl_scan_t word;
      int unsigned position;
      word = '0;
      position = 0;
      for (int index = int'(n_taps) - 1; index >= 0; index--) begin
        if (linked[index]) begin
          for (int bit_index = 0; bit_index < int'(taps[index].cfg.ir_len); bit_index++)
          word[position+bit_index] = tap_ops[index][bit_index];
          position += taps[index].cfg.ir_len;
        end
      end
      for (int bit_index = 0; bit_index < int'(clamp.cfg.ir_len); bit_index++)
      word[position+bit_index] = clamp_op[bit_index];
      return word;
    endfunction

    // DR scan value that writes data[i] into each linked TAP i whose DATA register is selected,
    // link_value into the link register if TAP_LINK is current; other stages get zeros.
    function tl_scan_t dr_scan_word(input logic [TL_LINK_LEN-1:0] link_value,
                                    input tl_data_t data[TL_MAX_TAPS]);
      tl_scan_t word;
      int unsigned position;
      int unsigned length;
      word = '0;
      position = 0;
      for (int index = int'(n_taps) - 1; index >= 0; index--) begin
        if (linked[index]) begin
          length = taps[index].selected_dr_length();
          if (taps[index].selected() == TL_DR_DATA)
            for (int bit_index = 0; bit_index < int'(length); bit_index++)
            word[position+bit_index] = data[index][bit_index];
          position += length;
        end
      end
      if (clamp.selected() == TL_DR_EXT)
        for (int bit_index = 0; bit_index < int'(TL_LINK_LEN); bit_index++)
        word[position+bit_index] = link_value[bit_index];
      return word;
    endfunction
  endclass

endpackage

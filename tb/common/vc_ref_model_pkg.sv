// Reference model of the whole block at TCK-edge level, written from the specification: composes
// the TAP/decoder/pins model and the engine/INIT_DATA model, and adds the INIT_DATA and
// ENGINE_STATUS shift stages, the extension DRs of the harness, TDO and the IC_RESET requests.
package vc_ref_model_pkg;
  import vc_pkg::*;
  import vc_ref_tap_pkg::*;
  import vc_ref_engine_pkg::*;
  import vc_top_cfg_pkg::*;

  // -----------------------------------------------------------------------------------------------
  // API (stable)
  //   new(num_pins, pins_per_ctrl, num_fields, cmd_depth, ir_len, idcode, ctrl_preset,
  //       field_reset)
  //   new_ref_top(cfg)            package function: a model at a whole parameter set, opcodes,
  //                               extensions and their companion DRs included
  //   set_ext_dr(ext, len, capture)   the companion DR behind extension ext (default: extension
  //                               0 only, EXT_DR_LEN bits capturing EXT_CAPTURE)
  //   por() / trst()              asynchronous resets (TRST* keeps the program)
  //   rise(tms, tdi, pad_in, core_out, core_oe)   one rising TCK edge, inputs sampled before it
  //   fall()                      one falling TCK edge
  //   rst_busy                    what the status shows for the pulse generator (the scoreboard
  //                               sets it from the request times)
  //   rst_busy_known              0 while the model cannot predict rst_busy: the status bit is
  //                               then a don't-care in every capture (the simulator is two-state,
  //                               so an X cannot carry this)
  //   exp_tdo_known               0 when exp_tdo is such a don't-care bit
  //   exp_pad_out(core_out) exp_pad_oe(core_oe) exp_core_in(pad_in) exp_tdo exp_tdo_oe
  //   persist() mode() field_vector()  for the system-clock copies
  //   request_at_fall             1 when the last fall made an IC_RESET request
  //   prog_write_in_flight()      1 within two falling edges of an Update-DR that wrote a program
  //                               word: the store commits a word over three edges (INIT_DATA
  //                               register), so a TRST* here leaves that word unloaded
  //   last_step                   the engine step of the last rise (vc_ref_engine_pkg)
  //   tap, pins, eng, dec         the composed models, readable
  //   ext_shift_n[], ext_update_n[]   each companion DR (ext_shift / ext_update: extension 0)
  // -----------------------------------------------------------------------------------------------

  localparam int unsigned EXT_DR_LEN = 8;
  // Position of rst_busy in ENGINE_STATUS (the status layout of the specification).
  localparam int unsigned RST_BUSY_BIT = 39;
  localparam logic [EXT_DR_LEN-1:0] EXT_CAPTURE = 8'hC5;

  class vc_ref_top;
    vc_ref_decoder dec;
    vc_ref_tap tap;
    vc_ref_pins pins;
    vc_ref_engine eng;

    int unsigned num_pins;
    int unsigned num_fields;

    init_data_vec_t init_shift;
    logic [STATUS_W-1:0] status_shift;
    logic [EXT_DR_LEN-1:0] ext_shift;
    logic [EXT_DR_LEN-1:0] ext_update;
    int unsigned ext_len[MAX_EXT];
    logic [EXT_DR_MAX-1:0] ext_cap[MAX_EXT];
    logic [EXT_DR_MAX-1:0] ext_shift_n[MAX_EXT];
    logic [EXT_DR_MAX-1:0] ext_update_n[MAX_EXT];
    logic exp_tdo;
    logic exp_tdo_oe;
    logic rst_busy;
    bit rst_busy_known;
    bit exp_tdo_known;
    init_data_vec_t init_known;
    logic [STATUS_W-1:0] status_known;
    bit request_at_fall;
    int unsigned falls_since_prog_write;
    bit pulse_pending;
    eng_step_t last_step;
    bit step_valid;

    function new(input int unsigned pins_count = NUM_PINS_DEFAULT,
                 input int unsigned per_ctrl = PINS_PER_CTRL_DEFAULT,
                 input int unsigned fields_count = NUM_FIELDS_DEFAULT,
                 input int unsigned depth = CMD_DEPTH_DEFAULT,
                 input int unsigned ir_length = IR_LEN_DEFAULT,
                 input logic [31:0] idcode = IDCODE_DEFAULT, input logic ctrl_preset = 1'b0,
                 input logic [MAX_FIELDS*FIELD_W-1:0] field_reset =
                     (MAX_FIELDS * FIELD_W)'(FIELD_RESET_DEFAULT));
      num_pins = pins_count;
      num_fields = fields_count;
      dec = new(ir_length);
      tap = new(dec, idcode);
      pins = new(pins_count, per_ctrl, ctrl_preset);
      eng = new(pins_count, per_ctrl, fields_count, depth, field_reset);
      init_shift = 'x;
      status_shift = 'x;
      ext_shift = 'x;
      ext_update = 'x;
      foreach (ext_len[ext]) begin
        ext_len[ext] = 0;
        ext_cap[ext] = '0;
        ext_shift_n[ext] = 'x;
        ext_update_n[ext] = 'x;
      end
      set_ext_dr(0, EXT_DR_LEN, EXT_DR_MAX'(EXT_CAPTURE));
      exp_tdo = 1'bx;
      exp_tdo_oe = 1'bx;
      rst_busy = 1'b0;
      rst_busy_known = 1'b1;
      exp_tdo_known = 1'b1;
      init_known = '1;
      status_known = '1;
      request_at_fall = 1'b0;
      pulse_pending = 1'b0;
      step_valid = 1'b0;
      falls_since_prog_write = 2;
    endfunction

    function void trst();
      tap.async_reset();
      pins.async_reset();
      eng.trst();
      exp_tdo = 1'b0;
      exp_tdo_known = 1'b1;
      exp_tdo_oe = 1'b0;
      pulse_pending = 1'b0;
      step_valid = 1'b0;
      falls_since_prog_write = 2;
    endfunction

    function void por();
      trst();
      eng.por();
    endfunction

    function void set_ext_dr(input int unsigned ext, input int unsigned len,
                             input logic [EXT_DR_MAX-1:0] capture);
      ext_len[ext] = len;
      ext_cap[ext] = capture;
    endfunction

    // With fewer than eight fields there is no CORE_CTRL field and no core isolation.
    function logic iso();
      if (num_fields <= int'(FIELD_CORE_CTRL)) return 1'b0;
      return eng.field[FIELD_CORE_CTRL][CORE_CTRL_ISOLATE_BIT];
    endfunction

    function logic persist();
      return pins.persist;
    endfunction

    function logic mode();
      return pins.mode;
    endfunction

    function logic [MAX_FIELDS*FIELD_W-1:0] field_vector();
      return eng.field_vector();
    endfunction

    function logic dr_tdo();
      case (tap.cur.dr_sel)
        DR_BYPASS:        return tap.bypass_tdo();
        DR_IDCODE:        return tap.idcode_tdo();
        DR_BSR:           return pins.tdo();
        DR_INIT_DATA:     return init_shift[0];
        DR_ENGINE_STATUS: return status_shift[0];
        DR_EXT:           return ext_shift_n[tap.cur.ext_index][0];
        default:          return 1'bx;
      endcase
    endfunction

    function bit dr_tdo_known();
      case (tap.cur.dr_sel)
        DR_INIT_DATA:     return init_known[0];
        DR_ENGINE_STATUS: return status_known[0];
        default:          return 1'b1;
      endcase
    endfunction

    // One rising edge. Every sub-model acts on the state before the edge; the TAP moves last.
    function void rise(input logic tms, input logic tdi, input logic [MAX_PINS-1:0] pad_in,
                       input logic [MAX_PINS-1:0] core_out, input logic [MAX_GROUPS-1:0] core_oe);
      tap_state_e state_before;
      logic busy;
      logic error;
      int unsigned id_len;
      state_before = tap.state;
      busy = eng.running();
      error = (eng.state == ENG_ERROR);
      id_len = eng.init_data_len();
      pins.rise(state_before, tap.cur, tdi, pad_in, core_out, core_oe);
      if (tap.cur.dr_sel === DR_INIT_DATA) begin
        if (state_before == TAP_CAPTURE_DR) begin
          init_shift = eng.capture_init_data(rst_busy);
          init_known = '1;
          init_known[ID_FIELDS_LSB+num_fields*FIELD_W+RST_BUSY_BIT] = rst_busy_known;
        end else if (state_before == TAP_SHIFT_DR) begin
          init_shift = init_shift >> 1;
          init_shift[id_len-1] = tdi;
          init_known = init_known >> 1;
          init_known[id_len-1] = 1'b1;
        end
      end
      if (tap.cur.dr_sel === DR_ENGINE_STATUS) begin
        if (state_before == TAP_CAPTURE_DR) begin
          status_shift = eng.status(rst_busy);
          status_known = '1;
          status_known[RST_BUSY_BIT] = rst_busy_known;
        end else if (state_before == TAP_SHIFT_DR) begin
          status_shift = {tdi, status_shift[STATUS_W-1:1]};
          status_known = {1'b1, status_known[STATUS_W-1:1]};
        end
      end
      if (tap.cur.dr_sel === DR_EXT && ext_len[tap.cur.ext_index] > 0) begin
        int unsigned ext;
        ext = tap.cur.ext_index;
        if (state_before == TAP_CAPTURE_DR) begin
          ext_shift_n[ext] = ext_cap[ext];
        end else if (state_before == TAP_SHIFT_DR) begin
          ext_shift_n[ext] = ext_shift_n[ext] >> 1;
          ext_shift_n[ext][ext_len[ext]-1] = tdi;
        end
        ext_shift = ext_shift_n[0][EXT_DR_LEN-1:0];
      end
      last_step  = eng.rising_edge(state_before, pad_in);
      step_valid = 1'b1;
      tap.rise(tms, tdi, pins.persist, busy, error);
    endfunction

    // One falling edge in the state the last rise entered.
    function void fall();
      tap_state_e state;
      decoded_instr_t next;
      state = tap.state;
      next = tap.next_instr();
      request_at_fall = 1'b0;
      if (step_valid) begin
        pins.fall(state, tap.cur, next, iso(), last_step.drive_valid, last_step.drive_group,
                  last_step.drive_enable, last_step.drive_data);
        if (last_step.pulse_req) request_at_fall = 1'b1;
      end else begin
        pins.fall(state, tap.cur, next, iso(), 1'b0, '0, 1'b0, '0);
      end
      step_valid = 1'b0;
      if (state == TAP_UPDATE_IR && next.instr === INSTR_IC_RESET) request_at_fall = 1'b1;
      if (falls_since_prog_write < 2) falls_since_prog_write++;
      if (state == TAP_UPDATE_DR && tap.cur.dr_sel === DR_INIT_DATA) begin
        if (init_shift[ID_PROG_WE_BIT] === 1'b1) falls_since_prog_write = 0;
        eng.update_init_data(init_shift);
      end
      if (state == TAP_UPDATE_DR && tap.cur.dr_sel === DR_EXT && ext_len[tap.cur.ext_index] > 0)
      begin
        ext_update_n[tap.cur.ext_index] = ext_shift_n[tap.cur.ext_index];
        ext_update = ext_update_n[0][EXT_DR_LEN-1:0];
      end
      eng.falling_edge(state, next.instr);
      if (state == TAP_SHIFT_IR) begin
        exp_tdo = tap.ir_tdo();
        exp_tdo_known = 1'b1;
      end else if (state == TAP_SHIFT_DR) begin
        exp_tdo = dr_tdo();
        exp_tdo_known = dr_tdo_known();
      end
      exp_tdo_oe = (state == TAP_SHIFT_IR || state == TAP_SHIFT_DR);
      tap.fall();
    endfunction

    function bit prog_write_in_flight();
      return falls_since_prog_write < 2;
    endfunction

    function logic [MAX_PINS-1:0] exp_pad_out(input logic [MAX_PINS-1:0] core_out);
      return pins.pad_out(core_out);
    endfunction

    function logic [MAX_PINS-1:0] exp_pad_oe(input logic [MAX_GROUPS-1:0] core_oe);
      return pins.pad_oe(core_oe);
    endfunction

    function logic [MAX_PINS-1:0] exp_core_in(input logic [MAX_PINS-1:0] pad_in);
      return pins.core_in(pad_in);
    endfunction
  endclass

  // The whole parameter set: geometry, reset values, opcode table, extensions and their DRs.
  function automatic vc_ref_top new_ref_top(input vc_top_cfg_t cfg);
    vc_ref_top model;
    model = new(
        cfg.num_pins,
        cfg.pins_per_ctrl,
        cfg.num_fields,
        cfg.cmd_depth,
        cfg.ir_len,
        cfg.idcode,
        cfg.ctrl_preset,
        cfg.field_reset
    );
    for (int instr = 0; instr < int'(NUM_STD_INSTR); instr++) begin
      model.dec.set_opcode(instr_e'(instr), cfg.opcode[instr]);
    end
    model.dec.ext_count = cfg.ext_count;
    for (int unsigned ext = 0; ext < cfg.ext_count; ext++) begin
      model.dec.set_ext(ext, cfg.ext_opcode[ext], pin_class_e'(cfg.ext_class[ext]));
      model.set_ext_dr(ext, ext_dr_len(ext), ext_capture(ext));
    end
    return model;
  endfunction

endpackage

// Reference model of one behavioural 1149.1 TAP at TCK-edge level (IR, BYPASS, optional IDCODE,
// one test data register, optional extension DR), written from IEEE 1149.1 and the TAP model's
// parameters, independent of the model's RTL-style code.
package vc_tl_ref_tap_pkg;
  import vc_pkg::*;
  import vc_ref_tap_pkg::tap_next;

  localparam int unsigned TL_MAX_IR = 32;
  localparam int unsigned TL_MAX_DATA = 64;

  typedef logic [TL_MAX_IR-1:0] tl_ir_t;
  typedef logic [TL_MAX_DATA-1:0] tl_data_t;

  // Parameters of one TAP, as given to vc_tl_tap_model.
  typedef struct {
    int unsigned ir_len;
    bit          has_idcode;
    logic [31:0] idcode;
    tl_ir_t      ir_capture;
    tl_ir_t      op_idcode;
    bit          has_data;
    tl_ir_t      op_data;
    int unsigned data_len;
    tl_data_t    data_reset;
    bit          has_ext;
    tl_ir_t      op_ext;
  } tl_tap_cfg_t;

  typedef enum int {
    TL_DR_BYPASS,
    TL_DR_IDCODE,
    TL_DR_DATA,
    TL_DR_EXT
  } tl_dr_e;

  // ------------------------------------------------------------------
  // API
  //   new(cfg)            parameters of the TAP
  //   async_reset()       TRST*: Test-Logic-Reset, IDCODE (or BYPASS) current, data reset
  //   rise(tms, tdi)      one rising edge with the values sampled just before it
  //   fall(ext_tdo)       one falling edge; ext_tdo is the extension DR's serial out (HAS_EXT)
  //   state, ir, data_update, tdo, tdo_oe   after the last call
  //   selected(), ext_select(), bypass_opcode(), dr_length(dr), selected_dr_length()
  // ------------------------------------------------------------------
  class vc_tl_ref_tap;
    tl_tap_cfg_t        cfg;
    tap_state_e         state;
    tl_ir_t             ir;
    tl_ir_t             ir_shift;
    tl_data_t           data_update;
    tl_data_t           data_shift;
    logic        [31:0] idcode_shift;
    logic               bypass_shift;
    logic               tdo;
    logic               tdo_oe;

    function new(input tl_tap_cfg_t config_value);
      cfg = config_value;
      state = tap_state_e'('x);
      ir = 'x;
      ir_shift = 'x;
      data_update = 'x;
      data_shift = 'x;
      idcode_shift = 'x;
      bypass_shift = 1'bx;
      tdo = 1'bx;
      tdo_oe = 1'bx;
    endfunction

    function tl_ir_t ir_mask();
      tl_ir_t mask;
      mask = '0;
      for (int bit_index = 0; bit_index < int'(cfg.ir_len); bit_index++) mask[bit_index] = 1'b1;
      return mask;
    endfunction

    function tl_data_t data_mask();
      tl_data_t mask;
      mask = '0;
      for (int bit_index = 0; bit_index < int'(cfg.data_len); bit_index++) mask[bit_index] = 1'b1;
      return mask;
    endfunction

    function tl_ir_t bypass_opcode();
      return ir_mask();
    endfunction

    function tl_ir_t reset_opcode();
      return cfg.has_idcode ? cfg.op_idcode : bypass_opcode();
    endfunction

    // Data register selected by the current instruction; any other opcode selects BYPASS.
    function tl_dr_e selected();
      if (cfg.has_idcode && ir == cfg.op_idcode) return TL_DR_IDCODE;
      if (cfg.has_data && ir == cfg.op_data) return TL_DR_DATA;
      if (cfg.has_ext && ir == cfg.op_ext) return TL_DR_EXT;
      return TL_DR_BYPASS;
    endfunction

    function bit ext_select();
      return cfg.has_ext && ir == cfg.op_ext;
    endfunction

    function int unsigned dr_length(input tl_dr_e dr);
      case (dr)
        TL_DR_IDCODE: return 32;
        TL_DR_DATA:   return cfg.data_len;
        TL_DR_EXT:    return 0;  // not this TAP's register
        default:      return 1;
      endcase
    endfunction

    function int unsigned selected_dr_length();
      return dr_length(selected());
    endfunction

    function void async_reset();
      state = TAP_TEST_LOGIC_RESET;
      ir = reset_opcode();
      data_update = cfg.data_reset & data_mask();
      tdo = 1'b0;
      tdo_oe = 1'b0;
    endfunction

    function void rise(input logic tms, input logic tdi);
      tl_dr_e dr;
      dr = selected();
      case (state)
        TAP_CAPTURE_IR: ir_shift = cfg.ir_capture & ir_mask();
        TAP_SHIFT_IR: begin
          ir_shift = ir_shift >> 1;
          ir_shift[cfg.ir_len-1] = tdi;
        end
        TAP_CAPTURE_DR: begin
          bypass_shift = 1'b0;
          idcode_shift = cfg.idcode;
          data_shift   = data_update;
        end
        TAP_SHIFT_DR: begin
          bypass_shift = tdi;
          idcode_shift = {tdi, idcode_shift[31:1]};
          data_shift = data_shift >> 1;
          data_shift[cfg.data_len-1] = tdi;
        end
        default: ;
      endcase
      state = tap_next(state, tms);
    endfunction

    function void fall(input logic ext_tdo);
      tl_dr_e dr;
      // TDO first: it is loaded from the shift stages and the instruction before this edge.
      dr = selected();
      tdo_oe = (state == TAP_SHIFT_IR || state == TAP_SHIFT_DR);
      if (state == TAP_SHIFT_IR) tdo = ir_shift[0];
      else if (state == TAP_SHIFT_DR) begin
        case (dr)
          TL_DR_IDCODE: tdo = idcode_shift[0];
          TL_DR_DATA:   tdo = data_shift[0];
          TL_DR_EXT:    tdo = ext_tdo;
          default:      tdo = bypass_shift;
        endcase
      end
      case (state)
        TAP_TEST_LOGIC_RESET: begin
          ir = reset_opcode();
          data_update = cfg.data_reset & data_mask();
        end
        TAP_UPDATE_IR: ir = ir_shift & ir_mask();
        TAP_UPDATE_DR: if (dr == TL_DR_DATA) data_update = data_shift & data_mask();
        default: ;
      endcase
    endfunction
  endclass

endpackage

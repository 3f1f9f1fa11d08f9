`timescale 1ns / 1ps
// Behavioural IEEE 1149.1 TAP for the linking benches: IR, BYPASS, optional IDCODE and one test
// data register, TDO and TDO enable from falling-edge flops, its state exposed for the checks.
// With HAS_EXT it also decodes the extension strobes, to stand in for vestige_clamp.
module vc_tl_tap_model
  import vc_pkg::*;
#(
    parameter int unsigned IR_LEN = 4,
    parameter bit HAS_IDCODE = 1'b1,
    parameter logic [31:0] IDCODE = 32'h1000_0001,
    // Opcodes and the IR capture value in the low IR_LEN bits, so that a bench can give them from
    // one table for TAPs of different IR lengths.
    parameter logic [31:0] IR_CAPTURE = 32'h1,
    parameter logic [31:0] OP_IDCODE = 32'h1,
    parameter logic [31:0] OP_DATA = 32'h2,
    parameter int unsigned DATA_LEN = 8,
    parameter logic [63:0] DATA_RESET = '0,
    parameter bit HAS_EXT = 1'b0,
    parameter logic [31:0] OP_EXT = '0
) (
    input  logic tck,
    input  logic tms,
    input  logic tdi,
    input  logic trst_n,
    output logic tdo,
    output logic tdo_oe,
    // Extension strobes, decoded as vestige_clamp's extension port (HAS_EXT only)
    output logic ext_select,
    output logic ext_tdi,
    output logic ext_capture_dr,
    output logic ext_shift_dr,
    output logic ext_update_dr,
    output logic ext_run_test_idle,
    output logic ext_test_logic_reset,
    input  logic ext_tdo
);
  localparam logic [IR_LEN-1:0] OP_BYPASS = '1;
  localparam logic [IR_LEN-1:0] CAPTURE_VALUE = IR_CAPTURE[IR_LEN-1:0];
  localparam logic [IR_LEN-1:0] IDCODE_OP = OP_IDCODE[IR_LEN-1:0];
  localparam logic [IR_LEN-1:0] DATA_OP = OP_DATA[IR_LEN-1:0];
  localparam logic [IR_LEN-1:0] EXT_OP = OP_EXT[IR_LEN-1:0];
  localparam logic [IR_LEN-1:0] OP_AFTER_RESET = HAS_IDCODE ? IDCODE_OP : OP_BYPASS;
  localparam logic [DATA_LEN-1:0] DATA_RESET_VALUE = DATA_RESET[DATA_LEN-1:0];

  if (IR_LEN < 2 || IR_LEN > 32) begin : g_bad_ir_len
    $error("vc_tl_tap_model: IR_LEN must be 2..32");
  end
  if (CAPTURE_VALUE[1:0] != 2'b01) begin : g_bad_ir_capture
    $error("vc_tl_tap_model: IR_CAPTURE must end in 01 (IEEE 1149.1)");
  end
  if (HAS_IDCODE && IDCODE[0] != 1'b1) begin : g_bad_idcode
    $error("vc_tl_tap_model: IDCODE bit 0 must be 1");
  end
  if (DATA_LEN < 1 || DATA_LEN > 64) begin : g_bad_data_len
    $error("vc_tl_tap_model: DATA_LEN must be 1..64");
  end
  if (IDCODE_OP == OP_BYPASS || DATA_OP == OP_BYPASS || DATA_OP == IDCODE_OP ||
      (HAS_EXT && (EXT_OP == OP_BYPASS || EXT_OP == IDCODE_OP || EXT_OP == DATA_OP)))
  begin : g_bad_opcodes
    $error("vc_tl_tap_model: opcodes must be distinct and not all ones");
  end

  // Exposed for the checks: controller state, current instruction, the data register's update
  // stage, and event counts since the last TRST*.
  tap_state_e                 state;
  logic        [  IR_LEN-1:0] ir;
  logic        [DATA_LEN-1:0] data_update;
  int unsigned                update_dr_count;
  int unsigned                update_ir_count;

  logic        [  IR_LEN-1:0] ir_shift;
  logic        [DATA_LEN-1:0] data_shift;
  logic        [        31:0] idcode_shift;
  logic                       bypass_shift;

  typedef enum logic [1:0] {
    SEL_BYPASS,
    SEL_IDCODE,
    SEL_DATA,
    SEL_EXT
  } dr_select_e;
  dr_select_e dr_select;

  always_comb begin
    if (HAS_IDCODE && ir == IDCODE_OP) dr_select = SEL_IDCODE;
    else if (ir == DATA_OP) dr_select = SEL_DATA;
    else if (HAS_EXT && ir == EXT_OP) dr_select = SEL_EXT;
    else dr_select = SEL_BYPASS;  // BYPASS and every unknown opcode
  end

  function automatic tap_state_e next_state(input tap_state_e current, input logic tms_value);
    case (current)
      TAP_TEST_LOGIC_RESET: return tms_value ? TAP_TEST_LOGIC_RESET : TAP_RUN_TEST_IDLE;
      TAP_RUN_TEST_IDLE:    return tms_value ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      TAP_SELECT_DR_SCAN:   return tms_value ? TAP_SELECT_IR_SCAN : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR:       return tms_value ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:         return tms_value ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:         return tms_value ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:         return tms_value ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:         return tms_value ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:        return tms_value ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      TAP_SELECT_IR_SCAN:   return tms_value ? TAP_TEST_LOGIC_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR:       return tms_value ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:         return tms_value ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:         return tms_value ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:         return tms_value ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:         return tms_value ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR:        return tms_value ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      default:              return TAP_TEST_LOGIC_RESET;
    endcase
  endfunction

  // Rising edge: the controller, every capture and every shift.
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      state <= TAP_TEST_LOGIC_RESET;
    end else begin
      state <= next_state(state, tms);
    end
  end

  always_ff @(posedge tck) begin
    case (state)
      TAP_CAPTURE_IR: ir_shift <= CAPTURE_VALUE;
      TAP_SHIFT_IR:   ir_shift <= {tdi, ir_shift[IR_LEN-1:1]};
      TAP_CAPTURE_DR: begin
        bypass_shift <= 1'b0;
        idcode_shift <= IDCODE;
        data_shift   <= data_update;
      end
      TAP_SHIFT_DR: begin
        bypass_shift <= tdi;
        idcode_shift <= {tdi, idcode_shift[31:1]};
        data_shift   <= DATA_LEN'({tdi, data_shift} >> 1);
      end
      default:        ;
    endcase
  end

  // Falling edge: IR and data update stages, TDO and TDO enable.
  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      ir              <= OP_AFTER_RESET;
      data_update     <= DATA_RESET_VALUE;
      update_dr_count <= 0;
      update_ir_count <= 0;
    end else begin
      case (state)
        TAP_TEST_LOGIC_RESET: begin
          ir          <= OP_AFTER_RESET;
          data_update <= DATA_RESET_VALUE;
        end
        TAP_UPDATE_IR: begin
          ir              <= ir_shift;
          update_ir_count <= update_ir_count + 1;
        end
        TAP_UPDATE_DR: begin
          if (dr_select == SEL_DATA) data_update <= data_shift;
          update_dr_count <= update_dr_count + 1;
        end
        default: ;
      endcase
    end
  end

  logic dr_serial_out;
  always_comb begin
    case (dr_select)
      SEL_IDCODE: dr_serial_out = idcode_shift[0];
      SEL_DATA:   dr_serial_out = data_shift[0];
      SEL_EXT:    dr_serial_out = ext_tdo;
      default:    dr_serial_out = bypass_shift;
    endcase
  end

  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tdo    <= 1'b0;
      tdo_oe <= 1'b0;
    end else begin
      tdo_oe <= (state == TAP_SHIFT_IR || state == TAP_SHIFT_DR);
      if (state == TAP_SHIFT_IR) tdo <= ir_shift[0];
      else if (state == TAP_SHIFT_DR) tdo <= dr_serial_out;
    end
  end

  assign ext_select           = HAS_EXT && (ir == EXT_OP);
  assign ext_tdi              = tdi;
  assign ext_capture_dr       = (state == TAP_CAPTURE_DR);
  assign ext_shift_dr         = (state == TAP_SHIFT_DR);
  assign ext_update_dr        = (state == TAP_UPDATE_DR);
  assign ext_run_test_idle    = (state == TAP_RUN_TEST_IDLE);
  assign ext_test_logic_reset = (state == TAP_TEST_LOGIC_RESET);

endmodule

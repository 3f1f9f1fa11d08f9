// TAP controller unit: state machine, instruction register with decoder, the
// state levels and instruction of the TAP-state interface, and the BYPASS and
// IDCODE data registers.
module vc_tap
  import vc_pkg::*;
#(
    parameter int unsigned IR_LEN = IR_LEN_DEFAULT,
    parameter logic [31:0] IDCODE_VALUE = IDCODE_DEFAULT,
    parameter logic [IR_LEN-1:0] OP_BYPASS = '1,
    parameter logic [IR_LEN-1:0] OP_IDCODE = IR_LEN'(OP_IDCODE_DEFAULT),
    parameter logic [IR_LEN-1:0] OP_SAMPLE_PRELOAD = IR_LEN'(OP_SAMPLE_PRELOAD_DEFAULT),
    parameter logic [IR_LEN-1:0] OP_EXTEST = IR_LEN'(OP_EXTEST_DEFAULT),
    parameter logic [IR_LEN-1:0] OP_CLAMP = IR_LEN'(OP_CLAMP_DEFAULT),
    parameter logic [IR_LEN-1:0] OP_HIGHZ = IR_LEN'(OP_HIGHZ_DEFAULT),
    parameter logic [IR_LEN-1:0] OP_CLAMP_HOLD = IR_LEN'(OP_CLAMP_HOLD_DEFAULT),
    parameter logic [IR_LEN-1:0] OP_CLAMP_RELEASE = IR_LEN'(OP_CLAMP_RELEASE_DEFAULT),
    parameter logic [IR_LEN-1:0] OP_INIT_SETUP = IR_LEN'(OP_INIT_SETUP_DEFAULT),
    parameter logic [IR_LEN-1:0] OP_INIT_RUN = IR_LEN'(OP_INIT_RUN_DEFAULT),
    parameter logic [IR_LEN-1:0] OP_IC_RESET = IR_LEN'(OP_IC_RESET_DEFAULT),
    parameter int unsigned EXT_COUNT = EXT_COUNT_DEFAULT,
    parameter logic [EXT_COUNT*IR_LEN-1:0] EXT_OPCODES = (EXT_COUNT * IR_LEN)'(OP_EXT0_DEFAULT),
    parameter logic [EXT_COUNT*2-1:0] EXT_PIN_CLASS = '0
) (
    input  logic         tck,
    input  logic         tms,
    input  logic         tdi,
    input  logic         trst_n,
    input  logic         por_n,
    output logic         tck_rst_n,
           vc_tap_if.tap tap,
    input  logic         ir_persist,
    input  logic         ir_engine_busy,
    input  logic         ir_engine_error,
    output logic         ir_tdo,
    output logic         bypass_tdo,
    output logic         idcode_tdo
);

  // The one place TRST* and POR are combined. 1149.1 wants the TAP in
  // Test-Logic-Reset after power-up even where TRST* is left on its pull-up,
  // so POR joins it here, once, and every TCK-domain asynchronous reset is
  // this single net.
  assign tck_rst_n = trst_n & por_n;

  tap_state_e        state;
  logic              bypass_reg;
  logic       [31:0] idcode_reg;
  logic              bypass_selected;
  logic              idcode_selected;

  vc_tap_fsm u_fsm (
      .tck      (tck),
      .tck_rst_n(tck_rst_n),
      .tms      (tms),
      .state    (state)
  );

  assign tap.state            = state;
  assign tap.tdi              = tdi;
  assign tap.test_logic_reset = (state == TAP_TEST_LOGIC_RESET);
  assign tap.run_test_idle    = (state == TAP_RUN_TEST_IDLE);
  assign tap.capture_dr       = (state == TAP_CAPTURE_DR);
  assign tap.shift_dr         = (state == TAP_SHIFT_DR);
  assign tap.update_dr        = (state == TAP_UPDATE_DR);
  assign tap.capture_ir       = (state == TAP_CAPTURE_IR);
  assign tap.shift_ir         = (state == TAP_SHIFT_IR);
  assign tap.update_ir        = (state == TAP_UPDATE_IR);

  vc_ir #(
      .IR_LEN           (IR_LEN),
      .OP_BYPASS        (OP_BYPASS),
      .OP_IDCODE        (OP_IDCODE),
      .OP_SAMPLE_PRELOAD(OP_SAMPLE_PRELOAD),
      .OP_EXTEST        (OP_EXTEST),
      .OP_CLAMP         (OP_CLAMP),
      .OP_HIGHZ         (OP_HIGHZ),
      .OP_CLAMP_HOLD    (OP_CLAMP_HOLD),
      .OP_CLAMP_RELEASE (OP_CLAMP_RELEASE),
      .OP_INIT_SETUP    (OP_INIT_SETUP),
      .OP_INIT_RUN      (OP_INIT_RUN),
      .OP_IC_RESET      (OP_IC_RESET),
      .EXT_COUNT        (EXT_COUNT),
      .EXT_OPCODES      (EXT_OPCODES),
      .EXT_PIN_CLASS    (EXT_PIN_CLASS)
  ) u_ir (
      .tck             (tck),
      .tck_rst_n       (tck_rst_n),
      .tdi             (tdi),
      .test_logic_reset(tap.test_logic_reset),
      .capture_ir      (tap.capture_ir),
      .shift_ir        (tap.shift_ir),
      .update_ir       (tap.update_ir),
      .ir_persist      (ir_persist),
      .ir_engine_busy  (ir_engine_busy),
      .ir_engine_error (ir_engine_error),
      .cur             (tap.cur),
      .next            (tap.next),
      .tdo             (ir_tdo)
  );

  // BYPASS and IDCODE are datapath shift stages with no reset: each is
  // loaded at Capture-DR before any of its bits reaches TDO.
  assign bypass_selected = (tap.cur.dr_sel == DR_BYPASS);
  assign idcode_selected = (tap.cur.dr_sel == DR_IDCODE);

  always_ff @(posedge tck) begin
    if (bypass_selected && tap.capture_dr) begin
      bypass_reg <= 1'b0;
    end else if (bypass_selected && tap.shift_dr) begin
      bypass_reg <= tdi;
    end
  end

  // 1149.1 reserves IDCODE bit 0 = 1 to tell an IDCODE from a BYPASS bit.
  always_ff @(posedge tck) begin
    if (idcode_selected && tap.capture_dr) begin
      idcode_reg <= {IDCODE_VALUE[31:1], 1'b1};
    end else if (idcode_selected && tap.shift_dr) begin
      idcode_reg <= {tdi, idcode_reg[31:1]};
    end
  end

  assign bypass_tdo = bypass_reg;
  assign idcode_tdo = idcode_reg[0];

endmodule

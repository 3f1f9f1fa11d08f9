// Bound checker of the TAP: the 1149.1 state graph, the asynchronous reset to Test-Logic-Reset,
// the state levels, a legal decoded instruction and when it may change (bound to vc_tap), and the
// falling-edge timing of TDO and TDO_OE at the flat ports (bound to vestige_clamp).
module vc_tap_checker
  import vc_pkg::*;
#(
    parameter bit CHECK_TDO = 1'b0  // 1: the TDO/TDO_OE checks at the top; 0: the unit checks
) (
    input logic           tck,
    input logic           tms,
    input logic           trst_n,
    input logic           por_n,
    input logic           tck_rst_n,
    input tap_state_e     state,
    input logic           test_logic_reset,
    input logic           run_test_idle,
    input logic           capture_dr,
    input logic           shift_dr,
    input logic           update_dr,
    input logic           capture_ir,
    input logic           shift_ir,
    input logic           update_ir,
    input decoded_instr_t cur,
    input logic           tdo,
    input logic           tdo_oe
);

  // Independent copy of the state graph, so that the checker does not share code with the
  // design or with the reference model.
  function automatic tap_state_e graph_next(input tap_state_e from, input logic tms_value);
    unique case (from)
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
      default:              return tms_value ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
    endcase
  endfunction

  // The specification's instruction table: the data register and pin class of each instruction
  // (an extension instruction carries its own pin class).
  function automatic bit dr_of_instr_ok(input decoded_instr_t value);
    case (value.instr)
      INSTR_BYPASS, INSTR_CLAMP, INSTR_CLAMP_HOLD, INSTR_CLAMP_RELEASE, INSTR_IC_RESET:
      return value.dr_sel == DR_BYPASS && value.pin_class == ((value.instr == INSTR_BYPASS)
          ? PIN_SYSTEM : PIN_BSR);
      INSTR_HIGHZ: return value.dr_sel == DR_BYPASS && value.pin_class == PIN_HIGHZ;
      INSTR_IDCODE: return value.dr_sel == DR_IDCODE && value.pin_class == PIN_SYSTEM;
      INSTR_SAMPLE_PRELOAD: return value.dr_sel == DR_BSR && value.pin_class == PIN_SYSTEM;
      INSTR_EXTEST: return value.dr_sel == DR_BSR && value.pin_class == PIN_BSR;
      INSTR_INIT_SETUP: return value.dr_sel == DR_INIT_DATA && value.pin_class == PIN_SYSTEM;
      INSTR_INIT_RUN: return value.dr_sel == DR_ENGINE_STATUS && value.pin_class == PIN_BSR;
      INSTR_EXT: return value.dr_sel == DR_EXT;
      default: return 1'b0;
    endcase
  endfunction

  string fail_tag;
  initial begin
    string test_name;
    string path;
    int unsigned dot;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unknown";
    path = $sformatf("%m");
    dot  = 0;
    while (dot < path.len() && path[dot] != ".") dot++;
    fail_tag = $sformatf("FAIL %s.%s: vc_tap_checker %m", path.substr(0, dot - 1), test_name);
  end

  // History guards: no $past before two edges, and a reset between two edges is seen at the
  // second (the flops are set asynchronously and cleared by the next edge).
  int unsigned edges_seen = 0;
  bit          reset_between_edges = 1'b0;
  bit          reset_between_rises = 1'b0;
  always @(posedge tck or negedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) reset_between_edges <= 1'b1;
    else reset_between_edges <= 1'b0;
  end
  always @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) reset_between_rises <= 1'b1;
    else reset_between_rises <= 1'b0;
  end
  always @(posedge tck or negedge tck) begin
    if (edges_seen < 4) edges_seen <= edges_seen + 1;
  end

  // Checks start once TRST*/POR has put every flop in a known state: before it the power-up
  // state is random and the tester owns it.
  bit reset_seen = 1'b0;
  always @(negedge tck_rst_n) reset_seen = 1'b1;

  function automatic bit in_shift(input tap_state_e value);
    return value == TAP_SHIFT_IR || value == TAP_SHIFT_DR;
  endfunction

  if (!CHECK_TDO) begin : g_unit
    logic cur_is_idcode;
    assign cur_is_idcode = (cur.instr == INSTR_IDCODE) && (cur.dr_sel == DR_IDCODE)
        && (cur.pin_class == PIN_SYSTEM);

    a_reset_is_trst_and_por :
    assert property (@(tck) tck_rst_n == (trst_n && por_n))
    else begin
      $display("%s tck_rst_n is not TRST* AND POR", fail_tag);
      $fatal(1);
    end

    a_reset_holds_tlr :
    assert property (@(tck) (!tck_rst_n || reset_between_edges) |-> state == TAP_TEST_LOGIC_RESET)
    else begin
      $display("%s state %0h under TRST*/POR, expected Test-Logic-Reset", fail_tag, state);
      $fatal(1);
    end

    a_reset_makes_idcode :
    assert property (@(tck) (!tck_rst_n || reset_between_edges) |-> cur_is_idcode)
    else begin
      $display("%s current instruction not IDCODE under TRST*/POR", fail_tag);
      $fatal(1);
    end

    a_graph :
    assert property (@(posedge tck) disable iff (!tck_rst_n)
        (edges_seen >= 3 && !reset_between_rises) |-> state == graph_next(
        $past(state), $past(tms)
    ))
    else begin
      $display("%s transition %0h --tms=%0b--> %0h is not in the 1149.1 graph", fail_tag,
               $past(state), $past(tms), state);
      $fatal(1);
    end

    a_state_levels :
    assert property (@(tck) (test_logic_reset == (state == TAP_TEST_LOGIC_RESET))
        && (run_test_idle == (state == TAP_RUN_TEST_IDLE)) && (capture_dr == (state == TAP_CAPTURE_DR))
        && (shift_dr == (state == TAP_SHIFT_DR)) && (update_dr == (state == TAP_UPDATE_DR))
        && (capture_ir == (state == TAP_CAPTURE_IR)) && (shift_ir == (state == TAP_SHIFT_IR))
        && (update_ir == (state == TAP_UPDATE_IR)))
    else begin
      $display("%s a state level does not match state %0h", fail_tag, state);
      $fatal(1);
    end

    // The state moves only at rising edges.
    a_state_on_rise :
    assert property (@(tck) (edges_seen >= 2 && !reset_between_edges && $changed(
        state
    )) |-> !$past(
        tck
    ))
    else begin
      $display("%s state changed after a falling edge", fail_tag);
      $fatal(1);
    end

    a_cur_on_update_ir_or_tlr :
    assert property (@(tck) (edges_seen >= 2 && !reset_between_edges && $changed(
        cur
    )) |-> ($past(
        tck
    ) && ($past(
        state
    ) == TAP_UPDATE_IR || $past(
        state
    ) == TAP_TEST_LOGIC_RESET)))
    else begin
      $display("%s current instruction changed outside a falling edge in Update-IR or TLR",
               fail_tag);
      $fatal(1);
    end

    a_tlr_loads_idcode :
    assert property (@(tck) (edges_seen >= 2 && $past(
        tck
    ) && $past(
        state
    ) == TAP_TEST_LOGIC_RESET) |-> cur_is_idcode)
    else begin
      $display("%s current instruction not IDCODE after a falling edge in Test-Logic-Reset",
               fail_tag);
      $fatal(1);
    end

    // Four state bits encode exactly the sixteen states, so no state value is illegal in a
    // two-state simulator; the state's legality is the a_graph check of every transition.

    // The decoded instruction is one row of the instruction table: a legal code in every field
    // and the data register that its instruction selects.
    logic cur_legal;
    assign cur_legal = cur.instr <= INSTR_EXT && cur.dr_sel <= DR_EXT && cur.pin_class <= PIN_HIGHZ
        && dr_of_instr_ok(
        cur
    );

    a_cur_legal :
    assert property (@(tck) reset_seen |-> cur_legal)
    else begin
      $display("%s current instruction {%0d, %0d, %0d} is not a legal decode", fail_tag, cur.instr,
               cur.dr_sel, cur.pin_class);
      $fatal(1);
    end
  end : g_unit
  else begin : g_top
    // TDO_OE is loaded at the falling edge with "TAP in Shift-IR or Shift-DR", so just before a
    // rising edge it is high exactly when the TAP is in a shift state; just before a falling edge
    // it still shows the previous state, so it may be high only in a shift or Exit1 state.
    a_tdo_oe_before_rise :
    assert property (@(posedge tck) disable iff (!tck_rst_n)
        (reset_seen && !reset_between_rises) |-> tdo_oe == in_shift(
        state
    ))
    else begin
      $display("%s TDO_OE %b just before a rising edge in %s", fail_tag, tdo_oe, state.name());
      $fatal(1);
    end

    a_tdo_oe_before_fall :
    assert property (@(negedge tck) disable iff (!tck_rst_n) (reset_seen && tdo_oe) |-> (in_shift(
        state
    ) || state == TAP_EXIT1_IR || state == TAP_EXIT1_DR))
    else begin
      $display("%s TDO_OE high just before a falling edge in %s", fail_tag, state.name());
      $fatal(1);
    end

    // TDO and TDO_OE are falling-edge flops: the values just before a rising edge must still be
    // there once that edge and the high phase have passed (sampled just before the falling edge).
    logic tdo_at_rise;
    logic tdo_oe_at_rise;
    always @(posedge tck) begin
      tdo_at_rise <= tdo;
      tdo_oe_at_rise <= tdo_oe;
    end

    a_tdo_stable_over_rise :
    assert property (@(negedge tck) disable iff (!tck_rst_n)
        (reset_seen && edges_seen >= 2 && !reset_between_edges)
        |-> (tdo === tdo_at_rise && tdo_oe === tdo_oe_at_rise))
    else begin
      $display("%s TDO/TDO_OE %b/%b changed over a rising edge from %b/%b", fail_tag, tdo, tdo_oe,
               tdo_at_rise, tdo_oe_at_rise);
      $fatal(1);
    end
  end : g_top

endmodule

bind vc_tap vc_tap_checker #(
    .CHECK_TDO(1'b0)
) u_vc_tap_checker (
    .tck             (tck),
    .tms             (tms),
    .trst_n          (trst_n),
    .por_n           (por_n),
    .tck_rst_n       (tck_rst_n),
    .state           (tap.state),
    .test_logic_reset(tap.test_logic_reset),
    .run_test_idle   (tap.run_test_idle),
    .capture_dr      (tap.capture_dr),
    .shift_dr        (tap.shift_dr),
    .update_dr       (tap.update_dr),
    .capture_ir      (tap.capture_ir),
    .shift_ir        (tap.shift_ir),
    .update_ir       (tap.update_ir),
    .cur             (tap.cur),
    .tdo             (1'b0),
    .tdo_oe          (1'b0)
);

bind vestige_clamp vc_tap_checker #(
    .CHECK_TDO(1'b1)
) u_vc_tap_tdo_checker (
    .tck             (tck),
    .tms             (tms),
    .trst_n          (trst_n),
    .por_n           (por_n),
    .tck_rst_n       (tck_rst_n),
    .state           (tap_bus.state),
    .test_logic_reset(tap_bus.test_logic_reset),
    .run_test_idle   (tap_bus.run_test_idle),
    .capture_dr      (tap_bus.capture_dr),
    .shift_dr        (tap_bus.shift_dr),
    .update_dr       (tap_bus.update_dr),
    .capture_ir      (tap_bus.capture_ir),
    .shift_ir        (tap_bus.shift_ir),
    .update_ir       (tap_bus.update_ir),
    .cur             (tap_bus.cur),
    .tdo             (tdo),
    .tdo_oe          (tdo_oe)
);

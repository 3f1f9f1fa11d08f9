`timescale 1ns / 1ps
// JTAG bus-functional model: drives TCK, TMS, TDI and TRST*, samples TDO and TDO_OE at each rising
// edge, tracks the TAP state with its own IEEE 1149.1 next-state table and counts TCK cycles.
// Scan tasks take and return logic [MAX_SCAN-1:0] (bit 0 shifted first); every tick changes
// TMS/TDI at the falling edge and lasts tck_period.
interface vc_jtag_bfm;
  import vc_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // API (stable)
  //   variables : tck tms tdi trst_n (driven), tdo tdo_oe (from the block)
  //               tck_period      realtime, ns, default 40.0, may change between ticks
  //               state           TAP state after the last rising edge (valid if state_known)
  //               edge_state      TAP state in which the last rising edge acted
  //               tck_count       rising TCK edges since time 0
  //               idle_count      rising edges that acted in Run-Test/Idle
  //               last_tdo, last_tdo_oe   TDO and TDO_OE sampled at the last rising edge
  //               last_fall_ns, update_ir_fall_ns, update_dr_fall_ns   times of the last
  //                               falling edge, and of the last one in Update-IR / Update-DR
  //               fail_tag        "<tb>.<test>" used in FAIL lines (the harness sets it)
  //   tasks     : tick(tms, tdi)                 one TCK cycle
  //               reset_tms(n = 5)               n ticks with TMS high: Test-Logic-Reset
  //               trst_pulse(low_ns = 0)         TRST* low with TCK stopped, TMS high
  //               trst_assert() / trst_release() the two halves, for TRST* at chosen points
  //               goto_state(target)             shortest 1149.1 path from the tracked state
  //               run_idle(n)                    n rising edges in Run-Test/Idle
  //               shift_ir(value, len, captured, end_state = Run-Test/Idle)
  //               shift_dr(value, len, captured, end_state = Run-Test/Idle)
  //               shift_ir_partial / shift_dr_partial(value, k, captured)
  //                   enter Shift-IR/DR and shift k bits, staying in the shift state
  //               shift_bits(value, len, captured, exit_last = 1)
  //                   from a shift state; the last bit leaves it with TMS high
  //               shift_dr_abort_trst(value, k, captured)  k bits, then TRST* (no Update-DR)
  //               shift_dr_abort_tlr(value, k, captured)   k bits, then TMS high to
  //                   Test-Logic-Reset (1149.1 passes Exit1-DR and Update-DR on the way)
  //   functions : next_state(s, tms)  path_length(from, to)  state_name(s)
  // ---------------------------------------------------------------------------------------------

  localparam int unsigned MAX_SCAN = 256;

  logic            tck;
  logic            tms;
  logic            tdi;
  logic            trst_n;
  logic            tdo;
  logic            tdo_oe;

  realtime         tck_period = 40.0;
  tap_state_e      state = TAP_TEST_LOGIC_RESET;
  tap_state_e      edge_state = TAP_TEST_LOGIC_RESET;
  bit              state_known = 1'b0;
  longint unsigned tck_count = 0;
  longint unsigned idle_count = 0;
  logic            last_tdo;
  logic            last_tdo_oe;
  realtime         last_fall_ns = 0.0;
  realtime         update_ir_fall_ns = 0.0;
  realtime         update_dr_fall_ns = 0.0;
  string           fail_tag = "vc_jtag_bfm";

  initial begin
    tck    = 1'b0;
    tms    = 1'b1;
    tdi    = 1'b0;
    trst_n = 1'b1;
  end

  function automatic void bfm_fail(input string reason);
    $display("FAIL %s: %s", fail_tag, reason);
    $fatal(1);
  endfunction

  // IEEE 1149.1 TAP controller state diagram.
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

  function automatic string state_name(input tap_state_e current);
    return current.name();
  endfunction

  // Breadth-first search over the state diagram; fills the TMS sequence of the shortest path.
  function automatic void shortest_path(input tap_state_e from, input tap_state_e to,
                                        output logic path_tms[$]);
    bit         seen      [16];
    tap_state_e parent    [16];
    logic       via_tms   [16];
    tap_state_e frontier  [ $];
    tap_state_e current;
    tap_state_e successor;
    path_tms.delete();
    if (from == to) return;
    foreach (seen[index]) seen[index] = 1'b0;
    seen[from] = 1'b1;
    frontier.push_back(from);
    while (frontier.size() > 0 && !seen[to]) begin
      current = frontier.pop_front();
      for (int tms_value = 0; tms_value < 2; tms_value++) begin
        successor = next_state(current, logic'(tms_value));
        if (!seen[successor]) begin
          seen[successor] = 1'b1;
          parent[successor] = current;
          via_tms[successor] = logic'(tms_value);
          frontier.push_back(successor);
        end
      end
    end
    current = to;
    while (current != from) begin
      path_tms.push_front(via_tms[current]);
      current = parent[current];
    end
  endfunction

  function automatic int unsigned path_length(input tap_state_e from, input tap_state_e to);
    logic path_tms[$];
    shortest_path(from, to, path_tms);
    return path_tms.size();
  endfunction

  task automatic tick(input logic tms_value, input logic tdi_value);
    tms = tms_value;
    tdi = tdi_value;
    #(tck_period / 2.0);
    last_tdo    = tdo;
    last_tdo_oe = tdo_oe;
    edge_state  = state;
    if (state_known && state == TAP_RUN_TEST_IDLE) idle_count++;
    tck = 1'b1;
    tck_count++;
    state = next_state(state, tms_value);
    #(tck_period / 2.0);
    tck = 1'b0;
    last_fall_ns = $realtime;
    if (state == TAP_UPDATE_IR) update_ir_fall_ns = $realtime;
    if (state == TAP_UPDATE_DR) update_dr_fall_ns = $realtime;
  endtask

  task automatic reset_tms(input int unsigned ticks = 5);
    repeat (ticks) tick(1'b1, 1'b0);
    if (ticks >= 5) begin
      state       = TAP_TEST_LOGIC_RESET;
      state_known = 1'b1;
    end
  endtask

  // TRST* with TCK stopped low and TMS high, as the block's integration note asks. Called in the
  // time step of a falling edge, it waits a quarter period first: TCK is then stopped, and a
  // TRST* at a falling edge that moves a pad cell would be two events at once (specification,
  // Persistence and pin control).
  task automatic trst_assert();
    if ($realtime == last_fall_ns) #(tck_period / 4.0);
    tms    = 1'b1;
    trst_n = 1'b0;
    state  = TAP_TEST_LOGIC_RESET;
    state_known = 1'b1;
  endtask

  task automatic trst_release();
    tms    = 1'b1;
    trst_n = 1'b1;
  endtask

  task automatic trst_pulse(input realtime low_ns = 0.0);
    trst_assert();
    #((low_ns > 0.0) ? low_ns : tck_period);
    trst_release();
    #(tck_period / 2.0);
  endtask

  task automatic goto_state(input tap_state_e target);
    logic path_tms[$];
    if (!state_known) reset_tms();
    shortest_path(state, target, path_tms);
    foreach (path_tms[index]) tick(path_tms[index], 1'b0);
    if (state != target) bfm_fail($sformatf("goto_state ended in %s", state.name()));
  endtask

  task automatic run_idle(input int unsigned ticks);
    goto_state(TAP_RUN_TEST_IDLE);
    repeat (ticks) tick(1'b0, 1'b0);
  endtask

  task automatic shift_bits(input logic [MAX_SCAN-1:0] value, input int unsigned len,
                            output logic [MAX_SCAN-1:0] captured, input bit exit_last = 1'b1);
    captured = '0;
    if (len > MAX_SCAN) bfm_fail($sformatf("scan of %0d bits exceeds %0d", len, MAX_SCAN));
    if (state != TAP_SHIFT_IR && state != TAP_SHIFT_DR)
      bfm_fail($sformatf("shift_bits called in %s", state.name()));
    for (int unsigned bit_index = 0; bit_index < len; bit_index++) begin
      tick(exit_last && (bit_index == len - 1), value[bit_index]);
      captured[bit_index] = last_tdo;
    end
  endtask

  task automatic shift_ir(input logic [MAX_SCAN-1:0] value, input int unsigned len,
                          output logic [MAX_SCAN-1:0] captured,
                          input tap_state_e end_state = TAP_RUN_TEST_IDLE);
    goto_state(TAP_SHIFT_IR);
    shift_bits(value, len, captured, 1'b1);
    goto_state(end_state);
  endtask

  task automatic shift_dr(input logic [MAX_SCAN-1:0] value, input int unsigned len,
                          output logic [MAX_SCAN-1:0] captured,
                          input tap_state_e end_state = TAP_RUN_TEST_IDLE);
    goto_state(TAP_SHIFT_DR);
    shift_bits(value, len, captured, 1'b1);
    goto_state(end_state);
  endtask

  task automatic shift_ir_partial(input logic [MAX_SCAN-1:0] value, input int unsigned bits,
                                  output logic [MAX_SCAN-1:0] captured);
    goto_state(TAP_SHIFT_IR);
    shift_bits(value, bits, captured, 1'b0);
  endtask

  task automatic shift_dr_partial(input logic [MAX_SCAN-1:0] value, input int unsigned bits,
                                  output logic [MAX_SCAN-1:0] captured);
    goto_state(TAP_SHIFT_DR);
    shift_bits(value, bits, captured, 1'b0);
  endtask

  task automatic shift_dr_abort_trst(input logic [MAX_SCAN-1:0] value, input int unsigned bits,
                                     output logic [MAX_SCAN-1:0] captured);
    shift_dr_partial(value, bits, captured);
    trst_pulse();
  endtask

  task automatic shift_dr_abort_tlr(input logic [MAX_SCAN-1:0] value, input int unsigned bits,
                                    output logic [MAX_SCAN-1:0] captured);
    shift_dr_partial(value, bits, captured);
    reset_tms();
  endtask

endinterface

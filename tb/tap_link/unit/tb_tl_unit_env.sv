`timescale 1ns / 1ps
// Unit bench body of vc_tap_link: a behavioural TAP stands in for vestige_clamp, N_TAPS TAP
// models of different IR lengths and IDCODEs sit behind the block, the project's JTAG BFM drives
// the chip pins, and an edge-level reference of the whole chain checks every TCK edge and scan.
module tb_tl_unit_env #(
    parameter string BENCH = "tb_tl_unit",
    parameter int unsigned N_TAPS = 4,
    parameter int unsigned RANDOM_OPS = 300
);
  import vc_pkg::*;
  import vc_tl_ref_tap_pkg::*;
  import vc_tl_ref_chain_pkg::*;
  import vc_tl_scan_pkg::*;
  import vc_tl_bench_cfg_pkg::*;

  localparam int unsigned SCAN_W = TL_SCAN_W;
  localparam int unsigned LINK_LEN = TL_LINK_LEN;
  localparam int unsigned WATCHDOG_TICKS = 2_000_000;  // of the 100 ns watchdog clock

  // ---------------------------------------------------------------------------------------------
  // Stand-in for vestige_clamp: IR 5, IDCODE, an 8-bit register of its own, TAP_LINK on 10000
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned CLAMP_IR_LEN = 5;
  localparam logic [31:0] CLAMP_IDCODE = 32'h1C1A_00CB;
  localparam tl_ir_t CLAMP_OP_IDCODE = tl_ir_t'(5'b00001);
  localparam tl_ir_t CLAMP_OP_DATA = tl_ir_t'(5'b00010);
  localparam tl_ir_t CLAMP_OP_TAP_LINK = tl_ir_t'(5'b10000);
  localparam tl_ir_t CLAMP_OP_BYPASS = tl_ir_t'(5'b11111);
  localparam int unsigned CLAMP_DATA_LEN = 8;
  localparam logic [7:0] CLAMP_DATA_RESET = 8'h3C;

  if (N_TAPS < 1 || N_TAPS > TL_MAX_TAPS) begin : g_bad_n_taps
    $error("tb_tl_unit_env: N_TAPS must be 1..%0d", TL_MAX_TAPS);
  end

  // ---------------------------------------------------------------------------------------------
  // Block, stand-in and TAP models
  // ---------------------------------------------------------------------------------------------
  vc_jtag_bfm bfm ();

  logic                por_n;
  logic                clamp_rst_n;
  logic                vc_tdo;
  logic                vc_tdo_oe;
  logic                ext_select;
  logic                ext_tdi;
  logic                ext_capture_dr;
  logic                ext_shift_dr;
  logic                ext_update_dr;
  logic                ext_run_test_idle;
  logic                ext_test_logic_reset;
  logic                ext_tdo;
  logic [  N_TAPS-1:0] tap_tms;
  logic [  N_TAPS-1:0] tap_tdi;
  logic [  N_TAPS-1:0] tap_trst_n;
  logic [  N_TAPS-1:0] tap_tdo;
  logic [  N_TAPS-1:0] tap_tdo_oe;
  logic [  N_TAPS-1:0] tap_enable;
  logic [4*N_TAPS-1:0] tap_states;

  // vestige_clamp's TAP is reset by TRST* AND POR, as the block's own flops are.
  assign clamp_rst_n = bfm.trst_n & por_n;

  vc_tl_tap_model #(
      .IR_LEN    (CLAMP_IR_LEN),
      .IDCODE    (CLAMP_IDCODE),
      .IR_CAPTURE(32'b00001),
      .OP_IDCODE (32'(CLAMP_OP_IDCODE)),
      .OP_DATA   (32'(CLAMP_OP_DATA)),
      .DATA_LEN  (CLAMP_DATA_LEN),
      .DATA_RESET(64'(CLAMP_DATA_RESET)),
      .HAS_EXT   (1'b1),
      .OP_EXT    (32'(CLAMP_OP_TAP_LINK))
  ) u_clamp (
      .tck                 (bfm.tck),
      .tms                 (bfm.tms),
      .tdi                 (bfm.tdi),
      .trst_n              (clamp_rst_n),
      .tdo                 (vc_tdo),
      .tdo_oe              (vc_tdo_oe),
      .ext_select          (ext_select),
      .ext_tdi             (ext_tdi),
      .ext_capture_dr      (ext_capture_dr),
      .ext_shift_dr        (ext_shift_dr),
      .ext_update_dr       (ext_update_dr),
      .ext_run_test_idle   (ext_run_test_idle),
      .ext_test_logic_reset(ext_test_logic_reset),
      .ext_tdo             (ext_tdo)
  );

  vc_tap_link #(
      .N_TAPS(N_TAPS)
  ) u_dut (
      .tck                 (bfm.tck),
      .tms                 (bfm.tms),
      .tdi                 (bfm.tdi),
      .trst_n              (bfm.trst_n),
      .tdo                 (bfm.tdo),
      .tdo_oe              (bfm.tdo_oe),
      .por_n               (por_n),
      .vc_tdo              (vc_tdo),
      .vc_tdo_oe           (vc_tdo_oe),
      .ext_select          (ext_select),
      .ext_tdi             (ext_tdi),
      .ext_capture_dr      (ext_capture_dr),
      .ext_shift_dr        (ext_shift_dr),
      .ext_update_dr       (ext_update_dr),
      .ext_run_test_idle   (ext_run_test_idle),
      .ext_test_logic_reset(ext_test_logic_reset),
      .ext_tdo             (ext_tdo),
      .tap_tms             (tap_tms),
      .tap_tdi             (tap_tdi),
      .tap_trst_n          (tap_trst_n),
      .tap_tdo             (tap_tdo),
      .tap_tdo_oe          (tap_tdo_oe),
      .tap_enable          (tap_enable)
  );

  for (genvar index = 0; index < N_TAPS; index++) begin : g_tap
    logic unused_select;
    vc_tl_tap_model #(
        .IR_LEN    (TAP_IR_LEN[index]),
        .HAS_IDCODE(TAP_HAS_IDCODE[index]),
        .IDCODE    (TAP_IDCODE[index]),
        .IR_CAPTURE(TAP_IR_CAPTURE[index]),
        .OP_IDCODE (TAP_OP_IDCODE[index]),
        .OP_DATA   (TAP_OP_DATA[index]),
        .DATA_LEN  (TAP_DATA_LEN[index]),
        .DATA_RESET(TAP_DATA_RESET[index])
    ) u_tap (
        .tck                 (bfm.tck),
        .tms                 (tap_tms[index]),
        .tdi                 (tap_tdi[index]),
        .trst_n              (tap_trst_n[index]),
        .tdo                 (tap_tdo[index]),
        .tdo_oe              (tap_tdo_oe[index]),
        .ext_select          (unused_select),
        .ext_tdi             (),
        .ext_capture_dr      (),
        .ext_shift_dr        (),
        .ext_update_dr       (),
        .ext_run_test_idle   (),
        .ext_test_logic_reset(),
        .ext_tdo             (1'b0)
    );
    assign tap_states[4*index+:4] = u_tap.state;
  end

  vc_tl_tap_state_checker #(
      .N_TAPS(N_TAPS)
  ) u_tap_state_checker (
      .tck          (bfm.tck),
      .tck_rst_n    (clamp_rst_n),
      .tracker_state(u_dut.u_tracker.state),
      .linked       (u_dut.u_ctrl.linked),
      .tap_states   (tap_states)
  );

  // ---------------------------------------------------------------------------------------------
  // Bookkeeping, watchdog
  // ---------------------------------------------------------------------------------------------
  string           test_name = "none";
  longint unsigned edge_checks = 0;

  function automatic void fail(input string reason);
    $display("FAIL %s.%s: %s at %0t", BENCH, test_name, reason, $time);
    $fatal(1);
  endfunction

  function automatic void check(input bit condition, input string reason);
    if (condition !== 1'b1) fail(reason);
  endfunction

  // A free-running watchdog clock: it also catches a test that stops clocking TCK.
  longint unsigned watchdog_ticks = 0;
  initial begin
    forever begin
      #100;
      watchdog_ticks++;
      if (watchdog_ticks > longint'(WATCHDOG_TICKS))
        fail($sformatf("watchdog: %0d cycles of the 10 MHz watchdog clock", WATCHDOG_TICKS));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Reference of the whole chain, stepped at every TCK edge
  // ---------------------------------------------------------------------------------------------
  vc_tl_ref_chain ref_chain;
  vc_tl_scanner sc;
  bit ref_valid = 1'b0;

  function automatic tl_tap_cfg_t clamp_cfg();
    tl_tap_cfg_t cfg;
    cfg.ir_len = CLAMP_IR_LEN;
    cfg.has_idcode = 1'b1;
    cfg.idcode = CLAMP_IDCODE;
    cfg.ir_capture = tl_ir_t'(1);
    cfg.op_idcode = CLAMP_OP_IDCODE;
    cfg.has_data = 1'b1;
    cfg.op_data = CLAMP_OP_DATA;
    cfg.data_len = CLAMP_DATA_LEN;
    cfg.data_reset = tl_data_t'(CLAMP_DATA_RESET);
    cfg.has_ext = 1'b1;
    cfg.op_ext = CLAMP_OP_TAP_LINK;
    return cfg;
  endfunction

  initial begin
    ref_chain = new(clamp_cfg(), N_TAPS);
    for (int index = 0; index < int'(N_TAPS); index++) ref_chain.add_tap(bench_tap_cfg(index));
  end

  always @(negedge clamp_rst_n) begin
    ref_chain.async_reset();
    ref_valid = 1'b1;
  end

  // +TL_CHECKERS_ONLY turns the edge comparisons off (the scans are still checked), so that a
  // planted fault shows what the bound checkers alone report; no test list uses it.
  bit edge_compare_on;
  initial edge_compare_on = !$test$plusargs("TL_CHECKERS_ONLY");

  // Outputs loaded at a falling edge (and the combinational chain) are compared at the next
  // rising edge, states loaded at a rising edge at the next falling edge.
  function automatic void compare_rise();
    edge_checks++;
    if (!edge_compare_on) return;
    if (bfm.tdo !== ref_chain.chip_tdo() || bfm.tdo_oe !== ref_chain.chip_tdo_oe())
      fail($sformatf(
           "chip tdo/tdo_oe %b%b, reference %b%b (tracker %s)",
           bfm.tdo,
           bfm.tdo_oe,
           ref_chain.chip_tdo(),
           ref_chain.chip_tdo_oe(),
           ref_chain.tracker.name()
           ));
    for (int index = 0; index < int'(N_TAPS); index++) begin
      if (tap_tms[index] !== ref_chain.tap_tms(index, bfm.tms))
        fail($sformatf(
             "tap_tms[%0d] = %b, reference %b",
             index,
             tap_tms[index],
             ref_chain.tap_tms(
                 index, bfm.tms
             )
             ));
    end
  endfunction

  function automatic void compare_tap(input int index, input tap_state_e state, input tl_ir_t ir,
                                      input tl_data_t data_update);
    vc_tl_ref_tap tap;
    tap = ref_chain.taps[index];
    if (!edge_compare_on) return;
    if (state !== tap.state || ir !== tap.ir || data_update !== tap.data_update)
      fail($sformatf(
           "TAP %0d state %s IR %h data %h, reference %s %h %h",
           index,
           state.name(),
           ir,
           data_update,
           tap.state.name(),
           tap.ir,
           tap.data_update
           ));
  endfunction

  function automatic void compare_fall();
    edge_checks++;
    if (!edge_compare_on) return;
    if (u_clamp.state !== ref_chain.clamp.state)
      fail($sformatf(
           "stand-in state %s, reference %s", u_clamp.state.name(), ref_chain.clamp.state.name()));
  endfunction

  for (genvar index = 0; index < N_TAPS; index++) begin : g_compare
    always @(negedge bfm.tck) begin
      if (ref_valid && clamp_rst_n === 1'b1)
        compare_tap(index, g_tap[index].u_tap.state, tl_ir_t'(g_tap[index].u_tap.ir),
                    tl_data_t'(g_tap[index].u_tap.data_update));
    end
  end

  // +TL_TRACE prints every edge's chain state, for debugging a failure.
  bit trace_on;
  initial trace_on = $test$plusargs("TL_TRACE");

  always @(posedge bfm.tck) begin
    if (ref_valid && clamp_rst_n === 1'b1) begin
      if (trace_on)
        $display(
            "%0t rise: tracker %s linked %b enabled %b request %b tap_enable %b dut enabled %b",
            $time,
            ref_chain.tracker.name(),
            ref_chain.linked,
            ref_chain.enabled,
            ref_chain.request,
            tap_enable,
            u_dut.u_ctrl.enabled
        );
      compare_rise();
      ref_chain.rise(bfm.tms, bfm.tdi);
    end
  end

  // The per-TAP comparisons above are separate processes: the step waits for them to finish.
  always @(negedge bfm.tck) begin
    if (ref_valid && clamp_rst_n === 1'b1) begin
      compare_fall();
      #0;
      ref_chain.fall();
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------------------------
  function automatic tl_taps_t present_mask();
    return ref_chain.present_mask();
  endfunction

  // Enables change between TCK edges (the BFM's ticks return at a falling edge).
  task automatic set_enable(input tl_taps_t value);
    #2;
    tap_enable = value[N_TAPS-1:0];
    ref_chain.tap_enable = value & present_mask();
  endtask

  task automatic por_pulse();
    #3;
    por_n = 1'b0;
    bfm.state = TAP_TEST_LOGIC_RESET;
    bfm.state_known = 1'b1;
    #50;
    por_n = 1'b1;
    #20;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Directed tests
  // ---------------------------------------------------------------------------------------------
  task automatic reset_all();
    set_enable('1);
    por_pulse();
    bfm.trst_pulse();
    bfm.reset_tms();
  endtask

  // After reset the chip is the stand-in alone; LINK is 0, ENABLED shows the enables.
  task automatic test_reset_alone();
    tl_taps_t enables;
    sc.expect_idcodes('0, "after POR and TRST*");
    sc.expect_link('0, '1, "after reset");
    enables = tl_taps_t'($urandom) | 1;
    set_enable(enables);
    bfm.run_idle(3);
    sc.expect_link('0, enables, "enables changed");
    sc.settle();
    check(ref_chain.ir_length() == CLAMP_IR_LEN, "reference chain is not the stand-in alone");
  endtask

  // Each TAP alone: link, read its IDCODE and IR capture, unlink, relink.
  task automatic test_link_each();
    for (int index = 0; index < int'(N_TAPS); index++) begin
      tl_taps_t mask;
      mask = tl_taps_t'(1) << index;
      sc.write_link(mask, $sformatf("link TAP %0d", index));
      sc.expect_link(mask, '1, $sformatf("TAP %0d linked", index));
      sc.idcode_everywhere(mask, $sformatf("TAP %0d linked", index));
      sc.write_link('0, $sformatf("unlink TAP %0d", index));
      sc.expect_link('0, '1, $sformatf("TAP %0d unlinked", index));
      sc.write_link(mask, $sformatf("relink TAP %0d", index));
      sc.expect_link(mask, '1, $sformatf("TAP %0d relinked", index));
      sc.write_link('0, $sformatf("unlink TAP %0d again", index));
    end
    // Every TAP was linked only in Run-Test/Idle after reset: each still has IDCODE current.
    sc.write_link(present_mask(), "all TAPs");
    sc.load_clamp(CLAMP_OP_IDCODE, "stand-in IDCODE", TAP_PAUSE_IR);
    sc.expect_link(present_mask(), '1, "all TAPs linked");
  endtask

  // Every subset of TAPs (all 2^N for N <= 4, random subsets above), IDCODEs and IR lengths.
  task automatic test_link_several();
    int unsigned subsets;
    subsets = (N_TAPS <= 4) ? (1 << N_TAPS) : 40;
    for (int unsigned round = 0; round < subsets; round++) begin
      tl_taps_t mask;
      tl_ir_t   ops  [TL_MAX_TAPS];
      mask = (N_TAPS <= 4) ? tl_taps_t'(round) : tl_taps_t'($urandom);
      sc.write_link(mask, $sformatf("subset %b", mask & present_mask()));
      sc.expect_link(mask, '1, $sformatf("subset %b", mask & present_mask()));
      for (int index = 0; index < int'(N_TAPS); index++) ops[index] = TAP_OP_IDCODE[index];
      sc.scan_ir(CLAMP_OP_IDCODE, ops, "IDCODE everywhere");
      sc.expect_idcodes(mask, $sformatf("subset %b", mask & present_mask()));
    end
  endtask

  // A parked TAP keeps its instruction and data; relinked, it reads them back.
  task automatic test_relink_keeps_state();
    tl_ir_t ops[TL_MAX_TAPS];
    tl_data_t data[TL_MAX_TAPS];
    tl_data_t written[TL_MAX_TAPS];
    tl_scan_t captured;
    sc.write_link(present_mask(), "all TAPs");
    for (int index = 0; index < int'(N_TAPS); index++) begin
      ops[index] = TAP_OP_DATA[index];
      written[index] = {$urandom, $urandom};
      data[index] = written[index];
    end
    sc.scan_ir(CLAMP_OP_BYPASS, ops, "DATA everywhere");
    sc.scan_dr('0, data, "write data", captured);
    // Park the even TAPs, rewrite the odd ones, relink and read every TAP's data. The IR scans
    // reload DATA into the linked TAPs, so that only parking can explain a kept value.
    sc.write_link(present_mask() & tl_taps_t'(8'hAA), "odd TAPs only");
    foreach (data[index]) data[index] = ~written[index];
    sc.scan_ir(CLAMP_OP_BYPASS, ops, "DATA in the odd TAPs");
    sc.scan_dr('0, data, "odd TAPs rewritten", captured);
    for (int index = 1; index < int'(N_TAPS); index += 2) written[index] = data[index];
    sc.write_link(present_mask(), "all TAPs again");
    sc.scan_ir(CLAMP_OP_BYPASS, ops, "DATA in every TAP");
    foreach (data[index]) data[index] = '0;
    sc.scan_dr('0, data, "every TAP's data", captured);
    // Explicit, from what was written: the stand-in's BYPASS bit at the far end, each TAP's data.
    begin
      tl_scan_t want;
      int unsigned position;
      want = '0;
      position = 0;
      for (int index = int'(N_TAPS) - 1; index >= 0; index--) begin
        for (int bit_index = 0; bit_index < int'(TAP_DATA_LEN[index]); bit_index++)
        want[position+bit_index] = written[index][bit_index];
        position += TAP_DATA_LEN[index];
      end
      sc.check_scan("data kept across parking", captured, want, position + 1);
    end
  endtask

  // Disabled and absent TAPs, an enable dropping while linked, and rising again.
  task automatic test_disabled();
    tl_taps_t enables;
    int unsigned victim;
    victim  = N_TAPS - 1;
    enables = present_mask() & ~(tl_taps_t'(1) << victim);
    set_enable(enables);
    sc.write_link('1, "all ones, one TAP disabled");
    sc.expect_link(enables, enables, "absent and disabled TAPs are not linked");
    sc.settle();
    check(ref_chain.request == present_mask(), "request does not keep the disabled TAP's bit");
    // Enabled again: its request bit is still set, so the next Run-Test/Idle links it.
    set_enable(present_mask());
    bfm.run_idle(3);
    sc.expect_link(present_mask(), present_mask(), "enable rose, request still set");
    // Enable drops while linked: still in the chain until a falling edge in Run-Test/Idle.
    set_enable(enables);
    sc.load_clamp(CLAMP_OP_IDCODE, "scan right after the drop", TAP_UPDATE_IR);
    sc.load_clamp(CLAMP_OP_BYPASS, "no Run-Test/Idle yet", TAP_UPDATE_IR);
    sc.settle();
    check(ref_chain.linked[victim] == 1'b1, "the disabled TAP left outside Run-Test/Idle");
    check(ref_chain.ir_length() > CLAMP_IR_LEN, "chain lost its TAPs");
    bfm.run_idle(1);
    sc.expect_link(enables, enables, "left at the Run-Test/Idle");
  endtask

  // Selection while scans run: a request written with no Run-Test/Idle after it changes nothing
  // until one comes; Capture-DR straight from Update-DR reads the old chain.
  task automatic test_select_during_scans();
    tl_taps_t first;
    tl_taps_t second;
    tl_data_t data[TL_MAX_TAPS];
    tl_scan_t captured;
    foreach (data[index]) data[index] = '0;
    first  = present_mask() & tl_taps_t'(8'h5A | 8'h01);
    second = present_mask() & ~first;
    sc.write_link(first, "first chain");
    sc.load_clamp(CLAMP_OP_TAP_LINK, "TAP_LINK", TAP_UPDATE_IR);
    sc.scan_dr({8'h00, second}, data, "request the second chain", captured, TAP_UPDATE_DR);
    sc.scan_dr({8'h00, second}, data, "old chain still", captured, TAP_PAUSE_DR);
    sc.settle();
    check(ref_chain.linked == first, "chain changed without Run-Test/Idle");
    captured = captured >> $countones(first);  // the linked TAPs' BYPASS bits
    check(captured[7:0] == first, $sformatf(
          "LINK reads %b before Run-Test/Idle, expected %b", captured[7:0], first));
    sc.scan_dr({8'h00, second}, data, "from Pause-DR", captured, TAP_UPDATE_DR);
    sc.load_clamp(CLAMP_OP_BYPASS, "IR scan, still the old chain", TAP_UPDATE_IR);
    sc.settle();
    check(ref_chain.linked == first, "chain changed at an IR scan");
    bfm.run_idle(0);
    sc.settle();
    check(ref_chain.linked == second, "chain did not change at Run-Test/Idle");
    sc.expect_link(second, '1, "second chain after Run-Test/Idle");
  endtask

  // Test-Logic-Reset from every state with TAPs linked: the stand-in alone after it; linked TAPs
  // were reset with the chain, parked ones kept their instruction.
  task automatic test_tlr_every_state();
    for (int target_index = 0; target_index < 16; target_index++) begin
      tap_state_e target;
      tl_ir_t ops[TL_MAX_TAPS];
      tl_taps_t linked_before;
      target = tap_state_e'(target_index);
      bfm.trst_pulse();
      bfm.reset_tms();
      // The odd TAPs get DATA current and are parked; the even ones are linked.
      sc.write_link(present_mask(), $sformatf("before TLR in %s", target.name()));
      for (int index = 0; index < int'(N_TAPS); index++) ops[index] = TAP_OP_DATA[index];
      sc.scan_ir(CLAMP_OP_TAP_LINK, ops, "DATA everywhere");
      linked_before = present_mask() & tl_taps_t'(8'h55);
      sc.write_link_dr(linked_before, "even TAPs");
      sc.load_clamp(($urandom_range(0, 1) == 1) ? CLAMP_OP_TAP_LINK : CLAMP_OP_IDCODE,
                    "stand-in instruction");
      bfm.goto_state(target);
      bfm.reset_tms();
      sc.expect_idcodes('0, $sformatf("Test-Logic-Reset from %s", target.name()));
      sc.expect_link('0, '1, $sformatf("Test-Logic-Reset from %s", target.name()));
      sc.write_link(present_mask(), "all TAPs after Test-Logic-Reset");
      sc.settle();
      for (int index = 0; index < int'(N_TAPS); index++) begin
        tl_ir_t want_ir;
        want_ir = linked_before[index] ? ref_chain.taps[index].reset_opcode() :
            tl_ir_t'(TAP_OP_DATA[index]);
        check(ref_chain.taps[index].ir == want_ir, $sformatf(
              "TAP %0d: IR %h after Test-Logic-Reset from %s, expected %h",
              index,
              ref_chain.taps[index].ir,
              target.name(),
              want_ir
              ));
      end
    end
  endtask

  // TRST* in every state with TAPs linked, and mid-scan; then POR likewise.
  task automatic test_trst_every_state();
    for (int target_index = 0; target_index < 32; target_index++) begin
      tap_state_e target;
      tl_scan_t   captured;
      tl_taps_t   mask;
      target = tap_state_e'(target_index % 16);
      mask   = present_mask() & tl_taps_t'($urandom | 1);
      sc.write_link(mask, "before the reset");
      sc.load_clamp(CLAMP_OP_TAP_LINK, "TAP_LINK");
      bfm.goto_state(target);
      // TCK stopped low, TMS high; every internal TAP is in reset at once.
      #3;
      if (target_index < 16) bfm.trst_assert();
      else por_n = 1'b0;
      bfm.state = TAP_TEST_LOGIC_RESET;
      bfm.state_known = 1'b1;
      #5;
      check(tap_trst_n == '0, "tap_trst_n not asserted with TRST*/POR");
      for (int index = 0; index < int'(N_TAPS); index++)
      check(tap_states[4*index+:4] == 4'(TAP_TEST_LOGIC_RESET), $sformatf(
            "TAP %0d not in Test-Logic-Reset during TRST*/POR", index));
      check(bfm.tdo_oe == vc_tdo_oe && bfm.tdo == vc_tdo,
            "chip TDO not from the stand-in during TRST*/POR");
      #40;
      bfm.trst_release();
      por_n = 1'b1;
      #20;
      check(tap_trst_n == '1, "tap_trst_n not released");
      bfm.reset_tms();
      sc.expect_idcodes('0, $sformatf("%s in %s", target_index < 16 ? "TRST*" : "POR", target.name()
                        ));
      sc.expect_link('0, '1, "after the reset");
      // TCK running while TRST* is held (TMS high): everything stays in reset.
      if (target_index == 5) begin
        #3;
        bfm.trst_assert();
        repeat (4) bfm.tick(1'b1, 1'b0);
        check(tap_trst_n == '0 && tap_tms == '1, "TAPs not held in reset with TCK running");
        bfm.trst_release();
        #20;
        bfm.reset_tms();
      end
      // Mid-scan: TRST* with a link register write half shifted.
      sc.write_link(mask, "again");
      sc.load_clamp(CLAMP_OP_TAP_LINK, "TAP_LINK");
      bfm.shift_dr_abort_trst(tl_scan_t'(16'h00FF), 1 + ($urandom % 12), captured);
      bfm.reset_tms();
      sc.expect_idcodes('0, "TRST* mid-scan");
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Random link changes interleaved with scans, resets and enable changes
  // ---------------------------------------------------------------------------------------------
  function automatic tap_state_e random_end_state(input bit ir_scan);
    case ($urandom_range(
        0, 5
    ))
      0: return ir_scan ? TAP_PAUSE_IR : TAP_PAUSE_DR;
      1: return ir_scan ? TAP_UPDATE_IR : TAP_UPDATE_DR;
      default: return TAP_RUN_TEST_IDLE;
    endcase
  endfunction

  function automatic tl_ir_t random_tap_op(input int index);
    case ($urandom_range(
        0, 4
    ))
      0: return tl_ir_t'(TAP_OP_IDCODE[index]);
      1: return tl_ir_t'(TAP_OP_DATA[index]);
      2: return '1;
      default: return tl_ir_t'($urandom);
    endcase
  endfunction

  function automatic tl_ir_t random_clamp_op();
    case ($urandom_range(
        0, 5
    ))
      0: return CLAMP_OP_IDCODE;
      1: return CLAMP_OP_DATA;
      2: return CLAMP_OP_BYPASS;
      3, 4: return CLAMP_OP_TAP_LINK;
      default: return tl_ir_t'($urandom);
    endcase
  endfunction

  task automatic test_random(input int unsigned ops_count);
    longint unsigned changes;
    changes = 0;
    for (int unsigned op_index = 0; op_index < ops_count; op_index++) begin
      tl_ir_t ops[TL_MAX_TAPS];
      tl_data_t data[TL_MAX_TAPS];
      tl_scan_t captured;
      tl_taps_t linked_before;
      linked_before = ref_chain.linked;
      for (int index = 0; index < int'(TL_MAX_TAPS); index++) begin
        ops[index]  = (index < int'(N_TAPS)) ? random_tap_op(index) : '1;
        data[index] = {$urandom, $urandom};
      end
      case ($urandom_range(
          0, 19
      ))
        0, 1, 2, 3: sc.write_link(tl_taps_t'($urandom), "random request", random_end_state(1'b0));
        4, 5, 6, 7: sc.scan_ir(random_clamp_op(), ops, "random IR", random_end_state(1'b1));
        8, 9, 10, 11, 12:
        sc.scan_dr(16'($urandom), data, "random DR", captured, random_end_state(1'b0));
        13: bfm.run_idle($urandom_range(0, 3));
        14: bfm.reset_tms();
        15: set_enable(tl_taps_t'($urandom) | tl_taps_t'($urandom));
        16: begin
          bfm.shift_dr_partial(tl_scan_t'({$urandom, $urandom}), $urandom_range(1, 40), captured);
          bfm.goto_state(random_end_state(1'b0));
        end
        17:
        bfm.shift_dr_abort_tlr(tl_scan_t'({$urandom, $urandom}), $urandom_range(1, 20), captured);
        18: begin
          if ($urandom_range(0, 3) == 0) begin
            if ($urandom_range(0, 1) == 0) bfm.trst_pulse();
            else por_pulse();
          end else begin
            bfm.goto_state(tap_state_e'($urandom_range(0, 15)));
          end
        end
        default: begin
          // Read the link register; the scan is checked against the reference.
          sc.load_clamp(CLAMP_OP_TAP_LINK, "TAP_LINK for a readback", random_end_state(1'b1));
          sc.scan_dr({8'h00, ref_chain.request}, data, "random readback", captured,
                     random_end_state(1'b0));
        end
      endcase
      if (ref_chain.linked !== linked_before) changes++;
    end
    $display("COVER random_chain_changes %0d", changes);
    check(changes >= longint'(ops_count) / 20, $sformatf(
          "only %0d chain changes in %0d operations", changes, ops_count));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------------------------
  longint unsigned tck_at_start;
  initial begin
    por_n = 1'b1;
    tap_enable = '1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    bfm.fail_tag = {BENCH, ".", test_name};
    sc = new(bfm, ref_chain, {BENCH, ".", test_name}, CLAMP_OP_TAP_LINK, CLAMP_OP_IDCODE);
    #1;
    reset_all();
    tck_at_start = bfm.tck_count;
    case (test_name)
      "reset_alone":         test_reset_alone();
      "link_each":           test_link_each();
      "link_several":        test_link_several();
      "relink_keeps_state":  test_relink_keeps_state();
      "disabled":            test_disabled();
      "select_during_scans": test_select_during_scans();
      "tlr_every_state":     test_tlr_every_state();
      "trst_every_state":    test_trst_every_state();
      "random":              test_random(RANDOM_OPS);
      "random_long":         test_random(10 * RANDOM_OPS);
      default:               fail("no such test");
    endcase
    bfm.run_idle(2);
    check(sc.scans_checked > 0, "no scan was checked");
    // The checkers print each violation and go on; the test passes only with none.
    check(u_dut.u_tap_link_checker.violations == 0, "vc_tap_link_checker reported violations");
    check(u_tap_state_checker.violations == 0, "vc_tl_tap_state_checker reported violations");
    check(edge_checks > bfm.tck_count - tck_at_start, $sformatf(
          "only %0d edge comparisons over %0d TCK", edge_checks, bfm.tck_count - tck_at_start));
    $display("COVER scans_checked %0d", sc.scans_checked);
    $display("PASS %s.%s", BENCH, test_name);
    $finish;
  end

endmodule

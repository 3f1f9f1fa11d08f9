`timescale 1ns / 1ps
// Integration bench: the real vestige_clamp with two extension instructions (an 8-bit companion
// register on 10000, TAP_LINK on 10001), vc_tap_link on its extension port, four TAP models
// behind it, the board model on the pads, driven through the chip pins by the project's JTAG BFM
// and checked at every TCK edge against the chain reference.
module tb_tl_top;
  import vc_pkg::*;
  import vc_tl_ref_tap_pkg::*;
  import vc_tl_ref_chain_pkg::*;
  import vc_tl_scan_pkg::*;
  import vc_tl_bench_cfg_pkg::*;

  localparam string BENCH = "tb_tl_top";
  localparam int unsigned N_TAPS = 4;
  localparam int unsigned NUM_PINS = NUM_PINS_DEFAULT;
  localparam int unsigned PINS_PER_CTRL = PINS_PER_CTRL_DEFAULT;
  localparam int unsigned NUM_GROUPS = (NUM_PINS + PINS_PER_CTRL - 1) / PINS_PER_CTRL;
  localparam int unsigned NUM_FIELDS = NUM_FIELDS_DEFAULT;
  localparam int unsigned IR_LEN = IR_LEN_DEFAULT;
  localparam int unsigned EXT_COUNT = 2;
  localparam int unsigned EXT_LINK = 1;  // TAP_LINK is extension 1
  localparam logic [IR_LEN-1:0] OP_EXT0 = 5'b10000;
  localparam logic [IR_LEN-1:0] OP_TAP_LINK = 5'b10001;
  localparam int unsigned BSR_LEN = 2 * NUM_PINS + NUM_GROUPS;
  localparam int unsigned EXT0_LEN = 8;
  localparam logic [EXT0_LEN-1:0] EXT0_RESET = 8'h69;
  localparam int unsigned RANDOM_OPS = 200;
  localparam longint unsigned WATCHDOG_SYS_CYCLES = 5_000_000;
  // Board pins, as in the first block's harness.
  localparam int unsigned REG_EN_PIN = 0;
  localparam int unsigned MUTE_PIN = 1;
  localparam int unsigned CONV_RST_PIN = 2;

  // The first block's opcodes (its specification, "Instructions").
  localparam tl_ir_t OP_IDCODE = tl_ir_t'(OP_IDCODE_DEFAULT);
  localparam tl_ir_t OP_SAMPLE_PRELOAD = tl_ir_t'(OP_SAMPLE_PRELOAD_DEFAULT);
  localparam tl_ir_t OP_CLAMP_HOLD = tl_ir_t'(OP_CLAMP_HOLD_DEFAULT);
  localparam tl_ir_t OP_CLAMP_RELEASE = tl_ir_t'(OP_CLAMP_RELEASE_DEFAULT);
  localparam tl_ir_t OP_BYPASS = tl_ir_t'(5'b11111);

  // ---------------------------------------------------------------------------------------------
  // vestige_clamp, vc_tap_link, TAP models, board
  // ---------------------------------------------------------------------------------------------
  vc_jtag_bfm bfm ();

  logic                          por_n;
  logic                          sys_clk;
  logic                          clamp_rst_n;
  logic [          NUM_PINS-1:0] pad_in;
  logic [          NUM_PINS-1:0] pad_out;
  logic [          NUM_PINS-1:0] pad_oe;
  logic [          NUM_PINS-1:0] core_out;
  logic [        NUM_GROUPS-1:0] core_oe;
  logic [          NUM_PINS-1:0] core_in;
  logic                          ic_reset_n;
  logic                          sys_persist;
  logic                          sys_test_mode;
  logic [NUM_FIELDS*FIELD_W-1:0] sys_fields;
  logic [         EXT_COUNT-1:0] ext_select;
  logic [         EXT_COUNT-1:0] ext_tdo;
  logic                          ext_tdi;
  logic                          ext_capture_dr;
  logic                          ext_shift_dr;
  logic                          ext_update_dr;
  logic                          ext_run_test_idle;
  logic                          ext_test_logic_reset;
  logic                          vc_tdo;
  logic                          vc_tdo_oe;
  logic                          link_ext_tdo;
  logic [            N_TAPS-1:0] tap_tms;
  logic [            N_TAPS-1:0] tap_tdi;
  logic [            N_TAPS-1:0] tap_trst_n;
  logic [            N_TAPS-1:0] tap_tdo;
  logic [            N_TAPS-1:0] tap_tdo_oe;
  logic [            N_TAPS-1:0] tap_enable;
  logic [          4*N_TAPS-1:0] tap_states;

  assign clamp_rst_n = bfm.trst_n & por_n;

  vestige_clamp #(
      .EXT_COUNT    (EXT_COUNT),
      .EXT_OPCODES  ({OP_TAP_LINK, OP_EXT0}),
      .EXT_PIN_CLASS({PIN_SYSTEM, PIN_SYSTEM})
  ) u_clamp (
      .tck                 (bfm.tck),
      .tms                 (bfm.tms),
      .tdi                 (bfm.tdi),
      .trst_n              (bfm.trst_n),
      .tdo                 (vc_tdo),
      .tdo_oe              (vc_tdo_oe),
      .por_n               (por_n),
      .sys_clk             (sys_clk),
      .pad_in              (pad_in),
      .pad_out             (pad_out),
      .pad_oe              (pad_oe),
      .core_out            (core_out),
      .core_oe             (core_oe),
      .core_in             (core_in),
      .ic_reset_n          (ic_reset_n),
      .sys_persist         (sys_persist),
      .sys_test_mode       (sys_test_mode),
      .sys_fields          (sys_fields),
      .ext_select          (ext_select),
      .ext_tdo             (ext_tdo),
      .ext_tdi             (ext_tdi),
      .ext_capture_dr      (ext_capture_dr),
      .ext_shift_dr        (ext_shift_dr),
      .ext_update_dr       (ext_update_dr),
      .ext_run_test_idle   (ext_run_test_idle),
      .ext_test_logic_reset(ext_test_logic_reset)
  );

  vc_tap_link #(
      .N_TAPS(N_TAPS)
  ) u_link (
      .tck                 (bfm.tck),
      .tms                 (bfm.tms),
      .tdi                 (bfm.tdi),
      .trst_n              (bfm.trst_n),
      .tdo                 (bfm.tdo),
      .tdo_oe              (bfm.tdo_oe),
      .por_n               (por_n),
      .vc_tdo              (vc_tdo),
      .vc_tdo_oe           (vc_tdo_oe),
      .ext_select          (ext_select[EXT_LINK]),
      .ext_tdi             (ext_tdi),
      .ext_capture_dr      (ext_capture_dr),
      .ext_shift_dr        (ext_shift_dr),
      .ext_update_dr       (ext_update_dr),
      .ext_run_test_idle   (ext_run_test_idle),
      .ext_test_logic_reset(ext_test_logic_reset),
      .ext_tdo             (link_ext_tdo),
      .tap_tms             (tap_tms),
      .tap_tdi             (tap_tdi),
      .tap_trst_n          (tap_trst_n),
      .tap_tdo             (tap_tdo),
      .tap_tdo_oe          (tap_tdo_oe),
      .tap_enable          (tap_enable)
  );

  // Companion register on extension 0, in the same capture/update form as the TAP models' data
  // register: Capture-DR loads the update stage, Test-Logic-Reset and TRST*/POR reset it.
  logic [EXT0_LEN-1:0] ext0_shift;
  logic [EXT0_LEN-1:0] ext0_update;
  always_ff @(posedge bfm.tck) begin
    if (ext_select[0] && ext_capture_dr) ext0_shift <= ext0_update;
    else if (ext_select[0] && ext_shift_dr) ext0_shift <= {ext_tdi, ext0_shift[EXT0_LEN-1:1]};
  end
  always_ff @(negedge bfm.tck or negedge clamp_rst_n) begin
    if (!clamp_rst_n) ext0_update <= EXT0_RESET;
    else if (ext_test_logic_reset) ext0_update <= EXT0_RESET;
    else if (ext_select[0] && ext_update_dr) ext0_update <= ext0_shift;
  end
  assign ext_tdo = {link_ext_tdo, ext0_shift[0]};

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
      .tracker_state(u_link.u_tracker.state),
      .linked       (u_link.u_ctrl.linked),
      .tap_states   (tap_states)
  );

  vc_board_model #(
      .NUM_PINS    (NUM_PINS),
      .REG_EN_PIN  (REG_EN_PIN),
      .MUTE_PIN    (MUTE_PIN),
      .CONV_RST_PIN(CONV_RST_PIN)
  ) board (
      .pad_out(pad_out),
      .pad_oe (pad_oe)
  );

  // System logic: regulator on, amplifier unmuted, converter out of reset, every group driving;
  // each driven pad reads back its own value.
  logic [NUM_PINS-1:0] system_out;
  always_comb begin
    system_out = '0;
    system_out[REG_EN_PIN] = 1'b1;
    system_out[CONV_RST_PIN] = 1'b1;
  end
  assign core_out = system_out;
  assign core_oe  = '1;
  assign pad_in   = (pad_oe & pad_out) | (~pad_oe & 32'h0000_5A00);

  // ---------------------------------------------------------------------------------------------
  // Clocks, resets, watchdog
  // ---------------------------------------------------------------------------------------------
  string test_name = "none";

  function automatic void fail(input string reason);
    $display("FAIL %s.%s: %s at %0t", BENCH, test_name, reason, $time);
    $fatal(1);
  endfunction

  function automatic void check(input bit condition, input string reason);
    if (condition !== 1'b1) fail(reason);
  endfunction

  initial begin
    sys_clk = 1'b0;
    #(real'($urandom_range(0, 19999)) / 1000.0);
    forever #10 sys_clk = ~sys_clk;
  end

  longint unsigned sys_cycles = 0;
  always @(posedge sys_clk) begin
    sys_cycles++;
    if (sys_cycles > WATCHDOG_SYS_CYCLES)
      fail($sformatf("watchdog: %0d sys_clk cycles exceeded", WATCHDOG_SYS_CYCLES));
  end

  task automatic por_pulse();
    #3;
    por_n = 1'b0;
    bfm.state = TAP_TEST_LOGIC_RESET;
    bfm.state_known = 1'b1;
    #100;
    por_n = 1'b1;
    repeat (2) @(posedge sys_clk);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Reference of the whole chain, stepped at every TCK edge
  // ---------------------------------------------------------------------------------------------
  vc_tl_ref_chain ref_chain;
  vc_tl_scanner sc;
  bit ref_valid = 1'b0;
  // Off while a scan of a register that the chain reference does not model (the boundary
  // register) runs: the states are still stepped and compared, TDO is not.
  bit tdo_compare_on = 1'b1;
  longint unsigned edge_checks = 0;

  function automatic tl_tap_cfg_t clamp_cfg();
    tl_tap_cfg_t cfg;
    cfg.ir_len = IR_LEN;
    cfg.has_idcode = 1'b1;
    cfg.idcode = IDCODE_DEFAULT;
    cfg.ir_capture = tl_ir_t'(1);
    cfg.op_idcode = OP_IDCODE;
    cfg.has_data = 1'b1;  // the companion register on extension 0
    cfg.op_data = tl_ir_t'(OP_EXT0);
    cfg.data_len = EXT0_LEN;
    cfg.data_reset = tl_data_t'(EXT0_RESET);
    cfg.has_ext = 1'b1;
    cfg.op_ext = tl_ir_t'(OP_TAP_LINK);
    return cfg;
  endfunction

  initial begin
    ref_chain = new(clamp_cfg(), N_TAPS);
    for (int index = 0; index < int'(N_TAPS); index++) ref_chain.add_tap(bench_tap_cfg(index));
    ref_chain.track_persist(OP_CLAMP_HOLD, OP_CLAMP_RELEASE);
  end

  always @(negedge clamp_rst_n) begin
    ref_chain.async_reset();
    ref_valid = 1'b1;
  end

  // +TL_CHECKERS_ONLY turns the edge comparisons off (the scans are still checked), so that a
  // planted fault shows what the bound checkers alone report; no test list uses it.
  bit edge_compare_on;
  initial edge_compare_on = !$test$plusargs("TL_CHECKERS_ONLY");

  always @(posedge bfm.tck) begin
    if (ref_valid && clamp_rst_n === 1'b1 && !edge_compare_on) begin
      edge_checks++;
      ref_chain.rise(bfm.tms, bfm.tdi);
    end else if (ref_valid && clamp_rst_n === 1'b1) begin
      if (tdo_compare_on && (bfm.tdo_oe !== ref_chain.chip_tdo_oe() ||
                             (ref_chain.chip_tdo_oe() === 1'b1 &&
                              bfm.tdo !== ref_chain.chip_tdo())))
        fail($sformatf(
             "chip tdo/tdo_oe %b%b, reference %b%b",
             bfm.tdo,
             bfm.tdo_oe,
             ref_chain.chip_tdo(),
             ref_chain.chip_tdo_oe()
             ));
      for (int index = 0; index < int'(N_TAPS); index++)
      if (tap_tms[index] !== ref_chain.tap_tms(index, bfm.tms))
        fail($sformatf(
             "tap_tms[%0d] = %b, reference %b",
             index,
             tap_tms[index],
             ref_chain.tap_tms(
                 index, bfm.tms
             )
             ));
      edge_checks++;
      ref_chain.rise(bfm.tms, bfm.tdi);
    end
  end

  for (genvar index = 0; index < N_TAPS; index++) begin : g_compare
    always @(negedge bfm.tck) begin
      if (ref_valid && clamp_rst_n === 1'b1 && edge_compare_on) begin
        vc_tl_ref_tap tap;
        tap = ref_chain.taps[index];
        if (g_tap[index].u_tap.state !== tap.state || tl_ir_t'(g_tap[index].u_tap.ir) !== tap.ir ||
            tl_data_t'(g_tap[index].u_tap.data_update) !== tap.data_update)
          fail($sformatf(
               "TAP %0d state %s IR %h data %h, reference %s %h %h",
               index,
               g_tap[index].u_tap.state.name(),
               g_tap[index].u_tap.ir,
               g_tap[index].u_tap.data_update,
               tap.state.name(),
               tap.ir,
               tap.data_update
               ));
      end
    end
  end

  always @(negedge bfm.tck) begin
    if (ref_valid && clamp_rst_n === 1'b1 && !edge_compare_on) begin
      edge_checks++;
      #0;
      ref_chain.fall();
    end else if (ref_valid && clamp_rst_n === 1'b1) begin
      if (u_clamp.tap_bus.state !== ref_chain.clamp.state)
        fail($sformatf(
             "vestige_clamp in %s, reference %s",
             u_clamp.tap_bus.state.name(),
             ref_chain.clamp.state.name()
             ));
      if (tl_data_t'(ext0_update) !== ref_chain.clamp.data_update)
        fail($sformatf(
             "extension 0 register %h, reference %h", ext0_update, ref_chain.clamp.data_update));
      edge_checks++;
      #0;
      ref_chain.fall();
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Pins under the hold: zero changes while the window is open
  // ---------------------------------------------------------------------------------------------
  bit                             hold_watch = 1'b0;
  logic            [NUM_PINS-1:0] held_out;
  logic            [NUM_PINS-1:0] held_oe;
  longint unsigned                held_pin_changes = 0;

  always @(pad_out or pad_oe) begin
    if (hold_watch && (pad_out !== held_out || pad_oe !== held_oe)) begin
      held_pin_changes++;
      fail($sformatf(
           "pads moved under the hold: out %h oe %h, held %h %h", pad_out, pad_oe, held_out, held_oe
           ));
    end
  end

  task automatic open_hold_window();
    held_out = pad_out;
    held_oe = pad_oe;
    hold_watch = 1'b1;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------------
  task automatic set_enable(input tl_taps_t value);
    #2;
    tap_enable = value[N_TAPS-1:0];
    ref_chain.tap_enable = value & ref_chain.present_mask();
  endtask

  // TRST* a few ns after the falling edge the last tick ended on: the first block's checker
  // cannot order a TRST* that lands in the same time step as a falling edge.
  task automatic trst_pulse();
    #5;
    bfm.trst_pulse();
  endtask

  task automatic reset_all();
    set_enable('1);
    por_pulse();
    trst_pulse();
    bfm.reset_tms();
  endtask

  // Boundary register through vestige_clamp alone (nothing linked): preload the output cells
  // with the system values and every ControlR cell with drive on, so that seizing the pins moves
  // none of them. The reference does not model this register; its TDO compare is off meanwhile.
  task automatic preload_system_values();
    logic [255:0] value;
    logic [255:0] captured;
    sc.settle();
    check(ref_chain.linked_count() == 0, "preload with TAPs linked");
    sc.load_clamp(OP_SAMPLE_PRELOAD, "SAMPLE/PRELOAD");
    value = '0;
    value[NUM_PINS+:NUM_PINS] = system_out;
    value[2*NUM_PINS+:NUM_GROUPS] = '1;
    bfm.goto_state(TAP_CAPTURE_DR);
    tdo_compare_on = 1'b0;
    bfm.shift_dr(value, BSR_LEN, captured);
    sc.settle();
    tdo_compare_on = 1'b1;
    // SAMPLE captured the system side: the output cells hold core_out, the input cells the pads.
    check(captured[NUM_PINS+:NUM_PINS] == system_out, $sformatf(
          "SAMPLE output cells %h, expected core_out %h", captured[NUM_PINS+:NUM_PINS], system_out
          ));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------------
  // The chain's IDCODEs, from the parameters, after every link change.
  task automatic test_idcode_links();
    tl_taps_t sequence_masks[$];
    sc.expect_idcodes('0, "after reset");
    sequence_masks = '{8'h01, 8'h02, 8'h04, 8'h08, 8'h0A, 8'h05, 8'h0F, 8'h00, 8'h06, 8'h09, 8'h0F};
    foreach (sequence_masks[step]) begin
      tl_taps_t mask;
      mask = sequence_masks[step];
      sc.write_link(mask, $sformatf("step %0d", step));
      sc.expect_link(mask, '1, $sformatf("step %0d", step));
      sc.idcode_everywhere(mask, $sformatf("step %0d, chain %b", step, mask));
    end
    // A disabled TAP is not linked; the chain shows the others.
    set_enable(4'b1011);
    sc.write_link(4'b1111, "TAP 2 disabled");
    sc.expect_link(4'b1011, 4'b1011, "TAP 2 disabled");
    sc.idcode_everywhere(4'b1011, "TAP 2 disabled");
  endtask

  // Extension 0 and TAP_LINK are separate registers: scans of one leave the other.
  task automatic test_ext_isolation();
    tl_data_t data[TL_MAX_TAPS];
    tl_scan_t captured;
    tl_ir_t ops[TL_MAX_TAPS];
    foreach (data[index]) data[index] = '0;
    sc.write_link(4'b0101, "two TAPs");
    sc.all_ops('1, ops);
    sc.scan_ir(tl_ir_t'(OP_EXT0), ops, "extension 0");
    // All ones through extension 0 and the linked TAPs' BYPASS bits: no request changes.
    sc.scan_dr('1, data, "extension 0 register", captured);
    captured = '1;
    bfm.shift_dr(captured, 64, captured);
    sc.settle();
    sc.expect_link(4'b0101, '1, "after extension 0 scans");
    sc.scan_ir(tl_ir_t'(OP_EXT0), ops, "extension 0 again");
    sc.scan_dr('0, data, "extension 0 readback", captured);
    check(captured[2+:EXT0_LEN] == '1, $sformatf(
          "extension 0 register reads %h, expected ff", captured[2+:EXT0_LEN]));
  endtask

  // CLAMP_HOLD across link changes and Test-Logic-Reset: zero pin changes.
  task automatic test_hold_link_tlr();
    preload_system_values();
    sc.load_clamp(OP_CLAMP_HOLD, "CLAMP_HOLD");
    open_hold_window();
    sc.write_link(4'b1111, "all TAPs under the hold");
    sc.idcode_everywhere(4'b1111, "under the hold");
    sc.write_link(4'b0110, "two TAPs under the hold");
    sc.expect_link(4'b0110, '1, "two TAPs under the hold");
    bfm.reset_tms();
    sc.expect_idcodes('0, "Test-Logic-Reset under the hold");
    sc.load_clamp(OP_BYPASS, "BYPASS: IR capture shows persistence");
    check(ref_chain.persist === 1'b1, "reference persistence off under the hold");
    sc.write_link(4'b1001, "relinked after Test-Logic-Reset");
    sc.idcode_everywhere(4'b1001, "relinked under the hold");
    repeat (3) begin
      bfm.reset_tms();
      bfm.run_idle(2);
    end
    sc.expect_idcodes('0, "three more Test-Logic-Reset passes");
    // End of the hold window; then the release and a Test-Logic-Reset, watched by the first
    // block's checker and the board model.
    hold_watch = 1'b0;
    $display("COVER held_pin_changes %0d", held_pin_changes);
    sc.load_clamp(OP_CLAMP_RELEASE, "CLAMP_RELEASE");
    bfm.reset_tms();
    sc.expect_idcodes('0, "after the release");
  endtask

  // TRST* in the middle of DR and IR scans through a linked chain, with and without the hold.
  task automatic test_trst_mid_scan();
    logic [255:0] captured;
    for (int round = 0; round < 6; round++) begin
      tl_taps_t mask;
      mask = tl_taps_t'($urandom_range(1, 15));
      if (round >= 3) begin
        sc.write_link('0, "nothing linked for the preload");
        preload_system_values();
        sc.load_clamp(OP_CLAMP_HOLD, "CLAMP_HOLD");
      end
      sc.write_link(mask, $sformatf("round %0d", round));
      sc.load_clamp(OP_IDCODE, "IDCODE");
      if (round % 2 == 0) begin
        bfm.shift_dr_partial(256'h1234_5678_9ABC, $urandom_range(3, 60), captured);
      end else begin
        bfm.shift_ir_partial(256'h5A5A, $urandom_range(2, 12), captured);
      end
      trst_pulse();
      for (int index = 0; index < int'(N_TAPS); index++)
      check(tap_states[4*index+:4] == 4'(TAP_TEST_LOGIC_RESET), $sformatf(
            "TAP %0d not reset by TRST* mid-scan", index));
      check(ref_chain.persist === 1'b0, "reference persistence survived TRST*");
      bfm.reset_tms();
      sc.expect_idcodes('0, $sformatf("TRST* mid-scan, round %0d", round));
      sc.write_link(mask, "relinked after TRST*");
      sc.idcode_everywhere(mask, "relinked after TRST*");
    end
  endtask

  // Test-Logic-Reset from every state with TAPs linked.
  task automatic test_tlr_every_state();
    for (int target_index = 0; target_index < 16; target_index++) begin
      tap_state_e target;
      target = tap_state_e'(target_index);
      sc.write_link(4'b1101, $sformatf("before Test-Logic-Reset from %s", target.name()));
      sc.load_clamp(($urandom_range(0, 1) == 1) ? tl_ir_t'(OP_TAP_LINK) : OP_IDCODE,
                    "vestige_clamp instruction");
      bfm.goto_state(target);
      // Leaving Shift-IR shifts one more 0 into vestige_clamp's IR, and the way to
      // Test-Logic-Reset passes Update-IR: EXTEST is current for two TCK periods and the pins
      // move, as the first block specifies. The board model logs that without failing.
      if (target == TAP_SHIFT_IR) board.allow_events();
      bfm.reset_tms();
      sc.settle();
      board.expect_no_events();
      sc.expect_idcodes('0, $sformatf("Test-Logic-Reset from %s", target.name()));
      sc.expect_link('0, '1, $sformatf("Test-Logic-Reset from %s", target.name()));
    end
  endtask

  function automatic tap_state_e random_end_state(input bit ir_scan);
    case ($urandom_range(
        0, 5
    ))
      0: return ir_scan ? TAP_PAUSE_IR : TAP_PAUSE_DR;
      1: return ir_scan ? TAP_UPDATE_IR : TAP_UPDATE_DR;
      default: return TAP_RUN_TEST_IDLE;
    endcase
  endfunction

  function automatic tl_ir_t random_clamp_op();
    case ($urandom_range(
        0, 5
    ))
      0: return OP_IDCODE;
      1: return tl_ir_t'(OP_EXT0);
      2: return OP_BYPASS;
      default: return tl_ir_t'(OP_TAP_LINK);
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

  // Random link changes interleaved with IR and DR scans, resets and enable changes.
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
          0, 15
      ))
        0, 1, 2, 3: sc.write_link(tl_taps_t'($urandom), "random request", random_end_state(1'b0));
        4, 5, 6: sc.scan_ir(random_clamp_op(), ops, "random IR", random_end_state(1'b1));
        7, 8, 9, 10: sc.scan_dr(16'($urandom), data, "random DR", captured, random_end_state(1'b0));
        11: bfm.run_idle($urandom_range(0, 3));
        12: bfm.reset_tms();
        13: set_enable(tl_taps_t'($urandom) | tl_taps_t'($urandom));
        14: begin
          if ($urandom_range(0, 3) == 0) trst_pulse();
          else
            bfm.shift_dr_abort_tlr(tl_scan_t'({$urandom, $urandom}), $urandom_range(1, 20),
                                   captured);
        end
        default: begin
          sc.load_clamp(tl_ir_t'(OP_TAP_LINK), "TAP_LINK for a readback", random_end_state(1'b1));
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

  longint unsigned tck_at_start;
  initial begin
    por_n = 1'b1;
    tap_enable = '1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    bfm.fail_tag = {BENCH, ".", test_name};
    sc = new(bfm, ref_chain, {BENCH, ".", test_name}, tl_ir_t'(OP_TAP_LINK), OP_IDCODE);
    #1;
    reset_all();
    board.arm();
    board.expect_no_events();
    tck_at_start = bfm.tck_count;
    case (test_name)
      "idcode_links":    test_idcode_links();
      "ext_isolation":   test_ext_isolation();
      "hold_link_tlr":   test_hold_link_tlr();
      "trst_mid_scan":   test_trst_mid_scan();
      "tlr_every_state": test_tlr_every_state();
      "random":          test_random(RANDOM_OPS);
      "random_long":     test_random(10 * RANDOM_OPS);
      default:           fail("no such test");
    endcase
    bfm.run_idle(2);
    if (board.check({BENCH, ".", test_name}) != 0) begin
      board.dump({BENCH, ".", test_name});
      fail("the board model logged unexpected entries");
    end
    check(sc.scans_checked > 0, "no scan was checked");
    // The checkers print each violation and go on; the test passes only with none.
    check(u_link.u_tap_link_checker.violations == 0, "vc_tap_link_checker reported violations");
    check(u_tap_state_checker.violations == 0, "vc_tl_tap_state_checker reported violations");
    check(u_clamp_state_checker.violations == 0, "vc_tl_clamp_state_checker reported violations");
    check(
        u_clamp.u_top_checker.pin_change_violations == 0 && u_clamp.u_top_checker.tlr_toggles == 0,
        "vc_top_checker counted pin changes or Test-Logic-Reset toggles");
    check(edge_checks > bfm.tck_count - tck_at_start, $sformatf(
          "only %0d edge comparisons over %0d TCK", edge_checks, bfm.tck_count - tck_at_start));
    $display("COVER scans_checked %0d", sc.scans_checked);
    $display("PASS %s.%s", BENCH, test_name);
    $finish;
  end

endmodule

`timescale 1ns / 1ps
// Integration of vestige_clamp and vc_rail_seq as in the chip: persistence, test mode, the
// POWER_DOMAIN field as the rail requests and IC_RESET as the warm reset; the sequencer's
// outputs reach the board through vestige_clamp's pads, so test mode and the hold show there.
// Driven through the real TAP with the JTAG BFM; the sequencer is compared with its reference
// model at every sys_clk edge and the board counts drops, trips, pops and mute glitches.
module tb_rs_integ;
  import vc_pkg::*;
  import vc_rs_ref_pkg::*;

  localparam string BENCH = "tb_rs_integ";
  localparam int unsigned NUM_PINS = NUM_PINS_DEFAULT;
  localparam int unsigned NUM_GROUPS = NUM_PINS / PINS_PER_CTRL_DEFAULT;
  localparam int unsigned NUM_FIELDS = NUM_FIELDS_DEFAULT;
  localparam int unsigned IR_LEN = IR_LEN_DEFAULT;
  localparam int unsigned BSR_LEN = 2 * NUM_PINS + NUM_GROUPS;
  localparam int unsigned SCAN_W = 256;  // the JTAG BFM's scan width
  localparam int unsigned INIT_DATA_LEN = 31 + 8 * NUM_FIELDS + 64;
  localparam int unsigned N_RAILS = 6;
  localparam int unsigned N_CONV = 2;
  localparam int unsigned POWER_DOMAIN = 2;
  // Short board: slot delay 4 us, timeout 40 us, mute lead 2 us, settle 8 us at 50 MHz.
  localparam int unsigned DELAY_RESET = 200;
  localparam int unsigned TIMEOUT_RESET = 2000;
  localparam int unsigned FILTER_RESET = 4;
  localparam int unsigned MUTE_LEAD_RESET = 100;
  localparam int unsigned MUTE_SETTLE_RESET = 400;
  localparam int unsigned CONV_DELAY_RESET = 100;
  localparam int unsigned GLITCH_CYCLES = 50;
  // Pads: rail enables on pins 0..5, mute on pin 6, converter resets on pins 7 and 8.
  localparam int unsigned PIN_MUTE = N_RAILS;
  localparam int unsigned PIN_CONV = N_RAILS + 1;
  localparam logic [31:0] DRIVEN_GROUPS = 32'h3;  // groups 0 and 1 carry the board pins

  // ---- clocks, resets, the two blocks ------------------------------------------------------------
  logic sys_clk = 1'b0;
  always #10 sys_clk = ~sys_clk;
  // POR and TRST* fall just after time 0, so that their asynchronous resets see an edge.
  logic por_n = 1'b1;
  initial begin
    #1 por_n = 1'b0;
    bfm.trst_assert();
  end

  vc_jtag_bfm bfm ();
  vc_rs_apb_bfm apb (.clk(sys_clk));

  logic [NUM_PINS-1:0] pad_in;
  logic [NUM_PINS-1:0] pad_out;
  logic [NUM_PINS-1:0] pad_oe;
  logic [NUM_PINS-1:0] core_out;
  logic [NUM_GROUPS-1:0] core_oe;
  logic [NUM_PINS-1:0] core_in;
  logic ic_reset_n;
  logic sys_persist;
  logic sys_test_mode;
  logic [NUM_FIELDS*8-1:0] sys_fields;
  logic ext_select;
  logic ext_tdi;
  logic ext_capture_dr;
  logic ext_shift_dr;
  logic ext_update_dr;
  logic ext_run_test_idle;
  logic ext_test_logic_reset;

  logic [N_RAILS-1:0] rail_en;
  logic [N_RAILS-1:0] rail_req;
  logic [N_RAILS-1:0] rail_pgood;
  logic amp_mute;
  logic [N_CONV-1:0] conv_rst_n;
  logic irq;
  logic hard_fault = 1'b0;

  vestige_clamp u_clamp (
      .tck                 (bfm.tck),
      .tms                 (bfm.tms),
      .tdi                 (bfm.tdi),
      .trst_n              (bfm.trst_n),
      .tdo                 (bfm.tdo),
      .tdo_oe              (bfm.tdo_oe),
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
      .ext_tdo             (1'b0),
      .ext_tdi             (ext_tdi),
      .ext_capture_dr      (ext_capture_dr),
      .ext_shift_dr        (ext_shift_dr),
      .ext_update_dr       (ext_update_dr),
      .ext_run_test_idle   (ext_run_test_idle),
      .ext_test_logic_reset(ext_test_logic_reset)
  );

  assign rail_req = sys_fields[8*POWER_DOMAIN+:N_RAILS];

  vc_rail_seq #(
      .N_RAILS          (N_RAILS),
      .N_CONV           (N_CONV),
      .AUTO_START       (1),
      .DELAY_RESET      (DELAY_RESET),
      .TIMEOUT_RESET    (TIMEOUT_RESET),
      .FILTER_RESET     (FILTER_RESET),
      .MUTE_LEAD_RESET  (MUTE_LEAD_RESET),
      .MUTE_SETTLE_RESET(MUTE_SETTLE_RESET),
      .CONV_DELAY_RESET (CONV_DELAY_RESET)
  ) u_seq (
      .sys_clk      (sys_clk),
      .por_n        (por_n),
      .warm_rst_n   (ic_reset_n),
      .sys_persist  (sys_persist),
      .sys_test_mode(sys_test_mode),
      .rail_req     (rail_req),
      .rail_en      (rail_en),
      .rail_pgood   (rail_pgood),
      .hard_fault   (hard_fault),
      .amp_mute     (amp_mute),
      .conv_rst_n   (conv_rst_n),
      .psel         (apb.psel),
      .penable      (apb.penable),
      .pwrite       (apb.pwrite),
      .paddr        (apb.paddr),
      .pwdata       (apb.pwdata),
      .prdata       (apb.prdata),
      .pready       (apb.pready),
      .pslverr      (apb.pslverr),
      .irq          (irq)
  );

  // System side of the pins: the sequencer drives the board pins, groups 0 and 1 drive.
  always_comb begin
    core_out = '0;
    core_out[N_RAILS-1:0] = rail_en;
    core_out[PIN_MUTE] = amp_mute;
    core_out[PIN_CONV+:N_CONV] = conv_rst_n;
    core_oe = NUM_GROUPS'(DRIVEN_GROUPS);
  end

  // The board on the pads; an undriven pin settles to its pull (enables and converter resets
  // pulled low, the mute pulled high).
  logic [N_RAILS-1:0] board_en;
  logic board_mute;
  logic [N_CONV-1:0] board_conv;
  logic [N_RAILS-1:0] conv_map_board[N_CONV];
  logic [N_RAILS-1:0] board_requested;
  always_comb begin
    for (int r = 0; r < N_RAILS; r++) board_en[r] = pad_oe[r] ? pad_out[r] : 1'b0;
    board_mute = pad_oe[PIN_MUTE] ? pad_out[PIN_MUTE] : 1'b1;
    for (int c = 0; c < N_CONV; c++) begin
      board_conv[c] = pad_oe[PIN_CONV+c] ? pad_out[PIN_CONV+c] : 1'b0;
    end
    for (int p = 0; p < NUM_PINS; p++) begin
      pad_in[p] = pad_oe[p] ? pad_out[p] : (p == PIN_MUTE);
    end
  end
  initial for (int c = 0; c < N_CONV; c++) conv_map_board[c] = '1;

  vc_rs_board #(
      .N_RAILS      (N_RAILS),
      .N_CONV       (N_CONV),
      .GLITCH_CYCLES(GLITCH_CYCLES)
  ) board (
      .clk       (sys_clk),
      .rail_en   (board_en),
      .amp_mute  (board_mute),
      .conv_rst_n(board_conv),
      .requested (board_requested),
      .conv_map  (conv_map_board),
      .rail_pgood(rail_pgood)
  );

  // ---- reference model of the sequencer ---------------------------------------------------------
  vc_rs_ref model;
  string test_name = "unknown";
  longint unsigned sys_edges = 0;
  longint unsigned watchdog = 2_000_000;
  longint unsigned compares = 0;
  int unsigned mismatches = 0;
  bit compare_on = 1'b0;

  initial begin
    model = new(
        N_RAILS,
        N_CONV,
        8,
        1'b1,
        DELAY_RESET,
        TIMEOUT_RESET,
        FILTER_RESET,
        MUTE_LEAD_RESET,
        MUTE_SETTLE_RESET,
        CONV_DELAY_RESET
    );
  end

  function automatic void fail(input string reason);
    $display("FAIL %s.%s: %s (sys_clk cycle %0d)", BENCH, test_name, reason, sys_edges);
    $fatal(1);
  endfunction

  function automatic void mismatch(input string what, input longint unsigned dut_value,
                                   input longint unsigned model_value);
    mismatches++;
    $display("FAIL %s.%s: cycle %0d %s: block %0h, model %0h", BENCH, test_name, sys_edges, what,
             dut_value, model_value);
    if (mismatches >= 5) $fatal(1);
  endfunction

  always @(posedge sys_clk) begin
    rs_in_t in;
    in = '0;
    in.por_n = por_n;
    in.warm_rst_n = ic_reset_n;
    in.sys_persist = sys_persist;
    in.sys_test_mode = sys_test_mode;
    in.rail_req = 8'(rail_req);
    in.rail_pgood = 8'(rail_pgood);
    in.hard_fault = hard_fault;
    in.psel = apb.psel;
    in.penable = apb.penable;
    in.pwrite = apb.pwrite;
    in.paddr = apb.paddr;
    in.pwdata = apb.pwdata;
    model.step(in);
    sys_edges++;
    if (sys_edges > watchdog) fail($sformatf("watchdog: %0d sys_clk cycles", watchdog));
    #1;
    if (compare_on) begin
      compares++;
      if (8'(rail_en) != model.out_rail_en()) mismatch("rail_en", rail_en, model.out_rail_en());
      if (amp_mute != model.out_amp_mute()) mismatch("amp_mute", amp_mute, model.out_amp_mute());
      if (4'(conv_rst_n) != model.out_conv_rst_n()) begin
        mismatch("conv_rst_n", conv_rst_n, model.out_conv_rst_n());
      end
      if (irq != model.out_irq()) mismatch("irq", irq, model.out_irq());
      if (32'(u_seq.u_stat_if.state) != model.f.state) begin
        mismatch("state", u_seq.u_stat_if.state, model.f.state);
      end
    end
  end

  // ---- board bookkeeping: drops the test commands, and every other one ---------------------------
  // The rails a phase of the test switches off on purpose; any other drop is counted.
  logic [N_RAILS-1:0] drop_allowed = '0;
  int unsigned uncommanded_drops = 0;
  int unsigned commanded_drops = 0;
  logic [N_RAILS-1:0] board_en_prev = '0;
  always @(negedge sys_clk) begin
    if (board.active) begin
      for (int r = 0; r < N_RAILS; r++) begin
        if (board_en_prev[r] && !board_en[r]) begin
          if (drop_allowed[r]) commanded_drops++;
          else begin
            uncommanded_drops++;
            $display("BOARD %0t: rail %0d dropped", $time, r);
          end
        end
      end
    end
    board_en_prev <= board_en;
  end
  // What the sequencer saw while held: the program's domain switch and the deferred IC_RESET.
  bit saw_domain_off_held = 1'b0;
  bit saw_warm_pending = 1'b0;
  always @(posedge sys_clk) begin
    if (model.f.held && model.f.req[2] == 1'b0) saw_domain_off_held = 1'b1;
    if (model.f.warm_pending) saw_warm_pending = 1'b1;
  end
  // A pop is judged against the rails the test wants on (all but a domain switched off).
  assign board_requested = rail_req;

  // ---- JTAG tasks ----------------------------------------------------------------------------------
  logic [SCAN_W-1:0] captured;

  task automatic load_ir(input logic [IR_LEN-1:0] opcode);
    bfm.shift_ir(SCAN_W'(opcode), IR_LEN, captured);
  endtask

  function automatic logic [15:0] cmd_set_field(input int unsigned field, input logic [7:0] value);
    return {3'b001, 4'(field), 1'b0, value};
  endfunction
  function automatic logic [15:0] cmd_wait(input int unsigned ticks);
    return {3'b010, 1'b0, 12'(ticks)};
  endfunction
  function automatic logic [15:0] cmd_halt(input logic [7:0] code);
    return {3'b000, 5'b0, code};
  endfunction

  task automatic init_data_scan(input logic field_we, input logic prog_we,
                                input logic [6:0] prog_addr, input logic [15:0] prog_word,
                                input logic [NUM_FIELDS*8-1:0] fields);
    logic [SCAN_W-1:0] value;
    value = '0;
    value[0] = field_we;
    value[1] = prog_we;
    value[8:2] = prog_addr;
    value[24:9] = prog_word;
    value[30:25] = 6'd0;
    value[31+:NUM_FIELDS*8] = fields;
    bfm.shift_dr(value, INIT_DATA_LEN, captured);
  endtask

  // Capture the pins with SAMPLE/PRELOAD and load the same values back into the update stage,
  // so that a later test-mode instruction drives exactly what the system drives now.
  logic [SCAN_W-1:0] snapshot;
  task automatic sample_and_preload(input bit ir_first);
    if (ir_first) load_ir(OP_SAMPLE_PRELOAD_DEFAULT);
    bfm.shift_dr('0, BSR_LEN, snapshot);
    bfm.shift_dr(snapshot, BSR_LEN, captured);
    // The output cells of the board pins hold the sequencer's outputs.
    if (snapshot[NUM_PINS+:N_RAILS] !== SCAN_W'(rail_en)) begin
      fail($sformatf(
           "SAMPLE captured enables %0h, sequencer drives %0h", snapshot[NUM_PINS+:N_RAILS], rail_en
           ));
    end
  endtask

  task automatic sys_cycles(input int unsigned count);
    repeat (count) @(negedge sys_clk);
  endtask

  task automatic wait_tail_done(input int unsigned limit);
    int unsigned waited = 0;
    while (model.f.state != ST_ON || model.f.phase != PH_DONE) begin
      @(negedge sys_clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf(
             "sequencer not ON with the tail done in %0d cycles (state %0d)", limit, model.f.state
             ));
      end
    end
    sys_cycles(GLITCH_CYCLES + 10);
  endtask

  task automatic power_on();
    bfm.fail_tag = {BENCH, ".", test_name};
    for (int r = 0; r < N_RAILS; r++) board.pg_delay[r] = 20 + 13 * r;
    #2;
    bfm.trst_assert();
    por_n = 1'b0;
    #200;
    bfm.trst_release();
    @(negedge sys_clk);
    por_n = 1'b1;
    compare_on = 1'b1;
    board.active = 1'b1;
    bfm.reset_tms(5);
    wait_tail_done(20_000);
  endtask

  // Zero rail drops, trips, pops and mute glitches where the specification promises none.
  task automatic report_targets();
    $display("TARGET rail_drops count=%0d limit=0", uncommanded_drops);
    $display("TARGET mute_glitches count=%0d limit=0", board.mute_glitches);
    $display("TARGET rail_trips count=%0d limit=0", board.trips);
    $display("TARGET mute_pops count=%0d limit=0", board.pops);
    $display("INFO %s.%s: %0d sys_clk cycles compared, %0d commanded drops, %0d mute changes",
             BENCH, test_name, compares, commanded_drops, board.mute_changes);
    if (compares == 0) fail("no cycle was compared");
    if (mismatches != 0) fail($sformatf("%0d mismatches with the model", mismatches));
    if (uncommanded_drops != 0) fail($sformatf("%0d rail drops", uncommanded_drops));
    if (board.mute_glitches != 0) fail($sformatf("%0d mute glitches", board.mute_glitches));
    if (board.trips != 0) fail($sformatf("%0d trips", board.trips));
    if (board.pops != 0) fail($sformatf("%0d pops", board.pops));
    if (board.conv_bad_releases != 0) begin
      fail($sformatf("%0d converter releases before their rails", board.conv_bad_releases));
    end
    if (u_seq.u_vc_rs_apb_checker.violations != 0) fail("APB checker violations");
    if (u_seq.u_vc_rs_seq_checker.violations != 0) fail("sequencer checker violations");
  endtask

  // ---- the test-and-restart flow ----------------------------------------------------------------
  task automatic t_hold_flow(input int unsigned tlr_passes, input bit from_power_on);
    logic [NUM_FIELDS*8-1:0] fields;
    logic [15:0] program_words[6];
    if (from_power_on) power_on();
    fields = sys_fields;
    // Into the hold with the pins as the system drives them.
    sample_and_preload(1'b1);
    load_ir(OP_EXTEST_DEFAULT);
    load_ir(OP_CLAMP_HOLD_DEFAULT);
    sys_cycles(20);
    if (!sys_persist) fail("persistence not on after CLAMP_HOLD");
    // Test-Logic-Reset passes with the hold on, each followed by an IDCODE read.
    for (int pass = 0; pass < int'(tlr_passes); pass++) begin
      bfm.reset_tms(5 + pass % 3);
      bfm.run_idle(1 + pass % 4);
      bfm.shift_dr('0, 32, captured);
      if (captured[31:0] !== (IDCODE_DEFAULT | 32'h1)) fail("IDCODE after Test-Logic-Reset");
    end
    // PRELOAD between two EXTEST runs; every scan loads the values the pins hold, as a test of
    // the other pins of the board would.
    load_ir(OP_EXTEST_DEFAULT);
    bfm.shift_dr(snapshot, BSR_LEN, captured);
    load_ir(OP_SAMPLE_PRELOAD_DEFAULT);
    bfm.shift_dr(snapshot, BSR_LEN, captured);
    load_ir(OP_EXTEST_DEFAULT);
    bfm.shift_dr(snapshot, BSR_LEN, captured);
    // An INIT_RUN program switches a domain off and on through POWER_DOMAIN while held.
    program_words[0] = cmd_set_field(POWER_DOMAIN, 8'hFB);
    program_words[1] = cmd_wait(300);
    program_words[2] = cmd_set_field(POWER_DOMAIN, 8'hFF);
    program_words[3] = cmd_wait(50);
    program_words[4] = cmd_halt(8'h5A);
    load_ir(OP_INIT_SETUP_DEFAULT);
    for (int w = 0; w < 5; w++) init_data_scan(1'b0, 1'b1, 7'(w), program_words[w], fields);
    load_ir(OP_INIT_RUN_DEFAULT);
    bfm.run_idle(400);
    bfm.shift_dr('0, 64, captured);
    if (captured[2:0] !== 3'd3 || captured[20:13] !== 8'h5A) begin
      fail($sformatf(
           "engine state %0d halt code %0h after the program", captured[2:0], captured[20:13]));
    end
    if (model.f.state != ST_ON) fail("sequencer left ON while held");
    if (!saw_domain_off_held) fail("the program's POWER_DOMAIN change never reached the sequencer");
    // Board-restart ending: CLAMP_RELEASE, then IC_RESET, then back to system logic.
    load_ir(OP_CLAMP_RELEASE_DEFAULT);
    load_ir(OP_IC_RESET_DEFAULT);
    bfm.run_idle(20);
    load_ir(5'b11111);
    sys_cycles(40);
    if (sys_persist || sys_test_mode) fail("still in test after the restart ending");
    if (!saw_warm_pending) fail("IC_RESET in test mode was not kept pending");
    wait_tail_done(20_000);
    saw_domain_off_held = 1'b0;
    saw_warm_pending = 1'b0;
  endtask

  // Without the hold, POWER_DOMAIN written through INIT_SETUP switches one domain off and on
  // through the sequencer, in order.
  task automatic t_domain_switch();
    logic [NUM_FIELDS*8-1:0] fields;
    fields = sys_fields;
    load_ir(OP_INIT_SETUP_DEFAULT);
    drop_allowed = 6'b000100;
    fields[8*POWER_DOMAIN+:8] = 8'hFB;
    init_data_scan(1'b1, 1'b0, '0, '0, fields);
    sys_cycles(20);
    wait_tail_done(20_000);
    if (model.f.rail_en[2] !== 1'b0) fail("domain 2 not switched off");
    fields[8*POWER_DOMAIN+:8] = 8'hFF;
    init_data_scan(1'b1, 1'b0, '0, '0, fields);
    sys_cycles(20);
    wait_tail_done(20_000);
    drop_allowed = '0;
    if (commanded_drops != 1)
      fail($sformatf("%0d drops of domain 2, one expected", commanded_drops));
    load_ir(5'b11111);
  endtask

  // A power-good loss during the hold: logged, not acted on while held (the pins do not move),
  // then a fault shutdown in order when the test ends; CLEAR_FAULTS and START over APB.
  task automatic t_hold_pg_loss();
    logic error;
    logic [31:0] data;
    power_on();
    sample_and_preload(1'b1);
    load_ir(OP_CLAMP_HOLD_DEFAULT);
    sys_cycles(20);
    board.lose_now(3);
    for (int pass = 0; pass < 6; pass++) begin
      bfm.reset_tms(5);
      bfm.run_idle(30);
    end
    if (model.f.state != ST_ON || model.f.log_count != 1) begin
      fail("power-good loss in hold not logged, or acted on");
    end
    load_ir(OP_CLAMP_RELEASE_DEFAULT);
    load_ir(OP_IC_RESET_DEFAULT);
    bfm.run_idle(20);
    drop_allowed = '1;
    load_ir(5'b11111);
    while (model.f.state != ST_FAULT) sys_cycles(1);
    sys_cycles(20);
    apb.read(12'h080, data, error);
    apb.write(12'h004, 32'h14, error);
    apb.write(12'h004, 32'h11, error);
    wait_tail_done(20_000);
    drop_allowed = '0;
    if (commanded_drops != N_RAILS)
      fail($sformatf("%0d drops in the fault shutdown", commanded_drops));
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "hold_flow";
    case (test_name)
      "hold_flow": begin
        t_hold_flow(12, 1'b1);
        t_domain_switch();
      end
      "hold_flow_long": begin
        // Two boundary-scan runs on one power-up, with a domain switch between them.
        t_hold_flow(60, 1'b1);
        t_domain_switch();
        t_hold_flow(30, 1'b0);
      end
      "hold_pg_loss": t_hold_pg_loss();
      default: fail("unknown test");
    endcase
    sys_cycles(10);
    report_targets();
    $display("PASS %s.%s", BENCH, test_name);
    $finish;
  end
endmodule

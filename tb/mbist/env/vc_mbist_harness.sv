`timescale 1ns / 1ps
// Block harness of vc_mbist: the JTAG BFM with a behavioural TAP that drives the extension port as
// vestige_clamp does, sys_clk, POR, a core on the functional port, the reference execution, and a
// monitor that checks every BIST access and the run's edge numbers against the reference model.
// Tests instantiate `vc_mbist_harness #(...) h();` and call h.* from their initial block.
module vc_mbist_harness
  import vc_pkg::*;
  import vc_mbist_ref_pkg::*;
#(
    parameter int unsigned WORDS = 1024,
    parameter int unsigned WIDTH = 32
);

  // ---------------------------------------------------------------------------------------------
  // API
  //   begin_test(tb, test, watchdog_cycles)   names, watchdog (sys_clk and TCK edges), POR
  //   end_test()                              fails on any monitor or SRAM usage error, PASS line
  //   fail(reason), check(condition, reason), por_pulse()
  //   load_instr(opcode)                      IR scan, ends in Run-Test/Idle (OP_RUNBIST,
  //                                           OP_SETUP, OP_OTHER)
  //   load_instr_to(opcode, end_state)
  //   write_setup(setup), scan_setup(bits, captured)   MBIST_SETUP (must be current)
  //   read_result(captured)                   64-bit RUNBIST result scan (RUNBIST current)
  //   wait_result_done(max_tck)               Run-Test/Idle ticks until result_q shows DONE;
  //                                           returns the ticks used in rti_ticks
  //   core_start_pulse(), wait_bist_done(max_cycles)   (the latter after expect_run)
  //   expect_run(setup)                       arm the monitor with the reference stream
  //   run_tap(setup, max_tck), run_core()     whole runs checked against the reference; the
  //                                           expected diagnosis is left in ref_diag
  //   copy_memory(), clear_faults()           the block's SRAM content into the reference; a
  //                                           fault is injected into u_dut.u_sram.u_model and
  //                                           u_ref.u_mem alike by the test
  //   monitor results: mon_accept_edge, mon_first_launch, mon_last_launch, mon_done_edge,
  //                    mon_accesses, mon_errors
  // ---------------------------------------------------------------------------------------------

  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned NBG = num_bg(WIDTH);
  localparam int unsigned SETUP_LEN = SETUP_BITS + STATUS_BITS + 3 * WIDTH;
  localparam int unsigned IR_LEN = 5;
  localparam logic [IR_LEN-1:0] OP_RUNBIST = 5'b10000;
  localparam logic [IR_LEN-1:0] OP_SETUP = 5'b10001;
  localparam logic [IR_LEN-1:0] OP_OTHER = 5'b11111;
  localparam int unsigned LONG_SCAN = 512;
  localparam int unsigned BFM_SCAN = 256;

  // ---------------------------------------------------------------------------------------------
  // Clocks, resets, the TAP and the block
  // ---------------------------------------------------------------------------------------------
  vc_jtag_bfm bfm ();

  logic                    por_n;
  logic                    sys_clk;
  logic                    core_start;
  logic                    bist_active;
  logic                    bist_done;
  logic                    bist_pass;
  logic                    sram_men;
  logic                    sram_wen;
  logic                    sram_ren;
  logic       [ADDR_W-1:0] sram_addr;
  logic       [ WIDTH-1:0] sram_din;
  logic       [ WIDTH-1:0] sram_bm;
  logic       [ WIDTH-1:0] sram_dout;
  logic       [       1:0] ext_select;
  logic       [       1:0] ext_tdo;
  logic                    ext_capture_dr;
  logic                    ext_shift_dr;
  logic                    ext_update_dr;
  logic                    ext_run_test_idle;
  logic                    ext_test_logic_reset;

  // Behavioural TAP: state at the rising edge, IR shift at the rising edge, IR update at the
  // falling edge in Update-IR, as in vestige_clamp; TRST* and POR reset it asynchronously.
  tap_state_e              tap_state;
  logic       [IR_LEN-1:0] ir_shift;
  logic       [IR_LEN-1:0] ir_current;
  logic                    tap_rst_n;

  assign tap_rst_n = bfm.trst_n & por_n;

  always @(posedge bfm.tck or negedge tap_rst_n) begin
    if (!tap_rst_n) tap_state <= TAP_TEST_LOGIC_RESET;
    else tap_state <= bfm.next_state(tap_state, bfm.tms);
  end

  always @(posedge bfm.tck) begin
    if (tap_state == TAP_CAPTURE_IR) ir_shift <= IR_LEN'(1);
    else if (tap_state == TAP_SHIFT_IR) ir_shift <= {bfm.tdi, ir_shift[IR_LEN-1:1]};
  end

  always @(negedge bfm.tck or negedge tap_rst_n) begin
    if (!tap_rst_n) ir_current <= 5'b00001;
    else if (tap_state == TAP_UPDATE_IR) ir_current <= ir_shift;
    else if (tap_state == TAP_TEST_LOGIC_RESET) ir_current <= 5'b00001;
  end

  assign ext_select[0] = (ir_current == OP_RUNBIST);
  assign ext_select[1] = (ir_current == OP_SETUP);
  assign ext_capture_dr = (tap_state == TAP_CAPTURE_DR);
  assign ext_shift_dr = (tap_state == TAP_SHIFT_DR);
  assign ext_update_dr = (tap_state == TAP_UPDATE_DR);
  assign ext_run_test_idle = (tap_state == TAP_RUN_TEST_IDLE);
  assign ext_test_logic_reset = (tap_state == TAP_TEST_LOGIC_RESET);
  // The BFM samples TDO just before each rising edge, where the selected shift-stage bit 0 is.
  assign bfm.tdo = ext_select[1] ? ext_tdo[1] : ext_tdo[0];
  assign bfm.tdo_oe = ext_shift_dr;

  vc_mbist #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_dut (
      .tck                 (bfm.tck),
      .trst_n              (bfm.trst_n),
      .por_n               (por_n),
      .ext_select          (ext_select),
      .ext_tdi             (bfm.tdi),
      .ext_capture_dr      (ext_capture_dr),
      .ext_shift_dr        (ext_shift_dr),
      .ext_update_dr       (ext_update_dr),
      .ext_run_test_idle   (ext_run_test_idle),
      .ext_test_logic_reset(ext_test_logic_reset),
      .ext_tdo             (ext_tdo),
      .sys_clk             (sys_clk),
      .core_start          (core_start),
      .bist_active         (bist_active),
      .bist_done           (bist_done),
      .bist_pass           (bist_pass),
      .sram_men            (sram_men),
      .sram_wen            (sram_wen),
      .sram_ren            (sram_ren),
      .sram_addr           (sram_addr),
      .sram_din            (sram_din),
      .sram_bm             (sram_bm),
      .sram_dout           (sram_dout)
  );

  vc_mbist_ref_exec #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_ref ();

  // ---------------------------------------------------------------------------------------------
  // Bookkeeping and the watchdog
  // ---------------------------------------------------------------------------------------------
  string           tb_name = "tb";
  string           test_name = "none";
  longint unsigned watchdog_limit = 0;
  longint unsigned watchdog_sys = 0;
  longint unsigned watchdog_tck = 0;
  bit              watchdog_armed = 1'b0;
  longint unsigned sys_edge = 0;
  int unsigned     checks = 0;

  function automatic void fail(input string reason);
    $display("FAIL %s.%s: %s", tb_name, test_name, reason);
    $fatal(1);
  endfunction

  function automatic void check(input bit condition, input string reason);
    checks++;
    if (condition !== 1'b1) fail(reason);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // sys_clk (random start phase, may be stopped) and POR
  // ---------------------------------------------------------------------------------------------
  realtime sys_period = 20.0;
  bit      sys_clk_run = 1'b1;

  initial begin
    sys_clk = 1'b0;
    #(real'($urandom_range(0, 19999)) / 1000.0);
    forever begin
      #(sys_period / 2.0);
      if (sys_clk_run || sys_clk) sys_clk = ~sys_clk;
    end
  end

  always @(posedge sys_clk) begin
    sys_edge++;
    if (watchdog_armed && ++watchdog_sys > watchdog_limit)
      fail($sformatf("watchdog: %0d sys_clk cycles exceeded", watchdog_limit));
  end

  always @(posedge bfm.tck) begin
    if (watchdog_armed && ++watchdog_tck > watchdog_limit)
      fail($sformatf("watchdog: %0d TCK cycles exceeded", watchdog_limit));
  end

  initial por_n = 1'b1;

  // Expected start toggle: flips at every TAP start the sys side answers (POR clears it).
  bit start_toggle = 1'b0;
  int unsigned rti_ticks = 0;

  task automatic por_pulse(input realtime low_ns = 100.0);
    if (por_n !== 1'b1 || $realtime < 1.0) begin
      por_n = 1'b1;
      #1;
    end
    por_n = 1'b0;
    bfm.state = TAP_TEST_LOGIC_RESET;
    bfm.state_known = 1'b1;
    #(low_ns);
    por_n = 1'b1;
    repeat (3) @(posedge sys_clk);
    start_toggle = 1'b0;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Core on the functional port: registers its enables with bist_active as the qualifier, as the
  // specification's core contract asks; random reads and writes while core_traffic is set.
  // ---------------------------------------------------------------------------------------------
  bit core_traffic = 1'b0;
  bit core_hold_port = 1'b0;

  initial begin
    core_start = 1'b0;
    sram_men = 1'b0;
    sram_wen = 1'b0;
    sram_ren = 1'b0;
    sram_addr = '0;
    sram_din = '0;
    sram_bm = '0;
  end

  always @(posedge sys_clk) begin
    if (core_traffic && !bist_active && ($urandom_range(0, 3) == 0)) begin
      sram_men  <= 1'b1;
      sram_wen  <= ($urandom_range(0, 1) == 1);
      sram_ren  <= 1'b1;
      sram_addr <= ADDR_W'($urandom());
      sram_din  <= WIDTH'({$urandom(), $urandom()});
      sram_bm   <= WIDTH'({$urandom(), $urandom()});
    end else if (!core_hold_port) begin
      sram_men <= 1'b0;
      sram_wen <= 1'b0;
      sram_ren <= 1'b0;
    end
  end

  // One functional read after the BIST, through the block's functional port.
  task automatic core_read(input int unsigned address, output logic [WIDTH-1:0] data);
    core_hold_port = 1'b1;
    @(posedge sys_clk);
    sram_men  <= 1'b1;
    sram_wen  <= 1'b0;
    sram_ren  <= 1'b1;
    sram_addr <= ADDR_W'(address);
    @(posedge sys_clk);
    sram_men <= 1'b0;
    sram_ren <= 1'b0;
    @(posedge sys_clk);
    #1 data = sram_dout;
    core_hold_port = 1'b0;
  endtask

  task automatic core_start_pulse();
    @(posedge sys_clk);
    core_start <= 1'b1;
    repeat (3) @(posedge sys_clk);
    core_start <= 1'b0;
  endtask

  // Waits for a rise of bist_done seen by the monitor (armed by expect_run).
  task automatic wait_bist_done(input longint unsigned max_cycles);
    longint unsigned waited = 0;
    while (mon_done_edge < 0) begin
      @(posedge sys_clk);
      if (++waited > max_cycles) fail($sformatf("bist_done not seen in %0d cycles", max_cycles));
    end
    @(posedge sys_clk);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Scans
  // ---------------------------------------------------------------------------------------------
  task automatic load_instr_to(input logic [IR_LEN-1:0] opcode, input tap_state_e end_state);
    logic [BFM_SCAN-1:0] captured;
    bfm.shift_ir(BFM_SCAN'(opcode), IR_LEN, captured, end_state);
  endtask

  task automatic load_instr(input logic [IR_LEN-1:0] opcode);
    load_instr_to(opcode, TAP_RUN_TEST_IDLE);
  endtask

  // A DR scan longer than the BFM's limit, in chunks that stay in Shift-DR.
  task automatic scan_dr_long(input logic [LONG_SCAN-1:0] value, input int unsigned len,
                              output logic [LONG_SCAN-1:0] captured,
                              input tap_state_e end_state = TAP_RUN_TEST_IDLE);
    logic [BFM_SCAN-1:0] part;
    int unsigned done_bits = 0;
    captured = '0;
    bfm.goto_state(TAP_SHIFT_DR);
    while (done_bits < len) begin
      int unsigned chunk = (len - done_bits > BFM_SCAN) ? BFM_SCAN : len - done_bits;
      bit last_chunk = (done_bits + chunk == len);
      bfm.shift_bits(BFM_SCAN'(value >> done_bits), chunk, part, last_chunk);
      for (int unsigned index = 0; index < chunk; index++) captured[done_bits+index] = part[index];
      done_bits += chunk;
    end
    bfm.goto_state(end_state);
  endtask

  task automatic scan_setup(input logic [SETUP_BITS-1:0] bits,
                            output logic [LONG_SCAN-1:0] captured,
                            input tap_state_e end_state = TAP_RUN_TEST_IDLE);
    scan_dr_long(LONG_SCAN'(bits), SETUP_LEN, captured, end_state);
  endtask

  task automatic write_setup(input setup_t setup);
    logic [LONG_SCAN-1:0] captured;
    load_instr(OP_SETUP);
    scan_setup(pack_setup(setup), captured);
  endtask

  task automatic read_result(output logic [STATUS_BITS-1:0] captured,
                             input tap_state_e end_state = TAP_RUN_TEST_IDLE);
    logic [BFM_SCAN-1:0] captured_full;
    bfm.shift_dr('0, STATUS_BITS, captured_full, end_state);
    captured = captured_full[STATUS_BITS-1:0];
  endtask

  // Fields of a setup capture.
  function automatic logic [STATUS_BITS-1:0] capture_status(input logic [LONG_SCAN-1:0] bits);
    return bits[SETUP_BITS+:STATUS_BITS];
  endfunction
  function automatic word_t capture_ff_expected(input logic [LONG_SCAN-1:0] bits);
    return word_t'(bits[SETUP_BITS+STATUS_BITS+:WIDTH]);
  endfunction
  function automatic word_t capture_ff_read(input logic [LONG_SCAN-1:0] bits);
    return word_t'(bits[SETUP_BITS+STATUS_BITS+WIDTH+:WIDTH]);
  endfunction
  function automatic word_t capture_fail_map(input logic [LONG_SCAN-1:0] bits);
    return word_t'(bits[SETUP_BITS+STATUS_BITS+2*WIDTH+:WIDTH]);
  endfunction

  // Run-Test/Idle ticks until the TCK-side result shows DONE (the spec's result_q).
  task automatic wait_result_done(input int unsigned max_tck);
    rti_ticks = 0;
    bfm.goto_state(TAP_RUN_TEST_IDLE);
    do begin
      bfm.tick(1'b0, 1'b0);
      rti_ticks++;
      if (rti_ticks > max_tck) fail($sformatf("RUNBIST result not DONE in %0d TCK", max_tck));
    end while (u_dut.u_runbist.result_q[0] !== 1'b1);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Faults on both memories
  // ---------------------------------------------------------------------------------------------
  task automatic copy_memory();
    for (int unsigned word = 0; word < WORDS; word++)
      u_ref.u_mem.poke(word, u_dut.u_sram.u_model.peek(word));
  endtask

  task automatic clear_faults();
    u_dut.u_sram.u_model.clear_faults();
    u_ref.u_mem.clear_faults();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Monitor: every access the macro takes on the BIST port is compared with the reference stream;
  // the edges of acceptance, bist_active, A_BIST_EN, the accesses and DONE are recorded.
  // Edge numbers: the harness counts sys_clk rising edges; values sampled at an edge are those
  // the previous edge left, so an event first seen at edge k happened at edge k-1.
  // ---------------------------------------------------------------------------------------------
  access_t         mon_stream                                                              [$];
  bit              mon_armed = 1'b0;
  int unsigned     mon_index = 0;
  longint unsigned mon_errors = 0;
  longint unsigned mon_accesses = 0;
  longint signed   mon_accept_edge = -1;
  longint signed   mon_first_launch = -1;
  longint signed   mon_last_launch = -1;
  longint signed   mon_active_rise = -1;
  longint signed   mon_active_fall = -1;
  longint signed   mon_en_rise = -1;
  longint signed   mon_en_fall = -1;
  longint signed   mon_done_edge = -1;
  bit              mon_check_stream = 1'b1;
  logic            mon_active_seen;
  logic            mon_en_seen;
  logic            mon_done_seen;
  logic            mon_running_seen;  // the status word's RUNNING bit at the previous edge

  function automatic void mon_error(input string reason);
    mon_errors++;
    if (mon_errors <= 10) $display("FAIL %s.%s: monitor: %s", tb_name, test_name, reason);
  endfunction

  // Arms the monitor for one accepted run of the given setup.
  function automatic void expect_run(input setup_t setup);
    access_stream(setup, WORDS, WIDTH, mon_stream);
    mon_index = 0;
    mon_accesses = 0;
    mon_accept_edge = -1;
    mon_first_launch = -1;
    mon_last_launch = -1;
    mon_active_rise = -1;
    mon_active_fall = -1;
    mon_en_rise = -1;
    mon_en_fall = -1;
    mon_done_edge = -1;
    mon_armed = 1'b1;
  endfunction

  always @(posedge sys_clk) begin
    if (mon_armed) begin
      // Acceptance sets RUNNING in the sys_clk status word.
      if (mon_accept_edge < 0 && mon_running_seen === 1'b0 && u_dut.u_ctrl.status.running === 1'b1)
        mon_accept_edge = longint'(sys_edge) - 1;
      if (mon_active_seen === 1'b0 && bist_active === 1'b1 && mon_active_rise < 0)
        mon_active_rise = longint'(sys_edge) - 1;
      if (mon_active_seen === 1'b1 && bist_active === 1'b0 && mon_active_fall < 0)
        mon_active_fall = longint'(sys_edge) - 1;
      if (mon_en_seen === 1'b0 && u_dut.u_sram.u_model.A_BIST_EN === 1'b1 && mon_en_rise < 0)
        mon_en_rise = longint'(sys_edge) - 1;
      if (mon_en_seen === 1'b1 && u_dut.u_sram.u_model.A_BIST_EN === 1'b0 && mon_en_fall < 0)
        mon_en_fall = longint'(sys_edge) - 1;
      if (mon_done_seen === 1'b0 && bist_done === 1'b1 && mon_done_edge < 0)
        mon_done_edge = longint'(sys_edge) - 1;
      if (u_dut.u_sram.u_model.A_BIST_EN === 1'b1 && u_dut.u_sram.u_model.A_BIST_MEN === 1'b1 &&
          (u_dut.u_sram.u_model.A_BIST_WEN === 1'b1 || u_dut.u_sram.u_model.A_BIST_REN === 1'b1))
      begin
        logic write_seen;
        logic [WIDTH-1:0] data_seen;
        logic [WIDTH-1:0] mask_seen;
        int unsigned addr_seen;
        write_seen = u_dut.u_sram.u_model.A_BIST_WEN;
        data_seen  = u_dut.u_sram.u_model.A_BIST_DIN;
        mask_seen  = u_dut.u_sram.u_model.A_BIST_BM;
        addr_seen  = int'(u_dut.u_sram.u_model.A_BIST_ADDR);
        mon_accesses++;
        if (mon_first_launch < 0) mon_first_launch = longint'(sys_edge) - 1;
        mon_last_launch = longint'(sys_edge) - 1;
        if (mon_check_stream) begin
          if (mon_index >= mon_stream.size()) begin
            mon_error($sformatf("access %0d beyond the expected %0d", mon_index, mon_stream.size()
                      ));
          end else begin
            access_t want;
            longint signed want_edge;
            want = mon_stream[mon_index];
            want_edge = mon_accept_edge + longint'(want.cycle);
            if (write_seen !== want.write || addr_seen != want.addr ||
                (write_seen === 1'b1 && u_dut.u_sram.u_model.A_BIST_REN !== 1'b0) ||
                (want.write && (data_seen !== WIDTH'(want.data) ||
                                mask_seen !== WIDTH'(want.mask))))
              mon_error($sformatf(
                        "access %0d: %s addr %0d data %h mask %h; expected %s addr %0d data %h mask %h (bg %0d elem %0d op %0d%s)",
                        mon_index,
                        write_seen ? "write" : "read",
                        addr_seen,
                        data_seen,
                        mask_seen,
                        want.write ? "write" : "read",
                        want.addr,
                        WIDTH'(want.data),
                        WIDTH'(want.mask),
                        want.bg,
                        want.elem,
                        want.op,
                        want.mask_check ? " mask check" : ""
                        ));
            if (mon_accept_edge >= 0 && longint'(sys_edge) - 1 != want_edge)
              mon_error($sformatf(
                        "access %0d launched at edge %0d after acceptance, expected %0d",
                        mon_index,
                        longint'(sys_edge) - 1 - mon_accept_edge,
                        want.cycle
                        ));
          end
        end
        mon_index++;
      end
    end
    mon_running_seen = u_dut.u_ctrl.status.running;
    mon_active_seen = bist_active;
    mon_en_seen = u_dut.u_sram.u_model.A_BIST_EN;
    mon_done_seen = bist_done;
  end

  // The edge numbers of a run that ended normally, against the specification's timing.
  task automatic check_run_timing(input setup_t setup);
    longint unsigned accesses = access_count(setup, WORDS, WIDTH);
    longint signed   last = longint'(accesses) + 3 + longint'(pause_cycles(setup, WIDTH));
    check(mon_accept_edge >= 0, "acceptance edge not seen");
    check(mon_accesses == accesses, $sformatf(
          "%0d BIST accesses, formula gives %0d", mon_accesses, accesses));
    check(mon_active_rise - mon_accept_edge == 1, $sformatf(
          "bist_active rose at edge %0d, expected 1", mon_active_rise - mon_accept_edge));
    check(mon_en_rise - mon_accept_edge == 3, $sformatf(
          "A_BIST_EN rose at edge %0d, expected 3", mon_en_rise - mon_accept_edge));
    check(mon_first_launch - mon_accept_edge == 4, $sformatf(
          "first access at edge %0d, expected 4", mon_first_launch - mon_accept_edge));
    check(mon_last_launch - mon_accept_edge == last, $sformatf(
          "last access at edge %0d, expected %0d", mon_last_launch - mon_accept_edge, last));
    check(mon_en_fall - mon_accept_edge == last + 2, $sformatf(
          "A_BIST_EN fell at edge %0d, expected %0d", mon_en_fall - mon_accept_edge, last + 2));
    check(mon_active_fall - mon_accept_edge == last + 3, $sformatf(
          "bist_active fell at edge %0d, expected %0d", mon_active_fall - mon_accept_edge, last + 3
          ));
    check(mon_done_edge - mon_accept_edge == longint'(done_cycle(setup, WORDS, WIDTH)), $sformatf(
          "bist_done at edge %0d, expected %0d",
          mon_done_edge - mon_accept_edge,
          done_cycle(
              setup, WORDS, WIDTH
          )
          ));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Whole runs, checked against the reference model
  // ---------------------------------------------------------------------------------------------
  diag_t                   ref_diag;
  logic  [STATUS_BITS-1:0] last_result;
  logic  [  LONG_SCAN-1:0] last_setup_capture;

  // The diagnosis words of the setup capture and the status block against the reference.
  task automatic check_diagnosis(input setup_t setup, input logic [STATUS_BITS-1:0] want,
                                 input string what);
    logic [LONG_SCAN-1:0] captured;
    word_t full = width_mask(WIDTH);
    load_instr(OP_SETUP);
    scan_setup(pack_setup(setup), captured);
    last_setup_capture = captured;
    check(capture_status(captured) == want, $sformatf(
          "%s: MBIST_SETUP status %s, expected %s",
          what,
          status_text(
              capture_status(captured)
          ),
          status_text(
              want
          )
          ));
    if (unpack_status(want).error == ERR_NONE) begin
      word_t want_expected = (ref_diag.fail_count == 0) ? '0 : ref_diag.ff_expected & full;
      word_t want_read = (ref_diag.fail_count == 0) ? '0 : ref_diag.ff_read & full;
      check(capture_ff_expected(captured) == want_expected, $sformatf(
            "%s: FF_EXPECTED %h, expected %h", what, capture_ff_expected(captured), want_expected));
      check(capture_ff_read(captured) == want_read, $sformatf(
            "%s: FF_READ %h, expected %h", what, capture_ff_read(captured), want_read));
      check(
          capture_fail_map(captured) == (ref_diag.fail_map & full), $sformatf(
          "%s: FAIL_MAP %h, expected %h", what, capture_fail_map(captured), ref_diag.fail_map & full
          ));
    end
  endtask

  // A RUNBIST run of the given setup to its end, from a Run-Test/Idle start: every access, the
  // edge numbers, the RUNBIST result and the MBIST_SETUP diagnosis against the reference. The
  // caller has copied the memory into the reference and injected any fault on both.
  task automatic run_tap(input setup_t setup, input int unsigned max_tck = 0);
    logic [STATUS_BITS-1:0] want;
    int unsigned error = check_setup(setup, WIDTH);
    longint unsigned accesses_before = u_dut.u_sram.u_model.bist_reads +
        u_dut.u_sram.u_model.bist_writes;
    int unsigned limit = (max_tck != 0) ? max_tck : int'(rti_tck_needed(
        access_count(setup, WORDS, WIDTH) + pause_cycles(setup, WIDTH), sys_period, bfm.tck_period
    )) + 64;
    write_setup(setup);
    if (error == ERR_NONE) u_ref.execute(setup, ref_diag);
    else ref_diag = '{default: 0, first_fail_index: -1};
    expect_run(setup);
    start_toggle = ~start_toggle;
    want = pack_status(final_status(setup, WIDTH, ref_diag, 1'b1, start_toggle));
    load_instr(OP_RUNBIST);
    wait_result_done(limit);
    read_result(last_result);
    check(last_result == want, $sformatf(
          "RUNBIST result %s, expected %s", status_text(last_result), status_text(want)));
    if (error == ERR_NONE && !setup.stop_on_fail) check_run_timing(setup);
    if (error != ERR_NONE) begin
      check(u_dut.u_sram.u_model.bist_reads + u_dut.u_sram.u_model.bist_writes == accesses_before,
            "a refused setup touched the SRAM");
      check(mon_active_rise < 0, "bist_active rose for a refused setup");
    end
    if (error == ERR_NONE && setup.stop_on_fail)
      check(mon_accesses == ref_diag.launched, $sformatf(
            "stop on fail: %0d accesses launched, expected %0d", mon_accesses, ref_diag.launched));
    check(bist_done === 1'b1 && bist_pass === unpack_status(want).pass, $sformatf(
          "bist_done %b bist_pass %b after the run", bist_done, bist_pass));
    check_diagnosis(setup, want, "after RUNBIST");
    mon_armed = 1'b0;
  endtask

  // A core-started run (always the default setup), checked like run_tap through bist_done,
  // bist_pass and the MBIST_SETUP capture.
  task automatic run_core();
    setup_t setup = default_setup(WIDTH);
    logic [STATUS_BITS-1:0] want;
    u_ref.execute(setup, ref_diag);
    expect_run(setup);
    want = pack_status(final_status(setup, WIDTH, ref_diag, 1'b0, start_toggle));
    core_start_pulse();
    wait_bist_done(done_cycle(setup, WORDS, WIDTH) + 64);
    check(bist_pass === unpack_status(want).pass, $sformatf(
          "bist_pass %b, expected %b", bist_pass, unpack_status(want).pass));
    check_run_timing(setup);
    check_diagnosis(default_setup(WIDTH), want, "after a core run");
    mon_armed = 1'b0;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Test life cycle
  // ---------------------------------------------------------------------------------------------
  task automatic begin_test(input string tb, input string test,
                            input longint unsigned watchdog_cycles);
    tb_name = tb;
    test_name = test;
    bfm.fail_tag = {tb, ".", test};
    watchdog_limit = watchdog_cycles;
    watchdog_sys = 0;
    watchdog_tck = 0;
    watchdog_armed = 1'b1;
    bfm.tck_period = 40.0;
    bfm.trst_n = 1'b1;
    bfm.tms = 1'b1;
    por_pulse();
    bfm.reset_tms();
  endtask

  task automatic end_test();
    check(u_dut.u_sram.u_model.protocol_errors == 0, $sformatf(
          "%0d SRAM usage-rule errors", u_dut.u_sram.u_model.protocol_errors));
    check(mon_errors == 0, $sformatf("%0d monitor errors", mon_errors));
    if (checks == 0) fail("no check ran");
    watchdog_armed = 1'b0;
    $display("PASS %s.%s (%0d checks)", tb_name, test_name, checks);
  endtask

endmodule

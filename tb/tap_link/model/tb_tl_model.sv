`timescale 1ns / 1ps
// Self-test of the behavioural TAP model and its edge-level reference: three models of different
// IR lengths in a plain daisy chain, every TCK edge compared with the reference, and the scans'
// captured bits checked against values built from the parameters alone.
module tb_tl_model;
  import vc_pkg::*;
  import vc_tl_ref_tap_pkg::*;

  localparam int unsigned NUM_MODELS = 3;
  localparam int unsigned SCAN_W = 256;  // the BFM's MAX_SCAN
  localparam int unsigned WATCHDOG_TCK = 200_000;
  localparam int unsigned RANDOM_TICKS = 20_000;

  // Three TAPs: IR 3, 6 and 8 bits; the middle one has no IDCODE.
  localparam int unsigned IR_LEN_0 = 3;
  localparam int unsigned IR_LEN_1 = 6;
  localparam int unsigned IR_LEN_2 = 8;
  localparam logic [31:0] IDCODE_0 = 32'h1234_5677;
  localparam logic [31:0] IDCODE_2 = 32'h0BAD_C0DF;
  localparam logic [IR_LEN_0-1:0] IR_CAPTURE_0 = 3'b101;
  localparam logic [IR_LEN_1-1:0] IR_CAPTURE_1 = 6'b110001;
  localparam logic [IR_LEN_2-1:0] IR_CAPTURE_2 = 8'b0101_0101;
  localparam logic [IR_LEN_0-1:0] OP_DATA_0 = 3'b010;
  localparam logic [IR_LEN_1-1:0] OP_DATA_1 = 6'b000110;
  localparam logic [IR_LEN_2-1:0] OP_DATA_2 = 8'h3C;
  localparam int unsigned DATA_LEN_0 = 5;
  localparam int unsigned DATA_LEN_1 = 1;
  localparam int unsigned DATA_LEN_2 = 17;
  localparam logic [DATA_LEN_0-1:0] DATA_RESET_0 = 5'h13;
  localparam logic [DATA_LEN_1-1:0] DATA_RESET_1 = 1'b1;
  localparam logic [DATA_LEN_2-1:0] DATA_RESET_2 = 17'h1_2345;

  vc_jtag_bfm bfm ();

  logic [  NUM_MODELS:0] chain_tdi;
  logic [NUM_MODELS-1:0] model_tdo_oe;
  logic [NUM_MODELS-1:0] unused_ext;

  assign chain_tdi[0] = bfm.tdi;
  assign bfm.tdo = chain_tdi[NUM_MODELS];
  assign bfm.tdo_oe = model_tdo_oe[NUM_MODELS-1];

  vc_tl_tap_model #(
      .IR_LEN    (IR_LEN_0),
      .IDCODE    (IDCODE_0),
      .IR_CAPTURE(IR_CAPTURE_0),
      .OP_IDCODE (3'b001),
      .OP_DATA   (OP_DATA_0),
      .DATA_LEN  (DATA_LEN_0),
      .DATA_RESET(DATA_RESET_0)
  ) u_model_0 (
      .tck                 (bfm.tck),
      .tms                 (bfm.tms),
      .tdi                 (chain_tdi[0]),
      .trst_n              (bfm.trst_n),
      .tdo                 (chain_tdi[1]),
      .tdo_oe              (model_tdo_oe[0]),
      .ext_select          (unused_ext[0]),
      .ext_tdi             (),
      .ext_capture_dr      (),
      .ext_shift_dr        (),
      .ext_update_dr       (),
      .ext_run_test_idle   (),
      .ext_test_logic_reset(),
      .ext_tdo             (1'b0)
  );

  vc_tl_tap_model #(
      .IR_LEN    (IR_LEN_1),
      .HAS_IDCODE(1'b0),
      .IR_CAPTURE(IR_CAPTURE_1),
      .OP_IDCODE (6'b000001),
      .OP_DATA   (OP_DATA_1),
      .DATA_LEN  (DATA_LEN_1),
      .DATA_RESET(DATA_RESET_1)
  ) u_model_1 (
      .tck                 (bfm.tck),
      .tms                 (bfm.tms),
      .tdi                 (chain_tdi[1]),
      .trst_n              (bfm.trst_n),
      .tdo                 (chain_tdi[2]),
      .tdo_oe              (model_tdo_oe[1]),
      .ext_select          (unused_ext[1]),
      .ext_tdi             (),
      .ext_capture_dr      (),
      .ext_shift_dr        (),
      .ext_update_dr       (),
      .ext_run_test_idle   (),
      .ext_test_logic_reset(),
      .ext_tdo             (1'b0)
  );

  vc_tl_tap_model #(
      .IR_LEN    (IR_LEN_2),
      .IDCODE    (IDCODE_2),
      .IR_CAPTURE(IR_CAPTURE_2),
      .OP_IDCODE (8'hFE),
      .OP_DATA   (OP_DATA_2),
      .DATA_LEN  (DATA_LEN_2),
      .DATA_RESET(DATA_RESET_2)
  ) u_model_2 (
      .tck                 (bfm.tck),
      .tms                 (bfm.tms),
      .tdi                 (chain_tdi[2]),
      .trst_n              (bfm.trst_n),
      .tdo                 (chain_tdi[3]),
      .tdo_oe              (model_tdo_oe[2]),
      .ext_select          (unused_ext[2]),
      .ext_tdi             (),
      .ext_capture_dr      (),
      .ext_shift_dr        (),
      .ext_update_dr       (),
      .ext_run_test_idle   (),
      .ext_test_logic_reset(),
      .ext_tdo             (1'b0)
  );

  // ---------------------------------------------------------------------------------------------
  // Edge-level reference of the same chain
  // ---------------------------------------------------------------------------------------------
  vc_tl_ref_tap ref_tap[NUM_MODELS];
  bit ref_valid = 1'b0;
  longint unsigned edge_checks = 0;
  string test_name = "none";

  function automatic void fail(input string reason);
    $display("FAIL tb_tl_model.%s: %s at %0t", test_name, reason, $time);
    $fatal(1);
  endfunction

  function automatic tl_tap_cfg_t make_cfg(input int unsigned ir_len, input bit has_idcode,
                                           input logic [31:0] idcode, input tl_ir_t ir_capture,
                                           input tl_ir_t op_idcode, input tl_ir_t op_data,
                                           input int unsigned data_len, input tl_data_t data_reset);
    tl_tap_cfg_t cfg;
    cfg.ir_len = ir_len;
    cfg.has_idcode = has_idcode;
    cfg.idcode = idcode;
    cfg.ir_capture = ir_capture;
    cfg.op_idcode = op_idcode;
    cfg.has_data = 1'b1;
    cfg.op_data = op_data;
    cfg.data_len = data_len;
    cfg.data_reset = data_reset;
    cfg.has_ext = 1'b0;
    cfg.op_ext = '0;
    return cfg;
  endfunction

  initial begin
    ref_tap[0] = new(
        make_cfg(
            IR_LEN_0,
            1'b1,
            IDCODE_0,
            tl_ir_t'(IR_CAPTURE_0),
            tl_ir_t'(3'b001),
            tl_ir_t'(OP_DATA_0),
            DATA_LEN_0,
            tl_data_t'(DATA_RESET_0)
        )
    );
    ref_tap[1] = new(
        make_cfg(
            IR_LEN_1,
            1'b0,
            32'h0,
            tl_ir_t'(IR_CAPTURE_1),
            tl_ir_t'(6'b000001),
            tl_ir_t'(OP_DATA_1),
            DATA_LEN_1,
            tl_data_t'(DATA_RESET_1)
        )
    );
    ref_tap[2] = new(
        make_cfg(
            IR_LEN_2,
            1'b1,
            IDCODE_2,
            tl_ir_t'(IR_CAPTURE_2),
            tl_ir_t'(8'hFE),
            tl_ir_t'(OP_DATA_2),
            DATA_LEN_2,
            tl_data_t'(DATA_RESET_2)
        )
    );
  end

  int unsigned trst_count = 0;
  always @(negedge bfm.trst_n) begin
    foreach (ref_tap[index]) ref_tap[index].async_reset();
    ref_valid = 1'b1;
    trst_count++;
  end

  function automatic void compare_model(input int index, input tap_state_e state, input logic tdo,
                                        input logic tdo_oe, input tl_ir_t ir,
                                        input tl_data_t data_update, input bit with_state);
    if (with_state && state !== ref_tap[index].state)
      fail($sformatf(
           "model %0d state %s, reference %s", index, state.name(), ref_tap[index].state.name()));
    if (!with_state) begin
      if (tdo !== ref_tap[index].tdo || tdo_oe !== ref_tap[index].tdo_oe)
        fail($sformatf(
             "model %0d tdo/oe %b%b, reference %b%b",
             index,
             tdo,
             tdo_oe,
             ref_tap[index].tdo,
             ref_tap[index].tdo_oe
             ));
      if (ir !== ref_tap[index].ir)
        fail($sformatf("model %0d IR %h, reference %h", index, ir, ref_tap[index].ir));
      if (data_update !== ref_tap[index].data_update)
        fail($sformatf(
             "model %0d data %h, reference %h", index, data_update, ref_tap[index].data_update));
    end
  endfunction

  function automatic void compare_all(input bit with_state);
    compare_model(0, u_model_0.state, chain_tdi[1], model_tdo_oe[0], tl_ir_t'(u_model_0.ir),
                  tl_data_t'(u_model_0.data_update), with_state);
    compare_model(1, u_model_1.state, chain_tdi[2], model_tdo_oe[1], tl_ir_t'(u_model_1.ir),
                  tl_data_t'(u_model_1.data_update), with_state);
    compare_model(2, u_model_2.state, chain_tdi[3], model_tdo_oe[2], tl_ir_t'(u_model_2.ir),
                  tl_data_t'(u_model_2.data_update), with_state);
    edge_checks++;
  endfunction

  // Outputs of the falling edge are compared at the next rising edge, the state at the falling
  // edge; each chain stage takes its TDI from the previous reference stage's TDO.
  always @(posedge bfm.tck) begin
    if (ref_valid && bfm.trst_n === 1'b1) begin
      logic stage_tdi;
      compare_all(1'b0);
      stage_tdi = bfm.tdi;
      foreach (ref_tap[index]) begin
        logic next_tdi;
        next_tdi = ref_tap[index].tdo;
        ref_tap[index].rise(bfm.tms, stage_tdi);
        stage_tdi = next_tdi;
      end
    end
  end

  always @(negedge bfm.tck) begin
    if (ref_valid && bfm.trst_n === 1'b1) begin
      compare_all(1'b1);
      foreach (ref_tap[index]) ref_tap[index].fall(1'b0);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Scan helpers and tests
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned IR_TOTAL = IR_LEN_0 + IR_LEN_1 + IR_LEN_2;

  // Chain order from TDO: model 2 is nearest TDO, so its bits come out first.
  function automatic logic [SCAN_W-1:0] ir_word(input logic [IR_LEN_0-1:0] ir_0,
                                                input logic [IR_LEN_1-1:0] ir_1,
                                                input logic [IR_LEN_2-1:0] ir_2);
    return SCAN_W'({ir_0, ir_1, ir_2});
  endfunction

  task automatic check_scan(input string what, input logic [SCAN_W-1:0] got,
                            input logic [SCAN_W-1:0] want, input int unsigned len);
    for (int unsigned bit_index = 0; bit_index < len; bit_index++) begin
      if (got[bit_index] !== want[bit_index])
        fail($sformatf(
             "%s: bit %0d is %b, expected %b (got %h, expected %h)",
             what,
             bit_index,
             got[bit_index],
             want[bit_index],
             got,
             want
             ));
    end
  endtask

  task automatic test_idcode_chain();
    logic [SCAN_W-1:0] captured;
    logic [SCAN_W-1:0] want;
    // After reset: IDCODE, BYPASS (no IDCODE), IDCODE; then the shifted-in pattern.
    bfm.shift_dr(SCAN_W'(16'hA5C3), 32 + 1 + 32 + 16, captured);
    want = SCAN_W'({16'hA5C3, IDCODE_0, 1'b0, IDCODE_2});
    check_scan("IDCODE chain after TRST*", captured, want, 32 + 1 + 32 + 16);
    bfm.reset_tms();
    bfm.shift_dr(SCAN_W'(0), 65, captured);
    check_scan("IDCODE chain after Test-Logic-Reset", captured, SCAN_W'({IDCODE_0, 1'b0, IDCODE_2}),
               65);
  endtask

  task automatic test_ir_capture();
    logic [SCAN_W-1:0] captured;
    logic [SCAN_W-1:0] all_bypass;
    all_bypass = ir_word('1, '1, '1);
    bfm.shift_ir(all_bypass, IR_TOTAL, captured);
    check_scan("IR capture", captured, ir_word(IR_CAPTURE_0, IR_CAPTURE_1, IR_CAPTURE_2), IR_TOTAL);
    // Eight pattern bits pushed through the IR chain come out after its capture bits; the
    // IR ends holding all ones.
    bfm.shift_ir((all_bypass << 8) | SCAN_W'(8'h96), IR_TOTAL + 8, captured);
    check_scan("IR pass-through", captured, ir_word(IR_CAPTURE_0, IR_CAPTURE_1, IR_CAPTURE_2
               ) | (SCAN_W'(8'h96) << IR_TOTAL), IR_TOTAL + 8);
    // Three one-bit BYPASS registers between TDI and TDO.
    bfm.shift_dr(SCAN_W'(32'hDEAD_BEEF), 35, captured);
    check_scan("BYPASS chain", captured, SCAN_W'({32'hDEAD_BEEF, 3'b000}), 35);
  endtask

  task automatic test_data_rw();
    logic [SCAN_W-1:0] captured;
    logic [DATA_LEN_0-1:0] value_0;
    logic [DATA_LEN_1-1:0] value_1;
    logic [DATA_LEN_2-1:0] value_2;
    bfm.shift_ir(ir_word(OP_DATA_0, OP_DATA_1, OP_DATA_2), IR_TOTAL, captured);
    value_0 = DATA_RESET_0;
    value_1 = DATA_RESET_1;
    value_2 = DATA_RESET_2;
    for (int round = 0; round < 6; round++) begin
      logic [DATA_LEN_0-1:0] next_0;
      logic [DATA_LEN_1-1:0] next_1;
      logic [DATA_LEN_2-1:0] next_2;
      next_0 = DATA_LEN_0'($urandom);
      next_1 = DATA_LEN_1'($urandom);
      next_2 = DATA_LEN_2'($urandom);
      bfm.shift_dr(SCAN_W'({next_0, next_1, next_2}), DATA_LEN_0 + DATA_LEN_1 + DATA_LEN_2,
                   captured);
      check_scan($sformatf("data registers, round %0d", round), captured, SCAN_W'({
                 value_0, value_1, value_2}), DATA_LEN_0 + DATA_LEN_1 + DATA_LEN_2);
      value_0 = next_0;
      value_1 = next_1;
      value_2 = next_2;
    end
    // Test-Logic-Reset restores the reset values and IDCODE.
    bfm.reset_tms();
    bfm.shift_ir(ir_word(OP_DATA_0, OP_DATA_1, OP_DATA_2), IR_TOTAL, captured);
    bfm.shift_dr(SCAN_W'(0), DATA_LEN_0 + DATA_LEN_1 + DATA_LEN_2, captured);
    check_scan("data registers after Test-Logic-Reset", captured, SCAN_W'({
               DATA_RESET_0, DATA_RESET_1, DATA_RESET_2}), DATA_LEN_0 + DATA_LEN_1 + DATA_LEN_2);
  endtask

  task automatic test_trst_every_state();
    logic [SCAN_W-1:0] captured;
    for (int target_index = 0; target_index < 16; target_index++) begin
      tap_state_e target;
      target = tap_state_e'(target_index);
      bfm.goto_state(target);
      bfm.trst_pulse();
      if (u_model_0.state != TAP_TEST_LOGIC_RESET || u_model_2.state != TAP_TEST_LOGIC_RESET)
        fail($sformatf("TRST* in %s left a model outside Test-Logic-Reset", target.name()));
      bfm.shift_dr(SCAN_W'(0), 65, captured);
      check_scan($sformatf("IDCODE chain after TRST* in %s", target.name()), captured, SCAN_W'({
                 IDCODE_0, 1'b0, IDCODE_2}), 65);
    end
  endtask

  // Random TMS and TDI, every edge against the reference; TRST* now and then.
  task automatic test_random();
    for (int unsigned tick_index = 0; tick_index < RANDOM_TICKS; tick_index++) begin
      if ($urandom_range(0, 999) == 0) bfm.trst_pulse();
      bfm.tick(logic'($urandom_range(0, 2) == 0), logic'($urandom_range(0, 1)));
    end
  endtask

  longint unsigned tck_at_start;
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    bfm.fail_tag = {"tb_tl_model.", test_name};
    #1;
    bfm.trst_pulse();
    tck_at_start = bfm.tck_count;
    case (test_name)
      "idcode_chain":     test_idcode_chain();
      "ir_capture":       test_ir_capture();
      "data_rw":          test_data_rw();
      "trst_every_state": test_trst_every_state();
      "random":           test_random();
      default:            fail("no such test");
    endcase
    // Two comparisons per TCK; the last falling edge's runs after this point, and a TRST* that
    // the BFM asserts at the time of a falling edge may skip that edge's comparison.
    if (edge_checks + 1 + trst_count < 2 * (bfm.tck_count - tck_at_start))
      fail($sformatf(
           "only %0d edge comparisons over %0d TCK, %0d TRST*",
           edge_checks,
           bfm.tck_count - tck_at_start,
           trst_count
           ));
    $display("PASS tb_tl_model.%s", test_name);
    $finish;
  end

  // Cycle watchdog.
  always @(posedge bfm.tck) begin
    if (bfm.tck_count > WATCHDOG_TCK) fail($sformatf("watchdog: %0d TCK exceeded", WATCHDOG_TCK));
  end

endmodule

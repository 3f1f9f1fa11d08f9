// vestige-clamp top: IEEE 1149.1 test access block with test-mode persistence,
// INIT_DATA, the INIT_RUN engine and the IC_RESET pulse generator.
// Flat ports; only unit wiring, the DR mux and the falling-edge TDO live here.
module vestige_clamp
  import vc_pkg::*;
#(
    parameter int unsigned NUM_PINS = NUM_PINS_DEFAULT,
    parameter int unsigned PINS_PER_CTRL = PINS_PER_CTRL_DEFAULT,
    localparam int unsigned NUM_GROUPS = (NUM_PINS + PINS_PER_CTRL - 1) / PINS_PER_CTRL,
    parameter int unsigned CMD_DEPTH = CMD_DEPTH_DEFAULT,
    parameter int unsigned RST_CYCLES = RST_CYCLES_DEFAULT,
    parameter int unsigned IR_LEN = IR_LEN_DEFAULT,
    parameter logic [31:0] IDCODE_VALUE = IDCODE_DEFAULT,
    parameter int unsigned NUM_FIELDS = NUM_FIELDS_DEFAULT,
    parameter logic [NUM_FIELDS*FIELD_W-1:0] FIELD_RESET =
        (NUM_FIELDS * FIELD_W)'(FIELD_RESET_DEFAULT),
    parameter logic CTRL_PRESET = 1'b0,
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
    // Test access port
    input  logic                          tck,
    input  logic                          tms,
    input  logic                          tdi,
    input  logic                          trst_n,
    output logic                          tdo,
    output logic                          tdo_oe,
    // Power-on reset and system clock
    input  logic                          por_n,
    input  logic                          sys_clk,
    // Pads
    input  logic [          NUM_PINS-1:0] pad_in,
    output logic [          NUM_PINS-1:0] pad_out,
    output logic [          NUM_PINS-1:0] pad_oe,
    // Core side of the pads
    input  logic [          NUM_PINS-1:0] core_out,
    input  logic [        NUM_GROUPS-1:0] core_oe,
    output logic [          NUM_PINS-1:0] core_in,
    // System-clock outputs
    output logic                          ic_reset_n,
    output logic                          sys_persist,
    output logic                          sys_test_mode,
    output logic [NUM_FIELDS*FIELD_W-1:0] sys_fields,
    // Extension port for companion blocks
    output logic [         EXT_COUNT-1:0] ext_select,
    input  logic [         EXT_COUNT-1:0] ext_tdo,
    output logic                          ext_tdi,
    output logic                          ext_capture_dr,
    output logic                          ext_shift_dr,
    output logic                          ext_update_dr,
    output logic                          ext_run_test_idle,
    output logic                          ext_test_logic_reset
);

  // ------------------------------------------------------------------
  // Parameter legality (opcodes are checked in vc_decode)
  // ------------------------------------------------------------------
  if (NUM_PINS < 1 || NUM_PINS > MAX_PINS) begin : g_bad_num_pins
    $error("NUM_PINS must be 1..%0d", MAX_PINS);
  end
  if (PINS_PER_CTRL < 1 || PINS_PER_CTRL > MAX_PINS_PER_CTRL) begin : g_bad_pins_per_ctrl
    $error("PINS_PER_CTRL must be 1..%0d", MAX_PINS_PER_CTRL);
  end
  if (NUM_GROUPS > MAX_GROUPS) begin : g_bad_num_groups
    $error("NUM_GROUPS = ceil(NUM_PINS / PINS_PER_CTRL) must be at most %0d", MAX_GROUPS);
  end
  if (CMD_DEPTH < MIN_CMD_DEPTH || CMD_DEPTH > MAX_CMD_DEPTH) begin : g_bad_cmd_depth
    $error("CMD_DEPTH must be %0d..%0d", MIN_CMD_DEPTH, MAX_CMD_DEPTH);
  end
  if (RST_CYCLES < 1 || RST_CYCLES > MAX_RST_CYCLES) begin : g_bad_rst_cycles
    $error("RST_CYCLES must be 1..%0d", MAX_RST_CYCLES);
  end
  if (NUM_FIELDS < 1 || NUM_FIELDS > MAX_FIELDS) begin : g_bad_num_fields
    $error("NUM_FIELDS must be 1..%0d", MAX_FIELDS);
  end
  if (EXT_COUNT < 1 || EXT_COUNT > MAX_EXT) begin : g_bad_ext_count
    $error("EXT_COUNT must be 1..%0d", MAX_EXT);
  end

  // ------------------------------------------------------------------
  // Unit interconnect
  // ------------------------------------------------------------------
  vc_tap_if tap_bus ();
  vc_pin_ctrl_if pin_ctrl ();
  vc_drive_if drive ();
  vc_prog_if prog ();
  vc_rst_req_if rst_req ();

  logic                          tck_rst_n;
  logic                          sys_rst_n;
  logic                          ir_tdo;
  logic                          bypass_tdo;
  logic                          idcode_tdo;
  logic                          bsr_tdo;
  logic                          init_data_tdo;
  logic                          status_tdo;
  logic                          engine_busy;
  logic                          engine_error;
  logic [NUM_FIELDS*FIELD_W-1:0] fields;
  logic                          dr_tdo;
  logic                          ext_tdo_sel;
  logic                          core_isolate;

  vc_tap #(
      .IR_LEN           (IR_LEN),
      .IDCODE_VALUE     (IDCODE_VALUE),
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
  ) u_tap (
      .tck            (tck),
      .tms            (tms),
      .tdi            (tdi),
      .trst_n         (trst_n),
      .por_n          (por_n),
      .tck_rst_n      (tck_rst_n),
      .tap            (tap_bus.tap),
      .ir_persist     (pin_ctrl.persist),
      .ir_engine_busy (engine_busy),
      .ir_engine_error(engine_error),
      .ir_tdo         (ir_tdo),
      .bypass_tdo     (bypass_tdo),
      .idcode_tdo     (idcode_tdo)
  );

  // A configuration with fewer fields has no CORE_CTRL field and so no
  // core-input isolation.
  if (NUM_FIELDS > FIELD_CORE_CTRL) begin : g_isolate
    assign core_isolate = fields[FIELD_CORE_CTRL*FIELD_W+CORE_CTRL_ISOLATE_BIT];
  end else begin : g_no_isolate
    assign core_isolate = 1'b0;
  end

  vc_tpc u_tpc (
      .tck      (tck),
      .tck_rst_n(tck_rst_n),
      .tap      (tap_bus.client),
      .iso      (core_isolate),
      .pins     (pin_ctrl.tpc)
  );

  vc_bsr #(
      .NUM_PINS     (NUM_PINS),
      .PINS_PER_CTRL(PINS_PER_CTRL),
      .NUM_GROUPS   (NUM_GROUPS),
      .CTRL_PRESET  (CTRL_PRESET)
  ) u_bsr (
      .tck     (tck),
      .tap     (tap_bus.client),
      .pins    (pin_ctrl.bsr),
      .drive   (drive.bsr),
      .pad_in  (pad_in),
      .pad_out (pad_out),
      .pad_oe  (pad_oe),
      .core_out(core_out),
      .core_oe (core_oe),
      .core_in (core_in),
      .tdo     (bsr_tdo)
  );

  vc_init_data #(
      .NUM_FIELDS (NUM_FIELDS),
      .FIELD_RESET(FIELD_RESET),
      .CMD_DEPTH  (CMD_DEPTH)
  ) u_init_data (
      .tck      (tck),
      .tck_rst_n(tck_rst_n),
      .por_n    (por_n),
      .tap      (tap_bus.client),
      .prog     (prog.init_data),
      .fields   (fields),
      .tdo      (init_data_tdo)
  );

  vc_engine #(
      .NUM_PINS     (NUM_PINS),
      .PINS_PER_CTRL(PINS_PER_CTRL),
      .NUM_GROUPS   (NUM_GROUPS),
      .NUM_FIELDS   (NUM_FIELDS),
      .CMD_DEPTH    (CMD_DEPTH)
  ) u_engine (
      .tck      (tck),
      .tck_rst_n(tck_rst_n),
      .tap      (tap_bus.client),
      .prog     (prog.engine),
      .drive    (drive.engine),
      .rst_req  (rst_req.engine),
      .pad_in   (pad_in),
      .busy     (engine_busy),
      .error    (engine_error),
      .tdo      (status_tdo)
  );

  vc_reset_sync u_sys_reset_sync (
      .clk   (sys_clk),
      .arst_n(por_n),
      .rst_n (sys_rst_n)
  );

  vc_rstgen #(
      .RST_CYCLES(RST_CYCLES)
  ) u_rstgen (
      .tck       (tck),
      .por_n     (por_n),
      .sys_clk   (sys_clk),
      .sys_rst_n (sys_rst_n),
      .tap       (tap_bus.client),
      .rst_req   (rst_req.rstgen),
      .ic_reset_n(ic_reset_n)
  );

  vc_sys_sync #(
      .NUM_FIELDS (NUM_FIELDS),
      .FIELD_RESET(FIELD_RESET)
  ) u_sys_sync (
      .tck          (tck),
      .tck_rst_n    (tck_rst_n),
      .por_n        (por_n),
      .sys_clk      (sys_clk),
      .sys_rst_n    (sys_rst_n),
      .pins         (pin_ctrl.monitor),
      .fields       (fields),
      .sys_persist  (sys_persist),
      .sys_test_mode(sys_test_mode),
      .sys_fields   (sys_fields)
  );

  // ------------------------------------------------------------------
  // Extension port: the companion block's DR is in the scan path only while
  // its instruction is current.
  // ------------------------------------------------------------------
  for (genvar ext = 0; ext < EXT_COUNT; ext++) begin : g_ext_select
    assign ext_select[ext] = (tap_bus.cur.dr_sel == DR_EXT)
                           && (tap_bus.cur.ext_index == EXT_IDX_W'(ext));
  end

  always_comb begin
    ext_tdo_sel = 1'b0;
    for (int ext = 0; ext < EXT_COUNT; ext++) begin
      if (ext_select[ext]) begin
        ext_tdo_sel = ext_tdo[ext];
      end
    end
  end

  assign ext_tdi = tap_bus.tdi;
  assign ext_capture_dr = tap_bus.capture_dr;
  assign ext_shift_dr = tap_bus.shift_dr;
  assign ext_update_dr = tap_bus.update_dr;
  assign ext_run_test_idle = tap_bus.run_test_idle;
  assign ext_test_logic_reset = tap_bus.test_logic_reset;

  // ------------------------------------------------------------------
  // DR mux and TDO: TDO and its enable change on the falling edge (1149.1)
  // ------------------------------------------------------------------
  always_comb begin
    unique case (tap_bus.cur.dr_sel)
      DR_IDCODE:        dr_tdo = idcode_tdo;
      DR_BSR:           dr_tdo = bsr_tdo;
      DR_INIT_DATA:     dr_tdo = init_data_tdo;
      DR_ENGINE_STATUS: dr_tdo = status_tdo;
      DR_EXT:           dr_tdo = ext_tdo_sel;
      default:          dr_tdo = bypass_tdo;
    endcase
  end

  always_ff @(negedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      tdo    <= 1'b0;
      tdo_oe <= 1'b0;
    end else begin
      tdo_oe <= tap_bus.shift_ir | tap_bus.shift_dr;
      if (tap_bus.shift_ir) begin
        tdo <= ir_tdo;
      end else if (tap_bus.shift_dr) begin
        tdo <= dr_tdo;
      end
    end
  end

endmodule

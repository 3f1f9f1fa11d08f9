// OpenOCD peer bench of vc_tap_link: vestige_clamp with TAP_LINK as its extension instruction,
// vc_tap_link on the extension port and four TAP models behind it, the chip TAP driven over
// remote_bitbang by OpenOCD through the project's DPI server (loopback only).
`timescale 1ns / 1ps
module tb_tl_openocd;
  import vc_pkg::*;
  import vc_tl_bench_cfg_pkg::*;

  localparam int unsigned N_TAPS = 4;
  localparam int unsigned NUM_PINS = NUM_PINS_DEFAULT;
  localparam int unsigned NUM_GROUPS = num_groups(NUM_PINS_DEFAULT, PINS_PER_CTRL_DEFAULT);
  localparam int unsigned NUM_FIELDS = NUM_FIELDS_DEFAULT;
  localparam int unsigned IR_LEN = IR_LEN_DEFAULT;
  // TAP_LINK on the default extension opcode, pins on system logic (its specification's choice).
  localparam logic [IR_LEN-1:0] OP_TAP_LINK = IR_LEN'(OP_EXT0_DEFAULT);
  // TAP 2 is disabled by the chip in the disabled_tap test.
  localparam int unsigned DISABLED_TAP = 2;

  // One remote_bitbang write lasts half a TCK period: TCK 25 MHz, sys_clk 50 MHz.
  localparam time HALF_TCK = 20ns;
  localparam time HALF_SYS_CLK = 10ns;
  localparam int unsigned POR_SYS_CYCLES = 8;
  // Cycle watchdog: the longest test takes about 5,000 TCK cycles.
  localparam int DEFAULT_MAX_TCK = 200_000;
  localparam int ACCEPT_TIMEOUT_MS = 60_000;
  localparam int READ_TIMEOUT_MS = 60_000;

  import "DPI-C" function int vc_rbb_open(
    input string port_file,
    input int accept_timeout_ms,
    input int read_timeout_ms
  );
  import "DPI-C" function int vc_rbb_getc();
  import "DPI-C" function int vc_rbb_putc(input int value);
  import "DPI-C" function void vc_rbb_close();

  logic                          tck;
  logic                          tms;
  logic                          tdi;
  logic                          trst_n;
  logic                          tdo;
  logic                          tdo_oe;
  logic                          por_n;
  logic                          sys_clk;
  logic [          NUM_PINS-1:0] pad_in;
  logic [          NUM_PINS-1:0] pad_out;
  logic [          NUM_PINS-1:0] pad_oe;
  logic [          NUM_PINS-1:0] core_in;
  logic                          ic_reset_n;
  logic                          sys_persist;
  logic                          sys_test_mode;
  logic [NUM_FIELDS*FIELD_W-1:0] sys_fields;
  logic                          ext_select;
  logic                          ext_tdi;
  logic                          ext_capture_dr;
  logic                          ext_shift_dr;
  logic                          ext_update_dr;
  logic                          ext_run_test_idle;
  logic                          ext_test_logic_reset;
  logic                          ext_tdo;
  logic                          vc_tdo;
  logic                          vc_tdo_oe;
  logic                          tdo_line;
  logic [            N_TAPS-1:0] tap_tms;
  logic [            N_TAPS-1:0] tap_tdi;
  logic [            N_TAPS-1:0] tap_trst_n;
  logic [            N_TAPS-1:0] tap_tdo;
  logic [            N_TAPS-1:0] tap_tdo_oe;
  logic [            N_TAPS-1:0] tap_enable;

  // Pads read back their own drive; TDO has a pull-up while its driver is off.
  assign pad_in   = pad_oe & pad_out;
  assign tdo_line = tdo_oe ? tdo : 1'b1;

  vestige_clamp u_clamp (
      .tck                 (tck),
      .tms                 (tms),
      .tdi                 (tdi),
      .trst_n              (trst_n),
      .tdo                 (vc_tdo),
      .tdo_oe              (vc_tdo_oe),
      .por_n               (por_n),
      .sys_clk             (sys_clk),
      .pad_in              (pad_in),
      .pad_out             (pad_out),
      .pad_oe              (pad_oe),
      .core_out            ('0),
      .core_oe             ('0),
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
      .tck                 (tck),
      .tms                 (tms),
      .tdi                 (tdi),
      .trst_n              (trst_n),
      .tdo                 (tdo),
      .tdo_oe              (tdo_oe),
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
        .tck                 (tck),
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
  end

  initial sys_clk = 1'b0;
  always #(HALF_SYS_CLK) sys_clk = ~sys_clk;

  string test_name;
  string port_file;
  int    max_tck;
  int    tck_rises;
  int    command;
  int    open_status;

  task automatic fail(input string reason);
    $display("FAIL tb_tl_openocd.%s: %s", test_name, reason);
    vc_rbb_close();
    $fatal(1);
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("RBB_MAX_TCK=%d", max_tck)) max_tck = DEFAULT_MAX_TCK;
    if (!$value$plusargs("RBB_PORT_FILE=%s", port_file)) fail("no +RBB_PORT_FILE given");
    // The chip disables one TAP in this test; the script expects it.
    tap_enable = '1;
    if (test_name == "disabled_tap") tap_enable[DISABLED_TAP] = 1'b0;
    // POR falls after time zero: asynchronously reset flops act on its edge.
    por_n = 1'b1;
    trst_n = 1'b1;
    tck = 1'b0;
    tms = 1'b1;
    tdi = 1'b0;
    tck_rises = 0;
    #(HALF_SYS_CLK);
    por_n = 1'b0;
    repeat (POR_SYS_CYCLES) @(posedge sys_clk);
    por_n = 1'b1;
    repeat (POR_SYS_CYCLES) @(posedge sys_clk);
    open_status = vc_rbb_open(port_file, ACCEPT_TIMEOUT_MS, READ_TIMEOUT_MS);
    if (open_status != 0) fail($sformatf("remote_bitbang server did not start (%0d)", open_status));
    $display("RBB: client connected");
    forever begin
      command = vc_rbb_getc();
      if (command < 0 || command == "Q") break;
      case (command)
        "0", "1", "2", "3", "4", "5", "6", "7": begin
          if (command[2] && !tck) tck_rises++;
          tck = command[2];
          tms = command[1];
          tdi = command[0];
          #(HALF_TCK);
        end
        "R": begin
          if (vc_rbb_putc(tdo_line ? "1" : "0") != 0) fail("reply to OpenOCD failed");
        end
        // Reset r/s/t/u: bit 1 asserts TRST*, bit 0 asserts SRST, taken as POR.
        "r", "s", "t", "u": begin
          trst_n = ((command - "r") & 2) == 0;
          por_n  = ((command - "r") & 1) == 0;
          #(HALF_TCK);
        end
        "B", "b": ;
        default:  fail($sformatf("unknown remote_bitbang command 0x%02h", command));
      endcase
      if (tck_rises > max_tck) fail($sformatf("cycle watchdog: over %0d TCK cycles", max_tck));
    end
    $display("RBB: session closed after %0d TCK cycles", tck_rises);
    vc_rbb_close();
    $finish;
  end

endmodule

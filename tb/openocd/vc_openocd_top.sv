// OpenOCD peer bench: vestige_clamp with fixed core-side and board patterns,
// its TAP driven over remote_bitbang by OpenOCD through the DPI server.
`timescale 1ns / 1ps
module vc_openocd_top;
  import vc_pkg::*;

  localparam int unsigned NUM_PINS = NUM_PINS_DEFAULT;
  localparam int unsigned NUM_GROUPS = num_groups(NUM_PINS_DEFAULT, PINS_PER_CTRL_DEFAULT);
  localparam int unsigned NUM_FIELDS = NUM_FIELDS_DEFAULT;
  localparam int unsigned EXT_COUNT = EXT_COUNT_DEFAULT;

  // Fixed patterns; the OpenOCD script holds the same three values.
  localparam logic [NUM_PINS-1:0] CORE_OUT_PATTERN = 32'h5A3C_96E1;
  localparam logic [NUM_GROUPS-1:0] CORE_OE_PATTERN = 4'b0101;
  localparam logic [NUM_PINS-1:0] BOARD_PATTERN = 32'hC3A5_0F69;
  // The board's reset supervisor flips a status line at every IC_RESET pulse
  // and feeds it back on this pin, so a boundary scan can count the pulses.
  localparam int unsigned RESET_SENSE_PIN = 31;

  // One remote_bitbang write lasts half a TCK period: TCK 25 MHz, sys_clk 50 MHz.
  localparam time HALF_TCK = 20ns;
  localparam time HALF_SYS_CLK = 10ns;
  localparam int unsigned POR_SYS_CYCLES = 8;
  // Cycle watchdog: the longest test takes about 3,000 TCK cycles.
  localparam int DEFAULT_MAX_TCK = 100_000;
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
  logic [         EXT_COUNT-1:0] ext_select;
  logic                          ext_tdi;
  logic                          ext_capture_dr;
  logic                          ext_shift_dr;
  logic                          ext_update_dr;
  logic                          ext_run_test_idle;
  logic                          ext_test_logic_reset;
  logic                          tdo_line;
  logic                          reset_sense;
  logic [          NUM_PINS-1:0] board_in;

  // The board: a driven pad reads back its own output, an undriven one reads
  // the board pattern, the reset-sense pin flipped by each IC_RESET pulse; TDO
  // has a pull-up while its driver is off.
  always @(negedge ic_reset_n or negedge por_n) begin
    if (!por_n) reset_sense <= 1'b0;
    else reset_sense <= !reset_sense;
  end
  always_comb begin
    board_in = BOARD_PATTERN;
    board_in[RESET_SENSE_PIN] = BOARD_PATTERN[RESET_SENSE_PIN] ^ reset_sense;
  end
  assign pad_in   = (pad_oe & pad_out) | (~pad_oe & board_in);
  assign tdo_line = tdo_oe ? tdo : 1'b1;

  vestige_clamp u_dut (
      .tck                 (tck),
      .tms                 (tms),
      .tdi                 (tdi),
      .trst_n              (trst_n),
      .tdo                 (tdo),
      .tdo_oe              (tdo_oe),
      .por_n               (por_n),
      .sys_clk             (sys_clk),
      .pad_in              (pad_in),
      .pad_out             (pad_out),
      .pad_oe              (pad_oe),
      .core_out            (CORE_OUT_PATTERN),
      .core_oe             (CORE_OE_PATTERN),
      .core_in             (core_in),
      .ic_reset_n          (ic_reset_n),
      .sys_persist         (sys_persist),
      .sys_test_mode       (sys_test_mode),
      .sys_fields          (sys_fields),
      .ext_select          (ext_select),
      .ext_tdo             ('0),
      .ext_tdi             (ext_tdi),
      .ext_capture_dr      (ext_capture_dr),
      .ext_shift_dr        (ext_shift_dr),
      .ext_update_dr       (ext_update_dr),
      .ext_run_test_idle   (ext_run_test_idle),
      .ext_test_logic_reset(ext_test_logic_reset)
  );

  initial sys_clk = 1'b0;
  always #(HALF_SYS_CLK) sys_clk = ~sys_clk;

  string test_name;
  string port_file;
  int    max_tck;
  int    tck_rises;
  int    command;
  int    open_status;

  task automatic fail(input string reason);
    $display("FAIL openocd.%s: %s", test_name, reason);
    vc_rbb_close();
    $fatal(1);
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("RBB_MAX_TCK=%d", max_tck)) max_tck = DEFAULT_MAX_TCK;
    if (!$value$plusargs("RBB_PORT_FILE=%s", port_file)) fail("no +RBB_PORT_FILE given");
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

// vc_mbist: RUNBIST memory BIST of the audio sample SRAM, attached to vestige_clamp's extension
// port (extension 0 RUNBIST, extension 1 MBIST_SETUP), with the SRAM and its functional port.
module vc_mbist
  import vc_mbist_pkg::*;
#(
    parameter  int unsigned WORDS  = WORDS_DEFAULT,
    parameter  int unsigned WIDTH  = WIDTH_DEFAULT,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    // TAP side: chip pins and vestige_clamp's extension port
    input  logic              tck,
    input  logic              trst_n,
    input  logic              por_n,
    input  logic [       1:0] ext_select,
    input  logic              ext_tdi,
    input  logic              ext_capture_dr,
    input  logic              ext_shift_dr,
    input  logic              ext_update_dr,
    input  logic              ext_run_test_idle,
    input  logic              ext_test_logic_reset,
    output logic [       1:0] ext_tdo,
    // System side
    input  logic              sys_clk,
    input  logic              core_start,
    output logic              bist_active,
    output logic              bist_done,
    output logic              bist_pass,
    // SRAM functional port, clocked by sys_clk
    input  logic              sram_men,
    input  logic              sram_wen,
    input  logic              sram_ren,
    input  logic [ADDR_W-1:0] sram_addr,
    input  logic [ WIDTH-1:0] sram_din,
    input  logic [ WIDTH-1:0] sram_bm,
    output logic [ WIDTH-1:0] sram_dout
);

  localparam int unsigned NUM_BG = num_bg_of(WIDTH);
  localparam int unsigned DIAG_W = STATUS_W + 3 * WIDTH;
  localparam int unsigned RUNBIST_EXT = 0;
  localparam int unsigned SETUP_EXT = 1;

  // ------------------------------------------------------------------
  // Parameter checks
  // ------------------------------------------------------------------
  if (WORDS < MIN_WORDS || WORDS > MAX_WORDS || (WORDS & (WORDS - 1)) != 0) begin : g_bad_words
    $error("vc_mbist: WORDS must be a power of two in %0d..%0d", MIN_WORDS, MAX_WORDS);
  end
  if (WIDTH < MIN_WIDTH || WIDTH > MAX_WIDTH) begin : g_bad_width
    $error("vc_mbist: WIDTH must be in %0d..%0d", MIN_WIDTH, MAX_WIDTH);
  end

  // ------------------------------------------------------------------
  // Resets: TRST* AND POR for the TCK-side control state; POR reset
  // synchronizers for the sys_clk side and the status synchronizer's TCK side.
  // ------------------------------------------------------------------
  logic tck_rst_n;
  logic sys_rst_n;
  logic tck_por_rst_n;

  assign tck_rst_n = trst_n && por_n;

  vc_reset_sync u_sys_reset (
      .clk   (sys_clk),
      .arst_n(por_n),
      .rst_n (sys_rst_n)
  );

  vc_reset_sync u_tck_por_reset (
      .clk   (tck),
      .arst_n(por_n),
      .rst_n (tck_por_rst_n)
  );

  // ------------------------------------------------------------------
  // Interfaces between the units
  // ------------------------------------------------------------------
  vc_mbist_req_if req_bus ();
  vc_mbist_run_if run_bus ();
  vc_mbist_mem_if #(
      .ADDR_W(ADDR_W),
      .WIDTH (WIDTH)
  ) mem_bus ();
  vc_mbist_tag_if #(.ADDR_W(ADDR_W)) tag_bus ();
  vc_mbist_fail_if #(
      .ADDR_W(ADDR_W),
      .WIDTH (WIDTH)
  ) fail_bus ();

  setup_t               setup_tck;
  setup_t               setup_hold;
  status_t              status_sys;
  status_t              status_tck;
  logic    [DIAG_W-1:0] diag_sys;
  logic    [DIAG_W-1:0] diag_tck;

  // ------------------------------------------------------------------
  // TCK side
  // ------------------------------------------------------------------
  vc_mbist_runbist u_runbist (
      .tck             (tck),
      .tck_rst_n       (tck_rst_n),
      .por_n           (por_n),
      .select          (ext_select[RUNBIST_EXT]),
      .capture_dr      (ext_capture_dr),
      .shift_dr        (ext_shift_dr),
      .run_test_idle   (ext_run_test_idle),
      .test_logic_reset(ext_test_logic_reset),
      .tdi             (ext_tdi),
      .tdo             (ext_tdo[RUNBIST_EXT]),
      .setup           (setup_tck),
      .setup_hold_q    (setup_hold),
      .status_tck      (status_tck),
      .req             (req_bus.tck)
  );

  vc_mbist_setup_reg #(
      .WIDTH (WIDTH),
      .NUM_BG(NUM_BG),
      .DIAG_W(DIAG_W)
  ) u_setup (
      .tck       (tck),
      .tck_rst_n (tck_rst_n),
      .select    (ext_select[SETUP_EXT]),
      .capture_dr(ext_capture_dr),
      .shift_dr  (ext_shift_dr),
      .update_dr (ext_update_dr),
      .tdi       (ext_tdi),
      .tdo       (ext_tdo[SETUP_EXT]),
      .diag_tck  (diag_tck),
      .setup_q   (setup_tck)
  );

  // ------------------------------------------------------------------
  // sys_clk side
  // ------------------------------------------------------------------
  vc_mbist_ctrl #(
      .WIDTH (WIDTH),
      .NUM_BG(NUM_BG)
  ) u_ctrl (
      .sys_clk    (sys_clk),
      .sys_rst_n  (sys_rst_n),
      .tck_rst_n  (tck_rst_n),
      .core_start (core_start),
      .req        (req_bus.sys),
      .setup_hold (setup_hold),
      .run        (run_bus.ctrl),
      .mem        (mem_bus.ctrl),
      .fail       (fail_bus.ctrl),
      .bist_active(bist_active),
      .bist_done  (bist_done),
      .bist_pass  (bist_pass),
      .status     (status_sys)
  );

  vc_mbist_seq #(
      .WORDS (WORDS),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W),
      .NUM_BG(NUM_BG)
  ) u_seq (
      .sys_clk  (sys_clk),
      .sys_rst_n(sys_rst_n),
      .run      (run_bus.seq),
      .mem      (mem_bus.seq),
      .tag      (tag_bus.seq)
  );

  vc_mbist_cmp #(
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_cmp (
      .sys_clk  (sys_clk),
      .sys_rst_n(sys_rst_n),
      .mem      (mem_bus.cmp),
      .tag      (tag_bus.cmp),
      .fail     (fail_bus.cmp)
  );

  vc_mbist_diag #(
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_diag (
      .sys_clk  (sys_clk),
      .sys_rst_n(sys_rst_n),
      .fail     (fail_bus.diag)
  );

  // ------------------------------------------------------------------
  // Status and diagnosis into TCK, held stable while they cross
  // ------------------------------------------------------------------
  assign diag_sys = {fail_bus.fail_map, fail_bus.ff_read, fail_bus.ff_expected, status_sys};

  vc_bus_sync #(
      .WIDTH      (DIAG_W),
      .RESET_VALUE('0)
  ) u_status_sync (
      .src_clk        (sys_clk),
      .src_arst_n     (sys_rst_n),
      .src_data_arst_n(sys_rst_n),
      .src_data       (diag_sys),
      .dst_clk        (tck),
      .dst_rst_n      (tck_por_rst_n),
      .dst_data       (diag_tck)
  );

  assign status_tck = diag_tck[STATUS_W-1:0];

  // ------------------------------------------------------------------
  // SRAM: the functional port is the core's, the BIST port the BIST's
  // ------------------------------------------------------------------
  vc_sram_1p #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_sram (
      .clk      (sys_clk),
      .men      (sram_men),
      .wen      (sram_wen),
      .ren      (sram_ren),
      .addr     (sram_addr),
      .din      (sram_din),
      .bm       (sram_bm),
      .dout     (mem_bus.dout),
      .bist_clk (sys_clk),
      .bist_en  (mem_bus.bist_en),
      .bist_men (mem_bus.men),
      .bist_wen (mem_bus.wen),
      .bist_ren (mem_bus.ren),
      .bist_addr(mem_bus.addr),
      .bist_din (mem_bus.din),
      .bist_bm  (mem_bus.bm)
  );

  assign sram_dout = mem_bus.dout;

endmodule

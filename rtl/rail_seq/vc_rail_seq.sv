// vc_rail_seq: rail sequencer that honors the hold. Brings the supply rails,
// the amplifier mute and the converter resets up and down in order, in
// sys_clk, configured over APB; flat ports, companion of vestige_clamp.
module vc_rail_seq
  import vc_rs_pkg::*;
#(
    parameter int unsigned N_RAILS = 6,
    parameter int unsigned N_CONV = 2,
    parameter int unsigned LOG_DEPTH = 8,
    parameter int unsigned AUTO_START = 1,
    parameter int unsigned DELAY_RESET = 50_000,
    parameter int unsigned TIMEOUT_RESET = 1_000_000,
    parameter int unsigned FILTER_RESET = 250,
    parameter int unsigned MUTE_LEAD_RESET = 25_000,
    parameter int unsigned MUTE_SETTLE_RESET = 500_000,
    parameter int unsigned CONV_DELAY_RESET = 50_000
) (
    input  logic               sys_clk,
    input  logic               por_n,
    input  logic               warm_rst_n,
    input  logic               sys_persist,
    input  logic               sys_test_mode,
    input  logic [N_RAILS-1:0] rail_req,
    output logic [N_RAILS-1:0] rail_en,
    input  logic [N_RAILS-1:0] rail_pgood,
    input  logic               hard_fault,
    output logic               amp_mute,
    output logic [ N_CONV-1:0] conv_rst_n,
    input  logic               psel,
    input  logic               penable,
    input  logic               pwrite,
    input  logic [       11:0] paddr,
    input  logic [       31:0] pwdata,
    output logic [       31:0] prdata,
    output logic               pready,
    output logic               pslverr,
    output logic               irq
);

  localparam longint unsigned TIMER_LIMIT = 64'd1 << TIMER_W;
  localparam longint unsigned FILTER_LIMIT = 64'd1 << FILTER_W;

  if (N_RAILS < 1 || N_RAILS > MAX_RAILS) begin : g_bad_n_rails
    $error("N_RAILS must be 1..%0d", MAX_RAILS);
  end
  if (N_CONV < 1 || N_CONV > MAX_CONV) begin : g_bad_n_conv
    $error("N_CONV must be 1..%0d", MAX_CONV);
  end
  if (LOG_DEPTH < 1 || LOG_DEPTH > MAX_LOG_DEPTH) begin : g_bad_log_depth
    $error("LOG_DEPTH must be 1..%0d", MAX_LOG_DEPTH);
  end
  if (AUTO_START > 1) begin : g_bad_auto_start
    $error("AUTO_START must be 0 or 1");
  end
  if (longint'(DELAY_RESET) >= TIMER_LIMIT || longint'(TIMEOUT_RESET) >= TIMER_LIMIT
      || longint'(MUTE_LEAD_RESET) >= TIMER_LIMIT || longint'(MUTE_SETTLE_RESET) >= TIMER_LIMIT
      || longint'(CONV_DELAY_RESET) >= TIMER_LIMIT) begin : g_bad_timer_reset
    $error("delay and timeout reset values must be below 2**%0d", TIMER_W);
  end
  if (longint'(FILTER_RESET) >= FILTER_LIMIT) begin : g_bad_filter_reset
    $error("FILTER_RESET must be below 2**%0d", FILTER_W);
  end

  logic                             rst_n;
  logic                             warm_n_s;
  logic                             hard_fault_s;
  logic [N_RAILS-1:0]               pgood_s;
  logic [N_RAILS-1:0]               pg_good;
  logic [N_RAILS-1:0][FILTER_W-1:0] rail_filter;

  // The one asynchronous reset: POR must reset the block with sys_clk stopped.
  vc_reset_sync u_reset_sync (
      .clk   (sys_clk),
      .arst_n(por_n),
      .rst_n (rst_n)
  );

  // Asynchronous inputs; each synchronizer resets to the inactive level.
  vc_sync_2ff #(
      .RESET_VALUE(1'b1)
  ) u_warm_sync (
      .clk  (sys_clk),
      .rst_n(rst_n),
      .d    (warm_rst_n),
      .q    (warm_n_s)
  );

  vc_sync_2ff #(
      .RESET_VALUE(1'b0)
  ) u_hard_fault_sync (
      .clk  (sys_clk),
      .rst_n(rst_n),
      .d    (hard_fault),
      .q    (hard_fault_s)
  );

  for (genvar rail = 0; rail < N_RAILS; rail++) begin : g_rail
    vc_sync_2ff #(
        .RESET_VALUE(1'b0)
    ) u_pgood_sync (
        .clk  (sys_clk),
        .rst_n(rst_n),
        .d    (rail_pgood[rail]),
        .q    (pgood_s[rail])
    );

    vc_rs_filter u_filter (
        .clk       (sys_clk),
        .rst_n     (rst_n),
        .level     (pgood_s[rail]),
        .filter_len(rail_filter[rail]),
        .good      (pg_good[rail])
    );
  end

  vc_rs_cfg_if #(
      .N_RAILS(N_RAILS),
      .N_CONV (N_CONV)
  ) u_cfg_if ();

  vc_rs_stat_if #(
      .N_RAILS(N_RAILS),
      .N_CONV (N_CONV)
  ) u_stat_if ();

  vc_rs_seq #(
      .N_RAILS   (N_RAILS),
      .N_CONV    (N_CONV),
      .AUTO_START(AUTO_START[0])
  ) u_seq (
      .clk          (sys_clk),
      .rst_n        (rst_n),
      .cfg          (u_cfg_if.seq),
      .stat         (u_stat_if.seq),
      .pg_good      (pg_good),
      .warm_n_s     (warm_n_s),
      .hard_fault_s (hard_fault_s),
      .sys_persist  (sys_persist),
      .sys_test_mode(sys_test_mode),
      .rail_req     (rail_req),
      .rail_en      (rail_en),
      .amp_mute     (amp_mute),
      .conv_rst_n   (conv_rst_n)
  );

  vc_rs_apb #(
      .N_RAILS          (N_RAILS),
      .N_CONV           (N_CONV),
      .LOG_DEPTH        (LOG_DEPTH),
      .DELAY_RESET      (DELAY_RESET),
      .TIMEOUT_RESET    (TIMEOUT_RESET),
      .FILTER_RESET     (FILTER_RESET),
      .MUTE_LEAD_RESET  (MUTE_LEAD_RESET),
      .MUTE_SETTLE_RESET(MUTE_SETTLE_RESET),
      .CONV_DELAY_RESET (CONV_DELAY_RESET)
  ) u_apb (
      .clk        (sys_clk),
      .rst_n      (rst_n),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .prdata     (prdata),
      .pslverr    (pslverr),
      .irq        (irq),
      .cfg        (u_cfg_if.apb),
      .stat       (u_stat_if.apb),
      .pg_good    (pg_good),
      .rail_filter(rail_filter)
  );

  // No wait states.
  assign pready = 1'b1;

endmodule

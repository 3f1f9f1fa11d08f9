// Bound checker of vc_rail_seq's APB3 slave port: PENABLE only in an access phase that follows a
// setup phase of the same transfer, address and controls stable from setup to access, PREADY high,
// and PRDATA / PSLVERR loaded only at a setup edge, so they hold through the access phase.
module vc_rs_apb_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr
);
  string fail_tag;
  initial begin
    string test_name;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unknown";
    fail_tag = $sformatf("FAIL %s: vc_rs_apb_checker", test_name);
  end

  longint unsigned violations = 0;
  longint unsigned access_phases = 0;
  function automatic void violation(input string reason);
    violations++;
    if (violations <= 10) $display("%s %s at %0t", fail_tag, reason, $time);
  endfunction

  // Checks start at the edge after the first reset edge: before it every flop is random.
  logic checking = 1'b0;
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    checking <= rst_n && reset_seen;
  end

  wire setup_phase = psel && !penable;
  wire access_phase = psel && penable;

  // A transfer starts with a setup phase; the next cycle is its access phase.
  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!checking) access_phase |-> $past(setup_phase))
  else violation("PENABLE without a setup phase before it");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!checking) setup_phase |=> access_phase)
  else violation("setup phase not followed by its access phase");

  a_controls_stable :
  assert property (@(posedge clk) disable iff (!checking) setup_phase |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && (!pwrite || $stable(
      pwdata
  )))
  else violation("address or controls changed between setup and access");

  a_penable_needs_psel :
  assert property (@(posedge clk) disable iff (!checking) penable |-> psel)
  else violation("PENABLE high without PSEL");

  a_pready_high :
  assert property (@(posedge clk) disable iff (!checking) pready)
  else violation("PREADY low (the slave has no wait states)");

  // PRDATA and PSLVERR are loaded at the setup edge only, so they hold in the access phase.
  a_read_data_held :
  assert property (@(posedge clk) disable iff (!checking) !setup_phase |=> $stable(
      prdata
  ) && $stable(
      pslverr
  ))
  else violation("PRDATA or PSLVERR changed at an edge that is not a setup edge");

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!checking) access_phase && pslverr |-> prdata == 0)
  else violation("PRDATA not 0 with PSLVERR");

  always_ff @(posedge clk) if (checking && access_phase) access_phases++;

  final $display("COVER rs_apb_access_phases %0d", access_phases);
endmodule

bind vc_rail_seq vc_rs_apb_checker u_vc_rs_apb_checker (
    .clk    (sys_clk),
    .rst_n  (rst_n),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pwdata (pwdata),
    .prdata (prdata),
    .pready (pready),
    .pslverr(pslverr)
);

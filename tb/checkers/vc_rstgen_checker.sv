// Bound checker of vc_rstgen: the request toggle waits for its acknowledge, ic_reset_n falls only
// after a new synchronized request, changes only at sys_clk rising edges, and stays low for at
// least RST_CYCLES sys_clk cycles once it falls. Prints its event counts at the end of the run.
module vc_rstgen_checker #(
    parameter int unsigned RST_CYCLES = 16
) (
    input logic tck,
    input logic por_n,
    input logic sys_clk,
    input logic sys_rst_n,
    input logic req_toggle,
    input logic ack_at_tck,
    input logic req_at_sys,
    input logic ic_reset_n
);

  string fail_tag;
  initial begin
    string test_name;
    string path;
    int unsigned dot;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unknown";
    path = $sformatf("%m");
    dot  = 0;
    while (dot < path.len() && path[dot] != ".") dot++;
    fail_tag = $sformatf("FAIL %s.%s: vc_rstgen_checker %m", path.substr(0, dot - 1), test_name);
  end

  // Checks start after the first POR (the flops start from random values) and skip the first
  // edge after any POR, however short, since $past then still holds pre-reset values.
  bit tck_armed = 1'b0;
  bit por_between_tck_edges = 1'b0;
  always @(posedge tck or negedge tck or negedge por_n) begin
    if (!por_n) begin
      tck_armed <= 1'b1;
      por_between_tck_edges <= 1'b1;
    end else begin
      por_between_tck_edges <= 1'b0;
    end
  end

  bit sys_armed = 1'b0;
  bit sys_reset_between_edges = 1'b0;
  always @(posedge sys_clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      sys_armed <= 1'b1;
      sys_reset_between_edges <= 1'b1;
    end else begin
      sys_reset_between_edges <= 1'b0;
    end
  end

  logic tck_checked;
  logic sys_checked;
  assign tck_checked = tck_armed && !por_between_tck_edges && por_n;
  assign sys_checked = sys_armed && !sys_reset_between_edges && sys_rst_n;

  // A new request flips the toggle only when the previous one is acknowledged, and only at a
  // falling TCK edge: the toggle is stable while a request is in flight.
  a_toggle_waits_for_ack :
  assert property (@(tck) (tck_checked && $changed(
      req_toggle
  )) |-> ($past(
      tck
  ) && $past(
      req_toggle
  ) == $past(
      ack_at_tck
  )))
  else begin
    $display("%s request toggle changed while a request was in flight or at a rising edge",
             fail_tag);
    $fatal(1);
  end

  // ic_reset_n falls only at the edge after the synchronized toggle changed.
  a_fall_after_request :
  assert property (@(posedge sys_clk) (sys_checked && $fell(
      ic_reset_n
  )) |-> $past(
      req_at_sys != $past(req_at_sys)
  ))
  else begin
    $display("%s ic_reset_n fell without a new synchronized request", fail_tag);
    $fatal(1);
  end

  a_pulse_min_width :
  assert property (@(posedge sys_clk) disable iff (!sys_rst_n) (sys_checked && $fell(
      ic_reset_n
  )) |-> !ic_reset_n [* RST_CYCLES])
  else begin
    $display("%s ic_reset_n low for fewer than %0d sys_clk cycles", fail_tag, RST_CYCLES);
    $fatal(1);
  end

  // ic_reset_n comes from a flop on sys_clk: it moves only at a rising sys_clk edge.
  realtime last_sys_rise_ns = -1.0;
  always @(posedge sys_clk) last_sys_rise_ns = $realtime;
  always @(ic_reset_n) begin
    if (sys_armed && $realtime != last_sys_rise_ns) begin
      $display("%s ic_reset_n changed at %0.3f ns, away from a sys_clk rising edge", fail_tag,
               $realtime);
      $fatal(1);
    end
  end

  int unsigned toggles_checked = 0;
  int unsigned falls_checked = 0;
  int unsigned low_cycles_checked = 0;
  always @(negedge tck) if (tck_checked && req_toggle != ack_at_tck) toggles_checked++;
  always @(posedge sys_clk) begin
    if (sys_checked && ic_reset_n === 1'b0) low_cycles_checked++;
  end
  always @(negedge ic_reset_n) if (sys_armed) falls_checked++;

  final begin
    $write("vc_rstgen_checker %m: %0d TCK falls with a request in flight, %0d falls, ",
           toggles_checked, falls_checked);
    $display("%0d low cycles checked", low_cycles_checked);
  end

endmodule

bind vc_rstgen vc_rstgen_checker #(
    .RST_CYCLES(RST_CYCLES)
) u_vc_rstgen_checker (
    .tck       (tck),
    .por_n     (por_n),
    .sys_clk   (sys_clk),
    .sys_rst_n (sys_rst_n),
    .req_toggle(req_toggle),
    .ack_at_tck(ack_at_tck),
    .req_at_sys(req_at_sys),
    .ic_reset_n(ic_reset_n)
);

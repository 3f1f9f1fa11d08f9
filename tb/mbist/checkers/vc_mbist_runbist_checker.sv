// Bound checker of vc_mbist_runbist: a start request only from RB_ARMED at a Run-Test/Idle edge
// with the crossing free, an abort request only from RB_RUNNING, the RUNBIST result never
// inconsistent (PASS only with DONE and nothing wrong, RUNNING never with DONE), and DONE cleared
// only by a start. Prints its counts at the end of the run.
module vc_mbist_runbist_checker (
    input logic        tck,
    input logic        tck_rst_n,
    input logic        por_n,
    input logic        run_test_idle,
    input logic        rb_armed,
    input logic        rb_running,
    input logic        start_req,
    input logic        abort_req,
    input logic        start_ack_tck,
    input logic        abort_ack_tck,
    input logic [63:0] result_q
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
    fail_tag =
        $sformatf("FAIL %s.%s: vc_mbist_runbist_checker", path.substr(0, dot - 1), test_name);
  end

  function automatic void fail(input string reason);
    $display("%s %s at %0t", fail_tag, reason, $time);
    $fatal(1);
  endfunction

  localparam int unsigned DONE = 0;
  localparam int unsigned PASS = 1;
  localparam int unsigned ABORTED = 2;
  localparam int unsigned RUNNING = 3;

  // The first edge after an asynchronous reset compares with values from before it (TRST* and
  // POR may come with TCK stopped): those edges are skipped.
  logic tck_fresh;
  logic por_fresh;
  always @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) tck_fresh <= 1'b1;
    else tck_fresh <= 1'b0;
  end
  always @(posedge tck or negedge por_n) begin
    if (!por_n) por_fresh <= 1'b1;
    else por_fresh <= 1'b0;
  end

  a_start_req_free :
  assert property (@(posedge tck) disable iff (!por_n || por_fresh) $changed(
      start_req
  ) |-> $past(
      start_req == start_ack_tck && abort_req == abort_ack_tck
  ))
  else fail("start_req toggled with a request or abort in flight");

  a_start_in_idle :
  assert property (@(posedge tck) disable iff (!tck_rst_n || tck_fresh || por_fresh) $changed(
      start_req
  ) |-> $past(
      rb_armed && run_test_idle
  ))
  else fail("start_req toggled outside a Run-Test/Idle edge in RB_ARMED");

  a_abort_req_running :
  assert property (@(posedge tck) disable iff (!tck_rst_n || tck_fresh || por_fresh) $changed(
      abort_req
  ) |-> $past(
      rb_running
  ))
  else fail("abort_req toggled outside RB_RUNNING");

  a_result_consistent :
  assert property (@(posedge tck) disable iff (!tck_rst_n || tck_fresh)
      !(result_q[PASS] && (!result_q[DONE] || result_q[ABORTED] || result_q[RUNNING] ||
                           result_q[7:4] != 0 || result_q[23:8] != 0)) &&
      !(result_q[RUNNING] && result_q[DONE]))
  else fail($sformatf("RUNBIST result inconsistent: %h", result_q));

  a_done_falls_at_start :
  assert property (@(posedge tck) disable iff (!tck_rst_n || tck_fresh) $fell(
      result_q[DONE]
  ) |-> $past(
      rb_armed && run_test_idle
  ))
  else fail("RUNBIST DONE cleared without a start");

  longint unsigned starts = 0;
  longint unsigned aborts = 0;
  always @(posedge tck) begin
    if (por_n && !por_fresh && $changed(start_req)) starts++;
    if (por_n && !por_fresh && $changed(abort_req)) aborts++;
  end
  final
    $display("vc_mbist_runbist_checker %m: %0d start requests, %0d abort requests", starts, aborts);

endmodule

bind vc_mbist_runbist vc_mbist_runbist_checker u_vc_mbist_runbist_checker (
    .tck          (tck),
    .tck_rst_n    (tck_rst_n),
    .por_n        (por_n),
    .run_test_idle(run_test_idle),
    .rb_armed     (state == RB_ARMED),
    .rb_running   (state == RB_RUNNING),
    .start_req    (start_req),
    .abort_req    (abort_req),
    .start_ack_tck(start_ack_tck),
    .abort_ack_tck(abort_ack_tck),
    .result_q     (result_q)
);

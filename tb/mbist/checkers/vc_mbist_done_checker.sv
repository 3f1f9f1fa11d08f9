// Bound checker of vc_mbist: a DONE the RUNBIST result takes from the status word belongs to the
// current start. The sys_clk side must have accepted every TAP start the TCK side issued, and the
// last accepted run must have ended with the SRAM released. The start counts of the two domains
// are simulation bookkeeping. Prints its counts at the end of the run.
module vc_mbist_done_checker (
    input logic        tck,
    input logic        por_n,
    input logic        sys_clk,
    input logic        sys_rst_n,
    input logic        start_req,
    input logic [63:0] result_q,
    input logic        start_ack,
    input logic        status_done,
    input logic        status_source,
    input logic        bist_active,
    input logic        bist_en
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
    fail_tag = $sformatf("FAIL %s.%s: vc_mbist_done_checker", path.substr(0, dot - 1), test_name);
  end

  function automatic void fail(input string reason);
    $display("%s %s at %0t", fail_tag, reason, $time);
    $fatal(1);
  endfunction

  localparam int unsigned DONE = 0;
  localparam int unsigned ABORTED = 2;
  localparam int unsigned TAG = 54;

  // TAP starts issued: start_req toggles (POR resets it and these counts together).
  longint unsigned tap_starts;
  logic            start_req_seen;
  always @(posedge tck or negedge por_n) begin
    if (!por_n) begin
      tap_starts     <= 0;
      start_req_seen <= 1'b0;
    end else begin
      start_req_seen <= start_req;
      if (start_req !== start_req_seen) tap_starts <= tap_starts + 1;
    end
  end

  // TAP starts accepted: start_ack toggles; the last accepted run has ended once the status word
  // shows DONE of a TAP run with bist_active and A_BIST_EN low. Before the first edge out of
  // reset start_ack may still hold its power-up value: it is tracked, not counted.
  longint unsigned tap_accepts;
  logic            start_ack_seen;
  logic            run_ended;
  always @(posedge sys_clk or negedge por_n) begin
    if (!por_n) begin
      tap_accepts    <= 0;
      start_ack_seen <= 1'b0;
      run_ended      <= 1'b1;
    end else if (!sys_rst_n) begin
      start_ack_seen <= start_ack;
      run_ended      <= 1'b1;
    end else begin
      start_ack_seen <= start_ack;
      if (start_ack !== start_ack_seen) begin
        tap_accepts <= tap_accepts + 1;
        run_ended   <= 1'b0;
      end else if (status_done && status_source && !bist_active && !bist_en) begin
        run_ended <= 1'b1;
      end
    end
  end

  // A rise of DONE without ABORTED is a status copy (an abort or a lost result sets ABORTED).
  logic            done_seen;
  longint unsigned copies = 0;
  always @(posedge tck) begin
    longint unsigned starts_now;
    starts_now = tap_starts + ((start_req !== start_req_seen) ? 1 : 0);
    if (por_n === 1'b1 && result_q[DONE] === 1'b1 && done_seen === 1'b0 &&
        result_q[ABORTED] === 1'b0) begin
      copies++;
      a_done_current :
      assert (tap_accepts == starts_now && run_ended === 1'b1 && result_q[TAG] === start_req)
      else
        fail($sformatf(
             "RUNBIST took DONE for start %0d: %0d starts accepted, last run ended %b, TAG %b start_req %b",
             starts_now,
             tap_accepts,
             run_ended,
             result_q[TAG],
             start_req
             ));
    end
    done_seen <= result_q[DONE];
  end
  final $display("vc_mbist_done_checker %m: %0d status copies checked", copies);

endmodule

bind vc_mbist vc_mbist_done_checker u_vc_mbist_done_checker (
    .tck          (tck),
    .por_n        (por_n),
    .sys_clk      (sys_clk),
    .sys_rst_n    (sys_rst_n),
    .start_req    (u_runbist.start_req),
    .result_q     (u_runbist.result_q),
    .start_ack    (u_ctrl.start_ack),
    .status_done  (u_ctrl.status.done),
    .status_source(u_ctrl.status.source),
    .bist_active  (bist_active),
    .bist_en      (mem_bus.bist_en)
);

// Bound checker of vc_mbist: the acknowledges answer their requests, the SRAM ownership sequence
// (A_BIST_EN inside bist_active with two edges before and one after, the BIST port used only
// inside A_BIST_EN and never at its first edge or just before it falls), one operation per
// access, and no idle edge while the sequencer runs outside a pause. Prints its counts at the end.
module vc_mbist_checker (
    input logic sys_clk,
    input logic sys_rst_n,
    input logic start_req,
    input logic abort_req,
    input logic start_ack,
    input logic abort_ack,
    input logic bist_active,
    input logic bist_en,
    input logic men,
    input logic wen,
    input logic ren,
    input logic seq_active,
    input logic seq_pausing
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
    fail_tag = $sformatf("FAIL %s.%s: vc_mbist_checker", path.substr(0, dot - 1), test_name);
  end

  function automatic void fail(input string reason);
    $display("%s %s at %0t", fail_tag, reason, $time);
    $fatal(1);
  endfunction

  // Checks start two edges after the first reset has been seen at an edge: before it the flops
  // hold their power-up values, and $past needs two edges of history.
  bit          reset_seen = 1'b0;
  int unsigned edges_out_of_reset = 0;
  logic        checking;
  always @(posedge sys_clk) begin
    if (sys_rst_n !== 1'b1) begin
      reset_seen = 1'b1;
      edges_out_of_reset = 0;
    end else if (edges_out_of_reset < 3) begin
      edges_out_of_reset++;
    end
  end
  assign checking = reset_seen && (edges_out_of_reset >= 2) && (sys_rst_n === 1'b1);

  // The request toggles come from the TCK domain; each is held until acknowledged, so it is
  // stable at the sys_clk edge that answers it.
  a_start_ack_answers :
  assert property (@(posedge sys_clk) disable iff (!checking) $changed(
      start_ack
  ) |-> (start_ack == start_req))
  else fail("start_ack toggled without a start request");

  a_abort_ack_answers :
  assert property (@(posedge sys_clk) disable iff (!checking) $changed(
      abort_ack
  ) |-> (abort_ack == abort_req))
  else fail("abort_ack toggled without an abort request");

  // Three separate assertions: Verilator 5.052 was seen to fire an 'and' of implications under
  // a true disable iff.
  a_enable_inside_active :
  assert property (@(posedge sys_clk) disable iff (!checking) bist_en |-> bist_active)
  else fail("A_BIST_EN set without bist_active");

  a_active_before_enable :
  assert property (@(posedge sys_clk) disable iff (!checking) $rose(
      bist_en
  ) |-> ($past(
      bist_active, 1
  ) && $past(
      bist_active, 2
  )))
  else fail("A_BIST_EN rose less than two edges after bist_active");

  a_enable_before_release :
  assert property (@(posedge sys_clk) disable iff (!checking) $fell(
      bist_active
  ) |-> $past(
      !bist_en
  ))
  else fail("bist_active fell less than one edge after A_BIST_EN");

  a_access_inside_enable :
  assert property (@(posedge sys_clk) disable iff (!checking) men |-> (bist_en && $past(
      bist_en
  ) && (wen != ren)))
  else fail("BIST access outside A_BIST_EN, at its first edge, or not one operation");

  a_enable_falls_idle :
  assert property (@(posedge sys_clk) disable iff (!checking) $fell(bist_en) |-> $past(!men))
  else fail("A_BIST_EN fell right after a BIST access");

  a_no_bubble :
  assert property (@(posedge sys_clk) disable iff (!checking) $past(
      seq_active
  ) && seq_active && !$past(
      seq_pausing
  ) |-> men)
  else fail("an idle edge while the sequencer runs outside a pause");

  longint unsigned accesses = 0;
  longint unsigned handovers = 0;
  always @(posedge sys_clk) begin
    if (sys_rst_n && men) accesses++;
    if (sys_rst_n && $rose(bist_en)) handovers++;
  end
  final
    $display(
        "vc_mbist_checker %m: %0d BIST accesses, %0d A_BIST_EN hand-overs", accesses, handovers
    );

endmodule

bind vc_mbist vc_mbist_checker u_vc_mbist_checker (
    .sys_clk    (sys_clk),
    .sys_rst_n  (sys_rst_n),
    .start_req  (req_bus.start_req),
    .abort_req  (req_bus.abort_req),
    .start_ack  (req_bus.start_ack),
    .abort_ack  (req_bus.abort_ack),
    .bist_active(bist_active),
    .bist_en    (mem_bus.bist_en),
    .men        (mem_bus.men),
    .wen        (mem_bus.wen),
    .ren        (mem_bus.ren),
    .seq_active (u_seq.active_q),
    .seq_pausing(u_seq.pausing_q)
);

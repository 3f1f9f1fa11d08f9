`timescale 1ns / 1ps
// Bound checker of vc_sys_sync's field crossing: sys_fields only ever changes to a whole value the
// TCK-domain fields have held (among their last HISTORY values, reset values included), or to the
// reset value while the sys_clk side is in reset. Prints its event counts at the end of the run.
module vc_sys_fields_checker #(
    parameter int unsigned WIDTH = 64,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0,
    // 1 only in a probe run: a violation is counted and named, not fatal.
    parameter bit PROBE = 1'b0
) (
    input logic             por_n,
    input logic             sys_clk,
    input logic             sys_rst_n,
    input logic [WIDTH-1:0] fields,
    input logic [WIDTH-1:0] sys_fields
);

  // A word crosses in a few edges of either clock; this many later field values cover every
  // clock ratio the benches use, with a wide margin.
  localparam int unsigned HISTORY = 64;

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
        $sformatf("FAIL %s.%s: vc_sys_fields_checker %m", path.substr(0, dot - 1), test_name);
  end

  longint unsigned violations = 0;
  function automatic void violation(input string what);
    violations++;
    if (PROBE) begin
      $display("CHECKER-PROBE %m caught at %0.3f ns: %s", $realtime, what);
    end else begin
      $display("%s %s at %0.3f ns", fail_tag, what, $realtime);
      $fatal(1);
    end
  endfunction

  // Ring of the last HISTORY values the fields held, each change recorded as it happens (a
  // TRST* reset of the fields included); POR starts it afresh from the reset value and the
  // value the fields hold at that moment.
  bit                      armed = 1'b0;
  logic        [WIDTH-1:0] held           [HISTORY];
  int unsigned             held_count = 0;
  int unsigned             held_next = 0;

  function automatic void record(input logic [WIDTH-1:0] value);
    held[held_next] = value;
    held_next = (held_next + 1) % HISTORY;
    if (held_count < HISTORY) held_count++;
  endfunction

  function automatic bit was_held(input logic [WIDTH-1:0] value);
    for (int unsigned index = 0; index < held_count; index++) begin
      if (held[index] === value) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A sys_fields change in the time step POR falls is the random power-up state meeting the
  // first sys_clk edge, not a transfer: it is not judged.
  realtime por_fall = -1.0;
  always @(negedge por_n) begin
    por_fall = $realtime;
    armed = 1'b1;
    held_count = 0;
    held_next = 0;
    record(RESET_VALUE);
    record(fields);
  end

  longint unsigned field_changes = 0;
  always @(fields) begin
    if (armed) begin
      record(fields);
      field_changes++;
    end
  end

  // Every change of sys_fields, at whatever time it happens, is checked.
  longint unsigned sys_changes_checked = 0;
  always @(sys_fields) begin
    if (armed && $realtime != por_fall) begin
      sys_changes_checked++;
      a_sys_fields_whole_held :
      assert ((sys_rst_n !== 1'b1 && sys_fields === RESET_VALUE) || was_held(sys_fields))
      else
        violation($sformatf("sys_fields changed to %h, a value the fields never held", sys_fields));
    end
  end

  // sys_fields is a sys_clk flop: it moves only at a rising sys_clk edge or in reset.
  realtime last_sys_rise = -1.0;
  always @(posedge sys_clk) last_sys_rise = $realtime;
  always @(sys_fields) begin
    if (armed && por_n === 1'b1) begin
      a_sys_fields_on_sys_edge :
      assert ($realtime == last_sys_rise)
      else violation("sys_fields changed away from a rising sys_clk edge");
    end
  end

  final begin
    $display("CHECKER vc_sys_fields_checker %m: %0d field changes, %0d sys_fields changes checked",
             field_changes, sys_changes_checked);
  end

endmodule

bind vc_sys_sync vc_sys_fields_checker #(
    .WIDTH      (NUM_FIELDS * FIELD_W),
    .RESET_VALUE(FIELD_RESET)
) u_vc_sys_fields_checker (
    .por_n     (por_n),
    .sys_clk   (sys_clk),
    .sys_rst_n (sys_rst_n),
    .fields    (fields),
    .sys_fields(sys_fields)
);

`timescale 1ns / 1ps
// Bound checker of vc_sys_sync's field crossing: sys_fields only ever changes to a whole value the
// crossing's source could have loaded (the fields at a rising TCK edge, or the reset value at
// TRST*/POR), never older than the value it showed before, or to the reset value while the
// sys_clk side is in reset. Prints its event counts at the end of the run.
module vc_sys_fields_checker #(
    parameter int unsigned WIDTH = 64,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0,
    // 1 only in a probe run: a violation is counted and named, not fatal.
    parameter bit PROBE = 1'b0
) (
    input logic             por_n,
    input logic             tck,
    input logic             tck_rst_n,
    input logic             sys_clk,
    input logic             sys_rst_n,
    input logic [WIDTH-1:0] fields,
    input logic [WIDTH-1:0] sys_fields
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

  // The values the source may still present (vc_field_order_pkg): the fields at each rising TCK
  // edge, one entry per change, and the reset value at each TRST* or POR.
  bit                                         armed = 1'b0;
  vc_field_order_pkg::vc_field_order #(WIDTH) order = new();
  realtime                                    tck_rst_fall = -1.0;

  function automatic void record(input logic [WIDTH-1:0] value, input bit from_reset);
    if (!order.note(value, from_reset, $realtime)) begin
      $display("%s check cannot run: %0d field values wait for sys_fields, the limit", fail_tag,
               order.pending.size());
      $fatal(1);
    end
  endfunction

  // A sys_fields change in the time step POR falls is the random power-up state meeting the
  // first sys_clk edge, not a transfer: it is not judged.
  realtime por_fall = -1.0;
  always @(negedge por_n) begin
    por_fall = $realtime;
    armed = 1'b1;
    if (!order.restart(RESET_VALUE, $realtime)) $fatal(1);
  end

  // The source's hold register takes the reset value at once when TRST* or POR falls.
  always @(negedge tck_rst_n) begin
    tck_rst_fall = $realtime;
    if (armed) record(RESET_VALUE, 1'b1);
  end

  // The source samples the fields at rising TCK edges. At an edge in the time step the reset
  // falls, a reset seen first has kept the hold register at the reset value; a reset seen later
  // is recorded after this sample.
  longint unsigned tck_samples = 0;
  always @(posedge tck) begin
    if (armed && !(tck_rst_n === 1'b0 && $realtime == tck_rst_fall)) begin
      record(fields, 1'b0);
      tck_samples++;
    end
  end

  longint unsigned field_changes = 0;
  always @(fields) begin
    if (armed) field_changes++;
  end

  // Every change of sys_fields, at whatever time it happens, is checked.
  longint unsigned sys_changes_checked = 0;
  always @(sys_fields) begin
    if (armed && $realtime != por_fall) begin
      sys_changes_checked++;
      if (!(sys_rst_n !== 1'b1 && sys_fields === RESET_VALUE)) begin
        logic [WIDTH-1:0] last_shown;
        bit matched;
        last_shown = order.last_shown();
        matched = order.take(sys_fields, $realtime, sys_fields !== RESET_VALUE);
        a_sys_fields_whole_in_order :
        assert (matched)
        else
          violation($sformatf(
                    "sys_fields changed to %h, not a value loaded since the one last shown, %h",
                    sys_fields,
                    last_shown
                    ));
      end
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
    $write("CHECKER vc_sys_fields_checker %m: %0d field changes, %0d rising TCK edges sampled, ",
           field_changes, tck_samples);
    $display("%0d sys_fields changes checked, at most %0d values waiting", sys_changes_checked,
             order.pending_max);
  end

endmodule

bind vc_sys_sync vc_sys_fields_checker #(
    .WIDTH      (NUM_FIELDS * FIELD_W),
    .RESET_VALUE(FIELD_RESET)
) u_vc_sys_fields_checker (
    .por_n     (por_n),
    .tck       (tck),
    .tck_rst_n (tck_rst_n),
    .sys_clk   (sys_clk),
    .sys_rst_n (sys_rst_n),
    .fields    (fields),
    .sys_fields(sys_fields)
);

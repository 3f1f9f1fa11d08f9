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

  // The queue below holds the field values sampled since the last word shown: it grows by the
  // TCK to sys_clk ratio times the crossing latency, or by the TCK edges of a sys_clk stop, and
  // the benches stay below a few thousand entries. A queue this long means the check cannot go
  // on within its memory, and that stops the run.
  localparam int unsigned PENDING_LIMIT = 1 << 20;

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

  // The values the source may still present, oldest first. The head is the value the last
  // presentation matched (the reset value after POR); after it, in order, the values the source
  // could have loaded since: the fields at each rising TCK edge (one entry per change) and the
  // reset value at each TRST*. The destination presents them in that order: the hold register
  // changes only between transfers or to the reset value at TRST*, a candidate taken before
  // TRST* is shown before the reset value or dropped, and a request in flight at TRST* is shown
  // with the hold register's value after it (specification, System-clock crossings). So a new
  // sys_fields value must match an entry from the head on; the earliest match becomes the head,
  // as it leaves the most entries for the presentations after it.
  typedef struct {
    logic [WIDTH-1:0] value;
    realtime          recorded;
    bit               from_reset;
  } entry_t;

  bit          armed = 1'b0;
  entry_t      pending             [$];
  int unsigned pending_max = 0;
  realtime     tck_rst_fall = -1.0;

  function automatic void record(input logic [WIDTH-1:0] value, input bit from_reset);
    entry_t entry;
    if (pending.size() > 0 && pending[$].value === value) begin
      if (from_reset) begin
        entry = pending.pop_back();
        entry.from_reset = 1'b1;
        pending.push_back(entry);
      end
      return;
    end
    if (pending.size() >= PENDING_LIMIT) begin
      $display("%s check cannot run: %0d field values wait for sys_fields, the limit", fail_tag,
               pending.size());
      $fatal(1);
    end
    entry.value = value;
    entry.recorded = $realtime;
    entry.from_reset = from_reset;
    pending.push_back(entry);
    if (pending.size() > pending_max) pending_max = pending.size();
  endfunction

  // Index of the earliest entry equal to value, or -1.
  function automatic int earliest_match(input logic [WIDTH-1:0] value);
    for (int index = 0; index < pending.size(); index++) begin
      if (pending[index].value === value) return index;
    end
    return -1;
  endfunction

  // A word shown with its acknowledge frees the source, which loads its next word at a rising
  // TCK edge after this instant, once the acknowledge has passed its synchronizer: from then on
  // only the fields' value now (the last entry), later samples and a TRST* reset still to be shown
  // can appear. The reset value prunes nothing: from the source-reset path it comes with no
  // acknowledge, and the request still pending may then show a word loaded before it.
  function automatic void take(input int match, input bit acknowledged);
    entry_t kept[$];
    kept.push_back(pending[match]);
    for (int index = match + 1; index < pending.size(); index++) begin
      if (!acknowledged || pending[index].from_reset || pending[index].recorded >= $realtime ||
          index == pending.size() - 1)
        kept.push_back(pending[index]);
    end
    pending = kept;
  endfunction

  // A sys_fields change in the time step POR falls is the random power-up state meeting the
  // first sys_clk edge, not a transfer: it is not judged.
  realtime por_fall = -1.0;
  always @(negedge por_n) begin
    por_fall = $realtime;
    armed = 1'b1;
    pending.delete();
    record(RESET_VALUE, 1'b1);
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
        int match;
        logic [WIDTH-1:0] last_shown;
        match = earliest_match(sys_fields);
        last_shown = pending[0].value;
        a_sys_fields_whole_in_order :
        assert (match >= 0)
        else
          violation($sformatf(
                    "sys_fields changed to %h, not a value loaded since the one last shown, %h",
                    sys_fields,
                    last_shown
                    ));
        if (match >= 0) take(match, sys_fields !== RESET_VALUE);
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
             pending_max);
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

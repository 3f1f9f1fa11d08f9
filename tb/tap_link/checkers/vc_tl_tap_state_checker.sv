// Checker of the internal TAPs' own states, exposed by the behavioural TAP models: a linked TAP
// is in the tracker's state, a parked one sits in Run-Test/Idle from the second rising edge after
// a TRST*/POR release. Compared at every falling edge, when both have settled since the rise.
module vc_tl_tap_state_checker #(
    parameter int unsigned N_TAPS = 4
) (
    input logic                tck,
    input logic                tck_rst_n,
    input logic [         3:0] tracker_state,
    input logic [  N_TAPS-1:0] linked,
    input logic [4*N_TAPS-1:0] tap_states
);
  localparam logic [3:0] RTI = 4'hC;  // the 1149.1 encoding shared by both blocks

  string fail_tag;
  initial begin
    string test_name;
    string path;
    int unsigned dot;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unknown";
    path = $sformatf("%m");
    dot  = 0;
    while (dot < path.len() && path[dot] != ".") dot++;
    fail_tag = $sformatf("FAIL %s.%s: vc_tl_tap_state_checker", path.substr(0, dot - 1), test_name);
  end

  longint unsigned violations = 0;
  longint unsigned linked_compares = 0;
  longint unsigned parked_compares = 0;

  function automatic void violation(input string reason);
    violations++;
    if (violations <= 10) $display("%s %s at %0t", fail_tag, reason, $time);
    else if (violations == 11) $display("%s further violations not listed", fail_tag);
  endfunction

  final begin
    $display("COVER tap_state_linked_compares %0d", linked_compares);
    $display("COVER tap_state_parked_compares %0d", parked_compares);
  end

  bit          reset_seen = 1'b0;
  int unsigned rises_since_release = 0;
  always @(negedge tck_rst_n) begin
    reset_seen = 1'b1;
    rises_since_release = 0;
  end
  always @(posedge tck) if (tck_rst_n === 1'b1 && rises_since_release < 2) rises_since_release++;

  always @(negedge tck) begin
    if (reset_seen && tck_rst_n === 1'b1) begin
      for (int unsigned index = 0; index < N_TAPS; index++) begin
        logic [3:0] tap_state;
        tap_state = tap_states[4*index+:4];
        if (linked[index] === 1'b1) begin
          linked_compares++;
          if (tap_state !== tracker_state)
            violation($sformatf(
                      "linked TAP %0d in state %h, the chain in %h", index, tap_state, tracker_state
                      ));
        end else if (rises_since_release >= 2) begin
          parked_compares++;
          if (tap_state !== RTI)
            violation($sformatf("parked TAP %0d in state %h, not Run-Test/Idle", index, tap_state));
        end
      end
    end
  end

endmodule

// Checker of the integration bench: vc_tap_link's own TAP-state tracker stands in the same
// 1149.1 state as vestige_clamp's TAP at every TCK edge and across TRST*/POR. Bound into the
// integration bench top, where both instances are in reach.
module vc_tl_clamp_state_checker (
    input logic       tck,
    input logic       tck_rst_n,
    input logic [3:0] clamp_state,
    input logic [3:0] tracker_state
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
        $sformatf("FAIL %s.%s: vc_tl_clamp_state_checker", path.substr(0, dot - 1), test_name);
  end

  longint unsigned compares = 0;
  longint unsigned violations = 0;
  bit              reset_seen = 1'b0;

  final $display("COVER clamp_state_compares %0d", compares);

  function automatic void compare(input string where);
    compares++;
    if (clamp_state !== tracker_state) begin
      violations++;
      if (violations <= 10)
        $display(
            "%s at %s: tracker %h, vestige_clamp %h at %0t",
            fail_tag,
            where,
            tracker_state,
            clamp_state,
            $time
        );
    end
  endfunction

  // Both are rising-edge flops: compared at the falling edge, and before each rising edge.
  always @(negedge tck) if (reset_seen) compare("a falling edge");
  always @(posedge tck) if (reset_seen && tck_rst_n === 1'b1) compare("a rising edge");
  always @(negedge tck_rst_n) reset_seen = 1'b1;
  always @(posedge tck_rst_n) if (reset_seen) compare("the TRST*/POR release");

endmodule

bind tb_tl_top vc_tl_clamp_state_checker u_clamp_state_checker (
    .tck          (bfm.tck),
    .tck_rst_n    (clamp_rst_n),
    .clamp_state  (u_clamp.tap_bus.state),
    .tracker_state(u_link.u_tracker.state)
);

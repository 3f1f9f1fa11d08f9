// Bound checker of vc_bus_sync: the held source word is stable and the request toggle does not
// move while a transfer is in flight; the destination word changes only at an edge that sees a
// new request, and then takes the whole held word. Prints its event counts at the end of the run.
module vc_bus_sync_checker #(
    parameter int unsigned WIDTH = 8
) (
    input logic             src_clk,
    input logic             src_arst_n,
    input logic             dst_clk,
    input logic             dst_rst_n,
    input logic [WIDTH-1:0] hold_data,
    input logic             req_toggle,
    input logic             ack_at_src,
    input logic             req_at_dst,
    input logic             ack_toggle,
    input logic [WIDTH-1:0] dst_data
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
    fail_tag = $sformatf("FAIL %s.%s: vc_bus_sync_checker %m", path.substr(0, dot - 1), test_name);
  end

  // Checks start after the first reset of each side and skip the first edge after any reset.
  bit src_armed = 1'b0;
  bit src_reset_between_edges = 1'b0;
  always @(posedge src_clk or negedge src_arst_n) begin
    if (!src_arst_n) begin
      src_armed <= 1'b1;
      src_reset_between_edges <= 1'b1;
    end else begin
      src_reset_between_edges <= 1'b0;
    end
  end

  bit dst_armed = 1'b0;
  bit dst_reset_between_edges = 1'b0;
  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_armed <= 1'b1;
      dst_reset_between_edges <= 1'b1;
    end else begin
      dst_reset_between_edges <= 1'b0;
    end
  end

  logic src_checked;
  logic dst_checked;
  logic in_flight;
  assign src_checked = src_armed && !src_reset_between_edges && src_arst_n;
  assign dst_checked = dst_armed && !dst_reset_between_edges && dst_rst_n;
  assign in_flight   = req_toggle != ack_at_src;

  a_hold_stable_in_flight :
  assert property (@(posedge src_clk) (src_checked && $past(
      src_checked
  ) && $past(
      in_flight
  )) |-> $stable(
      hold_data
  ))
  else begin
    $display("%s held source word changed while a transfer was in flight", fail_tag);
    $fatal(1);
  end

  a_request_waits_for_ack :
  assert property (@(posedge src_clk) (src_checked && $past(
      src_checked
  ) && $changed(
      req_toggle
  )) |-> !$past(
      in_flight
  ))
  else begin
    $display("%s request toggle changed while a transfer was in flight", fail_tag);
    $fatal(1);
  end

  a_dst_changes_on_request :
  assert property (@(posedge dst_clk) (dst_checked && $past(
      dst_checked
  ) && $changed(
      dst_data
  )) |-> $past(
      req_at_dst != ack_toggle
  ))
  else begin
    $display("%s destination word changed without a new request", fail_tag);
    $fatal(1);
  end

  a_dst_takes_whole_word :
  assert property (@(posedge dst_clk) (dst_checked && $past(
      dst_checked
  ) && $changed(
      dst_data
  )) |-> (dst_data == $past(
      hold_data
  )))
  else begin
    $display("%s destination word is not the held source word", fail_tag);
    $fatal(1);
  end

  int unsigned in_flight_edges_checked = 0;
  int unsigned dst_edges_checked = 0;
  int unsigned dst_updates = 0;
  always @(posedge src_clk) if (src_checked && in_flight) in_flight_edges_checked++;
  always @(posedge dst_clk) begin
    if (dst_checked) begin
      dst_edges_checked++;
      if (req_at_dst != ack_toggle) dst_updates++;
    end
  end

  final begin
    $write("vc_bus_sync_checker %m: %0d source edges in flight, %0d destination edges, ",
           in_flight_edges_checked, dst_edges_checked);
    $display("%0d transfers checked", dst_updates);
  end

endmodule

bind vc_bus_sync vc_bus_sync_checker #(
    .WIDTH(WIDTH)
) u_vc_bus_sync_checker (
    .src_clk   (src_clk),
    .src_arst_n(src_arst_n),
    .dst_clk   (dst_clk),
    .dst_rst_n (dst_rst_n),
    .hold_data (hold_data),
    .req_toggle(req_toggle),
    .ack_at_src(ack_at_src),
    .req_at_dst(req_at_dst),
    .ack_toggle(ack_toggle),
    .dst_data  (dst_data)
);

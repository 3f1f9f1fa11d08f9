// Bound checker of vc_bus_sync: the held source word is stable (but for a source-value reset) and
// the request toggle does not move while a transfer is in flight; the destination word changes
// only to the reset value while the source-reset path is low, or as a word is presented with its
// acknowledge, and then it is the whole word held when it was taken, CHECK_EDGES edges earlier.
module vc_bus_sync_checker #(
    parameter int unsigned WIDTH = 8,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0,
    // Destination edges from taking a word to presenting it (the specification's three).
    parameter int unsigned CHECK_EDGES = 3
) (
    input logic             src_clk,
    input logic             src_arst_n,
    input logic             src_data_arst_n,
    input logic             dst_clk,
    input logic             dst_rst_n,
    input logic [WIDTH-1:0] hold_data,
    input logic             req_toggle,
    input logic             ack_at_src,
    input logic             req_at_dst,
    input logic             ack_toggle,
    input logic             src_live,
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
  bit src_data_reset_between_edges = 1'b0;
  always @(posedge src_clk or negedge src_arst_n) begin
    if (!src_arst_n) begin
      src_armed <= 1'b1;
      src_reset_between_edges <= 1'b1;
    end else begin
      src_reset_between_edges <= 1'b0;
    end
  end
  always @(posedge src_clk or negedge src_data_arst_n) begin
    if (!src_data_arst_n) src_data_reset_between_edges <= 1'b1;
    else src_data_reset_between_edges <= 1'b0;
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
  ) && !src_data_reset_between_edges && src_data_arst_n) |-> $stable(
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

  // A source-value reset sets the held word to the reset value at once.
  a_hold_reset_value :
  assert property (@(posedge src_clk) (src_armed && !src_data_arst_n) |-> (hold_data == RESET_VALUE))
  else begin
    $display("%s held source word is not the reset value during a source-value reset", fail_tag);
    $fatal(1);
  end

  a_dst_changes_on_present_or_reset :
  assert property (@(posedge dst_clk) (dst_checked && $past(
      dst_checked
  ) && $changed(
      dst_data
  )) |-> ($changed(
      ack_toggle
  ) || (!$past(
      src_live
  ) && dst_data == RESET_VALUE)))
  else begin
    $display("%s destination word changed without a presented word or the source-reset path",
             fail_tag);
    $fatal(1);
  end

  a_reset_path_shows_reset_value :
  assert property (@(posedge dst_clk) (dst_checked && $past(
      dst_checked
  ) && !$past(
      src_live
  )) |-> (dst_data == RESET_VALUE && $stable(
      ack_toggle
  )))
  else begin
    $display("%s source-reset path low, yet the destination is not the reset value or acknowledged",
             fail_tag);
    $fatal(1);
  end

  a_present_takes_whole_word :
  assert property (@(posedge dst_clk) (dst_checked && $past(
      dst_checked, CHECK_EDGES + 1
  ) && $changed(
      ack_toggle
  )) |-> (dst_data == $past(
      hold_data, CHECK_EDGES + 1
  )))
  else begin
    $display("%s presented word is not the source word held %0d edges before", fail_tag,
             CHECK_EDGES);
    $fatal(1);
  end

  int unsigned in_flight_edges_checked = 0;
  int unsigned dst_edges_checked = 0;
  int unsigned dst_updates = 0;
  logic ack_seen = 1'b0;
  always @(posedge src_clk) if (src_checked && in_flight) in_flight_edges_checked++;
  always @(posedge dst_clk) begin
    if (dst_checked) begin
      dst_edges_checked++;
      if (ack_toggle != ack_seen) dst_updates++;
    end
    ack_seen = ack_toggle;
  end

  final begin
    $write("vc_bus_sync_checker %m: %0d source edges in flight, %0d destination edges, ",
           in_flight_edges_checked, dst_edges_checked);
    $display("%0d transfers checked", dst_updates);
  end

endmodule

bind vc_bus_sync vc_bus_sync_checker #(
    .WIDTH      (WIDTH),
    .RESET_VALUE(RESET_VALUE)
) u_vc_bus_sync_checker (
    .src_clk        (src_clk),
    .src_arst_n     (src_arst_n),
    .src_data_arst_n(src_data_arst_n),
    .dst_clk        (dst_clk),
    .dst_rst_n      (dst_rst_n),
    .hold_data      (hold_data),
    .req_toggle     (req_toggle),
    .ack_at_src     (ack_at_src),
    .req_at_dst     (req_at_dst),
    .ack_toggle     (ack_toggle),
    .src_live       (src_live),
    .dst_data       (dst_data)
);

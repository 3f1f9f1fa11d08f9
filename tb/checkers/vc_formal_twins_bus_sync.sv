// Simulation twin of the vc_bus_sync proof in formal/: the hold register is stable while a
// transfer is in flight and the destination takes the whole word on one edge, as concurrent SVA.
// A reset between two edges, which the proof models as one reset step, is tracked by a flag.

module vc_formal_twins_bus_sync #(
    parameter int unsigned WIDTH = 8,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic             src_clk,
    input logic             src_arst_n,
    input logic             dst_clk,
    input logic             dst_rst_n,
    input logic             src_idle,
    input logic             req_toggle,
    input logic [WIDTH-1:0] hold_data,
    input logic [WIDTH-1:0] dst_data
);

  // por_seen: POR since the previous rising src_clk edge; src_started: a POR has been seen.
  bit por_seen = 1'b0;
  bit src_started = 1'b0;
  bit dst_started = 1'b0;
  always @(posedge src_clk or negedge src_arst_n) begin
    if (!src_arst_n) por_seen <= 1'b1;
    else por_seen <= 1'b0;
  end
  always @(posedge src_clk) if (por_seen) src_started <= 1'b1;
  always @(posedge dst_clk) dst_started <= 1'b1;

  logic por_now;
  assign por_now = !src_arst_n || por_seen;

  // The previous edge of each side: source hold word and toggle; destination word and the word
  // the destination was to load at that edge.
  logic [WIDTH-1:0] prev_hold;
  logic             prev_toggle;
  logic [WIDTH-1:0] prev_dst_data;
  logic [WIDTH-1:0] prev_dst_load;
  logic             hold_stable;
  logic             toggle_stable;
  logic             dst_stable;
  always @(posedge src_clk) begin
    prev_hold   <= hold_data;
    prev_toggle <= req_toggle;
  end
  always @(posedge dst_clk) begin
    prev_dst_data <= dst_data;
    prev_dst_load <= dst_rst_n ? hold_data : RESET_VALUE;
  end
  assign hold_stable   = (hold_data == prev_hold);
  assign toggle_stable = (req_toggle == prev_toggle);
  assign dst_stable    = (dst_data == prev_dst_data);

  bus_hold_stable_in_flight :
  assert property (@(posedge src_clk) (src_started && !src_idle) |=> (hold_stable || por_now))
  else $fatal(1, "FAIL %m: bus_hold_stable_in_flight");

  bus_hold_change_with_new_toggle :
  assert property (@(posedge src_clk) src_started |=> (hold_stable || !toggle_stable || por_now))
  else $fatal(1, "FAIL %m: bus_hold_change_with_new_toggle");

  // A new destination word is the held word of that edge (or the reset value in reset).
  bus_dst_takes_whole_word :
  assert property (@(posedge dst_clk) dst_started |=> (dst_stable || (dst_data == prev_dst_load)))
  else $fatal(1, "FAIL %m: bus_dst_takes_whole_word");

endmodule

bind vc_bus_sync vc_formal_twins_bus_sync #(
    .WIDTH      (WIDTH),
    .RESET_VALUE(RESET_VALUE)
) u_vc_formal_twins_bus_sync (
    .src_clk   (src_clk),
    .src_arst_n(src_arst_n),
    .dst_clk   (dst_clk),
    .dst_rst_n (dst_rst_n),
    .src_idle  (src_idle),
    .req_toggle(req_toggle),
    .hold_data (hold_data),
    .dst_data  (dst_data)
);

// Simulation twin of the vc_bus_sync proof in formal/: the hold register, the whole-word and
// no-stale-word rules and the source-value reset's path, as concurrent SVA bound to every
// vc_bus_sync. Each assertion samples before its edge, so it checks what the previous edge left;
// a reset between two edges, which the proof models as one reset step, is tracked by a flag.

module vc_formal_twins_bus_sync #(
    parameter int unsigned WIDTH = 8,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic                    src_clk,
    input logic                    src_arst_n,
    input logic                    src_data_arst_n,
    input logic                    dst_clk,
    input logic                    dst_rst_n,
    input logic                    src_idle,
    input logic                    req_toggle,
    input logic        [WIDTH-1:0] hold_data,
    input logic        [WIDTH-1:0] dst_data,
    input logic                    req_at_dst,
    input logic                    ack_toggle,
    input logic                    src_live,
    input logic                    src_reset_stretched_n,
    input logic                    src_reset_meta,
    input logic        [WIDTH-1:0] candidate,
    input int unsigned             candidate_age
);

  // por_seen: POR since the previous rising src_clk edge; src_started: a POR has been seen.
  bit por_seen = 1'b0;
  bit src_started = 1'b0;
  always @(posedge src_clk or negedge src_arst_n) begin
    if (!src_arst_n) por_seen <= 1'b1;
    else por_seen <= 1'b0;
  end
  always @(posedge src_clk) if (por_seen) src_started <= 1'b1;

  logic por_now;
  assign por_now = !src_arst_n || por_seen;

  // Source side: the previous edge's hold word, toggle and in-flight flag, and a source-value
  // reset since the previous edge.
  logic [WIDTH-1:0] prev_hold;
  logic             prev_toggle;
  logic             prev_in_flight;
  bit               data_reset_since_edge = 1'b0;
  always @(posedge src_clk) begin
    prev_hold      <= hold_data;
    prev_toggle    <= req_toggle;
    prev_in_flight <= !src_idle;
  end
  always @(posedge src_clk or negedge src_data_arst_n) begin
    if (!src_data_arst_n) data_reset_since_edge <= 1'b1;
    else data_reset_since_edge <= 1'b0;
  end

  logic hold_reset_now;
  assign hold_reset_now = (data_reset_since_edge || !src_data_arst_n) && (hold_data == RESET_VALUE);

  bus_hold_stable_in_flight :
  assert property (@(posedge src_clk) (src_started && prev_in_flight) |-> ((hold_data == prev_hold)
      || hold_reset_now || por_now))
  else $fatal(1, "FAIL %m: bus_hold_stable_in_flight");

  bus_hold_change_with_new_toggle :
  assert property (@(posedge src_clk) (src_started && (hold_data != prev_hold)) |-> ((req_toggle
      != prev_toggle) || hold_reset_now || por_now))
  else $fatal(1, "FAIL %m: bus_hold_change_with_new_toggle");

  // Destination side: the word taken from the hold register at its edge, whether a source-value
  // reset came after it and whether that reset reached the destination, and the destination
  // edges since the source-value reset fell.
  bit                      dst_started = 1'b0;
  bit                      dst_reset_seen = 1'b0;
  logic        [WIDTH-1:0] prev_dst_data;
  logic        [WIDTH-1:0] taken_word;
  bit                      taken_reset_seen = 1'b0;
  bit                      reset_reached_dst = 1'b0;
  int unsigned             dst_edges_in_reset = 0;
  logic                    take_now;
  assign take_now = dst_rst_n && src_live && (candidate_age == 0) && (req_at_dst != ack_toggle);

  // The checks start at the first edge the destination is in reset, as the proof starts from
  // reset: before it the random power-up state may meet an edge in the step POR falls.
  always @(posedge dst_clk) begin
    if (!dst_rst_n) dst_started <= 1'b1;
    prev_dst_data <= dst_data;
    if (!dst_rst_n) dst_reset_seen <= 1'b1;
    if (take_now) taken_word <= hold_data;
    if (take_now) reset_reached_dst <= 1'b0;
    else if (taken_reset_seen && !src_live) reset_reached_dst <= 1'b1;
  end
  always @(posedge dst_clk or negedge src_data_arst_n) begin
    if (!src_data_arst_n) taken_reset_seen <= 1'b1;
    else if (take_now) taken_reset_seen <= 1'b0;
  end
  // An edge in the very time step the reset falls is not counted: which of the two a zero-delay
  // simulator takes first is event order, as a reset inside the first stage's setup window is
  // metastability in silicon, and the proof's reset step comes before its edge.
  always @(posedge dst_clk or posedge src_data_arst_n) begin
    if (src_data_arst_n) dst_edges_in_reset <= 0;
    else if ((dst_edges_in_reset < 7) && !$sampled(src_data_arst_n))
      dst_edges_in_reset <= dst_edges_in_reset + 1;
  end

  logic dst_changed;
  assign dst_changed = dst_started && (dst_data != prev_dst_data);

  bus_dst_takes_whole_word :
  assert property (@(posedge dst_clk) dst_changed |-> ((dst_data == RESET_VALUE)
      || (dst_data == taken_word)))
  else $fatal(1, "FAIL %m: bus_dst_takes_whole_word");

  bus_no_stale_word_after_reset :
  assert property (@(posedge dst_clk) dst_changed |-> ((dst_data == RESET_VALUE)
      || !reset_reached_dst))
  else $fatal(1, "FAIL %m: bus_no_stale_word_after_reset");

  bus_reset_word_within_three_edges :
  assert property (@(posedge dst_clk) (dst_started && (dst_edges_in_reset >= 3)) |-> (dst_data
      == RESET_VALUE))
  else $fatal(1, "FAIL %m: bus_reset_word_within_three_edges");

  bus_reset_path_stages :
  assert property (@(posedge dst_clk) dst_started |-> ((src_data_arst_n || !src_reset_stretched_n)
      && ((dst_edges_in_reset < 1) || !src_reset_meta) && ((dst_edges_in_reset < 2) || !src_live)
      ))
  else $fatal(1, "FAIL %m: bus_reset_path_stages");

  // The proof's lemma on its own reset synchronizer, as far as this module sees it: POR holds
  // the destination in reset.
  bus_dst_reset_order :
  assert property (@(posedge dst_clk) dst_started |-> (src_arst_n || !dst_rst_n))
  else $fatal(1, "FAIL %m: bus_dst_reset_order");

  bus_checked_word_is_taken :
  assert property (@(posedge dst_clk) dst_reset_seen |-> ((candidate_age == 0) || ((candidate
      == taken_word) && !reset_reached_dst)))
  else $fatal(1, "FAIL %m: bus_checked_word_is_taken");

endmodule

bind vc_bus_sync vc_formal_twins_bus_sync #(
    .WIDTH      (WIDTH),
    .RESET_VALUE(RESET_VALUE)
) u_vc_formal_twins_bus_sync (
    .src_clk              (src_clk),
    .src_arst_n           (src_arst_n),
    .src_data_arst_n      (src_data_arst_n),
    .dst_clk              (dst_clk),
    .dst_rst_n            (dst_rst_n),
    .src_idle             (src_idle),
    .req_toggle           (req_toggle),
    .hold_data            (hold_data),
    .dst_data             (dst_data),
    .req_at_dst           (req_at_dst),
    .ack_toggle           (ack_toggle),
    .src_live             (src_live),
    .src_reset_stretched_n(src_reset_stretched_n),
    .src_reset_meta       (u_src_reset_sync.meta_stage),
    .candidate            (candidate),
    .candidate_age        (int'(candidate_age))
);

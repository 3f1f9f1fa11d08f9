// Formal harness and properties of vc_bus_sync: the source hold register is stable while a
// transfer is in flight and changes only with a new request toggle, and the destination takes
// the whole held word on one edge.
module vc_bus_sync_props
  import vc_pkg::*;
#(
    parameter int unsigned WIDTH = FIELD_W,
    parameter logic [WIDTH-1:0] RESET_VALUE = 8'hA5
) (
    input logic             src_clk,
    input logic             dst_clk,
    input logic             por_n,
    input logic [WIDTH-1:0] src_data
);

  // Two clocks: multiclock with clk2fflogic, so both clocks and POR are free signals that change
  // in any order and at any step, and the asynchronous source reset acts between edges as in
  // silicon. The destination reset comes from the block's own POR reset synchronizer, as in
  // vc_sys_sync; the source data is free at every step. The control path does not depend on the
  // width and every data bit has the same mux, so one 8-bit field with a mixed reset value stands
  // for the block's 64 bits (at 64 bits the base case did not finish within the time budget).
  logic             dst_rst_n;
  logic [WIDTH-1:0] dst_data;

  vc_reset_sync u_dst_reset_sync (
      .clk   (dst_clk),
      .arst_n(por_n),
      .rst_n (dst_rst_n)
  );

  vc_bus_sync #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_bus_sync (
      .src_clk   (src_clk),
      .src_arst_n(por_n),
      .src_data  (src_data),
      .dst_clk   (dst_clk),
      .dst_rst_n (dst_rst_n),
      .dst_data  (dst_data)
  );

  // ------------------------------------------------------------------
  // Source side: history of the previous rising src_clk edge. These proof-only flops take POR
  // like the source flops, so a POR between two edges is never read as a change.
  // ------------------------------------------------------------------
  logic             src_hist_valid = 1'b0;
  logic [WIDTH-1:0] prev_hold;
  logic             prev_toggle;
  logic             prev_in_flight;

  always_ff @(posedge src_clk or negedge por_n) begin
    if (!por_n) begin
      src_hist_valid <= 1'b0;
      prev_hold      <= RESET_VALUE;
      prev_toggle    <= 1'b0;
      prev_in_flight <= 1'b0;
    end else begin
      src_hist_valid <= 1'b1;
      prev_hold      <= u_bus_sync.hold_data;
      prev_toggle    <= u_bus_sync.req_toggle;
      prev_in_flight <= !u_bus_sync.src_idle;
    end
  end

  // Every signal below changes only at a rising src_clk edge or at POR, so checking at every
  // step is the same as checking after each edge, and stays inductive while the clock is stopped.
  always_comb begin
    bus_hold_stable_in_flight :
    assert ((src_hist_valid && prev_in_flight) -> (u_bus_sync.hold_data == prev_hold));
  end

  always_comb begin
    bus_hold_change_with_new_toggle :
    assert ((src_hist_valid && (u_bus_sync.hold_data != prev_hold))
        -> (u_bus_sync.req_toggle != prev_toggle));
  end

  // ------------------------------------------------------------------
  // Destination side: history of the previous rising dst_clk edge (its flops reset
  // synchronously, so the history needs no reset).
  // ------------------------------------------------------------------
  logic             dst_hist_valid = 1'b0;
  logic [WIDTH-1:0] prev_dst_data;
  logic [WIDTH-1:0] prev_hold_at_dst;
  logic             prev_dst_rst_n;

  always_ff @(posedge dst_clk) begin
    dst_hist_valid   <= 1'b1;
    prev_dst_data    <= dst_data;
    prev_hold_at_dst <= u_bus_sync.hold_data;
    prev_dst_rst_n   <= dst_rst_n;
  end

  // A new destination word is the held word of that edge (or the reset value in reset): every
  // bit changes together, never a mix of two source values.
  always_comb begin
    bus_dst_takes_whole_word :
    assert ((dst_hist_valid && (dst_data != prev_dst_data)) -> (prev_dst_rst_n
        ? (dst_data == prev_hold_at_dst) : (dst_data == RESET_VALUE)));
  end

endmodule

// Handshake bus synchronizer: a req/ack toggle pair carries a multi-bit value
// from src_clk to dst_clk so that every bit of dst_data changes on one edge.
module vc_bus_sync #(
    parameter int unsigned WIDTH = 8,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             src_clk,
    input  logic             src_arst_n,
    input  logic [WIDTH-1:0] src_data,
    input  logic             dst_clk,
    input  logic             dst_rst_n,
    output logic [WIDTH-1:0] dst_data
);

  logic [WIDTH-1:0] hold_data;
  logic             req_toggle;
  logic             ack_at_src;
  logic             src_idle;
  logic             req_at_dst;
  logic             ack_toggle;

  // ------------------------------------------------------------------
  // Source side. hold_data only changes while no transfer is in flight
  // (req equals the returned ack), so the destination always samples a
  // settled value: the hold_data -> dst_data path is a bounded-skew
  // datapath crossing, not a synchronizer.
  // ------------------------------------------------------------------
  assign src_idle = (req_toggle == ack_at_src);

  // Asynchronous power-on reset: the destination copy must be defined from
  // power-up even while src_clk is stopped.
  always_ff @(posedge src_clk or negedge src_arst_n) begin
    if (!src_arst_n) begin
      hold_data  <= RESET_VALUE;
      req_toggle <= 1'b0;
    end else if (src_idle && (src_data != hold_data)) begin
      hold_data  <= src_data;
      req_toggle <= ~req_toggle;
    end
  end

  // No reset on the returning ack: a stale value only reads as a transfer in
  // flight, which clears two src_clk edges after the destination leaves reset.
  vc_sync_2ff #(
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk  (src_clk),
      .rst_n(1'b1),
      .d    (ack_toggle),
      .q    (ack_at_src)
  );

  // ------------------------------------------------------------------
  // Destination side: a change of the synchronized req loads the whole
  // hold register at once and returns the ack.
  // ------------------------------------------------------------------
  vc_sync_2ff #(
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (req_toggle),
      .q    (req_at_dst)
  );

  always_ff @(posedge dst_clk) begin
    if (!dst_rst_n) begin
      dst_data   <= RESET_VALUE;
      ack_toggle <= 1'b0;
    end else if (req_at_dst != ack_toggle) begin
      dst_data   <= hold_data;
      ack_toggle <= req_at_dst;
    end
  end

endmodule

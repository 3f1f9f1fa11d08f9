// Handshake bus synchronizer: a req/ack toggle pair carries a multi-bit value
// from src_clk to dst_clk so that every bit of dst_data changes on one edge.
// An asynchronous reset of the source value reaches dst_data as RESET_VALUE,
// in one word and with src_clk stopped; no mixed or stale word follows it.
module vc_bus_sync #(
    parameter int unsigned WIDTH = 8,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             src_clk,
    input  logic             src_arst_n,
    input  logic             src_data_arst_n,
    input  logic [WIDTH-1:0] src_data,
    input  logic             dst_clk,
    input  logic             dst_rst_n,
    output logic [WIDTH-1:0] dst_data
);

  // Destination edges from taking a word to showing it: a source-value reset
  // that changed the word as it was taken is seen by then (two synchronizer
  // edges, one more if the first stage resolves late).
  localparam int unsigned CHECK_EDGES = 3;
  localparam int unsigned AGE_W = $clog2(CHECK_EDGES + 1);
  localparam logic [AGE_W-1:0] AGE_SHOW = AGE_W'(CHECK_EDGES);

  logic [WIDTH-1:0] hold_data;
  logic             req_toggle;
  logic             ack_at_src;
  logic             src_idle;
  logic             req_at_dst;
  logic             ack_toggle;
  logic             src_reset_stretched_n;
  logic             src_live;
  logic [WIDTH-1:0] candidate;
  logic [AGE_W-1:0] candidate_age;

  // ------------------------------------------------------------------
  // Source side. hold_data only changes while no transfer is in flight
  // (req equals the returned ack), or at a source-value reset; the
  // destination drops any word taken near such a reset, so the
  // hold_data -> candidate path is a bounded-skew datapath crossing.
  // ------------------------------------------------------------------
  assign src_idle = (req_toggle == ack_at_src);

  // Asynchronous power-on reset of the handshake: a source-value reset alone
  // must neither fake nor cancel a transfer.
  always_ff @(posedge src_clk or negedge src_arst_n) begin
    if (!src_arst_n) begin
      req_toggle <= 1'b0;
    end else if (src_idle && (src_data != hold_data)) begin
      req_toggle <= ~req_toggle;
    end
  end

  // The hold register follows the source value's reset at once: a word
  // sampled at the edge that reset cuts is overwritten, and a transfer in
  // flight then carries RESET_VALUE instead of a word from before it.
  always_ff @(posedge src_clk or negedge src_data_arst_n) begin
    if (!src_data_arst_n) begin
      hold_data <= RESET_VALUE;
    end else if (src_idle && (src_data != hold_data)) begin
      hold_data <= src_data;
    end
  end

  // The destination's acknowledge resets to 0 with POR; so does its copy.
  vc_sync_2ff_arst #(
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk   (src_clk),
      .arst_n(src_arst_n),
      .d     (ack_toggle),
      .q     (ack_at_src)
  );

  // ------------------------------------------------------------------
  // Destination side: a change of the synchronized req takes the whole
  // hold register as a candidate; CHECK_EDGES later it is shown and the
  // ack returns, unless a source-value reset was seen meanwhile.
  // ------------------------------------------------------------------
  vc_sync_2ff #(
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (req_toggle),
      .q    (req_at_dst)
  );

  // Source-value reset into dst_clk: the reset synchronizer catches a pulse of
  // any width with dst_clk stopped, the synchronizer after it makes its
  // assertion synchronous as well, so the reset word loads on one edge.
  vc_reset_sync u_src_reset_stretch (
      .clk   (dst_clk),
      .arst_n(src_data_arst_n),
      .rst_n (src_reset_stretched_n)
  );

  vc_sync_2ff #(
      .RESET_VALUE(1'b0)
  ) u_src_reset_sync (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (src_reset_stretched_n),
      .q    (src_live)
  );

  // Candidate: datapath, read only while candidate_age is non-zero.
  always_ff @(posedge dst_clk) begin
    if ((candidate_age == '0) && (req_at_dst != ack_toggle)) begin
      candidate <= hold_data;
    end
  end

  // The ack returns only when a candidate is shown: a dropped one leaves its
  // request pending, and the source keeps hold_data, so it is taken again.
  always_ff @(posedge dst_clk) begin
    if (!dst_rst_n) begin
      dst_data      <= RESET_VALUE;
      ack_toggle    <= 1'b0;
      candidate_age <= '0;
    end else if (!src_live) begin
      dst_data      <= RESET_VALUE;
      candidate_age <= '0;
    end else if (candidate_age == '0) begin
      if (req_at_dst != ack_toggle) begin
        candidate_age <= AGE_W'(1);
      end
    end else if (candidate_age == AGE_SHOW) begin
      dst_data      <= candidate;
      ack_toggle    <= req_at_dst;
      candidate_age <= '0;
    end else begin
      candidate_age <= candidate_age + 1'b1;
    end
  end

endmodule

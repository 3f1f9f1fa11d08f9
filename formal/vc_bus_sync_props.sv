// Formal harness and properties of vc_bus_sync: the source hold register is stable while a
// transfer is in flight and changes only with a new request toggle (or to the reset word at a
// source-value reset); the destination shows only the reset word or a word taken from the hold
// register at one edge, never a word taken before a source-value reset once that reset has
// reached it, and shows the reset word within three edges of a source-value reset.
module vc_bus_sync_props
  import vc_pkg::*;
#(
    parameter int unsigned WIDTH = NUM_FIELDS_DEFAULT * FIELD_W,
    parameter logic [WIDTH-1:0] RESET_VALUE = FIELD_RESET_DEFAULT
) (
    input logic             src_clk,
    input logic             dst_clk,
    input logic             por_n,
    input logic             data_rst_n,
    input logic [WIDTH-1:0] src_data
);

  // Two clocks: multiclock with clk2fflogic, so both clocks, POR and the source-value reset are
  // free signals that change in any order and at any step, and the asynchronous resets act
  // between edges as in silicon. The source-value reset is TRST* AND POR in the block, so POR
  // implies it. The destination reset comes from the block's own POR reset synchronizer, as in
  // vc_sys_sync; the source data is free at every step. Width and reset value are the block's
  // field bus at its defaults (NUM_FIELDS x 8 bits, the chip map's reset word).
  always_comb begin
    bus_por_resets_data : assume (por_n || !data_rst_n);
  end

  // The block starts in power-on reset: por_n is low until this proof-only flop has seen it low.
  logic por_seen = 1'b0;

  always_ff @(posedge src_clk or negedge por_n) begin
    if (!por_n) begin
      por_seen <= 1'b1;
    end else begin
      por_seen <= por_seen;
    end
  end

  always_comb begin
    bus_starts_in_por : assume (por_seen || !por_n);
  end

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
      .src_clk        (src_clk),
      .src_arst_n     (por_n),
      .src_data_arst_n(data_rst_n),
      .src_data       (src_data),
      .dst_clk        (dst_clk),
      .dst_rst_n      (dst_rst_n),
      .dst_data       (dst_data)
  );

  // ------------------------------------------------------------------
  // Source side: history of the previous rising src_clk edge, and whether a source-value reset
  // has been seen since. These proof-only flops take POR like the source flops, so a POR between
  // two edges is never read as a change.
  // ------------------------------------------------------------------
  logic             src_hist_valid = 1'b0;
  logic [WIDTH-1:0] prev_hold;
  logic             prev_toggle;
  logic             prev_in_flight;
  logic             data_reset_since_edge;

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

  always_ff @(posedge src_clk or negedge data_rst_n) begin
    if (!data_rst_n) begin
      data_reset_since_edge <= 1'b1;
    end else begin
      data_reset_since_edge <= 1'b0;
    end
  end

  logic hold_reset_now;
  assign hold_reset_now = (data_reset_since_edge || !data_rst_n)
      && (u_bus_sync.hold_data == RESET_VALUE);

  // Every signal below changes only at a rising src_clk edge or at a reset, so checking at every
  // step is the same as checking after each edge, and stays inductive while the clock is stopped.
  always_comb begin
    bus_hold_stable_in_flight :
    assert (!(src_hist_valid && prev_in_flight) || (u_bus_sync.hold_data == prev_hold)
        || hold_reset_now);
  end

  always_comb begin
    bus_hold_change_with_new_toggle :
    assert (!(src_hist_valid && (u_bus_sync.hold_data != prev_hold))
        || (u_bus_sync.req_toggle != prev_toggle) || hold_reset_now);
  end

  // ------------------------------------------------------------------
  // Destination side. A word is taken at the edge where the synchronized request differs from
  // the acknowledge and no word is being checked; the proof keeps its own copy of the hold
  // register from that edge, and whether a source-value reset has come since (asynchronously)
  // and whether that reset has reached the destination (an edge with src_live low) since.
  // ------------------------------------------------------------------
  logic             dst_hist_valid = 1'b0;
  logic [WIDTH-1:0] prev_dst_data;
  logic [WIDTH-1:0] taken_word;
  logic             taken_reset_seen = 1'b0;
  logic             reset_reached_dst = 1'b0;
  logic             take_now;
  logic [      2:0] dst_edges_in_reset = '0;

  assign take_now = dst_rst_n && u_bus_sync.src_live && (u_bus_sync.candidate_age == '0)
      && (u_bus_sync.req_at_dst != u_bus_sync.ack_toggle);

  logic dst_reset_seen = 1'b0;

  always_ff @(posedge dst_clk) begin
    dst_hist_valid <= 1'b1;
    if (!dst_rst_n) begin
      dst_reset_seen <= 1'b1;
    end
    prev_dst_data <= dst_data;
    if (take_now) begin
      taken_word <= u_bus_sync.hold_data;
    end
  end

  // Set by a source-value reset at once, cleared when a new word is taken.
  always_ff @(posedge dst_clk or negedge data_rst_n) begin
    if (!data_rst_n) begin
      taken_reset_seen <= 1'b1;
    end else if (take_now) begin
      taken_reset_seen <= 1'b0;
    end
  end

  always_ff @(posedge dst_clk) begin
    if (take_now) begin
      reset_reached_dst <= 1'b0;
    end else if (taken_reset_seen && !u_bus_sync.src_live) begin
      reset_reached_dst <= 1'b1;
    end
  end

  // Destination edges since the source-value reset fell, while it stays low (saturating).
  always_ff @(posedge dst_clk or posedge data_rst_n) begin
    if (data_rst_n) begin
      dst_edges_in_reset <= '0;
    end else if (dst_edges_in_reset != '1) begin
      dst_edges_in_reset <= dst_edges_in_reset + 1'b1;
    end
  end

  logic dst_changed;
  assign dst_changed = dst_hist_valid && (dst_data != prev_dst_data);

  // A new destination word is the reset word or the word taken from the hold register at one
  // edge: every bit changes together, never a mix of two source values.
  always_comb begin
    bus_dst_takes_whole_word :
    assert (!dst_changed || (dst_data == RESET_VALUE) || (dst_data == taken_word));
  end

  // No word taken before a source-value reset is shown once that reset has reached the
  // destination: the reset word is never followed by a stale word.
  always_comb begin
    bus_no_stale_word_after_reset :
    assert (!dst_changed || (dst_data == RESET_VALUE) || !reset_reached_dst);
  end

  // With the source-value reset held low for three destination edges, the destination shows the
  // reset word (TCK may be stopped).
  always_comb begin
    bus_reset_word_within_three_edges :
    assert (!(dst_hist_valid && (dst_edges_in_reset >= 3'd3)) || (dst_data == RESET_VALUE));
  end

  // Auxiliary invariants for the induction: the source-value reset's path into dst_clk, stage by
  // stage, while the reset is held.
  always_comb begin
    bus_reset_path_stages :
    assert ((data_rst_n || !u_bus_sync.src_reset_stretched_n)
        && (!(dst_edges_in_reset >= 3'd1) || !u_bus_sync.u_src_reset_sync.meta_stage)
        && (!(dst_edges_in_reset >= 3'd2) || !u_bus_sync.src_live));
  end

  // ... the destination's reset synchronizer: it releases only after an edge in reset ...
  always_comb begin
    bus_dst_reset_order :
    assert ((!u_dst_reset_sync.sync_stage || u_dst_reset_sync.meta_stage)
        && (!u_dst_reset_sync.meta_stage || dst_reset_seen) && (por_n || !dst_rst_n));
  end

  // ... and the word being checked, once the destination has been in reset: it is the proof's
  // copy, and none is being checked once a source-value reset has reached the destination.
  always_comb begin
    bus_checked_word_is_taken :
    assert (!dst_reset_seen || (u_bus_sync.candidate_age == '0) || ((u_bus_sync.candidate == taken_word)
        && !reset_reached_dst));
  end

endmodule

`timescale 1ns / 1ps
// Reference check of one handshake bus synchronizer from its ports: every destination word is a
// word the source held at one of its rising edges or the reset value of a source reset (never a
// mix of two), words arrive in source order, the reset value holds while the destination is in
// reset, and settle() finds the last source word at the destination.
module tb_bus_sync_model #(
    parameter string                   NAME        = "bus",
    parameter int unsigned             WIDTH       = 8,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic             src_clk,
    input logic             src_arst_n,
    input logic             src_data_arst_n,
    input logic [WIDTH-1:0] src_data,
    input logic             dst_clk,
    input logic             dst_rst_n,
    input logic [WIDTH-1:0] dst_data
);

  localparam int unsigned MAX_HISTORY = 65536;

  string tag = "unknown";

  // Source words as the source flops sample them, in order, with a reset-value entry per reset.
  logic [WIDTH-1:0] history[MAX_HISTORY];
  int unsigned history_count = 0;
  int unsigned matched_index = 0;
  int unsigned arrivals = 0;
  int unsigned words_checked = 0;
  logic [WIDTH-1:0] last_dst;
  logic last_dst_rst_n = 1'b1;
  bit armed = 1'b0;
  bit dst_was_reset = 1'b0;

  function automatic void fail(input string reason);
    $display("FAIL %s: %s: %s (at %0.3f ns)", tag, NAME, reason, $realtime);
    $fatal(1);
  endfunction

  // A source reset (POR, or the source-value reset at TRST*) appends the reset value as a new
  // entry: a word that arrived just before the reset is still checked against the words before
  // it, and once the destination has shown the reset only this entry and later ones may arrive.
  int unsigned reset_index = 0;
  function automatic void mark_reset();
    if (history_count >= MAX_HISTORY) fail("source history overflow");
    history[history_count] = RESET_VALUE;
    reset_index = history_count;
    history_count++;
  endfunction

  always @(negedge src_arst_n) begin
    if (!armed) begin
      history_count = 0;
      matched_index = 0;
    end
    armed = 1'b1;
    mark_reset();
  end

  always @(negedge src_data_arst_n) if (armed && src_arst_n === 1'b1) mark_reset();

  always @(posedge src_clk) begin
    if (armed && src_arst_n === 1'b1) begin
      if (history_count >= MAX_HISTORY) begin
        // Keep the search window bounded: drop everything before the last matched word.
        for (int unsigned index = matched_index; index < history_count; index++)
        history[index-matched_index] = history[index];
        history_count -= matched_index;
        matched_index = 0;
        if (history_count >= MAX_HISTORY) fail("source history overflow");
      end
      if (history[history_count-1] !== src_data) begin
        history[history_count] = src_data;
        history_count++;
      end
    end
  end

  // dst_data as sampled here is the value after the previous destination edge.
  always @(posedge dst_clk) begin
    if (armed && dst_was_reset) begin
      if (^dst_data === 1'bx) fail($sformatf("destination word %h has unknown bits", dst_data));
      if (last_dst_rst_n !== 1'b1) begin
        if (dst_data !== RESET_VALUE)
          fail($sformatf(
               "destination word %h after a reset edge, expected the reset value %h",
               dst_data,
               RESET_VALUE
               ));
        matched_index = 0;
      end else if (dst_data !== last_dst) begin
        int unsigned found;
        found = history_count;
        for (int unsigned index = matched_index; index < history_count; index++) begin
          if (history[index] === dst_data) begin
            found = index;
            break;
          end
        end
        if (found == history_count)
          fail($sformatf(
               "destination word %h was never held by the source since its last match %h",
               dst_data,
               history[matched_index]
               ));
        matched_index = found;
        arrivals++;
      end
      words_checked++;
    end
    last_dst = dst_data;
    last_dst_rst_n = dst_rst_n;
    if (armed && dst_rst_n === 1'b0) dst_was_reset = 1'b1;
  end

  // After the source has been stable long enough, its word must be at the destination.
  function automatic void check_settled();
    if (dst_data !== src_data)
      fail($sformatf(
           "destination word %h, the stable source word %h never arrived", dst_data, src_data));
  endfunction

endmodule

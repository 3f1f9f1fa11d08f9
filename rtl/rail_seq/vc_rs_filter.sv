// Power-good glitch filter of one rail: the output takes the synchronized
// level once it has differed from the output on filter_len + 1 consecutive
// edges, so a pulse of up to filter_len cycles never reaches the sequencer.
module vc_rs_filter
  import vc_rs_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                level,
    input  logic [FILTER_W-1:0] filter_len,
    output logic                good
);

  logic [FILTER_W-1:0] count_q;
  logic                good_q;

  // The count compares with >=, so a length lowered mid-count still flips at
  // the next differing edge instead of waiting for a wrap.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      good_q  <= 1'b0;
    end else if (level == good_q) begin
      count_q <= '0;
    end else if (count_q >= filter_len) begin
      count_q <= '0;
      good_q  <= level;
    end else begin
      count_q <= count_q + 1'b1;
    end
  end

  assign good = good_q;

endmodule

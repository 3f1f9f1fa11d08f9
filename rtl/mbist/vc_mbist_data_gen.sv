// Data-background generator: the solid background (k = 0) and the stripe backgrounds
// (k >= 1: bit i is bit k-1 of i), with the pattern select applied (D, ~D, D^M, D^~M).
module vc_mbist_data_gen
  import vc_mbist_pkg::*;
#(
    parameter int unsigned WIDTH = WIDTH_DEFAULT
) (
    input  logic [BG_IDX_W-1:0] bg,
    input  logic [         1:0] xsel,
    output logic [   WIDTH-1:0] pattern
);

  logic [WIDTH-1:0] background;
  logic [WIDTH-1:0] mask_pattern;

  always_comb begin
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      if (bg == '0) begin
        background[bit_index] = 1'b0;
      end else begin
        background[bit_index] = ((bit_index >> (int'(bg) - 1)) & 1) != 0;
      end
      // M: the even bits, the write-mask check's mask pattern.
      mask_pattern[bit_index] = (bit_index % 2) == 0;
    end
  end

  always_comb begin
    unique case (xsel)
      XSEL_D: pattern = background;
      XSEL_NOT_D: pattern = ~background;
      XSEL_D_M: pattern = background ^ mask_pattern;
      XSEL_D_NOT_M: pattern = background ^ ~mask_pattern;
      default: pattern = background;
    endcase
  end

endmodule

// Address generator: one counter, loaded with the first address of an element's direction and
// stepped up or down, with the last address of the current direction detected.
module vc_mbist_addr_gen #(
    parameter int unsigned WORDS  = 1024,
    parameter int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              load,
    input  logic              load_dir,
    input  logic              step,
    input  logic              dir,
    output logic [ADDR_W-1:0] addr,
    output logic              at_last
);

  localparam logic [ADDR_W-1:0] LAST_UP = ADDR_W'(WORDS - 1);

  logic [ADDR_W-1:0] addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      addr_q <= '0;
    end else if (load) begin
      addr_q <= load_dir ? LAST_UP : '0;
    end else if (step) begin
      addr_q <= dir ? (addr_q - 1'b1) : (addr_q + 1'b1);
    end
  end

  assign addr = addr_q;
  assign at_last = dir ? (addr_q == '0) : (addr_q == LAST_UP);

endmodule

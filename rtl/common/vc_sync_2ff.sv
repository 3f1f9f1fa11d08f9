// Two-flop synchronizer: the only place a single-bit signal enters a clock
// domain. Reset is synchronous; tie rst_n high for a datapath synchronizer.
module vc_sync_2ff #(
    parameter logic RESET_VALUE = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic d,
    output logic q
);

  // async_reg marks the pair for CDC review and for back ends that honour it
  // (no retiming, stages placed together); the flow here does not act on it.
  (* async_reg = "true" *)logic meta_stage;
  (* async_reg = "true" *)logic sync_stage;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      meta_stage <= RESET_VALUE;
      sync_stage <= RESET_VALUE;
    end else begin
      meta_stage <= d;
      sync_stage <= meta_stage;
    end
  end

  assign q = sync_stage;

endmodule

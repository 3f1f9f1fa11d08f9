// Two-flop synchronizer with asynchronous reset: takes RESET_VALUE at once
// while arst_n is low, with its clock stopped, so the value it reports is
// defined from power-up. Release is synchronized by the pair itself.
module vc_sync_2ff_arst #(
    parameter logic RESET_VALUE = 1'b0
) (
    input  logic clk,
    input  logic arst_n,
    input  logic d,
    output logic q
);

  // async_reg marks the pair for CDC review and for back ends that honour it
  // (no retiming, stages placed together); the flow here does not act on it.
  (* async_reg = "true" *)logic meta_stage;
  (* async_reg = "true" *)logic sync_stage;

  // A release near a clock edge can leave meta_stage metastable, as a data
  // change can; the second stage resolves either.
  always_ff @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      meta_stage <= RESET_VALUE;
      sync_stage <= RESET_VALUE;
    end else begin
      meta_stage <= d;
      sync_stage <= meta_stage;
    end
  end

  assign q = sync_stage;

endmodule

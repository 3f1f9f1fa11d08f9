// Reset synchronizer: asserts asynchronously with arst_n, releases on the
// second rising clk edge after arst_n rises, so release meets recovery time.
module vc_reset_sync (
    input  logic clk,
    input  logic arst_n,
    output logic rst_n
);

  (* async_reg = "true" *)logic meta_stage;
  (* async_reg = "true" *)logic sync_stage;

  // The one flop pair whose asynchronous reset is intrinsic: the domain must
  // enter reset even with its clock stopped.
  always_ff @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      meta_stage <= 1'b0;
      sync_stage <= 1'b0;
    end else begin
      meta_stage <= 1'b1;
      sync_stage <= meta_stage;
    end
  end

  assign rst_n = sync_stage;

endmodule

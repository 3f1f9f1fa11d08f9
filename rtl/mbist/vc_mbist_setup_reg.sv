// MBIST_SETUP register (TCK): setup update stage written at Update-DR, read back at Capture-DR
// together with the TCK copy of the last run's status and diagnosis.
module vc_mbist_setup_reg
  import vc_mbist_pkg::*;
#(
    parameter int unsigned WIDTH  = WIDTH_DEFAULT,
    parameter int unsigned NUM_BG = num_bg_of(WIDTH),
    parameter int unsigned DIAG_W = STATUS_W + 3 * WIDTH
) (
    input  logic                tck,
    input  logic                tck_rst_n,
    input  logic                select,
    input  logic                capture_dr,
    input  logic                shift_dr,
    input  logic                update_dr,
    input  logic                tdi,
    output logic                tdo,
    input  logic   [DIAG_W-1:0] diag_tck,
    output setup_t              setup_q
);

  localparam int unsigned DR_W = SETUP_W + DIAG_W;
  localparam setup_t SETUP_RESET = default_setup(NUM_BG);

  logic [DR_W-1:0] shift_q;

  // Shift stage: datapath, no reset; bit 0 goes out first.
  always_ff @(posedge tck) begin
    if (select && capture_dr) begin
      shift_q <= {diag_tck, setup_q};
    end else if (select && shift_dr) begin
      shift_q <= {tdi, shift_q[DR_W-1:1]};
    end
  end

  assign tdo = shift_q[0];

  // Update stage at the falling edge in Update-DR, as 1149.1 has it; TRST* and POR restore the
  // default test with TCK stopped.
  always_ff @(negedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      setup_q <= SETUP_RESET;
    end else if (select && update_dr) begin
      setup_q <= shift_q[SETUP_W-1:0];
    end
  end

endmodule

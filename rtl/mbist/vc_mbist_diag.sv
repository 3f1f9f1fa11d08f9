// Diagnosis registers: saturating fail count, cumulative per-bit fail map and the record of the
// first failing read of the run; cleared when a run is accepted.
module vc_mbist_diag
  import vc_mbist_pkg::*;
#(
    parameter int unsigned WIDTH  = WIDTH_DEFAULT,
    parameter int unsigned ADDR_W = $clog2(WORDS_DEFAULT)
) (
    input logic                 sys_clk,
    input logic                 sys_rst_n,
          vc_mbist_fail_if.diag fail
);

  localparam logic [FAIL_COUNT_W-1:0] COUNT_MAX = '1;

  logic                    any_fail_q;
  logic [FAIL_COUNT_W-1:0] fail_count_q;
  logic [       WIDTH-1:0] fail_map_q;
  logic [      ADDR_W-1:0] ff_addr_q;
  logic [  ELEM_IDX_W-1:0] ff_elem_q;
  logic [    OP_IDX_W-1:0] ff_op_q;
  logic [    BG_IDX_W-1:0] ff_bg_q;
  logic                    ff_mask_phase_q;
  logic [       WIDTH-1:0] ff_expected_q;
  logic [       WIDTH-1:0] ff_read_q;

  always_ff @(posedge sys_clk) begin
    if (!sys_rst_n || fail.clear) begin
      any_fail_q      <= 1'b0;
      fail_count_q    <= '0;
      fail_map_q      <= '0;
      ff_addr_q       <= '0;
      ff_elem_q       <= '0;
      ff_op_q         <= '0;
      ff_bg_q         <= '0;
      ff_mask_phase_q <= 1'b0;
      ff_expected_q   <= '0;
      ff_read_q       <= '0;
    end else if (fail.fail) begin
      any_fail_q <= 1'b1;
      if (fail_count_q != COUNT_MAX) begin
        fail_count_q <= fail_count_q + 1'b1;
      end
      fail_map_q <= fail_map_q | fail.syndrome;
      if (!any_fail_q) begin
        ff_addr_q       <= fail.addr;
        ff_elem_q       <= fail.elem;
        ff_op_q         <= fail.op;
        ff_bg_q         <= fail.bg;
        ff_mask_phase_q <= fail.mask_phase;
        ff_expected_q   <= fail.expected;
        ff_read_q       <= fail.expected ^ fail.syndrome;
      end
    end
  end

  assign fail.any_fail = any_fail_q;
  assign fail.fail_count = fail_count_q;
  assign fail.fail_map = fail_map_q;
  assign fail.ff_addr = ff_addr_q;
  assign fail.ff_elem = ff_elem_q;
  assign fail.ff_op = ff_op_q;
  assign fail.ff_bg = ff_bg_q;
  assign fail.ff_mask_phase = ff_mask_phase_q;
  assign fail.ff_expected = ff_expected_q;
  assign fail.ff_read = ff_read_q;

endmodule

// System-clock copies of the persistence bit, test mode and the INIT_DATA
// fields, for the chip and for companion blocks that must honor the hold.
module vc_sys_sync
  import vc_pkg::*;
#(
    parameter int unsigned NUM_FIELDS = NUM_FIELDS_DEFAULT,
    parameter logic [NUM_FIELDS*FIELD_W-1:0] FIELD_RESET =
        (NUM_FIELDS * FIELD_W)'(FIELD_RESET_DEFAULT)
) (
    input  logic                                           tck,
    input  logic                                           tck_rst_n,
    input  logic                                           por_n,
    input  logic                                           sys_clk,
    input  logic                                           sys_rst_n,
           vc_pin_ctrl_if.monitor                          pins,
    input  logic                  [NUM_FIELDS*FIELD_W-1:0] fields,
    output logic                                           sys_persist,
    output logic                                           sys_test_mode,
    output logic                  [NUM_FIELDS*FIELD_W-1:0] sys_fields
);

  // Levels from single flops in the persistence controller: a plain
  // two-flop synchronizer each is enough, the two need no mutual coherence.
  vc_sync_2ff #(
      .RESET_VALUE(1'b0)
  ) u_persist_sync (
      .clk  (sys_clk),
      .rst_n(sys_rst_n),
      .d    (pins.persist),
      .q    (sys_persist)
  );

  vc_sync_2ff #(
      .RESET_VALUE(1'b0)
  ) u_test_mode_sync (
      .clk  (sys_clk),
      .rst_n(sys_rst_n),
      .d    (pins.mode),
      .q    (sys_test_mode)
  );

  // The fields update on falling TCK edges; the source side samples them on
  // rising edges, half a period later, so a TCK-driven change is never seen
  // mid-way. TRST* resets them asynchronously: that is the source-value reset,
  // which the synchronizer carries to sys_fields on its own, TCK stopped or
  // not. The handshake itself stays on POR, so TRST* never fakes a transfer.
  vc_bus_sync #(
      .WIDTH      (NUM_FIELDS * FIELD_W),
      .RESET_VALUE(FIELD_RESET)
  ) u_field_sync (
      .src_clk        (tck),
      .src_arst_n     (por_n),
      .src_data_arst_n(tck_rst_n),
      .src_data       (fields),
      .dst_clk        (sys_clk),
      .dst_rst_n      (sys_rst_n),
      .dst_data       (sys_fields)
  );

endmodule

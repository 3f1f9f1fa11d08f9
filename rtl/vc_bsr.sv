// Boundary register: a BC_1 input and output cell per pin and one ControlR cell
// per pin group, with the engine's DRIVE port into the update stage.
// Scan order, bit 0 nearest TDO: input cells, output cells, then control cells.
module vc_bsr
  import vc_pkg::*;
#(
    parameter int unsigned NUM_PINS = NUM_PINS_DEFAULT,
    parameter int unsigned PINS_PER_CTRL = PINS_PER_CTRL_DEFAULT,
    parameter int unsigned NUM_GROUPS = num_groups(NUM_PINS, PINS_PER_CTRL),
    parameter logic CTRL_PRESET = 1'b0
) (
    input  logic                               tck,
           vc_tap_if.client                    tap,
           vc_pin_ctrl_if.bsr                  pins,
           vc_drive_if.bsr                     drive,
    input  logic              [  NUM_PINS-1:0] pad_in,
    output logic              [  NUM_PINS-1:0] pad_out,
    output logic              [  NUM_PINS-1:0] pad_oe,
    input  logic              [  NUM_PINS-1:0] core_out,
    input  logic              [NUM_GROUPS-1:0] core_oe,
    output logic              [  NUM_PINS-1:0] core_in,
    output logic                               tdo
);

  localparam int unsigned IN_LSB = 0;
  localparam int unsigned OUT_LSB = NUM_PINS;
  localparam int unsigned CTRL_LSB = 2 * NUM_PINS;
  localparam int unsigned BSR_LEN = 2 * NUM_PINS + NUM_GROUPS;

  if (NUM_GROUPS != num_groups(NUM_PINS, PINS_PER_CTRL)) begin : g_bad_num_groups
    $error("NUM_GROUPS must be ceil(NUM_PINS / PINS_PER_CTRL)");
  end
  if (NUM_GROUPS > MAX_GROUPS) begin : g_bad_group_reach
    $error("NUM_GROUPS must be at most %0d, the reach of DRIVE", MAX_GROUPS);
  end
  if (PINS_PER_CTRL < 1 || PINS_PER_CTRL > MAX_PINS_PER_CTRL) begin : g_bad_pins_per_ctrl
    $error("PINS_PER_CTRL must be 1..%0d, the width of DRIVE data", MAX_PINS_PER_CTRL);
  end

  logic                  bsr_selected;
  logic                  capture_en;
  logic                  shift_en;
  logic                  update_en;
  // scan_link[i] is the serial output of chain bit i; TDI enters the top bit.
  logic [     BSR_LEN:0] scan_link;
  logic [NUM_GROUPS-1:0] group_oe;
  logic [NUM_GROUPS-1:0] group_drive;

  assign bsr_selected = (tap.cur.dr_sel == DR_BSR);
  assign capture_en = tap.capture_dr && bsr_selected;
  assign shift_en = tap.shift_dr && bsr_selected;
  assign update_en = tap.update_dr && bsr_selected;

  assign scan_link[BSR_LEN] = tap.tdi;
  assign tdo = scan_link[0];

  for (genvar group_idx = 0; group_idx < NUM_GROUPS; group_idx++) begin : g_group
    localparam logic [GROUP_IDX_W-1:0] GROUP_ID = GROUP_IDX_W'(group_idx);

    assign group_drive[group_idx] = drive.valid && (drive.group == GROUP_ID);

    vc_bc_ctrlr #(
        .PRESET_VALUE(CTRL_PRESET)
    ) u_ctrl_cell (
        .tck       (tck),
        .preset_n  (pins.ctrl_reset_n),
        .capture_en(capture_en),
        .shift_en  (shift_en),
        .update_en (update_en),
        .load_en   (group_drive[group_idx]),
        .load_value(drive.enable),
        .scan_in   (scan_link[CTRL_LSB+group_idx+1]),
        .scan_out  (scan_link[CTRL_LSB+group_idx]),
        .core_oe   (core_oe[group_idx]),
        .mode      (pins.mode),
        .highz     (pins.highz),
        .pad_oe    (group_oe[group_idx])
    );
  end

  for (genvar pin_idx = 0; pin_idx < NUM_PINS; pin_idx++) begin : g_pin
    // The last group is shorter when NUM_PINS is not a multiple of
    // PINS_PER_CTRL; its unused DRIVE data bits reach no cell.
    localparam int unsigned GROUP = pin_idx / PINS_PER_CTRL;
    localparam int unsigned SLOT = pin_idx % PINS_PER_CTRL;

    vc_bc1_in u_in_cell (
        .tck       (tck),
        .capture_en(capture_en),
        .shift_en  (shift_en),
        .update_en (update_en),
        .scan_in   (scan_link[IN_LSB+pin_idx+1]),
        .scan_out  (scan_link[IN_LSB+pin_idx]),
        .pad_in    (pad_in[pin_idx]),
        .mode_in   (pins.mode_in),
        .core_in   (core_in[pin_idx])
    );

    vc_bc1_out u_out_cell (
        .tck       (tck),
        .capture_en(capture_en),
        .shift_en  (shift_en),
        .update_en (update_en),
        .load_en   (group_drive[GROUP]),
        .load_value(drive.data[SLOT]),
        .scan_in   (scan_link[OUT_LSB+pin_idx+1]),
        .scan_out  (scan_link[OUT_LSB+pin_idx]),
        .core_out  (core_out[pin_idx]),
        .mode      (pins.mode),
        .pad_out   (pad_out[pin_idx])
    );

    assign pad_oe[pin_idx] = group_oe[GROUP];
  end

endmodule

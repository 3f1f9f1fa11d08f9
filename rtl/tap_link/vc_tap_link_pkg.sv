// vc_tap_link constants: TAP count limits, link register layout and the state
// encoding of the block's own TAP-state tracker.
package vc_tap_link_pkg;

  // The link register layout is fixed by MAX_TAPS, whatever N_TAPS is.
  localparam int unsigned MAX_TAPS = 8;
  localparam int unsigned N_TAPS_DEFAULT = 4;

  // Link register: LINK field (bits 7:0) then ENABLED field (bits 15:8),
  // bit 0 nearest TDO.
  localparam int unsigned LINK_LSB = 0;
  localparam int unsigned ENABLED_LSB = MAX_TAPS;
  localparam int unsigned LINK_LEN = 2 * MAX_TAPS;

  // IEEE 1149.1 controller states, in the same encoding as vestige_clamp's
  // TAP, so that the two can be compared bit for bit.
  typedef enum logic [3:0] {
    TL_EXIT2_DR         = 4'h0,
    TL_EXIT1_DR         = 4'h1,
    TL_SHIFT_DR         = 4'h2,
    TL_PAUSE_DR         = 4'h3,
    TL_SELECT_IR_SCAN   = 4'h4,
    TL_UPDATE_DR        = 4'h5,
    TL_CAPTURE_DR       = 4'h6,
    TL_SELECT_DR_SCAN   = 4'h7,
    TL_EXIT2_IR         = 4'h8,
    TL_EXIT1_IR         = 4'h9,
    TL_SHIFT_IR         = 4'hA,
    TL_PAUSE_IR         = 4'hB,
    TL_RUN_TEST_IDLE    = 4'hC,
    TL_UPDATE_IR        = 4'hD,
    TL_CAPTURE_IR       = 4'hE,
    TL_TEST_LOGIC_RESET = 4'hF
  } tl_state_e;

endpackage

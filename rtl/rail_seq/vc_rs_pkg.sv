// Shared codes of vc_rail_seq: sequencer states as STATUS reports them, fault
// causes as the fault log records them, the parameter limits and the one
// width of every delay and timeout.
package vc_rs_pkg;

  localparam int unsigned MAX_RAILS = 8;
  localparam int unsigned MAX_CONV = 4;
  localparam int unsigned MAX_LOG_DEPTH = 8;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned N_SLOTS = 2 ** SLOT_W;
  localparam int unsigned RAIL_IDX_W = 3;
  localparam int unsigned FILTER_W = 16;
  localparam int unsigned TIMER_W = 24;
  localparam int unsigned SEQ_NUM_W = 8;

  typedef enum logic [2:0] {
    RS_OFF        = 3'd0,
    RS_UP         = 3'd1,
    RS_ON         = 3'd2,
    RS_DOWN       = 3'd3,
    RS_FAULT_DOWN = 3'd4,
    RS_FAULT      = 3'd5
  } rs_state_e;

  typedef enum logic [2:0] {
    CAUSE_NONE       = 3'd0,
    CAUSE_TIMEOUT    = 3'd1,
    CAUSE_PG_LOSS    = 3'd2,
    CAUSE_HARD_FAULT = 3'd3
  } rs_cause_e;

endpackage

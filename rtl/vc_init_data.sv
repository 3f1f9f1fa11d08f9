// INIT_DATA register: the named configuration fields with their update stage,
// the one-word-per-scan program window into vc_prog_store, ENTRY_PC and the
// read-only engine status segment. Serves the engine's fetch port.
module vc_init_data
  import vc_pkg::*;
#(
    parameter int unsigned NUM_FIELDS = NUM_FIELDS_DEFAULT,
    parameter logic [NUM_FIELDS*FIELD_W-1:0] FIELD_RESET =
        (NUM_FIELDS * FIELD_W)'(FIELD_RESET_DEFAULT),
    parameter int unsigned CMD_DEPTH = CMD_DEPTH_DEFAULT
) (
    input  logic                                         tck,
    input  logic                                         tck_rst_n,
    input  logic                                         por_n,
           vc_tap_if.client                              tap,
           vc_prog_if.init_data                          prog,
    output logic                [NUM_FIELDS*FIELD_W-1:0] fields,
    output logic                                         tdo
);

  localparam int unsigned FIELDS_W = NUM_FIELDS * FIELD_W;
  localparam int unsigned STATUS_LSB = ID_FIELDS_LSB + FIELDS_W;
  localparam int unsigned DR_LEN = STATUS_LSB + STATUS_W;

  if (NUM_FIELDS < 1 || NUM_FIELDS > MAX_FIELDS) begin : g_bad_num_fields
    $error("NUM_FIELDS must be 1..%0d", MAX_FIELDS);
  end
  if (CMD_DEPTH < MIN_CMD_DEPTH || CMD_DEPTH > MAX_CMD_DEPTH) begin : g_bad_cmd_depth
    $error("CMD_DEPTH must be %0d..%0d", MIN_CMD_DEPTH, MAX_CMD_DEPTH);
  end

  logic                   selected;
  logic                   update_sel;
  logic [     DR_LEN-1:0] shift_stage;
  logic [     DR_LEN-1:0] capture_value;
  logic                   shifted_field_we;
  logic                   shifted_prog_we;
  logic [PROG_ADDR_W-1:0] shifted_prog_addr;
  logic [      CMD_W-1:0] shifted_prog_word;
  logic [       PC_W-1:0] shifted_entry_pc;
  logic [   FIELDS_W-1:0] shifted_fields;
  logic                   shifted_addr_in_range;
  logic [PROG_ADDR_W-1:0] readback_ptr;
  logic [      CMD_W-1:0] readback_word;
  logic                   readback_valid;
  logic                   unused_readback_valid;
  logic                   store_wr_en;
  logic [   FIELDS_W-1:0] field_values;
  logic [       PC_W-1:0] entry_pc;
  logic                   addr_range;

  assign selected   = (tap.cur.dr_sel == DR_INIT_DATA);
  assign update_sel = selected && tap.update_dr;

  // ------------------------------------------------------------------
  // Shift stage: datapath, no reset; loaded at every Capture-DR before a bit
  // of it reaches TDO. The status segment shifts through and is never used.
  // ------------------------------------------------------------------
  always_comb begin
    capture_value                                = '0;
    capture_value[ID_FIELD_WE_BIT]               = 1'b0;
    capture_value[ID_PROG_WE_BIT]                = 1'b0;
    capture_value[ID_PROG_ADDR_LSB+:PROG_ADDR_W] = readback_ptr;
    capture_value[ID_PROG_WORD_LSB+:CMD_W]       = readback_word;
    capture_value[ID_ENTRY_PC_LSB+:PC_W]         = entry_pc;
    capture_value[ID_FIELDS_LSB+:FIELDS_W]       = field_values;
    capture_value[STATUS_LSB+:STATUS_W]          = prog.status;
  end

  always_ff @(posedge tck) begin
    if (selected && tap.capture_dr) begin
      shift_stage <= capture_value;
    end else if (selected && tap.shift_dr) begin
      shift_stage <= {tap.tdi, shift_stage[DR_LEN-1:1]};
    end
  end

  assign tdo                   = shift_stage[0];
  assign shifted_field_we      = shift_stage[ID_FIELD_WE_BIT];
  assign shifted_prog_we       = shift_stage[ID_PROG_WE_BIT];
  assign shifted_prog_addr     = shift_stage[ID_PROG_ADDR_LSB+:PROG_ADDR_W];
  assign shifted_prog_word     = shift_stage[ID_PROG_WORD_LSB+:CMD_W];
  assign shifted_entry_pc      = shift_stage[ID_ENTRY_PC_LSB+:PC_W];
  assign shifted_fields        = shift_stage[ID_FIELDS_LSB+:FIELDS_W];

  assign shifted_addr_in_range = (shifted_prog_addr < PROG_ADDR_W'(CMD_DEPTH));

  // ------------------------------------------------------------------
  // Readback pointer. It loads on the rising edge that leaves Update-DR, not
  // on the falling edge inside it: nothing reads it before the next
  // Capture-DR, and every exit from Test-Logic-Reset is a rising edge in that
  // state, so the synchronous clear always lands before the first Capture-DR,
  // even after a POR with TCK stopped and no falling edge in Test-Logic-Reset.
  // ------------------------------------------------------------------
  always_ff @(posedge tck) begin
    if (tap.test_logic_reset) begin
      readback_ptr <= '0;
    end else if (update_sel) begin
      readback_ptr <= shifted_prog_addr;
    end
  end

  // ------------------------------------------------------------------
  // Program store: one word per scan, requested at the falling edge in
  // Update-DR (so a scan cut short by Test-Logic-Reset writes nothing) and
  // written by the store over that edge and the next two.
  // ------------------------------------------------------------------
  assign store_wr_en = update_sel && shifted_prog_we && shifted_addr_in_range;

  vc_prog_store #(
      .CMD_DEPTH(CMD_DEPTH)
  ) u_prog_store (
      .tck        (tck),
      .tck_rst_n  (tck_rst_n),
      .por_n      (por_n),
      .wr_en      (store_wr_en),
      .wr_addr    (shifted_prog_addr[PC_W-1:0]),
      .wr_word    (shifted_prog_word),
      .fetch_addr (prog.fetch_addr),
      .fetch_word (prog.fetch_word),
      .fetch_valid(prog.fetch_valid),
      .rd_addr    (readback_ptr),
      .rd_word    (readback_word),
      .rd_valid   (readback_valid)
  );

  // The word is already 0 when not loaded; the valid flag adds nothing here.
  assign unused_readback_valid = readback_valid;

  // ------------------------------------------------------------------
  // Update stage, falling edge. Asynchronous reset: the fields drive the chip
  // from power-up, with TCK stopped. Test-Logic-Reset leaves them, so the
  // chip's ready-for-test setting survives it.
  // ------------------------------------------------------------------
  always_ff @(negedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      addr_range <= 1'b0;
    end else if (update_sel && shifted_prog_we && !shifted_addr_in_range) begin
      addr_range <= 1'b1;
    end
  end

  always_ff @(negedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      entry_pc <= '0;
    end else if (update_sel && shifted_field_we) begin
      entry_pc <= shifted_entry_pc;
    end
  end

  // A scan's FIELD_WE and an engine SET_FIELD never meet on one edge (the
  // engine runs only while INIT_RUN is current); the scan is given priority.
  for (genvar field = 0; field < NUM_FIELDS; field++) begin : g_field
    always_ff @(negedge tck or negedge tck_rst_n) begin
      if (!tck_rst_n) begin
        field_values[field*FIELD_W+:FIELD_W] <= FIELD_RESET[field*FIELD_W+:FIELD_W];
      end else if (update_sel && shifted_field_we) begin
        field_values[field*FIELD_W+:FIELD_W] <= shifted_fields[field*FIELD_W+:FIELD_W];
      end else if (prog.fw_valid && (int'(prog.fw_index) == field)) begin
        field_values[field*FIELD_W+:FIELD_W] <= prog.fw_value;
      end
    end
  end

  assign fields          = field_values;
  assign prog.entry_pc   = entry_pc;
  assign prog.addr_range = addr_range;

endmodule

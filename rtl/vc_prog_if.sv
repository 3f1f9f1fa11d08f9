// Engine-to-INIT_DATA interface: program fetch from the store, field writes,
// the entry PC, and the engine status shown in the INIT_DATA status segment.
interface vc_prog_if;
  import vc_pkg::*;

  logic        [       PC_W-1:0] fetch_addr;  // engine PC
  logic        [      CMD_W-1:0] fetch_word;  // combinational read of the store
  logic                          fetch_valid;  // word loaded and address below CMD_DEPTH
  logic                          fw_valid;  // SET_FIELD registered at the rising edge,
  logic        [FIELD_IDX_W-1:0] fw_index;  // applied at the next falling edge
  logic        [    FIELD_W-1:0] fw_value;
  logic        [       PC_W-1:0] entry_pc;
  logic                          addr_range;  // sticky: a program write at or above CMD_DEPTH
  eng_status_t                   status;

  modport engine(
      output fetch_addr,
      input fetch_word,
      input fetch_valid,
      output fw_valid,
      output fw_index,
      output fw_value,
      input entry_pc,
      input addr_range,
      output status
  );

  modport init_data(
      input fetch_addr,
      output fetch_word,
      output fetch_valid,
      input fw_valid,
      input fw_index,
      input fw_value,
      output entry_pc,
      output addr_range,
      input status
  );
endinterface

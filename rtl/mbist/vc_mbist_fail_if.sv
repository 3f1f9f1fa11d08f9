// Failure interface: registered mismatches from the comparator into the diagnosis, the
// diagnosis record back to the run controller, and the controller's clear at acceptance.
interface vc_mbist_fail_if
  import vc_mbist_pkg::*;
#(
    parameter int unsigned ADDR_W = $clog2(WORDS_DEFAULT),
    parameter int unsigned WIDTH  = WIDTH_DEFAULT
);
  // Comparator to diagnosis (and run controller, for stop-on-fail)
  logic                    fail;
  logic [       WIDTH-1:0] syndrome;
  logic [       WIDTH-1:0] expected;
  logic [      ADDR_W-1:0] addr;
  logic [  ELEM_IDX_W-1:0] elem;
  logic [    OP_IDX_W-1:0] op;
  logic [    BG_IDX_W-1:0] bg;
  logic                    mask_phase;
  // Run controller to diagnosis
  logic                    clear;
  // Diagnosis record
  logic                    any_fail;
  logic [FAIL_COUNT_W-1:0] fail_count;
  logic [      ADDR_W-1:0] ff_addr;
  logic [  ELEM_IDX_W-1:0] ff_elem;
  logic [    OP_IDX_W-1:0] ff_op;
  logic [    BG_IDX_W-1:0] ff_bg;
  logic                    ff_mask_phase;
  logic [       WIDTH-1:0] ff_expected;
  logic [       WIDTH-1:0] ff_read;
  logic [       WIDTH-1:0] fail_map;

  modport cmp(
      output fail,
      output syndrome,
      output expected,
      output addr,
      output elem,
      output op,
      output bg,
      output mask_phase
  );

  modport diag(
      input fail,
      input syndrome,
      input expected,
      input addr,
      input elem,
      input op,
      input bg,
      input mask_phase,
      input clear,
      output any_fail,
      output fail_count,
      output ff_addr,
      output ff_elem,
      output ff_op,
      output ff_bg,
      output ff_mask_phase,
      output ff_expected,
      output ff_read,
      output fail_map
  );

  modport ctrl(
      input fail,
      output clear,
      input any_fail,
      input fail_count,
      input ff_addr,
      input ff_elem,
      input ff_op,
      input ff_bg,
      input ff_mask_phase
  );
endinterface

// Read tag: registered with every launched access, it tells the comparator what to expect and
// where the read was in the test.
interface vc_mbist_tag_if
  import vc_mbist_pkg::*;
#(
    parameter int unsigned ADDR_W = $clog2(WORDS_DEFAULT)
);
  logic                  valid;  // the access is a read
  logic [           1:0] xsel;  // expected pattern select
  logic [  BG_IDX_W-1:0] bg;
  logic [ELEM_IDX_W-1:0] elem;
  logic [  OP_IDX_W-1:0] op;
  logic [    ADDR_W-1:0] addr;
  logic                  mask_phase;

  modport seq(
      output valid,
      output xsel,
      output bg,
      output elem,
      output op,
      output addr,
      output mask_phase
  );

  modport cmp(
      input valid,
      input xsel,
      input bg,
      input elem,
      input op,
      input addr,
      input mask_phase
  );
endinterface

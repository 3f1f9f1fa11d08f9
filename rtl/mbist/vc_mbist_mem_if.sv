// The macro's BIST port as driven by the BIST: enable from the run controller, the access from
// the sequencer's output flops, the read data into the comparator.
interface vc_mbist_mem_if
  import vc_mbist_pkg::*;
#(
    parameter int unsigned ADDR_W = $clog2(WORDS_DEFAULT),
    parameter int unsigned WIDTH  = WIDTH_DEFAULT
);
  logic              bist_en;
  logic              men;
  logic              wen;
  logic              ren;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] din;
  logic [ WIDTH-1:0] bm;
  logic [ WIDTH-1:0] dout;

  modport ctrl(output bist_en);

  modport seq(output men, output wen, output ren, output addr, output din, output bm);

  modport cmp(input dout);

  modport sram(
      input bist_en,
      input men,
      input wen,
      input ren,
      input addr,
      input din,
      input bm,
      output dout
  );
endinterface

// Pipelined comparator: the read word is registered the edge after the macro reads it and
// compared with the regenerated expected word in the next cycle; the result is registered.
module vc_mbist_cmp
  import vc_mbist_pkg::*;
#(
    parameter int unsigned WIDTH  = WIDTH_DEFAULT,
    parameter int unsigned ADDR_W = $clog2(WORDS_DEFAULT)
) (
    input logic                sys_clk,
    input logic                sys_rst_n,
          vc_mbist_mem_if.cmp  mem,
          vc_mbist_tag_if.cmp  tag,
          vc_mbist_fail_if.cmp fail
);

  typedef struct packed {
    logic [1:0]            xsel;
    logic [BG_IDX_W-1:0]   bg;
    logic [ELEM_IDX_W-1:0] elem;
    logic [OP_IDX_W-1:0]   op;
    logic [ADDR_W-1:0]     addr;
    logic                  mask_phase;
  } read_tag_t;

  read_tag_t             tag_in;
  logic                  valid_macro_q;  // the macro performs the read at this edge
  read_tag_t             tag_macro_q;
  logic                  valid_data_q;  // aligned with rd_q
  read_tag_t             tag_data_q;
  logic      [WIDTH-1:0] rd_q;
  logic      [WIDTH-1:0] expected;
  logic                  fail_q;

  assign tag_in = '{
          xsel: tag.xsel,
          bg: tag.bg,
          elem: tag.elem,
          op: tag.op,
          addr: tag.addr,
          mask_phase: tag.mask_phase
      };

  always_ff @(posedge sys_clk) begin
    if (!sys_rst_n) begin
      valid_macro_q <= 1'b0;
      valid_data_q  <= 1'b0;
      fail_q        <= 1'b0;
    end else begin
      valid_macro_q <= tag.valid;
      valid_data_q  <= valid_macro_q;
      fail_q        <= valid_data_q && (rd_q != expected);
    end
  end

  // Datapath stages: no reset, qualified by the valid bits above.
  always_ff @(posedge sys_clk) begin
    tag_macro_q <= tag_in;
    tag_data_q <= tag_macro_q;
    rd_q <= mem.dout;
    fail.syndrome <= rd_q ^ expected;
    fail.expected <= expected;
    fail.addr <= tag_data_q.addr;
    fail.elem <= tag_data_q.elem;
    fail.op <= tag_data_q.op;
    fail.bg <= tag_data_q.bg;
    fail.mask_phase <= tag_data_q.mask_phase;
  end

  vc_mbist_data_gen #(
      .WIDTH(WIDTH)
  ) u_data_gen (
      .bg     (tag_data_q.bg),
      .xsel   (tag_data_q.xsel),
      .pattern(expected)
  );

  assign fail.fail = fail_q;

endmodule

// vc_mbist shared definitions: field layouts of the MBIST_SETUP register and of the status word,
// the built-in march tables in the user-element encoding, the write-mask check, error codes.
package vc_mbist_pkg;

  // ------------------------------------------------------------------
  // Parameter defaults, legal ranges and fixed field widths
  // ------------------------------------------------------------------
  localparam int unsigned WORDS_DEFAULT = 1024;
  localparam int unsigned WIDTH_DEFAULT = 32;
  localparam int unsigned MIN_WORDS = 16;
  localparam int unsigned MAX_WORDS = 4096;
  localparam int unsigned MIN_WIDTH = 8;
  localparam int unsigned MAX_WIDTH = 64;

  localparam int unsigned MAX_ELEMS = 8;
  localparam int unsigned MAX_OPS = 6;
  localparam int unsigned MASK_ELEMS = 4;
  localparam int unsigned ALG_W = 3;
  localparam int unsigned BG_FIELD_W = 8;
  localparam int unsigned BG_IDX_W = 3;
  localparam int unsigned ELEM_IDX_W = 3;
  localparam int unsigned OP_IDX_W = 3;
  localparam int unsigned COUNT_FIELD_W = 4;
  localparam int unsigned PAUSE_W = 16;
  // A pause counts in units of 256 sys_clk cycles.
  localparam int unsigned PAUSE_UNIT_W = 8;
  localparam int unsigned PAUSE_COUNT_W = PAUSE_W + PAUSE_UNIT_W;
  localparam int unsigned FAIL_COUNT_W = 16;
  localparam int unsigned ADDR_FIELD_W = 16;
  localparam int unsigned ERROR_W = 4;
  localparam int unsigned STATUS_W = 64;
  localparam int unsigned SETUP_W = 161;

  // Number of data backgrounds: solid plus one stripe per address bit of a bit in the word.
  function automatic int unsigned num_bg_of(input int unsigned width);
    return 1 + $clog2(width);
  endfunction

  // ------------------------------------------------------------------
  // Algorithm codes and the user-element encoding
  // ------------------------------------------------------------------
  localparam logic [ALG_W-1:0] ALG_MATS_PLUS = 3'd0;
  localparam logic [ALG_W-1:0] ALG_MARCH_C_MINUS = 3'd1;
  localparam logic [ALG_W-1:0] ALG_MARCH_SS = 3'd2;
  localparam logic [ALG_W-1:0] ALG_USER = 3'd3;

  // March operation: bit 1 write, bit 0 data (0: background D, 1: its inverse).
  localparam logic [1:0] MOP_R0 = 2'b00;
  localparam logic [1:0] MOP_R1 = 2'b01;
  localparam logic [1:0] MOP_W0 = 2'b10;
  localparam logic [1:0] MOP_W1 = 2'b11;

  localparam logic DIR_UP = 1'b0;
  localparam logic DIR_DOWN = 1'b1;

  typedef struct packed {
    logic [MAX_OPS-1:0][1:0] ops;   // bits 15:4, operation j at 5+2j:4+2j
    logic [OP_IDX_W-1:0]     nops;  // bits 3:1
    logic                    dir;   // bit 0
  } elem_t;

  // MBIST_SETUP update stage, bit 0 first (the packed struct lists the most significant first).
  typedef struct packed {
    elem_t [MAX_ELEMS-1:0]    user_elem;     // 160:33
    logic [COUNT_FIELD_W-1:0] user_count;    // 32:29
    logic [PAUSE_W-1:0]       pause;         // 28:13
    logic                     stop_on_fail;  // 12
    logic                     wmask_check;   // 11
    logic [BG_FIELD_W-1:0]    bg_enable;     // 10:3
    logic [ALG_W-1:0]         algorithm;     // 2:0
  } setup_t;

  // Status word: the RUNBIST result register and the STATUS block of MBIST_SETUP.
  typedef struct packed {
    logic [8:0]              zero;           // 63:55
    logic                    tag;            // 54
    logic                    source;         // 53
    logic [ALG_W-1:0]        algorithm;      // 52:50
    logic                    ff_mask_check;  // 49
    logic [BG_IDX_W-1:0]     ff_bg;          // 48:46
    logic [OP_IDX_W-1:0]     ff_op;          // 45:43
    logic [ELEM_IDX_W-1:0]   ff_elem;        // 42:40
    logic [ADDR_FIELD_W-1:0] ff_addr;        // 39:24
    logic [FAIL_COUNT_W-1:0] fail_count;     // 23:8
    logic [ERROR_W-1:0]      error;          // 7:4
    logic                    running;        // 3
    logic                    aborted;        // 2
    logic                    pass;           // 1
    logic                    done;           // 0
  } status_t;

  // Result register value after TRST* or POR: no run has ended, any run was aborted.
  localparam status_t STATUS_AFTER_RESET = '{aborted: 1'b1, default: '0};

  // ------------------------------------------------------------------
  // Error codes of a refused setup, in checking order
  // ------------------------------------------------------------------
  localparam logic [ERROR_W-1:0] ERR_NONE = 4'd0;
  localparam logic [ERROR_W-1:0] ERR_BAD_ALGORITHM = 4'd1;
  localparam logic [ERROR_W-1:0] ERR_USER_EMPTY = 4'd2;
  localparam logic [ERROR_W-1:0] ERR_USER_COUNT = 4'd3;
  localparam logic [ERROR_W-1:0] ERR_USER_NOPS = 4'd4;
  localparam logic [ERROR_W-1:0] ERR_USER_READ_FIRST = 4'd5;
  localparam logic [ERROR_W-1:0] ERR_NO_BACKGROUND = 4'd6;
  localparam logic [ERROR_W-1:0] ERR_BAD_BACKGROUND = 4'd7;

  // ------------------------------------------------------------------
  // Internal operation: what the sequencer launches and the comparator expects
  // ------------------------------------------------------------------
  // Pattern select: the background D, its inverse, or D XOR the mask pattern M (or ~M).
  localparam logic [1:0] XSEL_D = 2'd0;
  localparam logic [1:0] XSEL_NOT_D = 2'd1;
  localparam logic [1:0] XSEL_D_M = 2'd2;
  localparam logic [1:0] XSEL_D_NOT_M = 2'd3;
  // Write bit mask select.
  localparam logic [1:0] MSEL_ALL = 2'd0;
  localparam logic [1:0] MSEL_M = 2'd1;
  localparam logic [1:0] MSEL_NOT_M = 2'd2;

  typedef struct packed {
    logic       write;
    logic [1:0] xsel;
    logic [1:0] msel;
  } iop_t;

  function automatic iop_t march_iop(input logic [1:0] mop);
    return '{write: mop[1], xsel: {1'b0, mop[0]}, msel: MSEL_ALL};
  endfunction

  // ------------------------------------------------------------------
  // Built-in algorithms in the user encoding (element tables)
  // ------------------------------------------------------------------
  // The formatter would refill these arguments several to a line; the house style keeps one.
  // verilog_format: off
  function automatic elem_t make_elem(input logic                dir,
                                      input logic [OP_IDX_W-1:0] nops,
                                      input logic [1:0]          op0,
                                      input logic [1:0]          op1,
                                      input logic [1:0]          op2,
                                      input logic [1:0]          op3,
                                      input logic [1:0]          op4);
  // verilog_format: on
    elem_t elem;
    elem.dir  = dir;
    elem.nops = nops;
    elem.ops  = {MOP_R0, op4, op3, op2, op1, op0};
    return elem;
  endfunction

  function automatic logic [COUNT_FIELD_W-1:0] builtin_count(input logic [ALG_W-1:0] algorithm);
    unique case (algorithm)
      ALG_MATS_PLUS: return 4'd3;
      ALG_MARCH_C_MINUS: return 4'd6;
      ALG_MARCH_SS: return 4'd6;
      default: return 4'd0;
    endcase
  endfunction

  // MATS+:    {(w0); up(r0,w1); down(r1,w0)}
  // March C-: {(w0); up(r0,w1); up(r1,w0); down(r0,w1); down(r1,w0); (r0)}
  // March SS: {(w0); up(r0,r0,w0,r0,w1); up(r1,r1,w1,r1,w0); down(r0,r0,w0,r0,w1);
  //            down(r1,r1,w1,r1,w0); (r0)}
  function automatic elem_t builtin_elem(input logic [ALG_W-1:0] algorithm,
                                         input logic [ELEM_IDX_W-1:0] index);
    elem_t elem;
    elem = make_elem(DIR_UP, 3'd1, MOP_R0, MOP_R0, MOP_R0, MOP_R0, MOP_R0);
    unique case (algorithm)
      ALG_MATS_PLUS: begin
        unique case (index)
          3'd0: elem = make_elem(DIR_UP, 3'd1, MOP_W0, MOP_R0, MOP_R0, MOP_R0, MOP_R0);
          3'd1: elem = make_elem(DIR_UP, 3'd2, MOP_R0, MOP_W1, MOP_R0, MOP_R0, MOP_R0);
          3'd2: elem = make_elem(DIR_DOWN, 3'd2, MOP_R1, MOP_W0, MOP_R0, MOP_R0, MOP_R0);
          default: ;
        endcase
      end
      ALG_MARCH_C_MINUS: begin
        unique case (index)
          3'd0: elem = make_elem(DIR_UP, 3'd1, MOP_W0, MOP_R0, MOP_R0, MOP_R0, MOP_R0);
          3'd1: elem = make_elem(DIR_UP, 3'd2, MOP_R0, MOP_W1, MOP_R0, MOP_R0, MOP_R0);
          3'd2: elem = make_elem(DIR_UP, 3'd2, MOP_R1, MOP_W0, MOP_R0, MOP_R0, MOP_R0);
          3'd3: elem = make_elem(DIR_DOWN, 3'd2, MOP_R0, MOP_W1, MOP_R0, MOP_R0, MOP_R0);
          3'd4: elem = make_elem(DIR_DOWN, 3'd2, MOP_R1, MOP_W0, MOP_R0, MOP_R0, MOP_R0);
          3'd5: elem = make_elem(DIR_UP, 3'd1, MOP_R0, MOP_R0, MOP_R0, MOP_R0, MOP_R0);
          default: ;
        endcase
      end
      ALG_MARCH_SS: begin
        unique case (index)
          3'd0: elem = make_elem(DIR_UP, 3'd1, MOP_W0, MOP_R0, MOP_R0, MOP_R0, MOP_R0);
          3'd1: elem = make_elem(DIR_UP, 3'd5, MOP_R0, MOP_R0, MOP_W0, MOP_R0, MOP_W1);
          3'd2: elem = make_elem(DIR_UP, 3'd5, MOP_R1, MOP_R1, MOP_W1, MOP_R1, MOP_W0);
          3'd3: elem = make_elem(DIR_DOWN, 3'd5, MOP_R0, MOP_R0, MOP_W0, MOP_R0, MOP_W1);
          3'd4: elem = make_elem(DIR_DOWN, 3'd5, MOP_R1, MOP_R1, MOP_W1, MOP_R1, MOP_W0);
          3'd5: elem = make_elem(DIR_UP, 3'd1, MOP_R0, MOP_R0, MOP_R0, MOP_R0, MOP_R0);
          default: ;
        endcase
      end
      default: ;
    endcase
    return elem;
  endfunction

  // ------------------------------------------------------------------
  // Write-mask check: D = 0, M = even bits, four ascending elements
  //   K0 (w0 all); K1 (w1 mask M, r expect M); K2 (w1 mask ~M, r expect ones);
  //   K3 (w0 mask ~M, r expect M)
  // ------------------------------------------------------------------
  function automatic logic [OP_IDX_W-1:0] mask_nops(input logic [ELEM_IDX_W-1:0] index);
    return (index == 3'd0) ? 3'd1 : 3'd2;
  endfunction

  function automatic iop_t mask_iop(input logic [ELEM_IDX_W-1:0] index,
                                    input logic [OP_IDX_W-1:0] op);
    iop_t iop;
    iop = '{write: 1'b1, xsel: XSEL_D, msel: MSEL_ALL};
    unique case (index)
      3'd1: iop = (op == 3'd0) ? '{1'b1, XSEL_NOT_D, MSEL_M} : '{1'b0, XSEL_D_M, MSEL_ALL};
      3'd2: iop = (op == 3'd0) ? '{1'b1, XSEL_NOT_D, MSEL_NOT_M} : '{1'b0, XSEL_NOT_D, MSEL_ALL};
      3'd3: iop = (op == 3'd0) ? '{1'b1, XSEL_D, MSEL_NOT_M} : '{1'b0, XSEL_D_M, MSEL_ALL};
      default: ;
    endcase
    return iop;
  endfunction

  // ------------------------------------------------------------------
  // Setup defaults and legality
  // ------------------------------------------------------------------
  function automatic logic [BG_FIELD_W-1:0] valid_bg_mask(input int unsigned num_bg);
    return BG_FIELD_W'((1 << num_bg) - 1);
  endfunction

  // The default RUNBIST test: March C-, every background, write-mask check.
  function automatic setup_t default_setup(input int unsigned num_bg);
    setup_t setup;
    setup             = '0;
    setup.algorithm   = ALG_MARCH_C_MINUS;
    setup.bg_enable   = valid_bg_mask(num_bg);
    setup.wmask_check = 1'b1;
    return setup;
  endfunction

  function automatic logic [ERROR_W-1:0] setup_error(input setup_t setup,
                                                     input int unsigned num_bg);
    logic [BG_FIELD_W-1:0] valid_bgs;
    logic                  nops_bad;
    valid_bgs = valid_bg_mask(num_bg);
    nops_bad  = 1'b0;
    for (int elem = 0; elem < MAX_ELEMS; elem++) begin
      if ((COUNT_FIELD_W'(elem) < setup.user_count)
          && ((setup.user_elem[elem].nops == 3'd0) || (setup.user_elem[elem].nops == 3'd7))) begin
        nops_bad = 1'b1;
      end
    end
    if (setup.algorithm > ALG_USER) begin
      return ERR_BAD_ALGORITHM;
    end
    if (setup.algorithm == ALG_USER) begin
      if (setup.user_count == '0) begin
        return ERR_USER_EMPTY;
      end
      if (setup.user_count > COUNT_FIELD_W'(MAX_ELEMS)) begin
        return ERR_USER_COUNT;
      end
      if (nops_bad) begin
        return ERR_USER_NOPS;
      end
      // Operation 0 of element 0 must write, so no cell is read before it is written.
      if (!setup.user_elem[0].ops[0][1]) begin
        return ERR_USER_READ_FIRST;
      end
    end
    if ((setup.bg_enable & valid_bgs) == '0) begin
      return ERR_NO_BACKGROUND;
    end
    if ((setup.bg_enable & ~valid_bgs) != '0) begin
      return ERR_BAD_BACKGROUND;
    end
    return ERR_NONE;
  endfunction

endpackage

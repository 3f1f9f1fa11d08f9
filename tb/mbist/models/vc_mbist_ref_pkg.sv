// Reference model of vc_mbist, written from its specification and the march-test literature: the
// setup and status layouts, the built-in algorithms, backgrounds, the write-mask check and the
// retention pause, the legality checks, the access stream with its cycle numbers and the access
// and cycle formulas. Words are carried at the widest legal width and cut to WIDTH by the caller.
package vc_mbist_ref_pkg;

  localparam int unsigned MAX_W = 64;
  localparam int unsigned MAX_ELEMS = 8;
  localparam int unsigned MAX_OPS = 6;
  localparam int unsigned SETUP_BITS = 161;
  localparam int unsigned STATUS_BITS = 64;
  localparam int unsigned PAUSE_UNIT = 256;
  localparam int unsigned WMASK_OPS = 7;
  localparam int unsigned FAIL_COUNT_MAX = 65535;

  typedef logic [MAX_W-1:0] word_t;

  // Operation encoding of the user element (also used for the built-in tables).
  typedef enum logic [1:0] {
    R0 = 2'b00,
    R1 = 2'b01,
    W0 = 2'b10,
    W1 = 2'b11
  } march_op_e;

  localparam int unsigned ALG_MATS_PLUS = 0;
  localparam int unsigned ALG_MARCH_C_MINUS = 1;
  localparam int unsigned ALG_MARCH_SS = 2;
  localparam int unsigned ALG_USER = 3;

  localparam int unsigned ERR_NONE = 0;
  localparam int unsigned ERR_BAD_ALGORITHM = 1;
  localparam int unsigned ERR_USER_EMPTY = 2;
  localparam int unsigned ERR_USER_COUNT = 3;
  localparam int unsigned ERR_USER_NOPS = 4;
  localparam int unsigned ERR_USER_READ_FIRST = 5;
  localparam int unsigned ERR_NO_BACKGROUND = 6;
  localparam int unsigned ERR_BAD_BACKGROUND = 7;

  typedef struct {
    bit        descending;
    int        nops;
    march_op_e ops[MAX_OPS];
  } march_elem_t;

  typedef struct {
    int unsigned algorithm;             // 3 bits
    logic [7:0]  bg_enable;
    bit          wmask_check;
    bit          stop_on_fail;
    int unsigned pause;                 // 16 bits, units of PAUSE_UNIT cycles
    int unsigned user_count;            // 4 bits
    logic [15:0] user_elem[MAX_ELEMS];
  } setup_t;

  typedef struct {
    bit          done;
    bit          pass;
    bit          aborted;
    bit          running;
    int unsigned error;
    int unsigned fail_count;
    int unsigned ff_addr;
    int unsigned ff_element;
    int unsigned ff_op;
    int unsigned ff_bg;
    bit          ff_mask_check;
    int unsigned algorithm;
    bit          source;
    bit          tag;
  } status_t;

  // One BIST access in launch order. cycle: the sys_clk edge that launches it, counted from the
  // acceptance edge 0.
  typedef struct {
    int unsigned     addr;
    bit              write;
    word_t           data;        // write data (D or ~D of the background)
    word_t           mask;        // write mask
    word_t           expected;    // for a read
    int unsigned     bg;
    int unsigned     elem;
    int unsigned     op;
    bit              mask_check;
    longint unsigned cycle;
  } access_t;

  typedef struct {
    int unsigned fail_count;
    int unsigned ff_addr;
    int unsigned ff_element;
    int unsigned ff_op;
    int unsigned ff_bg;
    bit          ff_mask_check;
    word_t       ff_expected;
    word_t       ff_read;
    word_t       fail_map;
    int          first_fail_index;  // index in the access stream, -1 without a fail
    int unsigned launched;          // accesses launched (stop-on-fail cuts the stream)
  } diag_t;

  // ---------------------------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------------------------
  function automatic int unsigned clog2(input int unsigned value);
    int unsigned result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  function automatic int unsigned num_bg(input int unsigned width);
    return 1 + clog2(width);
  endfunction

  function automatic int unsigned setup_reg_len(input int unsigned width);
    return SETUP_BITS + STATUS_BITS + 3 * width;
  endfunction

  function automatic word_t width_mask(input int unsigned width);
    return (width >= MAX_W) ? '1 : ((word_t'(1) << width) - 1);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Backgrounds: k = 0 solid zeros; k >= 1 stripes with D[i] = bit k-1 of i.
  // ---------------------------------------------------------------------------------------------
  function automatic word_t background(input int unsigned k, input int unsigned width);
    word_t value = '0;
    if (k == 0) return value;
    for (int unsigned i = 0; i < width; i++) value[i] = ((i >> (k - 1)) & 1) != 0;
    return value;
  endfunction

  // Write-mask check pattern: ones at even bit positions.
  function automatic word_t wmask_pattern(input int unsigned width);
    word_t value = '0;
    for (int unsigned i = 0; i < width; i += 2) value[i] = 1'b1;
    return value;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Algorithms, as the literature gives them
  // ---------------------------------------------------------------------------------------------
  function automatic march_elem_t elem(input bit descending, input int nops,
                                       input march_op_e op0 = R0, input march_op_e op1 = R0,
                                       input march_op_e op2 = R0, input march_op_e op3 = R0,
                                       input march_op_e op4 = R0, input march_op_e op5 = R0);
    march_elem_t result;
    result.descending = descending;
    result.nops = nops;
    result.ops[0] = op0;
    result.ops[1] = op1;
    result.ops[2] = op2;
    result.ops[3] = op3;
    result.ops[4] = op4;
    result.ops[5] = op5;
    return result;
  endfunction

  function automatic march_elem_t decode_user(input logic [15:0] encoded);
    march_elem_t result;
    result.descending = encoded[0];
    result.nops = int'(encoded[3:1]);
    for (int index = 0; index < MAX_OPS; index++)
    result.ops[index] = march_op_e'(encoded[4+2*index+:2]);
    return result;
  endfunction

  function automatic logic [15:0] encode_user(input march_elem_t element);
    logic [15:0] encoded = '0;
    encoded[0]   = element.descending;
    encoded[3:1] = 3'(element.nops);
    for (int index = 0; index < element.nops && index < MAX_OPS; index++)
    encoded[4+2*index+:2] = element.ops[index];
    return encoded;
  endfunction

  // Elements of an algorithm; ascending stands for the either-way elements.
  function automatic void elements(input setup_t setup, output march_elem_t result[$]);
    localparam bit UP = 1'b0;
    localparam bit DOWN = 1'b1;
    result.delete();
    case (setup.algorithm)
      ALG_MATS_PLUS: begin
        result.push_back(elem(UP, 1, W0));
        result.push_back(elem(UP, 2, R0, W1));
        result.push_back(elem(DOWN, 2, R1, W0));
      end
      ALG_MARCH_C_MINUS: begin
        result.push_back(elem(UP, 1, W0));
        result.push_back(elem(UP, 2, R0, W1));
        result.push_back(elem(UP, 2, R1, W0));
        result.push_back(elem(DOWN, 2, R0, W1));
        result.push_back(elem(DOWN, 2, R1, W0));
        result.push_back(elem(UP, 1, R0));
      end
      ALG_MARCH_SS: begin
        result.push_back(elem(UP, 1, W0));
        result.push_back(elem(UP, 5, R0, R0, W0, R0, W1));
        result.push_back(elem(UP, 5, R1, R1, W1, R1, W0));
        result.push_back(elem(DOWN, 5, R0, R0, W0, R0, W1));
        result.push_back(elem(DOWN, 5, R1, R1, W1, R1, W0));
        result.push_back(elem(UP, 1, R0));
      end
      ALG_USER: begin
        for (int unsigned index = 0; index < setup.user_count && index < MAX_ELEMS; index++)
        result.push_back(decode_user(setup.user_elem[index]));
      end
      default: ;
    endcase
  endfunction

  function automatic int unsigned ops_per_word(input setup_t setup);
    march_elem_t list[$];
    int unsigned total = 0;
    elements(setup, list);
    foreach (list[index]) total += list[index].nops;
    return total;
  endfunction

  function automatic int unsigned enabled_bgs(input setup_t setup, input int unsigned width);
    int unsigned count = 0;
    for (int unsigned k = 0; k < num_bg(width); k++) if (setup.bg_enable[k]) count++;
    return count;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Setup: defaults, legality, layout
  // ---------------------------------------------------------------------------------------------
  function automatic setup_t default_setup(input int unsigned width);
    setup_t setup;
    setup.algorithm = ALG_MARCH_C_MINUS;
    setup.bg_enable = 8'((1 << num_bg(width)) - 1);
    setup.wmask_check = 1'b1;
    setup.stop_on_fail = 1'b0;
    setup.pause = 0;
    setup.user_count = 0;
    foreach (setup.user_elem[index]) setup.user_elem[index] = '0;
    return setup;
  endfunction

  function automatic int unsigned check_setup(input setup_t setup, input int unsigned width);
    march_elem_t first;
    int unsigned nbg = num_bg(width);
    logic [7:0] legal_bgs = 8'((1 << nbg) - 1);
    if (setup.algorithm >= 4) return ERR_BAD_ALGORITHM;
    if (setup.algorithm == ALG_USER) begin
      if (setup.user_count == 0) return ERR_USER_EMPTY;
      if (setup.user_count > MAX_ELEMS) return ERR_USER_COUNT;
      for (int unsigned index = 0; index < setup.user_count; index++) begin
        int unsigned nops = int'(setup.user_elem[index][3:1]);
        if (nops == 0 || nops == 7) return ERR_USER_NOPS;
      end
      first = decode_user(setup.user_elem[0]);
      if (first.ops[0] == R0 || first.ops[0] == R1) return ERR_USER_READ_FIRST;
    end
    if ((setup.bg_enable & legal_bgs) == 0) return ERR_NO_BACKGROUND;
    if ((setup.bg_enable & ~legal_bgs) != 0) return ERR_BAD_BACKGROUND;
    return ERR_NONE;
  endfunction

  function automatic logic [SETUP_BITS-1:0] pack_setup(input setup_t setup);
    logic [SETUP_BITS-1:0] bits = '0;
    bits[2:0]   = 3'(setup.algorithm);
    bits[10:3]  = setup.bg_enable;
    bits[11]    = setup.wmask_check;
    bits[12]    = setup.stop_on_fail;
    bits[28:13] = 16'(setup.pause);
    bits[32:29] = 4'(setup.user_count);
    for (int index = 0; index < MAX_ELEMS; index++) bits[33+16*index+:16] = setup.user_elem[index];
    return bits;
  endfunction

  function automatic setup_t unpack_setup(input logic [SETUP_BITS-1:0] bits);
    setup_t setup;
    setup.algorithm = int'(bits[2:0]);
    setup.bg_enable = bits[10:3];
    setup.wmask_check = bits[11];
    setup.stop_on_fail = bits[12];
    setup.pause = int'(bits[28:13]);
    setup.user_count = int'(bits[32:29]);
    for (int index = 0; index < MAX_ELEMS; index++) setup.user_elem[index] = bits[33+16*index+:16];
    return setup;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Status word
  // ---------------------------------------------------------------------------------------------
  function automatic logic [STATUS_BITS-1:0] pack_status(input status_t status);
    logic [STATUS_BITS-1:0] bits = '0;
    bits[0]     = status.done;
    bits[1]     = status.pass;
    bits[2]     = status.aborted;
    bits[3]     = status.running;
    bits[7:4]   = 4'(status.error);
    bits[23:8]  = 16'(status.fail_count);
    bits[39:24] = 16'(status.ff_addr);
    bits[42:40] = 3'(status.ff_element);
    bits[45:43] = 3'(status.ff_op);
    bits[48:46] = 3'(status.ff_bg);
    bits[49]    = status.ff_mask_check;
    bits[52:50] = 3'(status.algorithm);
    bits[53]    = status.source;
    bits[54]    = status.tag;
    return bits;
  endfunction

  function automatic status_t unpack_status(input logic [STATUS_BITS-1:0] bits);
    status_t status;
    status.done = bits[0];
    status.pass = bits[1];
    status.aborted = bits[2];
    status.running = bits[3];
    status.error = int'(bits[7:4]);
    status.fail_count = int'(bits[23:8]);
    status.ff_addr = int'(bits[39:24]);
    status.ff_element = int'(bits[42:40]);
    status.ff_op = int'(bits[45:43]);
    status.ff_bg = int'(bits[48:46]);
    status.ff_mask_check = bits[49];
    status.algorithm = int'(bits[52:50]);
    status.source = bits[53];
    status.tag = bits[54];
    return status;
  endfunction

  function automatic string status_text(input logic [STATUS_BITS-1:0] bits);
    status_t status = unpack_status(bits);
    return $sformatf(
        "done=%0d pass=%0d aborted=%0d running=%0d error=%0d fails=%0d ff_addr=%0d ff_elem=%0d ff_op=%0d ff_bg=%0d ff_mask=%0d alg=%0d source=%0d tag=%0d",
        status.done,
        status.pass,
        status.aborted,
        status.running,
        status.error,
        status.fail_count,
        status.ff_addr,
        status.ff_element,
        status.ff_op,
        status.ff_bg,
        status.ff_mask_check,
        status.algorithm,
        status.source,
        status.tag
    );
  endfunction

  // The final status of an accepted run that ran to its end (or stopped on a fail).
  function automatic status_t final_status(input setup_t setup, input int unsigned width,
                                           input diag_t diag, input bit source, input bit tag);
    status_t status;
    status.done = 1'b1;
    status.aborted = 1'b0;
    status.running = 1'b0;
    status.error = check_setup(setup, width);
    status.fail_count = (status.error != ERR_NONE) ? 0 : diag.fail_count;
    status.pass = (status.error == ERR_NONE) && (status.fail_count == 0);
    status.ff_addr = (status.fail_count == 0) ? 0 : diag.ff_addr;
    status.ff_element = (status.fail_count == 0) ? 0 : diag.ff_element;
    status.ff_op = (status.fail_count == 0) ? 0 : diag.ff_op;
    status.ff_bg = (status.fail_count == 0) ? 0 : diag.ff_bg;
    status.ff_mask_check = (status.fail_count == 0) ? 1'b0 : diag.ff_mask_check;
    status.algorithm = setup.algorithm;
    status.source = source;
    status.tag = tag;
    return status;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Access stream and timing
  // ---------------------------------------------------------------------------------------------
  // Every access of an accepted legal setup, in launch order, with its launch edge: the first at
  // edge 4 after acceptance, then one per edge, and a pause of pause x 256 idle edges before each
  // element but the first of every background pass.
  function automatic void access_stream(input setup_t setup, input int unsigned words,
                                        input int unsigned width, output access_t stream[$]);
    march_elem_t     list                           [$];
    longint unsigned cycle = 4;
    word_t           full = width_mask(width);
    word_t           pattern = wmask_pattern(width);
    stream.delete();
    elements(setup, list);
    for (int unsigned k = 0; k < num_bg(width); k++) begin
      word_t d_value = background(k, width);
      if (!setup.bg_enable[k]) continue;
      foreach (list[elem_index]) begin
        if (elem_index > 0) cycle += longint'(setup.pause) * PAUSE_UNIT;
        for (int unsigned step = 0; step < words; step++) begin
          int unsigned address = list[elem_index].descending ? words - 1 - step : step;
          for (int op_index = 0; op_index < list[elem_index].nops; op_index++) begin
            access_t   access;
            march_op_e operation = list[elem_index].ops[op_index];
            word_t     value = (operation == R1 || operation == W1) ? (~d_value & full) : d_value;
            access.addr       = address;
            access.write      = (operation == W0 || operation == W1);
            access.data       = access.write ? value : '0;
            access.mask       = access.write ? full : '0;
            access.expected   = access.write ? '0 : value;
            access.bg         = k;
            access.elem       = elem_index;
            access.op         = op_index;
            access.mask_check = 1'b0;
            access.cycle      = cycle++;
            stream.push_back(access);
          end
        end
      end
    end
    if (setup.wmask_check) begin
      // K0 w0 full; K1 w1 mask M, r expect M; K2 w1 mask ~M, r expect ones; K3 w0 mask ~M,
      // r expect M.
      for (int unsigned kelem = 0; kelem < 4; kelem++) begin
        for (int unsigned address = 0; address < words; address++) begin
          for (int unsigned op_index = 0; op_index < ((kelem == 0) ? 1 : 2); op_index++) begin
            access_t access;
            access.addr       = address;
            access.write      = (op_index == 0);
            access.bg         = 0;
            access.elem       = kelem;
            access.op         = op_index;
            access.mask_check = 1'b1;
            access.cycle      = cycle++;
            access.data       = '0;
            access.mask       = '0;
            access.expected   = '0;
            case (kelem)
              0: begin
                access.data = '0;
                access.mask = full;
              end
              1: begin
                access.data = full;
                access.mask = pattern;
                access.expected = pattern;
              end
              2: begin
                access.data = full;
                access.mask = ~pattern & full;
                access.expected = full;
              end
              default: begin
                access.data = '0;
                access.mask = ~pattern & full;
                access.expected = pattern;
              end
            endcase
            if (access.write) access.expected = '0;
            else begin
              access.data = '0;
              access.mask = '0;
            end
            stream.push_back(access);
          end
        end
      end
    end
  endfunction

  // The specification's formulas.
  function automatic longint unsigned access_count(input setup_t setup, input int unsigned words,
                                                   input int unsigned width);
    return longint'(enabled_bgs(setup, width)) * ops_per_word(setup) * words +
        (setup.wmask_check ? longint'(WMASK_OPS) * words : 0);
  endfunction

  function automatic longint unsigned pause_cycles(input setup_t setup, input int unsigned width);
    march_elem_t list[$];
    elements(setup, list);
    if (list.size() == 0) return 0;
    return longint'(enabled_bgs(setup, width)) * (list.size() - 1) * setup.pause * PAUSE_UNIT;
  endfunction

  // Edge of DONE counted from acceptance: L_e + 5 with L_e = N + 3 (+ pauses); 2 for a refusal.
  function automatic longint unsigned done_cycle(input setup_t setup, input int unsigned words,
                                                 input int unsigned width);
    if (check_setup(setup, width) != ERR_NONE) return 2;
    return access_count(setup, words, width) + 3 + pause_cycles(setup, width) + 5;
  endfunction

  // Run-Test/Idle TCK from the start edge (the specification's Access counts and timing): the
  // zero-delay count without late failures, floor((N + 12) x T_sys / T_tck) + 8, or the general
  // count that covers late failures and late-resolving synchronizers, (N + 16) and + 16.
  function automatic longint unsigned rti_tck_needed(
      input longint unsigned accesses, input realtime sys_period_ns, input realtime tck_period_ns,
      input bit late_failures = 1'b1);
    real periods = real'(accesses + (late_failures ? 16 : 12)) * sys_period_ns / tck_period_ns;
    return longint'($floor(periods)) + (late_failures ? 16 : 8);
  endfunction

endpackage

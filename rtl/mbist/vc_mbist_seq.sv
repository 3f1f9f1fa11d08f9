// March sequencer: background, element, operation and address counters step through the test
// one access per sys_clk edge; the BIST port and the read tag are flops loaded at the launch edge.
module vc_mbist_seq
  import vc_mbist_pkg::*;
#(
    parameter int unsigned WORDS  = WORDS_DEFAULT,
    parameter int unsigned WIDTH  = WIDTH_DEFAULT,
    parameter int unsigned ADDR_W = $clog2(WORDS),
    parameter int unsigned NUM_BG = num_bg_of(WIDTH)
) (
    input logic               sys_clk,
    input logic               sys_rst_n,
          vc_mbist_run_if.seq run,
          vc_mbist_mem_if.seq mem,
          vc_mbist_tag_if.seq tag
);

  localparam logic [ELEM_IDX_W-1:0] LAST_MASK_ELEM = ELEM_IDX_W'(MASK_ELEMS - 1);

  // Counters
  logic                      active_q;
  logic                      pausing_q;
  logic  [PAUSE_COUNT_W-1:0] pause_q;
  logic  [     BG_IDX_W-1:0] bg_q;
  logic                      mask_phase_q;
  logic  [   ELEM_IDX_W-1:0] elem_q;
  logic  [     OP_IDX_W-1:0] op_q;

  // Current access, decoded from the counters and the snapshot
  logic                      is_user;
  logic  [COUNT_FIELD_W-1:0] elem_count;
  elem_t                     cur_elem;
  logic                      next_dir;
  logic                      first_dir;
  logic  [     OP_IDX_W-1:0] cur_nops;
  logic                      cur_dir;
  iop_t                      cur_iop;
  logic  [     BG_IDX_W-1:0] cur_bg;
  logic  [   BG_FIELD_W-1:0] enabled_bgs;
  logic  [     BG_IDX_W-1:0] first_bg;
  logic  [     BG_IDX_W-1:0] following_bg;
  logic                      has_following_bg;
  logic                      last_op;
  logic                      last_elem;
  logic  [       ADDR_W-1:0] addr;
  logic                      at_last_addr;
  logic  [        WIDTH-1:0] write_data;
  logic  [        WIDTH-1:0] write_mask;

  // Next-state controls
  logic                      issue;
  logic                      finish;
  logic                      pause_start;
  logic                      addr_load;
  logic                      addr_load_dir;
  logic                      addr_step;
  logic  [     BG_IDX_W-1:0] bg_next;
  logic                      mask_phase_next;
  logic  [   ELEM_IDX_W-1:0] elem_next;
  logic  [     OP_IDX_W-1:0] op_next;

  function automatic elem_t elem_at(input logic [ALG_W-1:0] algorithm,
                                    input elem_t [MAX_ELEMS-1:0] user_elem,
                                    input logic [ELEM_IDX_W-1:0] index);
    return (algorithm == ALG_USER) ? user_elem[index] : builtin_elem(algorithm, index);
  endfunction

  // Operations at NOPS and above are never reached (NOPS is at most 6 once checked).
  function automatic logic [1:0] op_of(input logic [MAX_OPS-1:0][1:0] ops,
                                       input logic [OP_IDX_W-1:0] index);
    logic [1:0] mop;
    mop = MOP_R0;
    for (int op = 0; op < MAX_OPS; op++) begin
      if (index == OP_IDX_W'(op)) begin
        mop = ops[op];
      end
    end
    return mop;
  endfunction

  // ------------------------------------------------------------------
  // Decode of the current position
  // ------------------------------------------------------------------
  assign is_user = (run.cfg.algorithm == ALG_USER);
  assign elem_count = is_user ? run.cfg.user_count : builtin_count(run.cfg.algorithm);
  assign cur_elem = elem_at(run.cfg.algorithm, run.cfg.user_elem, elem_q);
  assign next_dir = elem_at(run.cfg.algorithm, run.cfg.user_elem, elem_q + 1'b1).dir;
  assign first_dir = elem_at(run.cfg.algorithm, run.cfg.user_elem, '0).dir;
  assign cur_nops = mask_phase_q ? mask_nops(elem_q) : cur_elem.nops;
  assign cur_dir = mask_phase_q ? DIR_UP : cur_elem.dir;
  assign cur_iop = mask_phase_q ? mask_iop(elem_q, op_q) : march_iop(op_of(cur_elem.ops, op_q));
  // The write-mask check runs on the solid background.
  assign cur_bg = mask_phase_q ? '0 : bg_q;
  assign last_op = (op_q == (cur_nops - 1'b1));
  assign last_elem = mask_phase_q ? (elem_q == LAST_MASK_ELEM)
                                  : ({1'b0, elem_q} == (elem_count - 1'b1));

  assign enabled_bgs = run.cfg.bg_enable & valid_bg_mask(NUM_BG);

  always_comb begin
    first_bg = '0;
    for (int bg = BG_FIELD_W - 1; bg >= 0; bg--) begin
      if (enabled_bgs[bg]) begin
        first_bg = BG_IDX_W'(bg);
      end
    end
  end

  always_comb begin
    following_bg = '0;
    has_following_bg = 1'b0;
    for (int bg = BG_FIELD_W - 1; bg >= 0; bg--) begin
      if (enabled_bgs[bg] && (BG_IDX_W'(bg) > bg_q)) begin
        following_bg = BG_IDX_W'(bg);
        has_following_bg = 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------
  // Advance: operation, then address, then element, then background, then
  // the write-mask check, then the end.
  // ------------------------------------------------------------------
  assign issue = (run.start || active_q) && !pausing_q && !run.stop;

  always_comb begin
    finish = 1'b0;
    pause_start = 1'b0;
    addr_load = 1'b0;
    addr_load_dir = DIR_UP;
    addr_step = 1'b0;
    bg_next = bg_q;
    mask_phase_next = mask_phase_q;
    elem_next = elem_q;
    op_next = op_q;
    if (!active_q && !run.start) begin
      // Idle: hold the first access of the run, ready for the start cycle.
      bg_next = first_bg;
      mask_phase_next = 1'b0;
      elem_next = '0;
      op_next = '0;
      addr_load = 1'b1;
      addr_load_dir = first_dir;
    end else if (issue) begin
      if (!last_op) begin
        op_next = op_q + 1'b1;
      end else begin
        op_next = '0;
        if (!at_last_addr) begin
          addr_step = 1'b1;
        end else if (!last_elem) begin
          elem_next = elem_q + 1'b1;
          addr_load = 1'b1;
          addr_load_dir = mask_phase_q ? DIR_UP : next_dir;
          pause_start = !mask_phase_q && (run.cfg.pause != '0);
        end else if (!mask_phase_q && has_following_bg) begin
          bg_next = following_bg;
          elem_next = '0;
          addr_load = 1'b1;
          addr_load_dir = first_dir;
        end else if (!mask_phase_q && run.cfg.wmask_check) begin
          mask_phase_next = 1'b1;
          elem_next = '0;
          addr_load = 1'b1;
          addr_load_dir = DIR_UP;
        end else begin
          finish = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge sys_clk) begin
    if (!sys_rst_n) begin
      active_q <= 1'b0;
      pausing_q <= 1'b0;
      pause_q <= '0;
      bg_q <= '0;
      mask_phase_q <= 1'b0;
      elem_q <= '0;
      op_q <= '0;
    end else begin
      bg_q <= bg_next;
      mask_phase_q <= mask_phase_next;
      elem_q <= elem_next;
      op_q <= op_next;
      if (run.stop) begin
        active_q  <= 1'b0;
        pausing_q <= 1'b0;
      end else if (issue) begin
        active_q <= !finish;
        if (pause_start) begin
          // P x 256 idle edges: the counter holds the edges still to go after the first.
          pausing_q <= 1'b1;
          pause_q   <= {run.cfg.pause - 1'b1, {PAUSE_UNIT_W{1'b1}}};
        end
      end else if (pausing_q) begin
        if (pause_q == '0) begin
          pausing_q <= 1'b0;
        end else begin
          pause_q <= pause_q - 1'b1;
        end
      end
    end
  end

  vc_mbist_addr_gen #(
      .WORDS (WORDS),
      .ADDR_W(ADDR_W)
  ) u_addr_gen (
      .clk     (sys_clk),
      .rst_n   (sys_rst_n),
      .load    (addr_load),
      .load_dir(addr_load_dir),
      .step    (addr_step),
      .dir     (cur_dir),
      .addr    (addr),
      .at_last (at_last_addr)
  );

  vc_mbist_data_gen #(
      .WIDTH(WIDTH)
  ) u_data_gen (
      .bg     (cur_bg),
      .xsel   (cur_iop.xsel),
      .pattern(write_data)
  );

  always_comb begin
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      unique case (cur_iop.msel)
        MSEL_M: write_mask[bit_index] = (bit_index % 2) == 0;
        MSEL_NOT_M: write_mask[bit_index] = (bit_index % 2) != 0;
        default: write_mask[bit_index] = 1'b1;
      endcase
    end
  end

  // ------------------------------------------------------------------
  // BIST port and read tag: flops loaded at the launch edge
  // ------------------------------------------------------------------
  // The macro's enables reset asynchronously: it must see no access from power-up, before the
  // first sys_clk edge.
  always_ff @(posedge sys_clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      mem.men <= 1'b0;
      mem.wen <= 1'b0;
      mem.ren <= 1'b0;
    end else begin
      mem.men <= issue;
      mem.wen <= issue && cur_iop.write;
      mem.ren <= issue && !cur_iop.write;
    end
  end

  always_ff @(posedge sys_clk) begin
    if (!sys_rst_n) begin
      tag.valid <= 1'b0;
    end else begin
      tag.valid <= issue && !cur_iop.write;
    end
  end

  // Datapath: address, data and mask only matter with an enable, so they hold between accesses.
  always_ff @(posedge sys_clk) begin
    if (issue) begin
      mem.addr <= addr;
      mem.din <= write_data;
      mem.bm <= write_mask;
      tag.xsel <= cur_iop.xsel;
      tag.bg <= cur_bg;
      tag.elem <= elem_q;
      tag.op <= op_q;
      tag.addr <= addr;
      tag.mask_phase <= mask_phase_q;
    end
  end

  assign run.busy = active_q;

endmodule

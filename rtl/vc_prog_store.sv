// INIT_RUN program store: CMD_DEPTH x 16-bit words behind a RAM wrapper, one
// write port on the falling TCK edge and two combinational read ports (engine
// fetch, INIT_DATA readback). A per-word valid bit marks loaded words; a write
// takes three falling edges so that a TRST* never leaves a part word loaded.
module vc_prog_store
  import vc_pkg::*;
#(
    parameter int unsigned CMD_DEPTH = CMD_DEPTH_DEFAULT
) (
    input  logic                   tck,
    input  logic                   tck_rst_n,
    input  logic                   por_n,
    // Write port, falling edge
    input  logic                   wr_en,
    input  logic [       PC_W-1:0] wr_addr,
    input  logic [      CMD_W-1:0] wr_word,
    // Engine fetch port, combinational
    input  logic [       PC_W-1:0] fetch_addr,
    output logic [      CMD_W-1:0] fetch_word,
    output logic                   fetch_valid,
    // Readback port, combinational; reaches past CMD_DEPTH like PROG_ADDR
    input  logic [PROG_ADDR_W-1:0] rd_addr,
    output logic [      CMD_W-1:0] rd_word,
    output logic                   rd_valid
);

  localparam int unsigned WORD_IDX_W = (CMD_DEPTH > 1) ? $clog2(CMD_DEPTH) : 1;

  if (CMD_DEPTH < MIN_CMD_DEPTH || CMD_DEPTH > MAX_CMD_DEPTH) begin : g_bad_cmd_depth
    $error("CMD_DEPTH must be %0d..%0d", MIN_CMD_DEPTH, MAX_CMD_DEPTH);
  end

  logic [     CMD_W-1:0] words          [CMD_DEPTH];
  logic [ CMD_DEPTH-1:0] loaded;
  logic                  wr_in_range;
  logic                  fetch_in_range;
  logic                  rd_in_range;
  logic [WORD_IDX_W-1:0] wr_index;
  logic [WORD_IDX_W-1:0] fetch_index;
  logic [WORD_IDX_W-1:0] rd_index;
  logic                  wr_start;
  logic                  write_pending;
  logic                  commit_pending;
  logic [WORD_IDX_W-1:0] staged_index;
  logic [     CMD_W-1:0] staged_word;

  // Addresses are compared at the read port's full width, so an address at or
  // above CMD_DEPTH never indexes the array.
  assign wr_in_range    = (PROG_ADDR_W'(wr_addr) < PROG_ADDR_W'(CMD_DEPTH));
  assign fetch_in_range = (PROG_ADDR_W'(fetch_addr) < PROG_ADDR_W'(CMD_DEPTH));
  assign rd_in_range    = (rd_addr < PROG_ADDR_W'(CMD_DEPTH));
  assign wr_index       = wr_addr[WORD_IDX_W-1:0];
  assign fetch_index    = fetch_addr[WORD_IDX_W-1:0];
  assign rd_index       = rd_addr[WORD_IDX_W-1:0];

  assign wr_start       = wr_en && wr_in_range;

  // The write enable is a decode of TAP state that TRST* clears asynchronously:
  // at the edge TRST* cuts, each flop it enables may or may not load. So the
  // edge of the request only invalidates the word and stages it, the next edge
  // writes the staged word, and the one after marks it loaded. Both pending
  // flags clear at once at TRST*, so a cut at any edge leaves the old whole
  // word, an unloaded word, or the new whole word (specification, INIT_DATA
  // register). Writes are at least four falling edges apart: they never overlap.
  always_ff @(negedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      write_pending  <= 1'b0;
      commit_pending <= 1'b0;
    end else begin
      write_pending  <= wr_start;
      commit_pending <= write_pending;
    end
  end

  // Staged address and word: datapath, read only while a pending flag is set.
  always_ff @(negedge tck) begin
    if (wr_start) begin
      staged_index <= wr_index;
      staged_word  <= wr_word;
    end
  end

  // Words are datapath with no reset; the valid bit gates every read.
  always_ff @(negedge tck) begin
    if (write_pending) begin
      words[staged_index] <= staged_word;
    end
  end

  // Valid bits clear at POR only, so a program survives TRST* and
  // Test-Logic-Reset and an unloaded word reads as an error, never as X.
  always_ff @(negedge tck or negedge por_n) begin
    if (!por_n) begin
      loaded <= '0;
    end else if (wr_start) begin
      loaded[wr_index] <= 1'b0;
    end else if (commit_pending) begin
      loaded[staged_index] <= 1'b1;
    end
  end

  always_comb begin
    fetch_valid = 1'b0;
    fetch_word  = '0;
    if (fetch_in_range && loaded[fetch_index]) begin
      fetch_valid = 1'b1;
      fetch_word  = words[fetch_index];
    end
  end

  always_comb begin
    rd_valid = 1'b0;
    rd_word  = '0;
    if (rd_in_range && loaded[rd_index]) begin
      rd_valid = 1'b1;
      rd_word  = words[rd_index];
    end
  end

endmodule

`timescale 1ns / 1ps
// Bound checker of vc_prog_store: a word read as valid, on the fetch or the readback port, equals
// the word of the last write to its address since POR that TRST* did not cut at its first edge
// (a cut there leaves the old word), and nothing reads valid before a write.
module vc_prog_store_checker
  import vc_pkg::*;
#(
    parameter int unsigned CMD_DEPTH = CMD_DEPTH_DEFAULT,
    // 1 only in a probe run: a violation is counted and named, not fatal.
    parameter bit PROBE = 1'b0
) (
    input logic                   tck,
    input logic                   tck_rst_n,
    input logic                   por_n,
    input logic                   wr_en,
    input logic [       PC_W-1:0] wr_addr,
    input logic [      CMD_W-1:0] wr_word,
    input logic [       PC_W-1:0] fetch_addr,
    input logic [      CMD_W-1:0] fetch_word,
    input logic                   fetch_valid,
    input logic [PROG_ADDR_W-1:0] rd_addr,
    input logic [      CMD_W-1:0] rd_word,
    input logic                   rd_valid
);

  string fail_tag;
  initial begin
    string test_name;
    string path;
    int unsigned dot;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unknown";
    path = $sformatf("%m");
    dot  = 0;
    while (dot < path.len() && path[dot] != ".") dot++;
    fail_tag =
        $sformatf("FAIL %s.%s: vc_prog_store_checker %m", path.substr(0, dot - 1), test_name);
  end

  longint unsigned violations = 0;
  function automatic void violation(input string what);
    violations++;
    if (PROBE) begin
      $display("CHECKER-PROBE %m caught at %0.3f ns: %s", $realtime, what);
    end else begin
      $display("%s %s at %0.3f ns", fail_tag, what, $realtime);
      $fatal(1);
    end
  endfunction

  // Per word: whether a write since POR may have loaded it, and the one word it can then hold.
  // A write clears the valid bit at its first edge and sets it two edges later with the new word;
  // TRST* at any later point leaves the word unloaded or the new word, and only a TRST* at the
  // first edge itself can leave the old word loaded (specification, INIT_DATA register, three-edge
  // write). So each write not cut at its first edge replaces the one word a valid read may show,
  // however many cut writes came before it.
  bit               armed = 1'b0;
  bit               written      [CMD_DEPTH];
  logic [CMD_W-1:0] expected_word[CMD_DEPTH];

  always @(negedge por_n) begin
    armed = 1'b1;
    for (int unsigned index = 0; index < CMD_DEPTH; index++) written[index] = 1'b0;
  end

  // The write taken in the current time step, with what it replaced: a TRST* that falls later in
  // the same time step cut it at its first edge, and the old word comes back.
  realtime                     write_time = -1.0;
  int unsigned                 write_address = 0;
  bit                          replaced_written = 1'b0;
  logic            [CMD_W-1:0] replaced_word;
  realtime                     tck_rst_fall = -1.0;
  longint unsigned             writes_cut = 0;

  always @(negedge tck_rst_n) begin
    tck_rst_fall = $realtime;
    if (armed && por_n === 1'b1 && write_time == $realtime) begin
      written[write_address] = replaced_written;
      expected_word[write_address] = replaced_word;
      writes_cut++;
    end
  end

  // The write port as the falling edge samples it (active region, before any flop moves).
  longint unsigned writes_checked = 0;
  always @(negedge tck) begin
    if (armed && por_n === 1'b1 && wr_en === 1'b1 && int'(wr_addr) < int'(CMD_DEPTH)) begin
      writes_checked++;
      if (tck_rst_n !== 1'b1 || tck_rst_fall == $realtime) begin
        writes_cut++;
      end else begin
        write_time = $realtime;
        write_address = int'(wr_addr);
        replaced_written = written[write_address];
        replaced_word = expected_word[write_address];
        written[write_address] = 1'b1;
        expected_word[write_address] = wr_word;
      end
    end
  end

  function automatic bit written_whole(input int unsigned address, input logic [CMD_W-1:0] word);
    if (address >= CMD_DEPTH || !written[address]) return 1'b0;
    return word === expected_word[address];
  endfunction

  // Reads are combinational: checked at every change of either port, so also with TCK stopped.
  longint unsigned valid_reads_checked = 0;
  always @(fetch_addr or fetch_word or fetch_valid or rd_addr or rd_word or rd_valid) begin
    if (armed && por_n === 1'b1) begin
      if (fetch_valid === 1'b1) begin
        valid_reads_checked++;
        a_fetch_word_whole :
        assert (written_whole(int'(fetch_addr), fetch_word))
        else
          violation($sformatf(
                    "fetch of word %0d reads valid %04h, not a word written whole there",
                    fetch_addr,
                    fetch_word
                    ));
      end
      if (rd_valid === 1'b1) begin
        valid_reads_checked++;
        a_readback_word_whole :
        assert (written_whole(int'(rd_addr), rd_word))
        else
          violation($sformatf(
                    "readback of word %0d reads valid %04h, not a word written whole there",
                    rd_addr,
                    rd_word
                    ));
      end
    end
  end

  // A valid word read at a TCK edge (the engine's fetch, the readback capture) too.
  always @(posedge tck) begin
    if (armed && por_n === 1'b1 && fetch_valid === 1'b1) begin
      valid_reads_checked++;
      a_fetch_word_whole_at_edge :
      assert (written_whole(int'(fetch_addr), fetch_word))
      else
        violation($sformatf("fetch of word %0d at a rising edge reads %04h", fetch_addr, fetch_word
                  ));
    end
  end

  final begin
    $write("CHECKER vc_prog_store_checker %m: %0d writes, %0d of them cut at their first edge, ",
           writes_checked, writes_cut);
    $display("%0d valid reads checked", valid_reads_checked);
  end

endmodule

bind vc_prog_store vc_prog_store_checker #(
    .CMD_DEPTH(CMD_DEPTH)
) u_vc_prog_store_checker (
    .tck        (tck),
    .tck_rst_n  (tck_rst_n),
    .por_n      (por_n),
    .wr_en      (wr_en),
    .wr_addr    (wr_addr),
    .wr_word    (wr_word),
    .fetch_addr (fetch_addr),
    .fetch_word (fetch_word),
    .fetch_valid(fetch_valid),
    .rd_addr    (rd_addr),
    .rd_word    (rd_word),
    .rd_valid   (rd_valid)
);

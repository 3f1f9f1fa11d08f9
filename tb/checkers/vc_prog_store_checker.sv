`timescale 1ns / 1ps
// Bound checker of vc_prog_store: a word read as valid, on the fetch or the readback port, equals
// one of the last two whole words the write port presented for its address since POR (the last
// write, or the one before it when that write was cut), and nothing reads valid before a write.
module vc_prog_store_checker
  import vc_pkg::*;
#(
    parameter int unsigned CMD_DEPTH = CMD_DEPTH_DEFAULT,
    // 1 only in a probe run: a violation is counted and named, not fatal.
    parameter bit PROBE = 1'b0
) (
    input logic                   tck,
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

  // Per word: how many whole writes were seen since POR (0, 1, 2 = two or more) and the last two.
  bit                      armed = 1'b0;
  int unsigned             writes_seen  [CMD_DEPTH];
  logic        [CMD_W-1:0] last_word    [CMD_DEPTH];
  logic        [CMD_W-1:0] earlier_word [CMD_DEPTH];

  always @(negedge por_n) begin
    armed = 1'b1;
    for (int unsigned index = 0; index < CMD_DEPTH; index++) writes_seen[index] = 0;
  end

  // The write port as the falling edge samples it (active region, before any flop moves).
  longint unsigned writes_checked = 0;
  always @(negedge tck) begin
    if (armed && por_n === 1'b1 && wr_en === 1'b1 && int'(wr_addr) < int'(CMD_DEPTH)) begin
      earlier_word[wr_addr] = last_word[wr_addr];
      last_word[wr_addr] = wr_word;
      if (writes_seen[wr_addr] < 2) writes_seen[wr_addr]++;
      writes_checked++;
    end
  end

  function automatic bit written_whole(input int unsigned address, input logic [CMD_W-1:0] word);
    if (address >= CMD_DEPTH || writes_seen[address] == 0) return 1'b0;
    if (word === last_word[address]) return 1'b1;
    return writes_seen[address] >= 2 && word === earlier_word[address];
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
    $display("CHECKER vc_prog_store_checker %m: %0d writes, %0d valid reads checked",
             writes_checked, valid_reads_checked);
  end

endmodule

bind vc_prog_store vc_prog_store_checker #(
    .CMD_DEPTH(CMD_DEPTH)
) u_vc_prog_store_checker (
    .tck        (tck),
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

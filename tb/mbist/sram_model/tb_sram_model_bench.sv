`timescale 1ns / 1ps
// Self-test of the SRAM model against the macro's datasheet: ports, one-cycle read, bit mask,
// write-through, port and clock selection by A_BIST_EN, usage-rule checks, and every injected
// fault class on directed cells. Expected values are written here from the datasheet and the
// fault definitions, never read back from the model except through its ports.
module tb_sram_model_bench #(
    parameter string       TB_NAME = "tb_sram_model",
    parameter int unsigned WORDS   = 64,
    parameter int unsigned WIDTH   = 32
);

  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam realtime CLK_PERIOD = 20.0;
  localparam longint unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned RANDOM_OPS = 4000;

  typedef logic [WIDTH-1:0] word_t;

  // ---------------------------------------------------------------------------------------------
  // Clocks and the model
  // ---------------------------------------------------------------------------------------------
  logic               func_clk;
  logic               bist_clk;
  bit                 func_clk_run = 1'b1;
  bit                 bist_clk_run = 1'b1;
  logic               men;
  logic               wen;
  logic               ren;
  logic  [ADDR_W-1:0] addr;
  word_t              din;
  logic               dly;
  word_t              dout;
  word_t              bm;
  logic               bist_en;
  logic               bist_men;
  logic               bist_wen;
  logic               bist_ren;
  logic  [ADDR_W-1:0] bist_addr;
  word_t              bist_din;
  word_t              bist_bm;

  initial begin
    func_clk = 1'b0;
    forever begin
      #(CLK_PERIOD / 2.0);
      if (func_clk_run || func_clk) func_clk = ~func_clk;
    end
  end

  // The BIST clock runs at the same rate with a quarter-period offset, so the two edges are told
  // apart.
  initial begin
    bist_clk = 1'b0;
    #(CLK_PERIOD / 4.0);
    forever begin
      #(CLK_PERIOD / 2.0);
      if (bist_clk_run || bist_clk) bist_clk = ~bist_clk;
    end
  end

  vc_sram_model #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_model (
      .A_CLK      (func_clk),
      .A_MEN      (men),
      .A_WEN      (wen),
      .A_REN      (ren),
      .A_ADDR     (addr),
      .A_DIN      (din),
      .A_DLY      (dly),
      .A_DOUT     (dout),
      .A_BM       (bm),
      .A_BIST_CLK (bist_clk),
      .A_BIST_EN  (bist_en),
      .A_BIST_MEN (bist_men),
      .A_BIST_WEN (bist_wen),
      .A_BIST_REN (bist_ren),
      .A_BIST_ADDR(bist_addr),
      .A_BIST_DIN (bist_din),
      .A_BIST_BM  (bist_bm)
  );

  // ---------------------------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------------------------
  string           test_name;
  longint unsigned cycles = 0;
  int unsigned     checks = 0;

  function automatic void fail(input string reason);
    $display("FAIL %s.%s: %s", TB_NAME, test_name, reason);
    $fatal(1);
  endfunction

  function automatic void check_word(input word_t seen, input word_t expected, input string what);
    checks++;
    if (seen !== expected) fail($sformatf("%s: read %h, expected %h", what, seen, expected));
  endfunction

  always @(posedge bist_clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) fail($sformatf("watchdog: %0d cycles", WATCHDOG_CYCLES));
  end

  // ---------------------------------------------------------------------------------------------
  // Port drivers: inputs change at the falling edge of the port's clock, the model samples at the
  // rising edge, and a read's data is taken at the next falling edge (one-cycle read).
  // ---------------------------------------------------------------------------------------------
  task automatic func_idle();
    men = 1'b0;
    wen = 1'b0;
    ren = 1'b0;
  endtask

  task automatic bist_idle();
    bist_men = 1'b0;
    bist_wen = 1'b0;
    bist_ren = 1'b0;
  endtask

  task automatic func_op(input logic do_write, input logic do_read, input int unsigned address,
                         input word_t data, input word_t mask, output word_t read_data);
    @(negedge func_clk);
    men  = 1'b1;
    wen  = do_write;
    ren  = do_read;
    addr = ADDR_W'(address);
    din  = data;
    bm   = mask;
    @(negedge func_clk);
    read_data = dout;
    func_idle();
  endtask

  task automatic bist_op(input logic do_write, input logic do_read, input int unsigned address,
                         input word_t data, input word_t mask, output word_t read_data);
    @(negedge bist_clk);
    bist_men  = 1'b1;
    bist_wen  = do_write;
    bist_ren  = do_read;
    bist_addr = ADDR_W'(address);
    bist_din  = data;
    bist_bm   = mask;
    @(negedge bist_clk);
    read_data = dout;
    bist_idle();
  endtask

  // Switches A_BIST_EN with idle edges on both sides, as the datasheet asks.
  task automatic select_bist(input logic enable);
    @(negedge bist_clk);
    func_idle();
    bist_idle();
    @(negedge bist_clk);
    bist_en = enable;
    repeat (2) @(negedge bist_clk);
  endtask

  task automatic write(input int unsigned address, input word_t data);
    word_t unused;
    bist_op(1'b1, 1'b0, address, data, '1, unused);
  endtask

  task automatic read(input int unsigned address, output word_t data);
    bist_op(1'b0, 1'b1, address, '0, '0, data);
  endtask

  task automatic expect_read(input int unsigned address, input word_t expected, input string what);
    word_t data;
    read(address, data);
    check_word(data, expected, $sformatf("%s (address %0d)", what, address));
  endtask

  function automatic word_t random_word();
    logic [WIDTH+31:0] value = '0;
    for (int unsigned chunk = 0; chunk < WIDTH; chunk += 32) value = {value[WIDTH-1:0], $urandom()};
    return value[WIDTH-1:0];
  endfunction

  function automatic word_t with_bit(input word_t value, input int unsigned bit_index,
                                     input logic bit_value);
    word_t result = value;
    result[bit_index] = bit_value;
    return result;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------------
  // Random reads and writes on both ports against a shadow array: mask, write-through, output
  // held between reads, MEN low and the deselected port doing nothing.
  task automatic test_ports();
    word_t shadow[WORDS];
    word_t expected_dout;
    word_t data;
    int unsigned distinct = 0;
    longint unsigned bist_writes_seen = u_model.bist_writes;
    longint unsigned bist_reads_seen = u_model.bist_reads;
    longint unsigned func_writes_seen = u_model.func_writes;
    longint unsigned func_reads_seen = u_model.func_reads;
    longint unsigned bist_writes_expected = 0;
    longint unsigned bist_reads_expected = 0;
    longint unsigned func_writes_expected = 0;
    longint unsigned func_reads_expected = 0;
    select_bist(1'b1);
    // Random initial content: the first reads are not all alike.
    for (int unsigned word = 0; word < WORDS; word++) begin
      read(word, data);
      bist_reads_expected++;
      shadow[word] = data;
      if (word > 0 && data != shadow[0]) distinct++;
    end
    checks++;
    if (distinct == 0) fail("initial content is not random");
    expected_dout = shadow[WORDS-1];
    for (int unsigned op = 0; op < RANDOM_OPS; op++) begin
      int unsigned address = $urandom_range(0, WORDS - 1);
      word_t value = random_word();
      word_t mask = random_word();
      int unsigned kind = $urandom_range(0, 9);
      logic use_bist = ($urandom_range(0, 1) == 1);
      logic do_write = (kind < 4) || (kind == 8);
      logic do_read = (kind >= 4 && kind < 8) || (kind == 8);
      logic enabled = (kind != 9);
      if (use_bist != bist_en) select_bist(use_bist);
      if (!enabled) begin
        // MEN low with write and read asserted: no operation, output held.
        if (use_bist) begin
          @(negedge bist_clk);
          {bist_men, bist_wen, bist_ren, bist_addr, bist_din, bist_bm} = {
            1'b0, 1'b1, 1'b1, ADDR_W'(address), value, mask
          };
          @(negedge bist_clk);
          bist_idle();
        end else begin
          @(negedge func_clk);
          {men, wen, ren, addr, din, bm} = {1'b0, 1'b1, 1'b1, ADDR_W'(address), value, mask};
          @(negedge func_clk);
          func_idle();
        end
        data = dout;
      end else begin
        // In half the operations the deselected port carries a write at the same time; the
        // model must ignore it.
        if ($urandom_range(0, 1) == 1) begin
          if (use_bist)
            {men, wen, ren, addr, din, bm} = {3'b111, ADDR_W'(address), ~value, {WIDTH{1'b1}}};
          else
            {bist_men, bist_wen, bist_ren, bist_addr, bist_din, bist_bm} = {
              3'b111, ADDR_W'(address), ~value, {WIDTH{1'b1}}
            };
        end
        if (use_bist) bist_op(do_write, do_read, address, value, mask, data);
        else func_op(do_write, do_read, address, value, mask, data);
        func_idle();
        bist_idle();
      end
      if (enabled && do_write) begin
        shadow[address] = (shadow[address] & ~mask) | (value & mask);
        if (use_bist) bist_writes_expected++;
        else func_writes_expected++;
      end
      if (enabled && do_read) begin
        expected_dout = shadow[address];
        if (!do_write) begin
          if (use_bist) bist_reads_expected++;
          else func_reads_expected++;
        end
      end
      check_word(
          data, expected_dout, $sformatf(
          "op %0d kind %0d %s address %0d", op, kind, use_bist ? "BIST" : "functional", address));
    end
    for (int unsigned word = 0; word < WORDS; word++) begin
      if (bist_en !== 1'b1) select_bist(1'b1);
      expect_read(word, shadow[word], "final content");
      bist_reads_expected++;
    end
    checks++;
    if (u_model.bist_writes - bist_writes_seen != bist_writes_expected ||
        u_model.bist_reads - bist_reads_seen != bist_reads_expected ||
        u_model.func_writes - func_writes_seen != func_writes_expected ||
        u_model.func_reads - func_reads_seen != func_reads_expected)
      fail($sformatf(
           "access counters: BIST %0d/%0d writes/reads, functional %0d/%0d; expected %0d/%0d, %0d/%0d",
           u_model.bist_writes - bist_writes_seen,
           u_model.bist_reads - bist_reads_seen,
           u_model.func_writes - func_writes_seen,
           u_model.func_reads - func_reads_seen,
           bist_writes_expected,
           bist_reads_expected,
           func_writes_expected,
           func_reads_expected
           ));
  endtask

  // The deselected port's signals and clock have no effect.
  task automatic test_select();
    word_t data;
    word_t first = random_word();
    word_t second = ~first;
    select_bist(1'b1);
    write(1, first);
    // Functional write while the BIST port is selected: ignored.
    @(negedge func_clk);
    {men, wen, ren, addr, din, bm} = {1'b1, 1'b1, 1'b0, ADDR_W'(1), second, {WIDTH{1'b1}}};
    repeat (3) @(negedge func_clk);
    func_idle();
    expect_read(1, first, "functional write while BIST selected");
    // BIST port selected but its clock stopped: a BIST access does nothing even with the
    // functional clock running.
    bist_clk_run = 1'b0;
    repeat (2) @(negedge func_clk);
    {bist_men, bist_wen, bist_ren, bist_addr, bist_din, bist_bm} = {
      1'b1, 1'b1, 1'b0, ADDR_W'(1), second, {WIDTH{1'b1}}
    };
    repeat (4) @(negedge func_clk);
    bist_idle();
    bist_clk_run = 1'b1;
    repeat (2) @(negedge bist_clk);
    expect_read(1, first, "BIST write with the BIST clock stopped");
    // Functional port selected: a BIST access is ignored.
    select_bist(1'b0);
    @(negedge bist_clk);
    {bist_men, bist_wen, bist_ren, bist_addr, bist_din, bist_bm} = {
      1'b1, 1'b1, 1'b0, ADDR_W'(1), second, {WIDTH{1'b1}}
    };
    repeat (3) @(negedge bist_clk);
    bist_idle();
    func_op(1'b0, 1'b1, 1, '0, '0, data);
    check_word(data, first, "BIST write while functional selected");
    // Masked write: only the mask's bits change.
    func_op(1'b1, 1'b0, 1, second, {{(WIDTH / 2) {1'b0}}, {(WIDTH - WIDTH / 2) {1'b1}}}, data);
    func_op(1'b0, 1'b1, 1, '0, '0, data);
    check_word(data, {first[WIDTH-1:WIDTH-WIDTH/2], second[WIDTH-WIDTH/2-1:0]}, "masked write");
    // A write without read leaves the output as it was; write-through shows the new word.
    func_op(1'b1, 1'b0, 2, first, '1, data);
    check_word(data, {first[WIDTH-1:WIDTH-WIDTH/2], second[WIDTH-WIDTH/2-1:0]},
               "output after a write without read");
    func_op(1'b1, 1'b1, 2, second, '1, data);
    check_word(data, second, "write-through output");
  endtask

  // The usage rules are counted (and, with report_protocol off, not printed) when broken, and
  // stay quiet when kept.
  task automatic test_rules();
    word_t data;
    longint unsigned errors;
    u_model.report_protocol = 1'b0;
    select_bist(1'b1);
    errors = u_model.protocol_errors;
    write(3, '0);
    read(3, data);
    checks++;
    if (u_model.protocol_errors != errors) fail("usage rule reported on a legal access");
    // A_DLY low at an access.
    dly = 1'b0;
    write(3, '1);
    dly = 1'b1;
    checks++;
    if (u_model.protocol_errors != errors + 1) fail("A_DLY low at an access not reported");
    // BIST access at the first edge after A_BIST_EN rises.
    select_bist(1'b0);
    errors = u_model.protocol_errors;
    @(negedge bist_clk);
    bist_en = 1'b1;
    {bist_men, bist_wen, bist_ren, bist_addr} = {1'b1, 1'b0, 1'b1, ADDR_W'(3)};
    @(negedge bist_clk);
    bist_idle();
    repeat (2) @(negedge bist_clk);
    checks++;
    if (u_model.protocol_errors != errors + 1)
      fail("access at the first edge after A_BIST_EN rose not reported");
    // Functional MEN at the last edge before A_BIST_EN falls.
    errors = u_model.protocol_errors;
    @(negedge bist_clk);
    men = 1'b1;
    @(negedge bist_clk);
    men = 1'b0;
    bist_en = 1'b0;
    repeat (2) @(negedge bist_clk);
    checks++;
    if (u_model.protocol_errors != errors + 1)
      fail("MEN at the edge before A_BIST_EN fell not reported");
    // An address at or above WORDS (possible only when WORDS is not a power of two).
    if ((1 << ADDR_W) > WORDS) begin
      select_bist(1'b1);
      errors = u_model.protocol_errors;
      write(WORDS, '1);
      checks++;
      if (u_model.protocol_errors != errors + 1) fail("address at or above WORDS not reported");
    end
    u_model.report_protocol = 1'b1;
    select_bist(1'b1);
  endtask

  // Each fault class on directed cells, with the behaviour its definition gives.
  task automatic test_faults();
    int unsigned word_a = $urandom_range(2, WORDS - 3);
    int unsigned word_b = (word_a + 1 + $urandom_range(0, WORDS - 4)) % WORDS;
    int unsigned bit_a = $urandom_range(0, WIDTH - 1);
    int unsigned bit_b = $urandom_range(0, WIDTH - 1);
    word_t pattern = random_word();
    word_t data;
    if (word_b == word_a) word_b = (word_a + 1) % WORDS;
    select_bist(1'b1);

    // Stuck-at 1 and 0.
    u_model.clear_faults();
    u_model.inject_stuck_at(word_a, bit_a, 1'b1);
    write(word_a, '0);
    expect_read(word_a, with_bit('0, bit_a, 1'b1), "stuck-at-1 after w0");
    write(word_a, '1);
    expect_read(word_a, '1, "stuck-at-1 after w1");
    u_model.clear_faults();
    u_model.inject_stuck_at(word_a, bit_a, 1'b0);
    write(word_a, '1);
    expect_read(word_a, with_bit('1, bit_a, 1'b0), "stuck-at-0 after w1");
    checks++;
    if (u_model.fault_count() != 1) fail("fault_count after one injection");

    // Transition faults: a rising fault blocks 0->1 only, a falling fault 1->0 only.
    u_model.clear_faults();
    checks++;
    if (u_model.fault_count() != 0) fail("fault_count after clear_faults");
    write(word_a, '0);
    u_model.inject_transition(word_a, bit_a, 1'b1);
    write(word_a, '1);
    expect_read(word_a, with_bit('1, bit_a, 1'b0), "rising transition fault, w0 w1");
    u_model.clear_faults();
    write(word_a, '1);
    u_model.inject_transition(word_a, bit_a, 1'b1);
    write(word_a, '0);
    expect_read(word_a, '0, "rising transition fault, w1 w0");
    u_model.clear_faults();
    write(word_a, '1);
    u_model.inject_transition(word_a, bit_a, 1'b0);
    write(word_a, '0);
    expect_read(word_a, with_bit('0, bit_a, 1'b1), "falling transition fault, w1 w0");
    write(word_a, pattern);
    expect_read(word_a, with_bit(pattern, bit_a, 1'b1), "falling transition fault, stays 1");

    // Address decoder: no access (reads the float value, writes nowhere).
    u_model.clear_faults();
    write(word_a, pattern);
    u_model.inject_af_no_access(word_a, '0);
    expect_read(word_a, '0, "no-access address reads the float value");
    write(word_a, ~pattern);
    checks++;
    if (u_model.peek(word_a) !== pattern) fail("write to a no-access address reached the cell");
    u_model.clear_faults();
    expect_read(word_a, pattern, "cell after the no-access fault is cleared");

    // Wrong word_a: the address reaches another word only.
    write(word_b, '0);
    write(word_a, '1);
    u_model.inject_af_wrong_cell(word_a, word_b);
    write(word_a, pattern);
    expect_read(word_b, pattern, "wrong-cell write lands in the other word");
    expect_read(word_a, pattern, "wrong-cell read comes from the other word");
    u_model.clear_faults();
    expect_read(word_a, '1, "own word untouched by the wrong-cell fault");

    // Multiple cells: writes reach both, reads return their AND (or OR).
    write(word_b, '0);
    u_model.inject_af_multiple(word_a, word_b, 1'b1);
    write(word_a, pattern);
    expect_read(word_b, pattern, "multiple-cell write reaches the extra word");
    write(word_b, ~pattern);
    expect_read(word_a, '0, "multiple-cell read is the wired AND");
    u_model.clear_faults();
    u_model.inject_af_multiple(word_a, word_b, 1'b0);
    expect_read(word_a, '1, "multiple-cell read is the wired OR");

    // Inversion coupling: an aggressor rise inverts the victim, a fall does not.
    u_model.clear_faults();
    write(word_a, '0);
    write(word_b, pattern);
    u_model.inject_cf_inversion(word_a, bit_a, 1'b1, word_b, bit_b);
    write(word_a, with_bit('0, bit_a, 1'b1));
    expect_read(word_b, with_bit(pattern, bit_b, ~pattern[bit_b]), "inversion coupling on rise");
    write(word_a, '0);
    expect_read(word_b, with_bit(pattern, bit_b, ~pattern[bit_b]), "no inversion on fall");
    write(word_a, '0);
    expect_read(word_b, with_bit(pattern, bit_b, ~pattern[bit_b]), "no inversion without change");

    // Idempotent coupling: an aggressor fall forces the victim to 1.
    u_model.clear_faults();
    write(word_a, '1);
    write(word_b, '0);
    u_model.inject_cf_idempotent(word_a, bit_a, 1'b0, word_b, bit_b, 1'b1);
    write(word_a, '1);
    expect_read(word_b, '0, "idempotent coupling without transition");
    write(word_a, '0);
    expect_read(word_b, with_bit('0, bit_b, 1'b1), "idempotent coupling on fall");

    // Intra-word inversion coupling acts after the word's own write.
    if (bit_b != bit_a) begin
      u_model.clear_faults();
      write(word_a, '0);
      u_model.inject_cf_inversion(word_a, bit_a, 1'b1, word_a, bit_b);
      write(word_a, '1);
      expect_read(word_a, with_bit('1, bit_b, 1'b0), "intra-word inversion coupling");
    end

    // State coupling: while the aggressor is 0 the victim reads 1, whatever is written.
    u_model.clear_faults();
    write(word_a, '1);
    write(word_b, '0);
    u_model.inject_cf_state(word_a, bit_a, 1'b0, word_b, bit_b, 1'b1);
    expect_read(word_b, '0, "state coupling inactive");
    write(word_a, '0);
    expect_read(word_b, with_bit('0, bit_b, 1'b1), "state coupling active");
    write(word_b, '0);
    expect_read(word_b, with_bit('0, bit_b, 1'b1), "state coupling holds against a write");
    write(word_a, '1);
    write(word_b, '0);
    expect_read(word_b, '0, "state coupling released");

    // Retention: the word_a keeps its value for hold cycles, then decays to 0.
    u_model.clear_faults();
    write(word_a, '1);
    u_model.inject_retention(word_a, bit_a, 1'b0, 40);
    write(word_a, '1);
    repeat (20) @(negedge bist_clk);
    expect_read(word_a, '1, "retention cell within its hold time");
    repeat (40) @(negedge bist_clk);
    expect_read(word_a, with_bit('1, bit_a, 1'b0), "retention cell after its hold time");
    write(word_a, '1);
    expect_read(word_a, '1, "retention cell rewritten");
    // A masked write that leaves the bit out does not refresh it.
    repeat (30) @(negedge bist_clk);
    bist_op(1'b1, 1'b0, word_a, '1, with_bit('1, bit_a, 1'b0), data);
    repeat (15) @(negedge bist_clk);
    expect_read(word_a, with_bit('1, bit_a, 1'b0),
                "retention cell not refreshed by a masked write");

    // Stuck write-mask bit: stuck at 0 the bit is never written, stuck at 1 always written.
    u_model.clear_faults();
    write(word_a, '0);
    u_model.inject_stuck_mask(bit_a, 1'b0);
    write(word_a, '1);
    expect_read(word_a, with_bit('1, bit_a, 1'b0), "mask bit stuck at 0");
    u_model.clear_faults();
    write(word_a, '0);
    u_model.inject_stuck_mask(bit_a, 1'b1);
    bist_op(1'b1, 1'b0, word_a, '1, '0, data);
    expect_read(word_a, with_bit('0, bit_a, 1'b1), "mask bit stuck at 1");

    // Content helpers.
    u_model.clear_faults();
    u_model.fill(pattern);
    expect_read(0, pattern, "fill, first word");
    expect_read(WORDS - 1, pattern, "fill, last word");
    u_model.poke(word_a, ~pattern);
    expect_read(word_a, ~pattern, "poke");
    checks++;
    if (u_model.peek(word_a) !== ~pattern) fail("peek after poke");
    u_model.randomize_content();
    begin
      int unsigned same = 0;
      for (int unsigned word = 0; word < WORDS; word++) if (u_model.peek(word) == pattern) same++;
      checks++;
      if (same == WORDS) fail("randomize_content left the fill pattern");
    end
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    dly       = 1'b1;
    bist_en   = 1'b0;
    addr      = '0;
    din       = '0;
    bm        = '0;
    bist_addr = '0;
    bist_din  = '0;
    bist_bm   = '0;
    func_idle();
    bist_idle();
    repeat (3) @(negedge bist_clk);
    case (test_name)
      "ports":  test_ports();
      "select": test_select();
      "rules":  test_rules();
      "faults": test_faults();
      default:  fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (2) @(negedge bist_clk);
    if (checks == 0) fail("no check ran");
    if (u_model.protocol_errors != 0 && test_name != "rules")
      fail($sformatf("%0d SRAM usage-rule errors", u_model.protocol_errors));
    $display("PASS %s.%s (%0d checks)", TB_NAME, test_name, checks);
    $finish;
  end

endmodule

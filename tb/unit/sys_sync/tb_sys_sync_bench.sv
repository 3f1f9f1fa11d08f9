`timescale 1ns / 1ps
// Unit bench of the system-clock crossings: vc_sys_sync (persistence, test mode, fields), a
// stand-alone vc_bus_sync run the other way (sys_clk to TCK), a vc_sync_2ff with reset value 1
// and the POR reset synchronizer, at random clock ratios and phases, with POR in operation.
module tb_sys_sync_bench
  import vc_pkg::*;
#(
    parameter string TB_NAME = "tb_sys_sync",
    parameter int unsigned NUM_FIELDS = NUM_FIELDS_DEFAULT,
    parameter logic [NUM_FIELDS*FIELD_W-1:0] FIELD_RESET = FIELD_RESET_DEFAULT
);

  localparam int unsigned FIELDS_W = NUM_FIELDS * FIELD_W;
  localparam int unsigned BACK_W = 5;
  localparam logic [BACK_W-1:0] BACK_RESET = 5'h15;
  localparam logic LEVEL_RESET = 1'b1;
  // A two-flop synchronizer: the output after edge k is the input seen at edge k - 1.
  localparam int unsigned SYNC_DEPTH = 2;
  // Settling time for a bus word: two whole handshakes, each at most two destination edges to
  // see the request, two to capture and acknowledge, two source edges to see the acknowledge and
  // one to start the next word; counted generously as below, one clock after the other.
  localparam int unsigned SETTLE_SYS_EDGES = 12;
  localparam int unsigned SETTLE_TCK_RISES = 10;
  // Reset synchronizer: release at the second rising edge after arst_n rises.
  localparam int unsigned RELEASE_EDGES = 2;
  // sys_fields after TRST*: the source-reset path is low at most three sys_clk edges after TRST*
  // falls, and the next edge loads the reset value (System-clock crossings).
  localparam int unsigned TRST_RESET_EDGES = 4;

  // ---------------------------------------------------------------------------------------------
  // Clocks: TCK edges on whole nanoseconds, sys_clk edges offset by a fraction below half a
  // nanosecond, asynchronous stimulus on half nanoseconds, so no two of them ever coincide
  // ---------------------------------------------------------------------------------------------
  logic            tck = 1'b0;
  logic            sys_clk = 1'b0;
  logic            por_n = 1'b1;
  logic            trst_n = 1'b1;
  logic            tck_rst_n;
  int unsigned     tck_half_ns = 20;
  int unsigned     sys_half_ns = 10;
  bit              tck_run = 1'b1;
  longint unsigned tck_rises = 0;
  longint unsigned sys_edges = 0;

  initial begin
    #(real'($urandom_range(1, 499)) / 1000.0 + real'($urandom_range(0, 20)));
    forever begin
      #(sys_half_ns);
      sys_clk = ~sys_clk;
    end
  end

  initial begin
    #(real'($urandom_range(1, 20)));
    forever begin
      if (!tck_run) wait (tck_run);
      #(tck_half_ns);
      tck = 1'b1;
      #(tck_half_ns);
      tck = 1'b0;
    end
  end

  always @(posedge tck) tck_rises++;

  // ---------------------------------------------------------------------------------------------
  // Units under test
  // ---------------------------------------------------------------------------------------------
  logic                sys_rst_n;
  logic                tck_side_rst_n;
  logic [FIELDS_W-1:0] fields;
  logic                sys_persist;
  logic                sys_test_mode;
  logic [FIELDS_W-1:0] sys_fields;
  logic [  BACK_W-1:0] back_src;
  logic [  BACK_W-1:0] back_dst;
  logic                level_in;
  logic                level_out;

  vc_pin_ctrl_if pins ();

  assign tck_rst_n = trst_n & por_n;

  vc_reset_sync u_sys_reset_sync (
      .clk   (sys_clk),
      .arst_n(por_n),
      .rst_n (sys_rst_n)
  );

  vc_reset_sync u_tck_reset_sync (
      .clk   (tck),
      .arst_n(por_n),
      .rst_n (tck_side_rst_n)
  );

  vc_sys_sync #(
      .NUM_FIELDS (NUM_FIELDS),
      .FIELD_RESET(FIELD_RESET)
  ) u_dut (
      .tck          (tck),
      .tck_rst_n    (tck_rst_n),
      .por_n        (por_n),
      .sys_clk      (sys_clk),
      .sys_rst_n    (sys_rst_n),
      .pins         (pins.monitor),
      .fields       (fields),
      .sys_persist  (sys_persist),
      .sys_test_mode(sys_test_mode),
      .sys_fields   (sys_fields)
  );

  vc_bus_sync #(
      .WIDTH      (BACK_W),
      .RESET_VALUE(BACK_RESET)
  ) u_back_sync (
      .src_clk        (sys_clk),
      .src_arst_n     (por_n),
      .src_data_arst_n(por_n),
      .src_data       (back_src),
      .dst_clk        (tck),
      .dst_rst_n      (tck_side_rst_n),
      .dst_data       (back_dst)
  );

  vc_sync_2ff #(
      .RESET_VALUE(LEVEL_RESET)
  ) u_level_sync (
      .clk  (sys_clk),
      .rst_n(sys_rst_n),
      .d    (level_in),
      .q    (level_out)
  );

  tb_bus_sync_model #(
      .NAME       ("sys_fields"),
      .WIDTH      (FIELDS_W),
      .RESET_VALUE(FIELD_RESET)
  ) u_fields_model (
      .src_clk        (tck),
      .src_arst_n     (por_n),
      .src_data_arst_n(tck_rst_n),
      .src_data       (fields),
      .dst_clk        (sys_clk),
      .dst_rst_n      (sys_rst_n),
      .dst_data       (sys_fields)
  );

  tb_bus_sync_model #(
      .NAME       ("back_sync"),
      .WIDTH      (BACK_W),
      .RESET_VALUE(BACK_RESET)
  ) u_back_model (
      .src_clk        (sys_clk),
      .src_arst_n     (por_n),
      .src_data_arst_n(por_n),
      .src_data       (back_src),
      .dst_clk        (tck),
      .dst_rst_n      (tck_side_rst_n),
      .dst_data       (back_dst)
  );

  // ---------------------------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------------------------
  string           test_name = "none";
  longint unsigned watchdog_limit = 0;
  longint unsigned watchdog_count = 0;
  bit              watchdog_armed = 1'b0;
  bit              checks_on = 1'b0;
  int unsigned     level_checks = 0;
  int unsigned     reset_checks = 0;
  int unsigned     settle_checks = 0;

  function automatic void fail(input string reason);
    $display("FAIL %s.%s: %s (at %0.3f ns)", TB_NAME, test_name, reason, $realtime);
    $fatal(1);
  endfunction

  always @(posedge sys_clk) begin
    sys_edges++;
    if (watchdog_armed) begin
      watchdog_count++;
      if (watchdog_count > watchdog_limit)
        fail($sformatf("watchdog: %0d sys_clk cycles exceeded", watchdog_limit));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Level synchronizers: exact two-edge delay, reset value while sys_rst_n is low at an edge
  // ---------------------------------------------------------------------------------------------
  // Inputs and reset as seen at the last SYNC_DEPTH + 1 edges (index 0 = the previous edge).
  logic [2:0] persist_seen[SYNC_DEPTH+1];
  logic [2:0] rst_seen    [SYNC_DEPTH+1];

  function automatic void check_level(input string name, input logic actual,
                                      input logic reset_value, input int unsigned lane);
    logic expected;
    // actual is the value after the previous edge (index 0).
    if (rst_seen[0][lane] === 1'b0) begin
      expected = reset_value;
      reset_checks++;
    end else if (rst_seen[1][lane] === 1'b0) begin
      // The first edge out of reset: the first stage may or may not have a reset of its own.
      if (actual !== reset_value && actual !== persist_seen[1][lane])
        fail($sformatf(
             "%s %b at the first edge after reset, expected %b or %b",
             name,
             actual,
             reset_value,
             persist_seen[1][lane]
             ));
      return;
    end else begin
      expected = persist_seen[1][lane];
    end
    if (actual !== expected)
      fail($sformatf("%s %b, expected %b (input two sys_clk edges earlier)", name, actual, expected
           ));
    level_checks++;
  endfunction

  bit level_ready = 1'b0;
  int unsigned level_edges = 0;
  always @(posedge sys_clk) begin
    if (checks_on && level_edges > SYNC_DEPTH) begin
      check_level("sys_persist", sys_persist, 1'b0, 0);
      check_level("sys_test_mode", sys_test_mode, 1'b0, 1);
      check_level("level_sync q", level_out, LEVEL_RESET, 2);
    end
    for (int index = SYNC_DEPTH; index > 0; index--) begin
      persist_seen[index] = persist_seen[index-1];
      rst_seen[index] = rst_seen[index-1];
    end
    persist_seen[0] = {level_in, pins.mode, pins.persist};
    rst_seen[0] = {3{sys_rst_n}};
    if (checks_on) level_edges++;
    else level_edges = 0;
  end

  // ---------------------------------------------------------------------------------------------
  // POR reset synchronizer: asserts with por_n, releases at the second sys_clk edge after it
  // ---------------------------------------------------------------------------------------------
  int unsigned release_edges = 0;
  realtime last_sys_rise_ns = -1.0;
  realtime last_por_fall_ns = -1.0;

  always @(posedge sys_clk) begin
    if (checks_on) begin
      if (por_n === 1'b0 && sys_rst_n !== 1'b0) fail("sys_rst_n high while POR is asserted");
      if (sys_rst_n !== ((release_edges >= RELEASE_EDGES) ? 1'b1 : 1'b0))
        fail($sformatf(
             "sys_rst_n %b after %0d sys_clk edges of POR released, expected %b",
             sys_rst_n,
             release_edges,
             release_edges >= RELEASE_EDGES
             ));
    end
    if (por_n === 1'b1) release_edges++;
    else release_edges = 0;
    last_sys_rise_ns = $realtime;
  end

  always @(negedge por_n) begin
    last_por_fall_ns = $realtime;
    release_edges = 0;
    #0.001;
    if (sys_rst_n !== 1'b0) fail("sys_rst_n did not assert with POR");
  end

  always @(sys_rst_n) begin
    if (checks_on && $realtime != last_sys_rise_ns && $realtime != last_por_fall_ns)
      fail("sys_rst_n moved away from a sys_clk edge or the POR fall");
  end

  // ---------------------------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------------------------
  function automatic logic [FIELDS_W-1:0] random_fields();
    logic [FIELDS_W-1:0] value;
    for (int unsigned index = 0; index < FIELDS_W; index += 32) value[index+:32] = $urandom;
    return value;
  endfunction

  function automatic void set_ratio(input int unsigned kind);
    tck_half_ns = $urandom_range(8, 30);
    case (kind)
      0: sys_half_ns = $urandom_range(3, tck_half_ns - 1);
      1: sys_half_ns = tck_half_ns;
      default: sys_half_ns = $urandom_range(tck_half_ns + 1, 4 * tck_half_ns);
    endcase
  endfunction

  // Changes in the TCK domain happen at falling edges, as the TAP's update stages do.
  task automatic at_tck_fall();
    @(negedge tck);
  endtask

  // sys_clk-domain source of the back synchronizer changes at sys_clk falling edges.
  bit back_random = 1'b0;
  always @(negedge sys_clk)
    if (back_random && $urandom_range(0, 3) == 0)
      back_src <= BACK_W'($urandom);

  task automatic settle_and_check();
    repeat (SETTLE_SYS_EDGES) @(posedge sys_clk);
    repeat (SETTLE_TCK_RISES) @(posedge tck);
    repeat (SETTLE_SYS_EDGES) @(posedge sys_clk);
    repeat (SETTLE_TCK_RISES) @(posedge tck);
    #0.5;
    u_fields_model.check_settled();
    if (!back_random) u_back_model.check_settled();
    if (sys_persist !== pins.persist || sys_test_mode !== pins.mode)
      fail($sformatf(
           "levels not settled: sys_persist %b/%b sys_test_mode %b/%b",
           sys_persist,
           pins.persist,
           sys_test_mode,
           pins.mode
           ));
    settle_checks++;
  endtask

  task automatic por_pulse(input realtime low_ns, input bit fields_follow);
    por_n = 1'b0;
    // The top resets the TCK-domain sources with POR as well; the bench also leaves them alone.
    if (fields_follow) begin
      fields = FIELD_RESET;
      pins.persist = 1'b0;
      pins.mode = 1'b0;
    end
    #(low_ns);
    por_n = 1'b1;
  endtask

  task automatic begin_test(input string name, input longint unsigned limit);
    test_name = name;
    u_fields_model.tag = {TB_NAME, ".", name};
    u_back_model.tag = {TB_NAME, ".", name};
    watchdog_limit = limit;
    watchdog_count = 0;
    watchdog_armed = 1'b1;
    fields = FIELD_RESET;
    pins.persist = 1'b0;
    pins.mode = 1'b0;
    pins.highz = 1'b0;
    pins.mode_in = 1'b0;
    pins.ctrl_reset_n = 1'b0;
    level_in = 1'b0;
    back_src = BACK_RESET;
    #3.5;
    por_pulse(real'($urandom_range(30, 90)) + 0.5, 1'b1);
    repeat (RELEASE_EDGES + 1) @(posedge sys_clk);
    checks_on = 1'b1;
  endtask

  task automatic end_test(input int unsigned min_arrivals);
    settle_and_check();
    $write("%s.%s: %0d sys_fields words, %0d back words, ", TB_NAME, test_name,
           u_fields_model.arrivals, u_back_model.arrivals);
    $display("%0d level checks, %0d reset checks, %0d settle checks", level_checks, reset_checks,
             settle_checks);
    if (u_fields_model.arrivals < min_arrivals)
      fail($sformatf(
           "only %0d sys_fields words arrived, the test needs %0d",
           u_fields_model.arrivals,
           min_arrivals
           ));
    watchdog_armed = 1'b0;
    $display("PASS %s.%s", TB_NAME, test_name);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------------
  // Persistence, test mode and the stand-alone synchronizer follow their levels exactly two
  // sys_clk edges late, at every ratio; pulses shorter than a sys_clk period may be missed.
  task automatic t_levels();
    begin_test("levels", 2_000_000);
    for (int unsigned round = 0; round < 30; round++) begin
      set_ratio(round % 3);
      repeat ($urandom_range(
          20, 60
      )) begin
        at_tck_fall();
        if ($urandom_range(0, 2) == 0) pins.persist = $urandom_range(0, 1);
        if ($urandom_range(0, 2) == 0) pins.mode = $urandom_range(0, 1);
        if ($urandom_range(0, 2) == 0) level_in = $urandom_range(0, 1);
        // Other pin-control nets never reach the system side.
        pins.highz = $urandom_range(0, 1);
        pins.mode_in = $urandom_range(0, 1);
        pins.ctrl_reset_n = $urandom_range(0, 1);
      end
      settle_and_check();
    end
    end_test(0);
  endtask

  // Field words: one field, several fields and all fields at once, bursts faster than a
  // handshake, words held for long, at every ratio; each burst's last word must arrive.
  task automatic t_fields();
    begin_test("fields", 4_000_000);
    back_random = 1'b1;
    for (int unsigned round = 0; round < 60; round++) begin
      set_ratio(round % 3);
      repeat ($urandom_range(
          1, 40
      )) begin
        at_tck_fall();
        case ($urandom_range(
            0, 3
        ))
          0: fields[$urandom_range(0, NUM_FIELDS-1)*FIELD_W+:FIELD_W] = FIELD_W'($urandom);
          1: fields = random_fields();
          2: fields = ~fields;
          default: repeat ($urandom_range(0, 30)) @(negedge tck);
        endcase
      end
      if (round % 2 == 0) begin
        back_random = 1'b0;
        settle_and_check();
        back_random = 1'b1;
      end
    end
    back_random = 1'b0;
    end_test(60);
  endtask

  // TRST*: the fields and the pin-control flops reset asynchronously with it. sys_fields shows
  // the reset value by the TRST_RESET_EDGES-th sys_clk edge after TRST* falls, with TCK stopped
  // or running, and keeps it while the fields do.
  int unsigned trst_reset_checks = 0;
  task automatic trst_pulse(input realtime low_ns);
    trst_n = 1'b0;
    fields = FIELD_RESET;
    pins.persist = 1'b0;
    pins.mode = 1'b0;
    fork
      begin
        #(low_ns);
        trst_n = 1'b1;
      end
      begin
        repeat (TRST_RESET_EDGES) @(posedge sys_clk);
        #0.5;
        if (sys_fields !== FIELD_RESET)
          fail($sformatf(
               "sys_fields %h at the %0d-th sys_clk edge after TRST*, not the reset value %h",
               sys_fields,
               TRST_RESET_EDGES,
               FIELD_RESET
               ));
        trst_reset_checks++;
      end
    join
  endtask

  // TCK stopped after a change: a word the source never sampled must not appear; the change
  // arrives once TCK runs again. TRST* between TCK edges, with TCK running or stopped.
  task automatic t_tck_stop();
    begin_test("tck_stop", 4_000_000);
    for (int unsigned round = 0; round < 30; round++) begin
      set_ratio(round % 3);
      at_tck_fall();
      fields = random_fields();
      case (round % 3)
        0: begin
          // TCK stops low after this cycle; the words written while it rests are never sampled.
          @(posedge tck);
          tck_run = 1'b0;
          @(negedge tck);
          #(real'($urandom_range(1, 5)) + 0.5);
          fields = random_fields();
          repeat ($urandom_range(1, SETTLE_SYS_EDGES)) @(posedge sys_clk);
          #0.5;
          fields = random_fields();
          repeat ($urandom_range(SETTLE_SYS_EDGES, 4 * SETTLE_SYS_EDGES)) @(posedge sys_clk);
          tck_run = 1'b1;
        end
        1: begin
          // TRST* between TCK edges, TCK running on.
          #(real'($urandom_range(1, tck_half_ns - 1)) + 0.5);
          trst_pulse(real'($urandom_range(1, 6 * tck_half_ns)) + 0.5);
        end
        default: begin
          // TRST* with TCK stopped: the reset value still reaches sys_fields and stays.
          @(posedge tck);
          tck_run = 1'b0;
          @(negedge tck);
          #(real'($urandom_range(0, 2 * tck_half_ns)) + 0.5);
          trst_pulse(real'($urandom_range(1, 6 * tck_half_ns)) + 0.5);
          repeat (SETTLE_SYS_EDGES) begin
            @(posedge sys_clk);
            #0.5;
            if (sys_fields !== FIELD_RESET) fail("sys_fields left the reset value, TCK stopped");
          end
          tck_run = 1'b1;
        end
      endcase
      settle_and_check();
    end
    if (trst_reset_checks == 0) fail("no TRST* was checked");
    end_test(20);
  endtask

  // POR at random points of a transfer, with and without the TCK-side sources reset with it.
  task automatic t_por();
    begin_test("por", 4_000_000);
    back_random = 1'b1;
    for (int unsigned round = 0; round < 40; round++) begin
      set_ratio(round % 3);
      repeat ($urandom_range(
          1, 6
      )) begin
        at_tck_fall();
        fields = random_fields();
        pins.persist = $urandom_range(0, 1);
        pins.mode = $urandom_range(0, 1);
      end
      #(real'($urandom_range(0, 4 * tck_half_ns)) + 0.5);
      por_pulse(real'($urandom_range(1, 6 * sys_half_ns)) + 0.5, $urandom_range(0, 1));
      // Each POR is followed by a settled transfer, so that words keep arriving between them
      // (a word now crosses in three more destination edges, checked before it is shown).
      begin
        back_random = 1'b0;
        settle_and_check();
        back_random = 1'b1;
      end
    end
    back_random = 1'b0;
    end_test(20);
  endtask

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "levels";
    case (test)
      "levels": t_levels();
      "fields": t_fields();
      "tck_stop": t_tck_stop();
      "por": t_por();
      default: begin
        test_name = test;
        fail($sformatf("unknown test %s", test));
      end
    endcase
    $finish;
  end

endmodule

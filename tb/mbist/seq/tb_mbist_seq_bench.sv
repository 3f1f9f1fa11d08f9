`timescale 1ns / 1ps
// Sequencer-side bench of vc_mbist through its flat ports: every built-in and random user
// algorithm on random backgrounds, the write-mask check, pauses, stop on first fail and core
// starts, each access and edge number checked against the reference model's stream and timing.
module tb_mbist_seq_bench
  import vc_mbist_ref_pkg::*;
#(
    parameter string       TB_NAME = "tb_mbist_seq",
    parameter int unsigned WORDS   = 64,
    parameter int unsigned WIDTH   = 32
);

  localparam int unsigned NBG = num_bg(WIDTH);
  localparam longint unsigned WATCHDOG = 4000000;
  localparam int unsigned RANDOM_RUNS = 12;

  vc_mbist_harness #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) h ();

  string test_name;

  function automatic march_elem_t random_element(input bit first);
    march_elem_t element;
    element.descending = ($urandom_range(0, 1) == 1);
    element.nops = $urandom_range(1, MAX_OPS);
    for (int index = 0; index < MAX_OPS; index++)
    element.ops[index] = march_op_e'($urandom_range(0, 3));
    if (first) element.ops[0] = ($urandom_range(0, 1) == 1) ? W1 : W0;
    return element;
  endfunction

  function automatic setup_t random_user(input int unsigned count);
    setup_t setup = default_setup(WIDTH);
    setup.algorithm  = ALG_USER;
    setup.user_count = count;
    for (int unsigned index = 0; index < count; index++)
    setup.user_elem[index] = encode_user(random_element(index == 0));
    // Unused element slots carry random bits: the block must ignore them.
    for (int unsigned index = count; index < MAX_ELEMS; index++)
    setup.user_elem[index] = 16'($urandom());
    return setup;
  endfunction

  function automatic logic [7:0] random_bgs();
    logic [7:0] enables;
    do enables = 8'($urandom()) & 8'((1 << NBG) - 1); while (enables == 0);
    return enables;
  endfunction

  function automatic setup_t random_setup();
    setup_t setup = default_setup(WIDTH);
    setup.algorithm = $urandom_range(0, 3);
    if (setup.algorithm == ALG_USER) setup = random_user($urandom_range(1, MAX_ELEMS));
    setup.bg_enable   = random_bgs();
    setup.wmask_check = ($urandom_range(0, 1) == 1);
    return setup;
  endfunction

  task automatic fresh_memory();
    h.clear_faults();
    h.u_dut.u_sram.u_model.randomize_content();
    h.copy_memory();
  endtask

  // Final content after a run: the functional port reads what the reference memory holds.
  task automatic check_final_content(input int unsigned samples);
    for (int unsigned sample = 0; sample < samples; sample ++) begin
      int unsigned address = (sample < 2) ? sample * (WORDS - 1) : $urandom_range(0, WORDS - 1);
      logic [WIDTH-1:0] data;
      logic [WIDTH-1:0] want = h.u_ref.u_mem.peek(address);
      h.core_read(address, data);
      h.check(data === want, $sformatf(
              "functional read of word %0d after the run: %h, expected %h", address, data, want));
    end
  endtask

  task automatic test_builtin();
    for (int unsigned algorithm = 0; algorithm < 3; algorithm++) begin
      setup_t setup = default_setup(WIDTH);
      setup.algorithm = algorithm;
      fresh_memory();
      h.run_tap(setup);
      h.check(h.last_result[1] === 1'b1, $sformatf(
              "algorithm %0d failed a fault-free memory", algorithm));
      check_final_content(6);
    end
  endtask

  task automatic test_random();
    for (int unsigned run = 0; run < RANDOM_RUNS; run++) begin
      setup_t setup = random_setup();
      fresh_memory();
      h.run_tap(setup);
    end
    check_final_content(4);
  endtask

  task automatic test_user_max();
    setup_t setup = random_user(MAX_ELEMS);
    for (int unsigned index = 0; index < MAX_ELEMS; index++) begin
      march_elem_t element = random_element(index == 0);
      element.nops = MAX_OPS;
      setup.user_elem[index] = encode_user(element);
    end
    setup.bg_enable = random_bgs();
    fresh_memory();
    h.run_tap(setup);
    // The built-in March C- written as a user algorithm runs exactly as the built-in one.
    setup = default_setup(WIDTH);
    setup.algorithm = ALG_USER;
    setup.user_count = 6;
    setup.user_elem[0] = encode_user(elem(1'b0, 1, W0));
    setup.user_elem[1] = encode_user(elem(1'b0, 2, R0, W1));
    setup.user_elem[2] = encode_user(elem(1'b0, 2, R1, W0));
    setup.user_elem[3] = encode_user(elem(1'b1, 2, R0, W1));
    setup.user_elem[4] = encode_user(elem(1'b1, 2, R1, W0));
    setup.user_elem[5] = encode_user(elem(1'b0, 1, R0));
    fresh_memory();
    h.run_tap(setup);
    h.check(h.last_result[1] === 1'b1, "user March C- failed a fault-free memory");
  endtask

  task automatic test_pause();
    setup_t setup = default_setup(WIDTH);
    setup.algorithm = ALG_MATS_PLUS;
    setup.bg_enable = 8'b1 | (8'b1 << (NBG - 1));
    setup.pause = $urandom_range(1, 2);
    fresh_memory();
    h.run_tap(setup);
    h.check(h.last_result[1] === 1'b1, "paused MATS+ failed a fault-free memory");
  endtask

  task automatic test_stop_on_fail();
    for (int unsigned run = 0; run < 3; run++) begin
      setup_t setup = random_setup();
      int unsigned address = $urandom_range(0, WORDS - 1);
      int unsigned bit_index = $urandom_range(0, WIDTH - 1);
      logic value = ($urandom_range(0, 1) == 1);
      setup.stop_on_fail = 1'b1;
      if (setup.algorithm == ALG_USER) setup = default_setup(WIDTH);
      setup.stop_on_fail = 1'b1;
      fresh_memory();
      h.u_dut.u_sram.u_model.inject_stuck_at(address, bit_index, value);
      h.u_ref.u_mem.inject_stuck_at(address, bit_index, value);
      h.run_tap(setup);
      h.check(h.ref_diag.fail_count > 0, "stuck-at fault not found by the reference");
      h.check(h.last_result[1] === 1'b0, "PASS with a stuck-at fault and stop on fail");
    end
  endtask

  // Core starts use the default setup whatever MBIST_SETUP holds; the functional port works
  // before and after, and the core's traffic never meets A_BIST_EN.
  task automatic test_core();
    setup_t setup = random_setup();
    h.write_setup(setup);
    // Core traffic right up to the hand-over; stopped once the BIST owns the SRAM, so that the
    // final content is the BIST's.
    h.core_traffic = 1'b1;
    repeat (200) @(posedge h.sys_clk);
    fresh_memory();
    fork
      begin
        wait (h.bist_active === 1'b1);
        h.core_traffic = 1'b0;
      end
    join_none
    h.run_core();
    check_final_content(6);
    // Traffic throughout a second core run and a TAP run: hand-over and release both ways, no
    // SRAM usage rule broken; SOURCE and TAG follow.
    h.core_traffic = 1'b1;
    fresh_memory();
    h.run_core();
    fresh_memory();
    h.run_tap(default_setup(WIDTH));
    h.core_traffic = 1'b0;
    repeat (4) @(posedge h.sys_clk);
    fresh_memory();
    h.run_core();
    check_final_content(3);
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    h.begin_test(TB_NAME, test_name, WATCHDOG);
    case (test_name)
      "builtin":      test_builtin();
      "random":       test_random();
      "user_max":     test_user_max();
      "pause":        test_pause();
      "stop_on_fail": test_stop_on_fail();
      "core":         test_core();
      default:        h.fail($sformatf("unknown test %s", test_name));
    endcase
    h.end_test();
    $finish;
  end

endmodule

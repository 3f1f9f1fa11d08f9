`timescale 1ns / 1ps
// Fault coverage bench of vc_mbist: each fault class of the SRAM model on random cells, injected
// alike into the block's SRAM and the reference execution's. Every run's result and diagnosis
// must equal the reference model's; runs with every background enabled must also meet the
// specification's fault-detection table and name the injected address and bit.
module tb_mbist_faults_bench
  import vc_mbist_ref_pkg::*;
#(
    parameter string       TB_NAME = "tb_mbist_faults",
    parameter int unsigned WORDS   = 64,
    parameter int unsigned WIDTH   = 32
);

  localparam int unsigned NBG = num_bg(WIDTH);
  localparam longint unsigned WATCHDOG = 20000000;
  // Retention: the hold time is this far above the longest write-to-read gap of the cell.
  localparam int unsigned HOLD_MARGIN = 20;
  localparam int unsigned RANDOM_BG_RUNS = 8;

  typedef enum int {
    F_NONE,
    F_SA0,
    F_SA1,
    F_TF_UP,
    F_TF_DOWN,
    F_AF_NONE,
    F_AF_WRONG,
    F_AF_MULTI_AND,
    F_AF_MULTI_OR,
    F_CFIN_INTER,
    F_CFID_INTER,
    F_CFST_INTER,
    F_CFIN_INTRA,
    F_CFID_INTRA,
    F_CFST_INTRA,
    F_DRF_NO_PAUSE,
    F_DRF_PAUSE,
    F_MASK0,
    F_MASK1_CHECK,
    F_MASK1_NO_CHECK,
    F_COUNT
  } fault_class_e;

  // What the table promises for a class with every background enabled.
  typedef enum int {
    EXPECT_DETECT,
    EXPECT_PASS,
    EXPECT_ANY
  } expect_e;

  vc_mbist_harness #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) h ();

  string       test_name;
  int unsigned runs = 0;
  int unsigned detected_runs = 0;

  // ---------------------------------------------------------------------------------------------
  // The specification's fault-detection table
  // ---------------------------------------------------------------------------------------------
  function automatic expect_e table_entry(input int unsigned algorithm, input fault_class_e fault,
                                          input int unsigned bit_index);
    bit mats = (algorithm == ALG_MATS_PLUS);
    case (fault)
      F_NONE: return EXPECT_PASS;
      F_SA0, F_SA1, F_TF_UP: return EXPECT_DETECT;
      // (R1): MATS+ tests bit 0 for 0 to 1 only; it may still find the fault by accident
      // (initial content, a following background), so bit 0 is not counted on either way.
      F_TF_DOWN: return (mats && bit_index == 0) ? EXPECT_ANY : EXPECT_DETECT;
      F_AF_NONE, F_AF_WRONG, F_AF_MULTI_AND, F_AF_MULTI_OR: return EXPECT_DETECT;
      // (R2) and the intra-word row: nothing guaranteed for MATS+.
      F_CFIN_INTER, F_CFID_INTER, F_CFST_INTER, F_CFIN_INTRA, F_CFID_INTRA, F_CFST_INTRA:
      return mats ? EXPECT_ANY : EXPECT_DETECT;
      // (R4): with a pause longer than the hold time found; without, a hold time above every
      // write-to-read gap is not.
      F_DRF_NO_PAUSE: return EXPECT_PASS;
      F_DRF_PAUSE: return EXPECT_DETECT;
      // (R5)
      F_MASK0, F_MASK1_CHECK: return EXPECT_DETECT;
      F_MASK1_NO_CHECK: return EXPECT_PASS;
      default: return EXPECT_ANY;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Injection
  // ---------------------------------------------------------------------------------------------
  int unsigned fault_addr;
  int unsigned fault_bit;
  int unsigned other_addr;
  int unsigned other_bit;

  function automatic int unsigned random_other(input int unsigned address);
    int unsigned result;
    do result = $urandom_range(0, WORDS - 1); while (result == address);
    return result;
  endfunction

  function automatic int unsigned random_other_bit(input int unsigned bit_index);
    int unsigned result;
    do result = $urandom_range(0, WIDTH - 1); while (result == bit_index);
    return result;
  endfunction

  // Longest gap, in edges, between a write of (address, bit) and a later read of it.
  function automatic longint unsigned longest_gap(input setup_t setup, input int unsigned address,
                                                  input int unsigned bit_index);
    access_t stream[$];
    longint unsigned last_write = 0;
    longint unsigned longest = 0;
    bit written = 1'b0;
    access_stream(setup, WORDS, WIDTH, stream);
    foreach (stream[index]) begin
      if (stream[index].addr != address) continue;
      if (stream[index].write && stream[index].mask[bit_index]) begin
        last_write = stream[index].cycle;
        written = 1'b1;
      end else if (!stream[index].write && written &&
                   stream[index].cycle - last_write > longest) begin
        longest = stream[index].cycle - last_write;
      end
    end
    return longest;
  endfunction

  // The same fault on both memories; fault_addr/fault_bit name the cell the diagnosis must show.
  task automatic inject(input fault_class_e fault, inout setup_t setup);
    logic rising = ($urandom_range(0, 1) == 1);
    logic value = ($urandom_range(0, 1) == 1);
    fault_addr = $urandom_range(0, WORDS - 1);
    fault_bit  = $urandom_range(0, WIDTH - 1);
    other_addr = random_other(fault_addr);
    other_bit  = random_other_bit(fault_bit);
    case (fault)
      F_NONE:  ;
      F_SA0, F_SA1: begin
        h.u_dut.u_sram.u_model.inject_stuck_at(fault_addr, fault_bit, fault == F_SA1);
        h.u_ref.u_mem.inject_stuck_at(fault_addr, fault_bit, fault == F_SA1);
      end
      F_TF_UP, F_TF_DOWN: begin
        h.u_dut.u_sram.u_model.inject_transition(fault_addr, fault_bit, fault == F_TF_UP);
        h.u_ref.u_mem.inject_transition(fault_addr, fault_bit, fault == F_TF_UP);
      end
      F_AF_NONE: begin
        logic [WIDTH-1:0] float_value = WIDTH'({$urandom(), $urandom()});
        h.u_dut.u_sram.u_model.inject_af_no_access(fault_addr, float_value);
        h.u_ref.u_mem.inject_af_no_access(fault_addr, float_value);
      end
      F_AF_WRONG: begin
        h.u_dut.u_sram.u_model.inject_af_wrong_cell(fault_addr, other_addr);
        h.u_ref.u_mem.inject_af_wrong_cell(fault_addr, other_addr);
      end
      F_AF_MULTI_AND, F_AF_MULTI_OR: begin
        h.u_dut.u_sram.u_model.inject_af_multiple(fault_addr, other_addr, fault == F_AF_MULTI_AND);
        h.u_ref.u_mem.inject_af_multiple(fault_addr, other_addr, fault == F_AF_MULTI_AND);
      end
      F_CFIN_INTER, F_CFIN_INTRA: begin
        // Aggressor (other_addr/other_bit) inverts the victim (fault_addr/fault_bit).
        if (fault == F_CFIN_INTRA) other_addr = fault_addr;
        h.u_dut.u_sram.u_model.inject_cf_inversion(other_addr, other_bit, rising, fault_addr,
                                                   fault_bit);
        h.u_ref.u_mem.inject_cf_inversion(other_addr, other_bit, rising, fault_addr, fault_bit);
      end
      F_CFID_INTER, F_CFID_INTRA: begin
        if (fault == F_CFID_INTRA) other_addr = fault_addr;
        h.u_dut.u_sram.u_model.inject_cf_idempotent(other_addr, other_bit, rising, fault_addr,
                                                    fault_bit, value);
        h.u_ref.u_mem.inject_cf_idempotent(other_addr, other_bit, rising, fault_addr, fault_bit,
                                           value);
      end
      F_CFST_INTER, F_CFST_INTRA: begin
        if (fault == F_CFST_INTRA) other_addr = fault_addr;
        h.u_dut.u_sram.u_model.inject_cf_state(other_addr, other_bit, rising, fault_addr, fault_bit,
                                               value);
        h.u_ref.u_mem.inject_cf_state(other_addr, other_bit, rising, fault_addr, fault_bit, value);
      end
      F_DRF_NO_PAUSE, F_DRF_PAUSE: begin
        setup_t plain = setup;
        longint unsigned hold;
        plain.pause = 0;
        hold = longest_gap(plain, fault_addr, fault_bit) + HOLD_MARGIN;
        if (fault == F_DRF_PAUSE) begin
          setup.pause = int'((hold + HOLD_MARGIN) / PAUSE_UNIT) + 1;
          h.check(longint'(setup.pause) * PAUSE_UNIT > hold + HOLD_MARGIN, "pause choice");
        end else begin
          setup.pause = 0;
        end
        h.u_dut.u_sram.u_model.inject_retention(fault_addr, fault_bit, value, hold);
        h.u_ref.u_mem.inject_retention(fault_addr, fault_bit, value, hold);
      end
      F_MASK0, F_MASK1_CHECK, F_MASK1_NO_CHECK: begin
        setup.wmask_check = (fault == F_MASK1_CHECK) ? 1'b1 :
            (fault == F_MASK1_NO_CHECK) ? 1'b0 : ($urandom_range(0, 1) == 1);
        h.u_dut.u_sram.u_model.inject_stuck_mask(fault_bit, fault != F_MASK0);
        h.u_ref.u_mem.inject_stuck_mask(fault_bit, fault != F_MASK0);
      end
      default: h.fail("unknown fault class");
    endcase
  endtask

  // ---------------------------------------------------------------------------------------------
  // One run
  // ---------------------------------------------------------------------------------------------
  task automatic fault_run(input setup_t base, input fault_class_e fault, input bit all_bgs);
    setup_t setup = base;
    expect_e want;
    bit found;
    string what;
    h.clear_faults();
    h.u_dut.u_sram.u_model.randomize_content();
    h.copy_memory();
    inject(fault, setup);
    what = $sformatf(
        "%s algorithm %0d bgs %b %s word %0d bit %0d (other %0d/%0d)",
        TB_NAME,
        setup.algorithm,
        setup.bg_enable,
        fault.name(),
        fault_addr,
        fault_bit,
        other_addr,
        other_bit
    );
    // Exact result, diagnosis, access stream and timing against the reference.
    h.run_tap(setup);
    runs++;
    found = (h.last_result[23:8] != 0);
    if (found) detected_runs++;
    $display("RUN %s: %s fails=%0d", what, found ? "detected" : "not detected",
             h.last_result[23:8]);
    if (!all_bgs) return;
    want = table_entry(setup.algorithm == ALG_USER ? ALG_MARCH_C_MINUS : setup.algorithm, fault,
                       fault_bit);
    if (want == EXPECT_DETECT) h.check(found, {"not detected, the table says it is: ", what});
    if (want == EXPECT_PASS)
      h.check(!found && h.last_result[1] === 1'b1, {"detected, the table says it is not: ", what});
    if (!found) return;
    // The diagnosis names the injected cell: its address (either address of a decoder fault) and
    // its bit (the fail map holds exactly that bit).
    case (fault)
      F_AF_NONE: h.check(h.last_result[39:24] == 16'(fault_addr), {"first fail address: ", what});
      F_AF_WRONG, F_AF_MULTI_AND, F_AF_MULTI_OR:
      h.check(h.last_result[39:24] == 16'(fault_addr) || h.last_result[39:24] == 16'(other_addr), {
              "first fail address: ", what});
      F_MASK0, F_MASK1_CHECK, F_MASK1_NO_CHECK:
      h.check(h.capture_fail_map(h.last_setup_capture) == (word_t'(1) << fault_bit), {
              "fail map: ", what});
      default: begin
        h.check(h.last_result[39:24] == 16'(fault_addr), $sformatf(
                "first fail address %0d: %s", h.last_result[39:24], what));
        h.check(h.capture_fail_map(h.last_setup_capture) == (word_t'(1) << fault_bit), $sformatf(
                "fail map %h: %s", h.capture_fail_map(h.last_setup_capture), what));
      end
    endcase
  endtask

  function automatic setup_t algorithm_setup(input string name);
    setup_t setup = default_setup(WIDTH);
    case (name)
      "mats":     setup.algorithm = ALG_MATS_PLUS;
      "march_c":  setup.algorithm = ALG_MARCH_C_MINUS;
      "march_ss": setup.algorithm = ALG_MARCH_SS;
      default: begin
        // March C- written as a user algorithm: the table's March C- column applies.
        setup.algorithm = ALG_USER;
        setup.user_count = 6;
        setup.user_elem[0] = encode_user(elem(1'b0, 1, W0));
        setup.user_elem[1] = encode_user(elem(1'b0, 2, R0, W1));
        setup.user_elem[2] = encode_user(elem(1'b0, 2, R1, W0));
        setup.user_elem[3] = encode_user(elem(1'b1, 2, R0, W1));
        setup.user_elem[4] = encode_user(elem(1'b1, 2, R1, W0));
        setup.user_elem[5] = encode_user(elem(1'b0, 1, R0));
      end
    endcase
    return setup;
  endfunction

  // Every class once with every background, then random classes on random background sets.
  task automatic test_algorithm(input string name);
    setup_t setup = algorithm_setup(name);
    for (int fault = 0; fault < F_COUNT; fault++) fault_run(setup, fault_class_e'(fault), 1'b1);
    for (int unsigned run = 0; run < RANDOM_BG_RUNS; run++) begin
      setup_t subset = setup;
      do subset.bg_enable = 8'($urandom()) & 8'((1 << NBG) - 1); while (subset.bg_enable == 0);
      fault_run(subset, fault_class_e'($urandom_range(1, F_COUNT - 1)), 1'b0);
    end
    h.check(detected_runs > 0 && detected_runs < runs, "detections are all or nothing");
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    h.begin_test(TB_NAME, test_name, WATCHDOG);
    case (test_name)
      "mats", "march_c", "march_ss", "user_c": test_algorithm(test_name);
      default: h.fail($sformatf("unknown test %s", test_name));
    endcase
    h.end_test();
    $finish;
  end

endmodule

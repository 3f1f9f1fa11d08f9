`timescale 1ns / 1ps
// Top-level tests for behaviour that the mutant runs found unchecked, through the flat ports and
// JTAG scans only; expected values come from the specification's engine and synchronizer text.
module tb_mutant_kill;
  import vc_pkg::*;

  localparam string TB = "tb_mutant_kill";
  localparam longint unsigned WATCHDOG_SYS = 400_000;
  localparam int unsigned STATUS_LEN = STATUS_W;
  localparam logic [IR_LEN_DEFAULT-1:0] OP_INIT_SETUP = IR_LEN_DEFAULT'(OP_INIT_SETUP_DEFAULT);
  localparam logic [IR_LEN_DEFAULT-1:0] OP_SAMPLE_PRELOAD =
      IR_LEN_DEFAULT'(OP_SAMPLE_PRELOAD_DEFAULT);
  localparam logic [IR_LEN_DEFAULT-1:0] OP_INIT_RUN = IR_LEN_DEFAULT'(OP_INIT_RUN_DEFAULT);
  localparam int unsigned BRANCH_PIN = 20;
  localparam logic [PC_W-1:0] TAKEN_PC = PC_W'(5);
  localparam logic [7:0] TAKEN_CODE = 8'h05;
  localparam logic [7:0] NOT_TAKEN_CODE = 8'h01;
  localparam int unsigned MIN_WAIT = 2;
  localparam int unsigned MAX_WAIT = 5;
  localparam int unsigned DRAIN_TICKS = 6;
  localparam int unsigned SETTLE_TICKS = 4;
  localparam int unsigned SCAN_W = 256;
  localparam int unsigned NUM_GROUPS = (NUM_PINS_DEFAULT + PINS_PER_CTRL_DEFAULT - 1)
      / PINS_PER_CTRL_DEFAULT;
  localparam int unsigned BSR_LEN = 2 * NUM_PINS_DEFAULT + NUM_GROUPS;
  localparam int unsigned INIT_DATA_LEN = ID_FIELDS_LSB + FIELD_W * NUM_FIELDS_DEFAULT + STATUS_W;

  vc_top_harness h ();

  string test_name;

  task automatic write_word(input int unsigned addr, input logic [CMD_W-1:0] word);
    logic [INIT_DATA_LEN-1:0] captured;
    h.init_data_scan(1'b0, 1'b1, PROG_ADDR_W'(addr), word, '0, '0, captured);
  endtask

  task automatic read_status(output eng_status_t status);
    logic [SCAN_W-1:0] captured;
    h.bfm.shift_dr('0, STATUS_LEN, captured);
    status = eng_status_t'(captured[STATUS_LEN-1:0]);
  endtask

  // SAMPLE/PRELOAD of the system values, so that the pins do not move when INIT_RUN puts them
  // under boundary-register control (input cells, then output cells, then ControlR cells).
  task automatic preload_system();
    logic [SCAN_W-1:0] value;
    logic [SCAN_W-1:0] captured;
    value = '0;
    value[NUM_PINS_DEFAULT+:NUM_PINS_DEFAULT] = h.sys_out;
    value[2*NUM_PINS_DEFAULT+:NUM_GROUPS] = h.sys_oe;
    h.load_ir(OP_SAMPLE_PRELOAD);
    h.bfm.shift_dr(value, BSR_LEN, captured);
  endtask

  // BRANCH samples the pad through a two-flop TCK synchronizer: at the edge that executes the
  // BRANCH it sees the pad as it was at the rising edge two edges earlier. Edges 1 .. 1 + n of
  // the run belong to WAIT n and the BRANCH runs at edge 2 + n. A pad raised after edge n - 1
  // is two edges old at the BRANCH and is taken; raised after edge n it is one edge old, still
  // inside the synchronizer, and the BRANCH falls through.
  task automatic branch_case(input int unsigned wait_count, input bit two_edges_old);
    eng_status_t status;
    logic [7:0] expected_code;
    h.pad_override_en[BRANCH_PIN] = 1'b1;
    h.pad_override[BRANCH_PIN] = 1'b0;
    h.load_ir(OP_INIT_SETUP);
    write_word(0, cmd_wait(WAIT_W'(wait_count)));
    write_word(1, cmd_branch(PIN_IDX_W'(BRANCH_PIN), 1'b1, 6'(TAKEN_PC)));
    write_word(2, cmd_halt(NOT_TAKEN_CODE));
    write_word(int'(TAKEN_PC), cmd_halt(TAKEN_CODE));
    preload_system();
    h.bfm.run_idle(SETTLE_TICKS);
    h.load_ir(OP_INIT_RUN);
    repeat (two_edges_old ? wait_count - 1 : wait_count) h.bfm.tick(1'b0, 1'b0);
    h.pad_override[BRANCH_PIN] = 1'b1;
    repeat (DRAIN_TICKS) h.bfm.tick(1'b0, 1'b0);
    read_status(status);
    expected_code = two_edges_old ? TAKEN_CODE : NOT_TAKEN_CODE;
    h.check(status.state == ENG_DONE && status.error == ERR_NONE, $sformatf(
            "WAIT %0d: state %0d error %0d, expected DONE without error",
            wait_count,
            status.state,
            status.error
            ));
    h.check(status.halt_code == expected_code, $sformatf(
            "WAIT %0d, pad %0s edge(s) old at the BRANCH: halt code %02h, expected %02h",
            wait_count,
            two_edges_old ? "two" : "one",
            status.halt_code,
            expected_code
            ));
  endtask

  task automatic t_branch_sync_depth();
    for (int unsigned wait_count = MIN_WAIT; wait_count <= MAX_WAIT; wait_count++) begin
      branch_case(wait_count, 1'b1);
      branch_case(wait_count, 1'b0);
    end
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    h.begin_test(TB, test_name, WATCHDOG_SYS);
    case (test_name)
      "branch_sync_depth": t_branch_sync_depth();
      default: h.fail($sformatf("unknown test %s", test_name));
    endcase
    h.end_test();
    $finish;
  end

endmodule

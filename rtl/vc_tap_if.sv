// TAP-state interface: the controller state, its decoded strobes and the
// current and next instruction, shared by every register in the TCK domain.
interface vc_tap_if;
  import vc_pkg::*;

  tap_state_e     state;  // from the TAP state flops
  logic           tdi;  // TDI, for the shift stages
  logic           test_logic_reset;  // state == Test-Logic-Reset
  logic           run_test_idle;  // state == Run-Test/Idle
  logic           capture_dr;
  logic           shift_dr;
  logic           update_dr;
  logic           capture_ir;
  logic           shift_ir;
  logic           update_ir;
  decoded_instr_t cur;  // current instruction, IR update stage
  decoded_instr_t next;  // decode of the IR shift stage; meaningful
                         // in Update-IR, where it becomes cur

  modport tap(
      output state,
      output tdi,
      output test_logic_reset,
      output run_test_idle,
      output capture_dr,
      output shift_dr,
      output update_dr,
      output capture_ir,
      output shift_ir,
      output update_ir,
      output cur,
      output next
  );

  modport client(
      input state,
      input tdi,
      input test_logic_reset,
      input run_test_idle,
      input capture_dr,
      input shift_dr,
      input update_dr,
      input capture_ir,
      input shift_ir,
      input update_ir,
      input cur,
      input next
  );
endinterface

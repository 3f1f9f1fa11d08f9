`verilator_config
// Lint waivers for vc_mbist. Each waiver names one rule and one file and says why the warning
// is not a design fault.

// The SRAM macro's declaration is a blackbox for lint and elaboration: pins only, so its inputs
// have no reader and its data output no driver inside it.
lint_off -rule UNUSEDSIGNAL -file "*/RM_IHPSG13_1P_1024x32_c2_bm_bist.sv"
lint_off -rule UNDRIVEN -file "*/RM_IHPSG13_1P_1024x32_c2_bm_bist.sv"

// The run interface carries the whole setup snapshot; STOP_ON_FAIL is acted on by the run
// controller from its own copy, so the sequencer leaves that bit unread.
lint_off -rule UNUSEDSIGNAL -file "*/vc_mbist_run_if.sv" -match "*cfg*"

// sys_rst_n comes from a reset synchronizer (asynchronous assertion, synchronous release), the
// usual reset for both kinds of flop: the status synchronizer's source side takes it
// asynchronously, the rest of the sys_clk domain synchronously.
lint_off -rule SYNCASYNCNET -file "*/vc_reset_sync.sv"

// The setup legality check takes the whole setup word; PAUSE, STOP_ON_FAIL and WMASK_CHECK are
// legal at every value, so it leaves those bits unread.
lint_off -rule UNUSEDSIGNAL -file "*/vc_mbist_pkg.sv" -match "*'setup'*"

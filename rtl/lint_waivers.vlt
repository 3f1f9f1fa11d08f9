`verilator_config
// Lint waivers for the block. Each waiver names one rule and one
// file and says why the warning is not a design fault.

// The TAP-state interface is one bus shared by every TCK-domain unit and by
// the bound checkers: the raw state and some fields of the decoded
// instructions have no RTL reader, by design.
lint_off -rule UNUSEDSIGNAL -file "*/vc_tap_if.sv" -match "*state*"
lint_off -rule UNUSEDSIGNAL -file "*/vc_tap_if.sv" -match "*cur*"
lint_off -rule UNUSEDSIGNAL -file "*/vc_tap_if.sv" -match "*next*"

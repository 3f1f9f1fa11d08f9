# vestige-clamp

A synthesizable SystemVerilog IEEE 1149.1 test access block for the control ASIC
of powered studio monitors and stage amplifiers. Its pins drive amplifier mute,
regulator enables and converter resets, so a boundary-scan run must not release
them at every Test-Logic-Reset or PRELOAD. On top of the standard TAP
(BYPASS, IDCODE, SAMPLE/PRELOAD, EXTEST, CLAMP, HIGHZ) the block has:

- test-mode persistence: CLAMP_HOLD keeps the pins under boundary-scan control
  across Test-Logic-Reset and non-test instructions, CLAMP_RELEASE ends it;
- a boundary register of BC_1 input and output cells and ControlR cells whose
  update flop is preset by a Reset* gated with the persistence bit;
- an INIT_DATA register (INIT_SETUP) with eight named 8-bit chip fields, a
  program window and a read-only engine status segment;
- an INIT_RUN engine running up to 64 sixteen-bit commands, one per TCK in
  Run-Test/Idle (set field, wait, drive pin group, branch on a pin, pulse
  IC_RESET, halt) to park the chip safe;
- an IC_RESET pulse generator in the system clock (RST_CYCLES wide);
- an extension port through which companion blocks add their own instructions.

The behaviour is specified in `doc/specification.rst`.

## Layout

| path | contents |
|---|---|
| `rtl/` | the design, one module per file; `rtl/files.f` is the file list every tool reads |
| `rtl/lint_waivers.vlt` | Verilator lint waivers, each with its reason |
| `doc/` | the specification (reStructuredText) |
| `tb/common/` | JTAG bus-functional model, board model, reference models, top harness |
| `tb/checkers/` | bound checker modules holding the SVA |
| `tb/unit/`, `tb/top/` | unit and top-level testbenches; each folder has `files.f` and `tests.list` |
| `tb/openocd/` | OpenOCD remote_bitbang peer into the Verilator model |
| `tests/cases/` | test inputs written for this project (programs, scan sequences) |
| `flow/` | timing constraints and OpenROAD-flow-scripts settings for IHP SG13G2 |
| `scripts/` | the few build scripts (test runner, elaboration check) |

## Build and test

Tools: Verilator 5.052 or later, slang, Verible, Yosys with read_slang,
OpenOCD, g++ and GNU make. `.ci/run` checks for them and installs what a package
provides.

The test command is:

    make lint test elab

- `make lint`: Verilator `-Wall` and slang on the whole design, Verible's
  format check and lint.
- `make test`: every unit and top-level testbench listed in a `tests.list`,
  random initial state, assertions on, fixed seeds; ends with `N passed, N failed`
  and the measured targets.
- `make elab`: Yosys reads the whole design and rejects any latch,
  combinational loop, undriven or multiply driven net.

## Status

To be filled in from the landed results.

## Known issues

To be filled in from the landed results.

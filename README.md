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
| `tb/checkers/` | bound checker modules holding the SVA, and the simulation twins of the proofs |
| `tb/unit/`, `tb/top/` | unit and top-level testbenches; each folder has `files.f` and `tests.list` |
| `tb/openocd/` | OpenOCD remote_bitbang peer into the Verilator model (loopback only) |
| `tb/gate/` | gate-level test of the synthesized and routed netlists (Icarus), also run on the RTL |
| `tests/cases/` | test inputs written for this project (the 64-word park program) |
| `formal/` | SymbiYosys proofs of the key control properties, one per unit |
| `mutants/` | the table of deliberate test bugs and its runner |
| `flow/` | timing constraints, OpenROAD-flow-scripts settings for IHP SG13G2, layout check |
| `scripts/` | the few build scripts (test runner, elaboration check, coverage report) |

## Build and test

Tools: Verilator 5.052 or later, slang, Verible, Yosys 0.69 with read_slang,
SymbiYosys with yices, OpenOCD, Icarus Verilog, python3, g++ and GNU make.
`.ci/run` checks for them, installs what a Debian package provides and fails
naming the ones it cannot install.

The test command is:

    make lint test elab

- `make lint`: Verilator `-Wall` and slang on the whole design, Verible's
  format check on every SystemVerilog file and Verible's lint on `rtl/`.
- `make test`: every unit and top-level testbench listed in a `tests.list`,
  random initial state of every flop, assertions on, fixed seeds; ends with
  `N passed, N failed` and the measured targets (`TARGET ...` lines). A line
  marked `known-fail` in a `tests.list` is run and reported but not counted.
- `make elab`: Yosys reads the whole design at the defaults and at a narrow
  parameter set and rejects any latch, combinational loop, undriven or
  multiply driven net.

`.ci/run` runs these three, then:

- `make coverage-report`: merges the coverage counters of the `make test` runs
  (every bench is built with line, branch and SVA-cover coverage) and fails
  below 90% line or branch coverage of `rtl/`; exclusions are in
  `scripts/coverage_waivers`, each with its reason. `make coverage` runs the
  tests and the report in one step.
- `make formal`: one SymbiYosys k-induction proof per unit (formal/).
- `make mutants`: the 30 rows of `mutants/mutants.tsv`, each applied to a copy
  of `rtl/` and run against the test that must catch it.

`make test-long` adds the longer random runs of `tests_long.list` files.
`make pnr` (outside CI; needs `FLOW_HOME` and `PDK_ROOT`) runs the stock
OpenROAD flow on IHP SG13G2 with `flow/config.mk`, checks the routed layout
(`flow/check_pnr.tcl`) and runs the gate-level test on the synthesized and the
routed netlists.

## Status

Every unit of the specification is built, wired into the top and tested
through the flat ports: the TAP controller with IR and decoder, the test
persistence controller, the boundary register (BC_1 input and output cells,
ControlR cells), the INIT_DATA register with its program store, the INIT_RUN
engine, the IC_RESET pulse generator and the system-clock crossings.

What was run, and what it showed (figures from the targets that printed them):

| check | result | measured by |
|---|---|---|
| unit and top-level tests | 225 runs of 20 benches pass, 0 fail, none marked known-fail | `make test` |
| pins change only at Update-IR / Update-DR (and after a DRIVE) | 0 violations over the 92 top-level runs | `make test` (`TARGET pin_change_violations`, bound checkers) |
| IC_RESET latency, limit 3 sys_clk edges | 3 edges worst, over random phases | `make test` (`TARGET ic_reset_latency`) |
| 64-command program within 64 TCK + waits | 252 TCK for a limit of 64 + 188 | `make test` (`TARGET program_tck`) |
| Mode/HighZ/ModeIn/Reset* toggles across TLR with persistence on | 0 toggles over the 92 top-level runs (366 Test-Logic-Reset passes with persistence on) | `make test` (`TARGET tlr_toggles`) |
| line / branch coverage of `rtl/` | 100% of lines and 100% of branches, 3 waived lines, 36 cover points all hit | `make coverage-report` |
| formal proofs | 34 properties proved by k-induction | `make formal` |
| planted faults | 30 of 30 killed, none waived | `make mutants` |
| lint, elaboration | clean (Verilator -Wall, slang, Verible format and lint); no latch, loop, undriven or multiply driven net at either parameter set | `make lint`, `make elab` |
| layout on IHP SG13G2, TCK 25 MHz, sys_clk 50 MHz | passes: every net routed, 0 DRC violations; worst setup slack +3.56 ns (TCK, slow corner, `ext_tdi`), worst hold +0.12 ns (fast); gate-level tests pass on the synthesized and routed netlists; 10,919 logic cells, 202,030 um^2 | `make pnr` |

The OpenOCD peer (`tb/openocd/`) runs the same kinds of scans through
remote_bitbang as part of `make test`.

## Known issues

Each line is a missed target, a weakness found by review, a probe or
reasoning, or a check not done, with its reason.

- **IC_RESET latency in silicon.** The three-edge bound is what simulation
  measures. A request toggle that lands inside the first synchronizer flop's
  setup/hold window may resolve late and be taken one sys_clk edge later, so
  in silicon the worst case is four edges (specification, Readings).
- **Runt pulse on `pad_oe` from net skew.** Leaving HIGHZ for system logic
  with persistence off, HighZ and Mode fall on the same TCK edge; at
  Test-Logic-Reset with persistence off (or TRST*), Mode falls as the gated
  Reset* presets the ControlR update flops. If HighZ arrives before Mode, or
  the preset before Mode, the ControlR mux passes the update value for the
  skew, and the enable can show a runt pulse. Zero-delay simulation and the
  bound checkers cannot see it, and no flow check bounds that arrival skew.
- **Reset-domain crossings at TRST*.** TRST* resets the fields asynchronously
  while the POR-reset bus-synchronizer source samples them, so a TRST* inside
  that sampling window can send one mixed word to `sys_fields` (the reset
  word follows); a TRST* at the falling edge of an Update-DR that writes a
  program word can leave that word partly written but valid.
- **Three control synchronizers have no reset** (the acknowledge and
  pulse-running synchronizers of `vc_rstgen`, the acknowledge synchronizer of
  `vc_bus_sync`). After power-up with TCK stopped `rst_busy` is unknown until
  TCK has run two edges; a request needs at least six.
- **Extension outputs are decodes.** `ext_select` and the `ext_*` strobes come
  from the TAP state and IR flops through gates and may glitch between states;
  a companion block must sample them on TCK edges (specification, Ports).
- **Formal scope.** Each unit is proved alone with free inputs (a superset of
  what the block drives). `vc_bus_sync` is proved at 8 bits; at the block's
  64 bits only the first 5 steps were checked. "Never a double toggle" is
  proved for the toggle flop, not for the whole request/acknowledge loop
  including the reset-less acknowledge after POR; the IC_RESET latency is not
  proved.
- **Coverage scope.** Verilator's line and branch points cover procedural code
  and if/?: arms; continuous assignments and instances carry none, so
  `vc_bsr` and `vc_sys_sync` add few points; toggle and expression coverage
  are not measured. The three waivers are tied to line numbers.
- **Unknown values in the reference models.** Verilator is two-state and
  `--x-assign unique` turns the models' `'x` into random values, so their
  "unknown, do not compare" marks do nothing; the tests avoid those windows
  (readback pointer after TRST*, pad synchronizer at start), and `rst_busy`
  is masked in the engine model's status compare and checked by hand only.
- **Parameters at the top.** The top-level benches and the OpenOCD peer run
  the default parameters only; other parameter sets run in the unit benches
  and in `make elab`. No test shows that an illegal parameter stops the build
  (checked by hand with `-G NUM_PINS=100`).
- **Checkers not all shown to fail.** Some assertions were never seen to fire
  on a planted fault (among them the TAP checker's legal-decode and
  TDO-enable-before-fall checks and several engine checker properties).
- **TRST* during an IC_RESET pulse** at the top lets the board model log any
  event, since TRST* hands the pins back to a core that is still in reset.
- **Gate-level runs are zero-delay** and the constraints set no driving cell
  or load on the ports; the 20 ns bound on clock-crossing paths is the
  design's own choice.
- **Modport lists** of the small interfaces sit on one line, as the format
  check requires.
- **Random environment limits.** In the random runs the board log may hold
  any entry (the pads that drive the board are compared with the model
  instead); IC_RESET latency is checked there for isolated requests only;
  BRANCH reads pins held by the pad override; the TCK to sys_clk ratio is
  fixed for a run and chosen per seed, only the phase moves.
- **CI time.** On a clean clone on the 2-core machine, lint, test and elab
  took about 7 minutes; with coverage, formal and mutants the whole `.ci/run`
  took 33 minutes, above the half-hour aim (the mutants alone took 25
  minutes).
- **Layout figures** come from one `make pnr` run on the RTL before its last
  formatting-only edit (a parameter default split over two lines); it was not
  rerun after that edit. `make pnr` runs outside CI.
- **Mutant draw.** The lines were drawn as `shuf --random-source=... | head -n
  15` over the full shuffled order (so that "the next line" is defined), not
  `shuf -n 15`, which picks other lines from the same seed; four datapath
  lines were passed over as reset values read only after reload, each proved
  equivalent by `make mutants` (mutants/mutants.tsv header). One mutant (pad
  synchronizer depth) survived every earlier test and is killed by a test
  written for it (`tb/top/mutant_kill`).
- **CLAMP decoded as BYPASS** would be caught only by the TAP unit bench's
  decode test, not by a top-level test (found by reading, not run as a mutant).

# vestige-clamp

Synthesizable SystemVerilog IEEE 1149.1 test access for the control ASIC of
powered studio monitors and stage amplifiers, whose pins drive amplifier mute,
regulator enables and converter resets. The project is one released block and
its companion blocks, each usable alone with its own specification and tests,
attached to the first through its extension port.

| block | what it is | specification | status |
|---|---|---|---|
| `vestige_clamp` | the TAP with test-mode persistence (CLAMP_HOLD / CLAMP_RELEASE), boundary register of BC_1 and ControlR cells, INIT_DATA register, 64-command INIT_RUN engine, IC_RESET pulse generator in the system clock, extension port | `doc/specification.rst` | release 1.0 |
| `vc_mbist` | RUNBIST memory BIST of the audio sample SRAM (IHP 1,024 x 32 macro): MATS+, March C-, March SS and a user algorithm, word backgrounds, write-mask check, diagnosis | `doc/mbist.rst` | built and tested; layout later |
| `vc_tap_link` | links up to eight internal TAPs into the chain behind vestige_clamp, changing only in Run-Test/Idle | `doc/tap_link.rst` | built and tested; layout later |
| `vc_rail_seq` | rail sequencer with APB registers that honors the hold: slot order, power-good filters and timeouts, mute lead and settle, converter resets, fault log | `doc/rail_seq.rst` | built and tested; layout later |

vestige_clamp, on top of the standard TAP (BYPASS, IDCODE, SAMPLE/PRELOAD,
EXTEST, CLAMP, HIGHZ), keeps the pins under boundary-scan control across
Test-Logic-Reset and non-test instructions while the hold is on, parks the
chip safe from a small program, pulses the chip's reset from the TAP, and
drives every pad through library mux cells sequenced so that no TCK edge,
TRST* or POR moves two inputs of one pad function.

## Layout

| path | contents |
|---|---|
| `rtl/` | vestige_clamp, one module per file; `rtl/files.f` is its complete file list |
| `rtl/common/` | primitives every block uses: synchronizers, reset synchronizer, bus synchronizer, library-cell wrappers, the SRAM wrapper and the macro's declaration for lint |
| `rtl/<name>/` | companion block `vc_<name>` with its complete `files.f` (mbist, tap_link, rail_seq) |
| `rtl/lint_waivers.vlt`, `rtl/<name>/lint_waivers.vlt` | Verilator lint waivers, each with its reason |
| `doc/` | one specification per block (reStructuredText) |
| `tb/common/` | JTAG bus-functional model, board model, reference models, top harness and parameter sets |
| `tb/checkers/` | vestige_clamp's bound checkers and the simulation twins of the proofs |
| `tb/unit/`, `tb/top/` | vestige_clamp's unit and top-level benches; each folder has `files.f` and `tests.list` |
| `tb/openocd/` | OpenOCD remote_bitbang peer into the Verilator model (loopback only) |
| `tb/gate/` | gate-level tests of the synthesized and routed netlists (Icarus), one also run on the RTL |
| `tb/<name>/` | a companion's models, checkers, unit benches and its integration bench with vestige_clamp |
| `tests/cases/` | test inputs written for this project (park programs) |
| `formal/` | SymbiYosys proofs of vestige_clamp's key control properties, one per unit |
| `mutants/` | the table of deliberate test bugs and its runner |
| `flow/` | vestige_clamp's constraints, OpenROAD-flow-scripts settings for IHP SG13G2, layout and glitch checks; `flow/<name>/` a companion's timing settings |
| `scripts/` | the few build scripts (test runner, elaboration check, coverage report) |

## Build and test

Tools: Verilator 5.052 or later, slang, Verible, Yosys 0.69 with read_slang,
SymbiYosys with yices and Boolector, yosys-abc, OpenOCD, Icarus Verilog,
python3, g++ and GNU make. `.ci/run` checks for them, installs what a Debian
package provides and fails naming the ones it cannot install.

The test command is:

    make lint test elab

- `make lint`: Verilator `-Wall` and slang on every block (its top and file
  list), Verible's format check on every SystemVerilog file and Verible's
  lint on `rtl/`.
- `make test`: every bench listed in a `tests.list`, random initial state of
  every flop, assertions on, fixed seeds; ends with `N passed, N failed` and
  the measured targets (`TARGET ...` lines). A line marked `known-fail` is
  run and reported but not counted.
- `make elab`: Yosys reads each block and rejects any latch, combinational
  loop, undriven or multiply driven net: vestige_clamp at the defaults and a
  narrow set, vc_tap_link at 1, 4 and 8 TAPs, the other companions at their
  defaults.

`.ci/run` runs these three, then:

- `make coverage-report`: merges the coverage counters of the `make test`
  runs (every bench carries line, branch and SVA-cover coverage) and fails
  below 90% line or branch coverage of vestige_clamp's RTL or on a cover
  point never hit. Exclusions are `coverage_off` regions in the RTL, each
  with its reason on the same line; the report lists them and fails on one
  without a reason. The companions' figures are printed as information.
- `make formal`: SymbiYosys proofs of vestige_clamp's units (`formal/`).
- `make mutants`: the 30 rows of `mutants/mutants.tsv`, each applied to a copy
  of `rtl/` and run against the test that must catch it, rows in parallel.

`make test-long` adds the longer random runs of the `tests_long.list` files.
`make pnr` (outside CI; needs `FLOW_HOME` and `PDK_ROOT`) runs the stock
OpenROAD flow on IHP SG13G2 with `flow/config.mk`, checks the routed layout
(`flow/check_pnr.tcl`), runs the gate-level tests on the synthesized and the
routed netlists, and runs the routed netlist with the layout's SDF delays at
both corners, watching every `pad_out` and `pad_oe` for a pulse shorter than
half a TCK period. `make timing-tap_link` and `make timing-rail_seq` take
those blocks through the flow with their timing reports.

## vestige_clamp release 1.0

Everything below was run on the release RTL (the RTL files of `rtl/files.f`
as committed); the layout run is of that RTL, its flow settings and its
gate-level benches.

Since the previous state of the block, the design review's findings are fixed
in RTL: every pad's final function (`pad_out`, `pad_oe`, `core_in`) is a
wrapped library mux cell (`vc_cell_mux2`, IHP `sg13g2_mux2_1`, glitch-free for
a select change with equal data by its transistor netlist), and the
pin-control sequencing moves at most one input of a pad function per TCK edge
or reset event (HighZ acts only under Mode and moves only while masked, the
ControlR preset lands two falling edges after Mode falls, TRST*/POR clear Mode
at once); a program word is written in three edges so that a TRST* never
leaves a part word marked loaded; the field crossing carries only whole
values at any instant of TRST* and follows the fields' TRST* reset with TCK
stopped; the returning synchronizers of the IC_RESET generator and the bus
synchronizer are reset by POR.

| check | result | measured by |
|---|---|---|
| unit and top-level tests of vestige_clamp | 266 runs of 25 benches pass, 0 fail; 1 line known-fail (below) | `make test` |
| top-level benches at a second parameter set (13 pins, groups of 4, 16 words, 4 fields, RST_CYCLES 3, IR_LEN 6 with other opcodes, two extensions of mixed pin class, CTRL_PRESET 1) | pins, engine, IC_RESET and environment benches with reference model and scoreboard; one known-fail line (below) | `make test` |
| pins change only at Update-IR / Update-DR (and after a DRIVE) | 0 violations over the 147 runs that report it (vestige_clamp's top-level runs and the companions' integration runs) | `make test` (`TARGET pin_change_violations`) |
| IC_RESET latency from Update-IR, limit 3 sys_clk edges | 3 edges worst over random phases, at both parameter sets | `make test` (`TARGET ic_reset_latency`, `top_ic_reset_latency`) |
| 64-command program within 64 TCK + waits | 252 TCK for a limit of 64 + 188 (16-command program at the second set: 51 for 51) | `make test` (`TARGET program_tck`) |
| Mode/HighZ/ModeIn/Reset* toggles across TLR with persistence on | 0 toggles summed over the same 147 runs | `make test` (`TARGET tlr_toggles`) |
| at most one input of a pad function per edge or reset event | no violation in any bench (bound `vc_pad_fn_checker` on every pad function and pad-side cell); each pair of inputs shown caught in `tb_pins_probe` | `make test` |
| TRST* swept across the program write and the field crossing | 0.1 ns steps across each write edge and the field-sampling edge, with TCK running and stopped: every word is the old whole word, unloaded, or the new whole word; `sys_fields` only shows values the fields held and reaches the reset value by the 4th sys_clk edge | `make test` (`tb/unit/rdc`) |
| line / branch coverage of vestige_clamp's RTL | 100% of 493 lines and 100% of 584 branches, 3 coverage-off regions (each with its reason), 40 cover points all hit | `make coverage-report` |
| formal proofs | 48 properties proved (k-induction; PDR for the IC_RESET generator), among them the IC_RESET latency (low at the third sys_clk edge after the request at the latest), the pulse width (exactly RST_CYCLES, extended by a merged request, never cut), one input change per edge of the pad-enable path, and the field crossing at its full 64 bits | `make formal` |
| planted faults | 30 of 30 killed, none waived (15 control, 15 datapath; three rows redrawn after the fixes), and the 4 passed-over lines proved equivalent, and a planted non-equivalent change shown to fail the miter | `make mutants` |
| lint, elaboration | clean (Verilator -Wall, slang, Verible format and lint) for every block; no latch, loop, undriven or multiply driven net at any elaborated parameter set | `make lint`, `make elab` |
| layout on IHP SG13G2, TCK 25 MHz, sys_clk 50 MHz | every net routed, 0 router DRC violations; worst setup slack +3.47 ns (TCK, slow corner, `ext_tdi`), worst hold +0.107 ns (TCK, fast corner); sys_clk setup +11.43 ns, hold +0.125 ns; crossing paths within their 20 ns bound by 18.9 ns; 11,403 logic cells (68 `sg13g2_mux2_1`, 4 `sg13g2_nor2b_1` kept), 210,209 um^2 | `make pnr` |
| gate-level tests | reset from X and the top-level sequence pass on the synthesized and on the routed netlist (Icarus, IHP cell models) | `make pnr` |
| runts on the pads, routed netlist with SDF delays | 0 pulses shorter than half a TCK period on any `pad_out`/`pad_oe` through entering EXTEST and HIGHZ, EXTEST to HIGHZ, leaving HIGHZ, Test-Logic-Reset from HIGHZ and from CLAMP, TRST* and POR, at the slow and the fast corner; the same bench on a clock-tree-stage layout of the RTL before the fix saw 24 runts per corner (`pad_oe[8..15]`, 0.2 to 0.5 ns, at Test-Logic-Reset from CLAMP, TRST* and POR) | `make pnr` |
| CI | lint, test, elab, coverage-report, formal and mutants all pass on a clean clone: 1,133 s on an 8-core machine (test 810 s, mutants 299 s); `make test` 394 runs of 48 benches pass, 2 lines known-fail | `.ci/run` |

The OpenOCD peer (`tb/openocd/`) runs the same kinds of scans through
remote_bitbang as part of `make test`.

## Companion blocks

Each companion has its own specification, RTL file list, lint and
elaboration entry, checkers, unit benches written from its specification by
someone other than its designer, and an integration bench that drives
vestige_clamp with the companion on its extension port through the real TAP.
Coverage, formal proofs, mutants and the full layout of the companions come
with their own release; `make coverage-report` prints their figures as
information (lines / branches of the block's RTL from its own benches:
vc_mbist 98.8% / 98.7%, vc_tap_link 100% / 100%, vc_rail_seq 99.5% /
99.6%).

| block | tests | measured | timing on IHP SG13G2 |
|---|---|---|---|
| `vc_mbist` | 52 runs of 11 benches pass, 1 line known-fail (below); fault coverage of MATS+, March C-, March SS and a user algorithm on the fault-injecting SRAM model against the specification's detection table, diagnosis naming the injected cell; RUNBIST from vestige_clamp at both pin classes (high-Z, clamp), aborts by TRST* and Test-Logic-Reset, with persistence on, core-side self-test; a start-bookkeeping bench (stale result across a sys_clk stop, TRST* with sys_clk stopped, setup held while a start is pending) with a bound checker that a DONE taken belongs to the current start | SRAM accesses of the default test 68,608 (specification 68,608), sys_clk cycles to done 68,616 (68,616), Run-Test/Idle 34,318 TCK at 25/50 MHz (34,318) (`make test`, `TARGET mbist_*`) | to the clock tree at both corners with the macro's libraries: worst slack TCK setup +8.81 ns (slow), hold +0.087 ns (fast); sys_clk setup +7.73 ns (slow), hold +0.008 ns (slow, at the macro's `A_BIST_WEN`); 9,280 standard cells and the macro, 303,881 um^2 (`make timing-mbist`) |
| `vc_tap_link` | 34 runs of 6 benches pass; 1, 4 and 8 internal TAP models of different IR lengths, every scan against the chain reference model, parked TAPs checked in Run-Test/Idle at every edge; integration with vestige_clamp (IDCODEs of the chain, hold across link changes and Test-Logic-Reset with zero pad changes, TRST* mid-scan); OpenOCD peer with the internal TAPs enabled through tap-enable events | pad changes under the hold 0 (`make test`, `TARGET pin_change_violations`) | routed and extracted at TCK 25 MHz: worst setup +3.20 ns (slow, the half-period path to `tdo`), hold +0.127 ns (fast), 0 router violations (`make timing-tap_link`) |
| `vc_rail_seq` | 42 runs of 6 benches pass; cycle-exact reference and register models, every output compared each cycle, each fault cause in each slot, hold in every state, per-rail requests, warm reset, RAIL_SLOT written during power-up and shutdown walks (directed, at exact edges, and random), APB random traffic; integration with vestige_clamp: CLAMP_HOLD, 12 Test-Logic-Reset passes, PRELOAD between two EXTESTs, an INIT_RUN program on POWER_DOMAIN, CLAMP_RELEASE and IC_RESET | rail drops, mute glitches, trips and pops 0 where the specification promises none (`make test`, `TARGET rail_drops`, `mute_glitches`, `rail_trips`, `mute_pops`) | to the clock tree at sys_clk 50 MHz: worst setup +11.25 ns (slow), hold +0.130 ns (fast), no slew, capacitance or fanout violation (`make timing-rail_seq`) |

## Known issues

Each line is a missed target, a weakness found by review, a probe or
reasoning, or a check not done, with its reason.

vestige_clamp:

- **Second parameter set: merged IC_RESET requests.** With RST_CYCLES
  shorter than the acknowledge's round trip (four sys_clk edges, two rising
  TCK edges and a falling one), two engine PULSE_RESETs in quick succession
  give two pulses, the second up to 5 sys_clk edges after its request.
  `tb_top_engine_p2 merged_latency` checks a 3-edge bound for such requests
  and is marked known-fail. The three-edge target holds for every Update-IR
  of IC_RESET, which always finds no request in flight (specification,
  IC_RESET pulse generator).
- **IC_RESET latency at a slow sys_clk.** That every Update-IR of IC_RESET
  finds no request in flight rests on two of them being ten TCK periods or
  more apart, longer than the acknowledge's round trip at the stated clocks;
  with sys_clk slower than about half of TCK the Update-IR's request can
  find one in flight, waits for it and is later than three edges
  (specification, IC_RESET pulse generator; found by reading).
- **IC_RESET latency in silicon.** The three-edge bound is what simulation
  measures and what `make formal` proves in the zero-delay model. A request
  toggle inside the first synchronizer flop's setup/hold window may resolve
  late, so in silicon the worst case is four edges (specification, Readings).
- **A request in the first TCK edges after POR with sys_clk stopped.** The
  sys_clk side's acknowledge resets synchronously, so with sys_clk stopped
  it keeps its power-up value; a request at the first or second falling TCK
  edge after POR could then be lost as a double toggle. The TAP cannot make
  a request before its eleventh edge; the IC_RESET proof assumes none in the
  first six.
- **TRST* against a falling edge.** A TRST* within the cells' skew of a
  falling edge that moves a pad-cell input (Update-IR, a BSR Update-DR, the
  edge after a DRIVE) is two events at once; the pad can show that edge's
  value for the skew. Testers assert TRST* with TCK stopped (specification,
  Persistence and pin control); the benches' BFM keeps the two apart.
- **Pad cells: sequencing checked, analog behaviour argued.** That one input
  change gives one clean transition is read from the cell's CDL netlist; no
  analog simulation was run. The SDF run drops COND arcs (each arc keeps its
  unconditional delay) and timing checks and renames instances for Icarus;
  Icarus path delays are inertial, and the pads are watched at the block's
  ports with no load.
- **TRST* inside a setup/hold window is argued, not simulated.** A TRST* in
  the time step of an edge is resolved by simulator event order, so the
  "at edge" rows of the specification's outcome tables for the program write
  and the field crossing rest on its argument only.
- **HighZ and the ControlR update flops are unknown after POR until TCK
  runs** (first and second falling edge); Mode = 0 masks them at the pads,
  and the gate-level run from X shows every control output known.
- **POR reset of the returning synchronizers** is caught by `tb_rstgen`
  (`rst_busy` 0 at and after POR with TCK stopped); `tb_gate reset_from_x`
  also passes on a netlist without that reset, since TCK has run more than
  two edges by the first capture.
- **Field crossing latency** is now 12 sys_clk edges plus 3 TCK rises worst
  case in zero-delay simulation (it was 6 plus 3): each word is checked for
  three edges against a TRST* before it is shown.
- **Extension port.** `ext_select` and the `ext_*` strobes are decodes of
  the TAP state and IR flops and may glitch between states; a companion
  samples them on TCK edges (specification, Ports). The port has no
  Update-IR strobe, so a companion cannot see an instruction reloaded while
  current (vc_mbist: reloading RUNBIST neither restarts nor aborts it).
- **Formal scope.** Each unit is proved alone with free inputs. The vc_tpc
  proof is a one-clock model that assumes the IR shift stage moves only in
  Capture-IR or Shift-IR; "HighZ keeps its value at TRST*" rests on the flop
  having no reset; one input change per edge is proved for the pad-enable
  mux and the HighZ gate, for the BC_1 muxes it rests on the Mode proof and
  the BSR checker. vc_bus_sync is proved at 64 bits with Boolector
  (k-induction depth 8); its whole-word property compares with a copy of
  the hold register taken under the design's own take condition.
- **Coverage scope.** Verilator's line and branch points cover procedural
  code and if/?: arms; continuous assignments and instances carry none;
  toggle and expression coverage are not measured. A coverage-off region
  that no longer covers unreachable code cannot be flagged, since its points
  are removed.
- **Unknown values in the reference models.** Verilator is two-state and
  `--x-assign unique` turns the models' `'x` into random values, so their
  "unknown, do not compare" marks do nothing; the tests avoid those windows
  (readback pointer after TRST*, pad synchronizer at start), and `rst_busy`
  is masked in the engine model's status compare and checked by hand only.
- **Parameters at the top.** The pins, engine, IC_RESET and environment
  benches run at the defaults and the second set (part of the second set's
  runs in `tests_long.list`); tap, mutant_kill and the OpenOCD peer run the
  defaults only. The board model stays 32 pins wide (Verilator 5.052 fails
  on its log types at another width). No test shows that an illegal
  parameter stops the build (checked by hand).
- **Checkers not all shown to fail.** Never seen to fire on a planted fault:
  the TAP checker's legal-decode and TDO-enable-before-fall checks, several
  engine checker properties, vc_top_checker's HighZ and preset rules,
  vc_prog_store_checker's fetch-port assertions, vc_sys_fields_checker's
  sys_clk-edge assertion and the newer vc_bus_sync_checker assertions.
- **Slack left in the crossing and store checkers.** vc_sys_fields_checker
  and the scoreboard's field copy do not see the handshake: they take
  sys_fields values in the order the fields held them, with no bound on how
  many pass while a word crosses, and until the next acknowledged word they
  also accept a value sampled while a word was in flight. The
  `tb_top_env fields_fast` and `fields_sys_stop` tests carry their own exact
  model of the source side; a fixed window of 65,536 values would also pass
  them, since the loop's field values repeat. vc_prog_store_checker does not
  follow a word left unloaded by a later cut write. The bus synchronizer
  unit bench's model (`tb/unit/sys_sync`) keeps its history across a POR, so
  after one it would accept a word from before it again (found by reading).
- **Random environment limits.** The board log may hold any entry (the pads
  are compared with the model instead); IC_RESET latency is checked for
  isolated requests only; BRANCH reads pins held by the pad override; the
  TCK to sys_clk ratio is fixed per seed; a TRST* within two falling edges
  of a program-word write is followed by a POR, so the environment does not
  check which word survives it (`tb/unit/rdc` does); at short RST_CYCLES a
  spurious pulse within 2 x (4 sys_clk + 4 TCK) of a request would be
  missed.
- **TRST* during an IC_RESET pulse** at the top lets the board model log any
  event, since TRST* hands the pins back to a core that is still in reset.
- **Layout run and later flow edits.** `make pnr` ran on the release RTL
  and flow settings; afterwards only the wording of its SDF result lines in
  `flow/pnr.mk` changed, and it was not rerun for that. `make pnr` runs
  outside CI.
- **Gate-level constraints** set no driving cell or load on the ports; the
  20 ns bound on clock-crossing paths is the design's own choice.
- **Modport lists** of the small interfaces sit on one line, as the format
  check requires.
- **Mutant draw.** Lines were drawn as `shuf --random-source=... | head -n
  15` over the full shuffled order (mutants/mutants.tsv header); four
  datapath lines were passed over as reset values read only after reload,
  each proved equivalent by `make mutants`. Three rows whose lines the
  release fixes removed were redrawn from the next positions of the recorded
  order; `mutants/candidates.tsv` keeps the paths of the RTL it was drawn
  from and has no generator.
- **CLAMP decoded as BYPASS** would be caught only by the TAP unit bench's
  decode test, not by a top-level test (found by reading).
- **Testbench duplication.** Several companion benches repeat parts of the
  first block's harness and TAP drivers (`tb/mbist/top`, `tb/tap_link/top`,
  `tb/tap_link/openocd`, `tb/gate/tb_gate_sdf.sv`) instead of sharing one;
  the duplicate finder lists them.
- **CI time.** `.ci/run` took 1,133 s on a clean clone on an 8-core machine
  (its CPU time not measured; the release run used 120 minutes); on the
  2-core machine the half-hour aim is missed (about an hour expected from
  that CPU time, not measured). The
  companion blocks more than doubled the benches (48 now) and the vc_mbist
  benches' builds dominate (see vc_mbist below); the mutants already run
  rows in parallel and reuse the test builds, and benches build at -O0 with
  one Verilator job each, side by side.

vc_mbist:

- **Layout** goes to the clock tree only (no routing, DRC, gate-level or
  power-grid check); the slow-corner sys_clk hold slack at the macro's
  `A_BIST_WEN` is +0.008 ns.
- **`tb_mbist_stale core_during_tap` is known-fail**: the bench expects a
  TAP start within 4 TCK of Run-Test/Idle when a core start lands on the
  same edge, while the specification lets a start wait for the status copy
  of the previous start's acknowledge (about 7 TCK); the same-edge ordering
  (the TAP start first) is therefore not yet shown. Not diagnosed further.
- **Long build.** The start-bookkeeping bench generates one 52 MB C++ file
  and takes about 12 minutes to compile at -O0; the TCK-side bench about
  5; they set the critical path of `make test`.
- **Result lost, never a false pass.** If a core run starts right after a
  TAP run while the status transfer is in flight, the TAP run's final word
  may never reach TCK and RUNBIST reads DONE and ABORTED; a RUNBIST start
  after a TRST* with sys_clk stopped can be reported ABORTED (found by
  reasoning).
- **POR during a run** drops A_BIST_EN and the BIST port enables at once, so
  the SRAM's guard cycles around A_BIST_EN are not kept (the SRAM then holds
  test data only); with random initial state the asynchronously reset BIST
  enables may see no reset edge, and the SRAM model's guard check can fire
  at the first edge (`tb_mbist_tck abort_por` allows one such report).
- **Fault detection** is shown for the SRAM model's fault semantics
  (couplings do not chain; a victim in the aggressor's own word is hit after
  that word's write; an address that reaches no cell reads a fixed word;
  retention counts macro clock edges since the last write); the
  specification's detection readings come from the literature.
- **Not tested:** fail-count saturation at 65,535, a status word arriving on
  the edge of an abort, clock ratios other than 2:1 and 5:1; the benches
  drive the block's flat ports, no unit is tested alone; of the bound
  checkers' properties 5 of 13 were seen to fire on a broken copy.
- **Slow sys_clk in the benches.** At sys_clk 1 or 2 MHz the harness
  monitor takes the DONE of an aborted pending start for the next run's
  (`tb_mbist_stale stale_tag` then fails), and several directed waits are
  sized for the benches' own clocks; the Run-Test/Idle count with late
  failures (specification, Access counts and timing) was checked from 25/50
  to 50/0.5 MHz by a probe bench outside the suite, not by a listed test.
- **Lint stub** for the SRAM macro covers 1,024 x 32 only.

vc_tap_link:

- **Glitch-freedom of a parked TAP's TMS and of the chip's TDO enable** rests
  on the synthesized gates (the parking flop alone through the mux, the
  window flop as a controlling input of the enable's last gate); the
  netlist was read once, no flow check enforces it; zero-delay simulation
  cannot see gate hazards.
- **By design:** a linked TAP whose chip-side enable drops stays linked
  until the next falling edge in Run-Test/Idle; an enable change while the
  chain idles there links or parks that TAP without a scan; parked TAPs do
  not see Test-Logic-Reset and keep their instruction; an internal TAP reset
  by other means than `tap_trst_n` leaves step with the chain.
- **Unused inputs:** `tdi`; `ext_run_test_idle` and `ext_test_logic_reset`
  are read by the bound checker only.
- **Tests:** OpenOCD 0.12's `irscan` does not check the internal TAPs'
  Capture-IR (checked in the unit and integration benches instead); TRST*
  and POR release near a TCK edge are not tested; the integration's random
  runs use IDCODE, BYPASS, the extension register and TAP_LINK only; the
  checkers were shown to fire on units rewritten for the test with a
  planted fault, not by one-line mutation of the RTL.

vc_rail_seq:

- **Layout** `make timing-rail_seq` stops at the clock tree: a routing run
  under heavy machine load did not finish.
- **Outputs through boundary-scan pins.** Wired through vestige_clamp's pads
  (as the integration bench does), a hard-fault shutdown during a test
  reaches the regulators only when the pins return to system logic
  (specification, Readings).
- **Requests from test** during a hold are taken when the hold ends
  (specification, Readings): an INIT_RUN program chooses the domains the
  board comes back to.
- **AUTO_START with `hard_fault` high through POR** takes the first-edge
  power-up (the synchronizer still reads its reset level); the fault is seen
  at the third edge and shuts down. With a first-slot delay of 0 that
  slot's rails are enabled briefly.
- **A `hard_fault` pulse shorter than two sys_clk cycles** may be missed by
  its synchronizer (specification, Ports).
- **Tests:** no hold change falls on the edge of a warm-reset change (the
  `random` test also writes RAIL_SLOT only while no walk runs;
  `random_slots` writes it at any time); no directed test moves a rail
  already enabled into a later slot during UP (only `random_slots` can);
  the integration bench is deterministic (its seeds change only the initial
  state) at the defaults with short reset values; the APB checker's
  "PENABLE without PSEL" and "PENABLE without a setup phase" were not seen
  to fire; the integration file list repeats rtl/rail_seq/files.f by hand.
- **Shutdown-order check.** `vc_rs_seq_checker` follows each shutdown
  from the block's inputs and the sequencer's `state` (its lead timer,
  POWER_DOWN and hold rules restate the specification's), so a wrong state
  change is left to the reference model; it judges which rails each drop
  takes, not when (slot delays are the model's); it does not check UP order
  (the model and the slot-move tests do); it was shown to fire by a probe
  bench and by planted faults in copies of the RTL outside the suite, not by
  a mutation run.


==========================================
vestige-clamp: block specification
==========================================

vestige-clamp is an IEEE 1149.1 test access block for the control ASIC of
powered studio monitors and stage amplifiers. On top of the standard TAP it
keeps the pins under test control across Test-Logic-Reset when asked to
(test-mode persistence), configures the chip through a named INIT_DATA
register, runs a small program that parks the chip safe (INIT_RUN), and pulses
the chip's system reset from the TAP (IC_RESET).

The reference article is "Working around the problems caused by JTAG testing:
a study of the problem" (cited below as *the article*). Its Figure 5 (ControlR
cell), Figure 6 (test persistence controller) and Table 1 (pin behaviour) are
the sources of the pin rules; section `Readings`_ records how its Table 1 was
read.

.. contents::
   :local:
   :depth: 1

Block diagram
=============

::

            tck tms tdi trst_n por_n                          sys_clk
              |   |   |    |     |                               |
        +-----v---v---v----v-----v-----+   tap_if (state, strobes, cur/next instr)
        | vc_tap: FSM, IR, decoder,    |===========+=============+===========+
        |  BYPASS, IDCODE              |           |             |           |
        +---+---------------------+----+           |             |           |
            | ir/bypass/idcode tdo|                |             |           |
            |                +----v-----+   pin_ctrl_if   +------v------+    |
            |                | vc_tpc   |================>| vc_bsr      |<---+--- pad_in, core_out, core_oe
            |                | persist, |  mode, highz,   | BC_1 in/out |---> pad_out, pad_oe, core_in
            |                | Mode...  |  mode_in, Rst*  | ControlR    |
            |                +----^-----+                 +--^------+---+
            |                     | isolate bit     drive_if |      | bsr tdo
            |  +------------------+-------+        +---------+---+  |
            |  | vc_init_data             | prog_if| vc_engine    |  |
            |  |  fields, program window, |<======>|  INIT_RUN    |  |
            |  |  vc_prog_store           |        |  status DR   |  |
            |  +---+---------------+------+        +------+-------+  |
            |      | fields        | tdo            rst_req_if |     |
            |  +---v----------+    |            +-------v--------+   |
            |  | vc_sys_sync  |    |            | vc_rstgen      |   |
            |  | persist,mode,|    |            | TCK -> sys_clk |   |
            |  | fields       |    |            | RST_CYCLES     |   |
            |  +---+----------+    |            +-------+--------+   |
            |      v sys_*         |                    v ic_reset_n |
        +---v----------------------v--------------------------------v----+
        | vestige_clamp (top): DR mux, falling-edge TDO and TDO enable,  |
        | extension port for companion blocks                            |
        +----------------------------------------------------------------+

Parameters
==========

=================  =========  ===========  ============================================
parameter          default    legal        meaning
=================  =========  ===========  ============================================
NUM_PINS           32         1..64        pins with a BC_1 input and output cell each
PINS_PER_CTRL      8          1..8         pins sharing one ControlR cell (a group)
NUM_GROUPS         derived    1..16        ceil(NUM_PINS / PINS_PER_CTRL); the last group
                                           may be shorter. 16 is the reach of DRIVE.
CMD_DEPTH          64         2..64        program store words
RST_CYCLES         16         1..65535     IC_RESET pulse width in sys_clk cycles
IR_LEN             5          5..8         instruction register length
IDCODE_VALUE       1C1A_00CB  any          bit 0 is forced to 1 whatever is given
NUM_FIELDS         8          1..16        8-bit INIT_DATA fields; with fewer than 8 there
                                           is no CORE_CTRL field and no core isolation
FIELD_RESET        see below  any          field values after TRST* and POR; the default
                                           is the chip map's, cut to NUM_FIELDS
CTRL_PRESET        0          0, 1         ControlR update value loaded by the gated
                                           Reset* (0: drivers off)
OP_*               see below  distinct     one opcode per instruction, IR_LEN bits
EXT_COUNT          1          1..8         extension instructions for companion blocks
EXT_OPCODES        10000      distinct     EXT_COUNT x IR_LEN bits, instruction 0 lowest
EXT_PIN_CLASS      SYSTEM     see below    EXT_COUNT x 2 bits, pin class of each
=================  =========  ===========  ============================================

Every legality rule above is checked at elaboration; a violation stops the
build with a message naming the parameter. BYPASS must be all ones, and no
other opcode may be all ones or equal to another.

Ports of the top
================

All ports are flat. Reset value is the value while TRST* or POR is asserted
(TCK-domain outputs) or after the POR reset synchronizer has seen two
sys_clk edges (sys_clk outputs).

=====================  ======  ==========  =========  =====================================
port                   dir     width       domain     reset value / meaning
=====================  ======  ==========  =========  =====================================
tck                    in      1           -          test clock, 25 MHz target
tms, tdi               in      1           tck rise   sampled on the rising edge
trst_n                 in      1           async      TAP reset, active low
tdo                    out     1           tck fall   0
tdo_oe                 out     1           tck fall   0; 1 only in Shift-IR and Shift-DR
por_n                  in      1           async      power-on reset, active low
sys_clk                in      1           -          system clock, 50 MHz target
pad_in                 in      NUM_PINS    async      pad receivers
pad_out                out     NUM_PINS    mixed      core_out (system logic)
pad_oe                 out     NUM_PINS    mixed      core_oe of the pin's group
core_out               in      NUM_PINS    system     system output data
core_oe                in      NUM_GROUPS  system     system output enable, per group
core_in                out     NUM_PINS    mixed      pad_in
ic_reset_n             out     1           sys_clk    1 (no reset request)
sys_persist            out     1           sys_clk    0
sys_test_mode          out     1           sys_clk    0
sys_fields             out     8 x NF      sys_clk    FIELD_RESET
ext_select             out     EXT_COUNT   tck fall   0; 1 while extension i is current
ext_tdo                in      EXT_COUNT   tck rise   serial out of extension DR i, from a
                                                      rising-edge flop; the top retimes it
ext_tdi                out     1           -          tdi
ext_capture_dr         out     1           tck        TAP in Capture-DR
ext_shift_dr           out     1           tck        TAP in Shift-DR
ext_update_dr          out     1           tck        TAP in Update-DR (update on the falling edge)
ext_run_test_idle      out     1           tck        TAP in Run-Test/Idle
ext_test_logic_reset   out     1           tck        TAP in Test-Logic-Reset
=====================  ======  ==========  =========  =====================================

The ``ext_*`` outputs are decodes of the TAP state and IR update flops, not
flops of their own: a companion block samples them on TCK edges, as the
block's own registers do, and never uses one as a clock or asynchronous
reset (a decode can glitch between two states).

Integration note: hold TMS high while TRST* or POR is released. Neither is
deassertion-synchronized in the TCK domain (a synchronizer would shift the TAP by its depth
against the tester's TMS sequence); with TMS high the TAP stays in
Test-Logic-Reset whatever edge the release lands near.

Units and interfaces
====================

==================  ========================================================  ============
module              role                                                      clock
==================  ========================================================  ============
vc_pkg              parameters' defaults, encodings, field map, status
vc_tap              TAP FSM (vc_tap_fsm), IR (vc_ir) with decoder             tck
                    (vc_decode), BYPASS and IDCODE registers
vc_tpc              persistence flop and the pin-control flops                tck fall
vc_bsr              boundary register: vc_bc1_in, vc_bc1_out, vc_bc_ctrlr     tck
vc_init_data        INIT_DATA register; vc_prog_store program store           tck
vc_engine           INIT_RUN engine and the ENGINE_STATUS register            tck rise
vc_rstgen           IC_RESET request crossing and pulse                       tck, sys_clk
vc_sys_sync         sys_clk copies of persistence, test mode, fields          tck, sys_clk
vc_sync_2ff         two-flop synchronizer (synchronous reset or none)
vc_sync_2ff_arst    two-flop synchronizer with asynchronous reset, defined
                    with its clock stopped
vc_reset_sync       reset synchronizer (asynchronous assert, synchronous
                    release)
vc_bus_sync         handshake bus synchronizer with a source-reset path
vc_cell_mux2        two-input mux library cell (pad-side final functions)
vc_cell_and2b       AND with one inverted input, library cell (HighZ gate)
vestige_clamp       top: wiring, DR mux, TDO and TDO enable flops
==================  ========================================================  ============

Interfaces (each with modports; the top's own ports are flat):

``vc_tap_if`` (modports ``tap``, ``client``)
    ``state``, ``tdi``, one level per state used (``test_logic_reset``,
    ``run_test_idle``, ``capture_dr``, ``shift_dr``, ``update_dr``,
    ``capture_ir``, ``shift_ir``, ``update_ir``), ``cur`` (the current
    instruction, decoded, from the IR update flops) and ``next`` (the decode
    of the IR shift stage, which becomes ``cur`` at Update-IR). A decoded
    instruction is ``{instr, dr_sel, pin_class, ext_index}``.

``vc_pin_ctrl_if`` (modports ``tpc``, ``bsr``, ``monitor``)
    ``persist``, ``mode``, ``highz``, ``mode_in``, ``ctrl_reset_n``.

``vc_drive_if`` (modports ``engine``, ``bsr``)
    ``valid``, ``group``, ``enable``, ``data[7:0]``: one DRIVE, valid for one
    TCK period from the rising edge, written at the next falling edge.

``vc_prog_if`` (modports ``engine``, ``init_data``)
    fetch port (``fetch_addr``, ``fetch_word``, ``fetch_valid``,
    combinational), field write (``fw_valid``, ``fw_index``, ``fw_value``,
    same timing as a DRIVE), ``entry_pc``, the sticky ``addr_range`` flag
    and the engine ``status``.

``vc_rst_req_if`` (modports ``engine``, ``rstgen``)
    ``pulse_req`` (one TCK period from the rising edge) and ``busy``
    (pulse in progress, synchronized into TCK).

Plain ports carry the rest: ``tck_rst_n`` (TRST* AND POR, made in vc_tap;
also into vc_sys_sync for the field crossing and into vc_prog_store),
``por_n``, the TCK-domain field vector from vc_init_data to vc_tpc (isolate
bit) and vc_sys_sync, the serial outputs into the top's DR mux, and the IR
capture status bits (persist, engine busy, engine error) into vc_tap.

TAP timing
==========

::

    tck        _/~~\__/~~\__/~~\__/~~\__/~~\__/~~\_
    state       | Capture-DR | Shift-DR  | Exit1-DR | Update-DR | RTI
                ^ rise: capture (selected DR only)
                             ^ rise: shift (TDI into MSB, LSB out)
                      v fall: TDO <= LSB, TDO_OE <= 1
                                              v fall: TDO_OE <= 0
                                                          v fall: update stages load

- TMS, TDI, the FSM, every capture and every shift act on the rising edge.
- IR update, every DR update stage, the persistence controller, the
  pin-control flops, TDO and TDO enable act on the falling edge.
- So every pin change under test control is on a falling TCK edge.
- The engine executes on the rising edge; its effects (DRIVE, SET_FIELD,
  PULSE_RESET) are registered there and land at the next falling edge.

Capture-IR loads ``{0.., engine_error, engine_busy, persist, 0, 1}`` (bit 0
first out). Test-Logic-Reset, TRST* and POR make IDCODE current; in
Test-Logic-Reset the IR update stage is loaded with IDCODE at each falling
edge. TDO keeps its value outside the shift states; only TDO_OE marks it valid.

Instructions
============

IR_LEN = 5 by default. "Hold" means the pin-control flops keep what the last
test-mode instruction set (HIGHZ included).

==============  =======  ==============  ================  ================  ===========================
instruction     opcode   DR selected     persistence off   persistence on    at Update-IR
==============  =======  ==============  ================  ================  ===========================
BYPASS          11111    BYPASS (1)      system            hold
unknown         any      BYPASS (1)      system            hold
IDCODE          00001    IDCODE (32)     system            hold
SAMPLE/PRELOAD  00010    BSR             system            hold              (Update-DR loads the BSR
                                                                             update stage)
EXTEST          00000    BSR             BSR-driven        BSR-driven
CLAMP           00011    BYPASS (1)      BSR-driven        BSR-driven
HIGHZ           00100    BYPASS (1)      drivers off       drivers off
CLAMP_HOLD      01000    BYPASS (1)      BSR-driven        BSR-driven        persistence set
CLAMP_RELEASE   01001    BYPASS (1)      BSR-driven        BSR-driven        persistence cleared
INIT_SETUP      01010    INIT_DATA       system            hold
INIT_RUN        01011    ENGINE_STATUS   BSR-driven        BSR-driven        engine armed
IC_RESET        01100    BYPASS (1)      BSR-driven        BSR-driven        one IC_RESET request
EXT i           10000    extension i     EXT_PIN_CLASS[i]  as its class      ext_select[i] = 1
==============  =======  ==============  ================  ================  ===========================

Pin classes: ``PIN_SYSTEM`` (system / hold), ``PIN_BSR`` (BSR-driven),
``PIN_HIGHZ`` (drivers off). An unknown opcode decodes exactly as BYPASS.
Data-register lengths: BYPASS 1, IDCODE 32, BSR 2 x NUM_PINS + NUM_GROUPS
(68), INIT_DATA 31 + 8 x NUM_FIELDS + 64 (159), ENGINE_STATUS 64.

Persistence and pin control
===========================

vc_tpc holds the persistence flop of the article's Figure 6, the pin-control
flops and the two-stage ControlR preset request. Each of ``persist``,
``mode``, ``highz``, ``mode_in`` and ``ctrl_reset_n`` is a flop output with
no gate after it. All act on the falling edge of TCK.

Pad-side logic. Each pad's final output function is one two-input mux cell,
and the test-side output enable of a group is one AND cell with an inverted
input (section `Cells`_):

::

    pad_out[p] = MUX(sel = mode,    in0 = core_out[p], in1 = out_upd[p])
    core_in[p] = MUX(sel = mode_in, in0 = pad_in[p],   in1 = in_upd[p])
    pad_oe[p]  = MUX(sel = mode,    in0 = core_oe[g],  in1 = test_oe[g])
    test_oe[g] = ctrl_upd[g] AND NOT highz

Sequencing rule: at every falling TCK edge, and at TRST* or POR, at most one
input of each of these cells changes (``core_out``, ``core_oe`` and
``pad_in`` belong to the system and are not TCK events). A cell that sees one
input change gives one clean transition, so ``pad_out``, ``pad_oe`` and
``core_in`` cannot show a runt from the skew between two flops. Hence HighZ
acts only under Mode ("drivers off" is ``mode = highz = 1``), and HighZ and
the ControlR preset change only at edges where Mode is steady:

=========================================  =========  =================  ==============
falling edge (or event)                    mode       highz              ctrl_upd
=========================================  =========  =================  ==============
Exit1-IR, Pause-IR, Exit2-IR, mode = 0     -          preload (below)    -
Update-IR, system to test class            0 -> 1     kept (preloaded)   -
Update-IR, test class to test class        1          HIGHZ class or 0   -
Update-IR, test to system class, P = 0     1 -> 0     kept               -
Test-Logic-Reset, persist = 0              1 -> 0     kept               request
any other edge with mode = 0 before it     -          0                  -
second edge after a preset request         -          -                  CTRL_PRESET
TRST* or POR (asynchronous)                -> 0       kept               request
Update-DR (BSR), the edge after a DRIVE    -          -                  loaded
=========================================  =========  =================  ==============

ModeIn moves only at Update-IR, at Test-Logic-Reset with persistence off and
at TRST*/POR; the BC_1 update flops move only at a BSR Update-DR or the edge
after a DRIVE, never at one of those. So each of ``pad_out`` and ``core_in``
sees one input change per event as well.

At the falling edge in Update-IR, with ``n = next``:

=================  ================================================
``persist``        1 if n is CLAMP_HOLD, 0 if n is CLAMP_RELEASE,
                   else unchanged. Call the result P.
pin class BSR      ``mode = 1, mode_in = iso``; ``highz = 0`` if
                   mode was 1, else kept (preloaded to 0)
pin class HIGHZ    ``mode = 1, mode_in = iso``; ``highz = 1`` if
                   mode was 1, else kept (preloaded to 1)
pin class SYSTEM   P = 1: all unchanged (hold).
                   P = 0: ``mode = mode_in = 0``, highz kept
=================  ================================================

``iso`` is bit 0 of the CORE_CTRL field, sampled at that Update-IR: core-input
isolation follows test mode only when it is set, and changes only at Update-IR.

HighZ while masked: at a falling edge with ``mode = 0`` before it, other than
in Update-IR, ``highz`` takes ``(n is of pin class HIGHZ)`` in Exit1-IR,
Pause-IR and Exit2-IR, and 0 in every other state. Every Update-IR is entered
from Exit1-IR or Exit2-IR, whose falling edge comes first, and the IR shift
stage does not change between that edge and the one in Update-IR, so the
preload is the value that Update-IR would set; entering HIGHZ from system
logic then moves only Mode at the Update-IR edge. Leaving HIGHZ for system
logic drops Mode at Update-IR and HighZ at the next falling edge.

At the falling edge in Test-Logic-Reset: with ``persist = 0``,
``mode = mode_in = 0`` (HighZ follows at the next edge, masked); with
``persist = 1`` nothing changes.

ControlR preset. ``ctrl_reset_n`` (the gated Reset* of the article's Figure 6,
"CH-ControlR Reset*") is the end of a two-flop request pipeline:

::

    preset_req   <= Test-Logic-Reset and persist = 0     (set at once by TRST*/POR)
    preset_due   <= preset_req                           (cleared at once by TRST*/POR)
    ctrl_reset_n <= not preset_due                       (set, i.e. released, by TRST*/POR)

The preset lands at the second falling edge after a request: after Mode
(first edge) and HighZ (second edge) have fallen, never with them. A TAP that
spends one falling edge in Test-Logic-Reset still gets its preset, since the
pipeline carries the request on; TRST* and POR hold the first stage set and
the rest cleared, so the preset lands at the second falling edge after their
release even if the TAP leaves Test-Logic-Reset before its first falling
edge. HighZ has no asynchronous reset: the first falling edge after TRST* or
POR falls (during it, if TCK runs) clears it. It releases two falling edges after the TAP leaves
Test-Logic-Reset, at least two edges before the earliest Update-DR. With
persistence on no request is made, so a Test-Logic-Reset pass toggles none
of Mode, HighZ, ModeIn and ``ctrl_reset_n``.

Test mode for the system side (``sys_test_mode``) is ``mode``.

Sequencing at Update-IR (persistence off; ``->`` marks the falling edge
where a net moves, ``test_oe`` is the ControlR enable):

::

    into HIGHZ from system logic
      falling edge in    Shift-IR    Exit1-IR    Update-IR    Run-Test/Idle
      highz              0           0 -> 1      1            1
      mode               0           0           0 -> 1       1
      pad_oe             core_oe     core_oe     -> 0         0

    out of HIGHZ into BYPASS (or any system-class instruction)
      falling edge in    Exit1-IR    Update-IR   Run-Test/Idle or Select-DR-Scan
      mode               1           1 -> 0      0
      highz              1           1           1 -> 0
      pad_oe             0           -> core_oe  core_oe

Test-Logic-Reset with persistence off, from HIGHZ, one falling edge in
Test-Logic-Reset (k):

::

      falling edge       k (TLR)     k+1 (RTI)   k+2          k+3          k+4
      mode               1 -> 0      0           0            0            0
      highz              1           1 -> 0      0            0            0
      preset_req         0 -> 1      1 -> 0      0            0            0
      preset_due         0           0 -> 1      1 -> 0       0            0
      ctrl_reset_n       1           1           1 -> 0       0 -> 1       1
      ctrl_upd           u           u           -> PRESET    PRESET       PRESET
      pad_oe             -> core_oe  core_oe     core_oe      core_oe      core_oe

TRST* (or POR) at any instant, TAP then left in Test-Logic-Reset or taken to
Run-Test/Idle; falls 1 to 3 are the falling edges after TRST* is released
(with TCK running during TRST*, HighZ is already cleared at the first falling
edge inside it, and the other flops hold their reset values):

::

      event              TRST* low   fall 1      fall 2       fall 3
      persist            -> 0        0           0            0
      mode, mode_in      -> 0        0           0            0
      highz              kept        -> 0        0            0
      preset_req         -> 1        TLR         TLR          TLR
      preset_due         -> 0        -> 1        req          req
      ctrl_reset_n       -> 1        1           -> 0         not due
      pad_out, pad_oe    -> core     core        core         core

TRST* against a falling edge. TRST* and a falling TCK edge that moves a
pad-cell input (Update-IR, a BSR Update-DR, the edge after a DRIVE) are two
events. If TRST* falls within the cells' skew of such an edge, Mode falls as
the edge loads its new value, and the pad can show that value for up to the
skew before it takes system logic. Nothing in the block can order an
asynchronous TRST* against a TCK edge; a tester that asserts TRST* with TCK
stopped, some nanoseconds after the last falling edge, keeps the two apart.

Cells
-----

``vc_cell_mux2`` (``y = sel ? in1 : in0``) and ``vc_cell_and2b``
(``y = a AND NOT b_n``) wrap one library cell each, as vc_sync_2ff wraps the
synchronizers. With ``VC_LIB_CELLS`` defined (the layout flow defines it)
they instantiate the IHP SG13G2 cells ``sg13g2_mux2_1`` and
``sg13g2_nor2b_1`` (``Y = NOT (A OR NOT B_N)``, with ``A = b_n``,
``B_N = a``), which synthesis keeps as they are; otherwise (simulation, lint,
elaboration) they are the behavioural models above. A gate-level AND-OR mux
that synthesis would build instead has a static hazard exactly where it
matters here: a select change with both data inputs equal.

Read from the cells' transistor netlist in the library's CDL:

- ``sg13g2_mux2_1``: S drives an inverter (Sb); an internal node N is driven
  by two clocked inverters, A0 through PMOS (S, A0) in series and NMOS (A0,
  Sb) in series, A1 through PMOS (Sb, A1) and NMOS (A1, S); an output
  inverter drives X from N. Every pull-up path of N passes through a PMOS
  gated by A0 or A1, every pull-down path through an NMOS gated by A0 or A1.
  With A0 = A1 = 1 no pull-up path exists whatever S and Sb do, so N is held
  low or, for the inverter delay in which both branches are off, floats low:
  X stays 1. A0 = A1 = 0 likewise. A select change with equal data gives no
  pulse; with S steady one data input changing passes through the enabled
  branch as one transition, and the disabled branch has no path at all.
- ``sg13g2_nor2b_1``: an inverter on B_N and a static NOR2; one input change
  gives one transition.

What zero-delay simulation cannot show: the runt came from the arrival skew
between two flops' outputs at one cell, which a zero-delay model never has.
Simulation can check the sequencing rule (at most one cell input moves per
edge); the cell's behaviour for that one change is the argument above, from
its netlist, not from a simulation.

Boundary register
=================

Cells (the article's Figure 4 and Figure 5):

============  ==============  ===============================  =============================
cell          captures        update flop                      drives
============  ==============  ===============================  =============================
BC_1 input    pad_in[p]       no reset                         core_in[p] = MUX(mode_in,
                                                               pad_in[p], upd)
BC_1 output   core_out[p]     no reset                         pad_out[p] = MUX(mode,
                                                               core_out[p], upd)
ControlR      core_oe[g]      preset to CTRL_PRESET,           pad_oe[p in g] = MUX(mode,
                              asynchronously, while            core_oe[g], upd AND NOT highz)
                              ctrl_reset_n = 0
============  ==============  ===============================  =============================

Every MUX is a ``vc_cell_mux2`` and the HighZ gate a ``vc_cell_and2b``
(section `Persistence and pin control`_); a group's ``pad_oe`` is one cell
output fanned out to its pins.

Pin p belongs to group ``g = p / PINS_PER_CTRL``. Scan order, bit 0 nearest
TDO (shifted out first)::

    TDI -> [ControlR G-1 .. ControlR 0][output N-1 .. output 0][input N-1 .. input 0] -> TDO
    bit:     2N+G-1        2N            2N-1        N           N-1        0

- Capture-DR (rising edge) loads all cells when the BSR is selected
  (SAMPLE/PRELOAD, EXTEST). Shift-DR shifts them.
- Update-DR (falling edge) loads every update flop when the BSR is selected.
  With persistence on and the pins held, this is how a PRELOAD changes held
  pins: at that Update-DR and no other time.
- A DRIVE from the engine loads, at the falling edge, the output-cell update
  flops of the group's pins with ``data[k]`` for its k-th pin and the group's
  ControlR update flop with ``enable``. Input cells are untouched.
- Nothing else changes an update flop: no pin moves at Capture-DR, in
  Shift-DR or in any other state.

Pin-change rule. While a pin is under test control (``mode`` set; HighZ acts
only under Mode), ``pad_out`` and ``pad_oe`` change only at a falling edge in Update-IR or
Update-DR, at the falling edge after a DRIVE, at a falling edge in
Test-Logic-Reset with persistence off, and at TRST* or POR. A bound checker
asserts this. The DRIVE case is the one addition to the requirement that pins
change only at Update-IR or Update-DR: changing pins from a program is the
engine's purpose.

INIT_DATA register
==================

Selected by INIT_SETUP; it never touches the pins. Bit 0 nearest TDO.

=============  ==========  =====================================================
bits           name        meaning
=============  ==========  =====================================================
0              FIELD_WE    1: Update-DR writes FIELDS and ENTRY_PC
1              PROG_WE     1: Update-DR writes PROG_WORD at PROG_ADDR
8:2            PROG_ADDR   program address (7 bits; at or above CMD_DEPTH writes
                           nothing and sets the sticky ``addr_range`` flag)
24:9           PROG_WORD   program word
30:25          ENTRY_PC    where INIT_RUN starts
31+8i+7:31+8i  FIELD i     field i, i = 0 .. NUM_FIELDS-1
S+63:S         STATUS      ENGINE_STATUS, read-only (shifted-in value ignored);
                           S = 31 + 8 x NUM_FIELDS
=============  ==========  =====================================================

Capture-DR loads FIELD_WE = PROG_WE = 0, PROG_ADDR = the readback pointer,
PROG_WORD = the stored word at the readback pointer (0 if that word is not
loaded or the pointer is at or above CMD_DEPTH), ENTRY_PC, the fields' current
values and the status.

Update-DR always loads the readback pointer from PROG_ADDR (at the rising
edge that leaves Update-DR; nothing outside can tell it from the falling edge,
and it puts the pointer's synchronous Test-Logic-Reset clear on the same edge
kind), and at the falling edge: PROG_WE starts the write of one word (below)
or sets ``addr_range``; FIELD_WE loads every field and ENTRY_PC. One scan
writes at most one word; a scan cut short by TRST* (or POR) never reaches
Update-DR and writes nothing (by TMS, every path out of Capture-DR or
Shift-DR passes Update-DR).

Fields, default chip map:

=====  ================  =========  ==================================================
index  name              reset      meaning
=====  ================  =========  ==================================================
0      PLL_CTRL          01         bit 0 PLL enable
1      CLOCK_GATE        FF         one enable per clock domain
2      POWER_DOMAIN      FF         one enable per power domain
3      IO_BANK_LEVEL     00         I/O bank voltage selects
4      AMP_CTRL          00         amplifier control (mute, standby)
5      CONVERTER_CTRL    00         converter control
6      AC_RX_TEST        00         AC-receiver test setting
7      CORE_CTRL         00         bit 0: isolate core inputs under test control
=====  ================  =========  ==================================================

The fields' update stage is also written by SET_FIELD (at the falling edge
after the command). Fields and ENTRY_PC are reset asynchronously by TRST* and
POR to FIELD_RESET and 0; Test-Logic-Reset leaves them (the article's
"Ready-for-Test" state survives Test-Logic-Reset). The readback pointer is
reset synchronously in Test-Logic-Reset.

Program store (vc_prog_store): CMD_DEPTH x 16 flops behind a RAM wrapper,
one write port (falling edge), two combinational read ports (engine fetch,
readback). A valid bit per word is cleared by POR only; the words have no
reset. The store keeps its program across TRST* and Test-Logic-Reset. A
read of an unloaded word, or of an address at or above CMD_DEPTH, returns
valid = 0 and word 0.

Three-edge write. The write enable is a decode of TAP state that TRST* clears
asynchronously, so at a falling edge that TRST* cuts, each flop it enables
may or may not take its new value. The store therefore never writes a word
and marks it loaded on one edge; a loaded word is always a whole word:

::

      falling edge       k (Update-DR)        k+1 (Select-DR-Scan)   k+2 (Capture-DR)
      valid[a]           -> 0                 0                      -> 1
      staged a, word     -> PROG_ADDR, WORD   kept                   kept
      write_pending      -> 1                 -> 0                   0
      words[a]           old                  -> staged word         new
      commit_pending     0                    -> 1                   -> 0

``write_pending`` and ``commit_pending`` are cleared at once by TRST* and
POR; the staged address and word are datapath with no reset. What a TRST*
leaves, by where it lands (also when the word overwrites a loaded one):

=======================  ===============================================
TRST* lands              word at address a afterwards
=======================  ===============================================
before edge k            old word, old valid bit (no write starts)
at edge k                old whole word, loaded as before or unloaded
between k and k+1, or    unloaded (contents undefined, read as 0, an
at edge k+1              engine fetch is UNLOADED)
between k+1 and k+2      unloaded, new whole word stored
at edge k+2              new whole word, loaded or unloaded
after edge k+2           new word, loaded
=======================  ===============================================

The readback still sees the new word: the shortest path from Update-DR to
the next capture is Select-DR-Scan and Capture-DR, and the capture is the
rising edge after falling edge k+2, which has set the valid bit. The engine
cannot fetch before the Update-IR of INIT_RUN, at least five falling edges
after k. Two program writes are at least four falling edges apart (Update-DR
to Update-DR), so writes never overlap. Zero-delay simulation shows the
cases between edges; a TRST* inside an edge's setup and hold window, where
some flops take the new value and some do not, is covered by the table's
"at edge" rows only by this argument.

INIT_RUN engine
===============

Life cycle (all at rising TCK edges):

::

            TRST*/POR                 Update-IR of INIT_RUN (from any state)
   IDLE <------------- any             +--------------------------------+
    |                                   v                                |
    +-- Update-IR INIT_RUN --------> RUN <----> WAIT                      |
                                      |  \        |                       |
                   HALT / past end    |   error   |   Update-IR of another instruction,
                                      v     v     v   or Test-Logic-Reset
                                    DONE  ERROR   ABORTED

- Arm: at the rising edge in Update-IR when ``cur`` is INIT_RUN: state RUN,
  PC = ENTRY_PC, error, halt code, failing word, past-end flag, wait count
  and TCK count cleared. This also restarts a running program.
- Execute: at each rising edge in Run-Test/Idle while INIT_RUN is current
  and the state is RUN or WAIT, exactly one command (or one WAIT tick), and
  the TCK count increments (saturating at all ones). The rising edge that
  leaves Run-Test/Idle is one of them; the edges that execute a HALT or hit an
  error are counted.
- Pause: in any other TAP state nothing changes, a WAIT's count included.
- Abort: at the rising edge in Update-IR when ``cur`` is not INIT_RUN, or in
  Test-Logic-Reset, a RUN or WAIT state becomes ABORTED; everything else is
  kept for reading. DONE, ERROR and ABORTED are kept until the next arm.
- TRST* and POR reset the engine to IDLE with every status field zero,
  except ``rst_busy``, which reports a pulse that TRST* does not touch.
  A DRIVE, SET_FIELD or PULSE_RESET lands at the falling edge after the
  rising edge that executes it; a TRST* before that falling edge cancels the
  effect: no update-flop write, no field write, no IC_RESET request. A
  request made at an earlier falling edge stands (section
  `IC_RESET pulse generator`_).

The fetch is combinational from the store, so a command executes in the TCK
period it is fetched in, and a taken branch costs nothing. A straight-line
program of N commands with WAIT counts n_i finishes in N + sum(n_i) TCK in
Run-Test/Idle.

Command word, opcode in [15:13]:

=======  ===========  ===========================  ================  =====================================
opcode   command      operands                     reserved (0)      effect
=======  ===========  ===========================  ================  =====================================
000      HALT         [7:0] halt code              [12:8]            state DONE, halt code kept, PC kept
001      SET_FIELD    [12:9] field, [7:0] value    [8]               field written at the next falling edge
010      WAIT         [11:0] n                     [12]              occupies 1 + n TCK in Run-Test/Idle
011      DRIVE        [12:9] group, [8] enable,    data bits at and  group's update flops written at the
                      [7:0] data                   above the group   next falling edge
                                                   width
100      BRANCH       [12:7] pin, [6] expected,    none              if synchronized pad_in[pin] = expected
                      [5:0] target                                   then PC = target, else PC + 1
101      PULSE_RESET  -                            [12:0]            one IC_RESET request
110/111  (unknown)                                                   error BAD_OPCODE
=======  ===========  ===========================  ================  =====================================

DRIVE data bits at and above the group's pin count are reserved (only the
last group can be shorter); for a group index at or above NUM_GROUPS the
nominal PINS_PER_CTRL width applies, so a bad index with well-formed data
reports GROUP_RANGE.

WAIT n: the first tick decodes it; with n > 0 the state becomes WAIT with
the count n, each further tick decrements it, and the tick that takes it from
1 to 0 advances the PC. BRANCH samples ``pad_in`` through a two-flop TCK
synchronizer per pin (vc_sync_2ff); a pad must be stable for two rising edges
before the branch that reads it.

Advance: PC + 1, except after the word at CMD_DEPTH - 1, where the engine
stops in DONE with the ``past_end`` flag (an implicit HALT; PC stays at the
last word).

Errors, checked on every fetched word in this priority order:

====  ================  =====================================================
code  name              cause
====  ================  =====================================================
0     NONE
1     UNLOADED          the word's valid bit is clear, or PC >= CMD_DEPTH
2     BAD_OPCODE        opcode 110 or 111
3     RESERVED          a reserved bit is set
4     FIELD_RANGE       SET_FIELD field >= NUM_FIELDS
5     GROUP_RANGE       DRIVE group >= NUM_GROUPS
6     PIN_RANGE         BRANCH pin >= NUM_PINS
7     TARGET_RANGE      BRANCH target >= CMD_DEPTH (checked taken or not)
====  ================  =====================================================

An error stops the engine in ERROR with the code, the failing PC and the
failing word (0 for an unloaded word). The failing command has no effect: no
DRIVE, no field write, no pulse, so the pins stay exactly as they were, under
CLAMP behaviour, as long as INIT_RUN stays current.

ENGINE_STATUS (64 bits, bit 0 nearest TDO), captured at Capture-DR of
INIT_RUN and shown in the INIT_DATA status segment:

=======  ==========  =======================================================
bits     name        meaning
=======  ==========  =======================================================
2:0      state       0 IDLE, 1 RUN, 2 WAIT, 3 DONE, 4 ERROR, 5 ABORTED
6:3      error       error code
12:7     pc          current PC; failing PC in ERROR; the HALT's PC in DONE
20:13    halt_code   operand of the HALT that stopped the engine
36:21    fail_word   word that caused the error
37       past_end    the engine ran past the last word
38       addr_range  sticky: a program write at or above CMD_DEPTH (cleared
                     by TRST*/POR only)
39       rst_busy    an IC_RESET request is crossing or a pulse is running
59:40    tck_count   rising edges executed in Run-Test/Idle since the arm
63:60    reserved    0
=======  ==========  =======================================================

IR capture bits: ``engine_busy`` = state RUN or WAIT; ``engine_error`` =
state ERROR.

IC_RESET pulse generator
========================

::

    tck fall (Update-IR of IC_RESET, or the fall after PULSE_RESET)
          |
    req_toggle ---> [vc_sync_2ff] ---> seen ---> edge? ---> counter = RST_CYCLES,
    (POR only)       sys_clk                                ic_reset_n = 0
         ^                                                      |
         +-- ack <-[vc_sync_2ff_arst, tck rise]- ack toggle    v
                     (one sys edge after the pulse starts)  RST_CYCLES clocks low

- A request is the falling edge in Update-IR that makes IC_RESET current, or
  the falling edge after an engine PULSE_RESET. If no request is in flight
  (``req_toggle`` equals the synchronized acknowledge) the toggle flips at that
  edge; otherwise the request is kept pending and sent at the first falling
  edge after the acknowledge returns. Two requests are never folded into a
  double toggle.
- The sys side detects a change of the synchronized toggle, loads
  RST_CYCLES and holds ``ic_reset_n`` low, from a flop, for exactly
  RST_CYCLES sys_clk cycles. A request seen while a pulse runs reloads the
  counter: the pulse extends, is never cut.
- Latency: for a request that finds none in flight, ``ic_reset_n`` falls at
  the third sys_clk rising edge after the request's falling TCK edge at the
  latest (two synchronizer edges, one detect edge), whatever the phase. Every
  Update-IR of IC_RESET finds none in flight: two are an IR scan apart, ten
  TCK periods or more, longer than the acknowledge's round trip. A request
  kept pending is sent when the acknowledge returns and then takes the same
  three edges; while a pulse runs that costs nothing, but with RST_CYCLES
  shorter than the round trip (four sys_clk edges, then two rising TCK edges
  through the acknowledge synchronizer and the falling edge that sends the
  kept request) two requests in quick succession give two pulses, the second
  later than three edges after its request. The count assumes that the first
  synchronizer stage takes the new toggle at the first sys_clk edge after it;
  a toggle that lands inside that flop's setup/hold window may resolve to the
  old value and be taken one edge later (see Readings).
- The TCK-side request flops are reset by POR only, never by TRST*; the sys
  side resets synchronously from the POR reset synchronizer and never from its
  own output. POR ends a pulse (the chip is then in power-on reset anyway);
  TRST* never touches one.
- ``busy`` (status bit ``rst_busy``) = request pending or in flight, or the
  synchronized pulse-running flag. The acknowledge leaves the sys side one
  clock after ``ic_reset_n`` falls, so the returned pulse-running flag reaches
  TCK no later than the acknowledge and ``busy`` has no gap between the
  crossing and the pulse.
- The acknowledge and pulse-running synchronizers into TCK
  (vc_sync_2ff_arst) are clocked on rising TCK edges. They are reset
  asynchronously by POR to the values the sys side resets to (acknowledge 0,
  ``ic_reset_n`` 1), so after POR ``busy`` (status bit ``rst_busy``) is 0
  with TCK stopped. TRST* does not reset them: it touches neither the
  request nor the pulse.

System-clock crossings
======================

=========================  ====================================  ===============================
signal                     crossing                              note
=========================  ====================================  ===============================
ic_reset_n request         toggle + acknowledge (above)          merges, never drops
sys_persist                vc_sync_2ff                           level
sys_test_mode              vc_sync_2ff                           level (``mode``)
sys_fields                 vc_bus_sync (req/ack handshake)       all fields change on one sys
                           with a source-reset path              edge; a change while a
                                                                 transfer runs is sent next;
                                                                 follows TRST* with TCK stopped
engine BRANCH pads         vc_sync_2ff per pin, in TCK           BSR capture of pads is not
                                                                 synchronized (as usual)
=========================  ====================================  ===============================

The bus synchronizer's source side samples the fields on rising TCK edges,
so a field change written by a scan or SET_FIELD reaches sys_fields only while
TCK runs (testers keep TCK running in Run-Test/Idle). The fields' TRST*
reset reaches it without TCK.

Field crossing (vc_bus_sync), in order:

- Source, rising TCK: when no transfer is in flight (request toggle equal to
  the synchronized acknowledge) and the fields differ from the hold register,
  the hold register loads them and the request toggles. The request toggle
  and the acknowledge synchronizer (vc_sync_2ff_arst) are reset by POR only.
  The hold register is reset asynchronously to FIELD_RESET by ``tck_rst_n``,
  with the fields (source-value reset, ``src_data_arst_n``).
- Destination, sys_clk: the request passes a vc_sync_2ff. At an edge where it
  differs from the acknowledge and no word is being checked, the destination
  takes the hold register into a candidate register; the candidate goes to
  sys_fields, and the acknowledge toggles, three sys_clk edges later. All
  fields change on that one edge.
- Latency: with the source idle, a field change is sampled at the next
  rising TCK edge and shown at the sixth sys_clk edge after it (two
  synchronizer edges, the edge that takes the candidate, three check edges).
  If a transfer is in flight, the change waits for its acknowledge (two
  rising TCK edges to synchronize it, sampled at the third). Worst case in
  zero-delay simulation: 12 sys_clk edges plus 3 rising TCK edges after the
  change, counted one clock after the other; each synchronizer whose first
  stage resolves late adds one edge of its clock (14 plus 4).
- Source-reset path: ``tck_rst_n`` enters sys_clk through a vc_reset_sync
  (asserts at once, releases two edges after TRST* rises) and a vc_sync_2ff,
  giving ``src_live``, low from at most three sys_clk edges after TRST*
  falls until at least four after it rises. While it is low, sys_fields
  loads FIELD_RESET as one word at each edge, and no candidate is taken or
  presented; a candidate being checked is dropped and its request is taken
  again when ``src_live`` rises.

Why this carries only whole values at any instant of TRST*:

- The hold register changes only while no transfer is in flight, except at
  TRST*, when it goes to FIELD_RESET at once. A mixed word the source samples
  at a rising edge that TRST* cuts is overwritten by that reset; after TRST*
  the hold register is FIELD_RESET or a later whole field value.
- A candidate taken at the edge where TRST* changes the hold register may be
  mixed; ``src_live`` is low at the third edge after it at the latest (the
  first vc_sync_2ff stage may resolve late once), so it is dropped, never
  presented. A candidate taken earlier is a whole field value from before
  TRST*, presented before FIELD_RESET or dropped.
- The acknowledge is given only when a candidate is presented, so a request
  the destination drops stays pending and the source keeps the hold register:
  no word is lost, whatever the clock ratio. A request in flight at TRST* is
  presented after ``src_live`` rises with the hold register's value then,
  FIELD_RESET or later, so no stale word follows FIELD_RESET.
- The request toggle stays POR-only: a TRST* neither fakes nor cancels a
  transfer, and the IC_RESET request flops are untouched by all this.

::

      TRST* at t0 while a word W crosses, TCK stopped, released at t1
      sys_clk edge       e (near t0)   e+1        e+2         e+3        ...  >= 4 after t1   +4
      hold register      W -> RESET    RESET      RESET       RESET           RESET          RESET
      src_live           1             1 or 0     1 or 0      0               -> 1           1
      candidate          mixed or W    (dropped at the first edge src_live is low)
      sys_fields         old           old        old/RESET   RESET           RESET          RESET
      request W          pending       pending    pending     pending         taken again    -> RESET, ack

What zero-delay simulation cannot show: a TRST* inside a flop's setup and
hold window, where some bits take the new value and some do not; the
argument above covers it. TRST* and POR are assumed at least the cells'
minimum reset pulse width.

Reset scheme
============

``tck_rst_n`` = TRST* AND POR. Asynchronous reset is used only where the
state must be right with TCK stopped:

=================================  ============  =====================================================
flops                              reset         why asynchronous
=================================  ============  =====================================================
TAP state, IR update stage         tck_rst_n     1149.1: TRST* puts the TAP in Test-Logic-Reset
                                                 with no TCK edge
persistence, Mode, ModeIn          tck_rst_n     pins back on system logic at TRST*/POR, TCK stopped
ControlR preset request            tck_rst_n     first stage set, second cleared: the preset lands
(preset_req, preset_due)                         at the second falling edge after TRST*/POR is
                                                 released, with Mode already low
gated Reset* (ctrl_reset_n)        tck_rst_n     set (released): the preset waits for that edge;
                                                 releasing a preset changes no update value, so
                                                 this moves no pad
HighZ                              none          cleared at the first falling edge after TRST*/POR
                                                 falls (during it if TCK runs),
                                                 masked by Mode = 0; an asynchronous clear would
                                                 fall with Mode, two inputs of the pad-enable path
                                                 at once (unknown after POR until TCK runs, masked)
ControlR update flops              ctrl_reset_n  the article's Figure 5 preset, from a flop
engine control and status, the     tck_rst_n     TRST* aborts a program with TCK stopped and
registered DRIVE, SET_FIELD and                  cancels an effect that has not yet landed
PULSE_RESET
INIT_DATA fields, ENTRY_PC,        tck_rst_n     TRST* and POR restore the reset configuration
addr_range flag                                  with TCK stopped
program write pending flags        tck_rst_n     TRST* cancels a write in progress: a loaded word
(write_pending, commit_pending)                  is always a whole word
field hold register (bus-sync      tck_rst_n     follows the fields' reset at once, so no mixed or
source)                                          stale word is sent after TRST*
field source-reset path            tck_rst_n     vc_reset_sync in sys_clk: sys_fields follows TRST*
                                                 with TCK stopped
TDO, TDO enable                    tck_rst_n     TDO driver off from power-up
program valid bits                 por_n         the program survives TRST*
IC_RESET request, pending flag,    por_n         seen by sys_clk: a TRST* must not fake or cancel
bus-sync request toggle                          a request or a transfer
acknowledge and pulse-running      por_n         vc_sync_2ff_arst, to the sys side's reset values
synchronizers (vc_rstgen), bus-                  (0, and ic_reset_n 1): ``rst_busy`` and "in
sync acknowledge synchronizer                    flight" are defined after POR with TCK stopped
vc_reset_sync flop pair            por_n         the sys_clk domain enters reset with sys_clk
                                                 stopped
=================================  ============  =====================================================

Every other control flop resets synchronously: in the TCK domain from the
Test-Logic-Reset decode (the readback pointer), in the sys_clk domain from
``sys_rst_n``, the output of vc_reset_sync on por_n. Shift stages, BC_1
update flops, the store's words, the staged program address and word, and
the pad synchronizers are datapath and have no reset.

Reset-domain crossings. TRST* is asynchronous to TCK and to sys_clk, so at
the edge it cuts, each flop that a TRST*-cleared enable or a TRST*-reset
value feeds may or may not take its new value. The three places where that
could have left a wrong value are built so that it cannot: the pad controls
change one cell input per event (section `Persistence and pin control`_),
the program store writes a word in three edges (section
`INIT_DATA register`_), and the field crossing drops any word taken near a
TRST* and re-sends (section `System-clock crossings`_).

Targets
=======

=======================================================  ==========================================
target (from the statement of work)                      measured by
=======================================================  ==========================================
pins change only at Update-IR or Update-DR (and after    bound pin-change checker, every test
a DRIVE, above)                                          (``make test``)
IC_RESET reaches its pin within three system clocks      vc_rstgen unit test and top test
of Update-IR                                             (``make test``)
a 64-command program finishes within 64 TCK plus its     top test, TCK counted by the testbench
wait counts                                              (``make test``)
zero toggles of Mode, HighZ, ModeIn or gated Reset*      toggle-count checker over all random runs
across Test-Logic-Reset passes with persistence on       (``make test``)
TCK 25 MHz, sys_clk 50 MHz on IHP SG13G2                 ``make pnr``
=======================================================  ==========================================

Readings
========

Table 1 columns. As printed, the article's Table 1 puts "no pins seized, they
stay on system logic" under *persistence on* for IDCODE/USERCODE and BYPASS,
and "pins latched to the boundary register" under *persistence off*. The text
says the opposite: CLAMP_HOLD exists so that BYPASS or IDCODE, loaded by
Test-Logic-Reset, do *not* release the pins, and without persistence those
instructions return the pins to system logic as 1149.1 always did. The same
inversion shows in the SAMPLE, PRELOAD and INIT_SETUP rows. This block reads
the two columns as swapped for all those rows; the instruction table above is
that reading.

HIGHZ. Table 1's "all pins HIGH" for HIGHZ reads as "all pins high-Z", as in
the other column and the RUNBIST row. "Hold" keeps HIGHZ too: after HIGHZ with
persistence on, a Test-Logic-Reset leaves the drivers off, since otherwise a
Test-Logic-Reset pass would change pins.

SAMPLE/PRELOAD under persistence. This block has the combined 2001
SAMPLE/PRELOAD, so Table 1's permission rows 8.6f and 8.7f collapse into one:
with persistence on, SAMPLE/PRELOAD keeps the held pins, captures as SAMPLE,
and its Update-DR loads the update stage, so the held pins take the preloaded
vector at that Update-DR. This is what makes the article's
PRELOAD-between-two-EXTESTs sequence safe.

CLAMP_RELEASE without a prior hold. Table 1 says it "should not be paired
without CLAMP_HOLD, but if it is, the pins are latched until CLAMP_RELEASE is
replaced by another non-test instruction". So it behaves as CLAMP: BYPASS
selected, pins BSR-driven, persistence stays off; the next non-test
instruction or Test-Logic-Reset returns the pins to system logic.

IC_RESET. Its pins behave as under CLAMP (Table 1), so the board restart is
CLAMP_RELEASE, IC_RESET, then a non-test instruction or Test-Logic-Reset: the
pins stay clamped while the chip's reset pulses and return to system logic
only afterwards.

INIT_RUN. Pins behave as under CLAMP (the article, section on INIT_SETUP and
INIT_RUN); DRIVE changes the update stage that CLAMP drives, which is how the
program parks the pins.

IC_RESET latency. "Within three system clocks of Update-IR" is counted from
the falling TCK edge in Update-IR, where IC_RESET becomes current and the pins
clamp, to the sys_clk rising edge that drives ``ic_reset_n`` low. Launching
the request earlier, at the rising edge that enters Update-IR, would gain half
a TCK period but could start the chip's reset before the pins clamp when
sys_clk runs faster than twice TCK, so the block does not. The bound of three
edges is what simulation measures; a metastable first-stage capture can add
one edge in silicon, the usual uncertainty of a two-flop synchronizer.

HighZ under Mode. HighZ gates only the test-side enable in front of the Mode
mux, not the pad enable after it, so "all drivers off" is Mode and HighZ
together. The pads behave as the instruction table
says at every Update-IR; the internal HighZ net is preloaded before Mode rises
and cleared after Mode falls, edges where it is masked. A Mode or HighZ toggle
count across Test-Logic-Reset with persistence on is unaffected: with
persistence on Mode is 1, and HighZ moves only at Update-IR.

ControlR preset timing. "Reset* presets ControlR in Test-Logic-Reset" is read
as: requested at each falling edge in Test-Logic-Reset with persistence off,
applied two falling edges later. Under Mode = 0 the ControlR update value
reaches no pad, and the next Update-DR or DRIVE comes later still, so no pad
can tell the two readings apart.

sys_fields after TRST*. The chip sees the fields' TRST* reset within a few
sys_clk cycles even with TCK stopped (section `System-clock crossings`_); the
IR, persistence and pins reset at once, asynchronously, as before.

Limits. NUM_GROUPS is at most 16 and NUM_FIELDS at most 16, the reach of the
4-bit indices in DRIVE and SET_FIELD.

Verification plan
=================

- Unit tests per unit, written from this specification by engineers other
  than the unit's designer, against reference models in ``tb/common``.
- Top-level tests through the flat ports only, with the JTAG bus-functional
  model, the board model (regulator with trip timer, amplifier mute glitch
  log, converter reset) and the reference model of TAP, persistence, pins,
  boundary register, INIT_DATA and engine; a scoreboard compares every scan's
  TDO data, every pad after every update, the status and the timing.
- Random runs on fixed seeds, random initial state of every flop, assertions
  on, a cycle watchdog in every test.
- Bound checker modules hold the SVA: TAP state legal, TDO enable only in
  shift states, the pin-change rule, the hold rule and the toggle count, one
  engine command per Run-Test/Idle TCK, handshakes and the pulse width.
- OpenOCD drives the same scans into the Verilator model over
  remote_bitbang (loopback only), as an independent peer.
- Required corner cases: PRELOAD between two EXTEST runs (with hold: no mute
  glitch, no regulator trip; without: the board model records the failure);
  Test-Logic-Reset with the hold on, then IDCODE; TRST* in Shift-DR
  mid-program; CLAMP_RELEASE then IC_RESET as the board-restart ending.

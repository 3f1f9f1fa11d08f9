==========================================
vc_mbist: RUNBIST memory BIST controller
==========================================

vc_mbist is an at-speed memory built-in self-test of the audio sample SRAM.
The IEEE 1149.1 RUNBIST instruction starts it through vestige_clamp's
extension port (the core can start it too, for power-on self-test); the
result and a full diagnosis are read back by scan. The block contains the
SRAM (the project's RAM wrapper around the IHP SG13G2 single-port macro with
a BIST port) and gives the core its functional port, so it is usable alone.

The BIST drives the macro's own BIST port and its enable A_BIST_EN: the
functional port is never muxed by this block.

The reference article is "Working around the problems caused by JTAG testing:
a study of the problem" (*the article*); its Table 1 gives the two RUNBIST pin
behaviours. The march tests come from A. J. van de Goor, "Testing
Semiconductor Memories: Theory and Practice" (MATS+, March C-, the fault
models and their detection conditions), S. Hamdioui, A. J. van de Goor and
M. Rodgers, "March SS: A Test for All Static Simple RAM Faults" (March SS),
and A. J. van de Goor and I. B. S. Tlili, "March Tests for Word-Oriented
Memories" (data backgrounds). Section `Readings`_ records how they were read.

.. contents::
   :local:
   :depth: 1

Block diagram
=============

::

   tck trst_n por_n  ext_* (vestige_clamp extension port)          sys_clk   core_start
     |    |     |      |                                              |          |
   +-v----v-----v------v------------------+      req_if        +-----v----------v-------+
   | u_runbist (TCK)                      |  start/abort       | u_ctrl (sys_clk)       |
   |  RUNBIST FSM, request toggles,       |  toggles, acks;    |  request sync, setup   |
   |  RUNBIST result register (64),       |  setup hold (held  |  snapshot and check,   |
   |  setup hold register (161)           |  from the start to |  run FSM, status,      |
   |                                      |  its acceptance)   |  bist_active/done/pass |
   |                                      |<==================>|                        |
   +------------------^-------------------+                    +---+---------------^----+
                      | setup update stage                         | run_if        | fail
   +------------------+-------------------+                        |               | summary
   | u_setup (TCK)                        |                        |               |
   |  MBIST_SETUP register: setup update  |                        |               |
   |  stage, diagnosis capture            |                        |               |
   +--------------------------------------+                    +---v---------+     |
          ^ status + diagnosis (TCK copy)                      | u_seq       |     |
          |                                                    |  march seq, |     |
   +------+-------------------------------+                    |  u_addr_gen |     |
   | u_status_sync: vc_bus_sync           |<---- status +      |  u_data_gen |     |
   |  sys_clk -> TCK, held while crossing |      diagnosis     +--+------+---+     |
   +--------------------------------------+                       |      | tag_if  |
                                                        mem_if    |  +---v------+  |
   sram_* (core functional port) ---------------+   (BIST port)   |  | u_cmp    |  |
                                                |                 |  | 2-stage  |  |
                                     +----------v-----------------v+ +---+------+  |
                                     | u_sram: vc_sram_1p           |     | fail_if |
                                     |  IHP macro (or u_model)      |---->+-----v---+--+
                                     |  A_DOUT to core and u_cmp    |     | u_diag     |
                                     +------------------------------+     | count, map,|
                                                                          | first fail |
                                                                          +------------+

Parameters
==========

=========  =========  ===================================  ==========================================
parameter  default    legal                                meaning
=========  =========  ===================================  ==========================================
WORDS      1024       power of two, 16 .. 4096             SRAM words
WIDTH      32         8 .. 64                              SRAM word width
ADDR_W     derived    log2(WORDS)                          address width
NUM_BG     derived    1 + ceil(log2(WIDTH)), at most 7     data backgrounds (6 at WIDTH = 32)
=========  =========  ===================================  ==========================================

The wrapper without ``VC_SRAM_MODEL`` accepts only the sizes of the IHP
single-port macro family with bit mask and BIST port (64x64; 256 x 8, 16,
32, 48, 64; 512 x 8, 16, 32, 64; 1024 x 8, 16, 32, 64; 2048x64; 4096 x 8,
16); any other size stops elaboration with a message. The behavioural model
(``VC_SRAM_MODEL``, simulation only) takes every legal size. Every legality
rule is checked at elaboration.

Ports of the top
================

All ports are flat. TCK-domain reset values hold while TRST* or POR is low;
sys_clk-domain values from the first sys_clk edge after POR is asserted
(the SRAM's BIST enables at once, see `Reset scheme`_).

=====================  ====  ========  =========  ==========================================
port                   dir   width     domain     reset value / meaning
=====================  ====  ========  =========  ==========================================
tck                    in    1         -          test clock, 25 MHz
trst_n                 in    1         async      TAP reset, active low
por_n                  in    1         async      power-on reset, active low
ext_select             in    2         tck        [0] RUNBIST current, [1] MBIST_SETUP current
ext_tdi                in    1         tck rise   serial data into the selected DR
ext_capture_dr         in    1         tck        TAP in Capture-DR
ext_shift_dr           in    1         tck        TAP in Shift-DR
ext_update_dr          in    1         tck        TAP in Update-DR
ext_run_test_idle      in    1         tck        TAP in Run-Test/Idle
ext_test_logic_reset   in    1         tck        TAP in Test-Logic-Reset
ext_tdo                out   2         tck rise   bit 0 of each DR's shift stage, from a
                                                  rising-edge flop (no reset, datapath)
sys_clk                in    1         -          system clock, 50 MHz; also the SRAM's clock
core_start             in    1         sys_clk    a 0 to 1 change starts the power-on test
                                                  (served after a run in progress)
bist_active            out   1         sys_clk    0; 1 while the BIST owns the SRAM
bist_done              out   1         sys_clk    0; 1 once the last accepted run has ended
                                                  and no core start waits
bist_pass              out   1         sys_clk    0; 1 with bist_done when that run passed
sram_men               in    1         sys_clk    functional port: memory enable
sram_wen               in    1         sys_clk    functional port: write enable
sram_ren               in    1         sys_clk    functional port: read enable
sram_addr              in    ADDR_W    sys_clk    functional port: address
sram_din               in    WIDTH     sys_clk    functional port: write data
sram_bm                in    WIDTH     sys_clk    functional port: write bit mask (1 = write)
sram_dout              out   WIDTH     sys_clk    the macro's A_DOUT (no reset; during a BIST
                                                  run it shows the BIST's reads)
=====================  ====  ========  =========  ==========================================

Every output except ``sram_dout`` (the macro's own output) and ``ext_tdo``
(a shift-stage flop) comes straight from a control flop.

Integration with vestige_clamp: ``EXT_COUNT = 2``, extension 0 is RUNBIST,
extension 1 is MBIST_SETUP (for instance ``EXT_OPCODES = {5'b10001,
5'b10000}``). ``EXT_PIN_CLASS`` of RUNBIST is ``PIN_HIGHZ`` (the article's
Table 1 row "RUNBIST with HIGHZ output behaviour") or ``PIN_BSR`` (row "RUNBIST
with CLAMP output behaviour"); MBIST_SETUP is ``PIN_SYSTEM``, like
INIT_SETUP. The block never looks at the pin class: its result does not
depend on the pins or on system state.

The ``ext_*`` inputs are decodes in vestige_clamp; this block samples them
only at TCK edges (rising, except the setup update at the falling edge in
Update-DR) and never uses one as a clock or reset.

Core contract: while ``bist_active`` is 1 the core keeps ``sram_men`` low.
The block raises A_BIST_EN two sys_clk edges after ``bist_active`` and drops
``bist_active`` one edge after A_BIST_EN, so a core that registers its SRAM
enables with ``bist_active`` as a qualifier meets the datasheet's rule of no
access in the cycle before and after A_BIST_EN changes. While A_BIST_EN is 1
the macro ignores the functional port.

Units and interfaces
====================

==================  ========  ================================================================
module (instance)   clock     role
==================  ========  ================================================================
vc_mbist_pkg        -         encodings, field layouts, built-in algorithm tables, error codes
vc_mbist_runbist    tck       RUNBIST FSM, start/abort request toggles, RUNBIST result register
(u_runbist)                   and its shift stage, setup hold register
vc_mbist_setup_reg  tck       MBIST_SETUP shift stage, setup update stage, diagnosis capture
(u_setup)
vc_mbist_ctrl       sys_clk   request synchronizers and acknowledges, TAP-reset catcher, setup
(u_ctrl)                      snapshot and legality check, run FSM, status, system outputs
vc_mbist_seq        sys_clk   march sequencer: background, element, operation and pause
(u_seq)                       counters; BIST port output flops; read tags
vc_mbist_addr_gen   sys_clk   address counter, up or down, first/last detection
(u_seq.u_addr_gen)
vc_mbist_data_gen   -         background and pattern function (combinational); one in the
(u_seq.u_data_gen,            sequencer for write data, one in the comparator for expected
u_cmp.u_data_gen)             words (the sequencer makes the write masks itself)
vc_mbist_cmp        sys_clk   pipelined comparator: read word registered, compared next cycle
(u_cmp)
vc_mbist_diag       sys_clk   fail count, fail map, first-fail record
(u_diag)
vc_bus_sync         sys, tck  status and diagnosis into TCK (rtl/common)
(u_status_sync)
vc_sram_1p          sys_clk   RAM wrapper: the IHP macro, or ``u_model`` under VC_SRAM_MODEL
(u_sram)
vc_sync_2ff,        -         common synchronizers (rtl/common)
vc_sync_2ff_arst,
vc_reset_sync
==================  ========  ================================================================

Interfaces (modports in brackets):

``vc_mbist_req_if`` (``tck``, ``sys``)
    ``start_req``, ``abort_req`` (TCK toggles, POR reset), ``start_ack``,
    ``abort_ack`` (sys_clk toggles). Raw cross-domain wires: every receiver
    synchronizes them.

``vc_mbist_run_if`` (``ctrl``, ``seq``)
    ``start`` (one cycle, the cycle before the first access), ``stop``
    (abort or stop-on-fail, combinational: no access is launched at the next
    edge), ``cfg`` (the snapshot, ``setup_t``), ``busy`` (sequencer active or
    pausing; it falls at the edge that launches the last access).

``vc_mbist_mem_if`` (``ctrl``, ``seq``, ``cmp``, ``sram``)
    ``bist_en`` (flop in u_ctrl), ``men``, ``wen``, ``ren``, ``addr``,
    ``din``, ``bm`` (flops in u_seq), ``dout`` (the macro's A_DOUT).

``vc_mbist_tag_if`` (``seq``, ``cmp``)
    per launched access, registered with it: ``valid`` (a read),
    ``xsel`` (expected pattern), ``bg``, ``elem``, ``op``, ``addr``, ``mask_phase``.

``vc_mbist_fail_if`` (``cmp``, ``diag``)
    ``fail`` (a registered mismatch), ``syndrome`` (expected XOR read),
    ``expected``, and the read's context (``addr``, ``elem``, ``op``, ``bg``,
    ``mask_phase``).

Plain ports carry the rest: the ``ext_*`` bits into u_runbist and u_setup,
the setup update stage (``setup_tck``) into u_runbist, the setup hold
register (``setup_hold``) into u_ctrl, the status word from u_ctrl and the
TCK copy (``status_tck``, ``diag_tck``) back, the address and data
generators' ports inside u_seq and u_cmp, and the resets ``tck_rst_n``,
``sys_rst_n`` and ``tck_por_rst_n`` made in the top.

Names for bound checkers: ``u_runbist.state`` (``rb_state_e``: RB_IDLE,
RB_ARMED, RB_RUNNING), ``u_runbist.start_req``, ``u_runbist.abort_req``,
``u_runbist.start_ack_tck``, ``u_runbist.abort_ack_tck``,
``u_runbist.result_q``, ``u_runbist.setup_hold_q``; ``u_setup.setup_q``;
``u_ctrl.state`` (``ctrl_state_e``: CT_IDLE, CT_CHECK, CT_ACQUIRE, CT_QUIET,
CT_ENABLE, CT_RUN, CT_DRAIN, CT_DISABLE, CT_RELEASE, CT_FINISH),
``u_ctrl.start_ack``, ``u_ctrl.abort_ack``, ``u_ctrl.tap_reset_sys``,
``u_ctrl.start_void_q`` (the pending TAP start met an abort or a TAP reset),
``u_ctrl.core_pending_q`` (a core start waits), ``u_ctrl.cfg_q``,
``u_ctrl.status``; ``u_seq.bg_q``, ``u_seq.elem_q``, ``u_seq.op_q``,
``u_seq.pausing_q`` (1 before each of the P x 256 idle edges of a pause),
``u_seq.pause_q`` (idle edges still to go after the next one: 0 before the
last), ``u_seq.active_q``, ``u_seq.u_addr_gen.addr_q``; ``u_cmp.rd_q``,
``u_cmp.fail_q``; ``u_diag.fail_count_q``, ``u_diag.fail_map_q``; and the
interface instances ``req_bus``, ``run_bus``, ``mem_bus``, ``tag_bus``,
``fail_bus`` in the top.

TCK side
========

Timing follows vestige_clamp: capture and shift at the rising edge with the
DR's ``ext_select`` bit set, the setup update stage at the falling edge in
Update-DR with ``ext_select[1]`` set, and the RUNBIST FSM at rising edges.
Shift: TDI into the most significant bit, bit 0 to ``ext_tdo``. Bit 0 of
each register is the first out.

RUNBIST result register (64 bits)
---------------------------------

Read-only: Capture-DR loads the result; shifted-in bits and Update-DR do
nothing. The same 64-bit *status word* layout is the STATUS block of
MBIST_SETUP.

=======  ==============  ========================================================
bits     field           meaning
=======  ==============  ========================================================
0        DONE            the run has ended (passed, failed, refused or aborted)
1        PASS            1 only with DONE, ABORTED = 0, ERROR = 0, FAIL_COUNT = 0
2        ABORTED         the run was aborted (instruction change, Test-Logic-Reset,
                         TRST*, POR), or its result was overwritten by a core run
                         before it reached TCK (`RUNBIST FSM`_); never with PASS
3        RUNNING         started, no end seen yet (also with sys_clk stopped)
7:4      ERROR           error code of a refused setup (table `Error codes`_)
23:8     FAIL_COUNT      failing reads, saturating at 65535
39:24    FF_ADDR         first failing read: word address (zero-extended)
42:40    FF_ELEMENT      first failing read: march element (0 .. 7)
45:43    FF_OP           first failing read: operation within the element (0 .. 5)
48:46    FF_BG           first failing read: background index
49       FF_MASK_CHECK   first failing read was in the write-mask check
52:50    ALGORITHM       the run's algorithm code
53       SOURCE          1: started by RUNBIST, 0: by core_start
54       TAG             ``start_ack`` after acceptance: the start toggle a TAP run
                         answered (a core run keeps the previous value)
63:55    0
=======  ==============  ========================================================

The FF_* fields are 0 while FAIL_COUNT is 0.

The result register is a TCK-side copy, ``result_q``, written by the RUNBIST
FSM:

==========================  =========================================================
when                        ``result_q``
==========================  =========================================================
TRST* or POR                ABORTED = 1, every other field 0
run started (RTI edge)      RUNNING = 1, SOURCE = 1, TAG = new toggle value, ALGORITHM
                            = setup update stage's (the hold register loads the whole
                            update stage at the same edge), every other field 0
abort while RB_RUNNING      DONE = 1, ABORTED = 1, RUNNING = 0 (rest kept)
status of this run arrives  the status word, copied whole (DONE = 1 in it)
a core run's status with    DONE = 1, ABORTED = 1, RUNNING = 0 (rest kept): this run
this start's TAG arrives    ended and a core run followed before its final word crossed
==========================  =========================================================

It is kept until the next start, so a result (an abort included) can be
read after reloading RUNBIST by Update-IR, Select-DR-Scan, Capture-DR without
passing Run-Test/Idle.

.. _RUNBIST FSM:

RUNBIST FSM (rising edges; ``sel_q`` is ``ext_select[0]`` one edge late)
--------------------------------------------------------------------------

::

            TRST*/POR
   RB_IDLE <--------- any
     ^  ^                        ext_select[0] & !sel_q (from any state)
     |  |   select lost  +---------------------------------+
     |  +------------- RB_ARMED <--------------------------+
     |                    | RTI & ext_select[0] & crossing free: start_req toggles
     |                    v
     +---------------- RB_RUNNING
       select lost or Test-Logic-Reset: abort_req toggles, result aborted
       status with TAG = start_req and SOURCE = 1, DONE = 1: result copied
       status with TAG = start_req and SOURCE = 0: result aborted (lost)

- *Arm*: RUNBIST becomes current (``ext_select[0]`` seen rising). This is the
  only arming event: the extension port has no Update-IR strobe, so reloading
  RUNBIST while it is current neither restarts nor aborts (`Readings`_).
- *Start*: the first rising edge in Run-Test/Idle in RB_ARMED at which the
  crossing is free: ``start_req == start_ack_tck``, ``abort_req ==
  abort_ack_tck``, and the status copy shows the last start's acknowledge
  (``status_tck`` TAG ``== start_req``). After a completed run it is free;
  after an abort it is free once the sys_clk side has acknowledged both
  requests and the status word of that acknowledge has crossed (about 7 TCK
  after the acceptance, which for a start queued behind a core run or
  stalled by a stopped sys_clk comes later), otherwise the start waits for a
  later Run-Test/Idle edge. The same edge loads the setup hold register
  from the update stage (`Crossings`_).
- *Abort*: in RB_RUNNING, ``ext_select[0] = 0`` (another instruction is
  current: Update-IR) or ``ext_test_logic_reset = 1``. In RB_ARMED the same
  returns to RB_IDLE without a request. TRST* and POR reset the FSM and
  ``result_q`` asynchronously; the sys_clk side sees them through its
  TAP-reset catcher (`Crossings`_).
- If the status of the run arrives at the same edge as an abort condition,
  the run had already ended: the status is copied and no abort is requested.
- *Lost result*: a core run keeps TAG, so a status copy with this start's
  TAG and SOURCE = 0 means this run has ended and a core run was accepted
  before its final word crossed (the synchronizer carries the latest word;
  `Readings`_, Concurrent starts). The result reads DONE = 1, ABORTED = 1:
  never a pass, never a wait without end.
- RB_IDLE after a run keeps the result; further Run-Test/Idle visits do
  nothing.
- A start that met an abort while it was pending, queued behind a core run,
  is accepted (as aborted) only when that core run ends, so a new start
  after that abort waits until then; RUNBIST reads the abort meanwhile.

Which DONE belongs to the current start. The status word's TAG is
``start_ack`` (sys_clk side), which changes only when u_ctrl accepts a TAP
start, and every TAP start is accepted (one met by an abort or a TAP reset
as an aborted run, `Run FSM (u_ctrl)`_). The status synchronizer shows
words in the order u_ctrl made them. Call the starts 1, 2, ... and let
start k set ``start_req`` to v. Start k is issued only once the status copy
shows TAG = !v, from a word made after start k - 1 was accepted (by
induction; after POR both sides are 0). u_ctrl keeps TAG = !v until it
accepts start k, so every later copy with TAG = v was made after that
acceptance; and start k + 1 cannot be issued before RB_RUNNING of start k
ends. So while the FSM waits for start k, a copy with TAG = v and SOURCE = 1
is a word of run k (u_ctrl clears DONE at the acceptance edge, the same
edge that toggles TAG), and DONE in it is run k's end. This holds for every
interleaving of start, abort, TRST*, POR and sys_clk stops: an abort or a
TRST* never removes a start from the sequence (the sys_clk side still
accepts it, as aborted), a stopped sys_clk only delays the words, and POR
resets both sides together. With the FSM in RB_ARMED or RB_IDLE no copy is
taken.

MBIST_SETUP register (161 + 64 + 3 x WIDTH bits, 321 at WIDTH = 32)
-------------------------------------------------------------------

Capture-DR loads the setup update stage (readback) and the diagnosis (the
TCK copy of the status and diagnosis of the last run of either source);
Update-DR loads bits 160:0 into the setup update stage; bits from 161 up are
read-only. The update stage is reset asynchronously by TRST* and POR to the
reset values below, the default RUNBIST test. Before the first run, STATUS
reads ALGORITHM = 1 and every other field 0, and FF_EXPECTED, FF_READ and
FAIL_MAP read 0: the sys_clk side's word after POR. Until that word has
crossed (a few clocks of each domain after POR, with both clocks running)
every bit from 161 up reads 0. TRST* changes none of them.

=================  ==============  ======================  ================================
bits               field           reset                   meaning
=================  ==============  ======================  ================================
2:0                ALGORITHM       1                       0 MATS+, 1 March C-, 2 March SS,
                                                           3 user, 4 .. 7 refused
10:3               BG_ENABLE       NUM_BG ones (0x3F)      bit k enables background k
11                 WMASK_CHECK     1                       run the write-mask check
12                 STOP_ON_FAIL    0                       end the run at the first failure
28:13              PAUSE           0                       retention pause, units of 256
                                                           sys_clk cycles
32:29              USER_COUNT      0                       user elements used (0 .. 8)
33+16e+15:33+16e   USER_ELEM e     0                       user element e, e = 0 .. 7
224:161            STATUS          (read-only)             status word (layout above)
224+W:225          FF_EXPECTED     (read-only)             first failing read: expected word
224+2W:225+W       FF_READ         (read-only)             first failing read: word read
224+3W:225+2W      FAIL_MAP        (read-only)             OR of every failing read's syndrome
=================  ==============  ======================  ================================

User element encoding (16 bits):

=======  =====  =========================================================
bits     name   meaning
=======  =====  =========================================================
0        DIR    0 ascending addresses, 1 descending
3:1      NOPS   operations per address, 1 .. 6
5:4      OP 0   first operation: 00 r0, 01 r1, 10 w0, 11 w1
...
15:14    OP 5   sixth operation; operations at NOPS and above are ignored
=======  =====  =========================================================

"0" is the background D, "1" its inverse ~D. A write writes the whole word
(bit mask all ones).

Algorithms
==========

March notation: ⇑ ascending, ⇓ descending, ⇕ either (this block runs it
ascending); r0/r1 read and expect D/~D, w0/w1 write D/~D. Element and
operation indices, as reported in FF_ELEMENT and FF_OP, count from 0.

====  ========  ===================================================================  ========
code  name      elements (M0; M1; ...)                                               ops/word
====  ========  ===================================================================  ========
0     MATS+     ⇕(w0); ⇑(r0,w1); ⇓(r1,w0)                                            5
1     March C-  ⇕(w0); ⇑(r0,w1); ⇑(r1,w0); ⇓(r0,w1); ⇓(r1,w0); ⇕(r0)                 10
2     March SS  ⇕(w0); ⇑(r0,r0,w0,r0,w1); ⇑(r1,r1,w1,r1,w0);                         22
                ⇓(r0,r0,w0,r0,w1); ⇓(r1,r1,w1,r1,w0); ⇕(r0)
3     user      USER_COUNT elements from MBIST_SETUP                                 sum of
                                                                                     NOPS
====  ========  ===================================================================  ========

The built-in tables are constants in vc_mbist_pkg in the user encoding; at
acceptance the snapshot takes either them or the user elements, so one
sequencer runs all four.

Data backgrounds
----------------

Background k, bit i (i = 0 .. WIDTH-1):

- k = 0, solid: D = 0 (all zeros).
- k = 1 .. NUM_BG-1, stripes: D[i] = bit k-1 of i. At WIDTH = 32: k = 1
  ``AAAA_AAAA``, 2 ``CCCC_CCCC``, 3 ``F0F0_F0F0``, 4 ``FF00_FF00``, 5
  ``FFFF_0000``.

Each background runs the whole algorithm with D and ~D (w0/w1, r0/r1), which
are the true and inverse forms. Enabled backgrounds run in ascending k, back
to back.

Write-mask check
----------------

With WMASK_CHECK = 1 the write-mask check follows the last background. It
uses D = 0 and the mask pattern M with M[i] = 1 for even i (``5555_5555``):

=======  ===================================  ==================================
element  operations (ascending)               finds
=======  ===================================  ==================================
K0       w0 with mask all ones                (initialises)
K1       w1 with mask M, read expect M        mask bit stuck at 0 in M, stuck at
                                              1 outside M
K2       w1 with mask ~M, read expect ones    mask bit stuck at 0 outside M
K3       w0 with mask ~M, read expect M       mask bit stuck at 1 in M
=======  ===================================  ==================================

7 operations per word. Its failures report FF_MASK_CHECK = 1, FF_BG = 0,
FF_ELEMENT = K index, FF_OP = 0 (write) or 1 (read). During the march the
mask is all ones.

Retention pause
---------------

With PAUSE = P > 0, P x 256 sys_clk cycles with no access are inserted
before every element except the first of each background pass (before M1
.. M5 for March C-), never in the write-mask check. With P = 0 there is no
idle cycle between operations, addresses, elements or backgrounds.

Access counts and timing
------------------------

Accesses N = B x L x WORDS + (WMASK_CHECK ? 7 x WORDS : 0), with B the
enabled backgrounds and L the ops per word. Cycles are counted at sys_clk
rising edges from the acceptance edge 0 (`Timing diagrams`_):

- first access launched at edge 4, then one per edge; the last at L_e = N + 3
  (plus B x (E - 1) x P x 256 with a pause, E elements);
- done at edge L_e + 5: N + 8 cycles after acceptance without pauses.

Default RUNBIST test (March C-, 6 backgrounds, write-mask check, 1,024
words): N = 6 x 10 x 1,024 + 7 x 1,024 = 68,608 accesses; done 68,616
sys_clk cycles after acceptance, 1,372.32 us at 50 MHz. March C- alone on one
background: 10,240 accesses, done at 10,248.

Run-Test/Idle time: rising TCK edges in Run-Test/Idle, the start edge
first, up to the edge at which the RUNBIST FSM copies DONE (Capture-DR comes
two edges after the last). The first edge of one clock after an event of
the other comes at most one period later; a synchronizer whose first stage
resolves late adds one edge of its clock (in brackets):

- acceptance: the third sys_clk edge after the start edge (two synchronizer
  edges, the accepting edge) [fourth];
- done: N + 8 sys_clk edges after acceptance;
- the status synchronizer takes the final word at the next sys_clk edge and
  shows it at the sixth rising TCK edge after that (two synchronizer edges,
  the take, three check edges) [seventh]; the RUNBIST FSM copies it at the
  seventh [eighth];
- late failures (failures recorded in the last cycles): a transfer taken as
  late as the done edge may still be in flight. It is shown at its sixth
  TCK edge [seventh], its acknowledge passes the sys_clk synchronizer in two
  edges [three], and the final word is taken at the next sys_clk edge: up to
  6 TCK + 2 sys_clk periods [7 + 3] later than without late failures.

Summed, the copy comes at most (N + 12) x T_sys + 7 x T_tck after the start
edge [(N + 13), 8], and (N + 14) x T_sys + 13 x T_tck with late failures
[(N + 16), 15]; the count is 1 + that time in TCK periods, rounded down.
At TCK 25 MHz and sys_clk 50 MHz the default test needs
floor(68,620 x 20 ns / 40 ns) + 8 = 34,318 TCK [34,319] in Run-Test/Idle
(``make test`` measures 34,318), and 34,325 [34,328] with late failures;
testers should use 35,100 TCK (34,328 with a 2 % clock tolerance, rounded
up). In general: floor((N + 16) x T_sys / T_tck) + 16 TCK covers every
case, with N plus the pause cycles (B x (E - 1) x P x 256) when PAUSE is
set.

sys_clk side
============

Run FSM (u_ctrl)
----------------

=========== ====================================================================================
state       what happens (edge numbers from acceptance, edge 0)
=========== ====================================================================================
CT_IDLE     accept a TAP start (synchronized start_req differs from start_ack) or a waiting core
            start (core_start seen 0 then 1, now or during an earlier run); TAP first.
            Accepting: ``start_ack`` toggles (TAP), snapshot of the setup hold register (TAP) or
            the default setup (core), status: RUNNING = 1, DONE = PASS = ABORTED = 0, ERROR = 0,
            SOURCE, TAG, ALGORITHM; diagnosis cleared; bist_done = bist_pass = 0. A TAP start
            that met an abort toggle or the TAP-reset level while pending (in any state), or
            meets one at this edge, is accepted as aborted: ABORTED = 1, straight to CT_FINISH
            (edge 1), the SRAM untouched.
CT_CHECK    edge 1: setup legal: CT_ACQUIRE, bist_active = 1; refused: CT_FINISH with ERROR
CT_ACQUIRE  edge 2: CT_QUIET (the core stops; no access)
CT_QUIET    edge 3: CT_ENABLE, A_BIST_EN = 1 (no access in this cycle or the next edge)
CT_ENABLE   edge 4: CT_RUN; ``run_if.start`` makes the sequencer launch the first access here
CT_RUN      one access per edge; at edge L_e + 1, after the last access: CT_DRAIN
CT_DRAIN    edge L_e + 2: CT_DISABLE, A_BIST_EN = 0
CT_DISABLE  edge L_e + 3: CT_RELEASE, bist_active = 0
CT_RELEASE  edge L_e + 4: CT_FINISH (the last compare reaches the diagnosis at this edge)
CT_FINISH   edge L_e + 5 (edge 2 for a refusal, edge 1 for a start accepted as aborted): CT_IDLE;
            status DONE = 1, RUNNING = 0, PASS; bist_done = 1, bist_pass = PASS, both 0 instead
            while a core start waits (its own run follows)
=========== ====================================================================================

Abort (TAP runs only: SOURCE = 1): an abort toggle or the TAP-reset level
seen in CT_CHECK .. CT_RUN. ``run_if.stop`` is raised combinationally in the
cycle it is seen, so no access is launched at the next edge (call it a; the
last access was at L_e = a - 1 or none), and the FSM goes to CT_DRAIN at a
and on as above: ABORTED is 1 from edge a (with RUNNING still 1),
A_BIST_EN = 0 at a + 1, bist_active = 0 at a + 2, DONE at a + 4. From
CT_CHECK the FSM goes straight to CT_FINISH (ABORTED at a, DONE at a + 1).
``abort_ack`` toggles at the edge an abort toggle is seen, in any state.
Core runs are aborted only by POR.

Stop-on-first-fail: when the comparator's registered ``fail`` is 1 (edge t
+ 3 for a read launched at edge t), ``run_if.stop`` rises, so the last
access is at L_e = t + 3 and the run ends as above with PASS = 0. The
accesses launched after the failing read still run and are compared.

A core start (a 0 to 1 change of ``core_start``) while a run is in progress,
or at the edge a TAP start is accepted, is remembered (``core_pending_q``,
one deep: further changes before it is served add nothing) and served in
CT_IDLE after the running test. A TAP start while a core run is in progress
waits, unacknowledged, until CT_IDLE (RUNBIST reads RUNNING meanwhile); a
TAP start and a waiting core start both in CT_IDLE: the TAP start first.

Sequencer (u_seq)
-----------------

Counters ``bg_q`` (background), ``mask_phase_q``, ``elem_q``, ``op_q``,
address (u_addr_gen), ``pause_q``. For each enabled background, for each
element, for each address in the element's direction, for each operation:
one access. Advance order: operation, then address, then element (pause
here), then the next enabled background, then the write-mask check, then
end. The next access is computed combinationally from the counters and the
snapshot; the BIST port signals (``men``, ``wen``, ``ren``, ``addr``,
``din``, ``bm``) and the read tag are flops loaded at the edge that
launches the access. Between accesses (pause, end) ``men = wen = ren = 0``.

Comparator (u_cmp) and diagnosis (u_diag)
-----------------------------------------

::

   edge t     launch read (BIST port flops, tag)
   edge t+1   macro reads; A_DOUT valid after the clock-to-output delay
   edge t+2   rd_q <= A_DOUT, tag stage 2        (read word registered)
   edge t+3   fail_q <= (expected != rd_q), syndrome, expected, context
   edge t+4   diagnosis updated

Expected word = pattern of ``bg`` and ``xsel`` from vc_mbist_data_gen,
recomputed at stage 2. u_diag, on ``fail``: FAIL_COUNT + 1 (saturating),
FAIL_MAP = FAIL_MAP OR syndrome, and for the first fail of the run FF_ADDR, FF_ELEMENT,
FF_OP, FF_BG, FF_MASK_CHECK, FF_EXPECTED, FF_READ (= expected XOR syndrome).

Crossings
=========

===============================  ===========================  ==================================
signal                           path                         why safe
===============================  ===========================  ==================================
start_req, abort_req (TCK)       vc_sync_2ff in sys_clk       toggles; one change per request,
                                                              none before the previous ack
start_ack, abort_ack (sys)       vc_sync_2ff_arst in TCK      toggles, POR reset both sides
                                 (rising TCK edges, reset
                                 por_n)
TRST* AND POR level              vc_reset_sync in sys_clk     catches a TRST* pulse of any
                                 (catcher), then vc_sync_2ff  width, held two sys_clk edges past
                                                              its release
status word and diagnosis        vc_bus_sync, sys_clk to      held stable while crossing; the
                                 TCK (TCK side on rising      whole word changes on one TCK edge,
                                 TCK edges, reset by a TCK    words arrive in order
                                 vc_reset_sync of POR)
setup hold register (TCK)        sampled at acceptance into   held stable from the start toggle
                                 ``cfg_q`` (sys_clk)          until after the acceptance: see
                                                              below
===============================  ===========================  ==================================

Setup snapshot. u_ctrl never samples the update stage itself, which an
Update-DR of MBIST_SETUP may change at any time. The TCK side copies it into
the setup hold register at the start edge, the edge that toggles
``start_req``, and loads it again only at the next start, which waits for
this start's acknowledge (`RUNBIST FSM`_). u_ctrl samples the hold register
only at the edge that accepts this start and toggles that acknowledge: at
least two sys_clk edges after the toggle (the request's synchronizer), and
before any new load. So the snapshot is taken from a stable register for
every clock ratio, with sys_clk stopped and resumed, and whatever aborts,
TRST* or Update-DRs come meanwhile; a start accepted as aborted takes a
stable snapshot too (only its ALGORITHM is reported). The one timing
condition is the usual one for a held bus: the path from the hold register
to ``cfg_q`` is shorter than one sys_clk period (a max-delay constraint in
the layout flow, like the status synchronizer's data).

sys_clk stopped. Nothing on the TCK side waits on sys_clk except the
result: RUNBIST reads RUNNING (DONE = 0, PASS = 0) until the status
arrives, never a pass.

Timing diagrams
===============

Start (TCK 25 MHz, sys_clk 50 MHz, no metastability delay)::

   tck        __/~~\__/~~\__/~~\__/~~\__
   state      RTI (RUNBIST current, armed)
   start_req  ___/~~~~~~~~~~~~~~~~~~~~~~      toggles at the first RTI rising edge
   sys_clk    _/~\_/~\_/~\_/~\_/~\_/~\_/~\_
   sync stage ______/~~~~~~~~~~~~~~~~~~~~~~     2 flops
   u_ctrl     IDLE      |CHECK|ACQ |QUIET|ENAB|RUN ...
                        ^ edge 0: start_ack toggles, snapshot
   bist_active ______________/~~~~~~~~~~~~~~~   edge 1
   A_BIST_EN   ________________________/~~~~~   edge 3
   BIST MEN    _____________________________/~  edge 4: first access

End::

   sys_clk     _/~\_/~\_/~\_/~\_/~\_/~\_/~\_
   BIST MEN    ~~~\___________________________  last access launched at L_e
   A_BIST_EN   ~~~~~~~~~~~\___________________  L_e + 2
   bist_active ~~~~~~~~~~~~~~~\_______________  L_e + 3
   diagnosis   ================X______________  last compare at L_e + 4
   DONE/PASS   ______________________/~~~~~~~~  L_e + 5, then status to TCK

Abort by Update-IR::

   tck         __/~~\__/~~\__/~~\__
   state       Update-IR | RTI/Select-DR
   ext_select0 ~~~~~~~\____________     falls at the falling edge in Update-IR
   abort_req   _________/~~~~~~~~~~     next rising edge; result_q: DONE, ABORTED
   sys side    ... 2-flop sync, stop: BIST port idle, A_BIST_EN = 0 two edges
               later, bist_active one more, DONE + ABORTED two more

Reset scheme
============

``tck_rst_n`` = TRST* AND POR (made in the top); ``sys_rst_n`` =
vc_reset_sync of POR in sys_clk.

======================================  ===================  ==========================================
flops                                   reset                why asynchronous
======================================  ===================  ==========================================
RUNBIST FSM, ``sel_q``, ``result_q``    tck_rst_n, async     TRST* aborts with TCK stopped; the result
                                                             reads ABORTED, never PASS
setup update stage                      tck_rst_n, async     TRST*/POR restore the default test with
                                                             TCK stopped
start_req, abort_req                    por_n, async         seen by sys_clk: a TRST* must not fake a
                                                             request
ack synchronizers in TCK                por_n, async         defined with TCK stopped, equal to the
(vc_sync_2ff_arst)                                           sys side's POR value
TAP-reset catcher (vc_reset_sync)       tck_rst_n, async     a TRST* pulse of any width must reach
                                                             sys_clk, even stopped or slow
POR reset synchronizers (sys, TCK)      por_n, async         the domain enters reset with its clock
                                                             stopped
status synchronizer source side         sys_rst_n, async     vc_bus_sync's own scheme
BIST port enables (``men``, ``wen``,    sys_rst_n, async     the macro must see neither an access nor
``ren``) and A_BIST_EN                                       an A_BIST_EN change without its guard
                                                             cycles from power-up, before the first
                                                             sys_clk edge
======================================  ===================  ==========================================

Everything else in the sys_clk domain (run FSM, acks, counters, tags,
comparator valid, diagnosis, bist_* outputs) resets synchronously from
``sys_rst_n``, so it is defined at the first sys_clk edge of POR. The BIST
port's address, data and mask flops have no reset (datapath, used only with
an enable). The status synchronizer's TCK side resets
synchronously from the TCK copy of POR. Shift stages, the setup hold
register (loaded at every start before u_ctrl reads it), ``rd_q`` and the
comparator's data words have no reset (datapath).

Error codes
===========

Checked at CT_CHECK in this order; the first failing check is reported, the
run ends with DONE = 1, PASS = 0, and the SRAM is not touched (bist_active
stays 0).

====  ==================  ================================================================
code  name                refused when
====  ==================  ================================================================
0     NONE                -
1     BAD_ALGORITHM       ALGORITHM is 4 .. 7
2     USER_EMPTY          user algorithm with USER_COUNT = 0
3     USER_COUNT          user algorithm with USER_COUNT > 8
4     USER_NOPS           user algorithm, an element below USER_COUNT has NOPS 0 or 7
5     USER_READ_FIRST     user algorithm whose element 0 starts with a read (the result
                          would depend on the SRAM's initial content)
6     NO_BACKGROUND       no BG_ENABLE bit below NUM_BG is set
7     BAD_BACKGROUND      a BG_ENABLE bit at or above NUM_BG is set
====  ==================  ================================================================

Core starts use the default setup, which is always legal.

Fault detection
===============

What each algorithm detects on the fault classes of the project's SRAM model
(every listed fault alone, unlinked), with all backgrounds enabled. "yes"
is the literature's result for the bit-oriented test applied to every bit
column; entries marked (R) are this block's reading, explained below.

=====================================  =============  =============  =============
fault class                            MATS+          March C-       March SS
=====================================  =============  =============  =============
stuck-at 0 / 1                         yes            yes            yes
transition up (0 to 1)                 yes            yes            yes
transition down (1 to 0)               bits 1 .. W-1  yes            yes
                                       only (R1)
address decoder: no access             yes            yes            yes
address decoder: wrong cell            yes            yes            yes
address decoder: multiple cells        yes            yes            yes
(wired AND or OR)
inversion coupling, inter-word         no (R2)        yes            yes
idempotent coupling, inter-word        no (R2)        yes            yes
state coupling, inter-word             no (R2)        yes            yes
coupling within one word (in, id, st)  no             yes (R3)       yes (R3)
data retention                         with pause     with pause     with pause
                                       (R4)           (R4)           (R4)
write-mask bit stuck at 0              yes (R5)       yes (R5)       yes (R5)
write-mask bit stuck at 1              check (R5)     check (R5)     check (R5)
=====================================  =============  =============  =============

(R1) MATS+ reads ~D after writing it (M1 then M2) but never reads D after
M2 writes it, so a cell is tested for the D to ~D transition only. A bit
with D = 0 in every enabled background (bit 0 in all of them) is tested for
0 to 1 only; every other bit is 1 in some stripe background and gets both.

(R2) The literature guarantees no coupling-fault class for MATS+; it finds
some faults of each class by accident, which tests must not count on.

(R3) Intra-word coupling needs the aggressor and victim bits of one word to
take all four value pairs across backgrounds: the solid background gives
equal values and the stripe background at the lowest index bit where the
two bit positions differ gives unequal ones, each with its inverse. With
all backgrounds enabled, March C- and March SS then meet, for every bit
pair, the conditions they meet for two cells, so every unlinked intra-word
CFin, CFid and CFst is detected. With fewer backgrounds, only pairs that
some enabled background separates are covered.

(R4) Retention needs a pause longer than the cell's hold time between the
write and the next read of the cell. With PAUSE, each pause follows a pass
that leaves every cell at D (before M1) or ~D (before M2), so cells holding
0 and 1 are both tested. Without a pause the time between the write in one
element and the read in the next is at least about one pass over the memory
(L per element x WORDS cycles), so only cells with a shorter hold time are
found.

(R5) A write-mask bit stuck at 0 keeps that bit of every word from being
written, which every march finds as a stuck column (the cell cannot hold
both D and ~D). A bit stuck at 1 is invisible to a march with full masks;
only the write-mask check finds it (K1 or K3), whatever the algorithm.

Readings
========

Arming. 1149.1 starts RUNBIST in Run-Test/Idle; "first enters
Run-Test/Idle" is read as the first rising TCK edge in Run-Test/Idle after
RUNBIST became current (and the crossing is free). The extension port has
no Update-IR strobe, so an Update-IR that reloads RUNBIST while it is current
is invisible: the test neither restarts nor aborts. Adding an
``ext_update_ir`` (or "instruction loaded") signal to the extension port
would close this; it is a change to vestige_clamp and is not made here.

Independence of initial content and system state. Every algorithm starts
each cell with a write (built-ins by construction, user algorithms by error
USER_READ_FIRST); the write-mask check starts with a full write. The core
starts only the default test, so a core-started result never depends on
the TAP's setup either.

Pin class. Table 1 of the article gives RUNBIST two rows: with HIGHZ output
behaviour all pins are high-Z in both columns, with CLAMP behaviour the pins
hold the boundary register in both columns; persistence does not change
either. They are vestige_clamp's ``PIN_HIGHZ`` and ``PIN_BSR``.

True and inverse backgrounds. Read as D and ~D of each background, which
every march applies through its 0 and 1 operations; the inverse is not a
separate pass.

⇕ runs ascending. Pauses are "between elements" of one background pass, not
between backgrounds (the last element of each built-in reads, so a pause
there would test nothing).

Concurrent starts. The SRAM has one BIST; a TAP start waits for a core run
to end (the tester sees RUNNING), a core start during any run waits for it
to end and is then served (the core's own default test), so the core never
takes another run's result for its own: ``bist_done`` stays 0 from the
core start until its run ends. ``bist_done`` and ``bist_pass`` report the
last run of either source. The status word is shared by both sources and
the status synchronizer carries the latest word, so when a core run starts
at once after a TAP run while a status transfer is still in flight (a
failure recorded in the last cycles of the TAP run), the TAP run's final
word may never reach TCK: RUNBIST then reads DONE = 1, ABORTED = 1 (result
lost), never a pass and never RUNNING without end.

Result register after reset. Reads ABORTED = 1: any run in progress at
TRST* or POR was aborted, and no run has ended since.

FAIL_COUNT counts failing read operations (words), not bits; FAIL_MAP gives
the bits.

Limits. Eight user elements of six operations, a 16-bit pause count and a
16-bit fail count are the specification's own limits.

Verification plan
=================

- Unit tests of u_runbist, u_setup, u_ctrl, u_seq, u_cmp and u_diag against
  reference models written from this specification; block tests through the
  flat ports with the behavioural SRAM model and its fault injection.
- Each algorithm passes a fault-free memory from random content and finds
  the classes the table above marks, with the diagnosis naming the
  injected cell; write-mask faults by the write-mask check.
- Access count and cycle count checked against the formulas; no bubble;
  the datasheet's A_BIST_EN rule checked by the model.
- Aborts by instruction change, Test-Logic-Reset, TRST* and POR at random
  points; sys_clk stopped mid-run; starts aborted or preceded by TRST* while
  sys_clk is stopped, then a new start (never an older run's result);
  Update-DR of MBIST_SETUP while a start is pending; core starts during
  runs; illegal setups for each error code.
- Integration bench with vestige_clamp and the JTAG bus-functional model.

================================================
vc_rail_seq: rail sequencer that honors the hold
================================================

vc_rail_seq brings the supply rails, the amplifier mute and the converter
resets of a powered monitor or stage amplifier up and down in order, without
a pop or a supervisor trip, and never moves them on its own while
boundary-scan test holds the pins (vestige_clamp's test-mode persistence).
It is a companion block of vestige_clamp: usable alone, attached to the chip
through the system-side outputs of vestige_clamp (``sys_persist``,
``sys_test_mode``, the POWER_DOMAIN field of ``sys_fields`` and
``ic_reset_n``).

.. contents::
   :local:
   :depth: 1

Block diagram
=============

::

     por_n --> vc_reset_sync --> rst_n (whole block, synchronous)
     warm_rst_n ----> vc_sync_2ff ---------------------------+
     rail_pgood[r] -> vc_sync_2ff -> vc_rs_filter (per rail) -+--> pg_good[r]
     hard_fault ----> vc_sync_2ff ---------------------------+
     sys_persist, sys_test_mode, rail_req (sys_clk domain) --+
                                                             v
        +-------------+  vc_rs_cfg_if   +-------------------------------------+
   APB  | vc_rs_apb   |================>| vc_rs_seq: sequencer FSM, phase     |--> rail_en[r]
   ---->| registers,  |<================|  timer, slot walk, tail (converter   |--> amp_mute
        | fault log,  |  vc_rs_stat_if  |  release, mute settle), hold        |--> conv_rst_n[c]
        | interrupt   |                 +-------------------------------------+
        +-------------+--> irq

All logic is in ``sys_clk``. Every output that leaves the block
(``rail_en``, ``amp_mute``, ``conv_rst_n``, ``irq``, ``prdata``,
``pslverr``) comes straight from a flop.

Parameters
==========

==================  ==========  ==========  ==========================================
parameter           default     legal       meaning
==================  ==========  ==========  ==========================================
N_RAILS             6           1..8        supply rails, one enable and one power-good
N_CONV              2           1..4        converter resets
LOG_DEPTH           8           1..8        fault-log entries
AUTO_START          1           0, 1        power up the requested rails after POR
DELAY_RESET         50_000      < 2^24      reset value of RAIL_DELAY (1 ms)
TIMEOUT_RESET       1_000_000   < 2^24      reset value of RAIL_TIMEOUT (20 ms)
FILTER_RESET        250         0..65535    reset value of RAIL_FILTER (5 us)
MUTE_LEAD_RESET     25_000      < 2^24      reset value of MUTE_LEAD (0.5 ms)
MUTE_SETTLE_RESET   500_000     < 2^24      reset value of MUTE_SETTLE (10 ms)
CONV_DELAY_RESET    50_000      < 2^24      reset value of CONV_DELAY (1 ms)
==================  ==========  ==========  ==========================================

Times in brackets are at the 50 MHz sign-off ``sys_clk``. Every delay and
timeout register and the phase timer are TIMER_W = 24 bits wide, a constant
of vc_rs_pkg rather than a parameter (no other width is legal): 16,777,215
cycles (335 ms), above the 100 ms that delays and timeouts must reach. The reset values sequence a board correctly with no software:
rail r sits in slot r, every slot waits 1 ms, every rail has 20 ms to report
power-good. Legality is checked at elaboration.

Ports
=====

===============  ===  ==========  =============================================================
port             dir  width       meaning
===============  ===  ==========  =============================================================
sys_clk          in   1           system clock, 50 MHz
por_n            in   1           power-on reset, active low, asynchronous (reset synchronizer)
warm_rst_n       in   1           warm reset (the chip's IC_RESET), active low; synchronized;
                                  must stay low for at least 2 sys_clk cycles
sys_persist      in   1           hold: vestige_clamp's persistence, sys_clk domain
sys_test_mode    in   1           vestige_clamp's test mode, sys_clk domain
rail_req         in   N_RAILS     1: rail requested on (the POWER_DOMAIN field), sys_clk
                                  domain, all bits changing on one edge
rail_en          out  N_RAILS     regulator enables, active high; reset 0
rail_pgood       in   N_RAILS     regulator power-good, asynchronous; synchronized and filtered
hard_fault       in   1           over-temperature or over-current, active high, asynchronous;
                                  synchronized; must stay high for at least 2 sys_clk cycles
amp_mute         out  1           amplifier mute, 1 = muted; reset 1
conv_rst_n       out  N_CONV      converter resets, active low; reset 0
psel, penable,   in   1 each      APB3 slave, sys_clk domain
pwrite
paddr            in   12          byte address, word aligned
pwdata           in   32
prdata           out  32          from a flop, valid in the access phase
pready           out  1           constant 1 (no wait states)
pslverr          out  1           from a flop, valid in the access phase
irq              out  1           level interrupt, from a flop
===============  ===  ==========  =============================================================

Units and interfaces
====================

================  ==================================================================
module            role
================  ==================================================================
vc_rail_seq       top: reset synchronizer, input synchronizers, units, wiring
vc_rs_pkg         state and cause codes, limits and TIMER_W shared by the units
vc_rs_filter      one rail's power-good glitch filter
vc_rs_seq         sequencer: state, phase timer, slot walk, outputs, hold, event
                  reports to the log
vc_rs_apb         APB slave, configuration and control registers, fault log, interrupt
================  ==================================================================

``vc_rs_cfg_if`` (modports ``apb``, ``seq``): per-rail ``slot``, ``delay``,
``timeout``; ``mute_lead``, ``mute_settle``, ``conv_delay``, ``conv_map``,
``hold_on_test``; one-cycle command strobes ``cmd_start``,
``cmd_power_down``, ``cmd_clear``.

``vc_rs_stat_if`` (modports ``seq``, ``apb``): ``state``, ``held``,
``warm_pending``, copies of the outputs ``rail_en``, ``amp_mute``,
``conv_rst_n`` for STATUS, the event report ``ev_valid``, ``ev_cause``,
``ev_rail``, ``ev_held``, ``ev_acted`` (one cycle per event), ``ev_lost``
(an event lost to a higher one at the same edge), ``up_done`` and
``down_done`` (one-cycle strobes). Every signal of both interfaces comes
from a flop.

The filters' outputs ``pg_good[r]`` and the synchronized ``warm_n_s``,
``hard_fault_s`` are plain ports of vc_rs_seq (``pg_good`` also of
vc_rs_apb, for STATUS). Filter lengths go from the registers to the filters
as plain ports. Instances, for bound checkers: ``u_reset_sync``,
``u_warm_sync``, ``u_hard_fault_sync``, ``g_rail[r].u_pgood_sync``,
``g_rail[r].u_filter``, ``u_cfg_if``, ``u_stat_if``, ``u_seq``, ``u_apb``.

Timing conventions
==================

All changes happen at rising ``sys_clk`` edges. A *wait of W cycles* that
begins at edge e ends at edge e + W + 1: the output it guards changes at
that edge, and the next wait (if any) begins there. The phase timer
(TIMER_W bits, saturating) is cleared at the edge a wait begins, counts at
every later edge, and the wait ends at the first edge at which the timer
has reached W (timer >= W; W = 0 acts at the next edge). W is the
register's value at that edge, so a value written during a wait applies at
once, and a value lowered below the count ends the wait at the next edge.
While the sequencer is held, the timer does not count, so a wait is
stretched by the held edges.

Inputs:

- ``rail_pgood[r]``, ``hard_fault`` and ``warm_rst_n`` pass a two-flop
  synchronizer (vc_sync_2ff): a change is seen two edges later.
- Power-good filter: ``pg_good[r]`` (reset 0) takes the synchronized level
  at the edge where that level has differed from ``pg_good[r]`` on
  ``RAIL_FILTER[r] + 1`` consecutive edges. Any edge where it agrees
  restarts the count. A pulse of up to ``RAIL_FILTER[r]`` cycles is
  therefore ignored. (The filter flips when its count of earlier differing
  edges has reached RAIL_FILTER[r], so a length lowered during a count
  applies at the next differing edge.)
- ``held`` is a flop: ``held <= sys_persist | (HOLD_ON_TEST & sys_test_mode)``.
  ``rail_req`` is registered once (``req``). The sequencer acts on ``held``
  and ``req``. These two are the block's input stage: they load at every
  edge, in reset too, so at the first edge after reset ``req`` holds
  ``rail_req`` as sampled at the last reset edge.
- The sequencer sees every input as registered before the edge: a
  ``pg_good`` fall or a ``hard_fault`` rise is seen at the edge after the
  flop changed (the sequencer keeps the previous value of each).
- APB: a configuration register written at edge e is read by the sequencer
  from edge e + 1 on. A command (START, POWER_DOWN, CLEAR_FAULTS) written at
  edge e is a one-cycle strobe flop, taken by the sequencer at edge e + 1.
- The event report is a flop: an event taken at edge e is reported from
  edge e and enters the fault log and IRQ_ST at edge e + 1. ``up_done`` and
  ``down_done`` strobe from the edge the state changes and set IRQ_ST at
  the next edge; ``irq`` follows ``IRQ_ST & IRQ_EN`` one edge later.

States
======

::

                 POR (AUTO_START=1)
        +-------+ or START         +------+  last slot good  +------+
        |  OFF  |----------------->|  UP  |----------------->|  ON  |<--+
        +-------+                  +------+                  +------+   |
          ^   ^                      |  timeout / pg loss /     |  | |  | rail up / rail down
          |   |    POWER_DOWN        |  hard fault              |  | +--+ (req change, in order)
          |   +------------+         v                          |  |
          |              +------+ +-----------+   pg loss /    |  | POWER_DOWN
          |              | DOWN |<| ...       |<--hard fault---+  |
          |              +------+ | FAULT_DOWN|                   v
          |  CLEAR_FAULTS         +-----------+<----------------+------+
        +-------+  all slots off        |                       | DOWN |
        | FAULT |<----------------------+                       +------+
        +-------+

``state`` encoding (STATUS and the interface): 0 OFF, 1 UP, 2 ON, 3 DOWN,
4 FAULT_DOWN, 5 FAULT. UP and DOWN also serve the single-rail changes of ON
(below); the state returns to ON when they finish.

Power-up (UP)
=============

The requested set is ``P = req`` at the edge UP is entered (START, or the
first edge after reset with AUTO_START = 1, which acts as a START written
before reset ended: held at that edge, it waits like any START, and the
hard-fault interlock applies to it as to any START, see Power-down, faults
and the mute lead). Slots are
walked in ascending order 0..7, skipping slots that hold no rail of P still
to enable. For
each slot s with rails ``S = {r in P : RAIL_SLOT[r] = s}`` still to enable
(a rail already enabled that RAIL_SLOT moves into a later slot is not part
of it):

1. wait ``D_s = max(RAIL_DELAY[r], r in S)`` cycles; at its end every
   ``rail_en[r]``, r in S, rises on the same edge;
2. wait for power-good: the slot is complete at the first edge at which
   ``pg_good[r] = 1`` for every r in S (the sequencer sees ``pg_good`` as
   registered before that edge). If a rail r of S is not good at the edge
   its wait of ``RAIL_TIMEOUT[r]`` cycles (begun when the enables rose)
   ends, or at any later edge of the slot, that is a TIMEOUT fault of rail
   r (the lowest such r if several: one event); completion at the same
   edge wins. (A rail that was good and fell again before its slot
   completed is therefore caught too.)

The edge that completes one slot begins the delay of the next. The rails S
of a slot are fixed at the edge its delay begins (RAIL_SLOT written later
applies to the slots after it); delays and timeouts are read at every edge.
The walk goes on at the lowest slot that still holds a rail of P to enable,
so a rail that RAIL_SLOT moves below the slot being walked is enabled next.
After the last slot the state is ON and the tail runs. If P is empty, UP
is not entered: the START edge makes the state ON directly (``up_done``
strobes, the tail begins).

Tail: it begins at the edge the state becomes ON: wait CONV_DELAY cycles,
then release (``conv_rst_n[c] = 1``) every converter c whose rails
``CONV_MAP[c]`` are all enabled and good (a map of no rail counts as
released); then wait MUTE_SETTLE cycles and release the mute
(``amp_mute = 0``). The mute is released only by the end of the tail. A
``req`` change, POWER_DOWN or a fault taken in ON (a change that arrived
during UP is taken at the first edge of ON) abandons the tail, so the tail
runs to its end only while ``req`` equals the enabled set and every enabled
rail is good. ``up_done`` strobes when the state becomes ON from UP (also
after a single-rail raise).

Power-down, faults and the mute lead
====================================

A shutdown (DOWN on POWER_DOWN, FAULT_DOWN on a fault) first asserts
``amp_mute`` and every ``conv_rst_n`` at the edge it starts, then waits
MUTE_LEAD cycles, then walks the slots holding an enabled rail in
descending order: for slot s with enabled rails S, wait ``D_s`` (as above,
over S) and drop ``rail_en`` of S on one edge. The edge that drops the
lowest slot ends the walk: state OFF (DOWN, ``down_done`` strobes) or FAULT
(FAULT_DOWN). The rails to drop are the enabled ones at the edge the
shutdown starts; with none, the walk ends at the edge the mute lead ends.
Slot membership is read at the edge each slot's delay begins, as in UP;
the walk goes on at the highest slot that still holds a rail to drop, so a
rail that RAIL_SLOT moves above the slot being walked is dropped next.

So the mute is asserted at least ``MUTE_LEAD + 1`` cycles before any enable
falls, on every path that drops a rail, and converter resets are asserted
with it.

Faults (each logged, cause code in brackets). Each is an event, taken at
the edge its condition arises, not a level, so a lasting condition is
logged once:

- TIMEOUT (1): in UP, as above.
- PG_LOSS (2): a rail is *armed* from the edge its slot completes until its
  enable falls; the event is ``pg_good[r]`` falling (1 to 0) while armed.
- HARD_FAULT (3): the synchronized ``hard_fault`` rising (0 to 1), in any
  state (in OFF and FAULT it is logged and needs no action: every rail is
  off).

At most one event is logged per edge, by priority: HARD_FAULT, then PG_LOSS
of the lowest rail, then TIMEOUT. An event that loses the edge to a higher
one is not logged and sets the overflow bit (at edge e + 1 for an event at
edge e, with the log); the higher one is acted on.
Each rail's PG_LOSS is one event; the TIMEOUTs of one edge are one event.

A fault in UP or ON, a single-rail change included, starts FAULT_DOWN (over
every enabled rail) at the edge it is seen. A fault seen during a full
DOWN or FAULT_DOWN is logged only; the running shutdown continues, and a
HARD_FAULT makes it run its waits through a hold from the edge after the
fault (the fault's own edge is still held; see Hold).
FAULT keeps every rail off until CLEAR_FAULTS, which returns to OFF; from
OFF only START powers up again.

Hard-fault interlock: the HARD_FAULT event is the rise, but the level
blocks power-up. The level at edge e is the synchronized ``hard_fault``
(``hard_fault_s``) as registered before e, the same value whose 0-to-1 step
is the event. At an edge at which it reads 1, START is not taken: it is
dropped, as a START outside OFF is, and does not wait for the level to fall
(software writes START again). That edge includes the edge of the rise
itself, the edge a hold ends (a START that waited through the hold is
dropped there) and the AUTO_START power-up. The state stays OFF, so neither
UP nor, with an empty request, ON is entered, and ``up_done`` does not
strobe. CLEAR_FAULTS is not interlocked: it returns FAULT to OFF with the
level high, and the rails stay off there.

No other path enters UP while the level reads 1. UP, ON and a single-rail
drop are entered from any other state only by a START, at an edge where
the level reads 0. Inside them the level can read 1 only at the edge of
its rise, and that edge is a HARD_FAULT that starts FAULT_DOWN, which wins
over everything else at that edge; so a raise in ON, or after a
single-rail drop, is never taken while the level reads 1.

After POR the hard-fault synchronizer holds its reset level 0, so the
AUTO_START power-up at the first edge after reset (not held) reads 0 and
is taken whatever the pin. A ``hard_fault`` high through POR reaches the
sequencer at the third edge after reset; the kept previous value resets to
0 as well, so that edge is a HARD_FAULT event and starts FAULT_DOWN. A rail
is enabled before it only if the first slot's delay ``D_s`` is 0 (the
enable rises at the second edge and that FAULT_DOWN drops it).

Order at one edge: a fault that starts a shutdown wins over everything else
at that edge; then POWER_DOWN; then a ``req`` change (in ON); then the
running wait. A warm reset's mute and reset assertion is applied on top of
whatever that edge does.

Single-rail changes in ON
=========================

In ON, a change of ``req`` is taken at the edge it is seen, at any point
of the tail (and only in ON; changes during UP or DOWN, the raise that
follows a drop included, wait until ON):

- Rails to drop ``F = enabled & ~req``: as a shutdown limited to F: mute
  and the resets of every converter whose CONV_MAP meets F asserted, wait
  MUTE_LEAD, then F's slots in descending order with their delays. The
  state is DOWN while it runs and then ON again. ``down_done`` does not
  strobe: it strobes only when a full DOWN ends in OFF.
- Rails to raise ``R = req & ~enabled``: mute asserted at that edge (a
  requested rail is not good), then R's slots in ascending order as in
  power-up (delay, enable, power-good, timeout); state UP while it runs,
  then ON.
- If both are non-empty, the drop runs first, then the raise of R (fixed
  at the change edge) begins at the edge the drop's walk ends, as UP.
  The state goes from DOWN to UP without an ON edge.

Back in ON, the tail runs again from its start (CONV_DELAY, then release of
every converter whose rails are enabled and good, MUTE_SETTLE, mute off).

Hold
====

While ``held`` is 1, the sequencer changes no output by its own
sequencing: the phase timer stops, no state changes, no command or request
change is taken (they wait, the last START/POWER_DOWN and the newest
``req`` are kept), and a PG_LOSS event is logged with the ``held`` flag
and not acted on (a TIMEOUT cannot arise: the timer stops). The edge the
hold ends is the first edge at which ``held`` reads 0 after reading 1. At
that edge the sequencer resumes exactly where it stood, with no restart and
no power cycle, and takes the waiting command and ``req`` as at any edge;
in UP or ON (a single-rail change included) an armed rail whose
``pg_good`` is 0 at that edge is a PG_LOSS fault then, logged again with
``acted`` set.

Waiting commands: START and POWER_DOWN written during the hold leave the
last one written (both in one write: POWER_DOWN); CLEAR_FAULTS's return
from FAULT to OFF waits too. Each is then taken at the edge the hold ends
if it applies in the state there (START also only if the synchronized hard
fault reads 0 at that edge), else dropped.

The hard-fault input is the exception, safety before test: HARD_FAULT
starts FAULT_DOWN even while held, and that shutdown runs its waits in
hold. A HARD_FAULT during a full DOWN or FAULT_DOWN does the same for the
running shutdown from the edge after the fault (the fault's own edge is
still held). Such a shutdown ends as usual (FAULT or OFF) and is then
held again.

``HOLD_ON_TEST`` (CTRL bit 4, reset 1) makes ``sys_test_mode`` alone (test
mode without persistence) hold too. Reset value 1, because during EXTEST
the boundary register, not the sequencer, drives the enables; a power-good
loss that the test itself causes must not start a shutdown that would show
on the pins when the test ends.

Warm reset
==========

``warm_rst_n`` low (synchronized) asserts ``amp_mute`` and every
``conv_rst_n`` at the edge it is seen and keeps them asserted while low; no
rail changes. When it rises, and the state is ON, the tail runs again from
its start: at every edge of ON at which the synchronized warm reset is low,
and at the edge it is first seen high again, the tail restarts (the
CONV_DELAY wait begins there). POR is the only full reset. A warm reset
seen while held (at any held edge, a hard-fault shutdown included) is kept
pending (STATUS ``warm_pending``) and acted on at the edge the hold ends:
``amp_mute`` and every ``conv_rst_n`` asserted at that edge and, in ON, the
tail restarted there. So the board-restart ending of a test (CLAMP_RELEASE,
then IC_RESET) restarts the core side without dropping a rail.

Registers
=========

APB3, 32-bit registers, byte addresses, no wait states. The read data and
PSLVERR are registered in the setup phase (``psel & ~penable``) and held in
the access phase; a write takes effect at the access-phase edge
(``psel & penable & pwrite``). PSLVERR = 1, and nothing changes, for an
address that is not word aligned or names no register (including rails at
or above N_RAILS and converters at or above N_CONV), a write to a read-only
register, and a write to a configuration register while LOCK is set.
Reserved bits read 0 and ignore writes. PRDATA is loaded in the setup phase
of a write too (the value of the register addressed), and reads 0 with
PSLVERR.

=============  ======  =========================================================  ==========
offset         access  fields                                                     reset
=============  ======  =========================================================  ==========
0x000 ID       RO      32'h5253_0100                                              -
0x004 CTRL     RW      [0] START, [1] POWER_DOWN, [2] CLEAR_FAULTS (write 1,      0x10
                       read 0, one-cycle strobes); [3] LOCK (write 1 sets, read;
                       cleared by POR only); [4] HOLD_ON_TEST (config)
0x008 STATUS   RO      [2:0] state, [4] held, [5] amp_mute, [6] warm_pending,      -
                       [7] log overflow, [15:8] rail_en, [23:16] pg_good,
                       [27:24] conv_rst_n (bits above N_RAILS / N_CONV read 0)
0x00C LOGSTAT  RO      [3:0] entries in the log, [15:8] next sequence number      0
0x010 IRQ_EN   RW      [3:0] enables of the IRQ_STATUS bits                       0
0x014 IRQ_ST   W1C     [0] fault acted on, [1] event logged, [2] up_done,         0
                       [3] down_done
0x018          config  MUTE_LEAD [23:0]                                           param
0x01C          config  MUTE_SETTLE [23:0]                                         param
0x020          config  CONV_DELAY [23:0]                                          param
0x040 + 4c     config  CONV_MAP[c] [N_RAILS-1:0]                                  all ones
0x080 + 4i     RO      LOG[i]: [0] valid, [1] held, [2] acted, [5:3] cause,       0
                       [10:8] rail (0 for HARD_FAULT), [23:16] sequence number
0x100 + 16r    config  RAIL_SLOT[r] [2:0]                                         r
0x104 + 16r    config  RAIL_DELAY[r] [23:0]                                       param
0x108 + 16r    config  RAIL_TIMEOUT[r] [23:0]                                     param
0x10C + 16r    config  RAIL_FILTER[r] [15:0]                                      param
=============  ======  =========================================================  ==========

"config" registers are read-write and locked by LOCK. CTRL's command bits
and LOCK are writable while locked; HOLD_ON_TEST is not (a CTRL write while
locked that would change HOLD_ON_TEST answers PSLVERR and changes nothing).
START is taken in OFF only, and only at an edge at which the synchronized
hard fault reads 0; at an edge at which it reads 1 START is dropped (see
the hard-fault interlock in Power-down, faults and the mute lead). POWER_DOWN is taken in UP and ON and during a
single-rail change: it starts a full shutdown (DOWN over every enabled
rail) at that edge, the mute lead counted from there. Elsewhere both are
ignored; while held they wait.

Fault log: entries in order of events, LOG[0] oldest; each event (TIMEOUT,
PG_LOSS, HARD_FAULT) takes the next entry with the next sequence number
(8 bits, wrapping); ``acted`` = it started a shutdown. When the log is
full, further events are dropped and the overflow bit set (at edge e + 1
for an event at edge e, with the log); only a logged event takes a sequence
number. An entry at or above the count reads 0.
CLEAR_FAULTS empties the log and clears the overflow bit (the sequence
number runs on) at its write edge, in every state, held or not: the log is
no output of the sequencer. An event reported at that edge enters the
emptied log as LOG[0]. IRQ_ST [0] sets on every reported event with
``acted``, logged or not, [1] when an entry is written; a set and a W1C of
the same bit at one edge leave it set. ``irq = |(IRQ_ST & IRQ_EN)``, from a
flop.

Reset
=====

``por_n`` enters vc_reset_sync (asynchronous assert, synchronous release);
every control flop of the block resets synchronously from its output, as
the house style wants; the input stage (``req``, ``held``) loads in reset
as well (see Timing conventions) and the log entries are data, read as 0
until written; the synchronizers' flops reset to the inactive level
(power-good 0, hard fault 0, warm reset 1). Outputs in reset: ``rail_en =
0``, ``amp_mute = 1``, ``conv_rst_n = 0``, ``irq = 0``. With ``sys_clk``
stopped at power-up the outputs are undefined until the second edge; the
board's pull resistors hold the regulators off and the mute on meanwhile
(integration note).

Readings
========

- "Rails in one slot rise together" with per-rail delays: a slot waits the
  largest delay of its requested rails, then all its enables rise on one
  edge.
- Power-down waits delays only, not power-good falling: regulators often
  report no "off", and the per-slot delay is the discharge allowance.
- "Mute is released only after every requested rail is good": a rail
  request rising in ON asserts the mute at once, before the rail rises.
- A warm reset does not change rails; in hold it is deferred, because a
  mute or reset change in hold would be a change by this block while the
  hold is on.
- HOLD_ON_TEST resets to 1 (see Hold).
- "Delays and timeouts stop" in hold, and the hard fault is the one thing
  that moves outputs then: a hard-fault shutdown, also one already running,
  runs through the hold, so an over-temperature during a test never waits
  for the test to end.
- "A hard fault shuts the rails down" is read as an event for the log and
  a level for power-up: the rise is logged once and acted on, and no START
  is taken while the level stays 1, so a START after CLEAR_FAULTS cannot
  power the rails into a standing fault. A START seen then is dropped, not
  kept waiting, so that a fault that clears never powers the board up by
  itself.
- A single-rail change is part of ON: a fault during one acts as in ON,
  otherwise a rail whose power-good fell during a drop would stay enabled.
- Waits compare the timer with ``>=`` and the timeout check holds for the
  rest of the slot, so no register write can leave a wait that never ends.
- Requests from test. A ``rail_req`` change made during a test, for
  instance an INIT_RUN program's SET_FIELD on POWER_DOMAIN, is taken when
  the hold ends, not during it: INIT_RUN is a test-mode instruction, so
  with HOLD_ON_TEST or CLAMP_HOLD the block is held, and while the test
  holds the pins the regulator enables are driven by the boundary register,
  not by this block. The program thus chooses the domains the board comes
  back to; the sequencer switches them in order, with the mute lead, at
  the hold's end.
- Outputs through boundary-scan pins. Where ``rail_en``, ``amp_mute`` and
  ``conv_rst_n`` reach the board through vestige_clamp's pads, a hard-fault
  shutdown during a test reaches the regulators only when the pins return
  to system logic; a board that needs it sooner takes the hard-fault path
  to the regulators outside the boundary register.

Verification plan
=================

- A reference model of the sequencer written from this document (cycle
  exact by the timing conventions above) and a register model of the APB
  map; unit benches: directed power-up, power-down, each fault cause in
  each slot, hold entered and left in every state, per-rail requests, warm
  reset in every state, APB random traffic against the register model
  (PSLVERR cases included), random runs with random power-good delays and
  glitches on fixed seeds.
- The board model extended to N rails: regulators with power-good delay
  and a trip timer, and the amplifier mute glitch log. A pop is a mute
  release while a requested rail is not good, or a mute glitch; a trip is a
  rail dropping while its load is on.
- Integration bench: vestige_clamp and vc_rail_seq wired as in the chip
  (``sys_persist``, ``sys_test_mode``, POWER_DOMAIN of ``sys_fields`` to
  ``rail_req``, ``ic_reset_n`` to ``warm_rst_n``): CLAMP_HOLD, many
  Test-Logic-Reset passes, PRELOAD between two EXTESTs, an INIT_RUN program
  that switches a domain off and on through SET_FIELD, then CLAMP_RELEASE
  and IC_RESET as the board-restart ending; zero rail drops, zero mute
  glitches and zero trips, counted and printed as TARGET lines.
- Bound checkers: APB protocol, legal sequencer state, no output change
  while held except by a hard fault, mute asserted before any enable
  falls, reverse slot order on shutdown, UP and a START's ON never entered
  at an edge at which the synchronized hard fault reads 1.

==========================================
vc_tap_link: TAP linking module
==========================================

vc_tap_link puts further IEEE 1149.1 TAPs of the chip (debug and test TAPs of
other cores, companion TAPs) into the scan chain behind vestige_clamp on
demand. vestige_clamp's TAP is always first and always present; behind it up
to N_TAPS internal TAPs are linked in series in a fixed order. A link register,
reached by one extension instruction of vestige_clamp (called TAP_LINK here),
chooses which. An unlinked TAP is parked in Run-Test/Idle, and every change of
the chain happens while every TAP stands in Run-Test/Idle, so no TAP leaves
step with the chain. After TRST*, POR or Test-Logic-Reset the chip shows one
TAP with vestige_clamp's IDCODE.

The block attaches to vestige_clamp through its extension port only (the
vestige-clamp block specification, sections "Ports of the top" and "TAP
timing") and keeps its own copy of the TAP state. It is usable alone: with
its own TAP-state tracker it needs from vestige_clamp nothing but the
extension port of the TAP_LINK instruction and vestige_clamp's TDO and TDO
enable.

.. contents::
   :local:
   :depth: 1

Block diagram
=============

In the chip (TCK, TRST* and POR reach every TAP directly)::

   chip tdi ---------------------------> +---------------+
   chip tms ------------+--------------> | vestige_clamp | ext_select, ext_tdi,
                        |                |               | ext_*_dr, ext_rti/tlr
                        |                |          tdo  |----------+   +----------------+
                        |                +---------------+ tdo_oe   |   |                |
                        |                      ^  ext_tdo           |   |                |
                        |                      |                    v   v                |
                        |   +------------------+------------------------------+          |
                        +-->| vc_tap_link                 vc_tdo, vc_tdo_oe   |          |
                            |                                                 |--> chip tdo,
                            |  tap_tms[i] tap_tdi[i] tap_trst_n[i]  tap_tdo[i]|    tdo_oe
                            |      |          |           |    tap_tdo_oe[i]  |
                            +------+----------+-----------+-------^-----------+
                                   v          v           v       |   ^ tap_enable[i]
                            +-----------------------------------------+  (chip side)
                            | internal TAP 0 .. N_TAPS-1               |
                            +-----------------------------------------+

Inside vc_tap_link::

          tms trst_n por_n            ext_select ext_tdi ext_capture_dr
           |    |      |              ext_shift_dr ext_update_dr
   +-------v----v------v------+       +--------------v----------------+
   | vc_tap_link_tracker      |       | vc_tap_link_reg               |
   |  state (rise), tck_rst_n |       |  shift_reg (rise) --> ext_tdo |
   +----+---------------+-----+       |  request (fall)               |
        | state_if      | tck_rst_n   +----+--------------^-----------+
        | (rti, tlr)    +-----> tap_trst_n | request      | linked, enabled
        |                       (to all)   v  req_if      |
        |     +------------------------------------------+-----+
        +---->| vc_tap_link_ctrl                                |<-- tap_enable
              |  vc_sync_2ff_arst per TAP -> enabled (rise)     |
              |  linked (fall, in RTI), park_tms (fall, preset) |
              +------------------------+------------------------+
                                       | path_if (linked, park_tms)
              +------------------------v------------------------+
   tms ------>| vc_tap_link_chain                               |--> tap_tms, tap_tdi
   vc_tdo --->|  TMS muxes, TDI/TDO ripple, TDO enable ripple   |--> tdo, tdo_oe
   tap_tdo -->|  (combinational)                                |
              +-------------------------------------------------+

Scan chain, fixed order, linked TAPs only::

   chip TDI -> vestige_clamp -> [TAP 0] -> [TAP 1] -> ... -> [TAP N_TAPS-1] -> chip TDO
                                 linked[0]   linked[1]          linked[N_TAPS-1]

A TAP that is not linked is skipped: its place in the chain is a wire from
the previous stage.

Parameters
==========

=================  =========  ===========  ============================================
parameter          default    legal        meaning
=================  =========  ===========  ============================================
N_TAPS             4          1..8         internal TAPs behind vestige_clamp
=================  =========  ===========  ============================================

The range is checked at elaboration; a violation stops the build with a
message naming the parameter. MAX_TAPS = 8 is a package constant: it fixes
the link register layout, so a debugger sees the same register whatever
N_TAPS is.

The TAP_LINK instruction itself is an extension instruction of vestige_clamp,
set at integration (one entry of its EXT_OPCODES and EXT_PIN_CLASS). Its pin
class should be SYSTEM: choosing the chain does not seize pins, and with
persistence on the pins are held as for any non-test instruction.

Ports of the top
================

All ports are flat. Reset value is the value while TRST* or POR is asserted.
``i`` runs over the internal TAPs, 0 .. N_TAPS-1.

=====================  ======  ========  =========  ======================================
port                   dir     width     timing     reset value / meaning
=====================  ======  ========  =========  ======================================
tck                    in      1         -          test clock, 25 MHz target; reaches
                                                    every TAP ungated, not through here
tms                    in      1         tck rise   chip TMS
tdi                    in      1         tck rise   chip TDI; not used inside (see
                                                    `Readings`_)
trst_n                 in      1         async      chip TRST*, active low
tdo                    out     1         tck fall   chip TDO: TDO of the last linked TAP,
                                                    or ``vc_tdo``; combinational
tdo_oe                 out     1         tck fall   0; the same stage's enable AND
                                                    ``oe_window``
por_n                  in      1         async      power-on reset, active low
vc_tdo                 in      1         tck fall   vestige_clamp's TDO
vc_tdo_oe              in      1         tck fall   vestige_clamp's TDO enable
ext_select             in      1         tck fall   vestige_clamp's ``ext_select[k]`` of
                                                    the TAP_LINK instruction
ext_tdi                in      1         tck rise   vestige_clamp's ``ext_tdi``
ext_capture_dr         in      1         tck        vestige_clamp's state decodes,
                                                    sampled on TCK edges only
ext_shift_dr           in      1         tck        as above
ext_update_dr          in      1         tck        as above
ext_run_test_idle      in      1         tck        read by the bound checker only
                                                    (`Readings`_)
ext_test_logic_reset   in      1         tck        read by the bound checker only
ext_tdo                out     1         tck rise   link register bit 0, from a
                                                    rising-edge flop
tap_tms                out     N_TAPS    tck rise   1 (held high under reset); chip TMS
                                                    when linked, 0 when parked
tap_tdi                out     N_TAPS    tck rise   TDO of the previous linked stage
tap_trst_n             out     N_TAPS    async      0; ``trst_n AND por_n``
tap_tdo                in      N_TAPS    tck fall   internal TAP's TDO
tap_tdo_oe             in      N_TAPS    tck fall   internal TAP's TDO enable
tap_enable             in      N_TAPS    async      chip-side enable, level; 0 keeps the
                                                    TAP unlinked (e.g. a secured debug
                                                    TAP)
=====================  ======  ========  =========  ======================================

Units and interfaces
====================

====================  ===========================================================  =========
module                role                                                         clock
====================  ===========================================================  =========
vc_tap_link_pkg       MAX_TAPS, N_TAPS default, link register layout, tracker
                      state encoding (``tl_state_e``)
vc_tap_link_tracker   the block's own 1149.1 state machine on the chip TMS, and    tck rise
                      ``tck_rst_n`` = TRST* AND POR (the one place they meet)
vc_tap_link_reg       the link register: shift stage (Capture-DR, Shift-DR) and    tck rise,
                      the request update stage (Update-DR, cleared in              tck fall
                      Test-Logic-Reset)
vc_tap_link_ctrl      enable synchronizers, the ``linked`` flops, the parking      tck rise,
                      flop ``park_tms``, the TDO enable window ``oe_window``       tck fall
vc_tap_link_chain     TMS muxes, TDI chain, TDO and TDO enable muxes               none
vc_sync_2ff_arst      two-flop synchronizer with asynchronous reset (common        tck rise
                      primitive), one per TAP
vc_tap_link           top: wiring, ``tap_trst_n``, parameter check
====================  ===========================================================  =========

Interfaces (each with modports; the top's ports are flat):

``vc_tap_link_state_if`` (modports ``tracker``, ``client``)
    ``test_logic_reset``, ``run_test_idle``, ``shift`` (Shift-IR or
    Shift-DR): decodes of the tracker's state flops. Clients sample them on
    TCK edges.

``vc_tap_link_req_if #(N_TAPS)`` (modports ``link_reg``, ``ctrl``)
    ``request`` (link_reg to ctrl: the staged selection), ``linked`` and
    ``enabled`` (ctrl to link_reg: what Capture-DR reads).

``vc_tap_link_path_if #(N_TAPS)`` (modports ``ctrl``, ``chain``)
    ``linked`` (the path selects), ``park_tms`` (the parking value) and
    ``oe_window`` (the TDO enable window), all straight from flops.

Instances in vc_tap_link: ``u_tracker`` (vc_tap_link_tracker), ``u_link_reg``
(vc_tap_link_reg), ``u_ctrl`` (vc_tap_link_ctrl), ``u_chain``
(vc_tap_link_chain); the enable synchronizers are
``u_ctrl.g_enable_sync[i].u_enable_sync``.

Signals a bound checker can name (all flops unless marked):

==========================  =======================  ========================================
unit                        signal                   meaning
==========================  =======================  ========================================
vc_tap_link_tracker         ``state``                tracker state, ``tl_state_e``, the same
                                                     encoding as vestige_clamp's TAP states
vc_tap_link_tracker         ``state_next``           next state (combinational)
vc_tap_link                 ``tck_rst_n``            TRST* AND POR (combinational)
vc_tap_link_reg             ``shift_reg``            LINK_LEN-bit shift stage
vc_tap_link_reg             ``request``              N_TAPS-bit staged selection
vc_tap_link_ctrl            ``enabled``              N_TAPS synchronized enables
vc_tap_link_ctrl            ``linked``               N_TAPS path selects
vc_tap_link_ctrl            ``park_tms``             parking TMS value
vc_tap_link_ctrl            ``oe_window``            TDO enable window (falling edge)
==========================  =======================  ========================================

Link register
=============

Selected while ``ext_select`` is 1 (TAP_LINK current in vestige_clamp).
LINK_LEN = 16 bits, bit 0 nearest TDO (shifted out first):

=======  ==========  ===================================  ==================================
bits     name        Capture-DR loads                     Update-DR
=======  ==========  ===================================  ==================================
7:0      LINK        ``linked``: the TAPs in the chain    ``request``: bit i asks for TAP i;
                     now; 0 at and above N_TAPS           bits at and above N_TAPS are
                                                          dropped (absent TAPs)
15:8     ENABLED     ``enabled``: the chip-side enables   ignored (write 0)
                     as synchronized; 0 at and above
                     N_TAPS
=======  ==========  ===================================  ==================================

- Capture-DR (rising edge, ``ext_select`` and ``ext_capture_dr``) loads the
  shift stage; Shift-DR (rising edge) shifts ``ext_tdi`` into bit 15 and bit
  0 out. ``ext_tdo`` is bit 0 of the shift stage, a rising-edge flop;
  vestige_clamp retimes it to the falling edge.
- Update-DR (falling edge, ``ext_select`` and ``ext_update_dr``) loads
  ``request`` from bits N_TAPS-1:0. The chain does not change here.
- Every falling edge in Test-Logic-Reset (tracker) clears ``request``.
- TRST* and POR clear ``request`` asynchronously. The shift stage has no
  reset: it is loaded at Capture-DR before any bit reaches TDO.

LINK reads what is linked, not what was asked: a request for an absent or
disabled TAP reads back 0 after the next Run-Test/Idle. A Capture-DR reached
from Update-DR without passing Run-Test/Idle still reads the old chain.

Link changes
============

Every falling edge of TCK at which the tracker is in Run-Test/Idle loads::

    linked[i] <= request[i] AND enabled[i]

No other synchronous change of ``linked`` exists; TRST* and POR clear it
asynchronously. Outside Run-Test/Idle ``linked`` is stable, and with it every
select of the TMS, TDI and TDO muxes.

Each internal TAP's TMS::

    tap_tms[i] = linked[i] ? tms : park_tms

``park_tms`` is 1 from TRST* or POR until the first falling edge after their
release, and 0 from then on. So an unlinked TAP gets TMS high under reset and
low from a flop otherwise: with its select stable, nothing the chip TMS does
reaches it.

Per-TAP life cycle (``linked[i]`` and the TAP's own state):

::

          TRST* or POR asserted, from any state (asynchronous)
                                |
                                v
                    +-----------------------+
                    | RESET                 |  tap_trst_n = 0 while asserted,
                    | linked = 0            |  tap_tms = park_tms = 1 until the
                    | TAP in Test-Logic-Rst |  first falling edge after release
                    +-----------+-----------+
                                | first falling edge after release: park_tms = 0;
                                | the next rising edge takes the TAP to Run-Test/Idle
                                v
                    +-----------------------+
          +-------->| PARKED                |  tap_tms = 0, TAP sits in Run-Test/Idle,
          |         | linked = 0            |  not in the TDI/TDO chain
          |         +-----------+-----------+
          |                     | falling edge in Run-Test/Idle with
          |                     | request[i] AND enabled[i]
          |                     v
          |         +-----------------------+
          |         | LINKED                |  tap_tms = tms, follows the chain
          |         | linked = 1            |  state for state
          |         +-----------+-----------+
          |                     | falling edge in Run-Test/Idle with
          +---------------------+ NOT (request[i] AND enabled[i])

Joining. At the falling edge in Run-Test/Idle that sets ``linked[i]``, the
parked TAP and the chain both stand in Run-Test/Idle. From there on the TAP
gets the chip TMS; the first rising edge that samples it is the one that ends
this Run-Test/Idle period, at which every TAP of the new chain moves to the
same state.

Leaving. At the falling edge in Run-Test/Idle that clears ``linked[i]``, the
TAP stands in Run-Test/Idle with the chain. From there on its TMS is 0; at
the next rising edge it stays in Run-Test/Idle whatever the chain does.

One Run-Test/Idle period is enough: Update-DR, Run-Test/Idle, Select-DR-Scan
applies the request at the falling edge in Run-Test/Idle, and a joining TAP
enters Select-DR-Scan with the chain.

Timing of a TAP joining (request written, then one Run-Test/Idle period)
and of a TAP leaving (request cleared). Each period is labelled with the
state entered at its rising edge; X marks a falling edge::

   Joining:
   tck         /~~~\___/~~~\___/~~~\___/~~~\___/~~~\___
   chain       |Upd-DR |RTI    |Sel-DR |Cap-DR |Shf-DR
   request[i]  = 0 X= 1 ===============================
   linked[i]   = 0 ========X= 1 =======================
   tap_tms[i]  = park 0 ===X= chip tms ================
   TAP i       |RTI    |RTI    |Sel-DR |Cap-DR |Shf-DR
                   ^       ^   ^
                   |       |   first rise that samples the chip TMS: chain and
                   |       |   TAP i were both in RTI before it
                   |       fall in RTI: linked[i] and the TMS mux switch
                   fall in Update-DR: request loads

   Leaving:
   tck         /~~~\___/~~~\___/~~~\___/~~~\___/~~~\___
   chain       |Upd-DR |RTI    |Sel-DR |Cap-DR |Shf-DR
   request[i]  = 1 X= 0 ===============================
   linked[i]   = 1 ========X= 0 =======================
   tap_tms[i]  = chip tms =X= park 0 ==================
   TAP i       |Upd-DR |RTI    |RTI    |RTI    |RTI

The TDI and TDO selects are ``linked`` itself and switch at the same falling
edge in Run-Test/Idle: the Capture-DR of the joining example already sees
TAP i in the chain.

Test-Logic-Reset
----------------

Through the TMS, the chain reaches Test-Logic-Reset with its linked TAPs,
which get the chip TMS and so take every step with vestige_clamp. While the
tracker is in Test-Logic-Reset:

- ``request`` is cleared at each falling edge; ``linked`` keeps its value, so
  the linked TAPs stay in Test-Logic-Reset with the chain as long as it does
  and are reset there like vestige_clamp.
- Every way out of Test-Logic-Reset is Run-Test/Idle, for at least one TCK
  period, before any Capture-IR or Capture-DR. Its first falling edge loads
  ``linked = request AND enabled = 0``: every internal TAP is parked there,
  in Run-Test/Idle, where it stands with the chain. The first capture after
  Test-Logic-Reset sees vestige_clamp alone and its IDCODE.
- A parked TAP sees none of this: its TMS is 0, it stays in Run-Test/Idle and
  keeps its instruction. It is unlinked after Test-Logic-Reset, so this is
  consistent; a debugger that links it again finds it in Run-Test/Idle with
  the instruction it had when it was parked. To reset an internal TAP's test
  logic without TRST*, link it and pass Test-Logic-Reset.

TRST* and POR
-------------

TRST* or POR (``tck_rst_n`` low) at once: ``tap_trst_n`` of every internal
TAP falls (each is reset to Test-Logic-Reset), ``linked`` and ``request``
clear, ``park_tms`` is set, the tracker enters Test-Logic-Reset, and chip TDO
and TDO enable come from vestige_clamp. At the release every internal TAP
sees TMS high, so it stays in Test-Logic-Reset whatever edge the release
lands near (the first block's integration note, applied to the TAPs this
block drives); at the first falling edge after the release ``park_tms``
falls and the next rising edge parks each TAP in Run-Test/Idle. No request
can be written within those two edges (it takes an IR and a DR scan).

Chip-side enable
----------------

``tap_enable[i]`` is an asynchronous level, synchronized into TCK by a
vc_sync_2ff_arst reset to 0 by ``tck_rst_n`` (see `Reset scheme`_). ``tap_enable`` sampled at
rising edge k is in ``enabled`` from rising edge k+1 on: a Capture-DR at
edge k+2 or later reads it, and so does every falling edge after edge k+1.

A TAP is linked only where its synchronized enable is 1 at the falling edge
in Run-Test/Idle. An enable that drops while the TAP is linked takes it out
at the next falling edge in Run-Test/Idle; earlier would take it out of step
with the chain. An enable that rises again relinks the TAP at a falling edge
in Run-Test/Idle only if its request bit is still set.

TDI/TDO chain
=============

::

   stage 0 = vc_tdo, vc_tdo_oe
   tap_tdi[i]        = stage i
   stage i+1         = linked[i] ? (tap_tdo[i], tap_tdo_oe[i]) : stage i
   tdo               = stage N_TAPS (TDO)
   tdo_oe            = stage N_TAPS (enable) AND oe_window

The chain is a ripple of N_TAPS two-input muxes on each of TDO and TDO
enable, with flop-driven selects that change only in Run-Test/Idle, where
every TAP's TDO enable is 0 (1149.1 enables TDO in Shift-IR and Shift-DR
only). The chip's ``tdo_oe`` is the last linked TAP's enable: every TAP of
the chain is in the same state, so its enable is the chain's.

Synthesized mux gates are not hazard-free in general (a product-of-sums mux
can pulse while its select changes even with both inputs at 0), so the chip's
enable also passes an AND with ``oe_window``, a falling-edge flop of
vc_tap_link_ctrl loaded with "tracker in Shift-IR or Shift-DR", the same
timing as a TAP's own TDO enable flop. It is 0 across every edge at which
``linked`` changes, and an AND with one input held at 0 cannot pulse. It
also keeps the chip's TDO enable to the shift states even if an internal TAP
drives its enable elsewhere. Synthesis may merge the AND into a complex gate;
nothing in the flow checks that ``oe_window`` stays a controlling input of
the gate that drives ``tdo_oe`` (known issue). The same holds for the TMS
muxes: a parked TAP's TMS is steady only while the mux cell passes the
parking flop alone. TDO itself may change when the chain changes; it is only valid
where ``tdo_oe`` is 1.

Timing: every TAP launches TDO at the falling edge and samples TDI and TMS at
the rising edge, so each path through the chain muxes has half a TCK period
(20 ns at 25 MHz):

=====================================  ==============  ===============  ======================
path                                   launched        captured         through
=====================================  ==============  ===============  ======================
``vc_tdo`` -> ``tap_tdi[i]``           fall            rise (TAP i)     i muxes
``tap_tdo[j]`` -> ``tap_tdi[i]``, i>j  fall (TAP j)    rise (TAP i)     i-j muxes
``vc_tdo``, ``tap_tdo[j]`` -> ``tdo``  fall            rise (tester or  up to N_TAPS muxes
                                                       next component)
``tms`` -> ``tap_tms[i]``              fall (tester)   rise (TAP i)     one mux
control flops -> outputs               fall            rise (TAP i,     up to N_TAPS muxes
                                                       tester)
=====================================  ==============  ===============  ======================

The control flops are ``linked``, ``park_tms`` and ``oe_window``, all on
the falling edge. The flow's constraints give every port 20% of the period
(8 ns) as external delay, the design's own budget, leaving 4 ns inside the
block for the longest half-period path, from an input launched at the
falling edge to an output captured at the rising edge. Hold is never at risk on these paths: launch and capture are half a
period apart.

Timing sign-off
---------------

The block closes at TCK 25 MHz on IHP SG13G2 with the stock OpenROAD flow
and its own settings and constraints (``flow/tap_link``): every port has a
delay, the falling-edge inputs (``tms``, ``tdi``, ``ext_tdi``, ``ext_select``,
``vc_tdo``, ``vc_tdo_oe``, ``tap_tdo``, ``tap_tdo_oe``) against the falling
edge, ``ext_tdo`` against the falling edge at which vestige_clamp samples
it, every other port against the rising edge. There is no timing exception.
``make timing-tap_link`` (the fragment ``flow/tap_link/timing.mk``) runs
the flow to the routed layout and reports the worst setup and hold slack at
the slow and fast corners after synthesis, placement, clock-tree synthesis
and routing (extracted parasitics), the half-period chain paths, and slew,
capacitance and fanout violations from placement on. It does not judge
routing completeness or router DRC.

Reset scheme
============

``tck_rst_n`` = TRST* AND POR, made once in vc_tap_link_tracker. Asynchronous
reset is used only where the state must be right with TCK stopped:

=======================  ===========  ==============================================================
flops                    reset        why asynchronous
=======================  ===========  ==============================================================
tracker ``state``        tck_rst_n    1149.1: TRST* puts the TAP in Test-Logic-Reset with no TCK
                                      edge; the tracker must agree with vestige_clamp's TAP
``linked``               tck_rst_n    the chain returns to vestige_clamp alone and chip TDO to
                                      vestige_clamp's at TRST*/POR, TCK stopped
``request``              tck_rst_n    TRST*/POR clear the selection with TCK stopped; otherwise
                                      the next Run-Test/Idle would link the old request again
``park_tms`` (preset)    tck_rst_n    internal TAPs must see TMS high across their own reset
                                      release (no recovery race into a wrong state)
``oe_window``            tck_rst_n    chip TDO driver off from power-up, TCK stopped
enable synchronizers     tck_rst_n    ``enabled`` is defined (0) from power-up and after TRST*
                                      with TCK stopped; the enable reaches it two rising edges
                                      after TCK runs, before any read (below)
=======================  ===========  ==============================================================

``tap_trst_n`` is ``tck_rst_n`` itself (a gate, no flop). The link shift
stage is datapath and has no reset. Test-Logic-Reset clears ``request``
synchronously (falling edge).

The enable synchronizers reset to 0 with the rest of the link state. After
a reset ``enabled`` follows ``tap_enable`` from the second rising edge once
TCK runs; nothing reads it sooner: both a Capture-DR of the link register
and a request need TAP_LINK loaded by an IR scan first, at least ten TCK
edges after reset, and ``linked`` is ``request AND enabled`` with
``request`` 0 until then.

Readings
========

Test-Logic-Reset and the Run-Test/Idle rule. The selection returns to
vestige_clamp alone at Test-Logic-Reset, and a link change happens only in
Run-Test/Idle. Both hold because ``request`` clears in Test-Logic-Reset and
``linked`` follows it at the next Run-Test/Idle, which every path out of
Test-Logic-Reset passes before any capture. Clearing ``linked`` in
Test-Logic-Reset itself would also be safe (every TDO enable is 0 there) but
would send a linked TAP to Run-Test/Idle while the chain stays in
Test-Logic-Reset; this block keeps the linked TAPs in step instead.

``tdi`` port. The chip's TDI goes straight to vestige_clamp, the first stage
of the chain; the link register takes its serial input from ``ext_tdi`` as
every extension register does. The port is on the top so that the block's
TAP pins are the chip's whole TAP; nothing inside reads it.

``ext_run_test_idle`` and ``ext_test_logic_reset``. The block decides by its
own tracker, so it works with any TAP that follows the chip pins. The two
inputs are kept on the port so that the bound checker can compare the
tracker with vestige_clamp's state at the block's ports; the RTL does not read
them.

Absent TAPs. Request bits at and above N_TAPS are not stored; LINK and
ENABLED read 0 there. Writing all ones and reading LINK back after
Run-Test/Idle tells a debugger which TAPs exist and are enabled.

Disabled TAPs. "A TAP that the chip disables is never linked" is read as:
it never joins, and a linked TAP whose enable drops leaves at the next
falling edge in Run-Test/Idle, not at once, since leaving elsewhere would put
it out of step with the chain. Until then its TDO stays in the chain.

Chip TDO is combinational. Retiming the last TAP's TDO would add half a
period of latency and break the falling-edge TDO rule; the mux selects are
flops and change only where TDO is off, so the combinational output is safe.

Integration notes
=================

- TCK reaches vestige_clamp, this block and every internal TAP from one
  clock net, ungated; the half-period paths above assume the same TCK at
  every TAP.
- An internal TAP is reset only by its ``tap_trst_n`` (and its own power-on
  reset where that is also in ``por_n``). A TAP reset by other means while
  linked leaves step with the chain.
- Hold TMS high while TRST* or POR is released, as for vestige_clamp; the
  internal TAPs get TMS high from ``park_tms`` anyway.
- A debugger declares the TAPs in the order it counts them. OpenOCD counts
  from TDO, so it declares internal TAP N_TAPS-1 first, down to TAP 0, then
  vestige_clamp; every internal TAP is disabled at start, and enabling TAP i
  scans the link register with bit i set and passes Run-Test/Idle (a
  tap-enable event).

Verification plan
=================

Written from this specification by the verification engineer. The bound
checkers are expected to hold, among others:

- a parked TAP's TMS is low: at every rising edge, ``linked[i] = 0`` and
  ``park_tms = 0`` imply ``tap_tms[i] = 0``; ``park_tms`` is 1 only from
  TRST*/POR to the first falling edge after release;
- ``linked`` changes only at a falling edge where the tracker was in
  Run-Test/Idle (or asynchronously at TRST*/POR), and so does every chain
  select; ``linked[i]`` implies ``request[i]`` and ``enabled[i]`` as they
  were at that edge;
- the tracker agrees with vestige_clamp's state (``ext_run_test_idle``,
  ``ext_test_logic_reset`` at the ports; the TAP state in the integration
  bench);
- every linked TAP's state equals the tracker's state (behavioural TAP
  models expose theirs); a parked TAP stays in Run-Test/Idle (from the
  second rising edge after a TRST*/POR release);
- chip ``tdo_oe`` is 0 outside Shift-IR and Shift-DR (``oe_window``) and
  never pulses when ``linked`` changes.

Tests use behavioural 1149.1 TAP models of different IR lengths and IDCODEs,
random link changes interleaved with scans, checked by a reference model of
the whole chain; OpenOCD runs as a peer with the internal TAPs declared and
enabled through tap-enable events.

==========================================================
herd_tam_prpg: LFSR and phase-shifter pattern source
==========================================================

``herd_tam_prpg`` is a companion top of herd-tam: a pseudo-random pattern
generator (PRPG) that sits on the TAM's forward path between the engine and
the wrappers and, when started, drives the inward beat protocol itself, with
stimulus from a linear feedback shift register (LFSR) and a phase shifter
instead of fetched records. It fetches nothing and compares nothing: it is a
stimulus source for burn-in, and with a response compactor on the return path
for field self-test. Idle, it is one pipeline flop of the engine's TAM. It
changes neither the engine nor the wrapper, and is usable alone.

.. contents::
   :local:
   :depth: 1

System view
===========

::

                    Wishbone B4 pipelined
     host ====> ctl_* (PRPG control slave)
                       |
     +-----------------+------ herd_tam_prpg ----------------------------+
     | regs (ID, SEED, PAT_COUNT, SHIFT_BEATS, TILE_MASK, CTRL, STATUS,  |
     |       ERROR, IRQ, RUN_CYCLES, LFSR)                               |
     | seq: slot / beat / pattern counters   gen: LFSR -> phase shifter  |
     |                        \                /                         |
     | eng_wpi_i ------------> [ stage: one flop per WPI lane and  ] ----+--> wpi_o
     | eng_wpc_i[k] ---------> [ per WPC strobe; forward or own    ] ----+--> wpc_o[k]
     | eng_busy_i -----------> START check, collision check             |
     +-------------------------------------------------------------------+
          ^ eng_wpi_i, eng_wpc_i            | wpi_o (broadcast), wpc_o[k]
          | (from the engine, or from       v
          |  integrator TAM flops)     wrapper 0 .. N_TILES-1
     herd_tam_engine wpi_o, wpc_o      wpo[k] returns to the engine directly

Only WPI and the WPC strobes pass the PRPG; the WPO return path, the serial
daisy chain and the WSC do not. The wrappers are put into INTEST by the
engine's serial controller (or a TAP) before a PRPG run, as for an engine
inward run; the PRPG does not touch the WIR.

One clock, ``clk`` (50 MHz), as for the engine and the wrappers: every strobe
is a synchronous enable sampled on the rising edge. ``rst_n`` is active low;
``herd_tam_rst_sync`` asserts the block's reset asynchronously and releases it
through two flops. Every control flop is reset.

Parameters
==========

.. list-table::
   :header-rows: 1
   :widths: 16 10 22 52

   * - parameter
     - default
     - legal
     - meaning
   * - ``N_TILES``
     - 16
     - 4 to 64
     - tiles on the TAM (the engine's value)
   * - ``TAM_W``
     - 8
     - 1 to 8
     - TAM lanes per tile (the engine's value)
   * - ``CHAIN_LEN``
     - 256
     - 1 to 4,095 x ``TAM_W``
     - scan cells a tile exposes in inward test; the reset value of
       SHIFT_BEATS is ceil(CHAIN_LEN / TAM_W), as in the engine
   * - ``PRPG_W``
     - 32
     - 16, 24, 32
     - LFSR length; selects the polynomial and the phase-shifter taps below

Elaboration stops on any value outside its legal range. The three legal
widths are few on purpose: the reference model checks the period of each and
the lane separation of every width and ``TAM_W``.

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 24 7 20 49

   * - port
     - dir
     - width
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock, asynchronous active-low reset
   * - ``ctl_cyc_i``, ``ctl_stb_i``, ``ctl_we_i``
     - in
     - 1
     - control slave, Wishbone B4 pipelined
   * - ``ctl_adr_i``
     - in
     - 8
     - byte address (bits 1:0 ignored)
   * - ``ctl_dat_i`` / ``ctl_dat_o``
     - in/out
     - 32
     - write / read data
   * - ``ctl_sel_i``
     - in
     - 4
     - byte enables for writes
   * - ``ctl_ack_o``, ``ctl_err_o``, ``ctl_stall_o``
     - out
     - 1
     - termination; ``ctl_stall_o`` is always 0
   * - ``eng_wpi_i``
     - in
     - ``TAM_W``
     - the engine's WPI (its ``wpi_o``, or the last integrator flop before
       the PRPG); tie to 0 without an engine
   * - ``eng_wpc_i``
     - in
     - ``wpc_t [N_TILES-1:0]``
     - the engine's per-tile strobes; tie to 0 without an engine
   * - ``eng_busy_i``
     - in
     - 1
     - the engine side claims the TAM (Hand-over); tie to 0 without an engine
   * - ``wpi_o``
     - out
     - ``TAM_W``
     - broadcast stimulus to every wrapper's ``wpi_i``, from a flop
   * - ``wpc_o``
     - out
     - ``wpc_t [N_TILES-1:0]``
     - per-tile strobes to wrapper k's ``wpc_i``, from flops
   * - ``run_busy_o``
     - out
     - 1
     - STATUS.BUSY: the PRPG owns the TAM or is about to (Hand-over)
   * - ``irq_o``
     - out
     - 1
     - level interrupt

``wpc_t`` is the package's three strobes (shift, capture, update). Every
output is a flop output except ``ctl_stall_o`` (a constant), ``run_busy_o``
(the OR of two flops) and ``irq_o`` (AND and OR of flops); no input reaches
an output through logic alone.

The forwarding stage
====================

The stage is one flop for each WPI lane and each WPC strobe of each tile. At
every edge it loads either the engine's TAM (forward) or the PRPG's own slot
(own); it never ORs the two, so a strobe is never merged.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - edge
     - ``wpc_o`` loads
     - ``wpi_o`` loads
   * - forward (every edge that is not an issue edge of a PRPG run)
     - ``eng_wpc_i``, every tile, all three strobes
     - ``eng_wpi_i``
   * - own, first slot of a shift beat
     - the slot's strobe (below)
     - the phase shifter's beat value
   * - own, other slots
     - the slot's strobe
     - holds

So, idle, ``wpc_o`` and ``wpi_o`` in the clock after edge E are
``eng_wpc_i`` and ``eng_wpi_i`` of the clock ending at E, bit for bit: the
stage is one of the engine's ``TAM_LATENCY`` flops. With the PRPG in the
forward path the engine must be built with ``TAM_LATENCY`` >= 1, counting
the stage and any other flops the integrator adds on the round trip; the
engine's timing (its chapter, The TAM) is then unchanged. While ``rst_n`` or
the synchronised reset is low the stage holds 0: no strobe and WPI 0, and
nothing is forwarded.

Generator
=========

LFSR
----

The generator G is a ``PRPG_W``-bit Fibonacci LFSR (external XOR). Bits are
G[0] to G[W-1], W = ``PRPG_W``. One step:

::

     G'[0] = XOR of G[k - 1] over the taps k of the table below
     G'[i] = G[i - 1]                     for i = 1 .. W-1

     +------+   +------+         +--------+
     | G[0] |-->| G[1] |-->...-->| G[W-1] |
     +------+   +------+         +--------+
        ^          taps k: G[k-1] ---+
        +------------- XOR <---------+

The taps are those of "Efficient Shift Registers, LFSR Counters, and Long
Pseudo-Random Sequence Generators" (Xilinx application note, 1996), the table
of taps for maximum-length LFSR counters, stages numbered 1 to n with stage k
at G[k-1]. The note's XNOR feedback is replaced by XOR (the same taps give a
maximum-length sequence with either; with XOR the all-zero state is the one
outside the cycle). Each polynomial is primitive, so every non-zero seed runs
through all ``2^W - 1`` non-zero states.

.. list-table:: Polynomials
   :header-rows: 1
   :widths: 10 20 20 28 22

   * - ``PRPG_W``
     - taps k (table)
     - feedback bits of G (mask)
     - polynomial (taps as exponents)
     - period P = 2^W - 1
   * - 16
     - 16, 15, 13, 4
     - 15, 14, 12, 3 (0xD008)
     - x^16 + x^15 + x^13 + x^4 + 1
     - 65,535
   * - 24
     - 24, 23, 22, 17
     - 23, 22, 21, 16 (0xE1_0000)
     - x^24 + x^23 + x^22 + x^17 + 1
     - 16,777,215
   * - 32
     - 32, 22, 2, 1
     - 31, 21, 1, 0 (0x8020_0003)
     - x^32 + x^22 + x^2 + x + 1
     - 4,294,967,295

Sequence view. Let G_j be the state used for the run's shift beat j (below)
and a(j) = G_j[0]. Then G_j[i] = a(j - i): every stage carries the same
maximum-length sequence a, delayed by its index, with a periodic with period
P (indices taken modulo P), and a satisfies a(j) = XOR of a(j - k) over the
taps k.

Phase shifter
-------------

Lane s of the beat value (``wpi_o[s]``, s = 0 .. TAM_W - 1) is the XOR of
three stages of G, taken from the first ``TAM_W`` rows of the table for the
configured ``PRPG_W``; with ``TAM_W`` < 8 the other rows are not built. The
XOR of stages of an LFSR is the same sequence at another phase, so lane s
carries a shifted by its phase:

::

     wpi lane s in beat j  =  XOR of G_j[i] over the stages i of lane s  =  a(j + phase_s)

.. list-table:: Phase-shifter stages (bits of G) and lane phases
   :header-rows: 1
   :widths: 6 15 14 15 16 15 19

   * - lane
     - W = 16 stages
     - phase
     - W = 24 stages
     - phase
     - W = 32 stages
     - phase
   * - 0
     - 0, 8, 10
     - 41,907
     - 0, 11, 19
     - 9,673,147
     - 4, 27, 31
     - 336,917,171
   * - 1
     - 0, 5, 7
     - 8,895
     - 15, 18, 22
     - 1,359,058
     - 2, 8, 30
     - 2,489,997,279
   * - 2
     - 1, 14, 15
     - 58,538
     - 7, 10, 23
     - 13,896,172
     - 0, 24, 25
     - 1,407,108,799
   * - 3
     - 1, 5, 12
     - 25,223
     - 3, 12, 17
     - 5,504,290
     - 3, 13, 28
     - 3,568,722,868
   * - 4
     - 2, 6, 15
     - 49,576
     - 2, 4, 9
     - 11,675,761
     - 11, 19, 29
     - 876,495,079
   * - 5
     - 2, 6, 14
     - 17,458
     - 14, 16, 20
     - 3,080,682
     - 6, 22, 23
     - 3,021,884,065
   * - 6
     - 3, 7, 11
     - 816
     - 5, 6, 21
     - 16,033,314
     - 5, 9, 12
     - 1,940,632,712
   * - 7
     - 3, 12, 13
     - 34,076
     - 1, 8, 13
     - 7,957,314
     - 15, 18, 20
     - 4,095,559,436

The stages were chosen so that the eight phases lie close to the eighths of
the period, in the order 0, 1/2, 1/4, 3/4, 1/8, 5/8, 3/8, 7/8 of P, so a
narrower TAM takes a prefix with wider spacing. At W = 24 and 32 every stage
is used at most once; at W = 16 at most twice.

Separation. Lane b's sequence is lane a's shifted by ``d = (phase_b -
phase_a) mod P`` beats: ``lane_b(j) = lane_a(j + d)``. The separation of the
pair is ``min(d, P - d)``. Within any window of fewer beats than the
separation no lane repeats a stretch of another, so two scan chains fed by
different lanes never hold shifted copies of each other's stimulus within a
run shorter than that. The smallest separation over all lane pairs, per width
and ``TAM_W`` (no pair at ``TAM_W`` = 1):

.. list-table:: Minimum lane separation (beats)
   :header-rows: 1
   :stub-columns: 1
   :widths: 10 13 13 13 13 13 12 13

   * - ``TAM_W``
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - W = 16
     - 32,523
     - 15,892
     - 15,892
     - 7,669
     - 7,669
     - 7,669
     - 7,669
   * - W = 24
     - 8,314,089
     - 4,223,025
     - 4,145,232
     - 2,002,614
     - 1,721,624
     - 1,721,624
     - 1,715,833
   * - W = 32
     - 2,141,887,187
     - 1,070,191,628
     - 1,063,161,598
     - 530,613,720
     - 530,613,720
     - 530,613,720
     - 526,836,568

The stated shift, for every ``TAM_W`` from 2 to 8, is therefore at least
7,669 beats at W = 16, 1,715,833 at W = 24 and 526,836,568 at W = 32. A run
has ``PAT_COUNT x SHIFT_BEATS`` shift beats; at the default W = 32 that
separation exceeds any run the 16-bit PAT_COUNT and 12-bit SHIFT_BEATS allow
(at most 65,535 x 4,095 = 268,365,825 beats).

Example, W = 16, ``TAM_W`` = 8, SEED = 0xACE1 (``wpi_o`` lane 7 is the most
significant bit):

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - shift beat j
     - G_j
     - ``wpi_o``
   * - 0
     - 0xACE1
     - 0xAE
   * - 1
     - 0x59C3
     - 0x90
   * - 2
     - 0xB386
     - 0x63
   * - 3
     - 0x670C
     - 0x54
   * - 4
     - 0xCE18
     - 0xB1
   * - 5
     - 0x9C31
     - 0xD4

At W = 32 with SEED = 1 the first six states are 0x1, 0x3, 0x6, 0xD, 0x1B,
0x36 and ``wpi_o`` at ``TAM_W`` = 8 is 0x04, 0x04, 0x02, 0x0E, 0x0D, 0x43.

Seed and state. G loads SEED at the start of a run and steps once per shift
beat, at the first slot's issue edge, after that beat's value is taken: shift
beat j of the run (j = p x L + b for pattern p, shift beat b) drives
``wpi_o`` from G_j, with G_0 = SEED and G_(j+1) one step on from G_j. Capture
beats do not step G. After a run G holds G_J, J the number of shift beats
whose first slot issued (PAT_COUNT x L for a completed run); the LFSR
register reads it while the PRPG is idle, so software can check the end
state or continue the sequence by writing it back to SEED. A zero seed would
lock G at zero and is refused (Registers). There is no reseed within a run:
one seed gives the whole run.

The run
=======

A run uses the engine's inward beat protocol (its chapter, Beats, patterns
and records). L is SHIFT_BEATS, P is PAT_COUNT, both latched at START with
the tile mask.

- A beat is ``N_TILES`` consecutive issuing clocks, one slot for tile 0,
  1, ..., N-1 in that order. A tile whose tile-mask bit is 0 gets no strobe
  in its slot, and the slot still takes its clock.
- A pattern is L shift beats (``wpc_o[k].shift``) then one capture beat
  (``wpc_o[k].capture``). ``wpc_o[k].update`` is never driven by the PRPG.
- ``wpi_o`` takes a new beat value at the first slot of every shift beat and
  holds it through the beat; in the capture beat it holds the value of the
  pattern's last shift beat. It is the same for every tile.
- Slots issue one per clock with no gap: there is no fetch, so no stall.

Slot k of the run (k = t + N_TILES x (b + (L + 1) x p), tile t, beat b of
pattern p, b = L the capture beat) issues at edge ``I0 + k``: the stage
loads its strobe at that edge, so the strobe is high at the PRPG's pins in
the clock ending at ``I0 + k + 1``. At most one tile is strobed in a clock,
with one strobe.

Timing
======

E0 is the edge that accepts a legal START write on the control slave.

::

   edge         E0    E0+1   I0=E0+2  I0+1   ...   I0+NP(L+1)-1   Eend=I0+NP(L+1)
   START        [acc]
   start pulse  |=====|
   G            ..... SEED   step at every first slot of a shift beat ... G_J
   stage        fwd   fwd    own      own    ...   own            fwd
   slot issued               0        1      ...   last
   BUSY (read)         1 from a read accepted at E0+1 ... to one at Eend, then 0
   RUN_END, DONE IRQ                                              set at Eend

- At E0 RUN_END, ABORTED and RUN_CYCLES clear. At E0 + 1 the sequencer
  latches PAT_COUNT, SHIFT_BEATS and TILE_MASK and G loads SEED. The stage
  still forwards at E0 + 1.
- The first slot (tile 0, shift beat 0, pattern 0) issues at I0 = E0 + 2.
- The last slot (tile N-1, the capture beat of pattern P - 1) issues at
  ``I0 + N_TILES x P x (L + 1) - 1``; its strobe is high in the clock ending
  at the end edge ``Eend = I0 + N_TILES x P x (L + 1)``.
- At Eend the stage forwards again, BUSY falls, and RUN_END and
  IRQ_STATUS.DONE are set.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - quantity
     - value (clocks from the START accept edge E0 to the end edge)
   * - completed run
     - ``N_TILES x PAT_COUNT x (SHIFT_BEATS + 1) + C``
   * - fixed overhead C
     - 2 (the start pulse clock and the latch clock), for every parameter
       set and tile mask
   * - aborted run
     - ``Ax - E0``, Ax the abort edge (Abort and reset)

RUN_CYCLES counts the edges after E0 up to and including the end edge (it
saturates at 2^32 - 1), so after a completed run it reads the first row; a
read accepted at edge A during the run (E0 < A <= Eend) returns A - E0 - 1.

Example, ``N_TILES`` = 4, L = 2, PAT_COUNT = 1, TILE_MASK = 0b1011 (tile 2
inactive): slots issue at I0 .. I0 + 11, Eend = E0 + 14, RUN_CYCLES = 14.
Clock n is the clock ending at edge E0 + n:

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 12 12 12 24

   * - clock n
     - ``wpc_o[0]``
     - ``wpc_o[1]``
     - ``wpc_o[2]``
     - ``wpc_o[3]``
     - ``wpi_o``
     - stage loaded at E0 + n - 1
   * - 1, 2
     - fwd
     - fwd
     - fwd
     - fwd
     - fwd
     - forward
   * - 3
     - shift
     -
     -
     -
     - from G_0
     - own, slot 0
   * - 4, 5, 6
     -
     - shift (4)
     - (none)
     - shift (6)
     - from G_0
     - own, slots 1 to 3
   * - 7 to 10
     - shift (7)
     - shift (8)
     - (none)
     - shift (10)
     - from G_1
     - own, slots 4 to 7
   * - 11 to 14
     - capture (11)
     - capture (12)
     - (none)
     - capture (14)
     - from G_1
     - own, slots 8 to 11
   * - 15 on
     - fwd
     - fwd
     - fwd
     - fwd
     - fwd
     - forward

("fwd": the engine's TAM of the clock before.) After the run G holds G_2.

Hand-over
=========

The engine and the PRPG share the wrappers' WPI and WPC. The rule is that
the TAM changes hands only while both are idle: then no strobe is lost,
doubled or merged, because the stage forwards every engine strobe while the
PRPG is idle and no engine strobe exists while the PRPG runs.

``eng_busy_i`` is high while the engine side may put a strobe on the PRPG's
input. Connect it to a signal that is high from the engine's START until its
last strobe has passed the PRPG (the engine's run busy, STATUS.RUN_BUSY,
covers this for any ``TAM_LATENCY`` split, since the engine's run ends
``TAM_LATENCY + 3`` edges after its last issue). Where the engine brings no
such signal to a pin, tie ``eng_busy_i`` to 0: the PRPG then sees only the
strobes on its input, and software must read the engine's STATUS.RUN_BUSY as
0 before it starts the PRPG. Tied to 0, the START check protects the accept
clock only: a START in a clock of an engine run that carries no strobe (the
prefill window, an inactive tile's slot, a stall, the drain) is accepted,
the engine's later strobes are dropped with ERROR.COLLISION, and that engine
run's results are void with no error on the engine's side.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - case
     - rule and outcome
   * - PRPG START while the engine side is busy
     - refused by the PRPG: ERROR.START_ENGINE when ``eng_busy_i`` is high
       or any ``eng_wpc_i`` strobe is high in the clock ending at the accept
       edge; nothing runs, the stage keeps forwarding
   * - engine START while the PRPG is busy
     - the integrator's rule: software starts the engine only after reading
       the PRPG's STATUS.BUSY as 0 (or hardware that starts it waits for
       ``run_busy_o`` low). The PRPG cannot refuse it; it drops every engine
       strobe that reaches it while it owns the stage and reports it
       (next row)
   * - engine strobe or ``eng_busy_i`` high while the PRPG owns the stage
     - ERROR.COLLISION: in a clock ending at an issue edge of a PRPG run,
       ``eng_busy_i`` was high or an ``eng_wpc_i`` strobe was high; that
       strobe is not passed (the stage loads the PRPG's slot). The PRPG run
       goes on unchanged
   * - engine strobe in the clocks ending at E0 or E0 + 1
     - forwarded (E0 + 1 is a forward edge); one at E0 also refuses the
       START (first row)
   * - after the PRPG's end edge
     - the stage forwards from Eend on; the engine may start once software
       reads BUSY as 0

The stage owns the TAM exactly at the run's issue edges, I0 to the last
issue edge (or Ax - 1 after an abort). ``run_busy_o`` is high from the clock
after E0 to the end edge, so it covers the latch clock and every own strobe.

Abort and reset
===============

CTRL.ABORT accepted at edge Ea raises an abort pulse in the clock after it;
the abort is taken at Ax = Ea + 1 if a slot would issue at Ax (I0 <= Ax <=
the last issue edge):

- no slot issues at Ax or later; the last own strobe is the one issued at
  Ax - 1, high in the clock ending at Ax;
- Ax is the end edge: the stage forwards from Ax, BUSY falls, RUN_END,
  STATUS.ABORTED and IRQ_STATUS.DONE are set, RUN_CYCLES = Ax - E0;
- G holds the state after the shift beats whose first slot issued before Ax.

An abort taken at Ax = I0 (ABORT accepted at E0 + 1) ends the run with no
strobe and G = SEED. An abort pulse in the clock ending at Eend, after the
last slot, is ignored: the run completes. An abort while idle does nothing. A
CTRL write with both START and ABORT is an abort: START is ignored.

Reset (``rst_n`` low, at any time, also in the middle of a shift beat): the
stage's flops clear at once, so no strobe is driven from the reset's
assertion on; every register and the sequencer return to their reset values.
After the synchronised release the PRPG is idle and forwards from the first
edge. Tiles keep whatever a partial beat left in their chains; the engine's
WRSTN, not the PRPG, returns the wrappers to NORMAL.

Registers
=========

32-bit registers at byte offsets, with the engine's slave conventions: every
accepted request (CYC, STB, ``ctl_stall_o`` low) is acknowledged one clock
later, back-to-back requests are accepted, ``ctl_sel_i`` is honoured on
writes, any offset not listed answers ERR, writes to read-only registers are
acknowledged and ignored. Read data is the register's value in the clock of
the accept.

.. list-table::
   :header-rows: 1
   :widths: 8 15 8 17 52

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x00
     - ID
     - RO
     - 0x50520100
     - [31:16] 0x5052 ("PR"), [15:8] major version 1, [7:0] minor version 0
   * - 0x04
     - CONFIG
     - RO
     - parameters
     - [7:0] N_TILES, [11:8] TAM_W, [31:16] CHAIN_LEN
   * - 0x08
     - CTRL
     - WO
     - 0
     - [0] START, [1] ABORT; reads 0
   * - 0x0C
     - STATUS
     - RO
     - 0
     - [0] BUSY, [1] RUN_END (a run has ended since the last START),
       [2] ABORTED (that run was aborted), [3] ENG_BUSY (``eng_busy_i``,
       live)
   * - 0x10
     - ERROR
     - W1C
     - 0
     - [0] START_BUSY, [1] START_ENGINE, [2] EMPTY_MASK, [3] ZERO_COUNT,
       [4] ZERO_BEATS, [5] ZERO_SEED, [6] COLLISION
   * - 0x14
     - IRQ_EN
     - RW
     - 0
     - [0] DONE, [1] ERROR
   * - 0x18
     - IRQ_STATUS
     - W1C / RO
     - 0
     - [0] DONE (W1C, set at every run end, completed or aborted),
       [1] ERROR (RO, OR of ERROR)
   * - 0x1C
     - GEN_CONFIG
     - RO
     - parameters
     - [5:0] PRPG_W
   * - 0x20
     - SEED
     - RW
     - 0x00000001
     - [PRPG_W-1:0] the LFSR's start state; upper bits read 0. A write
       whose merged value is 0 in bits [PRPG_W-1:0] is refused
   * - 0x24
     - PAT_COUNT
     - RW
     - 0
     - [15:0] patterns in a run (P)
   * - 0x28
     - SHIFT_BEATS
     - RW
     - ceil(CHAIN_LEN / TAM_W)
     - [11:0] L
   * - 0x30, 0x34
     - TILE_MASK0, 1
     - RW
     - 0
     - tiles 31..0, 63..32; bits at or above N_TILES read 0
   * - 0x40
     - LFSR
     - RO
     - 0x00000001
     - [PRPG_W-1:0] G while BUSY is 0; 0 while BUSY is 1
   * - 0x60
     - RUN_CYCLES
     - RO
     - 0
     - clocks of the current or last run (Timing)

Offsets follow the engine's where the meaning is the same (CTRL, STATUS,
ERROR, IRQ, PAT_COUNT, SHIFT_BEATS, TILE_MASK, RUN_CYCLES). The generator G
resets to 0x00000001 (cut to ``PRPG_W`` bits), the same as SEED.

BUSY reads 1 from a read accepted at E0 + 1 to one accepted at the end edge.
SEED, PAT_COUNT, SHIFT_BEATS and TILE_MASK may be written at any time; a
write accepted after E0 takes effect at the next START. A legal START clears
RUN_END, ABORTED and RUN_CYCLES at its accept edge E0.
``irq_o = (IRQ_STATUS.DONE & IRQ_EN.DONE) | (IRQ_STATUS.ERROR &
IRQ_EN.ERROR)``. In ERROR and IRQ_STATUS.DONE a new event wins over a
write-one-to-clear in the same clock.

Errors
======

Error bits are sticky until written with one. An error bit is set at the
accept edge of the write it refuses (START or SEED); COLLISION at the issue
edge that ends a clock in which ``eng_busy_i`` or an ``eng_wpc_i`` strobe is
high (Hand-over). A refused START changes nothing else: no status bit, no
register, no strobe; the stage keeps forwarding and a running run goes on.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - event
     - outcome
   * - START while BUSY (including the start pulse clock)
     - ERROR.START_BUSY only; the running run is unaffected
   * - START, not busy, with ``eng_busy_i`` or an ``eng_wpc_i`` strobe high
       in the accept clock
     - ERROR.START_ENGINE only; nothing runs
   * - START, not busy, engine idle, with TILE_MASK 0, PAT_COUNT 0 or
       SHIFT_BEATS 0
     - EMPTY_MASK, ZERO_COUNT and ZERO_BEATS, each set when its condition
       holds (several at once possible); nothing runs
   * - SEED write whose merged value is 0 in bits [PRPG_W-1:0]
     - ERROR.ZERO_SEED; SEED keeps its value (so SEED is never 0 and a
       START never meets a zero seed); refused while busy or idle alike
   * - engine strobe or ``eng_busy_i`` while the PRPG owns the stage
     - ERROR.COLLISION; the strobe is dropped (Hand-over)
   * - CTRL.ABORT while idle, or in the end clock
     - nothing
   * - ``rst_n`` low in operation
     - no strobe from the assertion on; all registers at reset values;
       idle and forwarding after the release
   * - unmapped control address
     - ERR on the control slave

Bound assertions
================

``sva/herd_tam_prpg_sva.sv`` is bound into ``herd_tam_prpg`` for Verilator
runs. Control slave: no ACK or ERR without an accepted request one clock
earlier, ACK and ERR exclusive, ``ctl_stall_o`` 0, sticky error bits stay set
until written with one. TAM, stage: at most one tile's WPC in a clock
whenever the input had at most one the clock before, and always while the
PRPG owns the stage; at most one strobe of a tile in a clock while owned,
and never update; after a forward edge the outputs equal the inputs of the
clock before; after an own edge ``wpc_o`` equals the strobe of the
sequencer's slot. Beat protocol, against a run model of the checker's own,
which latches TILE_MASK, SHIFT_BEATS and PAT_COUNT from the register file at
the start pulse and counts slot, beat and pattern from The run and Timing
without reading the sequencer: after each issue edge ``wpc_o`` is exactly
the slot's strobe (shift for the slot's tile in shift beats 0 to L - 1,
capture in beat L, none for a tile outside the mask, never update); after
every other edge the stage forwards the engine's TAM of the clock before, so
there is no own strobe outside a run; ``wpi_o`` changes only at a shift
beat's first slot, where it takes the phase shifter's value; the sequencer
issues exactly at the model's issue edges; no own strobe at or after an
abort edge or after the end edge until the next START; BUSY is high from the
start pulse to the end clock; the run ends after the last slot or at the
abort edge. Reset: every strobe and WPI 0 while ``rst_n`` or the
synchronised reset is low; from the release to the first START the stage
only forwards. The end edge exactly ``N_TILES x P x (L + 1) + 2`` edges
after a completed run's E0, for every legal run; RUN_CYCLES after the end
equals the edges from E0 to it, saturated at 2^32 - 1; the LFSR never zero.

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - module
     - role
   * - ``herd_tam_prpg``
     - top: reset synchroniser and the units below
   * - ``herd_tam_prpg_regs``
     - control slave, register file, START and SEED checks, sticky errors,
       interrupt, RUN_CYCLES
   * - ``herd_tam_prpg_seq``
     - run state, slot, beat and pattern counters, abort, end; the issued
       slot
   * - ``herd_tam_prpg_gen``
     - LFSR (load at start, step per shift beat) and phase shifter
   * - ``herd_tam_prpg_stage``
     - the forwarding stage: WPI and WPC flops, forward or own, collision
       detect
   * - ``herd_tam_prpg_pkg``
     - register offsets and fields, the polynomial and phase-shifter tables,
       the configuration struct
   * - ``herd_tam_rst_sync``
     - reset synchroniser (shared with the engine)

Types ``wpc_t`` and the limits (``MAX_TILES``, ``PAT_W``, ``BEAT_W``,
``CTL_ADR_W``) come from ``herd_tam_pkg``.

=====================================
herd-tam specification
=====================================

herd-tam is an IEEE P1500 core test wrapper (``herd_tam_wrapper``, one per
tile) and one time-shared test engine (``herd_tam_engine``, one per chip) for
an ASIC built from many identical tiles. The engine fetches one 32-bit pattern
record per beat, broadcasts its stimulus to every tile over a parallel TAM,
serves one tile slot per clock round-robin, checks that tile's response under
mask and keeps a diagnosis context per tile. Identical tiles share one fetch
and one checker.

The wrapper follows "IEEE P1500 Embedded Core Testability Standard" (VLSI
design-for-test course notes, chapter 12, SoC test part 2), sections "Basic
structure of the standard" (wrapper, TAM, TCM), "Wrapper structure" (WBR,
WIR, WBY, WSI/WSO, WPI/WPO) and "Wrapper boundary register" (input and output
cells only, no bidirectional cell, TAM and analog ports may have no cell). The
standard's high-impedance cell state is replaced by a per-port safe value.

.. contents::
   :local:
   :depth: 1

System view
===========

::

                Wishbone B4 pipelined             Wishbone B4 pipelined
     host ====> ctl_*                                  pat_* ====> pattern memory
                 |                                       |
     +-----------+---------- herd_tam_engine ------------+------------------+
     | regs    seq (slot/beat/pattern, prefill, stall)   fetch + FIFO(4)    |
     |         tam_port: WPI/WPC drive flops, WPO mux, latency alignment    |
     |         checker: compare -> context RMW -> summary maps              |
     |         serial: WSC, WSI out, WSO in, external WSC select            |
     +----+--------------------+----------------------------------+--------+
          | wpi_o (broadcast)  | wpc_o[k] (one tile per clock)    | wsc_o, wsi_o
          v                    v                                  v
     +-----------+       +-----------+                      +------------+
     | wrapper 0 |------>| wrapper 1 |---- cascade ... ---->| wrapper N-1|
     |  tile 0   |       |  tile 1   |                      |  tile N-1  |
     +-----------+       +-----------+                      +------------+
          | wpo[0]             | wpo[1]                           | wpo[N-1]
          +--------------------+----------------------------------+--> wpo_i
     serial daisy chain: engine wsi_o -> wrapper 0 -> 1 -> ... -> N-1 -> engine wso_i

One clock, ``clk`` (50 MHz), runs the engine, the wrappers and the tiles' test
clock. WRCK of the standard is ``clk``: every WSC and WPC signal is a
synchronous enable sampled on the rising edge of ``clk``. In test modes the
wrapper gives its tile a clock enable, never a gated clock. There is no clock
domain crossing.

``rst_n`` is active low. Each top has a reset synchroniser
(``herd_tam_rst_sync``): assertion is asynchronous, deassertion is
synchronised by two flops. Every control flop is reset.

Parameters
==========

.. list-table::
   :header-rows: 1
   :widths: 18 10 14 58

   * - parameter
     - default
     - legal
     - meaning
   * - ``N_TILES``
     - 16
     - 4 to 64
     - tiles served by the engine (engine)
   * - ``TAM_W``
     - 8
     - 1 to 8
     - TAM lanes per tile, WBR segments per wrapper (both)
   * - ``CHAIN_LEN``
     - 256
     - 1 to 4,095 x ``TAM_W``
     - scan cells a tile exposes in inward test (core chains plus WBR
       cells); the reset value of SHIFT_BEATS is ceil(CHAIN_LEN / TAM_W)
       (engine)
   * - ``TAM_LATENCY``
     - 0
     - 0 to 3
     - pipeline flops an integrator inserts on the TAM round trip, in any
       split between the forward (WPI, WPC) and return (WPO) paths (engine)
   * - ``IN_W``, ``OUT_W``
     - 8, 8
     - 1 or more
     - functional input and output widths of the tile (wrapper)
   * - ``IN_EXCLUDE``, ``OUT_EXCLUDE``
     - 0
     - per bit
     - 1 = the bit has no WBR cell and passes straight through in every
       instruction: TAM and analog ports (wrapper)
   * - ``IN_SAFE``, ``OUT_SAFE``
     - 0
     - per bit
     - value driven on the core input / tile output when it is isolated
       (wrapper)

The wrapper needs at least ``TAM_W`` WBR cells (non-excluded bits), so that
no segment is empty; elaboration stops otherwise. The prefetch depth is fixed
at 4 records (``PREFETCH_DEPTH`` in the package).

The wrapper
===========

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 12 50

   * - port
     - dir
     - width
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock (also WRCK), asynchronous active-low reset
   * - ``wsc_i``
     - in
     - ``wsc_t``
     - SelectWIR, ShiftWR, CaptureWR, UpdateWR, WRSTN (synchronous, low)
   * - ``wsi_i`` / ``wso_o``
     - in/out
     - 1
     - serial data; ``wso_o`` is a mux of flop outputs
   * - ``wpc_i``
     - in
     - ``wpc_t``
     - this tile's parallel strobes: shift, capture, update
   * - ``wpi_i`` / ``wpo_o``
     - in/out
     - ``TAM_W``
     - parallel data; ``wpo_o`` lane s is the tail of segment s
   * - ``chip_wrp_func_i``
     - in
     - ``IN_W``
     - functional inputs from the chip nets (cascade wires among them)
   * - ``wrp_chip_func_o``
     - out
     - ``OUT_W``
     - functional outputs to the chip nets
   * - ``wrp_core_func_o``
     - out
     - ``IN_W``
     - to the core's functional inputs
   * - ``core_wrp_func_i``
     - in
     - ``OUT_W``
     - from the core's functional outputs
   * - ``wrp_core_clk_en_o``
     - out
     - 1
     - core clock enable
   * - ``wrp_core_scan_en_o``
     - out
     - 1
     - core scan enable (1 = chains shift)
   * - ``wrp_core_scan_o``
     - out
     - ``TAM_W``
     - scan-in of core chain s
   * - ``core_wrp_scan_i``
     - in
     - ``TAM_W``
     - scan-out of core chain s

Instructions
------------

The WIR is 4 bits. Opcodes are this project's own.

.. list-table::
   :header-rows: 1
   :widths: 12 8 14 14 12 10 10 20

   * - instruction
     - opcode
     - tile outputs
     - core inputs
     - core clock enable
     - core scan enable
     - serial DR
     - WPP
   * - NORMAL (reset)
     - 0x0
     - core outputs
     - tile inputs
     - 1
     - 0
     - WBY
     - idle, WPO = 0
   * - INTEST
     - 0x1
     - safe values
     - WBR input cells
     - WPC shift or capture
     - 1, 0 in a WPC capture clock
     - WBY
     - WBR segments with core chain s inside segment s
   * - EXTEST
     - 0x2
     - WBR update stages
     - safe values
     - 0
     - 0
     - WBR
     - WBR segments
   * - ISOLATE
     - 0x3
     - safe values
     - safe values
     - 1
     - 0
     - WBY
     - idle, WPO = 0
   * - BYPASS
     - 0xF and every undefined opcode
     - core outputs
     - tile inputs
     - 1
     - 0
     - WBY
     - ``TAM_W``-bit parallel bypass register

Opcodes 0x4 to 0x7 are held for the later companions (memory BIST, pattern
source, response compactor, health monitor); until they exist they decode as
BYPASS, like 0x8 to 0xE. The table gives each instruction once in force; a
change between INTEST, EXTEST and ISOLATE passes one intermediate clock first
(next section).

WIR and the glitch-free mode change
-----------------------------------

The WIR has a 4-bit shift stage and an update stage. The update stage holds
the opcode register (the raw opcode of the last UpdateWR or WRSTN: the target
instruction), the one-hot mode (``wir_mode_t``: the five instructions and
``transit``) and the path selects (``wrp_ctrl_t``), all flops. Every mux that
drives a wrapper output, a core input or a core control is selected by
``wrp_ctrl_t`` flops directly, never by a decode of the opcode, and shifting
the WIR never touches the mode. (Muxes that only feed flop D inputs, such as a
segment head choosing WSI or WPI, may use the strobes.)

.. list-table:: WIR actions (``wsc_i`` sampled at the rising edge; first match wins)
   :header-rows: 1
   :widths: 35 65

   * - condition
     - action
   * - ``wrstn`` = 0
     - shift stage and opcode register to NORMAL (the selects follow by the
       step rule below); WBR update stages to safe values
   * - ``select_wir`` and ``capture_wr``
     - shift stage loads the opcode register
   * - ``select_wir`` and ``shift_wr``
     - shift stage shifts right: ``wsi_i`` enters bit 3, bit 0 leaves on ``wso_o``
   * - ``select_wir`` and ``update_wr``
     - opcode register loads the shift stage; the mode change starts (below)

.. list-table:: Path selects (``wrp_ctrl_t``), one flop each
   :header-rows: 1
   :widths: 28 24 48

   * - select
     - set in
     - drives
   * - ``out_safe`` (OS), ``out_update`` (OU)
     - INTEST, ISOLATE; EXTEST
     - tile-output mux of every output cell: OS ? safe value : OU ? update
       stage : core output
   * - ``in_safe`` (IS), ``in_cell`` (IC)
     - EXTEST, ISOLATE; INTEST
     - core-input mux of every input cell: IS ? safe value : IC ? input cell
       shift stage : tile input
   * - ``clk_free``
     - NORMAL, BYPASS, ISOLATE
     - core clock enable held high
   * - ``core_test``
     - INTEST
     - core clock and scan enable follow WPC; core chain s inside segment s
   * - ``dr_wbr``
     - EXTEST
     - serial data register (WSO with ``select_wir`` low) is the WBR, else WBY
   * - ``wpp_wbr``, ``wpp_bypass``
     - INTEST, EXTEST; BYPASS
     - WPO is the WBR segment tails, the bypass register, or 0 (neither set)

Mode change. Every functional mux sees at most one of its two select flops
change per edge. Where an instruction change would flip both selects of one
mux, it takes two edges: E1, the UpdateWR edge, and E2 = E1 + 1. That mux has
both selects set in the clock between (the intermediate clock), so it passes
its old source up to E1, the safe value from E1 to E2 and its new source from
E2 (break before make: safe set at the first edge, cleared at the last). Every
other change, including every change to or from safe alone, is complete at
E1. NORMAL and BYPASS (and every undefined opcode) have the same functional
selects.

.. list-table:: Functional select changes (+ set, - cleared; "a ; b" is a at E1, b at E2)
   :header-rows: 1
   :stub-columns: 1
   :widths: 20 20 20 20 20

   * - from \\ to
     - NORMAL, BYPASS
     - INTEST
     - EXTEST
     - ISOLATE
   * - NORMAL, BYPASS
     - none
     - +OS +IC
     - +OU +IS
     - +OS +IS
   * - INTEST
     - -OS -IC
     - none
     - +OU +IS ; -OS -IC
     - +IS ; -IC
   * - EXTEST
     - -OU -IS
     - +OS +IC ; -OU -IS
     - none
     - +OS ; -OU
   * - ISOLATE
     - -OS -IS
     - +IC ; -IS
     - +OU ; -OS
     - none

In a one-edge change the mode and the other selects (``clk_free``,
``core_test``, ``dr_wbr``, ``wpp_wbr``, ``wpp_bypass``) take the new values at
E1. In a two-edge change they are all 0 in the intermediate clock (the old
instruction's cleared at E1, the new one's set at E2) and the mode is
``transit``:

.. list-table:: Clocks around a change from instruction A to B (E1: UpdateWR edge)
   :header-rows: 1
   :widths: 28 18 30 24

   * - in the clock
     - ending at E1 or earlier
     - intermediate (E1 to E2, two-edge changes only)
     - after the change
   * - opcode read by CaptureWR
     - A
     - B
     - B
   * - tile outputs, core inputs
     - A's sources
     - safe on a mux with both selects set, the common source of A and B on
       the other
     - B's sources
   * - core clock enable, scan enable
     - A's
     - 0, 0
     - B's
   * - WPO; WSO with ``select_wir`` low
     - A's
     - 0; WBY
     - B's
   * - WPC strobes, WSC data-register strobes
     - act under A
     - ignored: no WBR cell, WBY or bypass register moves
     - act under B
   * - WIR strobes (``select_wir`` high)
     - act
     - act (a second UpdateWR: below)
     - act

A CaptureWR in the UpdateWR clock wins and no update happens, so CaptureWR
reads A up to E1 and B from the clock after E1.

Step rule. The table above follows from one rule applied at every edge, which
also defines a second UpdateWR or WRSTN in the intermediate clock. At each
edge the opcode register first takes WRSTN (NORMAL) or UpdateWR; then each
functional select pair moves one step toward the pair of the opcode
register's instruction (the target):

.. list-table:: One step of a select pair (safe select, other select)
   :header-rows: 1
   :widths: 50 50

   * - pair before the edge, against the target pair
     - pair after the edge
   * - equal, or different in one select
     - the target pair
   * - different in both, safe select clear
     - safe select set, other select unchanged
   * - different in both, safe select set
     - safe select still set, other select the target's

If both pairs equal the target's after the edge, the mode and the other
selects are the target's; otherwise the mode is ``transit`` and the other
selects are 0. A pair is always within two steps of any target, so the
wrapper is settled at the last UpdateWR or WRSTN edge or at the edge after it.
A second UpdateWR in the intermediate clock loads the same opcode again (the
shift stage cannot change in that one clock) and changes nothing: the change
ends at E2. WRSTN low in the intermediate clock (it wins over UpdateWR) makes
NORMAL the target at E2; the selects continue from their intermediate values
and the wrapper is NORMAL at E3. Example, EXTEST to INTEST with WRSTN low in
the intermediate clock: E1 +OS +IC; E2 -OU -IC (both muxes safe, mode
``transit``); E3 -OS -IS, NORMAL. Without a pending change one WRSTN clock
gives NORMAL at its edge, since every instruction is one step from NORMAL;
WRSTN held low for two clocks or more, as the engine drives it, gives NORMAL
in every case. ``rst_n`` sets NORMAL asynchronously, at once, in any state
(also from an intermediate clock, where it may clear both selects of a mux
together).

Opcodes are shifted in least significant bit first. ``wso_o`` is shift-stage
bit 0 while ``select_wir`` is high; otherwise it is the tail of the selected
data register (WBY, or the WBR in EXTEST). Capture, shift and update of a data
register happen when ``select_wir`` is low and ``wrstn`` high, with the same
priority (see the strobe priority table).

WBY is one flop: it captures 0 on CaptureWR and takes ``wsi_i`` on ShiftWR.

Wrapper boundary register
-------------------------

An input cell is a shift stage with a capture mux. An output cell is a shift
stage plus an update stage; the update stage resets (``rst_n`` and WRSTN) to
the port's safe value, so shifting never disturbs the net it drives.

.. list-table:: Cell actions
   :header-rows: 1
   :widths: 20 40 40

   * - event
     - input cell
     - output cell
   * - shift (WPC shift in INTEST/EXTEST; ShiftWR in EXTEST)
     - take predecessor
     - take predecessor
   * - capture, INTEST
     - hold
     - shift stage takes the core output
   * - capture, EXTEST
     - shift stage takes the tile input
     - hold
   * - update, EXTEST
     - (none)
     - update stage takes shift stage

Cell placement is fixed at elaboration. Input cells are numbered j = 0, 1, ...
over the non-excluded input bits in ascending bit order; output cells
k = 0, 1, ... over the non-excluded output bits. Input cell j goes to segment
``j mod TAM_W``; output cell k goes to segment ``(n_in + k) mod TAM_W``, where
``n_in`` is the number of input cells. Segment lengths therefore differ by at
most one. Within a segment the order from head (WPI side) to tail (WPO side)
is: its input cells in ascending j, in INTEST the core chain s, then its
output cells in ascending k.

::

     WPI[s] -> [in cells of s] -> (INTEST: core chain s) -> [out cells of s] -> WPO[s]

     serial (EXTEST): WSI -> segment 0 head..tail -> segment 1 -> ... -> segment TAM_W-1 -> WSO

The serial WBR is the segments concatenated without the core chains; its
length is ``n_in + n_out``. The parallel bypass register (BYPASS) is
``TAM_W`` flops: on WPC shift each lane takes ``wpi_i``, and ``wpo_o`` shows
the register.

A WPC strobe acts only in INTEST, EXTEST (WBR) and BYPASS (bypass register);
in NORMAL, ISOLATE and an intermediate clock it is ignored and ``wpo_o`` is 0.
The core clock enable is ``clk_free | (core_test & (wpc.shift | wpc.capture))``;
scan enable is ``core_test & !wpc.capture``. Both are synchronous enables on
``clk``, and both are 0 in an intermediate clock.

.. list-table:: Strobes in one clock (per register, first match wins)
   :header-rows: 1
   :widths: 16 46 22 16

   * - instruction
     - WBR
     - WBY
     - bypass register
   * - NORMAL, ISOLATE
     - (none)
     - CaptureWR (takes 0), ShiftWR (takes ``wsi_i``)
     - (none)
   * - BYPASS
     - (none)
     - as in NORMAL
     - WPC shift (takes ``wpi_i``), whatever WPC capture and update do
   * - INTEST
     - WPC capture, WPC shift; WPC update does nothing
     - as in NORMAL
     - (none)
   * - EXTEST
     - both ports merged: capture (CaptureWR or WPC capture), then shift
       (ShiftWR or WPC shift), then update (UpdateWR or WPC update); a shift
       with ShiftWR runs on the serial path, even with a WPC shift in the
       same clock; a WPC shift alone runs on the parallel path
     - (none)
     - (none)
   * - intermediate clock
     - (none)
     - (none)
     - (none)

WSC strobes here are data-register strobes (``select_wir`` low, ``wrstn``
high), already reduced by their own priority (CaptureWR, ShiftWR, UpdateWR).
WPC strobes ignore ``select_wir`` and ``wrstn``: in a clock with ``wrstn`` low
they act under the instruction in force in that clock, except that the update
stages take their safe values (WRSTN beats an update). Strobes in the
UpdateWR clock act under the old instruction. In INTEST the core clock enable
is high in a clock with WPC shift or WPC capture; with both, the cells capture
and the core takes its functional clock (scan enable low).

Excluded bits connect ``chip_wrp_func_i[i]`` to ``wrp_core_func_o[i]`` and
``core_wrp_func_i[i]`` to ``wrp_chip_func_o[i]`` with no cell and no mux.

Reset: ``rst_n`` (through the synchroniser) resets every wrapper flop, the
mode to NORMAL and the update stages to their safe values. WRSTN low returns
the WIR to NORMAL synchronously by the step rule (previous section) and loads
the update stages with their safe values at its edge.

The parallel bypass register is a data register like WBY: only a WPC shift
in BYPASS writes it, ``rst_n`` clears it, and neither WRSTN nor a change of
instruction touches it.

.. list-table:: Parallel bypass register
   :header-rows: 1
   :widths: 40 22 38

   * - event
     - register
     - ``wpo_o``
   * - WPC shift in a clock with BYPASS in force (also with ``wrstn`` low,
       and in the UpdateWR clock that leaves BYPASS)
     - takes ``wpi_i``
     - the register
   * - ``rst_n`` low
     - 0, at once
     - 0 (NORMAL)
   * - WRSTN low, one clock or more
     - not cleared
     - 0 from the first WRSTN edge (NORMAL)
   * - another instruction, with any strobe in it or in an intermediate
       clock
     - held
     - that instruction's
   * - UpdateWR to BYPASS or an undefined opcode (one edge from any
       instruction)
     - as the old instruction leaves it (strobes in the UpdateWR clock act
       under the old one)
     - the register from the UpdateWR edge

So in the clocks of BYPASS before its first WPC shift ``wpo_o`` shows the
``wpi_i`` of the last WPC shift of an earlier BYPASS, across WRSTN and other
instructions, or 0 if none came since ``rst_n``. The first shift slot of a
BYPASS run samples that value (the sample is the register before the
shift): software masks the first shift beat unless it knows the register.

The TAM
=======

- ``wpi_o`` is one broadcast bus of ``TAM_W`` bits from an engine flop. It
  changes only at the first slot of a shift beat.
- ``wpc_o[k]`` are per-tile strobes from engine flops; at most one tile's
  strobes are active in a clock, and each strobe lasts one clock.
- ``wpo_i[k]`` returns from every tile (a star) to an N:1 mux in the engine.
- ``TAM_LATENCY`` flops may sit anywhere on the round trip. A slot issued at
  edge I drives its strobe in the clock after I (at the engine's pins). The
  engine samples tile k's WPO at edge ``I + 1 + TAM_LATENCY``. This is exact
  for any split, because a tile's WPO only changes at its own shift, which is
  ``N_TILES`` clocks away.

Serial daisy chain: the engine drives ``wsc_o`` (to every wrapper) and
``wsi_o`` (to wrapper 0); wrapper k's ``wso_o`` feeds wrapper k+1's ``wsi_i``;
wrapper N-1's ``wso_o`` returns to the engine's ``wso_i``. Each wrapper adds
one flop stage, so the chain has no combinational path through the tiles.

Beats, patterns and records
===========================

A beat is ``N_TILES`` consecutive issuing clocks, one slot for each tile
0, 1, ..., N-1 in that order, whether or not the tile is in the run's tile
mask (an inactive tile gets no strobe and no compare). L is SHIFT_BEATS.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - run mode
     - beats of one pattern
     - strobe per active tile
   * - inward
     - L shift beats, 1 capture beat (L + 1)
     - shift ... shift, capture
   * - outward
     - L shift beats, 1 update beat, 1 capture beat (L + 2)
     - shift ... shift, update, capture

The outward update beat lets every tile update before any tile captures,
whatever the cascade topology. Scan load of pattern p overlaps the unload of
the capture of pattern p-1: the response compared during pattern p's shift
beats is the capture of pattern p-1. Pattern 0's responses are the chains'
contents before the run and must be masked. Software appends one unload
pattern (stimulus don't care) to a pattern set, so a run of PAT_COUNT
patterns tests PAT_COUNT - 1 captures; the engine treats every pattern alike.

Record (one per shift beat, 32 bits, ``rec_t``):

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - bits
     - field
     - meaning
   * - 7:0
     - stimulus
     - lane s drives WPI[s] for the whole beat
   * - 15:8
     - expected
     - expected WPO lane s
   * - 23:16
     - mask
     - 1 = compare lane s
   * - 31:24
     - reserved
     - ignored

With ``TAM_W`` < 8 the upper bits of each lane are ignored. Capture and update
beats fetch nothing. The record of pattern p, shift beat b is at byte address
``PAT_BASE + 4 * (p * L + b)``.

Which bit is where. For a segment of length ``len_s`` <= L (WBR cells of the
segment plus, in INTEST, core chain s), position q = 0 is the head. The
response sampled on lane s in shift beat b is the content, at the last
capture, of position ``len_s - 1 - b`` when ``b < len_s``; for ``b >= len_s``
it is the stimulus of beat ``b - len_s`` of the current load and is masked.
The stimulus on lane s in beat b ends at position ``L - 1 - b``; beats with
``b < L - len_s`` fall off the tail and are don't care. The sampled value is
the tail before the beat's shift.

Worked example: N_TILES = 4, TAM_W = 4, a wrapper with 2 input cells and 3
output cells, core chains of 2, 3, 3 and 2 cells: CHAIN_LEN = 15, which is not
a multiple of TAM_W; L = ceil(15 / 4) = 4.

.. list-table:: Segments (head to tail)
   :header-rows: 1
   :widths: 12 58 10

   * - segment
     - cells
     - length
   * - 0
     - in0, core0[0], core0[1], out2
     - 4
   * - 1
     - in1, core1[0], core1[1], core1[2]
     - 4
   * - 2
     - core2[0], core2[1], core2[2], out0
     - 4
   * - 3
     - core3[0], core3[1], out1
     - 3

.. list-table:: Pattern p >= 1, lanes 3..0 (x = masked, - = don't care)
   :header-rows: 1
   :widths: 8 46 46

   * - beat
     - stimulus bit ends in
     - response compared (capture of pattern p-1)
   * - 0
     - -, out0, core1[2], out2 (q = 3)
     - out1, out0, core1[2], out2
   * - 1
     - out1, core2[2], core1[1], core0[1] (q = 2)
     - core3[1], core2[2], core1[1], core0[1]
   * - 2
     - core3[1], core2[1], core1[0], core0[0] (q = 1)
     - core3[0], core2[1], core1[0], core0[0]
   * - 3
     - core3[0], core2[0], in1, in0 (q = 0)
     - x, core2[0], in1, in0

Lane order in the table is 3, 2, 1, 0 left to right; lane 3's beat-3 mask bit
is 0 because segment 3 has only 3 positions, and lane 3's beat-0 stimulus
falls off its tail. In slot terms, tile k is served in clock ``4 * b + k`` of
each pattern, so tile 2's captured out0 leaves on lane 2 in the pattern's
clock 2 (beat 0, slot 2), at the edge that loads out0 with its new stimulus.

The engine
==========

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 14 48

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
     - termination, stall
   * - ``pat_cyc_o``, ``pat_stb_o``, ``pat_we_o``
     - out
     - 1
     - pattern master, Wishbone B4 pipelined; ``pat_we_o`` is 0
   * - ``pat_adr_o``
     - out
     - 32
     - byte address of a record
   * - ``pat_sel_o`` / ``pat_dat_o``
     - out
     - 4 / 32
     - 0xF / 0
   * - ``pat_dat_i``
     - in
     - 32
     - record
   * - ``pat_ack_i``, ``pat_err_i``, ``pat_stall_i``
     - in
     - 1
     - termination, stall
   * - ``wpi_o``
     - out
     - ``TAM_W``
     - broadcast stimulus
   * - ``wpc_o``
     - out
     - ``wpc_t [N_TILES-1:0]``
     - per-tile strobes
   * - ``wpo_i``
     - in
     - ``[N_TILES-1:0][TAM_W-1:0]``
     - per-tile responses
   * - ``wsc_o``, ``wsi_o`` / ``wso_i``
     - out/in
     - ``wsc_t``, 1 / 1
     - serial control and data to the daisy chain
   * - ``ext_wsc_i``, ``ext_wsi_i`` / ``ext_wso_o``
     - in/out
     - ``wsc_t``, 1 / 1
     - external WSC source (a chip-level 1149.1 TAP); ``ext_wso_o`` = ``wso_i``
   * - ``irq_o``
     - out
     - 1
     - level interrupt

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - module
     - role
   * - ``herd_tam_engine``
     - top: reset synchroniser and the units below
   * - ``herd_tam_regs``
     - control slave, register file, START/serial checks, interrupt
   * - ``herd_tam_fetch``
     - pattern master, prefetch FIFO, timeout, failing address
   * - ``herd_tam_fifo``
     - show-ahead FIFO of flops (depth, width parameters)
   * - ``herd_tam_seq``
     - run state, prefill, slot/beat/pattern counters, stall, abort, stop
       on fail, end, run and stall counters
   * - ``herd_tam_tam_port``
     - WPI and WPC drive flops, WPO N:1 mux, ``TAM_LATENCY`` alignment
   * - ``herd_tam_checker``
     - compare, context read-modify-write, summary maps, diagnosis port
   * - ``herd_tam_ctx_ram``
     - context RAM wrapper: one write port, one synchronous read port, flops
   * - ``herd_tam_serial``
     - WSC/WSI sequencer, WSO capture, external WSC select
   * - ``herd_tam_rst_sync``
     - reset synchroniser (also used by the wrapper)

Internal interfaces
-------------------

A pulse is high for exactly one clock. A unit's port is the signal's name
with ``_i`` or ``_o`` appended (``regs_cfg_o`` on regs, ``regs_cfg_i`` on
seq). "At edge E" means the flop update at
the rising edge E; "in the clock ending at E" means the combinational value
sampled by that edge.

.. list-table::
   :header-rows: 1
   :widths: 28 20 52

   * - signal
     - from -> to
     - meaning and timing
   * - ``regs_cfg`` (``run_cfg_t``)
     - regs -> fetch, seq, checker
     - live register values; latched by each unit on ``regs_run_start``
   * - ``regs_run_start``
     - regs -> fetch, seq, checker
     - pulse in the clock after a legal START write is accepted (a flop set
       at the accept edge E0); units latch the configuration at its end
       (edge E0 + 1)
   * - ``regs_run_abort``
     - regs -> seq
     - pulse in the clock after an ABORT or SOFT_RESET write is accepted
   * - ``regs_soft_reset``
     - regs -> serial
     - pulse in the clock after a SOFT_RESET write is accepted while no run
       is busy (one clock later if the pulse is high in the clock ending at
       the accept), else in the clock after the run's end edge, one pulse
       for all SOFT_RESETs accepted up to and including that edge (the
       accept raises ``regs_run_abort`` at once)
   * - ``seq_fetch_stop``
     - seq -> fetch
     - pulse in the clock after an abort or stop edge, or in the clock ending
       at a completed run's end edge: fetch drops CYC, empties the FIFO and
       ignores later ACK and ERR
   * - ``fetch_seq_rec``, ``fetch_seq_valid``
     - fetch -> seq
     - FIFO head; valid in the clock after the edge that sampled the ACK
   * - ``seq_fetch_pop``
     - seq -> fetch
     - pop the head at this edge (first slot of a shift beat)
   * - ``fetch_err``, ``fetch_timeout``
     - fetch -> seq, regs
     - exclusive pulses in the clock after ERR is sampled, or after the
       timeout count reaches FETCH_TIMEOUT; each aborts a run still in
       prefill or issue (Timing, Abort)
   * - ``fetch_regs_fail_addr``
     - fetch -> regs
     - address of the failing request, cleared at start
   * - ``seq_tam_issue`` (``slot_t``)
     - seq -> tam_port
     - combinational: ``valid`` = a slot issues at the end of this clock
   * - ``seq_tam_wpi``
     - seq -> tam_port
     - stimulus of the current shift beat, loaded into the WPI flop with a
       shift slot
   * - ``tam_chk_slot``, ``tam_chk_wpo``
     - tam_port -> checker
     - the slot and its WPO sample, both flops loaded at edge
       I + 1 + TAM_LATENCY
   * - ``seq_run_busy``
     - seq -> regs, checker
     - flop, high from edge E0 + 1 to the end edge
   * - ``seq_run_end``, ``seq_run_aborted``, ``seq_abort_cause``,
       ``seq_run_stopped``
     - seq -> regs, checker
     - pulse in the clock ending at the end edge, with the run's outcome
       (aborted and stopped are flops set at the abort or stop edge, cleared
       by the start pulse, never both 1; regs and checker take them only with
       the end pulse)
   * - ``chk_seq_fail``
     - checker -> seq
     - combinational: the compare in this clock has a failing bit (a valid
       active shift slot sampled at ``I+1+TL``); the sequencer stops on it
       at the edge ending this clock when STOP_ON_FAIL is latched
   * - ``seq_run_cycles``, ``seq_stall_cycles``
     - seq -> regs
     - counters (see Timing)
   * - ``chk_*_map``
     - checker -> regs
     - active, fail, abort, done, stop maps, ``N_TILES`` flops each
   * - ``regs_diag_index``, ``chk_diag_ctx``
     - regs <-> checker
     - diagnosis window (see Registers)
   * - ``regs_ser_start``, ``regs_ser_cmd``, ``regs_ser_din``, ``regs_wsc_ext``
     - regs -> serial
     - pulse in the clock after a legal SER_CMD write; command; data;
       external WSC select flop
   * - ``ser_busy``, ``ser_dout``
     - serial -> regs
     - busy flop from the edge ending the start pulse until the edge ending the
       last WSC action; received bits

Timing
======

Read latency is the number of clocks from the edge at which a request is
accepted (``pat_stb_o`` high, ``pat_stall_i`` low) to the edge that samples its
ACK; it is at least 1.
The pattern slave must drop its pending responses when CYC falls, as
Wishbone B4 requires: the engine ignores ACK and ERR while CYC is low, but a
late response after a new run has raised CYC again would be taken for that
run's record.

::

   clk       _/~\_/~\_/~\_/~\_/~\_/~\_/~\_/~\_ ... _/~\_/~\_/~\_
   ctl START  [acc]                                            E0 = accept edge
   start pulse     [===]                                      latched at E0+1
   pat_stb              [req]                                 accepted at E0+2
   pat_ack                   ... [ack]                        at E0+2+latency
   first slot                                    [I0]         I0 = E0 + N + 1

Run time. The engine waits a fixed prefill window: the first slot issues at
edge ``I0 = E0 + N_TILES + 1`` whatever the latency, which is enough when
latency <= N_TILES - 2 (record 0 reaches the FIFO at edge E0 + 2 + latency
and is usable one clock later). Slots then issue one per clock. The last slot
of an inward run issues at ``I0 + N_TILES * PAT_COUNT * (L + 1) - 1`` (a
capture slot, which writes no context) and the run ends ``TAM_LATENCY + 3``
edges later, at the end edge, where RUN_END, the done map and the DONE
interrupt status are set:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - quantity
     - value (clocks from the START accept edge E0 to the end edge)
   * - inward run
     - ``N_TILES * PAT_COUNT * (L + 1) + C``
   * - outward run
     - ``N_TILES * PAT_COUNT * (L + 2) + C``
   * - fixed overhead C
     - ``N_TILES + TAM_LATENCY + 3``
   * - with stalls
     - the above plus STALL_CYCLES
   * - run stopped on a fail
     - ``N_TILES + k + 2 * TAM_LATENCY + 5`` (plus the stall clocks before
       ``If``), k the failing slot's index (see Stop on fail below)

RUN_CYCLES holds the number of edges after E0 up to and including the end
edge (it saturates at 2^32 - 1). No lost slot happens while the read latency,
plus any STALL clocks before record 0 is accepted, is at most
``N_TILES - 2``; after record 0 no slot is lost while each request's STALL
clocks plus its read latency are at most ``N_TILES - 2``.

Stall. At the first slot of a shift beat the issue stage pops the next
record. If the FIFO is empty it holds: no slot issues, no strobe reaches any
tile, the slot counter does not advance, and STALL_CYCLES counts the clock,
except one ending at an abort or stop edge (Ax, S below).
Stalls happen only at beat boundaries; everything after the issue stage
drains, so a stall produces no compare.

Abort. An abort is taken at edge Ax: the edge ending the clock in which
``fetch_err``, ``fetch_timeout`` or ``regs_run_abort`` is high. An abort
that comes after the run's last slot has issued is ignored: the run completes. No slot issues at Ax or
later, in-flight slots drain, and the run ends at edge ``Ax + TAM_LATENCY + 2``
with the abort map set to the active map. An abort while idle does nothing.

Stop on fail (RUN_MODE.STOP_ON_FAIL). Let ``If`` be the issue edge of the
run's first failing slot (the first issued slot of an active tile whose
compare has a failing bit). Its fail bits are registered at the compare edge
``F = If + 2 + TAM_LATENCY``, and the stop is taken at that same edge, S = F:
the checker's compare result reaches the issue stage in the clock ending at F.
Like an abort, no slot issues at S or later; the slots issued before S
(issued at ``If + 1`` to ``If + 1 + TAM_LATENCY``, fewer if a stall falls
between) drain and are compared and written as usual, so they can add failing
tiles and count in every context. The run ends at the stop end edge

::

   Es = S + TAM_LATENCY + 2 = If + 2 * TAM_LATENCY + 4

with the stop map set to the active map (every active tile reads failed or
stopped, none passed; see The checker). With no stall before the failing slot,
``If = I0 + k``, where ``k = N_TILES * (Lp * p + b) + t`` counts the slots
before it (pattern p, beat b, tile t, ``Lp`` = L + 1 inward, L + 2 outward),
so RUN_CYCLES = ``N_TILES + k + 2 * TAM_LATENCY + 5``; stalls before If add
their clocks. STALL_CYCLES also counts a stall between If and S, which does
not move S. The stop is taken only while the issue stage still has slots to
issue (S <= the edge at which the run's last slot would issue, which is then
not issued); a failing compare at a later edge (the failing slot is one of
the run's last ``TAM_LATENCY + 2`` slots) is compared and recorded as usual
but is not a stop: the run completes at its normal end edge. An abort request
in the clock ending at S wins over the stop (the run is aborted); one that
comes after S is ignored like an abort after the last slot, and the run ends
stopped. A run
with no failing compare takes exactly the normal run time. The fetch stops as
for a software abort: the sequencer's fetch stop pulse is registered at S,
so CYC is high at most in the clock ending at S + 1 and low from the clock
ending at S + 2 on, no request is accepted after S + 1, the FIFO is emptied
and later ACK and ERR are ignored; an ERR sampled at S, or a timeout whose
count reaches FETCH_TIMEOUT in the clock ending at S, still sets its error
bit and FAIL_ADDR, while an ERR sampled at S + 1, or a timeout whose count
reaches FETCH_TIMEOUT in the clock ending at S + 1 or later (CYC may still
be high at S + 1), comes after the stop and is ignored like a later ACK: no
error bit, FAIL_ADDR stays 0. A stop is
neither an abort nor an error: STATUS.STOPPED reads 1, ABORTED 0, ABORT_CAUSE
0; RUN_END, IRQ_STATUS.DONE, RUN_CYCLES, STALL_CYCLES and the control-slave
stall after the end edge behave as for a normal end.

The checker
===========

::

   edge:   I             I+1+TL          I+2+TL                 I+3+TL
           issue         sample          compare + ctx read     merge + write
   seq --> [WPC,WPI] --> [WPO mux reg] --> [fail bits reg]  --> [ctx RAM write]
           [slot s0] -TL flops-> [slot] -> [slot]           --> [fail map]
                                           [ctx RAM read reg,
                                            valid bit reg]

- Each slot travels as one ``slot_t``. Only the issue stage stalls.
- Compare: ``fail = (wpo ^ expected) & mask & lanes``, where ``lanes`` has the
  low ``TAM_W`` bits set, for valid, active shift slots only; zero otherwise.
- Context read: the RAM read address is the slot's tile in the clock ending
  at ``I+2+TL``; a tile whose valid bit is 0 reads as an all-zero context.
- Merge (combinational, written at ``I+3+TL`` for every valid active shift
  slot, which also sets the tile's valid bit). With ``old`` the context read
  and ``skip`` the FAIL_SKIP value latched at START, when ``fail`` is not
  zero: ``fail_count`` increments (saturating at 0xFFFF), ``fail_union |=
  fail``, the sticky ``fail`` bit becomes 1, and if ``old.first_valid`` is 0
  and ``old.fail_count == skip`` the first-fail fields take the slot's
  pattern, beat and ``fail`` and ``first_valid`` becomes 1. The fail map bit
  of the tile is set at the same edge.
- Stop request: in the clock ending at ``I+2+TL`` the compare's OR of ``fail``
  goes to the sequencer (``chk_seq_fail``), which takes a stop on fail at
  that edge (see Timing).

Fail walk. The n-th failing compare of a tile (n = 1, 2, ...) sees
``old.fail_count = min(n - 1, 0xFFFF)``, so the first-fail fields record the
(FAIL_SKIP + 1)-th failing compare of the tile, in issue order, and
``first_valid`` says that there was one; ``first_valid`` makes the record
unique where the count saturates (FAIL_SKIP = 0xFFFF). With FAIL_SKIP = 0
the fields are those of the first fail and ``first_valid`` equals ``fail``.
A tile with FAIL_SKIP or fewer failing compares reads ``fail`` = 1 (if it has
any), ``first_valid`` = 0 and zero first-fail fields. Software lists every
fail of a tile by rerunning the same pattern set with FAIL_SKIP = 0, 1, 2,
... until ``first_valid`` reads 0 (or ``fail_count`` fails are listed).
Sticky fail, count, union and the fail map do not depend on FAIL_SKIP.

No slot hazard. A tile's context is read at ``I+2+TL`` and written one edge
later; the merge, FAIL_SKIP compare included, is combinational in the clock
between, so there is one update a clock. The tile's next visit issues no
earlier than ``I + N_TILES`` and reads no earlier than
``I + N_TILES + 2 + TL``, which is ``N_TILES - 1 >= 3`` edges after the write
for every legal ``N_TILES`` (>= 4) and ``TAM_LATENCY`` (the latency shifts
read and write alike). Stalls only lengthen the gap, and a stop or an abort
only removes later slots. So no read can meet a pending write of the same
tile and no forwarding is needed. A bound assertion keeps a pending-write
bit per tile (set when a slot that will write the tile is read, cleared by
its write) and fails on a pipeline read of a tile whose bit is set.

Context (``ctx_t``, 62 bits a tile, 3,968 bits at 64 tiles, in flops behind
``herd_tam_ctx_ram``). START clears every context in one clock by clearing
the valid vector.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - field
     - bits
     - meaning
   * - fail
     - 1
     - sticky: some compare of the tile failed
   * - first_valid
     - 1
     - the first-fail fields were recorded: the tile had at least
       FAIL_SKIP + 1 failing compares
   * - first_pattern
     - 16
     - pattern index p of the recorded failing compare (0 if none)
   * - first_beat
     - 12
     - shift beat index b of the recorded failing compare (0 if none)
   * - first_mask
     - 8
     - failing bits of the recorded failing compare (0 if none)
   * - fail_union
     - 8
     - OR of all failing bits
   * - fail_count
     - 16
     - failing compares (slots with any failing bit), saturating

Summary maps (flops, readable live): active (the tile mask latched at START),
fail (set with a failing write), abort (set to active at the end of an aborted
run), stop (set to active at the end of a run stopped on a fail), done (set to
active at the end of a completed run). At most one of done, abort and stop is
set for a tile; a stopped run sets no done bit. Result per tile:

.. list-table::
   :header-rows: 1
   :widths: 9 9 9 9 9 55

   * - active
     - done
     - fail
     - abort
     - stop
     - result
   * - 0
     - 0
     - 0
     - 0
     - 0
     - not tested
   * - 1
     - 0
     - x
     - 0
     - 0
     - run in progress
   * - 1
     - 1
     - 0
     - 0
     - 0
     - passed
   * - 1
     - 1
     - 1
     - 0
     - 0
     - failed
   * - 1
     - 0
     - 0
     - 1
     - 0
     - aborted
   * - 1
     - 0
     - 1
     - 1
     - 0
     - failed, then aborted
   * - 1
     - 0
     - 0
     - 0
     - 1
     - stopped: not fully tested, no fail seen
   * - 1
     - 0
     - 1
     - 0
     - 1
     - failed, run stopped

After a stopped run the fail map holds the tile of the first failing compare
and every tile that failed in a drained slot (at most ``TAM_LATENCY + 1``
slots after it); their contexts hold every compare made before the end edge.
The diagnosis window reads them as after any run end.

Registers
=========

32-bit registers at byte offsets; the control slave acknowledges every
accepted request one clock later, accepts back-to-back requests, honours
``ctl_sel_i`` on writes and answers ERR for any offset not listed. Writes to
read-only registers are acknowledged and ignored. Read data is the register's
value in the clock of the accept (the flops after the edge before it). Bits
outside a register's fields are ignored on write and read 0. CTRL, ERROR and
IRQ_STATUS act only on a write with ``ctl_sel_i[0]`` set. ``ctl_stall_o`` is
high for one clock after a DIAG_INDEX write is accepted and in the clock after
a run's end edge (no request is accepted at the edge ending that clock), so
the next access sees the new tile, or the context the run left, never a
pipeline read; it is low otherwise.

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 16 50

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x00
     - ID
     - RO
     - 0x48540100
     - [31:16] 0x4854 ("HT"), [15:8] major version 1, [7:0] minor version
       0: version 1.0
   * - 0x04
     - CONFIG
     - RO
     - parameters
     - [7:0] N_TILES, [11:8] TAM_W, [13:12] TAM_LATENCY, [31:16] CHAIN_LEN
   * - 0x08
     - CTRL
     - WO
     - 0
     - [0] START, [1] ABORT, [2] SOFT_RESET; reads 0. SOFT_RESET includes
       ABORT; a START written with either is dropped and sets no error bit
       (0x3 acts as ABORT, 0x5 to 0x7 as SOFT_RESET). ABORT leaves a serial
       command running
   * - 0x0C
     - STATUS
     - RO
     - 0
     - [0] RUN_BUSY, [1] SER_BUSY, [2] RUN_END, [3] ABORTED, [5:4] ABORT_CAUSE
       (0 none, 1 fetch ERR, 2 timeout, 3 software), [6] ANY_FAIL (FAIL_MAP
       not 0, live), [7] WSC_EXT, [8] STOPPED (the last run ended by stop on
       fail; ABORTED is then 0). RUN_END, ABORTED, ABORT_CAUSE and STOPPED
       change together at the end edge, as RUN_BUSY falls
   * - 0x10
     - ERROR
     - W1C
     - 0
     - [0] FETCH_ERR, [1] FETCH_TIMEOUT, [2] START_BUSY, [3] START_CONFIG,
       [4] SER_REFUSED, [5] WSC_SEL_REFUSED. START_BUSY, START_CONFIG,
       SER_REFUSED and WSC_SEL_REFUSED are set at the refused write's
       accept edge
   * - 0x14
     - IRQ_EN
     - RW
     - 0
     - [0] DONE, [1] ERROR
   * - 0x18
     - IRQ_STATUS
     - W1C / RO
     - 0
     - [0] DONE (W1C, set at every run end), [1] ERROR (RO, OR of ERROR)
   * - 0x20
     - PAT_BASE
     - RW
     - 0
     - byte address of record 0; bits 1:0 read 0
   * - 0x24
     - PAT_COUNT
     - RW
     - 0
     - [15:0] patterns in a run (unload pattern included)
   * - 0x28
     - SHIFT_BEATS
     - RW
     - ceil(CHAIN_LEN / TAM_W)
     - [11:0] L
   * - 0x2C
     - RUN_MODE
     - RW
     - 0
     - [0] OUTWARD, [1] STOP_ON_FAIL (end the run at its first failing
       compare, see Timing)
   * - 0x30, 0x34
     - TILE_MASK0, 1
     - RW
     - 0
     - tiles 31..0, 63..32; bits at or above N_TILES read 0
   * - 0x38
     - FETCH_TIMEOUT
     - RW
     - 0
     - [15:0] clocks without ACK or ERR while CYC is high before an abort;
       0 = off. One count for the bus, not per request: it restarts after
       every ACK or ERR and while CYC is low. The count includes the clock
       in which a request is presented, so the value must exceed the slave's
       longest read latency plus its STALL clocks (1 always aborts)
   * - 0x3C
     - FAIL_SKIP
     - RW
     - 0
     - [15:0] failing compares of a tile that the first-fail fields skip
       (see The checker, Fail walk)
   * - 0x40, 0x44
     - FAIL_MAP0, 1
     - RO
     - 0
     - live
   * - 0x48, 0x4C
     - ABORT_MAP0, 1
     - RO
     - 0
     - live
   * - 0x50, 0x54
     - DONE_MAP0, 1
     - RO
     - 0
     - live
   * - 0x58, 0x5C
     - ACTIVE_MAP0, 1
     - RO
     - 0
     - tile mask latched at START
   * - 0x60
     - RUN_CYCLES
     - RO
     - 0
     - clocks of the current or last run: 1 at E0 + 1, one more at every
       edge up to the end edge, so a read accepted at A during a run returns
       A - 1 - E0 for E0 + 2 <= A <= the end edge
   * - 0x64
     - STALL_CYCLES
     - RO
     - 0
     - lost slots of the current or last run, counted at each stalled
       issue edge, not at the abort or stop edge
   * - 0x68
     - FAIL_ADDR
     - RO
     - 0
     - byte address of the request that got ERR or, for a timeout, of the
       oldest unanswered request (the presented one if none is outstanding);
       set at the edge that samples the ERR, or that ends the clock in which
       the timeout count reaches FETCH_TIMEOUT, one edge before the error bit
   * - 0x70
     - DIAG_INDEX
     - RW
     - 0
     - [5:0] tile whose context the window shows; at or above N_TILES the
       window reads 0
   * - 0x74
     - DIAG_CTX0
     - RO
     - 0
     - [15:0] first_pattern, [27:16] first_beat, [31] fail
   * - 0x78
     - DIAG_CTX1
     - RO
     - 0
     - [7:0] first_mask, [15:8] fail_union, [31:16] fail_count
   * - 0x7C
     - DIAG_CTX2
     - RO
     - 0
     - [0] first_valid
   * - 0x80
     - SER_CMD
     - RW
     - 0
     - [1:0] OP (0 WIR broadcast, 1 scan, 2 wrapper reset), [2] TARGET_DR,
       [3] CAPTURE, [4] UPDATE, [12:8] LENGTH - 1, [19:16] OPCODE. Every
       write stores its value, refused or not; one that is not refused
       starts the stored command, whatever ``ctl_sel_i``; a running command
       keeps the fields it started with
   * - 0x84
     - SER_DIN
     - RW
     - 0
     - bit i is driven on WSI in shift i of a scan; copied when a command
       starts, so a write accepted after the SER_CMD write serves the next
       command; OP 0 and 2 do not use it
   * - 0x88
     - SER_DOUT
     - RO
     - 0
     - bit i is WSO sampled in shift i of a scan; bits at or above LENGTH
       are 0. Cleared at A + 1, A the accept edge of a SER_CMD write that is
       not refused (OP 0 and 2 leave it 0); a scan stores WSO in bit i at
       the edge ending shift i, so a read accepted from A + 2 on shows the
       bits received so far. A refused SER_CMD and a run leave it unchanged;
       SOFT_RESET does not clear it (a scan it stops stores the shift of the
       clock after the accept)
   * - 0x8C
     - WSC_SEL
     - RW
     - 0
     - [0] EXTERNAL: the wrappers' WSC and WSI come from ``ext_wsc_i``,
       ``ext_wsi_i``. Loaded at the accept edge A of a write that is not
       refused; ``wsc_o`` and ``wsi_o`` are an unregistered mux of it and
       follow the new source from the clock after A
   * - 0x90, 0x94
     - STOP_MAP0, 1
     - RO
     - 0
     - live

RUN_BUSY and SER_BUSY read 1 from the clock after the accepting edge of the
command that starts them. The diagnosis window reads the context of tile
DIAG_INDEX while no run is busy; while a run is busy the context RAM's read
port belongs to the checker and DIAG_CTX0/1/2 read 0. Summary maps and counters
are live at all times. ``irq_o = (IRQ_STATUS.DONE & IRQ_EN.DONE) |
(IRQ_STATUS.ERROR & IRQ_EN.ERROR)``. In ERROR and IRQ_STATUS.DONE a new event
wins over a write-one-to-clear accepted at the edge that sets the bit
(FETCH_ERR and FETCH_TIMEOUT: the edge after the ERR is sampled or the count
is reached, which is Ax when it aborts the run; DONE: the end edge); the
write still clears its other bits.

START clears RUN_END, ABORTED, ABORT_CAUSE and STOPPED at E0. At E0 + 1 it
clears the fail, abort, stop and done maps (so ANY_FAIL), the contexts (valid
vector), STALL_CYCLES and FAIL_ADDR, sets RUN_CYCLES to 1, and latches
PAT_BASE, PAT_COUNT, SHIFT_BEATS, RUN_MODE, TILE_MASK (into ACTIVE_MAP),
FETCH_TIMEOUT and FAIL_SKIP as they stand after E0. A read accepted at
E0 + 1 still shows the last run's maps, counters and FAIL_ADDR (the window
already reads 0); a write to one of these registers accepted at E0 + 1 or
later reads back at once but reaches only the next run. START clears neither
ERROR nor IRQ_STATUS.DONE.

Serial commands
===============

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - OP
     - WSC sequence (one clock each, ``select_wir`` high throughout for the WIR)
   * - 0 WIR broadcast
     - ``N_TILES * 4`` ShiftWR clocks with WSI = OPCODE bit ``(i mod 4)`` in
       shift i, then one UpdateWR clock: every tile gets OPCODE
   * - 1 scan
     - optional CaptureWR, LENGTH ShiftWR clocks with WSI = SER_DIN[i] and
       SER_DOUT[i] = WSO, optional UpdateWR; ``select_wir`` = not TARGET_DR
   * - 2 wrapper reset
     - WRSTN low for 2 clocks (``WRSTN_CLOCKS``)

The WIR chain is ``N_TILES * 4`` bits. The bit shifted in at shift j of a
chain-long scan ends in tile ``N_TILES - 1 - floor(j / 4)``, bit ``j mod 4``,
and the bit received at shift j comes from the same place: per-tile opcodes
go tile N-1 first, least significant bit first. Longer chains are scanned in
several commands of up to 32 bits, with UPDATE only on the last. In NORMAL the
data-register chain is the N WBY flops.

A SER_CMD write is refused (SER_REFUSED, nothing shifts) while a run or a
serial command is busy, while WSC_SEL.EXTERNAL is 1, or with OP 3. SER_BUSY
reads 1 from the clock after a SOFT_RESET is accepted through the last clock
in which its WRSTN is low, so a
SER_CMD or a START in that window is refused as busy. A WSC_SEL
write that changes the value while a run or a serial command is busy is
refused (WSC_SEL_REFUSED). WRSTN reaching the wrappers is the AND of the
engine's and, when selected, the external source's. START does not check
WSC_SEL: a run drives only the parallel port (WPC, WPI), and an external
source keeps the WSC through it.

Errors and resets
=================

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - event
     - register-visible outcome
   * - ERR on a fetch
     - abort: ERROR.FETCH_ERR, FAIL_ADDR, STATUS.ABORTED with cause 1, RUN_END,
       ABORT_MAP = ACTIVE_MAP, DONE_MAP = 0; CYC dropped the clock after,
       later ACKs ignored
   * - slow fetch
     - stall at the next beat boundary, no strobe, no compare, STALL_CYCLES
       counts, no false fail
   * - no ACK within FETCH_TIMEOUT clocks (not 0)
     - abort as for ERR with ERROR.FETCH_TIMEOUT and cause 2
   * - CTRL.ABORT during a run
     - abort, cause 3, no error bit. A fetch ERR sampled at the ABORT
       write's accept edge or earlier (a timeout count reaching
       FETCH_TIMEOUT in the clock ending at it or earlier) aborts first,
       cause 1 or 2; one sampled at Ax (reaching it in the clock ending at
       Ax) still sets its error bit and FAIL_ADDR, and the cause stays 3
   * - failing compare with RUN_MODE.STOP_ON_FAIL
     - stop, not an abort: no error bit, STATUS.STOPPED, RUN_END,
       STOP_MAP = ACTIVE_MAP, DONE_MAP = ABORT_MAP = 0, IRQ_STATUS.DONE;
       CYC low from the clock ending at S + 2; an abort in the stop's clock wins, a
       later one during the drain is ignored (Timing)
   * - START while a run or a serial command is busy
     - ERROR.START_BUSY; nothing changes; the running operation goes on
   * - START with no active tile, PAT_COUNT 0 or SHIFT_BEATS 0
     - ERROR.START_CONFIG (checked only when not busy: a busy START sets
       START_BUSY alone); no fetch, nothing runs, no status changes
   * - serial command while a run is busy
     - ERROR.SER_REFUSED, nothing shifts, the run's result stands
   * - undefined WIR opcode
     - acts as BYPASS; reads back as written
   * - pin reset at any time
     - engine idle, all registers at reset values, WRSTN low while in reset,
       every wrapper NORMAL
   * - CTRL.SOFT_RESET
     - a run is aborted (cause 3); a serial command makes its WSC action of
       the clock after the accept, then stops (a scan keeps in SER_DOUT the
       bits it received); WRSTN is low in the clocks ending at P + 2 and
       P + 3: every wrapper NORMAL; registers keep their values. P is the
       accept edge, or the edge after it for one accepted at another's
       P + 1; while a run is busy P is the run's end edge (so every slot in
       flight is sampled before its wrapper leaves INTEST), one pair shared
       by every SOFT_RESET accepted up to and including it. One accepted
       while SER_BUSY reads 1 from another is not refused and gets its pair
       by the same rule; WRSTN rises only between pairs that do not touch
       (idle, the first accepted at A: a second at A + 1 keeps WRSTN low
       through the clock ending at A + 5, one at A + 3 lets it rise for the
       clock ending at A + 4)
   * - unmapped control address
     - ERR on the control slave

Bound assertions
================

Checker modules (``sva/``) are bound into the RTL for Verilator runs.
Wrapper: one-hot mode (the five instructions and ``transit``); path selects
consistent with the mode, and in an intermediate clock the other selects 0 and
each functional pair the target's or with its safe select set; for each
functional mux (tile output, core input) at most one of its two selects
changes per edge, the pair follows the step rule, and the mux passes the source of the instruction before the
change, of the new one, or the safe value; mode and selects change only in the
clock after UpdateWR with SelectWIR, after WRSTN or after an intermediate
clock; an intermediate clock without UpdateWR or WRSTN is followed by the
target instruction; WRSTN gives NORMAL or ``transit`` at its edge and NORMAL
after two clocks; safe values held on the tile outputs in INTEST and ISOLATE
and on the core inputs in EXTEST and ISOLATE, and wherever the safe select is
set; transparency in NORMAL and BYPASS; WPO 0 in NORMAL, ISOLATE and
``transit``; core clock and scan enable 0 in ``transit``; no WPC or data-register WSC strobe reaches the WBR, WBY or the
bypass register in an intermediate clock.
Engine: Wishbone slave (no ACK or ERR without a request one clock
earlier, ACK and ERR exclusive) and master (request held while stalled,
outstanding plus FIFO within PREFETCH_DEPTH, CYC high while a request is
outstanding or presented); at most one tile strobed per clock; no strobe while
idle, in the prefill window or while stalled; tile k served exactly once in
every ``N_TILES`` issuing clocks; no context read of a tile whose write is
pending; sticky error bits stay set until written with one. Stop on fail: a
stop only with STOP_ON_FAIL latched and a failing compare, never with an
abort; no slot issued and no strobe after the stop edge; the run ends stopped
``TAM_LATENCY + 2`` edges after it; a stopped run sets the stop map to the
active map and no done or abort bit; done, abort and stop maps exclusive. Fail
walk: first_valid rises only on a failing write whose old count equals
FAIL_SKIP; the first-fail fields change only then; first_valid implies fail.

Engine unit ports
=================

Every engine unit has ``clk`` and ``rst_n`` (the synchronised reset) except
``herd_tam_ctx_ram``, whose storage is datapath and has no reset. Types are
from ``herd_tam_pkg``. ``N`` is ``N_TILES``; ``AW`` is ``$clog2(DEPTH)``.

.. code-block:: text

   herd_tam_regs #(N_TILES, TAM_W, CHAIN_LEN, TAM_LATENCY)
     in  ctl_cyc_i, ctl_stb_i, ctl_we_i, [7:0] ctl_adr_i, [31:0] ctl_dat_i,
         [3:0] ctl_sel_i
     out [31:0] ctl_dat_o, ctl_ack_o, ctl_err_o, ctl_stall_o
     out run_cfg_t regs_cfg_o, regs_run_start_o, regs_run_abort_o,
         regs_soft_reset_o
     out regs_ser_start_o, ser_cmd_t regs_ser_cmd_o, [31:0] regs_ser_din_o,
         regs_wsc_ext_o, [5:0] regs_diag_index_o
     in  seq_run_busy_i, seq_run_end_i, seq_run_aborted_i,
         seq_run_stopped_i, abort_cause_e seq_abort_cause_i,
         [31:0] seq_run_cycles_i, [31:0] seq_stall_cycles_i
     in  fetch_err_i, fetch_timeout_i, [31:0] fetch_regs_fail_addr_i
     in  [N-1:0] chk_active_map_i, chk_fail_map_i, chk_abort_map_i,
         chk_done_map_i, chk_stop_map_i, ctx_t chk_diag_ctx_i
     in  ser_busy_i, [31:0] ser_dout_i
     out irq_o

   herd_tam_serial #(N_TILES)
     in  regs_ser_start_i, ser_cmd_t regs_ser_cmd_i, [31:0] regs_ser_din_i,
         regs_soft_reset_i, regs_wsc_ext_i
     out ser_busy_o, [31:0] ser_dout_o
     out wsc_t wsc_o, wsi_o;  in wso_i
     in  wsc_t ext_wsc_i, ext_wsi_i;  out ext_wso_o

   herd_tam_fetch #(DEPTH = PREFETCH_DEPTH)
     out pat_cyc_o, pat_stb_o, pat_we_o, [31:0] pat_adr_o, [3:0] pat_sel_o,
         [31:0] pat_dat_o
     in  [31:0] pat_dat_i, pat_ack_i, pat_err_i, pat_stall_i
     in  run_cfg_t regs_cfg_i, regs_run_start_i, seq_fetch_stop_i,
         seq_fetch_pop_i
     out rec_t fetch_seq_rec_o, fetch_seq_valid_o
     out fetch_err_o, fetch_timeout_o, [31:0] fetch_regs_fail_addr_o

   herd_tam_fifo #(WIDTH, DEPTH)
     in  wr_en_i, [WIDTH-1:0] wr_data_i, rd_en_i, flush_i
     out [WIDTH-1:0] rd_data_o, rd_valid_o, full_o,
         [$clog2(DEPTH+1)-1:0] count_o

   herd_tam_seq #(N_TILES, TAM_LATENCY)
     in  run_cfg_t regs_cfg_i, regs_run_start_i, regs_run_abort_i
     in  rec_t fetch_seq_rec_i, fetch_seq_valid_i, fetch_err_i,
         fetch_timeout_i
     in  chk_seq_fail_i
     out seq_fetch_pop_o, seq_fetch_stop_o
     out slot_t seq_tam_issue_o, [7:0] seq_tam_wpi_o
     out seq_run_busy_o, seq_run_end_o, seq_run_aborted_o,
         seq_run_stopped_o, abort_cause_e seq_abort_cause_o,
         [31:0] seq_run_cycles_o, [31:0] seq_stall_cycles_o

   herd_tam_tam_port #(N_TILES, TAM_W, TAM_LATENCY)
     in  slot_t seq_tam_issue_i, [7:0] seq_tam_wpi_i
     out [TAM_W-1:0] wpi_o, wpc_t [N-1:0] wpc_o
     in  [N-1:0][TAM_W-1:0] wpo_i
     out slot_t tam_chk_slot_o, [7:0] tam_chk_wpo_o

   herd_tam_checker #(N_TILES, TAM_W)
     in  run_cfg_t regs_cfg_i, regs_run_start_i
     in  slot_t tam_chk_slot_i, [7:0] tam_chk_wpo_i
     in  seq_run_busy_i, seq_run_end_i, seq_run_aborted_i,
         seq_run_stopped_i
     out chk_seq_fail_o
     in  [5:0] regs_diag_index_i;  out ctx_t chk_diag_ctx_o
     out [N-1:0] chk_active_map_o, chk_fail_map_o, chk_abort_map_o,
         chk_done_map_o, chk_stop_map_o

   herd_tam_ctx_ram #(DEPTH, WIDTH)
     in  clk, wr_en_i, [AW-1:0] wr_addr_i, [WIDTH-1:0] wr_data_i, rd_en_i,
         [AW-1:0] rd_addr_i
     out [WIDTH-1:0] rd_data_o      (registered: valid after the read edge)

   herd_tam_rst_sync
     in  clk, rst_n_i;  out rst_n_o  (asynchronous assert, two-flop release)

The FIFO is show-ahead: ``rd_data_o`` is the head while ``rd_valid_o`` is
high; a write at edge E is visible from the clock after E; ``flush_i`` empties
it at the edge. Fetch empties its FIFO at start and on ``seq_fetch_stop_i``.
The checker drives the context RAM's read port from the pipeline while
``seq_run_busy_i`` is high and from ``regs_diag_index_i`` otherwise, so
``chk_diag_ctx_o`` is the context of DIAG_INDEX two edges after the index
changes (zero for a tile whose valid bit is 0).

Companion blocks
================

Release 1.0 is the engine and the wrapper. Companion blocks for the same chip
have chapters of their own; each reuses the package's TAM and WSC types and
changes neither top:

.. list-table::
   :header-rows: 1
   :widths: 22 24 54

   * - top
     - chapter
     - attaches to
   * - ``herd_tam_tap``
     - ``doc/spec_tap.rst``
     - the engine's external WSC input and its control slave, or a wrapper
       chain directly
   * - ``herd_tam_prpg``
     - ``doc/spec_prpg.rst``
     - the TAM's forward path between the engine and the wrappers, as one of
       the TAM_LATENCY flops
   * - ``herd_tam_misr``
     - ``doc/spec_misr.rst``
     - the TAM's return path, in parallel, tapping WPC and WPO at the
       wrappers

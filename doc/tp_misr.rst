MISR tests
==========

The tests of ``herd_tam_misr`` are the lines of ``tests/misr.tests``. They
are written from the MISR chapter of the specification and, at chip level,
the engine, wrapper and PRPG chapters; none reads the MISR's RTL. Every test
runs on Verilator (with the bound checker ``sva/misr_sva.f``, at chip level
also the engine's, the wrapper's and the PRPG's, from random initial state)
and on Icarus Verilog (from X), on fixed seeds.

Reference model
---------------

``model/herd_tam_misr_model.py`` (Python 3, standard library) holds the
chapter's figures and a clock-accurate model of the block: the shift-slot
encoder and ``MISR_LATENCY`` alignment, the compaction rule, the three-stage
read-modify-write with its valid vector and seed, the states and their
edges (ARM, stop edge, count end, two drain clocks, the two sweeps), the
window's port B, the register file with byte enables and write-one-to-clear,
the command checks, the interrupt and the reset synchroniser. At chip level
it reuses ``model/herd_tam_model.py`` (tile, wrapper segments, engine
records and fail map) and ``model/herd_tam_prpg_model.py`` (the PRPG's
slots and stimulus).

``--check`` (run by ``misr_sig_w16`` before its simulation) proves the
chapter's figures:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - check
     - how
   * - polynomials
     - for 16, 24 and 32: the feedback mask from the taps; p(x) primitive
       (x has order 2^W - 1, and no smaller order for any prime factor)
   * - update equation
     - the shift-register step equals ``x S + D mod p(x)`` on 2,000 random
       signatures and inputs per width
   * - examples
     - the chapter's signature examples at W = 16, 24 and 32, and its two
       vote examples (A, B, A, C, A and A, B, C, A)
   * - RAM size
     - ``N_TILES x SIG_W`` at or under 4,096 bits for every legal pair

Where the chapter leaves an edge open the model marks the bits as unsure
and the testbench does not compare them: a refused command's error bit in
the read and the ``irq_o`` clock right after its accept (accept or command
edge), ERROR.STROBE and SLOT_COUNT within three clocks of a sample edge.

Testbenches
-----------

``tb/misr/tb_misr.sv`` (unit): the MISR alone. The model writes every
clock's inputs (``rst_n``, the control slave request, every tile's WPC and
WPO) into ``stim.hex`` and every clock's expected outputs into ``exp.hex``;
the testbench applies each clock 1 ns after the rising edge and compares
at the falling edge: ACK, ERR and STALL in every clock, ``irq_o`` in every
clock not marked unsure, read data under the model's mask. WPO carries
random values in every clock and on every tile, so a sample a clock early
or late, or from the wrong tile, changes a signature; with ``x_wpo`` in
the case the model also writes ``xmask.hex`` and the testbench drives
those bits X in Icarus. Idle request lines carry junk; address bits 1:0
are random. ``steps.txt`` names each step.

``tb/misr/herd_tam_misr_chip_tb.sv`` (chip level): engine, ``tam_pipe``
flops, the PRPG (``USE_PRPG``), N_TILES wrappers around
``tb/top/tile_model.sv`` with stuck-fault vectors, return flops,
``tb/common/wb_pattern_mem.sv``, one ``wb_host`` per control slave, and the
MISR on the wrappers' WPC with ``MISR_LATENCY`` flops on its WPO. It runs
the model's ``script.hex``.

Field self-test at chip level. For each round the model seeds zero to a few
stuck faults (scan cell, logic, functional output or input, random value)
on tiles chosen at random, fewer than half of them; runs a one-pattern
preload (the chains then hold a known capture, as the chapter's Use section
asks); programs the MISR (seed, GOLDEN = the model's fault-free signature,
masks, SHIFT_COUNT = P x L x active tiles, AUTO_ANALYSE) and arms it; runs
the source (PRPG or engine) for P patterns; waits for the ANALYSED
interrupt; then checks STATUS (count end, analysed, majority), ERROR,
SLOT_COUNT, the maps, MAJ_VALUE, VOTE and every tile's signature against
the model, and the engine's own fail map and run time. A faulty tile is
*observed* when the model's signature of it differs from the fault-free
one. The testbench tallies: every observed faulty tile must be an outlier
and fail the golden compare, no fault-free tile may be flagged, an
unobserved one must not be flagged. Each faulty tile carries one fault, so
the share located is a ``FIGURE:`` line per source, in faults, with the
model's count of unobservable faults.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 20 24 56

   * - test
     - parameters
     - what it checks
   * - ``misr_sig_w16``, ``_w24``, ``_w32``, ``_n37``, ``_n4_w1``
     - (16, 8, W 16, L 0), (64, 3, W 24, L 1), (16, 8, W 32, L 2), (37, 4,
       W 16, L 3), (4, 1, W 32, L 0) as (``N_TILES``, ``TAM_W``,
       ``SIG_W``, ``MISR_LATENCY``)
     - the model's proofs (w16); rounds of random slot order (gaps 0 to 3,
       capture and update strobes between, inactive tiles), the beat
       protocol with and without stall gaps, random tile and lane masks,
       each lane alone, no lane, seed 0 and all ones; STOP or count end,
       with and without AUTO_ANALYSE; SIG_INDEX writes and SIG_VALUE reads
       throughout the compaction; every signature, SLOT_COUNT, STATUS and
       the analyses after each round
   * - ``misr_rmw_n4``, ``_n4_w16``
     - (4, 8, W 32, L 3), (4, 5, W 16, L 3)
     - the read-modify-write at the smallest ``N_TILES`` and the largest
       latency: one compaction a clock for up to 40 beats of 8 patterns
       with the window read in most clocks; tiles every second and third
       clock (the closest the compaction rule allows); random order with no
       idle clock
   * - ``misr_vote``, ``_n5``, ``_n64``
     - (16, 8, W 32, L 0), (5, 2, W 24, L 1), (64, 8, W 16, L 2)
     - all tiles and a random mask: 0, 1, several, half and half plus one
       outliers, alike and all different (the alike half plus one wins the
       vote); every signature different; two active tiles that differ; one
       active tile; inactive tiles that differ; the chapter's two examples;
       a second ANALYSE with another GOLDEN written during the sweep
   * - ``misr_sweep``, ``_n4``
     - (16, 8, W 32, L 0), (4, 8, W 32, L 3)
     - FAIL_MAP, OUTLIER_MAP, MAJ_VALUE, VOTE, STATUS and SIG_VALUE read
       in every clock of the analyses (each tile processed at S + 2 + j),
       SIG_INDEX rewritten now and then, after
       ANALYSE and after a count end with AUTO_ANALYSE
   * - ``misr_count``, ``_n4``
     - (16, 8, W 32, L 0), (4, 8, W 32, L 3)
     - sample edges E0 + 1 (not compacted), E0 + 2 and E0 + 3; sample
       edges X - 2, X - 1 (compacted), X and X + 1 around a STOP; count
       ends at 1, 2 and 7 with slots after them; a STOP taken at the count
       end's edge (stop wins), one edge before and one after; SHIFT_COUNT 0
       and beyond the slots; configuration written in the clock after the
       ARM accept and while armed, taken at the next ARM
   * - ``misr_regs``, ``_n4``, ``_n37``, ``_n64``
     - (16, 8, W 32, L 0), (4, 1, W 16, L 3), (37, 4, W 16, L 3), (64, 8,
       W 24, L 2)
     - every register's reset value; ERR on read and write of the 39
       unmapped offsets; read-only writes ignored; field widths and all 16
       byte-enable patterns of every RW register; ANALYSE_EMPTY after
       reset; ARM_EMPTY (also with mask bits above ``N_TILES`` only); W1C
       without byte 0 and bit by bit; ARM and ANALYSE in the start-pulse
       clock, while armed, in each drain clock and the first idle clock,
       while analysing; STOP while idle and analysing; CTRL with several
       bits; CTRL without byte 0; every IRQ_EN value with each cause,
       IRQ_STATUS.ERROR read-only; the DONE and ANALYSED write-one-to-clear
       one edge before, at and after the edge that sets them (the event
       wins at its edge); SIG_INDEX stall, back-to-back index writes,
       indices at and above ``N_TILES``
   * - ``misr_strobe``, ``_n4``
     - (16, 8, W 32, L 2), (4, 8, W 32, L 0)
     - ERROR.STROBE and no compaction for two shift slots in a clock (two
       active tiles; an active and an inactive one) and one tile in two or
       three consecutive clocks, also across the ARM (sampled at E0 + 1 and
       E0 + 2); a lone slot of either tile after a clock of two compacted;
       shift with capture is a capture, shift with update a shift; a
       capture or update of another tile beside a shift slot; no error while
       not armed, nor for a break sampled at the stop edge; the compaction
       goes on
   * - ``misr_reset``, ``_n64``
     - (16, 8, W 32, L 2), (64, 3, W 24, L 1)
     - ``rst_n`` low 1 ns after an edge, for one to three clocks, while armed
       with slots still arriving, in the start-pulse clock, in the drain, in
       sweep 1, in sweep 2, in the analysis end clock, with a read's ACK due:
       ACK, ERR, STALL and ``irq_o`` low at once; every register at its reset
       value, every signature 0; the next compaction and analysis correct
   * - ``misr_bus``, ``_n4``
     - (16, 8, W 32, L 1), (4, 3, W 16, L 3)
     - requests with STB and no CYC (and, in an ACK clock, CYC and no STB)
       to CTRL, ERROR, SIG_INDEX, every RW register, a read-only and an
       unmapped offset: no ACK, no ERR, no stall, nothing changes; the same
       in the clock after an accept and in the window's stall clock; four
       compactions and analyses with such requests in every idle clock;
       ``rst_n`` low in the stall clock
   * - ``misr_edges``, ``_n4``
     - (16, 8, W 32, L 0), (4, 8, W 24, L 3)
     - STOP accepted at the ARM's command edge E0 + 1 (the start-pulse
       clock: the stop is taken at E0 + 2, nothing is compacted, the
       compaction ends), at E0 + 2 and E0 + 3; STOP accepted at a count
       end's stop edge, one and two edges later (nothing changes, BY_COUNT
       stays 1); SIG_VALUE read at E0 + 1 to E0 + 4 across an ARM with a new
       SEED, for a tile written before and one not; rule breaks of inactive
       tiles only (two in one clock, one in consecutive clocks: ERROR.STROBE)
       and inactive tiles in turn beside active ones (no error)
   * - ``misr_xlanes``, ``_n37``, ``_n4_w1``
     - (16, 8, W 32, L 2), (37, 4, W 16, L 3), (4, 1, W 24, L 1)
     - known-unknown lanes: the model writes ``xmask.hex``, every WPO bit
       it does not sample (all lanes of every tile in every clock but the
       LANE_MASK lanes of a compacted slot); Icarus drives X there, so a
       sample from a masked lane, another tile or another clock leaves an X
       in a signature (Verilator, two-state, keeps the random value);
       random and beat-protocol rounds with partial, single, empty and full
       lane masks, STOP and count ends, the analyses
   * - ``misr_chip``
     - 16 tiles, ``TAM_W`` 8, ``CHAIN_LEN`` 256, PRPG (its stage the only
       TAM flop), W 32, ``MISR_LATENCY`` 0
     - field self-test: PRPG rounds (one fault-free, eight with faults) and
       engine rounds (one fault-free, six with faults), a round with a
       subset of the tiles and one lane masked; FIGURE per source
   * - ``misr_chip_n4``
     - 4 tiles, ``TAM_W`` 3, ``CHAIN_LEN`` 50, PRPG W 16 between two TAM
       flops (``TAM_LATENCY`` 3), W 16, ``MISR_LATENCY`` 2
     - the same, one faulty tile a round
   * - ``misr_chip_n64``
     - 64 tiles, ``TAM_W`` 8, ``CHAIN_LEN`` 64, PRPG W 24, a return flop
       (``TAM_LATENCY`` 2), W 24, ``MISR_LATENCY`` 1
     - the same, up to 12 faulty tiles a round
   * - ``misr_chip_engine``, ``_n4``
     - no PRPG: (16 tiles, ``CHAIN_LEN`` 256, a return flop, W 24,
       ``MISR_LATENCY`` 3), (4 tiles, ``CHAIN_LEN`` 250, three TAM flops, W
       32, ``MISR_LATENCY`` 0)
     - the engine's deterministic inward runs compacted by the MISR: every
       signature, the vote and the golden compare against the model, the
       engine's fail map and run time

Not covered
-----------

- SLOT_COUNT saturation at 2^32 - 1 (no run is that long in simulation).
- The exact edge at which a refused command or a TAM rule break sets its
  error bit (the chapter does not state it), and so the race of those
  events with a write-one-to-clear of ERROR in the same clock.
- Other readings of two points the chapter leaves open: ``misr_edges``
  checks the model's, that a STOP acts when the MISR is ARMED in the clock
  after its accept
  (so a STOP accepted at the ARM's command edge ends the compaction), and
  the compaction rule holds for every shift slot, active or not (two
  inactive tiles in one clock, or one in consecutive clocks, set
  ERROR.STROBE).
- A reset exactly at an accept edge, and ``irq_o`` during the reset
  synchroniser's two release clocks beyond being low.
- At chip level, faults outside a tile's scan chains and logic (WBR cells,
  the wrapper, the TAM wires) and faults that appear during a run.

PRPG tests
==========

The tests of ``herd_tam_prpg`` are the lines of ``tests/prpg.tests``. They
are written from the PRPG chapter of the specification and, at chip level,
the engine and wrapper chapters; none reads the PRPG's RTL. Every test runs
on Verilator (with the bound checker ``sva/prpg_sva.f``, at chip level also
``sva/engine_sva.f`` and ``sva/wrapper_sva.f``, from random initial state)
and on Icarus Verilog (from X), on fixed seeds.

Reference model
---------------

``model/herd_tam_prpg_model.py`` (Python 3, standard library) holds the
chapter's figures and the run model: the LFSR step, the phase shifter, the
slot of every issue edge (tile, strobe, WPI), G after a run or an abort, the
run time and the register file as software sees it. It writes each test's
``script.hex`` (command stream with the expected values) and ``trace.hex``
(every slot of every run); at chip level also ``mem.hex`` and ``cells.hex``
(every tile's core scan cells after each PRPG run), using the engine model
``model/herd_tam_model.py`` for the tile, its wrapper segments and the
engine's records.

``--check`` (run by ``prpg_lfsr_w16`` before its simulation) proves the
chapter's tables and prints them as ``FIGURE:`` lines:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - check
     - how
   * - polynomials
     - for 16, 24 and 32: the feedback mask from the taps; the recurrence's
       polynomial and the table's polynomial primitive (order of x is
       2^W - 1, no smaller order for any prime factor); the LFSR step as a
       GF(2) matrix has the same order, so every non-zero seed has the full
       period
   * - period at W = 16
     - stepping from seed 1 visits all 65,535 non-zero states once and
       returns after exactly 65,535 steps
   * - lane phases
     - each lane's phase by a discrete logarithm of the XOR of its stages
       (Pohlig-Hellman), equal to the table; again from the sequence: lane s
       of 300 beats equals a(j + phase) computed by matrix jumps
   * - separations
     - minimum separation for every width and ``TAM_W`` 2 to 8 equal to the
       table and at least the stated shift; at W = 16 over the whole period
       lane b equals lane a shifted by d for every pair; at W = 32 the stated
       shift exceeds the longest run
   * - examples
     - the chapter's two example sequences (states and ``wpi_o``) and its
       timing example (12 slots, tile 2 without a strobe, end at E0 + 14,
       G ending at G_2)

Testbenches
-----------

``tb/prpg/tb_prpg.sv`` (unit): the PRPG, ``tb/common/wb_host.sv`` and an
engine-side driver of ``eng_wpi_i``, ``eng_wpc_i`` and ``eng_busy_i``
(quiet, WPI only, one random strobe, any strobes at a density, plus strobes
and ``eng_busy_i`` timed to a clock relative to an access). For one clock
the bench can drive the control slave's pins itself (CYC without STB, STB
without CYC), and it can drop ``rst_n`` at a planned edge while the host is
in an access (a START whose ACK the reset swallows). A monitor at
every falling edge detects E0 at the control slave's pins and checks:
in the clocks after issue edges E0 + 2 to E0 + 1 + slots, ``wpc_o`` and
``wpi_o`` equal to the model's slot; in every other clock, the engine's TAM
of the clock before, bit for bit; ``run_busy_o`` high exactly from the clock
after E0 to the end edge; in reset and until the first edge after the
synchronised release, every strobe and WPI 0; ``ctl_stall_o`` always 0. It
measures the run time (E0 to the fall of ``run_busy_o``) and tracks ERROR.COLLISION from what it drove
(a strobe or ``eng_busy_i`` in the clock ending at an issue edge; a
write-one-to-clear in that clock loses).

``tb/prpg/herd_tam_prpg_chip_tb.sv`` (chip level): engine, ``tam_pipe``
flops before the PRPG, the PRPG, flops after it, N_TILES wrappers around
``tb/top/tile_model.sv``, return flops, ``tb/common/wb_pattern_mem.sv`` and
one ``wb_host`` per control slave; ``eng_busy_i`` is high from the engine's
START accept to its end edge. At the wrapper pins, every clock: a PRPG
run's slots against the model, otherwise the engine's TAM delayed by the
forward flops (the PRPG stage included).

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 20 24 56

   * - test
     - parameters
     - what it checks
   * - ``prpg_lfsr_w16``, ``_w24``, ``_w32``
     - ``N_TILES`` 4, ``TAM_W`` 8, ``PRPG_W`` 16, 24, 32
     - the model's proofs (w16); runs from the chapter's example seed, seed
       1, all ones and random seeds, every slot and LFSR at the end against
       the model; SEED written with LFSR and the sequence continued; w16: one
       full period (257 patterns of 255 beats, 263,170 clocks), every beat
       against the model and LFSR back at SEED
   * - ``prpg_tam_*``
     - (4, 1, W 16), (5, 3, W 16), (16, 8, W 32), (16, 1, W 16), (64, 3,
       W 24), (64, 8, W 32) as (``N_TILES``, ``TAM_W``, ``PRPG_W``)
     - clock by clock against the model: L = 1, P = 1, tile 0 inactive, only
       the last tile, one tile, random masks, L up to the reset value; the
       engine side idle, WPI only or strobing between and during runs
       (strobes dropped, COLLISION as seen); run time against the formula
   * - ``prpg_fwd``, ``prpg_fwd_n4_w3``
     - (16, 8, W 32), (4, 3, W 16)
     - forwarding under dense traffic (several strobes a clock, all three
       kinds); START refused by a strobe of each kind or ``eng_busy_i`` in
       its accept clock (START_ENGINE, stage still forwarding); strobes and
       ``eng_busy_i`` in the start-pulse clock forwarded without error; a
       strobe in the clock ending at the end edge and after it forwarded;
       forwarding after a completed and an aborted run
   * - ``prpg_handover``
     - (16, 8, W 32)
     - STATUS.ENG_BUSY live; START with ``eng_busy_i`` and PAT_COUNT 0 gives
       START_ENGINE only; a run under dense engine traffic and one under
       ``eng_busy_i``: slots unchanged, COLLISION; one strobe at the first
       and one at the last issue edge: dropped, COLLISION; COLLISION against
       its write-one-to-clear in the same clock
   * - ``prpg_regs``, ``_n4_w1``, ``_n64``
     - (16, 8, W 32), (4, 1, W 16), (64, 8, W 32)
     - every register's reset value; ERR on read and write of all 49
       unmapped offsets; address bits 1:0 ignored; read-only writes
       ignored; field widths (SEED above ``PRPG_W``, TILE_MASK above
       ``N_TILES``, PAT_COUNT, SHIFT_BEATS, IRQ_EN); byte enables; zero seed
       refused, also as a merged value and as bits above ``PRPG_W`` only;
       PAT_COUNT 0x10000 and SHIFT_BEATS 0x1000 cut to zero (START refused);
       W1C without byte 0; IRQ_STATUS.ERROR read-only and the OR of ERROR;
       ``irq_o`` for each cause and enable; START with each of EMPTY_MASK,
       ZERO_COUNT, ZERO_BEATS and combinations, with mask bits only above
       ``N_TILES``, with START and ABORT while idle, without byte 0; START,
       START, STATUS, LFSR, RUN_CYCLES back to back from E0 (START_BUSY in
       the start-pulse clock, BUSY, LFSR 0, RUN_CYCLES = A - E0 - 1); START
       with a bad configuration while busy is START_BUSY only; zero seed
       refused while busy; a configuration write while busy kept for the
       next START; SEED, TILE_MASK, SHIFT_BEATS and PAT_COUNT written at
       E0 + 1 to E0 + 4 leave the run alone and take effect at the next
       START; BUSY read at the end edge and after; DONE against its
       W1C at the end edge; START with ABORT while running aborts
   * - ``prpg_abort``, ``prpg_abort_n4``
     - (16, 8, W 32), (4, 1, W 16)
     - ABORT accepted at E0 + 1 (no strobe, G = SEED), E0 + 2 and 3, in a
       shift beat, at beat and pattern boundaries, in the capture beat, at
       the last issue edge, in the end clock (ignored) and after the end;
       the strobes cut exactly, RUN_CYCLES, STATUS, LFSR, DONE interrupt;
       the next run after each, with STATUS (RUN_END and ABORTED cleared),
       RUN_CYCLES and LFSR read at E0 + 1 to E0 + 3
   * - ``prpg_reset``, ``prpg_reset_n64_w3``
     - (16, 8, W 32), (64, 3, W 24)
     - ``rst_n`` falling 3 ns after an edge, in a shift beat, with slot 1's
       strobe high, at the last slot of a beat, in the capture beat, and
       while idle, under engine traffic: WPI, every strobe, ``run_busy_o``
       and ``irq_o`` 0 at once; nothing forwarded until the first edge after
       the synchronised release, then forwarding; every register at its
       reset value; the next run correct
   * - ``prpg_chip``
     - 16 tiles, ``TAM_W`` 8, ``CHAIN_LEN`` 256, ``TAM_LATENCY`` 1 (the
       stage only)
     - engine INTEST broadcast; an engine inward run through the stage:
       every tile passes, run time and RUN_CYCLES exact with TAM_LATENCY
       counting the stage; a PRPG run on a random mask: every tile's WPI and
       WPC against the model at every clock, run time, LFSR, every tile's
       core cells against the model (inactive tiles unchanged); an engine
       run over the PRPG's tiles whose pattern 0 compares every position
       (the PRPG's end state, wrapper cells included) and then tests
       normally, during which a PRPG START is refused (START_ENGINE, no
       PRPG strobe); the same over the other tiles (the state the PRPG
       left alone); a second PRPG run on every tile with half the shift
       beats (chains partly shifted), then engine runs unloading it
   * - ``prpg_chip_n4``
     - 4 tiles, ``TAM_W`` 3, ``CHAIN_LEN`` 50, ``TAM_LATENCY`` 3 (a flop
       before and one after the PRPG)
     - the same, PRPG L = 21 (longer than the segments)
   * - ``prpg_limits``
     - (4, 1, W 16)
     - SHIFT_BEATS 4095 (2 patterns) and PAT_COUNT 65535 (L = 1,
       524,282 clocks): every slot, RUN_CYCLES and LFSR against the model
   * - ``prpg_chip_n5``
     - 5 tiles, ``TAM_W`` 3, ``CHAIN_LEN`` 50, ``TAM_LATENCY`` 2 (a flop
       after the PRPG)
     - the same at a tile count that is not a power of two, PRPG L = 9
       (shorter than the segments)
   * - ``prpg_chip_n64``
     - 64 tiles, ``TAM_W`` 8, ``CHAIN_LEN`` 64, ``TAM_LATENCY`` 2 (a return
       flop)
     - the same at the largest chip
   * - ``prpg_edges``, ``prpg_edges_n40_w5``
     - (16, 8, W 32), (40, 5, W 24)
     - a START at a run's end edge (START_BUSY, the run completes) and one
       in the clock after it (the next run, back to back), after a completed
       and after an aborted run: every slot of both runs, STATUS at the new
       E0 + 1 (RUN_END and ABORTED cleared), RUN_CYCLES, LFSR, DONE of the
       first run kept; ``irq_o`` at its exact edge for DONE (the end edge)
       and ERROR (a colliding issue edge); W1C of IRQ_STATUS.DONE without
       and with byte 0; W1C of one error bit of two, of a bit not set and
       of bits above the field; byte enables of IRQ_EN, SEED (no byte at
       all: kept, no ZERO_SEED; each upper byte), PAT_COUNT, SHIFT_BEATS,
       TILE_MASK0 byte 3 and TILE_MASK1 bytes 0 and 1 (tiles 32 to 39 at 40
       tiles, bits above ``N_TILES`` dropped); CTRL with START and every
       bit but ABORT; requests with CYC and no STB or STB and no CYC (W1C,
       SEED, PAT_COUNT, START, unmapped reads): no ACK, no ERR, nothing
       changed; START refused by an engine strobe with PAT_COUNT 0
       (START_ENGINE only); ``rst_n`` 3 ns after the START's accept edge
       (its ACK lost), after the latch edge and after the first issue edge,
       with ``irq_o`` high before, and 3 ns after an ABORT's accept edge
       (the reset wins): strobes, ``irq_o`` and every register cleared, the
       next run correct; a run on a random mask of both TILE_MASK words

Not covered
-----------

- RUN_CYCLES saturation at 2^32 - 1 (no run is that long in simulation).
- ``irq_o`` is checked at its exact edge for DONE at a completed run's end
  and for ERROR at a collision only; elsewhere as a level after the event.
- The elaboration checks of the parameter ranges (a build that must fail
  is not a test of the runner); they were run by hand on both simulators
  and slang.
- An engine START while the PRPG runs (the chapter leaves it to the
  integrator); at chip level ``eng_busy_i`` comes from the bench, not from
  an engine pin.
- ``rst_n`` during a PRPG run at chip level (the tile models draw a new
  random state at reset, so the chains' content after it is not checked).
- The period of W = 24 and 32 is proved by the model only; simulation
  checks their sequences over runs of up to a few hundred beats.
